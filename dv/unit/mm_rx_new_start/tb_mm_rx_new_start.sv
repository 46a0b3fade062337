// MAC merge receive of a new start while a frame is under assembly, with verify mPackets
module tb_mm_rx_new_start;
  mm_rx_line #(.SCENARIO(4)) u_line ();
endmodule
