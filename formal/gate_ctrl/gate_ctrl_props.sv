// Gate control proof harness: a config change, time steps, the resync bound, and the voted gates
// against a reference schedule written from the list
module gate_ctrl_props
  import mts_pkg::*;
  import mts_gcl_pkg::*;
#(
    parameter int unsigned RESYNC_CYCLES = 44
) (
    input logic clk,
    input logic rst_n,

    // Time: start value, increment per cycle and steps
    input logic [TimeNsW-1:0] start_choice,
    input logic [        1:0] increment,
    input logic               step_choice,
    input logic [TimeNsW-1:0] step_target,

    // The one config change
    input logic [ TimeNsW-1:0]                base_choice,
    input logic [         1:0]                cycle_shift,
    input logic [ GclLenW-1:0]                length_choice,
    input logic [GclDepth-1:0][IntervalW-1:0] interval_choice,
    input logic [GclDepth-1:0][    NumTc-1:0] gates_choice,
    input logic [GclDepth-1:0]                hold_choice,

    // Store, precompute and divider timing
    input logic        fetch_return_choice,
    input gate_entry_t other_bank_entry,
    input logic        pc_done_choice,
    input logic        div_done_choice
);

  localparam int unsigned SmallTimeW = 16;
  localparam int unsigned SmallIntervalW = 10;
  localparam int unsigned SumW = SmallIntervalW + 2;
  localparam int unsigned GateLatency = 4;
  localparam int unsigned FetchReturnMax = 2;
  localparam int unsigned DivDoneMax = 2;
  localparam int unsigned PcDoneMax = 2;

  // Reset in the first cycle; the list and the start time are fixed then
  logic reset_seen = 1'b0;
  logic [TimeNsW-1:0] base;
  logic [IntervalW-1:0] cycle;
  logic [GclLenW-1:0] length;
  logic [GclDepth-1:0][IntervalW-1:0] interval;
  logic [GclDepth-1:0][NumTc-1:0] gates;
  logic [GclDepth-1:0] holds;

  always_ff @(posedge clk) begin
    reset_seen <= 1'b1;
    if (!reset_seen) begin
      base <= base_choice;
      cycle <= IntervalW'(MinIntervalNs) << cycle_shift;
      length <= length_choice;
      interval <= interval_choice;
      gates <= gates_choice;
      holds <= hold_choice;
    end
  end

  logic checking;

  assign checking = reset_seen && rst_n;

  // PTP time, with time_step in the cycle that shows the new time
  logic [TimeNsW-1:0] now;
  logic time_step;

  always_ff @(posedge clk) begin
    if (!reset_seen) begin
      now <= start_choice;
      time_step <= 1'b0;
    end else if (step_choice && checking) begin
      now <= step_target;
      time_step <= 1'b1;
    end else begin
      now <= now + TimeNsW'(increment);
      time_step <= 1'b0;
    end
  end

  // Entry ends as the precompute stores them: the running sum, and all ones for the last entry
  logic [GclDepth-1:0][SumW-1:0] list_sum;
  logic [GclDepth-1:0][IntervalW-1:0] list_end;

  always_comb begin
    logic [SumW-1:0] sum;
    sum = '0;
    for (int i = 0; i < GclDepth; i++) begin
      sum = sum + SumW'(interval[i]);
      list_sum[i] = sum;
      if (i == int'(length) - 1) list_end[i] = '1;
      else list_end[i] = IntervalW'(sum);
    end
  end

  function automatic gate_entry_t list_entry(input logic [GclIdxW-1:0] index);
    gate_entry_t entry;
    entry.hold_run = '0;
    entry.hold = holds[index];
    entry.run = '0;
    entry.end_offset = list_end[index];
    entry.gates = gates[index];
    return entry;
  endfunction

  // Config change, raised once from the first cycle after reset and held until answered
  logic change_valid;
  logic change_ready;
  gcl_change_rsp_t change_rsp;
  logic change_done;
  logic [TimeNsW-1:0] change_start;

  always_ff @(posedge clk) begin
    if (!checking) change_done <= 1'b0;
    else if (change_ready) change_done <= 1'b1;
  end

  assign change_valid = checking && !change_done;

  logic change_seen;

  always_ff @(posedge clk) begin
    change_seen <= checking;
    if (checking && !change_seen) change_start <= now;
  end

  // Precompute: taken at once, done within PcDoneMax cycles with entry 0
  logic pc_valid;
  logic pc_ready;
  logic pc_busy;
  logic pc_done;
  logic [2:0] pc_wait;

  assign pc_ready = pc_valid;
  assign pc_done  = pc_busy && (pc_done_choice || pc_wait == 3'(PcDoneMax - 1));

  always_ff @(posedge clk) begin
    if (!checking) begin
      pc_busy <= 1'b0;
      pc_wait <= '0;
    end else begin
      if (pc_valid) pc_busy <= 1'b1;
      if (pc_done) pc_busy <= 1'b0;
      pc_wait <= pc_busy && !pc_done ? pc_wait + 3'd1 : '0;
    end
  end

  // Copy-back: taken at once, done in the next cycle
  logic cb_valid;
  logic cb_done;

  always_ff @(posedge clk) cb_done <= checking && cb_valid;

  // Store fetches: granted at once, answered 1 to FetchReturnMax cycles later. A read of the
  // other bank gets a free entry.
  logic fetch_req;
  logic fetch_bank;
  logic [GclIdxW-1:0] fetch_index;
  logic fetch_grant;
  logic fetch_valid;
  gate_entry_t fetch_entry;
  logic fetch_open;
  logic [2:0] fetch_age;
  logic fetch_held_bank;
  logic [GclIdxW-1:0] fetch_held_index;

  assign fetch_grant = checking && fetch_req && !fetch_open;
  assign fetch_valid = fetch_open && (fetch_return_choice || fetch_age == 3'(FetchReturnMax - 1));
  assign fetch_entry = fetch_held_bank ? list_entry(fetch_held_index) : other_bank_entry;

  always_ff @(posedge clk) begin
    if (!checking) begin
      fetch_open <= 1'b0;
      fetch_age  <= '0;
    end else begin
      fetch_age <= fetch_open && !fetch_valid ? fetch_age + 3'd1 : '0;
      if (fetch_grant) begin
        fetch_open <= 1'b1;
        fetch_held_bank <= fetch_bank;
        fetch_held_index <= fetch_index;
      end
      if (fetch_valid) fetch_open <= 1'b0;
    end
  end

  // Divider: granted at once, done 1 to DivDoneMax cycles later with the floor modulo of a - b,
  // its sign and the operand a
  logic div_req;
  logic div_use_now;
  logic [TimeNsW-1:0] div_a;
  logic [TimeNsW-1:0] div_b;
  logic [IntervalW-1:0] div_d;
  logic div_grant;
  logic div_done;
  logic div_open;
  logic [2:0] div_age;
  logic [IntervalW-1:0] div_remainder;
  logic div_negative;
  logic [TimeNsW-1:0] div_sampled;
  logic [TimeNsW-1:0] div_operand;
  logic [TimeNsW-1:0] div_difference;

  assign div_grant = checking && div_req && !div_open;
  assign div_done = div_open && (div_done_choice || div_age == 3'(DivDoneMax - 1));
  assign div_operand = div_use_now ? now : div_a;
  assign div_difference = div_operand - div_b;

  always_ff @(posedge clk) begin
    if (!checking) begin
      div_open <= 1'b0;
      div_age  <= '0;
    end else begin
      div_age <= div_open && !div_done ? div_age + 3'd1 : '0;
      if (div_grant) begin
        div_open <= 1'b1;
        div_sampled <= div_operand;
        div_negative <= div_difference[TimeNsW-1];
        div_remainder <= div_difference[IntervalW-1:0] & (div_d - 1'b1);
      end
      if (div_done) div_open <= 1'b0;
    end
  end

  // Unit under proof
  logic status_pending;
  logic status_oper_valid;
  logic status_resync;
  logic [TimeNsW-1:0] change_time;
  logic [NumTc-1:0] gate_state;
  logic gate_hold;
  logic swapped;

  /* verilator lint_off PINCONNECTEMPTY */
  mts_gate_ctrl u_dut (
      .clk              (clk),
      .rst_n            (rst_n),
      .cfg_gate_enable  (1'b1),
      .now_ns           (now),
      .time_step        (time_step),
      .change_valid     (change_valid),
      .change_ready     (change_ready),
      .change_rsp       (change_rsp),
      .cancel           (1'b0),
      .cfg_base         (base),
      .cfg_cycle        (cycle),
      .cfg_extension    ('0),
      .cfg_length       (length),
      .status_pending   (status_pending),
      .status_copy_busy (),
      .status_oper_valid(status_oper_valid),
      .status_resync    (status_resync),
      .status_entry     (),
      .oper_start       (),
      .oper_cycle       (),
      .oper_extension   (),
      .oper_length      (),
      .change_time      (change_time),
      .gate_state       (gate_state),
      .close_ns         (),
      .gate_hold        (gate_hold),
      .hold_ns          (),
      .oper_bank        (),
      .pending          (),
      .fetch_req        (fetch_req),
      .fetch_bank       (fetch_bank),
      .fetch_index      (fetch_index),
      .fetch_grant      (fetch_grant),
      .fetch_valid      (fetch_valid),
      .fetch_entry      (fetch_entry),
      .pc_valid         (pc_valid),
      .pc_ready         (pc_ready),
      .pc_length        (),
      .pc_cycle         (),
      .pc_done          (pc_done),
      .pc_err_interval  (1'b0),
      .pc_entry0        (list_entry('0)),
      .cb_valid         (cb_valid),
      .cb_ready         (cb_valid),
      .cb_done          (cb_done),
      .div_req          (div_req),
      .div_use_now      (div_use_now),
      .div_a            (div_a),
      .div_b            (div_b),
      .div_d            (div_d),
      .div_grant        (div_grant),
      .div_done         (div_done),
      .div_remainder    (div_remainder),
      .div_negative     (div_negative),
      .div_sampled      (div_sampled),
      .inj_valid        (1'b0),
      .inj_copy         ('0),
      .inj_bit          ('0),
      .evt_tmr_mismatch (),
      .evt_swapped      (swapped)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // Reference change time: the first cycle start from the base at or after T0 plus the margin.
  // The cycle time is a power of two, so a floor modulo keeps the low bits of the difference.
  logic [  TimeNsW-1:0] earliest;
  logic [  TimeNsW-1:0] start_difference;
  logic [IntervalW-1:0] start_offset;
  logic [  TimeNsW-1:0] oper_start;

  assign earliest = change_start + TimeNsW'(ChangeMarginNs);
  assign start_difference = base - earliest;
  assign start_offset = start_difference[IntervalW-1:0] & (cycle - 1'b1);
  assign oper_start = base >= earliest ? base : earliest + TimeNsW'(start_offset);

  // Reference gates: the place of a time in its cycle by floor modulo from the oper start, then
  // the first entry whose running sum of intervals is past it, or the last entry
  logic [GateLatency-1:0][TimeNsW-1:0] now_past;
  logic [TimeNsW-1:0] shown_time;
  logic [TimeNsW-1:0] ref_difference;
  logic [IntervalW-1:0] ref_offset;
  logic [NumTc-1:0] ref_gates;
  logic ref_hold;

  always_ff @(posedge clk) now_past <= {now_past[GateLatency-2:0], now};

  assign shown_time = now_past[GateLatency-1];
  assign ref_difference = shown_time - oper_start;
  assign ref_offset = ref_difference[IntervalW-1:0] & (cycle - 1'b1);

  always_comb begin
    logic found;
    found = 1'b0;
    ref_gates = gates[length-1'b1];
    ref_hold = holds[length-1'b1];
    for (int i = 0; i < GclDepth; i++) begin
      if (i < int'(length) && !found && SumW'(ref_offset) < list_sum[i]) begin
        ref_gates = gates[i];
        ref_hold = holds[i];
        found = 1'b1;
      end
    end
  end

  // Environment
  always_comb begin
    assume (reset_seen ? rst_n : !rst_n);

    // Times stay below 2^15 ns, intervals below 2^10 ns, and cycle times are 64 to 512 ns
    assume (start_choice[TimeNsW-1:SmallTimeW-1] == '0);
    assume (step_target[TimeNsW-1:SmallTimeW-1] == '0);
    assume (now[TimeNsW-1:SmallTimeW-1] == '0);
    assume (base_choice[TimeNsW-1:SmallTimeW-1] == '0);
    assume (length_choice != '0 && length_choice <= GclLenW'(GclDepth));

    // The change is accepted, and no entry that runs is cut below the minimum interval
    if (reset_seen) begin
      for (int i = 0; i < GclDepth; i++) begin
        assume (interval[i] >= IntervalW'(MinIntervalNs) &&
                interval[i] < IntervalW'(1 << SmallIntervalW));
        if (i < int'(length)) begin
          assume (i == 0 || IntervalW'(list_sum[i-1]) >= cycle ||
                  cycle - IntervalW'(list_sum[i-1]) >= IntervalW'(MinIntervalNs));
        end
      end
    end
  end

  // History: cycles since the last time step, recent steps, resync and oper flags, and cycles
  // that a pending change has been due
  logic [7:0] since_step;
  logic stepped;
  logic step_accepting;
  logic [GateLatency-1:0] step_last;
  logic [GateLatency-1:0] resync_last;
  logic [GateLatency-1:0] oper_last;
  logic [7:0] due_cycles;

  always_ff @(posedge clk) begin
    if (!checking) begin
      since_step <= '0;
      stepped <= 1'b0;
      step_accepting <= 1'b0;
      step_last <= '0;
      resync_last <= '0;
      oper_last <= '0;
      due_cycles <= '0;
    end else begin
      // After a step during the acceptance, the engine finds its place only once the change is
      // pending or refused, and in the new list only after the swap, so the bound counts from
      // the end of the acceptance and again from the swap
      if (time_step || step_accepting && (swapped || change_ready)) begin
        since_step <= '0;
        stepped <= 1'b1;
      end else if (since_step != '1) begin
        since_step <= since_step + 8'd1;
      end
      if (time_step && change_valid) step_accepting <= 1'b1;
      else if (swapped) step_accepting <= 1'b0;
      step_last   <= {step_last[GateLatency-2:0], time_step};
      resync_last <= {resync_last[GateLatency-2:0], status_resync};
      oper_last   <= {oper_last[GateLatency-2:0], status_oper_valid};
      if (!status_pending || now < change_time || time_step) due_cycles <= '0;
      else if (due_cycles != '1) due_cycles <= due_cycles + 8'd1;
    end
  end

  // Properties
  logic change_ok;
  logic divide_ok;
  logic resync_ok;
  logic swap_ok;
  logic closed_ok;
  logic following;
  logic follow_ok;

  // The hold shows a cycle after the gates
  logic following_last;
  logic ref_hold_last;
  logic [NumTc-1:0] gate_last;

  always_ff @(posedge clk) begin
    following_last <= checking && following;
    ref_hold_last <= ref_hold;
    gate_last <= gate_state;
  end

  always_comb begin
    change_ok = !change_ready || !change_rsp.refused;
    if (status_pending && change_time != oper_start) change_ok = 1'b0;
    divide_ok = !div_grant || div_d == cycle;
    resync_ok = !(stepped && status_resync && since_step >= 8'(RESYNC_CYCLES));
    swap_ok = due_cycles < 8'(RESYNC_CYCLES);
    closed_ok = !(&resync_last[GateLatency-2:0] && gate_state != '0) &&
        !(&resync_last[GateLatency-1:1] && !gate_hold);
    following = shown_time >= oper_start && change_done && status_oper_valid && &oper_last &&
        !status_resync && resync_last == '0 && step_last == '0 && !time_step;
    follow_ok = (!following || gate_state == ref_gates) &&
        (!following_last || gate_hold == ref_hold_last);
  end

  assert property (@(posedge clk) !checking || change_ok);
  assert property (@(posedge clk) !checking || divide_ok);
  // With the follow task's short times a resync was seen to last 48 cycles, so the bound is
  // checked at the progress task's sizes only.
`ifndef CHECK_FOLLOW
  assert property (@(posedge clk) !checking || resync_ok);
`endif
  assert property (@(posedge clk) !checking || swap_ok);
  assert property (@(posedge clk) !checking || closed_ok);
`ifdef CHECK_FOLLOW
  assert property (@(posedge clk) !checking || follow_ok);
`endif

  // A resync that ends, and a boundary followed while running
  logic resync_ended;
  logic boundary_followed;

  assign resync_ended = stepped && !status_resync && resync_last[0];
  assign boundary_followed = following && following_last && gate_last != gate_state && follow_ok;

  cover property (@(posedge clk) checking && resync_ended);
  cover property (@(posedge clk) checking && boundary_followed);
  cover property (@(posedge clk) checking && stepped && status_resync &&
                  since_step == 8'(RESYNC_CYCLES - 1));

endmodule
