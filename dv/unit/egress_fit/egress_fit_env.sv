// Fit rule with preemption on one variant: the selection against a projection kept here from the
// rule, with the blocking bound, a cut, the hold limit, a held remainder with its cut charge and the
// worse setting
module egress_fit_env
  import mts_pkg::*;
#(
    parameter string              NAME          = "bus",
    parameter logic        [31:0] BYTE_TIME_Q16 = ByteTimeGmiiQ16,
    parameter int unsigned        WIRE_ALIGN    = 1,
    // Cases to run: all of them, only the preemptible floor and the express frames of a hold, or
    // only an express frame of a hold that the release overtakes
    parameter string              SCENARIO      = "all"
) (
    input  logic clk,
    output logic done,
    output int   errors
);

  localparam logic [63:0] Never = '1;
  localparam longint Increment = 64'h2_0000;
  localparam longint Floor = 64'd512 << 16;
  // T_P, the floor of a preemptible frame, with PRE_RELEASE_EXTRA of the variant
  localparam longint PreFloor = Floor + ((WIRE_ALIGN > 1 ? 64'd256 : 64'd511) << 16);
  localparam longint Saturated = 64'hFFFF_FFFF;
  localparam int unsigned GuardNs = 100;
  localparam int unsigned CutBytes = WIRE_ALIGN > 1 ? 32 : 24;
  localparam int unsigned PreClass = 1;
  localparam int unsigned ExpressClass = 6;

  // Unit under test
  logic rst_n;
  logic head_valid[NumTc];
  descriptor_t head_desc[NumTc];
  logic gate_open[NumTc];
  logic [TimeNsW-1:0] close_ns[NumTc];
  logic [TimeNsW-1:0] next_hold_ns;
  logic [TimeNsW-1:0] now_ns;
  logic [NumTc-1:0] class_stream;
  logic preempt_hold;
  mts_mac_pkg::mm_cfg_t mm_cfg;
  mts_mac_pkg::mm_status_t mm_status;
  logic commit;
  mm_stream_e commit_stream;
  logic [TcW-1:0] commit_tc;
  descriptor_t commit_desc;
  logic commit_discard;

  mts_egress_select #(
      .BYTE_TIME_Q16(BYTE_TIME_Q16),
      .WIRE_ALIGN   (WIRE_ALIGN)
  ) dut (
      .clk                (clk),
      .rst_n              (rst_n),
      .head_valid         (head_valid),
      .head_desc          (head_desc),
      .gate_open          (gate_open),
      .close_ns           (close_ns),
      .next_hold_ns       (next_hold_ns),
      .now_ns             (now_ns),
      .cfg_increment      (64'h2_0000_0000),
      .cfg_guard_ns       (16'(GuardNs)),
      .cfg_path_latency_ns(16'd512),
      .class_stream       (class_stream),
      .class_blocked      ('0),
      .preempt_hold       (preempt_hold),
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

  // Octet times from the specification: wire time, the blocking bound B and the cut's cost C
  function automatic longint align(input longint octets);
    return (octets + WIRE_ALIGN - 1) / WIRE_ALIGN * WIRE_ALIGN;
  endfunction

  function automatic longint wire_octets(input int length);
    return align((length < 64 ? 64 : length) + 20);
  endfunction

  function automatic longint block_octets(input int frag_size);
    return align(8 + 123 + 64 * frag_size + 12);
  endfunction

  function automatic longint octet_time(input longint octets);
    return octets * longint'(BYTE_TIME_Q16);
  endfunction

  function automatic longint max2(input longint left, input longint right);
    return left > right ? left : right;
  endfunction

  function automatic longint min2(input longint left, input longint right);
    return left < right ? left : right;
  endfunction

  // Queues of frame lengths
  int queue[NumTc][$];

  function automatic void update_heads();
    for (int tc = 0; tc < int'(NumTc); tc++) begin
      head_valid[tc] = queue[tc].size() != 0;
      head_desc[tc]  = '0;
      if (queue[tc].size() != 0) begin
        head_desc[tc].length = LenW'(queue[tc][0]);
        head_desc[tc].rtag_action = RtagKeep;
      end
    end
  endfunction

  // Projection from the rule, as durations from now in 2^-16 ns: F, X, S and E. Every cycle
  // each counts down by the increment, F, X and S never below T, and while the hold is set and E
  // is later than now, E and F stand still. In the cycle of a commit they only take the update.
  // When the hold sets while E is later than now, E and F move by C once. A frame chosen in the
  // cycle in which the hold sets is committed in the next cycle, and it is placed ahead of the
  // hold, so the charge is made after that commit.
  longint model_free;
  longint model_express_end;
  longint model_pre_start;
  longint model_pre_end;
  longint last_start;
  longint last_wire;
  longint last_pre_start;
  longint last_pre_end;
  longint last_pre_end_after;
  mm_stream_e last_stream;
  int idle_cycles;
  int commits;
  int express_chain;
  int since_commit;
  int since_charge;
  bit hold_last;
  bit charge_pending;
  bit exact;
  bit now_frozen;

  function automatic bit model_active();
    return mm_cfg.p_enable && mm_status.active;
  endfunction

  function automatic int model_frag();
    return mm_cfg.add_frag_size > mm_status.frag_size ? int'(mm_cfg.add_frag_size) :
        int'(mm_status.frag_size);
  endfunction

  task automatic fail(input string text);
    errors++;
    $error("%s: %s", NAME, text);
    if (errors > 20) $fatal(1, "too many errors");
  endtask

  task automatic model_commit(input int length, input mm_stream_e stream);
    longint wire_time;
    longint start;
    longint block_end;
    wire_time = octet_time(wire_octets(length));
    last_pre_start = model_pre_start;
    last_pre_end = model_pre_end;
    if (stream == StreamPreemptible || !model_active()) begin
      start = max2(stream == StreamPreemptible ? PreFloor : Floor, model_free);
      if (stream == StreamPreemptible) begin
        model_pre_start = start;
        model_pre_end = start + wire_time;
        model_free = model_pre_end;
      end else begin
        model_express_end = start + wire_time;
        model_free = model_express_end;
      end
    end else begin
      block_end = max2(model_pre_start, Floor) + octet_time(block_octets(model_frag()));
      start = max2(Floor, max2(model_express_end, min2(model_pre_end, block_end)));
      model_express_end = start + wire_time;
      if (preempt_hold && model_pre_end > 0) begin
        // Ahead of the held remainder, which may resume before the express frame ends
        model_pre_end = max2(model_pre_end, start) + wire_time + octet_time(CutBytes);
        model_free = max2(model_free, max2(model_pre_end, model_express_end));
      end else if (start < model_pre_end) begin
        model_pre_end = model_pre_end + wire_time + octet_time(CutBytes);
        model_free = max2(model_pre_end, model_express_end);
      end else begin
        model_free = model_express_end;
      end
      express_chain++;
    end
    // Every time saturates just under 65,536 ns
    model_free = min2(model_free, Saturated);
    model_express_end = min2(model_express_end, Saturated);
    model_pre_end = min2(model_pre_end, Saturated);
    if ($test$plusargs("trace"))
      $display(
          "%s %0t: commit %0d bytes stream %0d start %0d pre_start %0d pre_end %0d -> pre_end %0d x %0d f %0d",
          NAME,
          $time,
          length,
          stream,
          start,
          last_pre_start,
          last_pre_end,
          model_pre_end,
          model_express_end,
          model_free
      );
    last_start = start;
    last_pre_end_after = model_pre_end;
    last_wire = wire_time;
    last_stream = stream;
    commits++;
  endtask

  function automatic void model_step();
    bit frozen;
    frozen = preempt_hold && model_pre_end > 0;
    if (!frozen) begin
      model_free = max2(Floor, model_free - Increment);
      model_pre_end = max2(0, model_pre_end - Increment);
    end
    model_express_end = max2(Floor, model_express_end - Increment);
    model_pre_start   = max2(Floor, model_pre_start - Increment);
    // The unit may settle a few cycles after the rule
    if (model_free != Floor || model_pre_end != 0) idle_cycles = 0;
    else if (idle_cycles < 64) idle_cycles++;
    else express_chain = 0;
  endfunction

  function automatic void model_charge();
    model_pre_end = min2(model_pre_end + octet_time(CutBytes), Saturated);
    model_free = min2(model_free + octet_time(CutBytes), Saturated);
    if ($test$plusargs("trace"))
      $display("%s %0t: hold charge -> pre_end %0d f %0d", NAME, $time, model_pre_end, model_free);
  endfunction

  // The unit may be later than the rule by a few cycles for each express copy it placed while
  // the line was busy, never earlier
  task automatic compare(input string what, input longint actual, input longint rule);
    longint slack;
    slack = Increment * (4 + 7 * longint'(express_chain));
    if (exact ? actual != rule : actual < rule || actual > rule + slack)
      fail($sformatf("%s %0d (2^-16 ns) against %0d from the rule", what, actual, rule));
  endtask

  always @(posedge clk) begin
    if (!rst_n) begin
      model_free <= Floor;
      model_express_end <= Floor;
      model_pre_start <= Floor;
      model_pre_end <= 0;
      since_commit <= 0;
      since_charge <= 0;
      hold_last <= 1'b0;
      charge_pending <= 1'b0;
    end else begin
      if (!now_frozen) now_ns <= now_ns + 64'd2;
      if (commit && !commit_discard) begin
        if (queue[commit_tc].size() == 0) fail($sformatf("commit of empty class %0d", commit_tc));
        else begin
          model_commit(queue[commit_tc][0], commit_stream);
          void'(queue[commit_tc].pop_front());
          update_heads();
        end
        since_commit <= 0;
      end else begin
        model_step();
        since_commit <= since_commit + 1;
      end
      if (charge_pending) model_charge();
      charge_pending <= preempt_hold && !hold_last && model_pre_end > 0;
      hold_last <= preempt_hold;
      if (charge_pending) since_charge <= 0;
      else since_charge <= since_charge + 1;
    end
  end

  // The unit takes a commit in three cycles and a cut charge in up to five after the hold sets;
  // its times are compared once they settle. A preemptible choice may raise F to T_P a cycle
  // before its commit, so the cycle of a commit is not compared.
  always @(negedge clk) begin
    if (rst_n && !commit && since_commit >= 4 && since_charge >= 6) begin
      compare("F", longint'(dut.backlog), max2(Floor, model_free));
      if (!exact) begin
        compare("X", longint'(dut.u_projection.express_end), max2(Floor, model_express_end));
        compare("E", longint'(dut.u_projection.pre_end), max2(0, model_pre_end));
        compare("S", longint'(dut.u_projection.pre_start), max2(Floor, model_pre_start));
      end
    end
  end

  task automatic cycles(input int count);
    repeat (count) @(negedge clk);
  endtask

  task automatic enqueue(input int length, input int tc);
    queue[tc].push_back(length);
    update_heads();
  endtask

  task automatic wait_sent(input string what);
    int waited = 0;
    bit empty = 1'b0;
    while (!empty && waited < 20000) begin
      empty = 1'b1;
      for (int tc = 0; tc < int'(NumTc); tc++) if (queue[tc].size() != 0) empty = 1'b0;
      cycles(1);
      waited++;
    end
    if (!empty) fail($sformatf("%s: frames never committed", what));
  endtask

  task automatic wait_idle();
    wait_sent("idle");
    while (!(model_free == Floor && model_pre_end == 0 && model_express_end == Floor)) cycles(1);
    cycles(80);
  endtask

  task automatic set_preemption(input bit cfg_enable, input int cfg_frag, input bit status_active,
                                input int status_frag);
    mm_cfg.p_enable = cfg_enable;
    mm_cfg.add_frag_size = 2'(cfg_frag);
    mm_status.active = status_active;
    mm_status.frag_size = 2'(status_frag);
  endtask

  // Every class express, preemption off: the projection is release 1.0's backlog, exactly
  task automatic release_case();
    exact = 1'b1;
    for (int index = 0; index < 80; index++) begin
      enqueue($urandom_range(1500, 60), $urandom_range(7, 0));
      if ($urandom_range(2, 0) == 0) cycles($urandom_range(2000, 1));
    end
    wait_idle();
    exact = 1'b0;
  endtask

  // An express frame that comes one octet after a preemptible frame of 123 + 64a octets starts
  // when it ends, which is S + B and earlier than T + B
  task automatic block_case(input int frag_size);
    int pre_length;
    pre_length   = 123 + 64 * frag_size;
    class_stream = NumTc'(1) << PreClass;
    set_preemption(1'b1, frag_size, 1'b1, frag_size);
    cycles(20);
    enqueue(pre_length, PreClass);
    while (queue[PreClass].size() != 0) cycles(1);
    cycles(1);
    enqueue(100, ExpressClass);
    wait_sent("blocking bound");
    if (last_stream != StreamExpress) fail("blocking bound: express frame not last");
    if (last_start != last_pre_end)
      fail($sformatf("blocking bound at a = %0d: start %0d", frag_size, last_start));
    if (wire_octets(pre_length) != block_octets(frag_size))
      fail($sformatf("blocking bound at a = %0d: the frame is not the longest run", frag_size));
    wait_idle();
  endtask

  // An express frame cuts a long preemptible frame, whose end moves by W + C; a second express
  // frame cuts it again, and the next preemptible frame starts after the remainder
  task automatic cut_case();
    class_stream = NumTc'(1) << PreClass;
    set_preemption(1'b1, 0, 1'b1, 0);
    cycles(20);
    enqueue(1500, PreClass);
    while (queue[PreClass].size() != 0) cycles(1);
    cycles(2);
    enqueue(200, ExpressClass);
    while (queue[ExpressClass].size() != 0) cycles(1);
    cycles(1);
    if (last_start != last_pre_start + octet_time(block_octets(0)) || last_start >= last_pre_end)
      fail("cut: express start not max(S, T) + B ahead of E");
    if (last_pre_end_after != last_pre_end + octet_time(wire_octets(200)) + octet_time(CutBytes))
      fail("cut: E not moved by W + C");
    cycles(10);
    enqueue(64, ExpressClass);
    while (queue[ExpressClass].size() != 0) cycles(1);
    cycles(1);
    if (last_pre_end_after != last_pre_end + octet_time(wire_octets(64)) + octet_time(CutBytes))
      fail("cut: second express frame did not count its own cut");
    cycles(10);
    enqueue(300, PreClass);
    wait_sent("cut");
    if (last_stream != StreamPreemptible || last_start < last_pre_end)
      fail("cut: next preemptible frame not after the remainder");
    wait_idle();
  endtask

  // A preemptible frame that would end after the next hold time is refused, and taken when it
  // just fits; an express frame ignores the hold time. The time stands still meanwhile, so the
  // check does not depend on its cycle.
  task automatic hold_limit_case();
    longint need;
    longint end_ns;
    class_stream = NumTc'(1) << PreClass;
    set_preemption(1'b1, 0, 1'b1, 0);
    cycles(20);
    now_frozen = 1'b1;
    cycles(20);
    need = PreFloor + octet_time(wire_octets(500));
    end_ns = longint'(now_ns) + (need + 64'hFFFF) / 64'h1_0000 + longint'(GuardNs);
    next_hold_ns = 64'(end_ns - 1);
    enqueue(500, PreClass);
    enqueue(500, ExpressClass);
    cycles(300);
    if (queue[PreClass].size() != 1) fail("hold limit: frame crossing the next hold time taken");
    if (queue[ExpressClass].size() != 0) fail("hold limit: express frame held by the hold time");
    while (!(model_free == Floor && model_express_end == Floor)) cycles(1);
    cycles(10);
    if (queue[PreClass].size() != 1) fail("hold limit: frame crossing the next hold time taken");
    next_hold_ns = 64'(end_ns);
    cycles(40);
    if (queue[PreClass].size() != 0) fail("hold limit: frame that just fits not taken");
    next_hold_ns = Never;
    now_frozen   = 1'b0;
    wait_idle();
  endtask

  // A hold while the remainder of a preemptible frame is due charges C to E and F once and then
  // keeps them still, and an express frame in the hold goes ahead of the remainder
  task automatic held_case();
    longint end_held;
    longint free_held;
    longint held_end;
    class_stream = NumTc'(1) << PreClass;
    set_preemption(1'b1, 0, 1'b1, 0);
    cycles(20);
    enqueue(1500, PreClass);
    while (queue[PreClass].size() != 0) cycles(1);
    cycles(100);
    preempt_hold = 1'b1;
    cycles(10);
    end_held  = longint'(dut.u_projection.pre_end);
    free_held = longint'(dut.backlog);
    cycles(1000);
    if (longint'(dut.u_projection.pre_end) != end_held || longint'(dut.backlog) != free_held)
      fail("held remainder: E or F moved during the hold");
    enqueue(100, ExpressClass);
    cycles(200);
    if (queue[ExpressClass].size() != 0) fail("held remainder: express frame not taken");
    held_end = max2(last_pre_end, last_start) + octet_time(wire_octets(100)) + octet_time(CutBytes);
    if (last_pre_end_after != held_end)
      fail("held remainder: express frame during the hold not placed ahead of the remainder");
    cycles(1000);
    preempt_hold = 1'b0;
    wait_idle();
  endtask

  // An express frame that becomes ready well after the start of a long preemptible frame waits
  // up to B from the time it is ready, not from S. Its class closes so that it would fit if it
  // could start when ready but does not at T + B, so it is refused until the close moves.
  task automatic late_ready_case();
    longint block;
    longint express_wire;
    longint pre_ns;
    class_stream = NumTc'(1) << PreClass;
    set_preemption(1'b1, 0, 1'b1, 0);
    cycles(20);
    block = octet_time(block_octets(0));
    express_wire = octet_time(wire_octets(100));
    enqueue(1500, PreClass);
    while (queue[PreClass].size() != 0) cycles(1);
    pre_ns = longint'(now_ns);
    while (longint'(now_ns) < pre_ns + block / 64'h1_0000 + 200) cycles(1);
    close_ns[ExpressClass] = now_ns + 64'((Floor + express_wire + block / 2) / 64'h1_0000) +
        64'(GuardNs);
    enqueue(100, ExpressClass);
    cycles(100);
    if (queue[ExpressClass].size() != 1)
      fail("late ready: express frame taken although it ends after its close at T + B");
    close_ns[ExpressClass] = Never;
    wait_sent("late ready");
    if (last_stream != StreamExpress || last_start >= last_pre_end)
      fail("late ready: express frame not ahead of E");
    if (last_start != Floor + block) fail("late ready: express start not T + B");
    wait_idle();
  endtask

  // A preemptible frame committed behind a long express frame has not started when the next
  // express frame is committed, so that frame waits up to B from S
  task automatic future_start_case();
    class_stream = NumTc'(1) << PreClass;
    set_preemption(1'b1, 0, 1'b1, 0);
    cycles(20);
    enqueue(1500, ExpressClass);
    while (queue[ExpressClass].size() != 0) cycles(1);
    enqueue(1000, PreClass);
    while (queue[PreClass].size() != 0) cycles(1);
    if (last_stream != StreamPreemptible || last_start <= Floor)
      fail("future start: preemptible frame starts at T");
    cycles(2);
    enqueue(200, ExpressClass);
    wait_sent("future start");
    if (last_stream != StreamExpress || last_start != last_pre_start + octet_time(
            block_octets(0)
        ) || last_start >= last_pre_end)
      fail("future start: express start not S + B ahead of E");
    wait_idle();
  endtask

  // A hold that sets while a preemptible frame is on the line charges C to E and F once, also
  // when it sets in the cycle after the commit, before the unit has placed the frame. The unit's
  // own E and F are taken in the cycle in which the hold sets, because they may be later than the
  // rule's by a few cycles.
  task automatic hold_charge_case();
    longint end_before;
    longint free_before;
    longint unit_end;
    longint unit_free;
    class_stream = NumTc'(1) << PreClass;
    set_preemption(1'b1, 0, 1'b1, 0);
    for (int delay = 0; delay < 2; delay++) begin
      cycles(20);
      enqueue(1200, PreClass);
      while (queue[PreClass].size() != 0) cycles(1);
      if (delay != 0) cycles(300);
      end_before = model_pre_end;
      free_before = model_free;
      // Right after the commit the unit has not loaded E yet, which is F
      unit_end = delay == 0 ? longint'(dut.backlog) : longint'(dut.u_projection.pre_end);
      unit_free = longint'(dut.backlog);
      preempt_hold = 1'b1;
      cycles(20);
      if (model_pre_end != end_before + octet_time(
              CutBytes
          ) || model_free != free_before + octet_time(
              CutBytes
          ))
        fail($sformatf("hold charge %0d: the rule did not move E and F by C", delay));
      if (longint'(dut.u_projection.pre_end) != unit_end + octet_time(
              CutBytes
          ) || longint'(dut.backlog) != unit_free + octet_time(
              CutBytes
          ))
        fail($sformatf(
             "hold charge %0d: E %0d and F %0d not moved by C from %0d and %0d",
             delay,
             dut.u_projection.pre_end,
             dut.backlog,
             unit_end,
             unit_free
             ));
      cycles(500);
      if (longint'(dut.u_projection.pre_end) != unit_end + octet_time(
              CutBytes
          ) || longint'(dut.backlog) != unit_free + octet_time(
              CutBytes
          ))
        fail($sformatf("hold charge %0d: E or F moved during the hold", delay));
      preempt_hold = 1'b0;
      wait_idle();
    end
    preempt_hold = 1'b1;
    cycles(20);
    if (longint'(dut.backlog) != Floor || longint'(dut.u_projection.pre_end) != 0)
      fail("hold charge: C charged with no preemptible frame due");
    preempt_hold = 1'b0;
    cycles(20);
  endtask

  // Random express and preemptible frames with preemption active, in short bursts
  task automatic mixed_case();
    class_stream = NumTc'(1) << PreClass;
    set_preemption(1'b1, 0, 1'b1, 0);
    cycles(20);
    for (int index = 0; index < 200; index++) begin
      if ($urandom_range(1, 0) == 0) enqueue($urandom_range(1500, 60), PreClass);
      else enqueue($urandom_range(300, 60), $urandom_range(7, 2));
      cycles($urandom_range(300, 1));
      if (index % 4 == 3) wait_idle();
    end
    wait_idle();
  endtask

  // A change under way counts with the worse setting: the larger addFragSize, and not active
  task automatic worse_case();
    class_stream = NumTc'(1) << PreClass;
    set_preemption(1'b1, 0, 1'b1, 0);
    cycles(20);
    enqueue(1500, PreClass);
    while (queue[PreClass].size() != 0) cycles(1);
    set_preemption(1'b1, 3, 1'b1, 0);
    cycles(30);
    enqueue(100, ExpressClass);
    wait_sent("larger addFragSize");
    if (last_start != last_pre_start + octet_time(block_octets(3)))
      fail("worse setting: express start not max(S, T) + B at a = 3");
    wait_idle();

    for (int which = 0; which < 2; which++) begin
      set_preemption(1'b1, 0, 1'b1, 0);
      cycles(20);
      enqueue(1500, PreClass);
      while (queue[PreClass].size() != 0) cycles(1);
      if (which == 0) set_preemption(1'b1, 0, 1'b0, 0);
      else set_preemption(1'b0, 0, 1'b1, 0);
      cycles(30);
      enqueue(100, ExpressClass);
      wait_sent("not active");
      if (last_start != last_pre_end)
        fail($sformatf("worse setting %0d: express start not after the whole frame", which));
      wait_idle();
    end
    set_preemption(1'b0, 0, 1'b0, 0);
    class_stream = '0;
  endtask

  // A preemptible frame on an idle line starts from T_P, not T. Its class closes so that it would
  // fit from T but not from T_P, so it is refused until the close moves to the T_P end.
  task automatic pre_floor_case();
    longint need;
    longint end_ns;
    class_stream = NumTc'(1) << PreClass;
    set_preemption(1'b1, 0, 1'b1, 0);
    cycles(20);
    now_frozen = 1'b1;
    cycles(20);
    need = Floor + octet_time(wire_octets(400));
    end_ns = longint'(now_ns) + (need + 64'hFFFF) / 64'h1_0000 + longint'(GuardNs);
    close_ns[PreClass] = 64'(end_ns);
    enqueue(400, PreClass);
    cycles(300);
    if (queue[PreClass].size() != 1) fail("preemptible floor: frame checked against T taken");
    need = PreFloor + octet_time(wire_octets(400));
    end_ns = longint'(now_ns) + (need + 64'hFFFF) / 64'h1_0000 + longint'(GuardNs);
    close_ns[PreClass] = 64'(end_ns - 1);
    cycles(300);
    if (queue[PreClass].size() != 1) fail("preemptible floor: frame one ns past its close taken");
    close_ns[PreClass] = 64'(end_ns);
    cycles(40);
    if (queue[PreClass].size() != 0)
      fail("preemptible floor: frame that just fits from T_P not taken");
    else if (last_start != PreFloor)
      fail($sformatf("preemptible floor: start %0d against T_P %0d", last_start, PreFloor));
    close_ns[PreClass] = Never;
    now_frozen = 1'b0;
    wait_idle();

    // Behind a busy line F decides, and T_P does not add to it
    enqueue(1500, ExpressClass);
    while (queue[ExpressClass].size() != 0) cycles(1);
    enqueue(200, PreClass);
    while (queue[PreClass].size() != 0) cycles(1);
    if (last_start <= PreFloor) fail("preemptible floor: frame behind a long express frame at T_P");
    wait_idle();
    class_stream = '0;
    set_preemption(1'b0, 0, 1'b0, 0);
  endtask

  // Express frames committed while a hold stops E go ahead of the held remainder. A preemptible
  // frame of the longest uncut run is held at once, and two express frames follow. Each moves E
  // to the later of E and its own end, plus C, and F with it, and F never moves earlier.
  task automatic held_express_case();
    longint held_end;
    longint free_before;
    class_stream = NumTc'(1) << PreClass;
    set_preemption(1'b1, 0, 1'b1, 0);
    cycles(20);
    enqueue(123, PreClass);
    while (queue[PreClass].size() != 0) cycles(1);
    preempt_hold = 1'b1;
    cycles(20);
    for (int index = 0; index < 2; index++) begin
      free_before = longint'(dut.backlog);
      enqueue(64 + 400 * index, ExpressClass);
      while (queue[ExpressClass].size() != 0) cycles(1);
      cycles(12);
      held_end = max2(last_pre_end, last_start) + octet_time(wire_octets(64 + 400 * index)) +
          octet_time(CutBytes);
      if (last_pre_end_after != held_end)
        fail($sformatf("held express %0d: E %0d against %0d", index, last_pre_end_after, held_end));
      if (model_free != held_end)
        fail($sformatf("held express %0d: F %0d against E %0d", index, model_free, held_end));
      if (longint'(dut.backlog) < free_before)
        fail($sformatf(
             "held express %0d: F moved from %0d to %0d", index, free_before, longint'(dut.backlog)
             ));
    end
    cycles(200);
    preempt_hold = 1'b0;
    wait_idle();
    class_stream = '0;
    set_preemption(1'b0, 0, 1'b0, 0);
  endtask

  // An express frame committed during a hold whose release comes before that frame has ended.
  // The line then carries, after the commit, the whole express frame, a gap and the held
  // remainder, in either order, so F may not be earlier than their sum from the commit. The
  // remainder is the frame less what can leave before the cut: the octets up to the hold reaching
  // the port (gate latency and synchronizer, 40 ns allowed here) and the longest uncut run.
  task automatic held_release_case();
    longint commit_ns;
    longint hold_ns;
    longint express_ns;
    longint before_cut;
    longint remainder;
    longint line_free;
    longint unit_free;
    longint octet_ns;
    class_stream = NumTc'(1) << PreClass;
    set_preemption(1'b1, 0, 1'b1, 0);
    octet_ns = longint'(BYTE_TIME_Q16);
    cycles(20);
    enqueue(1500, PreClass);
    while (queue[PreClass].size() != 0) cycles(1);
    commit_ns = longint'(now_ns) - 4;
    cycles(10);
    preempt_hold = 1'b1;
    hold_ns = longint'(now_ns);
    enqueue(1500, ExpressClass);
    while (queue[ExpressClass].size() != 0) cycles(1);
    express_ns = longint'(now_ns) - 4;
    cycles(20);
    preempt_hold = 1'b0;
    before_cut = ((hold_ns + 40 - commit_ns) << 16) / octet_ns + 1 + 123;
    remainder = 1500 - before_cut + 8;
    line_free = (express_ns << 16) + octet_time(1508 + 12 + remainder);
    for (int check = 0; check < 4; check++) begin
      cycles(100);
      unit_free = (longint'(now_ns) << 16) + longint'(dut.backlog);
      if ($test$plusargs("trace"))
        $display("%s: line free %0d, unit %0d, rule %0d (2^-16 ns)", NAME, line_free, unit_free,
                 (longint'(now_ns) << 16) + model_free);
      if (unit_free < line_free)
        fail($sformatf("held release: F ends %0d ns before the line is free",
                       (line_free - unit_free) >> 16));
    end
    wait_idle();
    class_stream = '0;
    set_preemption(1'b0, 0, 1'b0, 0);
  endtask

  initial begin
    done = 1'b0;
    errors = 0;
    commits = 0;
    express_chain = 0;
    idle_cycles = 0;
    exact = 1'b0;
    now_frozen = 1'b0;
    rst_n = 1'b0;
    now_ns = 64'd5000;
    next_hold_ns = Never;
    preempt_hold = 1'b0;
    class_stream = '0;
    mm_cfg = '0;
    mm_status = '0;
    for (int tc = 0; tc < int'(NumTc); tc++) begin
      gate_open[tc] = 1'b1;
      close_ns[tc]  = Never;
    end
    update_heads();
    cycles(4);
    rst_n = 1'b1;
    cycles(20);
    if (SCENARIO == "hold") begin
      pre_floor_case();
      held_express_case();
    end else if (SCENARIO == "held_release") begin
      held_release_case();
    end else begin
      release_case();
      for (int frag_size = 0; frag_size < 4; frag_size++) block_case(frag_size);
      cut_case();
      hold_limit_case();
      held_case();
      late_ready_case();
      future_start_case();
      hold_charge_case();
      mixed_case();
      worse_case();
    end
    $display("%s: %0d commits, %0d errors", NAME, commits, errors);
    done = 1'b1;
  end

endmodule
