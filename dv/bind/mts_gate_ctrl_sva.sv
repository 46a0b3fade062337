// Gate control checks that watch the engine copies from outside
module mts_gate_ctrl_sva (
    input logic clk,
    input logic rst_n,
    input logic inj_valid,
    input logic evt_tmr_mismatch
);

  // One upset is outvoted on the next cycle. Testbench upsets are deposited on a falling edge
  // into one copy's state register, so exactly one rising edge sees them.
  assert property (@(posedge clk) disable iff (!rst_n)
                   evt_tmr_mismatch && !inj_valid |=> !evt_tmr_mismatch)
  else $error("gate engine copies still disagree a cycle after an upset");

endmodule

bind mts_gate_ctrl mts_gate_ctrl_sva u_gate_ctrl_sva (
    .clk             (clk),
    .rst_n           (rst_n),
    .inj_valid       (inj_valid),
    .evt_tmr_mismatch(evt_tmr_mismatch)
);
