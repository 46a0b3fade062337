// Projected line times of one port with frame preemption, beside the wire-free time F that the
// selection keeps. We hold the end of the last express frame (X) and the start and end of the last
// preemptible frame (S, E) as durations from now in 2^-16 ns, counted down like F, and derive the
// express start max(T, X, min(E, max(S, T) + B)) from registered terms over three stages. A commit
// updates X, E and F three cycles later from a snapshot of those stages, which errs late, never
// early, and a hold that sets while E is later than now charges the cut's cost to E and F once.
// An express frame committed while that hold stands goes ahead of the held remainder.
module mts_egress_projection
  import mts_pkg::*;
#(
    parameter logic        [31:0] BYTE_TIME_Q16 = ByteTimeGmiiQ16,
    parameter int unsigned        WIRE_ALIGN    = 1
) (
    input logic clk,
    /* verilator lint_off SYNCASYNCNET */
    // The assertions' disable iff reads the reset as well, never a flop.
    input logic rst_n,
    /* verilator lint_on SYNCASYNCNET */

    input logic [31:0] increment_q16,
    input logic [31:0] floor_q16,

    /* verilator lint_off UNUSEDSIGNAL */
    // The verify settings and state are the port side's alone
    input mts_mac_pkg::mm_cfg_t    mm_cfg,
    input mts_mac_pkg::mm_status_t mm_status,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                    preempt_hold,

    // Copy sent in this cycle, and F as the selection holds it
    input logic              commit_sent,
    input mm_stream_e        commit_stream,
    input logic              commit_active,
    input logic       [31:0] commit_wire,
    input logic       [31:0] free_time,

    output logic        active,
    output logic [31:0] express_start,
    output logic        free_load,
    output logic [31:0] free_load_value,
    output logic        free_freeze,
    output logic        restart
);

  // Octet times of the blocking bound B at each addFragSize, and of a cut
  function automatic logic [31:0] block_time(input int unsigned frag_size);
    int unsigned octets;
    octets = 8 + 123 + mts_mac_pkg::FragUnitBytes * frag_size + 12;
    octets = (octets + WIRE_ALIGN - 1) / WIRE_ALIGN * WIRE_ALIGN;
    if (octets < 84) octets = 84;
    return 32'(octets * BYTE_TIME_Q16);
  endfunction

  localparam int unsigned CutBytes = WIRE_ALIGN > 1 ? 32 : 24;
  localparam logic [31:0] CutTime = 32'(CutBytes * BYTE_TIME_Q16);

  // Worse of MM_CTRL and the reported state: not active before active, the larger addFragSize
  logic cfg_enable;
  logic [1:0] cfg_frag;
  logic status_active;
  logic [1:0] status_frag;
  logic active_next;
  logic [1:0] frag_next;
  logic [1:0] frag;

  assign active_next = cfg_enable && status_active;
  assign frag_next   = cfg_frag > status_frag ? cfg_frag : status_frag;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cfg_enable <= 1'b0;
      cfg_frag <= '0;
      status_active <= 1'b0;
      status_frag <= '0;
      active <= 1'b0;
      frag <= '0;
    end else begin
      cfg_enable <= mm_cfg.p_enable;
      cfg_frag <= mm_cfg.add_frag_size;
      status_active <= mm_status.active;
      status_frag <= mm_status.frag_size;
      active <= active_next;
      frag <= frag_next;
    end
  end

  // B of the setting in force
  logic [31:0] block;
  logic [31:0] negated_increment;

  always_ff @(posedge clk) begin
    block <= block_time(int'(frag));
    negated_increment <= 32'd0 - increment_q16;
  end

  // Every compare of two times is made of two 16-bit compares side by side
  function automatic logic at_least(input logic [31:0] left, input logic [31:0] right);
    return left[31:16] > right[31:16] || (left[31:16] == right[31:16] && left[15:0] >= right[15:0]);
  endfunction

  // Post-commit steps in flight, and the cut charge of a hold
  logic p1_valid;
  mm_stream_e p1_stream;
  logic p2_valid;
  mm_stream_e p2_stream;
  logic charge;

  // X and S count down to the floor, so S is max(S, T), and E to zero. Like F, none of them
  // counts down in the cycle of a commit. S also stands still in the cycle that loads E, because
  // E takes F of that cycle and would otherwise be one increment further from S than the wire
  // time, which can turn an express frame at the blocking bound into a cut. E and F stand still while the hold is set and E is later
  // than now, because a held remainder waits for the release. A preemptible commit still in the
  // post-commit steps counts as an E later than now.
  logic [31:0] express_end;
  logic [31:0] pre_start;
  logic [31:0] pre_end;
  logic pre_end_zero;
  logic load_express_end;
  logic load_pre_start;
  logic load_pre_end;
  logic [31:0] express_end_value;
  logic [31:0] pre_end_value;
  logic [31:0] pre_end_addend;
  logic pre_posting;
  logic pre_later;
  logic pre_post;

  assign pre_posting = (commit_sent && commit_stream == StreamPreemptible) ||
      (p1_valid && p1_stream == StreamPreemptible) || (p2_valid && p2_stream == StreamPreemptible);
  assign pre_later = !pre_end_zero || pre_posting;
  assign free_freeze = preempt_hold && pre_later;

  mts_egress_countdown u_express_end (
      .clk          (clk),
      .rst_n        (rst_n),
      .floor_q16    (floor_q16),
      .increment_q16(increment_q16),
      .addend       (negated_increment),
      .grow         (1'b0),
      .load         (load_express_end),
      .load_value   (express_end_value),
      .freeze       (commit_sent),
      .value        (express_end),
      /* verilator lint_off PINCONNECTEMPTY */
      .zero         ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  mts_egress_countdown u_pre_start (
      .clk          (clk),
      .rst_n        (rst_n),
      .floor_q16    (floor_q16),
      .increment_q16(increment_q16),
      .addend       (negated_increment),
      .grow         (1'b0),
      .load         (load_pre_start),
      .load_value   (free_time),
      .freeze       (commit_sent || pre_post),
      .value        (pre_start),
      /* verilator lint_off PINCONNECTEMPTY */
      .zero         ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  mts_egress_countdown u_pre_end (
      .clk          (clk),
      .rst_n        (rst_n),
      .floor_q16    ('0),
      .increment_q16(increment_q16),
      .addend       (pre_end_addend),
      .grow         (charge),
      .load         (load_pre_end),
      .load_value   (pre_end_value),
      .freeze       (free_freeze || commit_sent),
      .value        (pre_end),
      .zero         (pre_end_zero)
  );

  // Stage A1: max(S, T) + B in halves, and E at least T
  logic [16:0] a1_block_low;
  logic [16:0] a1_block_high;
  logic [31:0] a1_pre_end;
  logic [31:0] a1_express_end;

  always_ff @(posedge clk) begin
    a1_block_low <= {1'b0, pre_start[15:0]} + {1'b0, block[15:0]};
    a1_block_high <= {1'b0, pre_start[31:16]} + {1'b0, block[31:16]};
    a1_pre_end <= pre_end[31:16] >= floor_q16[31:16] ? pre_end : floor_q16;
    a1_express_end <= express_end;
  end

  // Stage A2: the carry into the high half, saturating
  logic [31:0] a2_block_end;
  logic [31:0] a2_pre_end;
  logic [31:0] a2_express_end;
  logic [17:0] a1_block_top;

  assign a1_block_top = {1'b0, a1_block_high} + 18'(a1_block_low[16]);

  always_ff @(posedge clk) begin
    a2_block_end <= a1_block_top[17:16] != '0 ? '1 : {a1_block_top[15:0], a1_block_low[15:0]};
    a2_pre_end <= a1_pre_end;
    a2_express_end <= a1_express_end;
  end

  // Stage B: max(X, min(E, max(S, T) + B)) with the three compares side by side. It meets the
  // backlog of its own cycle in the fit check.
  logic [31:0] b_pre_end;
  logic later_than_end;
  logic later_than_block;
  logic end_first;

  assign later_than_end = at_least(a2_express_end, a2_pre_end);
  assign later_than_block = at_least(a2_express_end, a2_block_end);
  assign end_first = !at_least(a2_pre_end, a2_block_end);

  always_ff @(posedge clk) begin
    if (later_than_end || later_than_block) express_start <= a2_express_end;
    else express_start <= end_first ? a2_pre_end : a2_block_end;
    b_pre_end <= a2_pre_end;
  end

  // Post-commit steps from the snapshot of stage B. An express frame that starts before E cuts
  // the preemptible frame, whose end moves by the express wire time plus the cut, and F becomes
  // the later of E and X. The first step adds in halves, the second takes the carries in and
  // saturates, and the third loads.
  logic p1_active;
  logic p1_cut;
  logic [16:0] p1_express_low;
  logic [16:0] p1_express_high;
  logic [17:0] p1_cut_low;
  logic [17:0] p1_cut_high;
  logic p2_active;
  logic p2_cut;
  logic [31:0] p2_express_end;
  logic [31:0] p2_cut_end;

  // The same for an express frame committed during a hold that stops E. It goes ahead of the
  // held remainder, which may resume before the express frame ends, so E becomes the later of E
  // and its start, plus its wire time and C, and F the later of F and E.
  logic p1_held;
  logic [17:0] p1_held_low;
  logic [17:0] p1_held_high;
  logic [17:0] p1_after_low;
  logic [17:0] p1_after_high;
  logic [31:0] p1_free;
  logic p2_held;
  logic [31:0] p2_held_end;
  logic [31:0] p2_after_end;
  logic [31:0] p2_free;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      p1_valid  <= 1'b0;
      p1_stream <= StreamExpress;
      p1_active <= 1'b0;
      p2_valid  <= 1'b0;
      p2_stream <= StreamExpress;
      p2_active <= 1'b0;
    end else begin
      p1_valid  <= commit_sent;
      p1_stream <= commit_stream;
      p1_active <= commit_active;
      p2_valid  <= p1_valid;
      p2_stream <= p1_stream;
      p2_active <= p1_active;
    end
  end

  always_ff @(posedge clk) begin
    p1_cut <= !at_least(express_start, b_pre_end);
    p1_express_low <= {1'b0, express_start[15:0]} + {1'b0, commit_wire[15:0]};
    p1_express_high <= {1'b0, express_start[31:16]} + {1'b0, commit_wire[31:16]};
    p1_cut_low <= {2'b00, b_pre_end[15:0]} + {2'b00, commit_wire[15:0]} + {2'b00, CutTime[15:0]};
    p1_cut_high <= {2'b00, b_pre_end[31:16]} + {2'b00, commit_wire[31:16]} +
        {2'b00, CutTime[31:16]};

    p1_held <= free_freeze;
    p1_held_low <= {2'b00, b_pre_end[15:0]} + {2'b00, commit_wire[15:0]} + {2'b00, CutTime[15:0]};
    p1_held_high <= {2'b00, b_pre_end[31:16]} + {2'b00, commit_wire[31:16]} +
        {2'b00, CutTime[31:16]};
    p1_after_low <= {2'b00, express_start[15:0]} + {2'b00, commit_wire[15:0]} +
        {2'b00, CutTime[15:0]};
    p1_after_high <= {2'b00, express_start[31:16]} + {2'b00, commit_wire[31:16]} +
        {2'b00, CutTime[31:16]};
    p1_free <= free_time;
  end

  logic [17:0] p1_express_top;
  logic [18:0] p1_cut_top;

  assign p1_express_top = {1'b0, p1_express_high} + 18'(p1_express_low[16]);
  assign p1_cut_top = {1'b0, p1_cut_high} + 19'(p1_cut_low[17:16]);

  logic [18:0] p1_held_top;
  logic [18:0] p1_after_top;
  logic [31:0] p1_held_end;
  logic [31:0] p1_after_end;

  assign p1_held_top  = {1'b0, p1_held_high} + 19'(p1_held_low[17:16]);
  assign p1_after_top = {1'b0, p1_after_high} + 19'(p1_after_low[17:16]);
  assign p1_held_end  = p1_held_top[18:16] != '0 ? '1 : {p1_held_top[15:0], p1_held_low[15:0]};
  assign p1_after_end = p1_after_top[18:16] != '0 ? '1 : {p1_after_top[15:0], p1_after_low[15:0]};

  // The compares of the held ends are registered here, so the load only picks a value
  logic p2_held_first;
  logic p2_free_over_held;
  logic p2_free_over_after;

  always_ff @(posedge clk) begin
    p2_cut <= p1_cut;
    p2_express_end <= p1_express_top[17:16] != '0 ? '1 : {p1_express_top[15:0], p1_express_low[15:0]};
    p2_cut_end <= p1_cut_top[18:16] != '0 ? '1 : {p1_cut_top[15:0], p1_cut_low[15:0]};

    p2_held <= p1_held;
    p2_held_end <= p1_held_end;
    p2_after_end <= p1_after_end;
    p2_free <= p1_free;
    p2_held_first <= at_least(p1_held_end, p1_after_end);
    p2_free_over_held <= at_least(p1_free, p1_held_end);
    p2_free_over_after <= at_least(p1_free, p1_after_end);
  end

  // Later of the two held ends, and of F
  logic [31:0] held_value;
  logic [31:0] held_free;
  logic free_later;

  assign free_later = p2_held_first ? p2_free_over_held : p2_free_over_after;
  assign held_value = p2_held_first ? p2_held_end : p2_after_end;
  assign held_free  = free_later ? p2_free : held_value;

  // Cut charge of a hold. A hold that sets while E is later than now adds C to E and F once,
  // because the held remainder resumes with a continuation. The charge waits until no
  // post-commit step is in flight, because a load would overwrite it, and the restart at the hold
  // keeps new commits off until then. Charges are counted, because a hold cleared and set again
  // in a time step can ask for a second one before the first is made.
  logic hold_q;
  logic hold_rise;
  logic [1:0] charges_due;
  logic charge_next;
  logic [16:0] charge_free_low;
  logic [16:0] charge_free_high;
  logic [17:0] charge_free_top;
  logic [31:0] charge_free;

  assign hold_rise   = preempt_hold && !hold_q && pre_later;
  assign charge_next = charges_due != '0 && !charge && !commit_sent && !p1_valid && !p2_valid;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hold_q <= 1'b0;
      charges_due <= '0;
      charge <= 1'b0;
    end else begin
      hold_q <= preempt_hold;
      if (hold_rise && !charge_next && charges_due != '1) charges_due <= charges_due + 2'd1;
      else if (!hold_rise && charge_next) charges_due <= charges_due - 2'd1;
      charge <= charge_next;
    end
  end

  // E grows by C in the countdown, and F is loaded with its value of the cycle before plus C
  always_ff @(posedge clk) begin
    pre_end_addend   <= charge_next ? CutTime : negated_increment;
    charge_free_low  <= {1'b0, free_time[15:0]} + {1'b0, CutTime[15:0]};
    charge_free_high <= {1'b0, free_time[31:16]} + {1'b0, CutTime[31:16]};
  end

  assign charge_free_top = {1'b0, charge_free_high} + 18'(charge_free_low[16]);
  assign charge_free = charge_free_top[17:16] != '0 ? '1 :
      {charge_free_top[15:0], charge_free_low[15:0]};

  // Loads. A preemptible copy sets S from F in its commit, which is P, and E from F once F has
  // grown by its wire time.
  logic express_post;
  logic held_post;
  logic [31:0] post_free;

  assign express_post = p2_valid && p2_stream == StreamExpress;
  assign pre_post = p2_valid && p2_stream == StreamPreemptible;
  assign held_post = express_post && p2_active && p2_held;

  assign load_express_end = express_post;
  assign express_end_value = p2_active ? p2_express_end : free_time;
  assign load_pre_start = commit_sent && commit_stream == StreamPreemptible;
  assign load_pre_end = pre_post || (express_post && p2_active && (p2_cut || p2_held));
  always_comb begin
    if (pre_post) pre_end_value = free_time;
    else if (p2_held) pre_end_value = held_value;
    else pre_end_value = p2_cut_end;
  end

  always_comb begin
    if (p2_held) post_free = held_free;
    else if (p2_cut && !at_least(p2_express_end, p2_cut_end)) post_free = p2_cut_end;
    else post_free = p2_express_end;
  end
  assign free_load = (express_post && p2_active) || charge;
  assign free_load_value = charge ? charge_free : post_free;

  // A change of setting, a hold that stops E, or its charge makes every check in flight stale
  assign restart = active_next != active || frag_next != frag || hold_rise || charge;

`ifndef SYNTHESIS
  assert property (@(posedge clk) disable iff (!rst_n) commit_sent |-> !p1_valid && !p2_valid)
  else $error("commit during the post-commit steps");

  assert property (@(posedge clk) disable iff (!rst_n) charge |-> !commit_sent && !p2_valid)
  else $error("cut charge in the cycle of a commit or a post-commit load");

  logic held_free_later;
  logic held_end_later;

  assign held_free_later = at_least(free_load_value, free_time);
  assign held_end_later  = at_least(pre_end_value, express_end_value);

  assert property (@(posedge clk) disable iff (!rst_n) held_post |-> held_free_later && held_end_later)
  else $error("express frame of a hold placed after the held remainder");
`endif

endmodule
