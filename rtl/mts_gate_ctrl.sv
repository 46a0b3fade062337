// 802.1Qbv gate control of one port: three gate engine copies, their voted requests to the
// store and the divider, the voted gate states and MAC hold, and the absolute close time of every
// class with the next Set-And-Hold-MAC time.
//
// The close time of an open class is the end of the running entry plus the entry's stored open run,
// and that of a closed class is the end of the entry. The next hold time is built as the close time
// of a ninth class that only a Set-And-Hold-MAC entry closes. While a change is pending, with or
// without a running list, a time past the change time is cut to the change time plus the time the
// class stays open in the new list from its entry 0. In an extended last old cycle the stored runs
// do not hold past the cycle end, so times stop there, and past it every time is the end of the
// running entry. In the cycles ahead of the last old one a saturated run stops at the change time
// less the extension. These times are computed from the voted state in two stages, so they change
// in the same cycle as the gate states, GATE_LATENCY cycles after a boundary. The MAC hold follows
// a cycle later.
module mts_gate_ctrl
  import mts_pkg::*;
  import mts_gcl_pkg::*;
(
    input logic clk,
    /* verilator lint_off SYNCASYNCNET */
    // The assertions' disable iff reads the reset as well, never a flop.
    input logic rst_n,
    /* verilator lint_on SYNCASYNCNET */

    input logic cfg_gate_enable,

    input logic [TimeNsW-1:0] now_ns,
    input logic               time_step,

    // Config change from the register block
    input  logic                            change_valid,
    output logic                            change_ready,
    output gcl_change_rsp_t                 change_rsp,
    input  logic                            cancel,
    input  logic            [  TimeNsW-1:0] cfg_base,
    input  logic            [IntervalW-1:0] cfg_cycle,
    input  logic            [IntervalW-1:0] cfg_extension,
    input  logic            [  GclLenW-1:0] cfg_length,

    // Status
    output logic                 status_pending,
    output logic                 status_copy_busy,
    output logic                 status_oper_valid,
    output logic                 status_resync,
    output logic [  GclIdxW-1:0] status_entry,
    output logic [  TimeNsW-1:0] oper_start,
    output logic [IntervalW-1:0] oper_cycle,
    output logic [IntervalW-1:0] oper_extension,
    output logic [  GclLenW-1:0] oper_length,
    output logic [  TimeNsW-1:0] change_time,

    // Gates and MAC hold
    output logic [  NumTc-1:0] gate_state,
    output logic [TimeNsW-1:0] close_ns  [NumTc],
    output logic               gate_hold,
    output logic [TimeNsW-1:0] hold_ns,

    // Store
    output logic                        oper_bank,
    output logic                        pending,
    output logic                        fetch_req,
    output logic                        fetch_bank,
    output logic        [  GclIdxW-1:0] fetch_index,
    input  logic                        fetch_grant,
    input  logic                        fetch_valid,
    input  gate_entry_t                 fetch_entry,
    output logic                        pc_valid,
    input  logic                        pc_ready,
    output logic        [  GclLenW-1:0] pc_length,
    output logic        [IntervalW-1:0] pc_cycle,
    input  logic                        pc_done,
    input  logic                        pc_err_interval,
    input  gate_entry_t                 pc_entry0,
    output logic                        cb_valid,
    input  logic                        cb_ready,
    input  logic                        cb_done,

    // Shared divider
    output logic                 div_req,
    output logic                 div_use_now,
    output logic [  TimeNsW-1:0] div_a,
    output logic [  TimeNsW-1:0] div_b,
    output logic [IntervalW-1:0] div_d,
    input  logic                 div_grant,
    input  logic                 div_done,
    input  logic [IntervalW-1:0] div_remainder,
    input  logic                 div_negative,
    input  logic [  TimeNsW-1:0] div_sampled,

    // Upset injection into the gate states of one copy
    input logic       inj_valid,
    input logic [1:0] inj_copy,
    input logic [2:0] inj_bit,

    output logic evt_tmr_mismatch,
    output logic evt_swapped
);

  gate_state_t [2:0] copies;
  logic [2:0] copy_mismatch;

  // Requests of each copy, voted below
  typedef struct packed {
    logic change_ready;
    gcl_change_rsp_t change_rsp;
    logic swapped;
    logic fetch_req;
    logic fetch_bank;
    logic [GclIdxW-1:0] fetch_index;
    logic pc_valid;
    logic cb_valid;
    logic div_req;
    logic div_use_now;
    logic [TimeNsW-1:0] div_b;
    logic [IntervalW-1:0] div_d;
  } requests_t;

  // Each copy reads other fields of this vector than it drives, which Verilator takes for a loop
  /* verilator lint_off UNOPTFLAT */
  requests_t [2:0] copy_requests;
  /* verilator lint_on UNOPTFLAT */
  requests_t requests;

  for (genvar i = 0; i < 3; i++) begin : gen_copy
    logic [NumTc-1:0] flip_gates;

    assign flip_gates = inj_valid && inj_copy == 2'(i) ? NumTc'(1) << inj_bit : '0;

    mts_gate_engine u_engine (
        .clk            (clk),
        .rst_n          (rst_n),
        .copies         (copies),
        .state          (copies[i]),
        .mismatch       (copy_mismatch[i]),
        .flip_gates     (flip_gates),
        .now_ns         (now_ns),
        .time_step      (time_step),
        .change_valid   (change_valid),
        .change_ready   (copy_requests[i].change_ready),
        .change_rsp     (copy_requests[i].change_rsp),
        .cancel         (cancel),
        .cfg_base       (cfg_base),
        .cfg_cycle      (cfg_cycle),
        .cfg_extension  (cfg_extension),
        .cfg_length     (cfg_length),
        .swapped        (copy_requests[i].swapped),
        .fetch_req      (copy_requests[i].fetch_req),
        .fetch_bank     (copy_requests[i].fetch_bank),
        .fetch_index    (copy_requests[i].fetch_index),
        .fetch_grant    (fetch_grant),
        .fetch_valid    (fetch_valid),
        .fetch_entry    (fetch_entry),
        .pc_valid       (copy_requests[i].pc_valid),
        .pc_ready       (pc_ready),
        .pc_done        (pc_done),
        .pc_err_interval(pc_err_interval),
        .pc_entry0      (pc_entry0),
        .cb_valid       (copy_requests[i].cb_valid),
        .cb_ready       (cb_ready),
        .cb_done        (cb_done),
        .div_req        (copy_requests[i].div_req),
        .div_use_now    (copy_requests[i].div_use_now),
        .div_b          (copy_requests[i].div_b),
        .div_d          (copy_requests[i].div_d),
        .div_grant      (div_grant),
        .div_done       (div_done),
        .div_remainder  (div_remainder),
        .div_negative   (div_negative),
        .div_sampled    (div_sampled)
    );
  end

  // The register block holds these while a change is being accepted
  assign pc_length = cfg_length;
  assign pc_cycle  = cfg_cycle;
  assign div_a     = cfg_base;

  mts_tmr_vote #(
      .WIDTH($bits(requests_t))
  ) u_request_vote (
      .a    (copy_requests[0]),
      .b    (copy_requests[1]),
      .c    (copy_requests[2]),
      .voted(requests)
  );

  assign change_ready = requests.change_ready;
  assign change_rsp = requests.change_rsp;
  assign evt_swapped = requests.swapped;
  assign fetch_req = requests.fetch_req;
  assign fetch_bank = requests.fetch_bank;
  assign fetch_index = requests.fetch_index;
  assign pc_valid = requests.pc_valid;
  assign cb_valid = requests.cb_valid;
  assign div_req = requests.div_req;
  assign div_use_now = requests.div_use_now;
  assign div_b = requests.div_b;
  assign div_d = requests.div_d;

  assign evt_tmr_mismatch = |copy_mismatch;

  // Voted state for the outputs
  /* verilator lint_off UNUSEDSIGNAL */
  // Most of the state is the engines' own business.
  gate_state_t out;
  /* verilator lint_on UNUSEDSIGNAL */

  mts_tmr_vote #(
      .WIDTH(GateStateW)
  ) u_state_vote (
      .a    (copies[0]),
      .b    (copies[1]),
      .c    (copies[2]),
      .voted(out)
  );

  assign oper_bank = out.bank;
  assign pending = out.pending;
  assign status_pending = out.pending;
  assign status_copy_busy = out.copy_request || out.copy_wait;
  assign status_oper_valid = out.oper_valid;
  assign status_resync = out.oper_valid && (!out.show || out.mode != ModeRun);
  assign status_entry = out.entry;
  assign oper_cycle = out.cycle;
  assign oper_extension = out.extension;
  assign oper_length = out.length;
  assign change_time = out.change_time;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) oper_start <= '0;
    else if (evt_swapped) oper_start <= out.change_time;
  end

  // Gate enable, delayed to meet the engine's output stages
  logic enable_early;
  logic enable;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      enable_early <= 1'b0;
      enable <= 1'b0;
    end else begin
      enable_early <= cfg_gate_enable;
      enable <= enable_early;
    end
  end

  assign gate_state = enable ? out.shown : '1;

  // MAC hold, one cycle after the gate states. It crosses into the transmit domain, so it leaves
  // from a flop: the AND of the enable and the voted hold can pulse when both change in one cycle.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) gate_hold <= 1'b0;
    else gate_hold <= enable && out.mac_hold_shown;
  end

  // Change time plus the time each class stays open in the new list from its entry 0, in
  // 16-bit steps. Change time and new list stay put while the change is pending, so these
  // sums are ready a few cycles after arming, and until then a close time past the change
  // time is cut to the change time itself.
  // Lane NumTc carries the next hold time. Its gate is open in every entry that is running, and
  // in the new list's entry 0 unless that entry holds.
  localparam int Lanes = NumTc + 1;

  logic [Lanes-1:0] lane_open;
  logic [Lanes-1:0][OpenRunW-1:0] lane_run;
  logic [Lanes-1:0] new_lane_open;
  logic [Lanes-1:0][OpenRunW-1:0] new_lane_run;

  assign lane_open = {1'b1, out.gates};
  assign lane_run = {out.hold_run, out.run};
  assign new_lane_open = {!out.new_first.hold, out.new_first.gates};
  assign new_lane_run = {out.new_first.hold_run, out.new_first.run};

  logic [2:0] pending_age;
  logic [IntervalW-1:0] new_first_end;
  logic [Lanes-1:0][IntervalW:0] new_open;

  // Open run added to a 32-bit time
  // The upper byte of the run and the upper half of the time are added beside the low byte, and
  // picked by its carry, because a plain add after the vote is a ripple chain that misses the
  // clock.
  function automatic logic [IntervalW:0] add_run(input logic [31:0] base,
                                                 input logic [OpenRunW-1:0] run);
    logic [ 8:0] low;
    logic [ 8:0] middle;
    logic [ 8:0] middle_carry;
    logic [15:0] high_next;
    low = {1'b0, base[7:0]} + {1'b0, run[7:0]};
    middle = {1'b0, base[15:8]} + {1'b0, run[15:8]};
    middle_carry = {1'b0, base[15:8]} + {1'b0, run[15:8]} + 9'd1;
    if (low[8]) middle = middle_carry;
    high_next = base[31:16] + 16'd1;
    return {middle[8] && &base[31:16], middle[8] ? high_next : base[31:16], middle[7:0], low[7:0]};
  endfunction

  logic [TimeNsW-1:0] open_base;
  logic [Lanes-1:0][15:0] open_low;
  logic [Lanes-1:0] open_low_carry;
  logic [Lanes-1:0][IntervalW:16] open_upper;
  logic [TimeNsW-1:16] low_base;
  logic [Lanes-1:0][31:0] open_word;
  logic [Lanes-1:0][1:0] open_high_add;
  logic [31:0] word_base;
  logic [Lanes-1:0][TimeNsW-1:0] change_close;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) pending_age <= '0;
    else if (!out.pending) pending_age <= '0;
    else if (pending_age != 3'd7) pending_age <= pending_age + 3'd1;
  end

  // The new list's entry 0 ends at its cycle time at the latest. The compare is a cycle ahead of
  // the select, which is fine because both stay put while the change is pending.
  logic new_first_short;

  always_ff @(posedge clk) begin
    new_first_short <= out.new_first.end_offset < out.new_cycle;
    new_first_end <= new_first_short ? out.new_first.end_offset : out.new_cycle;
  end

  always_ff @(posedge clk) begin
    open_base <= out.change_time;
    low_base  <= open_base[TimeNsW-1:16];
    word_base <= low_base[TimeNsW-1:32];
    for (int c = 0; c < Lanes; c++) begin
      logic [16:0] word_sum;
      new_open[c] <= new_lane_open[c] ? add_run(new_first_end, new_lane_run[c]) : '0;
      {open_low_carry[c], open_low[c]} <= {1'b0, open_base[15:0]} + {1'b0, new_open[c][15:0]};
      open_upper[c] <= new_open[c][IntervalW:16];
      word_sum = {1'b0, low_base[31:16]} + {1'b0, open_upper[c][31:16]} + 17'(open_low_carry[c]);
      open_word[c] <= {word_sum[15:0], open_low[c]};
      open_high_add[c] <= 2'(open_upper[c][IntervalW]) + 2'(word_sum[16]);
      change_close[c] <= {word_base + 32'(open_high_add[c]), open_word[c]};
    end
  end

  // Change time less the old list's extension, in two steps and a delay. The last old cycle cannot
  // start before this time less the cycle time, so an extended one leaves the cut list no earlier
  // than here, while a saturated run follows the cut list past it. The middle and high words are
  // formed for both borrows, so the value is ready a cycle before the second stage takes it, when
  // the first stage compares with it.
  logic [15:0] early_low;
  logic early_low_borrow;
  logic [15:0] early_middle;
  logic early_middle_borrow;
  logic [15:0] early_middle_less;
  logic early_middle_less_borrow;
  logic [TimeNsW-1:32] early_change_high;
  logic [TimeNsW-1:32] early_change_high_less;
  logic early_word_borrow;
  logic [TimeNsW-1:0] early_next;
  logic [TimeNsW-1:0] early_cut;

  always_ff @(posedge clk) begin
    {early_low_borrow, early_low} <= {1'b0, out.change_time[15:0]} - {1'b0, out.extension[15:0]};
    {early_middle_borrow, early_middle} <= {1'b0, out.change_time[31:16]} -
        {1'b0, out.extension[31:16]};
    {early_middle_less_borrow, early_middle_less} <= {1'b0, out.change_time[31:16]} -
        {1'b0, out.extension[31:16]} - 17'd1;
    early_change_high <= out.change_time[TimeNsW-1:32];
    early_change_high_less <= out.change_time[TimeNsW-1:32] - 32'd1;
    early_next <= {
      early_word_borrow ? early_change_high_less : early_change_high,
      early_low_borrow ? early_middle_less : early_middle,
      early_low
    };
    early_cut <= early_next;
  end

  assign early_word_borrow = early_low_borrow ? early_middle_less_borrow : early_middle_borrow;

  // Close times, first stage: entry end plus the open run
  // Bits 63:16 of each close time are compared here with those of the cut times that the second
  // stage will hold. We compare the entry end and the entry end with the run's carries into bits
  // 16 and 32, and let the carries pick, so the second stage compares only the low 16 bits. A
  // 64-bit compare and the select behind it in the second stage missed the clock at full size.
  typedef struct packed {
    logic greater;
    logic equal;
  } order_t;

  typedef struct packed {
    order_t top;
    order_t high;
    order_t middle;
  } upper_order_t;

  // Order of two 16-bit words
  function automatic order_t order_of(input logic [15:0] value, input logic [15:0] cut);
    return '{greater: value > cut, equal: value == cut};
  endfunction

  // Order of bits 63:16 of a close time against a cut
  function automatic upper_order_t upper_order(
      input logic [TimeNsW-1:16] cut, input logic [TimeNsW-1:16] entry_end,
      input logic [31:0] entry_end_high_next, input logic valid, input logic carry_middle,
      input logic carry_high);
    upper_order_t order;
    if (!valid) begin
      order.top = order_of('1, cut[63:48]);
      order.high = order_of('1, cut[47:32]);
      order.middle = order_of('1, cut[31:16]);
    end else begin
      order.top = carry_high ? order_of(entry_end_high_next[31:16], cut[63:48]) :
          order_of(entry_end[63:48], cut[63:48]);
      order.high = carry_high ? order_of(entry_end_high_next[15:0], cut[47:32]) :
          order_of(entry_end[47:32], cut[47:32]);
      order.middle = carry_middle ? order_of(entry_end[31:16] + 16'd1, cut[31:16]) :
          order_of(entry_end[31:16], cut[31:16]);
    end
    return order;
  endfunction

  // Carry of an open run into bit 16 of the time
  function automatic logic run_carry(input logic [15:0] base, input logic [OpenRunW-1:0] run);
    return {1'b0, base} + {1'b0, run} > 17'hFFFF;
  endfunction

  // Close time later than a cut
  function automatic logic above(input upper_order_t order, input logic [15:0] close_low,
                                 input logic [15:0] cut_low);
    return order.top.greater || order.top.equal && (order.high.greater || order.high.equal &&
        (order.middle.greater || order.middle.equal && close_low > cut_low));
  endfunction

  logic [Lanes-1:0][TimeNsW-1:0] close_early;
  upper_order_t [Lanes-1:0] cut_order;
  upper_order_t [Lanes-1:0] early_order;
  logic [Lanes-1:0] early_lane;
  logic cut_enable;
  logic cut_ready;
  logic enable_close;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      close_early <= '1;
      cut_order <= '0;
      early_order <= '0;
      early_lane <= '0;
      cut_enable <= 1'b0;
      cut_ready <= 1'b0;
      enable_close <= 1'b0;
    end else begin
      cut_enable <= out.pending;
      cut_ready <= pending_age == 3'd7 && !(out.extended && !out.stretch);
      // Taken beside enable_early, because the close times have one register stage more to go
      // than the gate states and the hold, and a change of GATE_ENABLE must reach all of them
      // in one cycle
      enable_close <= cfg_gate_enable;
      for (int c = 0; c < Lanes; c++) begin
        logic [IntervalW:0] low_sum;
        logic add;
        logic carry_middle;
        logic carry_high;
        low_sum = add_run(out.entry_end[31:0], lane_run[c]);
        add = out.show && lane_open[c] && !out.stretch;
        carry_middle = add && run_carry(out.entry_end[15:0], lane_run[c]);
        carry_high = add && low_sum[IntervalW];
        early_lane[c] <= out.before_last && out.extension != '0 && lane_run[c] == OpenRunCap;
        if (!out.oper_valid) close_early[c] <= '1;
        else if (add) begin
          close_early[c] <= {
            low_sum[IntervalW] ? out.entry_end_high_next : out.entry_end[63:32], low_sum[31:0]
          };
        end else close_early[c] <= out.entry_end;
        cut_order[c] <= out.extended && !out.stretch ? upper_order(
            out.cycle_end[63:16],
            out.entry_end[63:16],
            out.entry_end_high_next,
            out.oper_valid,
            carry_middle,
            carry_high
        ) : upper_order(
            out.change_time[63:16],
            out.entry_end[63:16],
            out.entry_end_high_next,
            out.oper_valid,
            carry_middle,
            carry_high
        );
        early_order[c] <= upper_order(
            early_next[63:16],
            out.entry_end[63:16],
            out.entry_end_high_next,
            out.oper_valid,
            carry_middle,
            carry_high
        );
      end
    end
  end

  // Second stage: the cut at the change time, or in an extended cycle at its cycle end, which
  // comes first. The time to cut at is picked a stage ahead, so each lane compares its low bits
  // with it and with the early cut of a saturated run.
  logic [TimeNsW-1:0] cut_time_q;
  logic [Lanes-1:0][TimeNsW-1:0] lane_close;

  always_ff @(posedge clk) cut_time_q <= out.extended && !out.stretch ? out.cycle_end :
      out.change_time;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lane_close <= '1;
    end else begin
      for (int c = 0; c < Lanes; c++) begin
        logic later;
        logic early_later;
        later = above(cut_order[c], close_early[c][15:0], cut_time_q[15:0]);
        early_later = above(early_order[c], close_early[c][15:0], early_cut[15:0]);
        if (!enable_close) lane_close[c] <= '1;
        else if (early_lane[c] && early_later) lane_close[c] <= early_cut;
        else if (cut_enable && later) lane_close[c] <= cut_ready ? change_close[c] : cut_time_q;
        else lane_close[c] <= close_early[c];
      end
    end
  end

  always_comb begin
    for (int c = 0; c < NumTc; c++) close_ns[c] = lane_close[c];
  end

  assign hold_ns = lane_close[NumTc];

`ifndef SYNTHESIS
  // Register block holds a change request until answered
  logic [TimeNsW+2*IntervalW+GclLenW-1:0] change_payload;

  assign change_payload = {cfg_base, cfg_cycle, cfg_extension, cfg_length};

  assert property (@(posedge clk) disable iff (!rst_n)
      change_valid && !change_ready |=> change_valid && $stable(
      change_payload
  ));

  // A change is armed only by a passed check, and a swap takes only an armed change
  assert property (@(posedge clk) disable iff (!rst_n) !$past(
      out.pending
  ) && out.pending |-> $past(
      change_ready && !change_rsp.refused
  ));
  assert property (@(posedge clk) disable iff (!rst_n) evt_swapped |-> out.pending);

  // Close times never fall while the entry, the pending change, its extension and the enable
  // stay put
  logic [TimeNsW+4:0] entry_key;

  assign entry_key = {
    out.pending, out.extended, out.before_last, out.stretch, out.show, out.entry_end
  };

  // Past values are kept at module level, because the simulator used for coverage takes the
  // past of a signal in a generate loop from its first instance.
  logic [TimeNsW-1:0] close_past[Lanes];

  always_ff @(posedge clk) begin
    for (int c = 0; c < Lanes; c++) close_past[c] <= lane_close[c];
  end

  for (genvar c = 0; c < Lanes; c++) begin : gen_close_check
    assert property (@(posedge clk) disable iff (!rst_n) $stable(
        entry_key
    ) && $past(
        $stable(entry_key)
    ) && $past(
        $stable(entry_key), 2
    ) && $stable(
        enable
    ) && $past(
        $stable(enable)
    ) && out.oper_valid && $past(
        out.oper_valid, 3
    ) |-> lane_close[c] >= close_past[c]);
  end

  // The hold shows only with a running list and the gates driven by it
  assert property (@(posedge clk) disable iff (!rst_n) gate_hold |-> $past(enable) && $past(
      out.oper_valid, 3
  ));
`endif

endmodule
