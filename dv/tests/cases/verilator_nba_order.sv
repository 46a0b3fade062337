// Two nonblocking writes of one process in one time step, the later one in source first
module verilator_nba_order;
  logic clk = 0;
  logic valid = 1;
  int   errors = 0;

  always #1 clk = ~clk;

  // Each step after the first ends with the write of 0, so valid must stay 0
  always @(posedge clk) if ($time > 3 && valid !== 1'b0) errors++;

  initial begin
    @(posedge clk);
    repeat (4) begin
      valid <= 1'b0;
      @(posedge clk);
      valid <= 1'b1;
    end
    @(posedge clk);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: the earlier write won %0d times", errors);
    $finish;
  end
endmodule
