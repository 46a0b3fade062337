// $stable of a signal declared inside a generate loop, every port holding its own data
module verilator_generate_past;
  logic clk = 0;
  logic rst_n = 0;
  logic [3:0] req = '0;
  logic [7:0] data[4] = '{8'd1, 8'd2, 8'd3, 8'd4};
  int cycle = 0;
  int errors = 0;

  always #1 clk = ~clk;
  always @(posedge clk) cycle <= cycle + 1;

  // Every port requests and holds its own data, so no assertion may fail
  for (genvar port = 0; port < 4; port++) begin : g_check
    logic [7:0] port_data;
    assign port_data = data[port];
    assert property (@(posedge clk) disable iff (!rst_n) req[port] |=> $stable(port_data))
    else errors++;
  end

  initial begin
    repeat (2) @(negedge clk);
    rst_n = 1;
    req = '1;
    repeat (4) @(negedge clk);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d assertion failures on held data", errors);
    $finish;
  end
endmodule
