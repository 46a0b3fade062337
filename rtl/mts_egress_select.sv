// Transmission selection of one egress port: gate, fit check and strict priority.
// Every class runs the fit check in a six-stage pipeline on the head cache, the gate state, its
// close time and the time of one cycle, and the highest class that fits is committed one cycle
// later. The backlog is the wire-free time F as a duration that counts down by the increment every
// cycle, never below the path latency, so a time step never freezes it. With preemption active an
// express class starts from the projection's express start instead, and a preemptible class must
// also end before the next hold time.
module mts_egress_select
  import mts_pkg::*;
#(
    parameter logic        [31:0] BYTE_TIME_Q16 = ByteTimeGmiiQ16,
    // Wire bytes are rounded up to a multiple of this (8 on XGMII, whose frames start in lane 0)
    parameter int unsigned        WIRE_ALIGN    = 1
) (
    input logic clk,
    /* verilator lint_off SYNCASYNCNET */
    // The assertions' disable iff reads the reset as well, never a flop.
    input logic rst_n,
    /* verilator lint_on SYNCASYNCNET */

    input logic        head_valid[NumTc],
    input descriptor_t head_desc [NumTc],

    input logic               gate_open   [NumTc],
    input logic [TimeNsW-1:0] close_ns    [NumTc],
    input logic [TimeNsW-1:0] next_hold_ns,

    input logic [TimeNsW-1:0] now_ns,
    /* verilator lint_off UNUSEDSIGNAL */
    // The backlog counts in 2^-16 ns below 65,536 ns, so the lowest and highest 16 bits go unused.
    input logic [       63:0] cfg_increment,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic [       15:0] cfg_guard_ns,
    input logic [       15:0] cfg_path_latency_ns,

    // Stream of every class, classes whose stream is changing, and the hold of the MAC merge
    input logic                    [NumTc-1:0] class_stream,
    input logic                    [NumTc-1:0] class_blocked,
    input logic                                preempt_hold,
    input mts_mac_pkg::mm_cfg_t                mm_cfg,
    input mts_mac_pkg::mm_status_t             mm_status,

    // Commits of each stream are taken only while its enable is high, express first; link_up low
    // discards in priority order
    input logic enable,
    input logic pre_enable,
    input logic hold_off,
    input logic link_up,

    output logic                  commit,
    output mm_stream_e            commit_stream,
    output logic        [TcW-1:0] commit_tc,
    output descriptor_t           commit_desc,
    output logic                  commit_discard
);

  localparam int unsigned WireW = LenW + 1;
  localparam int unsigned Stages = 6;
  // The close time of every class, and the next hold time last
  localparam int unsigned NumLimits = NumTc + 1;
  localparam int unsigned HoldLimit = NumTc;
  // Two more cycles with preemption active, while the projection takes in the commit
  localparam logic [3:0] HoldCycles = 4'(Stages + 1);
  localparam logic [3:0] HoldCyclesActive = 4'(Stages + 3);
  localparam logic [3:0] ResetHold = 4'(Stages + 3);
  localparam logic [3:0] StreamHold = ResetHold - 4'd1;
  localparam logic [WireW-1:0] AlignMask = ~WireW'(WIRE_ALIGN - 1);
  localparam logic [WireW-1:0] AlignAdd = WireW'(WIRE_ALIGN - 1);
  // PRE_RELEASE_EXTRA in whole ns. On the bus variant it is 16 words at one word per slot turn
  // plus one turn to wait for the slot (272 cycles). On the payload variant the readers share the
  // slot, and we allow the whole preemptible FIFO at every other turn plus one turn (136 cycles).
  // The payload figure is about 30 ns above the longest wait measured at the top level.
  localparam logic [15:0] PreReleaseExtraNs = WIRE_ALIGN > 1 ? 16'd256 : 16'd511;

  // Backlog in ns with 16 fraction bits, and the addend of its next step
  logic [31:0] backlog;
  logic [31:0] backlog_addend;
  logic [31:0] backlog_delay[3];
  logic [31:0] increment_q16;
  logic [31:0] floor_q16;

  // Projection with preemption
  logic active;
  logic [31:0] express_start;
  logic free_load;
  logic [31:0] free_load_value;
  logic free_freeze;
  logic restart;

  // Stage 1: head fields, and close - now in 16-bit parts, each without its borrow in
  localparam int unsigned FieldW = LenW + $bits(rtag_action_e);

  // Every compare of two times is made of two 16-bit compares side by side
  function automatic logic at_least(input logic [31:0] left, input logic [31:0] right);
    return left[31:16] > right[31:16] || (left[31:16] == right[31:16] && left[15:0] >= right[15:0]);
  endfunction
  logic [LenW-1:0] s1_length[NumTc];
  rtag_action_e s1_action[NumTc];
  logic [TimeNsW-1:0] limit_ns[NumLimits];
  logic [16:0] s1_diff_part[NumLimits][4];
  logic s1_never[NumLimits];
  logic s1_ok[NumTc];

  // Stage 2: aligned wire bytes and the two halves of close - now
  logic [WireW-1:0] s2_wire_bytes[NumTc];
  logic [32:0] s2_hi_diff[NumLimits];
  logic [32:0] s2_lo_diff[NumLimits];
  logic s2_never[NumLimits];
  logic s2_ok[NumTc];

  // Stage 3: wire time, slack class and slack less guard, its low half with the borrow, and the
  // rule of the class: express start, and the hold limit of a preemptible class
  logic [31:0] s3_wire[NumTc];
  logic [16:0] s3_slack_low[NumLimits];
  logic [15:0] s3_slack_high[NumLimits];
  logic s3_near[NumLimits];
  logic s3_far[NumLimits];
  logic s3_ok[NumTc];
  logic s3_express[NumTc];
  logic s3_pre[NumTc];

  // Stage 4: backlog plus wire time, as two 16-bit sums
  logic [16:0] s4_low_sum[NumTc];
  logic [16:0] s4_high_sum[NumTc];
  logic [32:0] s4_slack[NumLimits];
  logic s4_near[NumLimits];
  logic s4_far[NumLimits];
  logic s4_ok[NumTc];
  logic s4_pre[NumTc];

  // Stage 5: rounded up to whole ns
  logic [17:0] s5_need[NumTc];
  logic [32:0] s5_slack[NumLimits];
  logic s5_near[NumLimits];
  logic s5_far[NumLimits];
  logic s5_ok[NumTc];
  logic s5_pre[NumTc];

  // Stage 6: fit
  logic s6_fit[NumTc];

  // Static configuration, registered
  logic [15:0] guard_ns;
  logic [16:0] pre_floor_sum;
  logic [31:0] pre_floor_q16;

  always_ff @(posedge clk) begin
    guard_ns <= cfg_guard_ns;
    increment_q16 <= cfg_increment[47:16];
    floor_q16 <= {cfg_path_latency_ns, 16'h0000};
    pre_floor_sum <= {1'b0, cfg_path_latency_ns} + {1'b0, PreReleaseExtraNs};
    pre_floor_q16 <= pre_floor_sum[16] ? '1 : {pre_floor_sum[15:0], 16'h0000};
  end

  // Raise levels of a preemptible commit, T_P plus one and plus two increments, in halves
  logic [16:0] raise_low[2];
  logic [17:0] raise_high[2];
  logic [31:0] raise_value;
  logic [31:0] raise_check;
  logic [18:0] raise_top[2];

  always_ff @(posedge clk) begin
    raise_low[0]  <= {1'b0, increment_q16[15:0]};
    raise_high[0] <= {2'b00, pre_floor_q16[31:16]} + {2'b00, increment_q16[31:16]};
    raise_low[1]  <= {increment_q16[15:0], 1'b0};
    raise_high[1] <= {2'b00, pre_floor_q16[31:16]} + {1'b0, increment_q16[31:16], 1'b0};
  end

  for (genvar level = 0; level < 2; level++) begin : gen_raise_top
    assign raise_top[level] = {1'b0, raise_high[level]} + 19'(raise_low[level][16]);
  end

  always_ff @(posedge clk) begin
    raise_value <= raise_top[0][18:16] != '0 ? '1 : {raise_top[0][15:0], raise_low[0][15:0]};
    raise_check <= raise_top[1][18:16] != '0 ? '1 : {raise_top[1][15:0], raise_low[1][15:0]};
  end

  // The wire bytes are found in stage 2 from registered head fields, because the head cache
  // reaches this unit late, through the queue manager's head check. The fields are held in three
  // copies and voted, because a plain copy would let one upset change a fit.
  for (genvar tc = 0; tc < NumTc; tc++) begin : gen_head_fields
    logic [2:0][FieldW-1:0] next_fields;
    /* verilator lint_off UNUSEDSIGNAL */
    // Only the first copy's vote is read here, and a disagreement is gone at the next edge.
    logic [2:0][FieldW-1:0] voted_fields;
    logic mismatch;
    /* verilator lint_on UNUSEDSIGNAL */

    assign next_fields = {3{head_desc[tc].length, head_desc[tc].rtag_action}};

    mts_tmr_reg #(
        .WIDTH(FieldW)
    ) u_fields (
        .clk       (clk),
        .rst_n     (rst_n),
        .next_state(next_fields),
        .voted     (voted_fields),
        .inj_valid (1'b0),
        .inj_copy  (2'd0),
        .inj_mask  ('0),
        .mismatch  (mismatch)
    );

    assign s1_length[tc] = voted_fields[0][FieldW-1:$bits(rtag_action_e)];
    assign s1_action[tc] = rtag_action_e'(voted_fields[0][$bits(rtag_action_e)-1:0]);
  end

  always_comb begin
    for (int tc = 0; tc < int'(NumTc); tc++) limit_ns[tc] = close_ns[tc];
    limit_ns[HoldLimit] = next_hold_ns;
  end

  // Slack to every limit
  always_ff @(posedge clk) begin
    for (int limit = 0; limit < int'(NumLimits); limit++) begin
      for (int part = 0; part < 4; part++) begin
        s1_diff_part[limit][part] <= {1'b0, limit_ns[limit][16*part+:16]} -
            {1'b0, now_ns[16*part+:16]};
      end
      s1_never[limit] <= &limit_ns[limit];

      // The halves of limit - now, each with the borrow of its lower part
      s2_lo_diff[limit] <= {
        s1_diff_part[limit][1] - 17'(s1_diff_part[limit][0][16]), s1_diff_part[limit][0][15:0]
      };
      s2_hi_diff[limit] <= {
        s1_diff_part[limit][3] - 17'(s1_diff_part[limit][2][16]), s1_diff_part[limit][2][15:0]
      };
      s2_never[limit] <= s1_never[limit];

      s3_slack_low[limit] <= {1'b0, s2_lo_diff[limit][15:0]} - {1'b0, guard_ns};
      s3_slack_high[limit] <= s2_lo_diff[limit][31:16];
      s3_near[limit] <= !s2_hi_diff[limit][32] && !s2_never[limit] &&
          ((s2_hi_diff[limit][31:0] == 32'd0 && !s2_lo_diff[limit][32]) ||
           (s2_hi_diff[limit][31:0] == 32'd1 && s2_lo_diff[limit][32]));
      s3_far[limit] <= s2_never[limit] ||
          (!s2_hi_diff[limit][32] && s2_hi_diff[limit][31:0] != 32'd0 &&
           !(s2_hi_diff[limit][31:0] == 32'd1 && s2_lo_diff[limit][32]));

      s4_slack[limit] <= {
        {1'b0, s3_slack_high[limit]} - 17'(s3_slack_low[limit][16]), s3_slack_low[limit][15:0]
      };
      s4_near[limit] <= s3_near[limit];
      s4_far[limit] <= s3_far[limit];

      s5_slack[limit] <= s4_slack[limit];
      s5_near[limit] <= s4_near[limit];
      s5_far[limit] <= s4_far[limit];
    end
  end

  // Time each class needs: its start plus its wire time. The start is F, the later of F and T_P
  // for a preemptible class, or the express start for an express class while preemption is active.
  logic [31:0] s3_start[NumTc];
  logic [31:0] backlog_pre;

  always_ff @(posedge clk) begin
    backlog_pre <= at_least(backlog_delay[1], pre_floor_q16) ? backlog_delay[1] : pre_floor_q16;
  end

  always_comb begin
    for (int tc = 0; tc < int'(NumTc); tc++) begin
      if (s3_express[tc]) s3_start[tc] = express_start;
      else if (s3_pre[tc]) s3_start[tc] = backlog_pre;
      else s3_start[tc] = backlog_delay[2];
    end
  end

  always_ff @(posedge clk) begin
    for (int tc = 0; tc < int'(NumTc); tc++) begin
      s2_wire_bytes[tc] <= (wire_bytes(s1_length[tc], s1_action[tc]) + AlignAdd) & AlignMask;

      s3_wire[tc] <= 32'(s2_wire_bytes[tc] * BYTE_TIME_Q16);
      s3_express[tc] <= !class_stream[tc] && active;
      s3_pre[tc] <= class_stream[tc];

      s4_low_sum[tc] <= {1'b0, s3_start[tc][15:0]} + {1'b0, s3_wire[tc][15:0]};
      s4_high_sum[tc] <= {1'b0, s3_start[tc][31:16]} + {1'b0, s3_wire[tc][31:16]};
      s4_pre[tc] <= s3_pre[tc];

      s5_need[tc] <= {1'b0, s4_high_sum[tc]} + 18'(s4_low_sum[tc][16]) + 18'(|s4_low_sum[tc][15:0]);
      s5_pre[tc] <= s4_pre[tc];
    end
  end

  // End before the class's close time, and before the next hold time
  logic s5_fit_close[NumTc];
  logic s5_fit_hold [NumTc];

  always_comb begin
    for (int tc = 0; tc < int'(NumTc); tc++) begin
      s5_fit_close[tc] = s5_far[tc] ||
          (s5_near[tc] && !s5_slack[tc][32] && s5_slack[tc][31:0] >= {14'h0, s5_need[tc]});
      s5_fit_hold[tc] = s5_far[HoldLimit] || (s5_near[HoldLimit] && !s5_slack[HoldLimit][32] &&
                                              s5_slack[HoldLimit][31:0] >= {14'h0, s5_need[tc]});
    end
  end

  // Valid bits of the pipeline are reset so that nothing is chosen from unknown stages
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int tc = 0; tc < int'(NumTc); tc++) begin
        s1_ok[tc]  <= 1'b0;
        s2_ok[tc]  <= 1'b0;
        s3_ok[tc]  <= 1'b0;
        s4_ok[tc]  <= 1'b0;
        s5_ok[tc]  <= 1'b0;
        s6_fit[tc] <= 1'b0;
      end
    end else begin
      for (int tc = 0; tc < int'(NumTc); tc++) begin
        s1_ok[tc]  <= head_valid[tc] && gate_open[tc];
        s2_ok[tc]  <= s1_ok[tc];
        s3_ok[tc]  <= s2_ok[tc];
        s4_ok[tc]  <= s3_ok[tc];
        s5_ok[tc]  <= s4_ok[tc];
        s6_fit[tc] <= s5_ok[tc] && s5_fit_close[tc] && (!s5_pre[tc] || s5_fit_hold[tc]);
      end
    end
  end

  // Choice, express first. The head valid bits come last, through the queue manager's head check,
  // so the other conditions of each class are folded into a mask from flops first, and the valid
  // bits, enables and link_up meet only in the one-hot pick and the selects that it drives.
  logic [3:0] hold;
  logic quiet;
  logic open_express;
  logic open_pre;
  logic [NumTc-1:0] valid;
  logic [NumTc-1:0] mask_express;
  logic [NumTc-1:0] mask_pre;
  logic [NumTc-1:0] ready_express;
  logic [NumTc-1:0] ready_pre;
  logic [NumTc-1:0] pick_express;
  logic [NumTc-1:0] pick_pre;
  logic [NumTc-1:0] pick_sent;
  logic [NumTc-1:0] pick_discard;
  logic [NumTc-1:0] pick;
  logic [TcW-1:0] choice;
  logic choose;
  logic choose_express;
  logic choose_pre;

  // In the cycle in which a class's stream changes, the stages still hold fits worked out under
  // its old stream, so no class is chosen in that cycle either
  logic [NumTc-1:0] class_stream_last;
  logic stream_changed;

  assign stream_changed = class_stream != class_stream_last;
  assign quiet = hold != '0 || stream_changed;

  // A preemptible choice also waits out the cycle of a cut charge, because the raise below loads
  // the backlog in the same cycle
  assign open_express = enable && !quiet;
  assign open_pre = pre_enable && !quiet && !free_load;

  // With the link up a class needs a fit and an open gate
  always_comb begin
    for (int tc = 0; tc < int'(NumTc); tc++) begin
      valid[tc] = head_valid[tc];
      mask_express[tc] = s6_fit[tc] && gate_open[tc] && !class_blocked[tc] && !class_stream[tc];
      mask_pre[tc] = s6_fit[tc] && gate_open[tc] && !class_blocked[tc] && class_stream[tc] &&
          !preempt_hold;
    end
  end

  assign ready_express = valid & mask_express;
  assign ready_pre = valid & mask_pre;

  // Highest ready class of each stream, and a preemptible one only when no express class is. With
  // the link down only the highest head of either stream may go, so the discards run highest
  // class first, one at a time, and a busy reader of that class's stream waits for nothing lower.
  // A higher head whose class is changing stream still holds the lower ones back.
  always_comb begin
    for (int tc = 0; tc < int'(NumTc); tc++) begin
      pick_express[tc] = link_up && open_express && ready_express[tc] &&
          (ready_express >> (tc + 1)) == '0;
      pick_pre[tc] = link_up && open_pre && ready_pre[tc] && (ready_pre >> (tc + 1)) == '0 &&
          !(open_express && ready_express != '0);
      pick_discard[tc] = !link_up && valid[tc] && !class_blocked[tc] &&
          (valid >> (tc + 1)) == '0 && (class_stream[tc] ? open_pre : open_express);
    end
  end

  assign pick_sent = pick_express | pick_pre;
  assign pick = pick_sent | pick_discard;

  // Whether a stream sends, found from the ready classes beside the pick and not from it
  logic send_express;
  logic send_pre;

  assign send_express = link_up && open_express && ready_express != '0;
  assign send_pre = link_up && open_pre && ready_pre != '0 &&
      !(open_express && ready_express != '0);
  assign choose_express = send_express || (pick_discard & ~class_stream) != '0;
  assign choose_pre = send_pre || (pick_discard & class_stream) != '0;
  assign choose = choose_express || choose_pre;

  always_comb begin
    choice = '0;
    for (int tc = 0; tc < int'(NumTc); tc++) begin
      if (pick[tc]) choice = choice | TcW'(tc);
    end
  end

  // Wire time and descriptor of the pick, selected by its one-hot bits
  logic [31:0] wire_picked;
  logic [DescriptorW-1:0] desc_picked;

  always_comb begin
    wire_picked = '0;
    desc_picked = '0;
    for (int tc = 0; tc < int'(NumTc); tc++) begin
      wire_picked = wire_picked | ({32{pick_sent[tc]}} & s3_wire[tc]);
      desc_picked = desc_picked | ({DescriptorW{pick[tc]}} & head_desc[tc]);
    end
  end

  // Commit of a copy that is sent (commit and not commit_discard), kept in a flop of its own so
  // that the backlog select waits for no gate, and whether it was an express copy that the
  // projection places
  logic commit_sent;
  logic commit_active;

  // Stages hold samples from before a commit, a flush or a reset for Stages + 1 cycles, and for
  // two more after a reset, a change of the preemption setting or of a class's stream, or a hold
  // that stops the projected times, while the configuration copies and the backlog settle. The
  // restart comes a cycle ahead of the change of setting, and a change of stream is quiet in its
  // own cycle, so both are nine quiet cycles from the change on.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hold <= ResetHold;
      class_stream_last <= '0;
      commit <= 1'b0;
      commit_sent <= 1'b0;
      commit_active <= 1'b0;
      commit_tc <= '0;
      commit_stream <= StreamExpress;
      commit_discard <= 1'b0;
    end else begin
      class_stream_last <= class_stream;
      // A choice is made only in a cycle that is not quiet, so it comes last here
      if (restart) hold <= ResetHold;
      else if (stream_changed) hold <= StreamHold;
      else if (hold_off) hold <= active ? HoldCyclesActive : HoldCycles;
      else if (hold != '0) hold <= hold - 1'b1;
      else if (choose) hold <= active ? HoldCyclesActive : HoldCycles;
      commit <= choose;
      commit_sent <= send_express || send_pre;
      commit_active <= send_express && active;
      if (choose) begin
        commit_tc <= choice;
        commit_stream <= choose_pre ? StreamPreemptible : StreamExpress;
        commit_discard <= !link_up;
      end
    end
  end

  // Loaded in every cycle, because the readers take it only with a commit
  always_ff @(posedge clk) begin
    commit_desc <= descriptor_t'(desc_picked);
  end

  mts_egress_projection #(
      .BYTE_TIME_Q16(BYTE_TIME_Q16),
      .WIRE_ALIGN   (WIRE_ALIGN)
  ) u_projection (
      .clk            (clk),
      .rst_n          (rst_n),
      .increment_q16  (increment_q16),
      .floor_q16      (floor_q16),
      .mm_cfg         (mm_cfg),
      .mm_status      (mm_status),
      .preempt_hold   (preempt_hold),
      .commit_sent    (commit_sent),
      .commit_stream  (commit_stream),
      .commit_active  (commit_active),
      .commit_wire    (backlog_addend),
      .free_time      (backlog),
      .active         (active),
      .express_start  (express_start),
      .free_load      (free_load),
      .free_load_value(free_load_value),
      .free_freeze    (free_freeze),
      .restart        (restart)
  );

  // The addend of the next cycle is chosen a cycle ahead, so the backlog loop starts at a flop:
  // the wire time of a copy about to be sent, or else the negated increment.
  always_ff @(posedge clk) begin
    backlog_addend <= send_express || send_pre ? wire_picked : 32'd0 - increment_q16;
  end

  // A preemptible copy starts no earlier than T_P, so the backlog is raised to T_P plus one
  // increment in the cycle of its choice when it was below T_P plus two increments a cycle before.
  // The compare is registered, and the margin keeps the backlog from moving earlier.
  logic backlog_low;
  logic raise;

  always_ff @(posedge clk) begin
    backlog_low <= !at_least(backlog, raise_check);
  end

  assign raise = send_pre && backlog_low;

  // Backlog countdown; in the cycle of a commit it only grows. An express copy committed with
  // preemption active leaves it alone until the projection loads it, and a held remainder keeps it.
  mts_egress_countdown u_backlog (
      .clk          (clk),
      .rst_n        (rst_n),
      .floor_q16    (floor_q16),
      .increment_q16(increment_q16),
      .addend       (backlog_addend),
      .grow         (commit_sent && !commit_active),
      .load         (free_load || raise),
      .load_value   (free_load ? free_load_value : raise_value),
      .freeze       (commit_sent || free_freeze),
      .value        (backlog),
      /* verilator lint_off PINCONNECTEMPTY */
      .zero         ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  always_ff @(posedge clk) begin
    backlog_delay[0] <= backlog;
    backlog_delay[1] <= backlog_delay[0];
    backlog_delay[2] <= backlog_delay[1];
  end

`ifndef SYNTHESIS
  // Shadow of the values each check sampled, for the fit assertion
  logic [TimeNsW-1:0] past_now[Stages+1];
  logic [TimeNsW-1:0] past_close[Stages+1][NumTc];
  logic [31:0] past_backlog[Stages+1];
  logic [TimeNsW-1:0] past_hold[Stages+1];
  // The express start meets the backlog of its cycle three cycles later
  logic [31:0] past_express[4];
  // Stage 3 takes the class streams and the active state two cycles after the time
  logic [NumTc-1:0] past_stream[Stages-1];
  logic past_active[Stages-1];
  logic [Stages:0] past_known;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      past_known <= '0;
    end else begin
      past_known <= {past_known[Stages-1:0], 1'b1};
    end
  end

  always_ff @(posedge clk) begin
    past_now[0] <= now_ns;
    past_close[0] <= close_ns;
    past_backlog[0] <= backlog;
    past_hold[0] <= next_hold_ns;
    past_express[0] <= express_start;
    for (int stage = 1; stage <= int'(Stages); stage++) begin
      past_now[stage] <= past_now[stage-1];
      past_close[stage] <= past_close[stage-1];
      past_backlog[stage] <= past_backlog[stage-1];
      past_hold[stage] <= past_hold[stage-1];
    end
    for (int stage = 1; stage < 4; stage++) past_express[stage] <= past_express[stage-1];
    past_stream[0] <= class_stream;
    past_active[0] <= active;
    for (int stage = 1; stage < int'(Stages) - 1; stage++) begin
      past_stream[stage] <= past_stream[stage-1];
      past_active[stage] <= past_active[stage-1];
    end
  end

  logic [31:0] past_start;

  always_comb begin
    if (commit_active) past_start = past_express[3];
    else if (commit_stream == StreamPreemptible && !at_least(past_backlog[Stages], pre_floor_q16))
      past_start = pre_floor_q16;
    else past_start = past_backlog[Stages];
  end

  function automatic logic [TimeNsW+16:0] fit_end(
      input logic [TimeNsW-1:0] now, input logic [31:0] duration, input logic [31:0] wire_time,
      input logic [15:0] guard);
    return {1'b0, now, 16'h0} + (TimeNsW + 17)'(duration) + (TimeNsW + 17)'(wire_time) +
        (TimeNsW + 17)'({guard, 16'h0});
  endfunction

  // A committed copy fit at the cycle of its check, and its gate is open now
  assert property (@(posedge clk) disable iff (!rst_n)
                   commit && !commit_discard && past_known[Stages] |->
                   &past_close[Stages][commit_tc] ||
                   fit_end(
      past_now[Stages], past_start, backlog_addend, cfg_guard_ns
  ) <= {1'b0, past_close[Stages][commit_tc], 16'h0})
  else $error("class %0d committed without fitting before its close", commit_tc);

  // A preemptible copy also ends before the next hold time
  assert property (@(posedge clk) disable iff (!rst_n)
                   commit && !commit_discard && commit_stream == StreamPreemptible &&
                       past_known[Stages] |->
                   &past_hold[Stages] ||
                   fit_end(
      past_now[Stages], past_start, backlog_addend, cfg_guard_ns
  ) <= {1'b0, past_hold[Stages], 16'h0})
  else $error("preemptible class %0d committed across the next hold time", commit_tc);

  // A copy sent was checked under the stream and the active state of its commit
  assert property (@(posedge clk) disable iff (!rst_n)
                   commit && !commit_discard && past_known[Stages] |->
                   past_stream[Stages-2][commit_tc] == (commit_stream == StreamPreemptible) &&
                   (commit_stream == StreamPreemptible || past_active[Stages-2] == commit_active))
  else $error("class %0d committed on a fit checked under another stream or setting", commit_tc);

  // No choice from a change of a class's stream through the eight cycles after it
  assert property (@(posedge clk) disable iff (!rst_n) stream_changed |-> !choose [* 9])
  else $error("choice within nine cycles of a change of a class's stream");

  // The wire-free time never moves earlier: it falls by at most the increment in a cycle
  assert property (@(posedge clk) disable iff (!rst_n)
                   past_known[1] |-> {1'b0, backlog} + {1'b0, increment_q16} >=
                       {1'b0, past_backlog[0]})
  else $error("wire-free time moved earlier");

  assert property (@(posedge clk) disable iff (!rst_n)
                   commit |-> head_valid[commit_tc] && (commit_discard || gate_open[commit_tc]))
  else $error("class %0d committed with no head or a closed gate", commit_tc);

  // The pick against the priority rule written plainly: the highest eligible class of each
  // stream, express first, and with the link down only the highest head of all
  logic [NumTc-1:0] eligible;
  logic [NumTc-1:0] eligible_top;
  logic [NumTc-1:0] eligible_express;
  logic [NumTc-1:0] eligible_pre;
  logic rule_express;
  logic rule_pre;
  logic [TcW-1:0] rule_choice;

  always_comb begin
    for (int tc = 0; tc < int'(NumTc); tc++) begin
      eligible[tc] = head_valid[tc] && (!link_up || (s6_fit[tc] && gate_open[tc]));
    end
    for (int tc = 0; tc < int'(NumTc); tc++) begin
      eligible_top[tc] = eligible[tc] && !class_blocked[tc] &&
          (link_up || (eligible >> (tc + 1)) == '0);
    end
    eligible_express = eligible_top & ~class_stream;
    eligible_pre = eligible_top & class_stream & {NumTc{!(link_up && preempt_hold)}};
    rule_express = enable && !quiet && eligible_express != '0;
    rule_pre = pre_enable && !quiet && eligible_pre != '0 && !rule_express && !free_load;
    rule_choice = '0;
    for (int tc = 0; tc < int'(NumTc); tc++) begin
      if (rule_express ? eligible_express[tc] : eligible_pre[tc]) rule_choice = TcW'(tc);
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n)
                   choose_express == rule_express && choose_pre == rule_pre &&
                   (!choose || choice == rule_choice))
  else $error("class %0d chosen against the priority rule", choice);

  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(pick))
  else $error("classes %b picked at once", pick);

  assert property (@(posedge clk) disable iff (!rst_n)
                   commit |-> class_stream[commit_tc] == commit_stream)
  else $error("class %0d committed to the other stream", commit_tc);

  assert property (@(posedge clk) disable iff (!rst_n) commit |=> !commit)
  else $error("two commits in adjacent cycles");

  assert property (@(posedge clk) disable iff (!rst_n) past_known[1] |-> backlog >= floor_q16)
  else $error("backlog below the path latency");
`endif

endmodule
