// Transmit editor fed at 1.7 times line rate with a fill pause at every commit, both variants
module tb_tx_editor_release_pause;

  tb_tx_editor #(
      .SCENARIO  (5),
      .WatchdogUs(20_000)
  ) u_tb ();

endmodule
