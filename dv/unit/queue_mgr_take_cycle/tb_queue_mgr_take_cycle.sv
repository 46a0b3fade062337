// Queue manager with head upsets in the cycle of a take and read-backs of every port at once
module tb_queue_mgr_take_cycle;

  logic clk = 1'b0;
  logic rst_n;
  int   errors;
  bit   done;

  always #1 clk = !clk;

  queue_mgr_upsets #(
      .SCENARIO(3)
  ) u_bench (
      .clk   (clk),
      .rst_n (rst_n),
      .errors(errors),
      .done  (done)
  );

  initial begin
    #100000;
    $fatal(1, "watchdog: test did not finish");
  end

  initial begin
    rst_n = 1'b0;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    wait (done);
    repeat (4) @(posedge clk);
    if (errors != 0) $fatal(1, "%0d errors", errors);
    $display("TEST PASSED");
    $finish;
  end
endmodule
