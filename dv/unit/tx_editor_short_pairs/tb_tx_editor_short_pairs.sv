// Transmit editor with pairs of short copies back to back from an idle line, both variants
module tb_tx_editor_short_pairs;

  tb_tx_editor #(
      .SCENARIO  (3),
      .WatchdogUs(50_000)
  ) u_tb ();

endmodule
