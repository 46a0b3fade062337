// Fit rule with preemption in both variants at once
module tb_egress_fit #(
    // Cases of egress_fit_env to run
    parameter string SCENARIO = "all"
);
  import mts_pkg::*;

  logic clk = 1'b0;
  always #1 clk = !clk;

  logic bus_done;
  logic payload_done;
  int   bus_errors;
  int   payload_errors;

  egress_fit_env #(
      .NAME         ("bus"),
      .BYTE_TIME_Q16(ByteTimeGmiiQ16),
      .WIRE_ALIGN   (1),
      .SCENARIO     (SCENARIO)
  ) u_bus (
      .clk   (clk),
      .done  (bus_done),
      .errors(bus_errors)
  );

  egress_fit_env #(
      .NAME         ("payload"),
      .BYTE_TIME_Q16(ByteTimeXgmiiQ16),
      .WIRE_ALIGN   (8),
      .SCENARIO     (SCENARIO)
  ) u_payload (
      .clk   (clk),
      .done  (payload_done),
      .errors(payload_errors)
  );

  initial begin
    wait (bus_done === 1'b1 && payload_done === 1'b1);
    if (bus_errors == 0 && payload_errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", bus_errors + payload_errors);
    $finish;
  end

  initial begin
    repeat (2_000_000) @(posedge clk);
    $fatal(1, "watchdog: test did not finish");
  end
endmodule
