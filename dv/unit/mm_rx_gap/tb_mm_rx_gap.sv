// MAC merge receive at the minimum receive gap, both variants and both XGMII start lanes
module tb_mm_rx_gap;
  mm_rx_line #(.SCENARIO(0)) u_line ();
endmodule
