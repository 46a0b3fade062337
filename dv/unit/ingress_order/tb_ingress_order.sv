// Settling order of the two streams of a port while the admission holds a record
module tb_ingress_order;
  import mts_pkg::*;

  localparam int unsigned WatchdogCycles = 2_000_000;

  logic clk = 1'b0;
  always #1 clk = !clk;

  logic bus_done;
  logic payload_done;
  int   bus_errors;
  int   payload_errors;

  streams_harness #(
      .PORT       (5),
      .BUF_LANES  (BusBufLanes),
      .CELL_WORDS (BusCellWords),
      .SLOTS      (16),
      .WORD_CYCLES(34),
      .ORDER_ONLY (1)
  ) u_bus (
      .clk   (clk),
      .done  (bus_done),
      .errors(bus_errors)
  );

  streams_harness #(
      .PORT       (2),
      .BUF_LANES  (PayloadBufLanes),
      .CELL_WORDS (PayloadCellWords),
      .SLOTS      (8),
      .WORD_CYCLES(3),
      .ORDER_ONLY (1)
  ) u_payload (
      .clk   (clk),
      .done  (payload_done),
      .errors(payload_errors)
  );

  initial begin
    wait (bus_done && payload_done);
    if (bus_errors == 0 && payload_errors == 0) $display("TEST PASSED");
    else $fatal(1, "TEST FAILED: %0d errors", bus_errors + payload_errors);
    $finish;
  end

  initial begin
    repeat (WatchdogCycles) @(posedge clk);
    $fatal(1, "watchdog: test hung");
  end

endmodule
