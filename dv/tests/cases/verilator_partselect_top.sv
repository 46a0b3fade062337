// A part-select that runs past the top of a 29-bit word, written from $urandom
module verilator_partselect_top;
  logic [28:0] data;
  logic [28:0] copy;
  int index = 0;

  initial begin
    data = '0;
    data[index+:32] = $urandom;
    copy = data[28:1] * 2 + data[0];
    if (data == copy) $display("TEST PASSED");
    else $display("TEST FAILED: %h reads back unequal to its own bits %h", data, copy);
    $finish;
  end
endmodule
