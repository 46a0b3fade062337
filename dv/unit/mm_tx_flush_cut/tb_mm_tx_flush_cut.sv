// A flush-cut preemptible copy cut by an express frame, then a good preemptible frame, on both variants
module tb_mm_tx_flush_cut;
  tb_mm_tx #(
      .SCENARIO(1),
      .WATCHDOG(20ms)
  ) u_mm_tx ();
endmodule
