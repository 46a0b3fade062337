// Requests, holds and link downs around the early preemptible grant, on both variants
module tb_mm_tx_early_grant;
  tb_mm_tx #(
      .SCENARIO(4),
      .WATCHDOG(200ms)
  ) u_mm_tx ();
endmodule
