// A local with an initializer in a loop of an always block, read once per iteration
module static_initializer;
  logic clk = 0;
  logic [15:0] word = 16'h1234;
  int errors = 0;

  always #1 clk = ~clk;

  always @(posedge clk) begin
    for (int i = 0; i < 2; i++) begin
      logic [7:0] value = word[8*i+:8];
      if (value !== word[8*i+:8]) errors++;
    end
  end

  initial begin
    repeat (2) @(negedge clk);
    word = 16'hABCD;
    repeat (2) @(negedge clk);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: the initializer ran once, %0d stale reads", errors);
    $finish;
  end
endmodule
