// Gate control checks at the ports: the change time, the swap and the resync bounds, gates closed
// and the hold set while the engine finds its place and then following the list, and upsets
// outvoted
module mts_gate_ctrl_sva
  import mts_pkg::*;
  import mts_gcl_pkg::*;
#(
    // The bus variant's bound, the larger of the two
    parameter int unsigned RESYNC_CYCLES = 1280
) (
    input logic                            clk,
    input logic                            rst_n,
    input logic                            cfg_gate_enable,
    input logic            [  TimeNsW-1:0] now_ns,
    input logic                            time_step,
    input logic                            change_valid,
    input logic                            change_ready,
    input gcl_change_rsp_t                 change_rsp,
    input logic                            cancel,
    input logic            [  TimeNsW-1:0] cfg_base,
    input logic            [IntervalW-1:0] cfg_cycle,
    input logic            [  GclLenW-1:0] cfg_length,
    input logic                            status_pending,
    input logic                            status_resync,
    input logic            [  TimeNsW-1:0] change_time,
    input logic            [    NumTc-1:0] gate_state,
    input logic                            gate_hold,
    input logic                            fetch_bank,
    input logic            [  GclIdxW-1:0] fetch_index,
    input logic                            fetch_grant,
    input logic                            fetch_valid,
    input gate_entry_t                     fetch_entry,
    input logic                            pc_done,
    input gate_entry_t                     pc_entry0,
    input logic                            div_grant,
    input logic                            div_use_now,
    input logic            [IntervalW-1:0] div_d,
    input logic                            inj_valid,
    input logic                            evt_tmr_mismatch,
    input logic                            evt_swapped
);

  localparam int unsigned GateLatency = 4;
  localparam int unsigned LateCycles = 2;
  // One cycle more for the hold, which shows a cycle after the gates
  localparam int unsigned HistoryW = GateLatency + LateCycles + 2;

  // Cycles since the last time step, and the recent resync, enable and step flags
  int unsigned since_step;
  logic stepped;
  logic step_accepting;
  logic [HistoryW-1:0] resync_last;
  logic [HistoryW-1:0] enable_last;
  logic [HistoryW-1:0] step_last;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      since_step <= 0;
      stepped <= 1'b0;
      step_accepting <= 1'b0;
      resync_last <= '0;
      enable_last <= '0;
      step_last <= '0;
    end else begin
      // After a step during the acceptance, the engine finds its place only once the change is
      // pending or refused, and in the new list only after the swap, so the bound counts from
      // the end of the acceptance and again from the swap
      if (time_step || step_accepting && (evt_swapped || change_ready)) begin
        since_step <= 0;
        stepped <= 1'b1;
      end else if (since_step != 32'hFFFF_FFFF) begin
        since_step <= since_step + 1;
      end
      if (time_step && change_valid) step_accepting <= 1'b1;
      else if (evt_swapped || cancel || change_ready && change_rsp.refused) step_accepting <= 1'b0;
      resync_last <= {resync_last[HistoryW-2:0], status_resync};
      enable_last <= {enable_last[HistoryW-2:0], cfg_gate_enable};
      step_last   <= {step_last[HistoryW-2:0], time_step};
    end
  end

  // Place found within the bound after every time step
  assert property (@(posedge clk) disable iff (!rst_n)
                   stepped && status_resync |-> since_step < RESYNC_CYCLES)
  else $error("still finding its place %0d cycles after a time step", $sampled(since_step));

  // Every gate closed while the place is being found
  assert property (@(posedge clk) disable iff (!rst_n)
                   &resync_last[GateLatency-2:0] && &enable_last[GateLatency-2:0] |->
                   gate_state == '0)
  else $error("gates %h open while finding the place after a time step", $sampled(gate_state));

  assert property (@(posedge clk) disable iff (!rst_n)
                   &resync_last[GateLatency-1:1] && &enable_last[GateLatency-1:1] |-> gate_hold)
  else $error("hold clear while finding the place after a time step");

  // One upset is outvoted on the next cycle. Testbench upsets are deposited on a falling edge
  // into one copy's state register, so exactly one rising edge sees them.
  assert property (@(posedge clk) disable iff (!rst_n)
                   evt_tmr_mismatch && !inj_valid |=> !evt_tmr_mismatch)
  else $error("gate engine copies still disagree a cycle after an upset");

  // Floor modulo of a time difference by a cycle time. Like the testbench model, we take the
  // difference as signed, so a base time before time zero is in the past.
  function automatic logic [TimeNsW-1:0] cycle_offset(input logic [TimeNsW-1:0] later,
                                                      input logic [TimeNsW-1:0] earlier,
                                                      input logic [IntervalW-1:0] cycle);
    logic [TimeNsW-1:0] modulus;
    logic [TimeNsW-1:0] difference;
    logic [TimeNsW-1:0] distance;
    modulus = TimeNsW'(cycle);
    difference = later - earlier;
    if (!difference[TimeNsW-1]) return difference % modulus;
    distance = (earlier - later) % modulus;
    return distance == '0 ? '0 : modulus - distance;
  endfunction

  // Change time of a request: the first cycle start from the base at or after T0 plus the
  // margin. The request is taken in its first cycle, and becomes the pending change once accepted.
  logic requested;
  logic past_base;
  logic [TimeNsW-1:0] earliest;
  logic [TimeNsW-1:0] first_start;
  logic [TimeNsW-1:0] requested_time;
  logic [IntervalW-1:0] requested_cycle;
  logic [GclLenW-1:0] requested_length;
  logic [TimeNsW-1:0] pending_time;
  logic [IntervalW-1:0] pending_cycle;
  logic [GclLenW-1:0] pending_length;
  gate_entry_t pending_entry0;

  assign earliest = now_ns + TimeNsW'(ChangeMarginNs);
  assign past_base = $signed(cfg_base - earliest) < 0;
  assign first_start = past_base ? earliest + cycle_offset(
      cfg_base, earliest, cfg_cycle
  ) : cfg_base;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      requested <= 1'b0;
    end else begin
      requested <= change_valid && !change_ready;
      if (change_valid && !requested) begin
        requested_time   <= first_start;
        requested_cycle  <= cfg_cycle;
        requested_length <= cfg_length;
      end
      if (change_ready && !change_rsp.refused) begin
        pending_time   <= requested_time;
        pending_cycle  <= requested_cycle;
        pending_length <= requested_length;
      end
      if (pc_done) pending_entry0 <= pc_entry0;
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n)
                   status_pending |-> change_time == pending_time)
  else $error("change time %0d, expected %0d", $sampled(change_time), pending_time);

  // Oper list parameters, taken at the swap
  logic oper_known;
  logic [TimeNsW-1:0] oper_start;
  logic [IntervalW-1:0] oper_cycle;
  logic [GclLenW-1:0] oper_length;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      oper_known <= 1'b0;
    end else if (evt_swapped) begin
      oper_known  <= 1'b1;
      oper_start  <= pending_time;
      oper_cycle  <= pending_cycle;
      oper_length <= pending_length;
    end
  end

  // The divider is asked with the admin cycle time for a change and the oper one for a resync
  assert property (@(posedge clk) disable iff (!rst_n)
                   div_grant && !div_use_now |-> div_d == cfg_cycle)
  else $error("divider asked with %0d for a change at %0d", $sampled(div_d), $sampled(cfg_cycle));

  assert property (@(posedge clk) disable iff (!rst_n)
                   div_grant && div_use_now |-> oper_known && div_d == oper_cycle)
  else $error("divider asked with %0d for a resync at %0d", $sampled(div_d), oper_cycle);

  // A pending change swaps within the resync bound once the time has reached its change time,
  // counted from the last time step
  int unsigned due_cycles;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) due_cycles <= 0;
    else if (status_pending && now_ns >= change_time && !time_step) due_cycles <= due_cycles + 1;
    else due_cycles <= 0;
  end

  assert property (@(posedge clk) disable iff (!rst_n) due_cycles < RESYNC_CYCLES)
  else $error("change still pending %0d cycles after its change time", due_cycles);

  // Oper list entries as the engine reads them from the store, entry 0 from the precompute.
  // An entry is known once read since the last swap, and the store never writes the oper bank.
  logic [GclDepth-1:0] entry_known;
  gate_entry_t entries[GclDepth];
  logic fetch_open;
  logic fetch_oper;
  logic [GclIdxW-1:0] fetch_held;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      entry_known <= '0;
      fetch_open  <= 1'b0;
    end else begin
      if (fetch_grant) begin
        fetch_open <= 1'b1;
        fetch_held <= fetch_index;
      end
      if (fetch_valid) fetch_open <= 1'b0;
      if (fetch_valid && fetch_open && fetch_oper) begin
        entry_known[fetch_held] <= 1'b1;
        entries[fetch_held] <= fetch_entry;
      end
      if (evt_swapped) begin
        entry_known <= GclDepth'(1);
        entries[0]  <= pending_entry0;
      end
    end
  end

  // Oper bank, and whether a fetch reads it. A fetch granted in the swap cycle may still read the
  // old bank, and so may one that was running across the swap.
  logic oper_bank;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) oper_bank <= 1'b0;
    else if (evt_swapped) oper_bank <= !oper_bank;
  end

  always_ff @(posedge clk) begin
    if (fetch_grant) fetch_oper <= !evt_swapped && fetch_bank == oper_bank;
    if (evt_swapped) fetch_oper <= 1'b0;
  end

  // Hold and gates the list gives for a time, if the entries up to its place are known
  logic [HistoryW-1:0][TimeNsW-1:0] time_last;

  always_ff @(posedge clk) time_last <= {time_last[HistoryW-2:0], now_ns};

  function automatic logic [NumTc+1:0] listed_gates(input logic [TimeNsW-1:0] time_ns);
    logic [TimeNsW-1:0] offset;
    offset = cycle_offset(time_ns, oper_start, oper_cycle);
    for (int i = 0; i < GclDepth; i++) begin
      if (i >= int'(oper_length) || !entry_known[i]) return '0;
      if (offset < TimeNsW'(entries[i].end_offset)) begin
        return {1'b1, entries[i].hold, entries[i].gates};
      end
    end
    return '0;
  endfunction

  // Once the place is found, the gates follow the list GATE_LATENCY cycles behind the time, and
  // the hold one cycle later. A boundary after an entry cut short by the cycle end may show up to
  // two cycles later.
  logic following;
  logic [NumTc+1:0] listed_now;
  logic [NumTc+1:0] listed_late;
  logic [NumTc+1:0] listed_later;
  logic [NumTc+1:0] listed_latest;

  assign following = oper_known && !status_pending && time_last[HistoryW-1] >= oper_start &&
      &enable_last && resync_last == '0 && !status_resync && step_last == '0 && !time_step;
  assign listed_now = listed_gates(time_last[GateLatency-1]);
  assign listed_late = listed_gates(time_last[GateLatency]);
  assign listed_later = listed_gates(time_last[GateLatency+1]);
  assign listed_latest = listed_gates(time_last[GateLatency+2]);

  assert property (@(posedge clk) disable iff (!rst_n)
                   following && listed_now[NumTc+1] && listed_late[NumTc+1] &&
                   listed_later[NumTc+1] |->
                   gate_state == listed_now[NumTc-1:0] ||
                   gate_state == listed_late[NumTc-1:0] && listed_late != listed_now ||
                   gate_state == listed_later[NumTc-1:0] && listed_later != listed_now)
  else $error("gates %h, listed %h", $sampled(gate_state), $sampled(listed_now[NumTc-1:0]));

  assert property (@(posedge clk) disable iff (!rst_n)
                   following && listed_late[NumTc+1] && listed_later[NumTc+1] &&
                   listed_latest[NumTc+1] |->
                   gate_hold == listed_late[NumTc] ||
                   gate_hold == listed_later[NumTc] && listed_later != listed_late ||
                   gate_hold == listed_latest[NumTc] && listed_latest != listed_late)
  else $error("hold %b, listed %b", $sampled(gate_hold), $sampled(listed_late[NumTc]));

endmodule

bind mts_gate_ctrl mts_gate_ctrl_sva u_gate_ctrl_sva (
    .clk             (clk),
    .rst_n           (rst_n),
    .cfg_gate_enable (cfg_gate_enable),
    .now_ns          (now_ns),
    .time_step       (time_step),
    .change_valid    (change_valid),
    .change_ready    (change_ready),
    .change_rsp      (change_rsp),
    .cancel          (cancel),
    .cfg_base        (cfg_base),
    .cfg_cycle       (cfg_cycle),
    .cfg_length      (cfg_length),
    .status_pending  (status_pending),
    .status_resync   (status_resync),
    .change_time     (change_time),
    .gate_state      (gate_state),
    .gate_hold       (gate_hold),
    .fetch_bank      (fetch_bank),
    .fetch_index     (fetch_index),
    .fetch_grant     (fetch_grant),
    .fetch_valid     (fetch_valid),
    .fetch_entry     (fetch_entry),
    .pc_done         (pc_done),
    .pc_entry0       (pc_entry0),
    .div_grant       (div_grant),
    .div_use_now     (div_use_now),
    .div_d           (div_d),
    .inj_valid       (inj_valid),
    .evt_tmr_mismatch(evt_tmr_mismatch),
    .evt_swapped     (evt_swapped)
);
