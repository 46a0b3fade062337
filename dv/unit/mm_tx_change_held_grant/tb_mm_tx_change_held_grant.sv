// An addFragSize change made while the next preemptible frame is granted behind the one on the line, on both variants
module tb_mm_tx_change_held_grant;

  logic gmii_done;
  logic xgmii_done;
  int   gmii_errors;
  int   xgmii_errors;

  tb_mm_tx_env #(
      .XGMII(1'b0),
      .SCENARIO(7)
  ) u_gmii (
      .done  (gmii_done),
      .errors(gmii_errors)
  );

  tb_mm_tx_env #(
      .XGMII(1'b1),
      .SCENARIO(7)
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
    #20ms;
    $fatal(1, "watchdog expired");
  end

endmodule
