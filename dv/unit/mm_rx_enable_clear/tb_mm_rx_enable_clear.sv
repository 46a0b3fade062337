// MAC merge receive with P_ENABLE cleared behind the SMD-C of a fragment
module tb_mm_rx_enable_clear;
  mm_rx_line #(.SCENARIO(3)) u_line ();
endmodule
