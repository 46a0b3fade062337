// The verify time lowered below the time already waited, on both variants
module tb_mm_tx_verify_time;
  tb_mm_tx #(
      .SCENARIO(2),
      .WATCHDOG(20ms)
  ) u_mm_tx ();
endmodule
