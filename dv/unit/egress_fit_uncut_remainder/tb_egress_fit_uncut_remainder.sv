// Express frame ready while an uncuttable continuation is on the line, in the bus variant
//
// A 1,500-byte preemptible frame P1 is cut by an express frame X1 so that 100 frame octets remain.
// A remainder of 123 octets or less can never be cut again, so an express frame X2 that becomes
// ready after the continuation has started waits for its preamble, those octets and the gap.
// X2's class closes well before that, so X2 must be refused. Line times here are one line that
// the specification allows: every frame reaches the line EGRESS_LATENCY_MAX after it is queued,
// which is no later than its check, and each cut is placed as late as X1 allows.
module tb_egress_fit_uncut_remainder;
  import mts_pkg::*;

  localparam logic [63:0] Never = '1;
  localparam longint OctetNs = 8;
  localparam longint LatencyNs = 512;
  localparam int unsigned GuardNs = 100;
  localparam int unsigned PreClass = 1;
  localparam int unsigned FirstClass = 6;
  localparam int unsigned SecondClass = 5;
  localparam int PreLength = 1500;
  localparam int ExpressLength = 64;
  localparam longint Remainder = 100;
  localparam longint ReadyInContinuation = 30;
  localparam longint MarginNs = 160;

  logic clk = 1'b0;
  always #1 clk = !clk;

  // Unit under test
  logic rst_n;
  logic head_valid[NumTc];
  descriptor_t head_desc[NumTc];
  logic gate_open[NumTc];
  logic [TimeNsW-1:0] close_ns[NumTc];
  logic [TimeNsW-1:0] now_ns;
  logic [NumTc-1:0] class_stream;
  mts_mac_pkg::mm_cfg_t mm_cfg;
  mts_mac_pkg::mm_status_t mm_status;
  logic commit;
  mm_stream_e commit_stream;
  logic [TcW-1:0] commit_tc;
  descriptor_t commit_desc;
  logic commit_discard;

  mts_egress_select #(
      .BYTE_TIME_Q16(ByteTimeGmiiQ16),
      .WIRE_ALIGN   (1)
  ) dut (
      .clk                (clk),
      .rst_n              (rst_n),
      .head_valid         (head_valid),
      .head_desc          (head_desc),
      .gate_open          (gate_open),
      .close_ns           (close_ns),
      .next_hold_ns       (Never),
      .now_ns             (now_ns),
      .cfg_increment      (64'h2_0000_0000),
      .cfg_guard_ns       (16'(GuardNs)),
      .cfg_path_latency_ns(16'(LatencyNs)),
      .class_stream       (class_stream),
      .class_blocked      ('0),
      .preempt_hold       (1'b0),
      .mm_cfg             (mm_cfg),
      .mm_status          (mm_status),
      .enable             (1'b1),
      .pre_enable         (1'b1),
      .hold_off           (1'b0),
      .link_up            (1'b1),
      .commit             (commit),
      .commit_stream      (commit_stream),
      .commit_tc          (commit_tc),
      .commit_desc        (commit_desc),
      .commit_discard     (commit_discard)
  );

  int errors;
  int pending[NumTc];
  longint commit_ns[NumTc];

  task automatic fail(input string text);
    errors++;
    $error("%s", text);
  endtask

  function automatic longint wire_octets(input int length);
    return (length < 64 ? 64 : length) + 20;
  endfunction

  // Line time in whole octets, no later than the given time
  function automatic longint octet_floor(input longint time_ns);
    return time_ns / OctetNs * OctetNs;
  endfunction

  task automatic enqueue(input int tc, input int length);
    pending[tc] = length;
    head_desc[tc] = '0;
    head_desc[tc].length = LenW'(length);
    head_desc[tc].rtag_action = RtagKeep;
    head_valid[tc] = 1'b1;
  endtask

  always @(posedge clk) begin
    if (rst_n) now_ns <= now_ns + 64'd2;
    if (rst_n && commit && !commit_discard) begin
      if (!head_valid[commit_tc]) fail($sformatf("commit of empty class %0d", commit_tc));
      head_valid[commit_tc] = 1'b0;
      commit_ns[commit_tc]  = longint'(now_ns);
    end
  end

  task automatic wait_commit(input int tc, input string what);
    int waited = 0;
    while (head_valid[tc] && waited < 5000) begin
      @(negedge clk);
      waited++;
    end
    if (head_valid[tc]) fail($sformatf("%s never committed", what));
  endtask

  task automatic wait_until(input longint time_ns);
    while (longint'(now_ns) < time_ns) @(negedge clk);
  endtask

  longint pre_start;
  longint first_ready;
  longint remainder_low;
  longint continuation_start;
  longint continuation_end;
  longint second_ready;
  longint second_close;

  initial begin
    errors = 0;
    rst_n = 1'b0;
    now_ns = 64'd5000;
    class_stream = NumTc'(1) << PreClass;
    mm_cfg = '0;
    mm_cfg.p_enable = 1'b1;
    mm_status = '0;
    mm_status.active = 1'b1;
    for (int tc = 0; tc < int'(NumTc); tc++) begin
      gate_open[tc]  = 1'b1;
      close_ns[tc]   = Never;
      head_valid[tc] = 1'b0;
      head_desc[tc]  = '0;
    end
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    repeat (200) @(negedge clk);

    // P1 on an idle line
    pre_start = octet_floor(longint'(now_ns) + LatencyNs);
    enqueue(PreClass, PreLength);
    wait_commit(PreClass, "preemptible frame");

    // X1 cuts P1 so that the remainder is about 100 frame octets. Its cut ends with the mCRC and the
    // gap before X1's preamble.
    wait_until(pre_start + (8 + PreLength + 16 - Remainder) * OctetNs - LatencyNs);
    first_ready = octet_floor(longint'(now_ns) + LatencyNs);
    enqueue(FirstClass, ExpressLength);
    wait_commit(FirstClass, "first express frame");
    remainder_low = (pre_start + (8 + PreLength) * OctetNs - (first_ready - 16 * OctetNs)) / OctetNs;
    if (remainder_low < 64 || remainder_low > 123)
      fail($sformatf("setup: remainder of %0d octets is not one uncuttable cut", remainder_low));
    if (first_ready <= pre_start + (8 + 60 + 16) * OctetNs)
      fail("setup: X1 is ready before P1's first allowed cut");

    // The continuation follows X1 and its gap, and cannot be cut again
    continuation_start = first_ready + wire_octets(ExpressLength) * OctetNs;
    continuation_end = continuation_start + (8 + remainder_low + 12) * OctetNs;

    // X2 becomes ready after the continuation has started, and its class closes MarginNs after the
    // end that it would have if it could start when ready
    wait_until(continuation_start + ReadyInContinuation * OctetNs - LatencyNs);
    second_ready = octet_floor(longint'(now_ns) + LatencyNs);
    second_close = longint'(now_ns) + LatencyNs + wire_octets(ExpressLength) * OctetNs + GuardNs +
        MarginNs;
    if (second_ready >= continuation_start + (8 + remainder_low) * OctetNs)
      fail("setup: X2 is not ready within the continuation");
    close_ns[SecondClass] = 64'(second_close);
    enqueue(SecondClass, ExpressLength);
    repeat (400) @(negedge clk);

    $display("P1 start %0d, X1 ready %0d, remainder %0d octets, continuation %0d to %0d", pre_start,
             first_ready, remainder_low, continuation_start, continuation_end);
    $display("X2 ready %0d, close %0d, earliest end with guard %0d", second_ready, second_close,
             continuation_end + wire_octets(ExpressLength) * OctetNs + GuardNs);
    if (!head_valid[SecondClass]) begin
      if (continuation_end + wire_octets(ExpressLength) * OctetNs + GuardNs > second_close)
        fail($sformatf(
             "X2 committed at %0d although it cannot start before %0d and then ends %0d ns after its close",
             commit_ns[SecondClass],
             continuation_end,
             continuation_end + wire_octets(ExpressLength) * OctetNs + GuardNs - second_close
             ));
    end

    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

  initial begin
    repeat (200_000) @(posedge clk);
    $fatal(1, "watchdog: test did not finish");
  end
endmodule
