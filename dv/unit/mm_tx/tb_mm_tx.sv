// Transmit merge sublayer on both variants, each with its own MAC
module tb_mm_tx #(
    // Cases of tb_mm_tx_env to run, and the simulated time they may take
    parameter int      SCENARIO = 0,
    parameter realtime WATCHDOG = 200ms
);

  logic gmii_done;
  logic xgmii_done;
  int   gmii_errors;
  int   xgmii_errors;

  tb_mm_tx_env #(
      .XGMII   (1'b0),
      .SCENARIO(SCENARIO)
  ) u_gmii (
      .done  (gmii_done),
      .errors(gmii_errors)
  );

  tb_mm_tx_env #(
      .XGMII   (1'b1),
      .SCENARIO(SCENARIO)
  ) u_xgmii (
      .done  (xgmii_done),
      .errors(xgmii_errors)
  );

  initial begin
    wait (gmii_done && xgmii_done);
    $display("GMII errors %0d, XGMII errors %0d", gmii_errors, xgmii_errors);
    if (gmii_errors == 0 && xgmii_errors == 0) $display("TEST PASSED");
    else $fatal(1, "TEST FAILED");
    $finish;
  end

  // Watchdog
  initial begin
    #WATCHDOG;
    $fatal(1, "watchdog expired");
  end

endmodule
