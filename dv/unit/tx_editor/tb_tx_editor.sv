// Transmit editor on both variants, each driving its own MAC
module tb_tx_editor #(
    parameter int SCENARIO   = 0,
    parameter int WatchdogUs = 20_000
);

  logic gmii_done;
  logic xgmii_done;
  int   gmii_errors;
  int   xgmii_errors;
  logic raised_done;
  int   raised_errors;

  tb_tx_editor_env #(
      .XGMII   (1'b0),
      .SCENARIO(SCENARIO)
  ) u_gmii (
      .done  (gmii_done),
      .errors(gmii_errors)
  );

  tb_tx_editor_env #(
      .XGMII   (1'b1),
      .SCENARIO(SCENARIO)
  ) u_xgmii (
      .done  (xgmii_done),
      .errors(xgmii_errors)
  );

  // Cut copies against the preemptible editor's release level, raised by its FIFO depth of 16
  if (SCENARIO == 0 || SCENARIO == 4) begin : gen_raised
    logic gmii_raised_done;
    logic xgmii_raised_done;
    int   gmii_raised_errors;
    int   xgmii_raised_errors;

    tb_tx_editor_env #(
        .XGMII        (1'b0),
        .SCENARIO     (SCENARIO == 0 ? 2 : 4),
        .RELEASE_WORDS(4 + 16)
    ) u_gmii_raised (
        .done  (gmii_raised_done),
        .errors(gmii_raised_errors)
    );

    tb_tx_editor_env #(
        .XGMII        (1'b1),
        .SCENARIO     (SCENARIO == 0 ? 2 : 4),
        .RELEASE_WORDS(8 + 16)
    ) u_xgmii_raised (
        .done  (xgmii_raised_done),
        .errors(xgmii_raised_errors)
    );

    assign raised_done   = gmii_raised_done && xgmii_raised_done;
    assign raised_errors = gmii_raised_errors + xgmii_raised_errors;
  end else begin : gen_no_raised
    assign raised_done   = 1'b1;
    assign raised_errors = 0;
  end

  initial begin
    wait (gmii_done && xgmii_done && raised_done);
    $display("GMII errors %0d, XGMII errors %0d, raised release level errors %0d", gmii_errors,
             xgmii_errors, raised_errors);
    if (gmii_errors == 0 && xgmii_errors == 0 && raised_errors == 0) $display("TEST PASSED");
    else $fatal(1, "TEST FAILED");
    $finish;
  end

  // Watchdog
  initial begin
    #(WatchdogUs * 1us);
    $display("GMII: %0d queued, %0d committed, %0d checked", u_gmii.queued, u_gmii.committed,
             u_gmii.checked);
    $display("XGMII: %0d queued, %0d committed, %0d checked", u_xgmii.queued, u_xgmii.committed,
             u_xgmii.checked);
    $fatal(1, "watchdog expired");
  end

endmodule
