// MAC merge receive counters of oversize preemptible frames
module tb_mm_rx_oversize;
  mm_rx_line #(.SCENARIO(1)) u_line ();
endmodule
