// One copy of a port's 802.1Qbv gate engine: its state register, its own voter over the three
// copies and its own next-state logic, so an upset in one copy is outvoted on the next cycle.
//
// The engine steps through the oper list by comparing the PTP time with the end of the running
// entry. Every sum it needs at a boundary (the next entry's end, the next cycle, the change
// time's first entry) is kept ready by three-stage adders fed from the voted state, and the
// entry after the running one is fetched from the store as the running one starts. A config
// change, a time step and the copy-back request are sequenced here as well.
(* keep_hierarchy *)
module mts_gate_engine
  import mts_pkg::*;
  import mts_gcl_pkg::*;
(
    input logic clk,
    /* verilator lint_off SYNCASYNCNET */
    // The assertions' disable iff reads the reset as well, never a flop.
    input logic rst_n,
    /* verilator lint_on SYNCASYNCNET */

    input  gate_state_t [      2:0] copies,
    output gate_state_t             state,
    output logic                    mismatch,
    input  logic        [NumTc-1:0] flip_gates,

    input logic [TimeNsW-1:0] now_ns,
    input logic               time_step,

    // Config change from the register block
    input  logic                            change_valid,
    // The three copies' outputs meet in one vector of the gate control, which Verilator
    // takes for a loop through these ports; synthesis lint finds none.
    /* verilator lint_off UNOPTFLAT */
    output logic                            change_ready,
    output gcl_change_rsp_t                 change_rsp,
    /* verilator lint_on UNOPTFLAT */
    input  logic                            cancel,
    input  logic            [  TimeNsW-1:0] cfg_base,
    input  logic            [IntervalW-1:0] cfg_cycle,
    input  logic            [IntervalW-1:0] cfg_extension,
    input  logic            [  GclLenW-1:0] cfg_length,
    output logic                            swapped,

    // Store
    output logic                      fetch_req,
    output logic                      fetch_bank,
    output logic        [GclIdxW-1:0] fetch_index,
    input  logic                      fetch_grant,
    input  logic                      fetch_valid,
    input  gate_entry_t               fetch_entry,

    output logic        pc_valid,
    input  logic        pc_ready,
    input  logic        pc_done,
    input  logic        pc_err_interval,
    input  gate_entry_t pc_entry0,

    output logic cb_valid,
    input  logic cb_ready,
    input  logic cb_done,

    // Shared divider
    output logic                 div_req,
    output logic                 div_use_now,
    output logic [  TimeNsW-1:0] div_b,
    output logic [IntervalW-1:0] div_d,
    input  logic                 div_grant,
    input  logic                 div_done,
    input  logic [IntervalW-1:0] div_remainder,
    input  logic                 div_negative,
    input  logic [  TimeNsW-1:0] div_sampled
);

  gate_state_t voted;
  gate_state_t next_state;

  function automatic logic [GateModes-1:0] onehot(input gate_mode_e mode);
    return GateModes'(1) << mode;
  endfunction

  // State register and own voter
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state <= '0;
      state.mode_onehot <= onehot(ModeIdle);
      state.shown_early <= '1;
      state.shown <= '1;
      state.gates <= '1;
    end else begin
      state <= next_state;
      state.gates <= next_state.gates ^ flip_gates;
    end
  end

  mts_tmr_vote #(
      .WIDTH(GateStateW)
  ) u_vote (
      .a    (copies[0]),
      .b    (copies[1]),
      .c    (copies[2]),
      .voted(voted)
  );

  assign mismatch = state != voted;

  // Fetch return, registered in every copy. The store sends the word to all engine copies of
  // every port, so each copy takes it into a register of its own before any logic. The word is
  // taken in every cycle and read only with fetch_returned, because a load enable from the
  // port's fetch_valid fanned out to every bit of three copies and missed the clock.
  logic fetch_returned;
  gate_entry_t fetch_word;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) fetch_returned <= 1'b0;
    else fetch_returned <= fetch_valid;
  end

  always_ff @(posedge clk) fetch_word <= fetch_entry;

  // Boundary compares: the time against an end by 16-bit quarters, combined a cycle later. The
  // time arrives late in the cycle, so no compare after it is wider than 16 bits.
  typedef struct packed {
    logic top_greater;
    logic top_equal;
    logic high_greater;
    logic high_equal;
    logic middle_greater;
    logic middle_equal;
    logic low_reached;
  } time_order_t;

  // Order of a time against an end
  function automatic time_order_t time_order(input logic [TimeNsW-1:0] time_ns,
                                             input logic [TimeNsW-1:0] limit);
    time_order_t order;
    order.top_greater = time_ns[63:48] > limit[63:48];
    order.top_equal = time_ns[63:48] == limit[63:48];
    order.high_greater = time_ns[47:32] > limit[47:32];
    order.high_equal = time_ns[47:32] == limit[47:32];
    order.middle_greater = time_ns[31:16] > limit[31:16];
    order.middle_equal = time_ns[31:16] == limit[31:16];
    order.low_reached = time_ns[15:0] >= limit[15:0];
    return order;
  endfunction

  // Time at or past the end
  function automatic logic time_reached(input time_order_t order);
    return order.top_greater || order.top_equal && (order.high_greater || order.high_equal &&
        (order.middle_greater || order.middle_equal && order.low_reached));
  endfunction

  time_order_t entry_order;
  time_order_t change_order;
  time_order_t full_order;
  logic entry_reached;
  logic change_reached;
  logic full_reached;

  always_ff @(posedge clk) begin
    entry_order  <= time_order(now_ns, voted.entry_end);
    change_order <= time_order(now_ns, voted.change_time);
    full_order   <= time_order(now_ns, voted.full_end);
  end

  assign entry_reached  = time_reached(entry_order);
  assign change_reached = time_reached(change_order);
  assign full_reached   = time_reached(full_order);

  // A cancel is taken a cycle late, beside the change time compare. The swap of a change comes
  // one cycle after the first cycle at its change time, so a cancel written in that cycle must
  // meet the swap and lose to it rather than clear PENDING ahead of it.
  logic cancel_late;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) cancel_late <= 1'b0;
    else cancel_late <= cancel;
  end

  // Sums kept ready for the next boundary
  logic [TimeNsW-1:0] next_entry_end;
  logic [31:0] next_entry_end_high;
  logic [TimeNsW-1:0] first_entry_end;
  logic [31:0] first_entry_end_high;
  logic [TimeNsW-1:0] following_cycle_end;
  logic [TimeNsW-1:0] change_entry_end;
  logic [31:0] change_entry_end_high;
  logic [TimeNsW-1:0] change_cycle_end;
  logic [TimeNsW-1:0] extension_limit;

  logic [31:0] following_cycle_end_high;
  logic [31:0] change_cycle_end_high;
  logic [TimeNsW-1:0] next_extension_limit;

  /* verilator lint_off UNUSEDSIGNAL */
  // Only entry and cycle ends feed close times, which need the high word plus one.
  logic [31:0] extension_limit_high;
  logic [31:0] next_extension_limit_high;
  /* verilator lint_on UNUSEDSIGNAL */

  mts_gate_adder u_next_entry (
      .clk          (clk),
      .base         (voted.cycle_start),
      .offset       (voted.next.end_offset),
      .sum          (next_entry_end),
      .sum_high_next(next_entry_end_high)
  );

  mts_gate_adder u_first_entry (
      .clk          (clk),
      .base         (voted.cycle_end),
      .offset       (voted.first.end_offset),
      .sum          (first_entry_end),
      .sum_high_next(first_entry_end_high)
  );

  mts_gate_adder u_following_cycle (
      .clk          (clk),
      .base         (voted.cycle_end),
      .offset       (voted.cycle),
      .sum          (following_cycle_end),
      .sum_high_next(following_cycle_end_high)
  );

  mts_gate_adder u_change_entry (
      .clk          (clk),
      .base         (voted.change_time),
      .offset       (voted.new_first.end_offset),
      .sum          (change_entry_end),
      .sum_high_next(change_entry_end_high)
  );

  mts_gate_adder u_change_cycle (
      .clk          (clk),
      .base         (voted.change_time),
      .offset       (voted.new_cycle),
      .sum          (change_cycle_end),
      .sum_high_next(change_cycle_end_high)
  );

  mts_gate_adder u_extension (
      .clk          (clk),
      .base         (voted.cycle_end),
      .offset       (voted.extension),
      .sum          (extension_limit),
      .sum_high_next(extension_limit_high)
  );

  mts_gate_adder u_next_extension (
      .clk          (clk),
      .base         (following_cycle_end),
      .offset       (voted.extension),
      .sum          (next_extension_limit),
      .sum_high_next(next_extension_limit_high)
  );

  // The last old cycle runs on to the change time when that is within the extension. The same
  // is found for the cycle after the running one, so an extended cycle is known from its start.
  function automatic logic [2:0] compare_parts(input logic [TimeNsW-1:0] a,
                                               input logic [TimeNsW-1:0] b);
    return {a[63:32] < b[63:32], a[63:32] == b[63:32], a[31:0] <= b[31:0]};
  endfunction

  function automatic logic not_later(input logic [2:0] parts);
    return parts[2] || parts[1] && parts[0];
  endfunction

  logic [2:0] extend_parts;
  logic [2:0] change_within_parts;
  logic [2:0] next_extend_parts;
  logic [2:0] next_within_parts;
  logic extend;
  logic change_after_end;
  logic next_extend;
  logic next_after_end;

  always_ff @(posedge clk) begin
    extend_parts <= compare_parts(voted.change_time, extension_limit);
    change_within_parts <= compare_parts(voted.change_time, voted.cycle_end);
    next_extend_parts <= compare_parts(voted.change_time, next_extension_limit);
    next_within_parts <= compare_parts(voted.change_time, following_cycle_end);
  end

  assign extend = not_later(extend_parts);
  assign change_after_end = !not_later(change_within_parts);
  assign next_extend = not_later(next_extend_parts);
  assign next_after_end = !not_later(next_within_parts);

  // Entries that reach the cycle time end at the cycle end, and the last entry of the list has an
  // end offset of all ones
  logic next_cut;
  logic first_cut;
  logic new_first_cut;
  logic next_final;
  logic first_final;
  logic new_first_final;

  always_ff @(posedge clk) begin
    next_cut <= voted.next.end_offset >= voted.cycle;
    first_cut <= voted.first.end_offset >= voted.cycle;
    new_first_cut <= voted.new_first.end_offset >= voted.new_cycle;
    next_final <= &voted.next.end_offset;
    first_final <= &voted.first.end_offset;
    new_first_final <= &voted.new_first.end_offset;
  end

  // Store requests
  logic [GclIdxW:0] search_candidate;
  logic search_in_list;

  assign search_candidate = voted.search_low + (GclIdxW + 1)'((1 << voted.search_step) - 1);
  assign search_in_list   = search_candidate < (GclIdxW + 1)'(voted.length);

  always_comb begin
    fetch_req   = 1'b0;
    fetch_index = voted.entry + 1'b1;
    if (!voted.fetching) begin
      // In an extended cycle the cut entry fetches the one after it as well
      if (voted.mode_onehot[ModeRun]) begin
        fetch_req = (!voted.last || voted.extended && !voted.list_last) && !voted.next_valid;
      end
      if (voted.mode_onehot[ModeSearch]) begin
        fetch_req   = voted.search_ready && voted.search_hit;
        fetch_index = GclIdxW'(voted.search_index);
      end
      if (voted.mode_onehot[ModeEntryFetch]) begin
        fetch_req   = 1'b1;
        fetch_index = GclIdxW'(voted.search_low);
      end
    end
  end

  assign fetch_bank = voted.bank;

  assign pc_valid = voted.pc_phase == PhaseRequest;
  assign cb_valid = voted.copy_request;

  assign div_req = voted.div_claimed && !voted.div_busy;
  assign div_use_now = !voted.div_for_change;
  assign div_b = voted.div_for_change ? voted.change_time : voted.cycle_end;
  assign div_d = voted.div_for_change ? cfg_cycle : voted.cycle;

  // Config change answers
  logic refuse_pending;
  logic change_refused;

  assign refuse_pending = voted.change == CfgIdle && change_valid && voted.pending;
  assign change_refused = voted.err_length || voted.err_cycle || voted.err_interval;
  assign change_ready   = refuse_pending || voted.change == CfgFinish;

  always_comb begin
    change_rsp = '0;
    if (refuse_pending) begin
      change_rsp.refused = 1'b1;
      change_rsp.err_pending = 1'b1;
    end else begin
      change_rsp.refused = change_refused;
      change_rsp.err_length = voted.err_length;
      change_rsp.err_cycle = voted.err_cycle;
      change_rsp.err_interval = voted.err_interval;
    end
  end

  // Sequential time sums, 16 bits a cycle
  // The time turns right by 16 bits at every step, so each add takes the low word and the
  // four steps leave it in place. Picking the word by the step count put a wide select ahead of
  // the adder, which missed the clock.
  // The upper byte is added for both carries and picked by the lower one, because a 16-bit
  // ripple chain behind the voter left no margin.
  function automatic logic [16:0] add_word(input logic [15:0] value, input logic [15:0] addend,
                                           input logic carry);
    logic [8:0] low;
    logic [8:0] high;
    logic [8:0] high_carry;
    low = {1'b0, value[7:0]} + {1'b0, addend[7:0]} + 9'(carry);
    high = {1'b0, value[15:8]} + {1'b0, addend[15:8]};
    high_carry = {1'b0, value[15:8]} + {1'b0, addend[15:8]} + 9'd1;
    return {low[8] ? high_carry : high, low[7:0]};
  endfunction

  logic [15:0] offset_word;
  logic [15:0] margin_word;
  logic [16:0] start_sum;
  logic [16:0] margin_sum;
  logic [16:0] time_sum;

  assign offset_word = voted.word[1] ? '0 : voted.offset[16*voted.word[0]+:16];
  assign margin_word = voted.word == '0 ? 16'(ChangeMarginNs) : '0;

  // Each step has an adder of its own, so the mode and change selects come after the carry
  // chain instead of ahead of it.
  assign start_sum = add_word(voted.cycle_start[15:0], ~offset_word, voted.carry);
  assign margin_sum = add_word(voted.change_time[15:0], margin_word, voted.carry);
  assign time_sum = add_word(voted.change_time[15:0], offset_word, voted.carry);

  // A change is due at its time once the sums of its first entry and cycle have settled,
  // three cycles after arming
  logic change_due;

  assign change_due = voted.pending && change_reached && voted.change_age == 2'd3;

  // After a step during the acceptance we only know which list runs at the new time once the
  // change is pending and its compare has settled, so the gates stay closed until then.
  logic change_unsettled;

  assign change_unsettled = voted.change_stepped &&
      (voted.change != CfgIdle || voted.pending && voted.change_age != 2'd3);

  // Boundary conditions
  logic boundary_reached;
  logic cycle_sums_ready;

  // Past the cycle end of an extended cycle the entries run to their uncut ends. That compare has
  // settled since the entry was loaded, so an end at or just after the cycle end is not held up.
  assign boundary_reached = voted.stretch ? full_reached : entry_reached;

  // The sums of the next cycle settle 4 cycles after a cycle start, a swap or a resync. In the cut
  // entry of an extended cycle age also restarts at the return of the entry after the cut, which
  // a cancel leaves unused, so age is not consulted there.
  assign cycle_sums_ready = voted.age >= 3'd4 || voted.extended && voted.last && !voted.stretch;

  // Next state, built twice
  // Each build reads its own vote of the three copies and drives its own fields of the state
  // register, so a voted bit or a boundary decision loads only part of the next-state selects.
  // With one build these nets reach 145 and 215 loads in the full switch, too many for the
  // clock. The second build's voter keeps its hierarchy, so synthesis does not merge it with
  // the first and the builds stay apart.
  function automatic logic [GateStateW-1:0] first_build_fields();
    gate_state_t fields;
    fields = '0;
    fields.cycle = '1;
    fields.extension = '1;
    fields.length = '1;
    fields.cycle_start = '1;
    fields.cycle_end = '1;
    fields.entry = '1;
    fields.last = '1;
    fields.entry_end = '1;
    fields.entry_end_high_next = '1;
    fields.cycle_end_high_next = '1;
    return fields;
  endfunction

  localparam logic [GateStateW-1:0] FirstBuildFields = first_build_fields();

  gate_state_t [1:0] build_vote;
  gate_state_t [1:0] build_next;

  assign build_vote[0] = voted;

  (* keep_hierarchy *)
  mts_tmr_vote #(
      .WIDTH(GateStateW)
  ) u_build_vote (
      .a    (copies[0]),
      .b    (copies[1]),
      .c    (copies[2]),
      .voted(build_vote[1])
  );

  assign next_state = build_next[0] & FirstBuildFields | build_next[1] & ~FirstBuildFields;

  for (genvar b = 0; b < 2; b++) begin : gen_build
    /* verilator lint_off VARHIDDEN */
    // The build reads its own vote and writes its own next state under the names of the whole
    // engine
    gate_state_t voted;
    gate_state_t next;
    /* verilator lint_on VARHIDDEN */
    /* verilator lint_off UNOPTFLAT */
    // Part of the same false loop as the change outputs
    logic swap;
    /* verilator lint_on UNOPTFLAT */
    logic advance;
    logic new_cycle;
    logic stretch_start;
    logic resync;

    assign voted = build_vote[b];

    always_comb begin
      next = voted;
      swap = 1'b0;
      advance = 1'b0;
      new_cycle = 1'b0;
      stretch_start = 1'b0;

      next.hold = 1'b0;
      if (voted.age != 3'd7) next.age = voted.age + 3'd1;

      // Search candidate, registered ahead of the fetch request. The request reaches the store's
      // round robin and comes back as another port's grant in one cycle, so it leaves straight
      // from the state. The candidate is good the second cycle after search_low or search_step
      // changes, which search_ready tells.
      next.search_index = search_candidate;
      next.search_hit   = search_in_list;
      next.search_ready = 1'b1;
      if (voted.change_age != 2'd3) next.change_age = voted.change_age + 2'd1;

      // Output stages: all open without a list, all closed while finding the place
      next.shown_early = !voted.oper_valid ? '1 : voted.show ? voted.gates : '0;
      next.shown = voted.shown_early;

      // The MAC hold is clear without a list and set while finding the place, so no preemptible
      // octet goes out while we do not know whether a hold runs at the new time
      next.mac_hold_early = voted.oper_valid && (!voted.show || voted.mac_hold);
      next.mac_hold_shown = voted.mac_hold_early;

      // Fetch bookkeeping
      if (fetch_grant) next.fetching = 1'b1;
      if (fetch_returned) begin
        next.fetching = 1'b0;
        next.fetch_stale = 1'b0;
        if (!voted.fetch_stale && voted.mode_onehot[ModeRun]) begin
          next.next = fetch_word;
          next.next_valid = 1'b1;
          next.age = '0;
        end
      end

      // Boundaries
      if (voted.mode_onehot[ModeIdle] && change_due) swap = 1'b1;
      if (voted.mode_onehot[ModeRun]) begin
        // The change time compare never goes stale, so a swap does not wait out a hold
        if (change_due) begin
          swap = 1'b1;
        end else if (!voted.hold) begin
          if (boundary_reached) begin
            if (!voted.last) begin
              advance = voted.next_valid && voted.age >= 3'd3;
            end else if (!(voted.pending && !cancel_late && extend)) begin
              new_cycle = cycle_sums_ready;
            end else if (!voted.stretch) begin
              stretch_start = 1'b1;
              if (!voted.list_last && full_reached) advance = voted.next_valid && voted.age >= 3'd3;
            end
          end else if (voted.last || voted.next_valid && voted.age >= 3'd3) begin
            // Gates reopen after a time step once the engine is in the running entry and
            // ready for its end
            if (!change_unsettled) next.show = 1'b1;
          end
        end
      end

      // Past the cycle end of an extended cycle the running entry goes on to its own end. Close
      // times then take no open run, so the high word plus one is not needed.
      if (stretch_start) begin
        next.stretch = 1'b1;
        next.entry_end = voted.full_end;
        next.last = voted.list_last;
      end

      if (advance) begin
        next.entry = voted.entry + 1'b1;
        if (voted.stretch || stretch_start || !next_cut) begin
          next.entry_end = next_entry_end;
          next.entry_end_high_next = next_entry_end_high;
        end else begin
          next.entry_end = voted.cycle_end;
          next.entry_end_high_next = voted.cycle_end_high_next;
        end
        next.full_end = next_entry_end;
        next.list_last = next_final;
        next.gates = voted.next.gates;
        next.run = voted.next.run;
        next.mac_hold = voted.next.hold;
        next.hold_run = voted.next.hold_run;
        next.last = voted.stretch || stretch_start ? next_final : next_cut;
        next.next_valid = 1'b0;
        next.hold = 1'b1;
      end

      if (new_cycle) begin
        next.cycle_start = voted.cycle_end;
        next.cycle_end = following_cycle_end;
        next.cycle_end_high_next = following_cycle_end_high;
        next.entry = '0;
        if (first_cut) begin
          next.entry_end = following_cycle_end;
          next.entry_end_high_next = following_cycle_end_high;
        end else begin
          next.entry_end = first_entry_end;
          next.entry_end_high_next = first_entry_end_high;
        end
        next.full_end = first_entry_end;
        next.list_last = first_final;
        next.gates = voted.first.gates;
        next.run = voted.first.run;
        next.mac_hold = voted.first.hold;
        next.hold_run = voted.first.hold_run;
        next.last = first_cut;
        next.extended = voted.pending && next_extend && next_after_end;
        next.before_last = voted.pending && !next_extend;
        next.stretch = 1'b0;
        next.next_valid = 1'b0;
        // A fetch that the cut entry of a cancelled extension started is stale
        next.fetch_stale = voted.fetching && !fetch_returned || fetch_grant;
        next.hold = 1'b1;
        next.age = '0;
      end

      // Cancelled past the cycle end. The cycles from OPER_START have moved on meanwhile, so the
      // engine finds its place as after a time step, from the cycle in which PENDING clears.
      resync = voted.mode_onehot[ModeRun] && voted.stretch && voted.pending && cancel_late && !swap;
      if (resync) begin
        next.show = 1'b0;
        next.stretch = 1'b0;
        next.next_valid = 1'b0;
        next.hold = 1'b1;
        if (voted.fetching && !fetch_returned || fetch_grant) next.fetch_stale = 1'b1;
        next.mode = ModeStep;
      end

      // Resync after a time step
      if (voted.mode_onehot[ModeStep]) begin
        if (!voted.hold && !voted.fetching && !change_unsettled) begin
          if (change_due) begin
            swap = 1'b1;
          end else if (voted.oper_valid) begin
            next.mode = ModeDivide;
          end else begin
            next.mode = ModeIdle;
          end
        end
      end
      if (voted.mode_onehot[ModeDivide]) begin
        if (!voted.div_claimed && !voted.div_busy) begin
          next.div_claimed = 1'b1;
          next.div_for_change = 1'b0;
        end
        if (div_grant && !voted.div_for_change) begin
          next.div_busy = 1'b1;
          next.mode = ModeDivideWait;
        end
      end
      if (voted.mode_onehot[ModeDivideWait]) begin
        if (div_done && !voted.div_for_change) begin
          if (voted.restart) begin
            next.restart = 1'b0;
            next.mode = ModeStep;
            next.hold = 1'b1;
          end else begin
            next.offset = div_remainder;
            next.cycle_start = div_sampled;
            next.word = '0;
            next.carry = 1'b1;
            next.mode = ModeStart;
          end
        end
      end
      if (voted.mode_onehot[ModeStart]) begin
        next.cycle_start = {start_sum[15:0], voted.cycle_start[TimeNsW-1:16]};
        next.carry = start_sum[16];
        next.word = voted.word + 1'b1;
        if (voted.word == 2'd3) begin
          next.cycle_end = next.cycle_start;
          next.age = '0;
          next.mode = ModeCycleEnd;
        end
      end
      if (voted.mode_onehot[ModeCycleEnd]) begin
        if (voted.age >= 3'd3) begin
          next.cycle_end = following_cycle_end;
          next.cycle_end_high_next = following_cycle_end_high;
          next.search_low = '0;
          next.search_step = 3'(GclIdxW - 1);
          next.search_ready = 1'b0;
          next.mode = ModeSearch;
        end
      end
      if (voted.mode_onehot[ModeSearch]) begin
        if (fetch_grant) begin
          next.mode = ModeSearchWait;
        end else if (voted.search_ready && !voted.search_hit && !voted.fetching) begin
          if (voted.search_step == '0) next.mode = ModeEntryFetch;
          else next.search_step = voted.search_step - 1'b1;
          next.search_ready = 1'b0;
        end
      end
      if (voted.mode_onehot[ModeSearchWait]) begin
        if (fetch_returned) begin
          if (fetch_word.end_offset <= voted.offset) next.search_low = voted.search_index + 1'b1;
          if (voted.search_step == '0) begin
            next.mode = ModeEntryFetch;
          end else begin
            next.search_step = voted.search_step - 1'b1;
            next.search_ready = 1'b0;
            next.mode = ModeSearch;
          end
        end
      end
      if (voted.mode_onehot[ModeEntryFetch] && fetch_grant) next.mode = ModeEntryWait;
      if (voted.mode_onehot[ModeEntryWait]) begin
        if (fetch_returned) begin
          next.next  = fetch_word;
          next.entry = GclIdxW'(voted.search_low);
          next.age   = '0;
          next.mode  = ModeEnter;
        end
      end
      if (voted.mode_onehot[ModeEnter]) begin
        if (voted.age >= 3'd3) begin
          if (next_cut) begin
            next.entry_end = voted.cycle_end;
            next.entry_end_high_next = voted.cycle_end_high_next;
          end else begin
            next.entry_end = next_entry_end;
            next.entry_end_high_next = next_entry_end_high;
          end
          next.full_end = next_entry_end;
          next.list_last = next_final;
          next.gates = voted.next.gates;
          next.run = voted.next.run;
          next.mac_hold = voted.next.hold;
          next.hold_run = voted.next.hold_run;
          next.last = next_cut;
          next.next_valid = 1'b0;
          next.hold = 1'b1;
          next.mode = ModeRun;
        end
      end

      // Divider results for a config change
      if (div_grant && voted.div_for_change) begin
        next.div_busy  = 1'b1;
        next.div_phase = PhaseWait;
      end
      if (div_done) begin
        next.div_busy = 1'b0;
        next.div_claimed = 1'b0;
      end

      // Oper bank swap at the change time
      if (swap) begin
        next.bank = !voted.bank;
        next.cycle = voted.new_cycle;
        next.extension = voted.new_extension;
        next.length = voted.new_length;
        next.cycle_start = voted.change_time;
        next.cycle_end = change_cycle_end;
        next.cycle_end_high_next = change_cycle_end_high;
        next.entry = '0;
        if (new_first_cut) begin
          next.entry_end = change_cycle_end;
          next.entry_end_high_next = change_cycle_end_high;
        end else begin
          next.entry_end = change_entry_end;
          next.entry_end_high_next = change_entry_end_high;
        end
        next.full_end = change_entry_end;
        next.list_last = new_first_final;
        next.gates = voted.new_first.gates;
        next.run = voted.new_first.run;
        next.mac_hold = voted.new_first.hold;
        next.hold_run = voted.new_first.hold_run;
        next.first = voted.new_first;
        next.last = new_first_cut;
        next.extended = 1'b0;
        next.before_last = 1'b0;
        next.stretch = 1'b0;
        next.pending = 1'b0;
        next.oper_valid = 1'b1;
        next.next_valid = 1'b0;
        next.fetch_stale = voted.fetching && !fetch_returned || fetch_grant;
        next.hold = 1'b1;
        next.age = '0;
        next.copy_request = 1'b1;
        next.change_stepped = 1'b0;
        if (voted.mode_onehot[ModeStep] || voted.change_stepped) begin
          next.show = 1'b0;
          next.mode = ModeDivide;
        end else begin
          next.show = 1'b1;
          next.mode = ModeRun;
        end
      end

      // Copy-back handshake
      if (cb_ready) begin
        next.copy_request = 1'b0;
        next.copy_wait = 1'b1;
      end
      if (cb_done) next.copy_wait = 1'b0;

      // Time step: gates close until the engine has found its place
      if (time_step && (voted.oper_valid || voted.pending)) begin
        next.show = 1'b0;
        next.next_valid = 1'b0;
        next.extended = 1'b0;
        next.before_last = 1'b0;
        next.stretch = 1'b0;
        next.hold = 1'b1;
        if (voted.fetching && !fetch_returned || fetch_grant) next.fetch_stale = 1'b1;
        if (next.mode == ModeDivideWait) next.restart = 1'b1;
        else if (next.mode != ModeDivide) next.mode = ModeStep;
      end

      // A step during the acceptance or the first pending cycles can pass the change time before
      // its compare has settled. We keep a flag until the compare is seen, so a late swap finds
      // its place in the new list instead of starting entry 0 at the change time.
      if (voted.pending && voted.change_age == 2'd3 && !change_reached) next.change_stepped = 1'b0;
      if (time_step && !swap && (voted.pending || voted.change != CfgIdle)) begin
        next.change_stepped = 1'b1;
      end

      // Config change: checks, precompute and change time
      unique case (voted.change)
        CfgIdle: begin
          if (change_valid && !voted.pending) begin
            next.change_time = now_ns;
            next.change_stepped = time_step && !swap;
            next.err_length = cfg_length == '0 || cfg_length > GclLenW'(GclDepth);
            next.err_cycle = cfg_cycle < IntervalW'(MinIntervalNs);
            next.err_interval = 1'b0;
            next.word = '0;
            next.carry = 1'b0;
            next.change = CfgMargin;
          end
        end
        CfgMargin: begin
          next.change_time = {margin_sum[15:0], voted.change_time[TimeNsW-1:16]};
          next.carry = margin_sum[16];
          next.word = voted.word + 1'b1;
          if (voted.word == 2'd3) next.change = CfgStart;
        end
        CfgStart: begin
          next.pc_phase = cfg_length != '0 ? PhaseRequest : PhaseNone;
          next.div_phase = voted.err_length || voted.err_cycle ? PhaseNone : PhaseRequest;
          next.change = CfgWait;
        end
        CfgWait: begin
          if (pc_ready) next.pc_phase = PhaseWait;
          if (pc_done) begin
            next.pc_phase = PhaseNone;
            next.err_interval = pc_err_interval;
            next.new_first = pc_entry0;
          end
          if (voted.div_phase == PhaseRequest && !voted.div_claimed && !voted.div_busy &&
              !voted.mode_onehot[ModeDivide]) begin
            next.div_claimed = 1'b1;
            next.div_for_change = 1'b1;
          end
          if (div_done && voted.div_for_change) begin
            next.div_phase = PhaseNone;
            next.offset = div_remainder;
            next.negative = div_negative;
          end
          if (voted.pc_phase == PhaseNone && voted.div_phase == PhaseNone) begin
            if (voted.err_length || voted.err_cycle) begin
              next.change = CfgFinish;
            end else if (voted.negative) begin
              next.word   = '0;
              next.carry  = 1'b0;
              next.change = CfgTime;
            end else begin
              next.change_time = cfg_base;
              next.change = CfgFinish;
            end
          end
        end
        CfgTime: begin
          next.change_time = {time_sum[15:0], voted.change_time[TimeNsW-1:16]};
          next.carry = time_sum[16];
          next.word = voted.word + 1'b1;
          if (voted.word == 2'd3) next.change = CfgFinish;
        end
        CfgFinish: begin
          if (!change_refused) begin
            next.pending = 1'b1;
            next.new_cycle = cfg_cycle;
            next.new_extension = cfg_extension;
            next.new_length = cfg_length;
            next.change_age = '0;
          end
          next.change = CfgIdle;
        end
        default: next.change = CfgIdle;
      endcase

      // Cancel, unless the swap takes the change in this cycle
      if (cancel_late && voted.pending && !swap) begin
        next.pending = 1'b0;

        // In the cut entry of an extended cycle the entry after the cut is no longer needed
        if (voted.extended && voted.last && !voted.stretch && !new_cycle) begin
          if (voted.fetching && !fetch_returned || fetch_grant) next.fetch_stale = 1'b1;
          next.age = 3'd7;
        end
      end

      // Armed within a cycle, an extended cycle and the cycles ahead of the last old one are known
      // once the compares of the running cycle have settled. Just after a cycle start they still
      // compare with the cycle before, so a change time within the new cycle looks past its end.
      if (voted.pending && extend && change_after_end && voted.mode_onehot[ModeRun] &&
          next.mode == ModeRun && voted.cycle_age >= 3'd4) begin
        next.extended = 1'b1;
      end
      if (voted.pending && voted.mode_onehot[ModeRun] && next.mode == ModeRun &&
          voted.cycle_age >= 3'd4 && !new_cycle) begin
        next.before_last = !extend;
      end
      if (!next.pending) begin
        next.extended = 1'b0;
        next.before_last = 1'b0;
      end

      // The compares of the running cycle settle 4 cycles after its end moves. A fetch return does
      // not touch them, so this count is kept apart from age, which a return restarts.
      if (new_cycle || swap || voted.mode_onehot[ModeCycleEnd]) next.cycle_age = '0;
      else if (voted.cycle_age != 3'd7) next.cycle_age = voted.cycle_age + 3'd1;

      next.mode_onehot = onehot(next.mode);
    end

    assign build_next[b] = next;
    if (b == 0) begin : gen_swapped
      assign swapped = swap;
    end
  end

`ifndef SYNTHESIS
  // Boundary waits past the cycle end of an extended cycle
  // The entry after the cut is fetched once the extension is known, which can be too late when the
  // change is armed within the cut entry, so the engine may wait at the end of the cut entry until
  // that entry has returned and its sums have settled. Each entry after it then starts late and
  // fetches its own next entry late. At higher increments its interval need not cover that, so it
  // may wait as well, but for fewer cycles than the entry before. The chain ends at the first
  // boundary without a wait, and every other boundary must not wait at all.
  logic boundary_due;
  logic cut_running;
  logic [7:0] wait_cycles;
  logic [7:0] previous_wait;

  logic cut_end_at_cycle_end;

  assign boundary_due = voted.mode == ModeRun && voted.show && !voted.hold && boundary_reached &&
      !voted.last && !change_due && !time_step;

  // A cut entry that ends at the cycle end starts its wait in the cycle of the stretch start
  assign cut_end_at_cycle_end = gen_build[0].stretch_start && !voted.list_last && full_reached;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cut_running   <= 1'b0;
      wait_cycles   <= '0;
      previous_wait <= '0;
    end else begin
      cut_running <= next_state.stretch && !gen_build[0].advance &&
          (gen_build[0].stretch_start || cut_running);

      if (!(boundary_due || cut_end_at_cycle_end) || gen_build[0].advance) wait_cycles <= '0;
      else if (wait_cycles != '1) wait_cycles <= wait_cycles + 1'b1;

      if (!next_state.stretch) previous_wait <= '0;
      else if (gen_build[0].advance) previous_wait <= wait_cycles;
    end
  end

  // Entries of at least the minimum interval leave time to fetch the next one, so the engine
  // never waits at a boundary
  assert property (@(posedge clk) disable iff (!rst_n)
      boundary_due &&
      !(voted.stretch && (cut_running || 9'(wait_cycles) + 9'd1 < 9'(previous_wait))) |->
      gen_build[0].advance);

  // A fetch request is held, with its bank and index, until the store grants it. A time step or a
  // cancel past the cycle end of an extended cycle abandons the fetch, and the request may then
  // drop. A swap can move it to another entry, and a cancel in the cut entry can drop it or, at
  // the cycle end, move it to the second entry of the next cycle.
  logic fetch_dropped;
  logic fetch_moved;
  logic fetch_dropped_past;
  logic fetch_bank_past;
  logic [GclIdxW-1:0] fetch_index_past;

  assign fetch_dropped = time_step && (voted.oper_valid || voted.pending) ||
      cancel_late && voted.pending && voted.mode_onehot[ModeRun] && voted.stretch;
  assign fetch_moved = gen_build[0].swap ||
      cancel_late && voted.pending && voted.mode_onehot[ModeRun] && voted.last && !voted.stretch;

  always_ff @(posedge clk) begin
    fetch_dropped_past <= fetch_dropped;
    fetch_bank_past    <= fetch_bank;
    fetch_index_past   <= fetch_index;
  end

  assert property (@(posedge clk) disable iff (!rst_n)
      fetch_req && !fetch_grant && !fetch_moved |=>
      !fetch_req && fetch_dropped_past ||
      fetch_req && fetch_bank === fetch_bank_past && fetch_index === fetch_index_past);

  // Decoded mode follows the mode. This reads the voted state, which an upset of one copy does
  // not reach.
  assert property (@(posedge clk) disable iff (!rst_n) voted.mode_onehot == onehot(voted.mode));

  // The engine asks for one divider result at a time
  assert property (@(posedge clk) disable iff (!rst_n)
      div_grant |-> voted.div_claimed && !voted.div_busy);
`endif

endmodule
