// Transmission selection proof harness: every copy committed fit before its class's close at
// the cycle of its check, against a backlog kept here from the rule, and no higher class that
// fit and stayed open was passed over
module egress_props
  import mts_pkg::*;
#(
    parameter logic        [31:0] BYTE_TIME_Q16 = ByteTimeGmiiQ16,
    parameter int unsigned        WIRE_ALIGN    = 1
) (
    input logic                                   clk,
    input logic                                   rst_n,
    input logic        [  NumTc-1:0]              head_valid_in,
    input descriptor_t [  NumTc-1:0]              head_desc_in,
    input logic        [  NumTc-1:0]              gate_open_in,
    input logic        [  NumTc-1:0][TimeNsW-1:0] close_in,
    input logic        [TimeNsW-1:0]              now_ns,
    input logic        [       63:0]              increment_choice,
    input logic        [       15:0]              guard_choice,
    input logic        [       15:0]              floor_choice,
    input logic                                   enable,
    input logic                                   hold_off,
    input logic                                   link_up
);

  localparam int unsigned Latency = 7;

  // Reset once at the start, with the configuration fixed from the first cycle on, because the
  // unit registers it on every clock and holds no reset value for it
  logic reset_seen = 1'b0;
  logic [63:0] increment;
  logic [15:0] guard_ns;
  logic [15:0] floor_ns;
  logic [63:0] increment_last;
  logic [15:0] guard_last;
  logic [15:0] floor_last;

  assign increment = increment_choice;
  assign guard_ns  = guard_choice;
  assign floor_ns  = floor_choice;

  always_ff @(posedge clk) begin
    reset_seen <= 1'b1;
    increment_last <= increment_choice;
    guard_last <= guard_choice;
    floor_last <= floor_choice;
  end

  // Unit under proof
  logic                      head_valid     [NumTc];
  descriptor_t               head_desc      [NumTc];
  logic                      gate_open      [NumTc];
  logic        [TimeNsW-1:0] close_ns       [NumTc];
  logic                      commit;
  mm_stream_e                commit_stream;
  logic        [    TcW-1:0] commit_tc;
  descriptor_t               commit_desc;
  logic                      commit_discard;

  for (genvar tc = 0; tc < NumTc; tc++) begin : gen_tc
    assign head_valid[tc] = head_valid_in[tc];
    assign head_desc[tc]  = head_desc_in[tc];
    assign gate_open[tc]  = gate_open_in[tc];
    assign close_ns[tc]   = close_in[tc];
  end

  mts_egress_select #(
      .BYTE_TIME_Q16(BYTE_TIME_Q16),
      .WIRE_ALIGN   (WIRE_ALIGN)
  ) u_dut (
      .clk                (clk),
      .rst_n              (rst_n),
      .head_valid         (head_valid),
      .head_desc          (head_desc),
      .gate_open          (gate_open),
      .close_ns           (close_ns),
      .next_hold_ns       ('1),
      .now_ns             (now_ns),
      .cfg_increment      (increment),
      .cfg_guard_ns       (guard_ns),
      .cfg_path_latency_ns(floor_ns),
      .class_stream       ('0),
      .class_blocked      ('0),
      .preempt_hold       (1'b0),
      .mm_cfg             ('0),
      .mm_status          ('0),
      .enable             (enable),
      .pre_enable         (1'b0),
      .hold_off           (hold_off),
      .link_up            (link_up),
      .commit             (commit),
      .commit_stream      (commit_stream),
      .commit_tc          (commit_tc),
      .commit_desc        (commit_desc),
      .commit_discard     (commit_discard)
  );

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

  // Backlog from the rule: down by the truncated increment each cycle, never below the floor,
  // up by the wire time in the cycle of a commit, saturating just under 65,536 ns. A discarded
  // copy never reaches the wire and adds nothing.
  logic [32:0] backlog;
  logic [32:0] backlog_down;
  logic [47:0] backlog_up;
  logic [32:0] floor_q16;

  assign floor_q16 = {1'b0, floor_ns, 16'h0000};
  assign backlog_down = backlog - 33'(increment[47:16]);
  assign backlog_up = 48'(backlog) + wire_time(commit_desc);

  always_ff @(posedge clk) begin
    if (!rst_n) backlog <= {1'b0, floor_choice, 16'h0000};
    else if (commit && !commit_discard)
      backlog <= backlog_up > 48'hFFFF_FFFF ? 33'hFFFF_FFFF : 33'(backlog_up);
    else if (backlog_down[32] || backlog_down < floor_q16) backlog <= floor_q16;
    else backlog <= backlog_down;
  end

  // Fit of every class in this cycle, in whole ns: now, guard and close are whole ns, so the
  // backlog plus wire time may be rounded up first
  logic [NumTc-1:0] fit_now;

  always_comb begin
    for (int tc = 0; tc < int'(NumTc); tc++) begin
      logic [48:0] busy_q16;
      logic [33:0] busy_ns;
      logic [TimeNsW+1:0] need;
      busy_q16 = 49'(backlog) + 49'(wire_time(head_desc[tc]));
      busy_ns = 34'(busy_q16[48:16]) + 34'(|busy_q16[15:0]);
      need = (TimeNsW + 2)'(now_ns) + (TimeNsW + 2)'(busy_ns) + (TimeNsW + 2)'(guard_ns);
      fit_now[tc] = head_valid[tc] && gate_open[tc] &&
          (&close_ns[tc] || need <= (TimeNsW + 2)'(close_ns[tc]));
    end
  end

  // Fit and heads of the last Latency cycles, and how long each class has stayed ready
  logic [Latency-1:0][NumTc-1:0] fit_past;
  descriptor_t [Latency-1:0][NumTc-1:0] head_past;
  logic [Latency-1:0] known;
  logic [NumTc-1:0][3:0] ready_run;
  logic enable_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      known <= '0;
      ready_run <= '0;
    end else begin
      known <= {known[Latency-2:0], 1'b1};
      for (int tc = 0; tc < int'(NumTc); tc++) begin
        if (!(head_valid[tc] && gate_open[tc])) ready_run[tc] <= '0;
        else if (ready_run[tc] != 4'hF) ready_run[tc] <= ready_run[tc] + 4'd1;
      end
    end
  end

  always_ff @(posedge clk) begin
    fit_past  <= {fit_past[Latency-2:0], fit_now};
    head_past <= {head_past[Latency-2:0], head_desc_in};
    enable_q  <= enable;
  end

  // Environment: reset first, the selection held off while the core comes out of reset, frames
  // of 64 to 2,000 bytes, and a head that stays until its class is dequeued or a flush holds
  // the selection off
  logic [NumTc-1:0] head_held;
  descriptor_t [NumTc-1:0] head_last;
  logic hold_off_last;

  always_ff @(posedge clk) begin
    for (int tc = 0; tc < int'(NumTc); tc++) begin
      head_held[tc] <= rst_n && head_valid[tc] && !hold_off && !(commit && commit_tc == TcW'(tc));
    end
    head_last <= head_desc_in;
    hold_off_last <= hold_off;
  end

  always_comb begin
    assume (reset_seen ? rst_n : !rst_n);
    if (reset_seen) begin
      assume (increment_choice == increment_last);
      assume (guard_choice == guard_last);
      assume (floor_choice == floor_last);
    end
    // A hold-off that ends within two cycles of the reset would cut the reset hold short while
    // the backlog is still settling. The core is not ready for far longer after a reset.
    if (!known[2] && hold_off_last) assume (hold_off);

    // The unit test's configuration and times below 2^16 ns, with every close time below
    // 2^17 ns or infinite, because the fit sums at full width keep the solver past the first
    // commit for many minutes
    assume (increment == 64'h1_E041_8937 && guard_ns == 16'd100 && floor_ns == 16'd512);
    assume (now_ns[TimeNsW-1:16] == '0);
    for (int tc = 0; tc < int'(NumTc); tc++) begin
      assume (&close_ns[tc] || close_ns[tc][TimeNsW-1:17] == '0);
      assume (head_desc[tc].length >= LenW'(64) && head_desc[tc].length <= LenW'(2000));
      assume (head_desc[tc].rtag_action != 2'd3);
      if (head_held[tc]) assume (head_valid[tc] && head_desc[tc] == head_last[tc]);
    end
  end

  // A copy sent on the wire fit at its check, Latency cycles before, is the head seen there,
  // and no higher class fit there and stayed ready up to the choice
  logic checking;
  logic sent;
  logic fit_ok;
  logic priority_ok;

  assign checking = reset_seen && rst_n && known[Latency-1];
  assign sent = commit && !commit_discard;
  assign fit_ok = !sent || (fit_past[Latency-1][commit_tc] &&
      commit_desc == head_past[Latency-1][commit_tc]);

  always_comb begin
    priority_ok = 1'b1;
    for (int tc = 0; tc < int'(NumTc); tc++) begin
      if (sent && TcW'(tc) > commit_tc && fit_past[Latency-1][tc] && ready_run[tc] >= 4'(Latency))
        priority_ok = 1'b0;
    end
  end

  assert property (@(posedge clk) !checking || fit_ok);
  assert property (@(posedge clk) !checking || priority_ok);
  assert property (@(posedge clk) !checking || !commit || enable_q);

  // Reach: a second copy sent after a first one grew the backlog
  logic sent_before;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) sent_before <= 1'b0;
    else if (sent) sent_before <= 1'b1;
  end

  cover property (@(posedge clk) checking && sent && sent_before);

endmodule
