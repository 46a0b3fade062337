// Transmit editor with copies cut by a flush between two whole ones, both variants
module tb_tx_editor_cut_between;

  tb_tx_editor #(
      .SCENARIO  (4),
      .WatchdogUs(2_000)
  ) u_tb ();

endmodule
