// MAC merge receive counters of a receive error in a fragment with a good mCRC
module tb_mm_rx_error_mcrc;
  mm_rx_line #(.SCENARIO(2)) u_line ();
endmodule
