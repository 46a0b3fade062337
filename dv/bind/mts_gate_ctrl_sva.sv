// Gate control checks at the ports: every gate closes while the engine finds its place after a
// time step, it has found it within the resync bound, and an upset of one copy is outvoted
module mts_gate_ctrl_sva
  import mts_pkg::*;
#(
    // The bus variant's bound, the larger of the two
    parameter int unsigned RESYNC_CYCLES = 1280
) (
    input logic             clk,
    input logic             rst_n,
    input logic             cfg_gate_enable,
    input logic             time_step,
    input logic             status_resync,
    input logic [NumTc-1:0] gate_state,
    input logic             inj_valid,
    input logic             evt_tmr_mismatch
);

  localparam int unsigned GateLatency = 4;

  // Cycles since the last time step, and the recent resync and enable flags
  int unsigned since_step;
  logic stepped;
  logic [GateLatency-2:0] resync_last;
  logic [GateLatency-2:0] enable_last;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      since_step <= 0;
      stepped <= 1'b0;
      resync_last <= '0;
      enable_last <= '0;
    end else begin
      if (time_step) begin
        since_step <= 0;
        stepped <= 1'b1;
      end else if (since_step != 32'hFFFF_FFFF) begin
        since_step <= since_step + 1;
      end
      resync_last <= {resync_last[GateLatency-3:0], status_resync};
      enable_last <= {enable_last[GateLatency-3:0], cfg_gate_enable};
    end
  end

  // Place found within the bound after every time step
  assert property (@(posedge clk) disable iff (!rst_n)
                   stepped && status_resync |-> since_step < RESYNC_CYCLES)
  else $error("still finding its place %0d cycles after a time step", $sampled(since_step));

  // Every gate closed while the place is being found
  assert property (@(posedge clk) disable iff (!rst_n)
                   &resync_last && &enable_last |-> gate_state == '0)
  else $error("gates %h open while finding the place after a time step", $sampled(gate_state));

  // One upset is outvoted on the next cycle. Testbench upsets are deposited on a falling edge
  // into one copy's state register, so exactly one rising edge sees them.
  assert property (@(posedge clk) disable iff (!rst_n)
                   evt_tmr_mismatch && !inj_valid |=> !evt_tmr_mismatch)
  else $error("gate engine copies still disagree a cycle after an upset");

endmodule

bind mts_gate_ctrl mts_gate_ctrl_sva u_gate_ctrl_sva (
    .clk             (clk),
    .rst_n           (rst_n),
    .cfg_gate_enable (cfg_gate_enable),
    .time_step       (time_step),
    .status_resync   (status_resync),
    .gate_state      (gate_state),
    .inj_valid       (inj_valid),
    .evt_tmr_mismatch(evt_tmr_mismatch)
);
