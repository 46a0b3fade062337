// A respond mPacket that waits while preemptible frames wait, on both variants
module tb_mm_tx_mpacket_wait;
  tb_mm_tx #(
      .SCENARIO(5),
      .WATCHDOG(20ms)
  ) u_mm_tx ();
endmodule
