// A flush-cut preemptible copy that ends past the word of its second cut, on both variants
module tb_mm_tx_flush_second_cut;
  tb_mm_tx #(
      .SCENARIO(3),
      .WATCHDOG(20ms)
  ) u_mm_tx ();
endmodule
