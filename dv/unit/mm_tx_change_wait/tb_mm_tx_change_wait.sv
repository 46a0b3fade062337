// An addFragSize change that waits while preemptible frames wait, on both variants
module tb_mm_tx_change_wait;
  tb_mm_tx #(
      .SCENARIO(6),
      .WATCHDOG(20ms)
  ) u_mm_tx ();
endmodule
