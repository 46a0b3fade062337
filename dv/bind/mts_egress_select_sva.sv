// Transmission selection checks: every copy sent fit before its class's close at the cycle of
// its check, against a backlog kept here from the rule, and no higher class that fit and stayed
// ready was passed over. The backlog here is the release 1.0 rule with the hold of a preemptible
// remainder, so the checks run until preemption is first active after a reset, and the unit test
// of the fit rule checks the projection with preemption.
module mts_egress_select_sva
  import mts_pkg::*;
#(
    parameter logic        [31:0] BYTE_TIME_Q16 = ByteTimeGmiiQ16,
    parameter int unsigned        WIRE_ALIGN    = 1
) (
    input logic                                  clk,
    input logic                                  rst_n,
    input logic                                  head_valid         [NumTc],
    input descriptor_t                           head_desc          [NumTc],
    input logic                                  gate_open          [NumTc],
    input logic                    [TimeNsW-1:0] close_ns           [NumTc],
    input logic                    [TimeNsW-1:0] next_hold_ns,
    input mts_mac_pkg::mm_cfg_t                  mm_cfg,
    input mts_mac_pkg::mm_status_t               mm_status,
    input logic                    [TimeNsW-1:0] now_ns,
    input logic                    [       63:0] cfg_increment,
    input logic                    [       15:0] cfg_guard_ns,
    input logic                    [       15:0] cfg_path_latency_ns,
    input logic                    [  NumTc-1:0] class_stream,
    input logic                    [  NumTc-1:0] class_blocked,
    input logic                                  preempt_hold,
    input logic                                  link_up,
    input logic                                  enable,
    input logic                                  pre_enable,
    input logic                                  commit,
    input mm_stream_e                            commit_stream,
    input logic                    [    TcW-1:0] commit_tc,
    input descriptor_t                           commit_desc,
    input logic                                  commit_discard
);

  localparam int unsigned Latency = 7;
  localparam int unsigned SumW = TimeNsW + 18;

  // Wire time in 2^-16 ns: max(L', 64) + 20 bytes, L' = L + 6 inserted, L - 6 stripped
  function automatic logic [47:0] wire_time(input descriptor_t desc);
    logic [15:0] bytes;
    bytes = 16'(desc.length);
    if (desc.rtag_action == RtagInsert) bytes = bytes + 16'd6;
    else if (desc.rtag_action == RtagStrip) bytes = bytes - 16'd6;
    if (bytes < 16'd64) bytes = 16'd64;
    bytes = bytes + 16'd20;
    bytes = (bytes + 16'(WIRE_ALIGN - 1)) / 16'(WIRE_ALIGN) * 16'(WIRE_ALIGN);
    return 48'(bytes) * 48'(BYTE_TIME_Q16);
  endfunction

  // Preemption seen active since the reset, from the worse of MM_CTRL and the reported state
  logic ever_active;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) ever_active <= 1'b0;
    else if (mm_cfg.p_enable && mm_status.active) ever_active <= 1'b1;
  end

  // Backlog from the rule: down by the truncated increment each cycle, never below the floor,
  // up by the wire time in the cycle of a commit, saturating just under 65,536 ns. A discarded
  // copy never reaches the wire and adds nothing. The end of the last preemptible copy follows
  // the same rule down to zero, and while the hold is set and that end is later than now, both
  // stand still.
  logic [32:0] backlog;
  logic [32:0] backlog_down;
  logic [47:0] backlog_up;
  logic [32:0] floor_q16;
  logic [32:0] pre_end;
  logic [32:0] pre_end_down;
  logic frozen;

  assign floor_q16 = {1'b0, cfg_path_latency_ns, 16'h0000};
  assign backlog_down = backlog - 33'(cfg_increment[47:16]);
  assign backlog_up = 48'(backlog) + wire_time(commit_desc);
  assign pre_end_down = pre_end - 33'(cfg_increment[47:16]);
  assign frozen = preempt_hold && pre_end != '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      backlog <= '0;
      pre_end <= '0;
    end else begin
      if (commit && !commit_discard)
        backlog <= backlog_up > 48'hFFFF_FFFF ? 33'hFFFF_FFFF : 33'(backlog_up);
      else if (frozen) backlog <= backlog;
      else if (backlog_down[32] || backlog_down < floor_q16) backlog <= floor_q16;
      else backlog <= backlog_down;
      if (commit && !commit_discard && commit_stream == StreamPreemptible)
        pre_end <= backlog_up > 48'hFFFF_FFFF ? 33'hFFFF_FFFF : 33'(backlog_up);
      else if (frozen) pre_end <= pre_end;
      else if (pre_end_down[32]) pre_end <= '0;
      else pre_end <= pre_end_down;
    end
  end

  // Fit of every class in this cycle
  logic [NumTc-1:0] fit_now;

  always_comb begin
    for (int tc = 0; tc < int'(NumTc); tc++) begin
      logic [SumW-1:0] need;
      need = {2'b00, now_ns, 16'h0000} + SumW'(backlog) + SumW'(wire_time(head_desc[tc])) +
          SumW'({cfg_guard_ns, 16'h0000});
      fit_now[tc] = head_valid[tc] && gate_open[tc] &&
          (&close_ns[tc] || need <= {2'b00, close_ns[tc], 16'h0000}) &&
          (!class_stream[tc] || &next_hold_ns || need <= {2'b00, next_hold_ns, 16'h0000});
    end
  end

  // Fit and heads of the last Latency cycles, and how long each class has stayed ready
  logic [Latency-1:0][NumTc-1:0] fit_past;
  descriptor_t [Latency-1:0][NumTc-1:0] head_past;
  descriptor_t [NumTc-1:0] head_now;
  logic [Latency:0] known;
  logic [NumTc-1:0][3:0] ready_run;
  logic enable_last;
  logic pre_enable_last;

  always_comb for (int tc = 0; tc < int'(NumTc); tc++) head_now[tc] = head_desc[tc];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      known <= '0;
      ready_run <= '0;
    end else begin
      known <= {known[Latency-1:0], 1'b1};
      for (int tc = 0; tc < int'(NumTc); tc++) begin
        if (!(head_valid[tc] && gate_open[tc])) ready_run[tc] <= '0;
        else if (ready_run[tc] != 4'hF) ready_run[tc] <= ready_run[tc] + 4'd1;
      end
    end
  end

  always_ff @(posedge clk) begin
    fit_past <= {fit_past[Latency-2:0], fit_now};
    head_past <= {head_past[Latency-2:0], head_now};
    enable_last <= enable;
    pre_enable_last <= pre_enable;
  end

  // The backlog reaches its floor one cycle after the reset, so the checks of the first cycle
  // are left out
  logic sent;
  logic higher_passed;

  assign sent = commit && !commit_discard && known[Latency] && !ever_active;

  always_comb begin
    higher_passed = 1'b0;
    for (int tc = 0; tc < int'(NumTc); tc++) begin
      if (TcW'(tc) > commit_tc && fit_past[Latency-1][tc] && ready_run[tc] >= 4'(Latency) &&
          class_stream[tc] == commit_stream && !class_blocked[tc])
        higher_passed = 1'b1;
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n)
                   sent |-> fit_past[Latency-1][commit_tc] &&
                   commit_desc == head_past[Latency-1][commit_tc])
  else $error("class %0d sent without fitting before its close at its check", $sampled(commit_tc));

  assert property (@(posedge clk) disable iff (!rst_n) sent |-> !higher_passed)
  else $error("class %0d sent over a higher class that fit", $sampled(commit_tc));

  assert property (@(posedge clk) disable iff (!rst_n)
                   commit |-> (commit_stream == StreamExpress ? enable_last : pre_enable_last))
  else $error("commit while the selection of its stream was not enabled");

  // No preemptible copy is sent while the hold is set
  logic hold_last;

  always_ff @(posedge clk) hold_last <= preempt_hold;

  assert property (@(posedge clk) disable iff (!rst_n)
                   commit && !commit_discard && commit_stream == StreamPreemptible |-> !hold_last)
  else $error("preemptible class %0d committed during a hold", $sampled(commit_tc));

endmodule

bind mts_egress_select mts_egress_select_sva #(
    .BYTE_TIME_Q16(BYTE_TIME_Q16),
    .WIRE_ALIGN   (WIRE_ALIGN)
) u_egress_select_sva (
    .clk                (clk),
    .rst_n              (rst_n),
    .head_valid         (head_valid),
    .head_desc          (head_desc),
    .gate_open          (gate_open),
    .class_stream       (class_stream),
    .class_blocked      (class_blocked),
    .preempt_hold       (preempt_hold),
    .link_up            (link_up),
    .pre_enable         (pre_enable),
    .commit_stream      (commit_stream),
    .close_ns           (close_ns),
    .next_hold_ns       (next_hold_ns),
    .mm_cfg             (mm_cfg),
    .mm_status          (mm_status),
    .now_ns             (now_ns),
    .cfg_increment      (cfg_increment),
    .cfg_guard_ns       (cfg_guard_ns),
    .cfg_path_latency_ns(cfg_path_latency_ns),
    .enable             (enable),
    .commit             (commit),
    .commit_tc          (commit_tc),
    .commit_desc        (commit_desc),
    .commit_discard     (commit_discard)
);
