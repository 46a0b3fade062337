// An addFragSize change made while the next preemptible frame is granted behind the one on the line, on both variants
module tb_mm_tx_change_held_grant;
  tb_mm_tx #(
      .SCENARIO(7),
      .WATCHDOG(20ms)
  ) u_mm_tx ();
endmodule
