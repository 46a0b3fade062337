// Unit testbench of the queue manager, both variants side by side
module queue_mgr_harness
  import mts_pkg::*;
#(
    parameter int unsigned NUM_PORTS = BusNumPorts,
    parameter int unsigned QUEUE_DEPTH = BusQueueDepth,
    parameter int unsigned SEED = 1
) (
    input  logic clk,
    input  logic rst_n,
    input  logic stop,
    output int   dequeued,
    output int   flushes,
    output int   errors
);
  localparam int unsigned HeadTimeout = 200;

  logic resv_valid;
  logic [TcW-1:0] resv_tc;
  logic [MaxPorts-1:0] resv_mask;
  logic [MaxPorts-1:0] resv_grant;
  logic resv_ret_valid;
  logic [TcW-1:0] resv_ret_tc;
  logic [MaxPorts-1:0] resv_ret_mask;
  logic enq_valid;
  logic enq_ready;
  logic [PortW-1:0] enq_port;
  logic [TcW-1:0] enq_tc;
  descriptor_t enq_desc;
  logic head_valid[NUM_PORTS][NumTc];
  descriptor_t head_desc[NUM_PORTS][NumTc];
  logic deq_valid[NUM_PORTS];
  logic [TcW-1:0] deq_tc[NUM_PORTS];
  logic [QueueCntW-1:0] cfg_queue_limit[NUM_PORTS][NumTc];
  logic [QueueCntW-1:0] queue_level[NUM_PORTS][NumTc];
  logic flush_active;
  logic flush_clear;
  logic flush_req;
  logic init_done;
  logic evt_ecc_single;
  logic evt_ecc_double;
  logic inj_req;
  logic inj_double;
  logic inj_done;

  mts_queue_mgr #(
      .NUM_PORTS  (NUM_PORTS),
      .QUEUE_DEPTH(QUEUE_DEPTH)
  ) dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .resv_valid     (resv_valid),
      .resv_tc        (resv_tc),
      .resv_mask      (resv_mask),
      .resv_grant     (resv_grant),
      .resv_ret_valid (resv_ret_valid),
      .resv_ret_tc    (resv_ret_tc),
      .resv_ret_mask  (resv_ret_mask),
      .enq_valid      (enq_valid),
      .enq_ready      (enq_ready),
      .enq_port       (enq_port),
      .enq_tc         (enq_tc),
      .enq_desc       (enq_desc),
      .head_valid     (head_valid),
      .head_desc      (head_desc),
      .deq_valid      (deq_valid),
      .deq_tc         (deq_tc),
      .cfg_queue_limit(cfg_queue_limit),
      .queue_level    (queue_level),
      .flush_active   (flush_active),
      .flush_clear    (flush_clear),
      .flush_req      (flush_req),
      .init_done      (init_done),
      .evt_ecc_single (evt_ecc_single),
      .evt_ecc_double (evt_ecc_double),
      .inj_req        (inj_req),
      .inj_double     (inj_double),
      .inj_done       (inj_done)
  );

  // Reference model: queues of descriptor numbers, reservations per queue
  typedef struct {
    descriptor_t desc;
    int poison;
  } entry_t;

  typedef struct {
    logic [PortW-1:0] port;
    logic [TcW-1:0] tc;
    descriptor_t desc;
  } enqueue_t;

  entry_t model[NUM_PORTS][NumTc][$];
  int reserved[NUM_PORTS][NumTc];
  int missing[NUM_PORTS][NumTc];
  bit dequeued_last[NUM_PORTS][NumTc];
  enqueue_t to_enqueue[$];
  descriptor_t recent_taken[$];
  logic [MaxPorts-1:0] expected_grant;
  logic [TcW-1:0] grant_tc;
  bit grant_due;
  bit grant_check;
  logic [MaxPorts-1:0] checked_grant;
  int since_reset;
  int serial;
  int cycle;

  // Injection bookkeeping
  int inj_pending;
  typedef struct {
    bit fired;
    logic [PortW-1:0] port;
    logic [TcW-1:0] tc;
    descriptor_t desc;
  } history_t;
  history_t enq_history[2];
  bit double_outstanding;
  int singles_expected, singles_seen;

  // Flush emulation
  int flush_hold;
  bit flush_wanted;

  // Traffic phases: ports drain slowly, then fast. An egress port takes at most one copy per
  // minimum frame time, 36 cycles on XGMII, and this rate serves both variants. A faster drain
  // would ask the ring for more reads than its one port gives, since every take costs a read.
  localparam int TakeGap = 35;
  int drain_odds[NUM_PORTS];
  int take_gap  [NUM_PORTS];

  function automatic descriptor_t make_desc();
    descriptor_t desc;
    serial++;
    desc.head = CellW'(serial);
    desc.length = LenW'(serial >> CellW);
    desc.rtag_action = rtag_action_e'($urandom_range(0, 2));
    return desc;
  endfunction

  task automatic clear_model();
    for (int port = 0; port < int'(NUM_PORTS); port++)
      for (int tc = 0; tc < int'(NumTc); tc++) begin
        model[port][tc].delete();
        reserved[port][tc] = 0;
        missing[port][tc] = 0;
        dequeued_last[port][tc] = 0;
      end
    to_enqueue.delete();
    double_outstanding = 0;
  endtask

  initial begin
    void'($urandom(SEED));
    serial = 0;
    cycle = 0;
    dequeued = 0;
    flushes = 0;
    errors = 0;
    singles_expected = 0;
    singles_seen = 0;
    inj_pending = 0;
    enq_history[0].fired = 0;
    enq_history[1].fired = 0;
    flush_hold = 0;
    flush_wanted = 0;
    grant_due = 0;
    grant_check = 0;
    since_reset = 0;
    clear_model();
    for (int port = 0; port < int'(NUM_PORTS); port++) begin
      // Some ports get small limits, so the queue limit is hit often
      for (int tc = 0; tc < NumTc; tc++)
      cfg_queue_limit[port][tc] = port % 3 == 1 ? QueueCntW'(3 + tc % 2) :
            port % 3 == 2 && tc == 7 ? QueueCntW'(QUEUE_DEPTH + 9) : QueueCntW'(QUEUE_DEPTH);
      drain_odds[port] = 4;
      take_gap[port]   = 0;
    end
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;

    if (!rst_n) begin
      // Events still owed when the reset came are lost with it
      if (singles_seen > singles_expected) begin
        $error("corrected descriptors %0d before the reset, model %0d", singles_seen,
               singles_expected);
        errors++;
      end
      singles_expected = singles_seen;
      clear_model();
      resv_valid <= 1'b0;
      resv_ret_valid <= 1'b0;
      enq_valid <= 1'b0;
      for (int port = 0; port < int'(NUM_PORTS); port++) deq_valid[port] <= 1'b0;
      flush_active <= 1'b0;
      flush_clear <= 1'b0;
      inj_req <= 1'b0;
      inj_double <= 1'b0;
      inj_pending = 0;
      enq_history[0].fired = 0;
      enq_history[1].fired = 0;
      grant_due = 0;
      grant_check = 0;
      since_reset = 0;
      flush_wanted = 0;
      flush_hold = 0;
    end else begin
      since_reset++;

      // Levels and heads against the model
      for (int port = 0; port < int'(NUM_PORTS); port++) begin
        for (int tc = 0; tc < int'(NumTc); tc++) begin
          int expected_level;
          expected_level = model[port][tc].size() + reserved[port][tc];
          if (queue_level[port][tc] != QueueCntW'(expected_level)) begin
            $error("queue %0d.%0d level %0d, model %0d", port, tc, queue_level[port][tc],
                   expected_level);
            errors++;
          end
          if (head_valid[port][tc]) begin
            if (dequeued_last[port][tc]) begin
              $error("queue %0d.%0d head still valid after its dequeue", port, tc);
              errors++;
            end
            if (model[port][tc].size() == 0 || head_desc[port][tc] != model[port][tc][0].desc) begin
              $error("queue %0d.%0d head %p not the model's", port, tc, head_desc[port][tc]);
              errors++;
            end
            missing[port][tc] = 0;
          end else if (model[port][tc].size() > 0 && model[port][tc][0].poison != 2 &&
                       !flush_active) begin
            missing[port][tc]++;
            if (missing[port][tc] > int'(HeadTimeout)) begin
              $error("queue %0d.%0d holds %0d but its head never came back", port, tc,
                     model[port][tc].size());
              errors++;
              missing[port][tc] = 0;
            end
          end
          dequeued_last[port][tc] = 0;
        end
      end

      // The clear empties every queue at this edge
      if (flush_clear) begin
        clear_model();
        flushes++;
        grant_due = 0;
      end

      // Reservation sampled by the unit at this edge, its grant visible at the next
      if (grant_check) begin
        if (resv_grant != checked_grant) begin
          $error("grant %b, model %b", resv_grant, checked_grant);
          errors++;
        end
      end else if (resv_grant != '0) begin
        $error("grant %b without a reservation", resv_grant);
        errors++;
      end
      grant_check   = grant_due;
      checked_grant = expected_grant;
      if (grant_due) begin
        for (int port = 0; port < int'(NUM_PORTS); port++) begin
          if (expected_grant[port]) begin
            reserved[port][grant_tc]++;
            if ($urandom_range(0, 9) != 0) begin
              enqueue_t item;
              item.port = PortW'(port);
              item.tc   = grant_tc;
              item.desc = make_desc();
              to_enqueue.push_back(item);
            end
          end
        end
      end
      grant_due = 0;

      // Injection: held until done, which comes two edges after the enqueue that carried it
      if (inj_done) begin
        // The copy may already have been taken, since a head loaded from the enqueue is valid
        // at once, and its ring word is then read back after the take.
        if (enq_history[1].fired && inj_pending != 0) begin
          bit found;
          found = 0;
          for (
              int index = 0; index < model[enq_history[1].port][enq_history[1].tc].size(); index++
          ) begin
            if (model[enq_history[1].port][enq_history[1].tc][index].desc == enq_history[1].desc)
            begin
              model[enq_history[1].port][enq_history[1].tc][index].poison = inj_pending;
              found = 1;
            end
          end
          foreach (recent_taken[index]) begin
            if (!found && recent_taken[index] == enq_history[1].desc) begin
              if (inj_pending == 1) singles_expected++;
              found = 1;
            end
          end
          if (found && inj_pending == 2) double_outstanding = 1;
        end
        inj_pending = 0;
        inj_req <= 1'b0;
      end else if (!stop && !flush_active && !flush_wanted && init_done && !inj_req &&
                   !double_outstanding && $urandom_range(
              0, 299
          ) == 0) begin
        inj_req <= 1'b1;
        inj_double <= $urandom_range(0, 2) == 0;
      end
      if (inj_req && !inj_done) inj_pending = inj_double ? 2 : 1;
      enq_history[1] = enq_history[0];
      enq_history[0].fired = 0;

      // Enqueue accepted
      if (enq_valid && enq_ready) begin
        entry_t entry;
        entry.desc   = enq_desc;
        entry.poison = 0;
        model[enq_port][enq_tc].push_back(entry);
        reserved[enq_port][enq_tc]--;
        enq_history[0].fired = 1;
        enq_history[0].port = enq_port;
        enq_history[0].tc = enq_tc;
        enq_history[0].desc = enq_desc;
        void'(to_enqueue.pop_front());
      end

      // Returns accepted
      if (resv_ret_valid) begin
        for (int port = 0; port < int'(NUM_PORTS); port++)
        if (resv_ret_mask[port]) reserved[port][resv_ret_tc]--;
      end

      // Dequeues accepted
      for (int port = 0; port < int'(NUM_PORTS); port++) begin
        if (deq_valid[port]) begin
          entry_t entry;
          entry = model[port][deq_tc[port]].pop_front();
          if (entry.poison == 1) singles_expected++;
          recent_taken.push_back(entry.desc);
          if (recent_taken.size() > 16) void'(recent_taken.pop_front());
          dequeued_last[port][deq_tc[port]] = 1;
          dequeued++;
        end
      end

      if (evt_ecc_single) singles_seen++;

      // New reservation, checked against the model now, granted next cycle
      resv_valid <= 1'b0;
      resv_ret_valid <= 1'b0;
      // About one frame in ten cycles, above the worst frame rate of either variant
      if (!stop && !flush_active && !flush_wanted && (init_done || since_reset < 3) &&
          $urandom_range(
              0, 9
          ) == 0) begin
        logic [TcW-1:0] tc;
        logic [MaxPorts-1:0] mask;
        tc   = TcW'($urandom_range(0, NumTc - 1));
        mask = MaxPorts'($urandom_range(1, (1 << NUM_PORTS) - 1));
        resv_valid <= 1'b1;
        resv_tc <= tc;
        resv_mask <= mask;
        expected_grant = '0;
        for (int port = 0; port < int'(NUM_PORTS); port++) begin
          if (mask[port] && init_done &&
              model[port][tc].size() + reserved[port][tc] <
                  (int'(cfg_queue_limit[port][tc]) > int'(QUEUE_DEPTH) ? int'(QUEUE_DEPTH) :
                   int'(cfg_queue_limit[port][tc])))
            expected_grant[port] = 1'b1;
        end
        grant_tc  = tc;
        grant_due = 1;
      end else if (!flush_active && $urandom_range(0, 19) == 0) begin
        // Return one reservation of each port that holds one in a random class
        logic [TcW-1:0] tc;
        logic [MaxPorts-1:0] mask;
        tc   = TcW'($urandom_range(0, NumTc - 1));
        mask = '0;
        for (int port = 0; port < int'(NUM_PORTS); port++) begin
          int pending;
          pending = 0;
          foreach (to_enqueue[index])
          if (to_enqueue[index].port == PortW'(port) && to_enqueue[index].tc == tc) pending++;
          if (reserved[port][tc] > pending) mask[port] = 1'b1;
        end
        if (mask != '0) begin
          resv_ret_valid <= 1'b1;
          resv_ret_tc <= tc;
          resv_ret_mask <= mask;
        end
      end

      // Enqueue the next granted copy, held until taken
      if (to_enqueue.size() > 0) begin
        enq_valid <= 1'b1;
        enq_port  <= to_enqueue[0].port;
        enq_tc    <= to_enqueue[0].tc;
        enq_desc  <= to_enqueue[0].desc;
      end else begin
        enq_valid <= 1'b0;
      end

      // Egress: take a valid head now and then, faster or slower by phase
      if (cycle % 3000 == 0 || stop)
        for (int port = 0; port < int'(NUM_PORTS); port++)
        drain_odds[port] = stop ? 4 : $urandom_range(0, 1) == 0 ? 16 : 100;
      for (int port = 0; port < int'(NUM_PORTS); port++) begin
        deq_valid[port] <= 1'b0;
        if (take_gap[port] > 0) take_gap[port]--;
        if (!flush_active && !flush_wanted && take_gap[port] == 0 && $urandom_range(
                0, drain_odds[port]
            ) == 0) begin
          int start;
          start = $urandom_range(0, NumTc - 1);
          for (int step = 0; step < int'(NumTc); step++) begin
            int tc;
            tc = (start + step) % NumTc;
            if (head_valid[port][tc] && !dequeued_last[port][tc]) begin
              deq_valid[port] <= 1'b1;
              deq_tc[port] <= TcW'(tc);
              take_gap[port] = TakeGap;
              break;
            end
          end
        end
      end

      // Flush: request seen, hold the inputs idle a while, then clear
      flush_clear <= 1'b0;
      if (flush_clear) begin
        flush_active <= 1'b0;
      end else if (flush_wanted && !flush_active) begin
        flush_active <= 1'b1;
        flush_hold   = $urandom_range(20, 300);
        flush_wanted = 0;
      end else if (flush_active && !flush_clear) begin
        if (flush_hold > 0) flush_hold--;
        else if (to_enqueue.size() == 0 && !enq_valid) flush_clear <= 1'b1;
      end
      if (flush_req) begin
        if (!double_outstanding) begin
          $error("flush request without an uncorrectable descriptor");
          errors++;
        end
        flush_wanted = 1;
      end
    end
  end

  function automatic int check_end();
    int left;
    left = 0;
    for (int port = 0; port < int'(NUM_PORTS); port++)
    for (int tc = 0; tc < int'(NumTc); tc++) left += model[port][tc].size() + reserved[port][tc];
    if (left != 0) $error("%0d slots still held at the end", left);
    if (singles_seen != singles_expected)
      $error("corrected descriptors %0d, model %0d", singles_seen, singles_expected);
    return left != 0 || singles_seen != singles_expected;
  endfunction
endmodule

// Directed upsets in waiting heads, of the bus variant. Expected counts follow the read rule: a
// copy counts one ECC_CORRECTED at its take if its head word or its ring word, read once, had a
// single-bit error, and a waiting head with two flipped bits counts one uncorrectable and asks for
// a flush without ever being shown.
module queue_mgr_upsets
  import mts_pkg::*;
#(
    parameter int unsigned NUM_PORTS   = BusNumPorts,
    parameter int unsigned QUEUE_DEPTH = BusQueueDepth,
    // 0 runs the head upset cases, 1 a flush that meets an enqueue held by a read-back, 2 ring
    // flips before and after the read-back of a taken head from the enqueue, and 3 upsets in the
    // cycle of a take and read-backs of every port at once
    parameter int unsigned SCENARIO    = 0
) (
    input  logic clk,
    input  logic rst_n,
    output int   errors,
    output bit   done
);
  localparam int unsigned NumQueues = NUM_PORTS * NumTc;
  localparam int ActionBit = 0;
  localparam int LengthBit = $bits(rtag_action_e);
  localparam int CellBit = LengthBit + LenW;
  localparam int CheckBit = DescriptorW;

  typedef enum int {
    FieldLength,
    FieldAction,
    FieldCell,
    FieldCheck
  } field_e;

  logic resv_valid;
  logic [TcW-1:0] resv_tc;
  logic [MaxPorts-1:0] resv_mask;
  /* verilator lint_off UNUSEDSIGNAL */
  logic [MaxPorts-1:0] resv_grant;
  logic [QueueCntW-1:0] queue_level[NUM_PORTS][NumTc];
  logic init_done;
  logic inj_done;
  /* verilator lint_on UNUSEDSIGNAL */
  logic enq_valid;
  logic enq_ready;
  logic [PortW-1:0] enq_port;
  logic [TcW-1:0] enq_tc;
  descriptor_t enq_desc;
  logic head_valid[NUM_PORTS][NumTc];
  descriptor_t head_desc[NUM_PORTS][NumTc];
  logic deq_valid[NUM_PORTS];
  logic [TcW-1:0] deq_tc[NUM_PORTS];
  logic [QueueCntW-1:0] cfg_queue_limit[NUM_PORTS][NumTc];
  logic flush_active;
  logic flush_clear;
  logic flush_req;
  logic evt_ecc_single;
  logic evt_ecc_double;

  mts_queue_mgr #(
      .NUM_PORTS  (NUM_PORTS),
      .QUEUE_DEPTH(QUEUE_DEPTH)
  ) dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .resv_valid     (resv_valid),
      .resv_tc        (resv_tc),
      .resv_mask      (resv_mask),
      .resv_grant     (resv_grant),
      .resv_ret_valid (1'b0),
      .resv_ret_tc    ('0),
      .resv_ret_mask  ('0),
      .enq_valid      (enq_valid),
      .enq_ready      (enq_ready),
      .enq_port       (enq_port),
      .enq_tc         (enq_tc),
      .enq_desc       (enq_desc),
      .head_valid     (head_valid),
      .head_desc      (head_desc),
      .deq_valid      (deq_valid),
      .deq_tc         (deq_tc),
      .cfg_queue_limit(cfg_queue_limit),
      .queue_level    (queue_level),
      .flush_active   (flush_active),
      .flush_clear    (flush_clear),
      .flush_req      (flush_req),
      .init_done      (init_done),
      .evt_ecc_single (evt_ecc_single),
      .evt_ecc_double (evt_ecc_double),
      .inj_req        (1'b0),
      .inj_double     (1'b0),
      .inj_done       (inj_done)
  );

  int singles;
  int doubles;
  int flush_requests;
  int serial;

  int cycle;
  int double_cycles  [$];

  always @(posedge clk) begin
    cycle++;
    if (evt_ecc_single) singles++;
    if (evt_ecc_double) begin
      doubles++;
      double_cycles.push_back(cycle);
    end
    if (flush_req) flush_requests++;
  end

  function automatic int field_bit(field_e field, int index);
    case (field)
      FieldLength: return LengthBit + index % LenW;
      FieldAction: return ActionBit + index % $bits(rtag_action_e);
      FieldCell: return CellBit + index % CellW;
      default: return CheckBit + index % 6;
    endcase
  endfunction

  function automatic descriptor_t next_desc();
    descriptor_t desc;
    serial++;
    desc.head = CellW'(serial * 37);
    desc.length = LenW'(64 + serial * 13);
    desc.rtag_action = rtag_action_e'(serial % 3);
    return desc;
  endfunction

  task automatic fail(string text);
    $error("%s", text);
    errors++;
  endtask

  task automatic reserve(int port, int tc, int count);
    repeat (count) begin
      @(negedge clk);
      resv_valid = 1'b1;
      resv_tc = TcW'(tc);
      resv_mask = MaxPorts'(1) << port;
      @(negedge clk);
      resv_valid = 1'b0;
    end
  endtask

  task automatic enqueue(int port, int tc, descriptor_t desc);
    @(negedge clk);
    enq_valid = 1'b1;
    enq_port = PortW'(port);
    enq_tc = TcW'(tc);
    enq_desc = desc;
    while (!enq_ready) @(negedge clk);
    @(negedge clk);
    enq_valid = 1'b0;
  endtask

  task automatic wait_head(int port, int tc);
    int waited = 0;
    while (!head_valid[port][tc] && waited < 50) begin
      @(negedge clk);
      waited++;
    end
    if (!head_valid[port][tc]) fail($sformatf("queue %0d.%0d: no head", port, tc));
  endtask

  // Selection sees the head unchanged for a while
  task automatic watch_head(int port, int tc, descriptor_t desc, int cycles);
    repeat (cycles) begin
      @(negedge clk);
      if (!head_valid[port][tc] || head_desc[port][tc] != desc)
        fail($sformatf(
             "queue %0d.%0d shows %p, valid %b, expected %p",
             port,
             tc,
             head_desc[port][tc],
             head_valid[port][tc],
             desc
             ));
    end
  endtask

  // Take in the next cycle, then keep the port quiet for as long as selection would
  task automatic take(int port, int tc, descriptor_t desc);
    if (!head_valid[port][tc] || head_desc[port][tc] != desc)
      fail($sformatf("queue %0d.%0d taken as %p, expected %p", port, tc, head_desc[port][tc], desc
           ));
    deq_valid[port] = 1'b1;
    deq_tc[port] = TcW'(tc);
    @(negedge clk);
    deq_valid[port] = 1'b0;
    repeat (8) @(negedge clk);
  endtask

  task automatic flip_head(int port, int tc, int bit_index);
    dut.u_heads.flip_head_bit(port * NumTc + tc, bit_index);
  endtask

  task automatic flip_ring(int port, int tc, int slot, int bit_index);
    dut.u_ring.flip_bit((port * NumTc + tc) * QUEUE_DEPTH + slot % QUEUE_DEPTH, bit_index);
  endtask

  task automatic expect_counts(string name, int single_start, int double_start, int flush_start,
                               int single_delta, int double_delta);
    repeat (40) @(negedge clk);
    if (singles - single_start != single_delta || doubles - double_start != double_delta ||
        (flush_requests != flush_start) != (double_delta != 0))
      fail($sformatf(
           "%s: corrected %0d, uncorrected %0d, flush requests %0d, expected %0d, %0d",
           name,
           singles - single_start,
           doubles - double_start,
           flush_requests - flush_start,
           single_delta,
           double_delta
           ));
  endtask

  task automatic flush();
    @(negedge clk);
    flush_active = 1'b1;
    repeat (10) @(negedge clk);
    flush_clear = 1'b1;
    @(negedge clk);
    flush_clear  = 1'b0;
    flush_active = 1'b0;
    @(negedge clk);
  endtask

  // One head, loaded from the enqueue or refilled behind another copy, with optional upsets in
  // its head word and its ring word before or after it reaches the head
  task automatic head_case(string name, int port, int tc, bit refilled, int head_bits[$],
                           int ring_bit, bit ring_late, bit flip_late, int single_delta,
                           int double_delta);
    descriptor_t first;
    descriptor_t desc;
    int slot;
    int single_start;
    int double_start;
    int flush_start;
    slot  = int'(dut.tail_ptr[port*NumTc+tc]);
    first = next_desc();
    desc  = next_desc();
    if (refilled) begin
      reserve(port, tc, 2);
      enqueue(port, tc, first);
      enqueue(port, tc, desc);
      // The ring write lands a few cycles after the enqueue
      repeat (4) @(negedge clk);
      if (ring_bit >= 0 && !ring_late) flip_ring(port, tc, slot + 1, ring_bit);
      wait_head(port, tc);
      take(port, tc, first);
      slot++;
    end else begin
      reserve(port, tc, 1);
      enqueue(port, tc, desc);
    end
    wait_head(port, tc);
    repeat (30) @(negedge clk);
    single_start = singles;
    double_start = doubles;
    flush_start  = flush_requests;
    if (ring_bit >= 0 && (ring_late || !refilled)) flip_ring(port, tc, slot, ring_bit);
    if (!flip_late) foreach (head_bits[i]) flip_head(port, tc, head_bits[i]);

    if (double_delta != 0) begin
      #0;
      if (head_valid[port][tc]) fail($sformatf("%s: head with two flips shown", name));
      repeat (5) @(negedge clk);
      if (head_valid[port][tc]) fail($sformatf("%s: head with two flips shown", name));
      expect_counts(name, single_start, double_start, flush_start, single_delta, double_delta);
      flush();
      if (head_valid[port][tc] || dut.used[port*NumTc+tc] != '0)
        fail($sformatf("%s: queue not cleared by the flush", name));
      return;
    end

    watch_head(port, tc, desc, 20);
    if (flip_late) begin
      foreach (head_bits[i]) flip_head(port, tc, head_bits[i]);
      #0;
    end
    take(port, tc, desc);
    expect_counts(name, single_start, double_start, flush_start, single_delta, double_delta);
  endtask

  // One copy of a head valid or refill wait flag flipped, on an empty queue or under a waiting
  // head. The vote hides it, so selection sees no change and no error is counted.
  task automatic flag_case(string name, int port, int tc, bit waiting, bit wait_flag, int copy);
    descriptor_t desc;
    int queue;
    int flag;
    int single_start;
    int double_start;
    int flush_start;
    queue = port * NumTc + tc;
    flag  = wait_flag ? int'(NUM_PORTS * NumTc) + queue : queue;
    if (waiting) begin
      desc = next_desc();
      reserve(port, tc, 1);
      enqueue(port, tc, desc);
      wait_head(port, tc);
    end else if (dut.used[queue] != '0) begin
      fail($sformatf("%s: queue %0d.%0d is not empty", name, port, tc));
    end
    repeat (10) @(negedge clk);
    single_start = singles;
    double_start = doubles;
    flush_start  = flush_requests;

    case (copy)
      0: dut.u_flags.gen_copy[0].u_copy.state[flag] = ~dut.u_flags.gen_copy[0].u_copy.state[flag];
      1: dut.u_flags.gen_copy[1].u_copy.state[flag] = ~dut.u_flags.gen_copy[1].u_copy.state[flag];
      default:
      dut.u_flags.gen_copy[2].u_copy.state[flag] = ~dut.u_flags.gen_copy[2].u_copy.state[flag];
    endcase
    #0;

    if (waiting) begin
      watch_head(port, tc, desc, 20);
      take(port, tc, desc);
    end else begin
      repeat (20) begin
        @(negedge clk);
        if (head_valid[port][tc]) fail($sformatf("%s: head shown on an empty queue", name));
      end
    end
    if (dut.flags_mismatch) fail($sformatf("%s: flag copies still differ", name));
    expect_counts(name, single_start, double_start, flush_start, 0, 0);
    if (head_valid[port][tc] || dut.used[queue] != '0)
      fail($sformatf("%s: queue %0d.%0d not empty at the end", name, port, tc));
  endtask

  // An enqueue held off by a read-back is withdrawn when a flush starts in the next cycle, as
  // admission withdraws every enqueue while the flush runs
  task automatic held_enqueue_flush();
    descriptor_t desc;
    int single_start;
    int double_start;
    int flush_start;
    reserve(0, 0, 1);
    reserve(1, 0, 1);
    desc = next_desc();
    enqueue(0, 0, desc);
    wait_head(0, 0);
    repeat (4) @(negedge clk);
    single_start = singles;
    double_start = doubles;
    flush_start = flush_requests;

    deq_valid[0] = 1'b1;
    deq_tc[0] = '0;
    @(negedge clk);
    deq_valid[0] = 1'b0;
    enq_valid = 1'b1;
    enq_port = PortW'(1);
    enq_tc = '0;
    enq_desc = next_desc();
    #0;
    if (enq_ready) fail("enqueue not held by the read-back");

    @(negedge clk);
    flush_active = 1'b1;
    enq_valid = 1'b0;
    repeat (10) @(negedge clk);
    flush_clear = 1'b1;
    @(negedge clk);
    flush_clear  = 1'b0;
    flush_active = 1'b0;
    expect_counts("enqueue held at a flush", single_start, double_start, flush_start, 0, 0);
    for (int queue = 0; queue < int'(NumQueues); queue++) begin
      if (dut.used[queue] != '0 || dut.level[queue] != '0)
        fail($sformatf("queue %0d not cleared by the flush", queue));
    end
  endtask

  // The ring word of a head from the enqueue is read by its read-back, between 2 and NUM_PORTS + 1
  // cycles after the take. A flip in the cycle after the take is seen, and one after that bound
  // never is.
  task automatic ring_flip_after_take(int delay, int single_delta);
    descriptor_t desc;
    int slot;
    int single_start;
    int double_start;
    int flush_start;
    slot = int'(dut.tail_ptr[2*NumTc+1]);
    reserve(2, 1, 1);
    desc = next_desc();
    enqueue(2, 1, desc);
    wait_head(2, 1);
    repeat (10) @(negedge clk);
    single_start = singles;
    double_start = doubles;
    flush_start  = flush_requests;

    if (!head_valid[2][1] || head_desc[2][1] != desc) fail("head from the enqueue not shown");
    deq_valid[2] = 1'b1;
    deq_tc[2] = TcW'(1);
    @(negedge clk);
    deq_valid[2] = 1'b0;
    repeat (delay - 1) @(negedge clk);
    flip_ring(2, 1, slot, 3);
    expect_counts($sformatf("ring flip %0d cycles after the take", delay), single_start,
                  double_start, flush_start, single_delta, 0);
  endtask

  // Every port takes a head from the enqueue in one cycle, with the ring words of all of them
  // flipped DELAY cycles later
  task automatic all_ports_ring_flip(int delay, int single_delta);
    descriptor_t desc[NUM_PORTS];
    int slot[NUM_PORTS];
    int single_start;
    int double_start;
    int flush_start;
    for (int port = 0; port < int'(NUM_PORTS); port++) begin
      slot[port] = int'(dut.tail_ptr[port*NumTc+1]);
      reserve(port, 1, 1);
      desc[port] = next_desc();
      enqueue(port, 1, desc[port]);
    end
    for (int port = 0; port < int'(NUM_PORTS); port++) wait_head(port, 1);
    repeat (10) @(negedge clk);
    single_start = singles;
    double_start = doubles;
    flush_start  = flush_requests;

    for (int port = 0; port < int'(NUM_PORTS); port++) begin
      deq_valid[port] = 1'b1;
      deq_tc[port] = TcW'(1);
    end
    @(negedge clk);
    for (int port = 0; port < int'(NUM_PORTS); port++) deq_valid[port] = 1'b0;
    repeat (delay - 1) @(negedge clk);
    for (int port = 0; port < int'(NUM_PORTS); port++) flip_ring(port, 1, slot[port], 3);
    expect_counts($sformatf("ring flips of every port %0d cycles after the take", delay),
                  single_start, double_start, flush_start, single_delta, 0);
  endtask

  // Every port takes a head from the enqueue in one cycle, each head with two flips in that
  // cycle. Every count must come within 24 cycles of the take, and one cycle later for each
  // count still waiting.
  task automatic all_ports_take_double();
    int single_start;
    int double_start;
    int flush_start;
    int take_cycle;
    for (int port = 0; port < int'(NUM_PORTS); port++) begin
      reserve(port, 6, 1);
      enqueue(port, 6, next_desc());
    end
    for (int port = 0; port < int'(NUM_PORTS); port++) wait_head(port, 6);
    repeat (10) @(negedge clk);
    single_start = singles;
    double_start = doubles;
    flush_start  = flush_requests;
    double_cycles.delete();

    for (int port = 0; port < int'(NUM_PORTS); port++) begin
      deq_valid[port] = 1'b1;
      deq_tc[port] = TcW'(6);
      flip_head(port, 6, LengthBit);
      flip_head(port, 6, CellBit);
    end
    take_cycle = cycle + 1;
    @(negedge clk);
    for (int port = 0; port < int'(NUM_PORTS); port++) deq_valid[port] = 1'b0;
    expect_counts("two flips in every port's head at one take", single_start, double_start,
                  flush_start, 0, int'(NUM_PORTS));
    foreach (double_cycles[i]) begin
      if (double_cycles[i] - take_cycle > 24 + i)
        fail(
            $sformatf(
            "uncorrected count %0d came %0d cycles after the take", i, double_cycles[i] - take_cycle
            ));
    end
    flush();
  endtask

  // Flips in the head word of one queue in the cycle of its take, with the copy refilled behind
  // an earlier one or loaded from the enqueue
  task automatic take_cycle_flip(string name, int port, int tc, bit refilled, int head_bits[$],
                                 int single_delta, int double_delta);
    descriptor_t first;
    descriptor_t desc;
    int single_start;
    int double_start;
    int flush_start;
    first = next_desc();
    desc  = next_desc();
    if (refilled) begin
      reserve(port, tc, 2);
      enqueue(port, tc, first);
      enqueue(port, tc, desc);
      wait_head(port, tc);
      take(port, tc, first);
    end else begin
      reserve(port, tc, 1);
      enqueue(port, tc, desc);
    end
    wait_head(port, tc);
    repeat (10) @(negedge clk);
    single_start = singles;
    double_start = doubles;
    flush_start = flush_requests;

    deq_valid[port] = 1'b1;
    deq_tc[port] = TcW'(tc);
    foreach (head_bits[i]) flip_head(port, tc, head_bits[i]);
    #0;
    if (!head_valid[port][tc]) fail($sformatf("%s: head not valid through its take", name));
    @(negedge clk);
    deq_valid[port] = 1'b0;
    expect_counts(name, single_start, double_start, flush_start, single_delta, double_delta);
    if (double_delta != 0) flush();
  endtask

  // Class TAKEN of a port is taken while the head of class BROKEN of the same port takes two flips
  task automatic other_class_double(int port, int taken, int broken);
    descriptor_t desc;
    int single_start;
    int double_start;
    int flush_start;
    reserve(port, taken, 1);
    reserve(port, broken, 1);
    desc = next_desc();
    enqueue(port, taken, desc);
    enqueue(port, broken, next_desc());
    wait_head(port, taken);
    wait_head(port, broken);
    repeat (10) @(negedge clk);
    single_start = singles;
    double_start = doubles;
    flush_start = flush_requests;

    deq_valid[port] = 1'b1;
    deq_tc[port] = TcW'(taken);
    flip_head(port, broken, LengthBit);
    flip_head(port, broken, CellBit);
    #0;
    if (head_valid[port][broken]) fail("uncorrectable head of the other class shown");
    if (!head_valid[port][taken]) fail("taken head not shown");
    @(negedge clk);
    deq_valid[port] = 1'b0;
    expect_counts("two flips in another class of the taking port", single_start, double_start,
                  flush_start, 0, 1);
    flush();
  endtask

  initial begin
    string kind;
    int bits[$];
    int none[$];
    int number;
    errors = 0;
    done = 0;
    serial = 0;
    singles = 0;
    doubles = 0;
    flush_requests = 0;
    resv_valid = 1'b0;
    enq_valid = 1'b0;
    flush_active = 1'b0;
    flush_clear = 1'b0;
    for (int port = 0; port < int'(NUM_PORTS); port++) begin
      deq_valid[port] = 1'b0;
      deq_tc[port] = '0;
      for (int tc = 0; tc < int'(NumTc); tc++) cfg_queue_limit[port][tc] = QueueCntW'(QUEUE_DEPTH);
    end
    @(posedge rst_n);
    wait (init_done);

    if (SCENARIO == 1) begin
      held_enqueue_flush();
      $display("held enqueue at a flush: %0d errors", errors);
      done = 1;
    end else if (SCENARIO == 3) begin
      all_ports_ring_flip(1, int'(NUM_PORTS));
      all_ports_ring_flip(int'(NUM_PORTS) + 2, 0);
      take_cycle_flip("one flip in a refilled head at its take", 1, 2, 1, '{LengthBit + 2}, 1, 0);
      take_cycle_flip("one flip in an enqueued head at its take", 2, 3, 0, '{CellBit + 1}, 1, 0);
      take_cycle_flip("two flips in a refilled head at its take", 3, 4, 1, '{LengthBit, CellBit}, 0,
                      1);
      take_cycle_flip("two flips in an enqueued head at its take", 4, 5, 0, '{ActionBit, CellBit},
                      0, 1);
      other_class_double(5, 6, 2);
      all_ports_take_double();
      $display("take cycle upsets: %0d errors", errors);
      done = 1;
    end else if (SCENARIO == 2) begin
      ring_flip_after_take(1, 1);
      ring_flip_after_take(NUM_PORTS + 2, 0);
      $display("ring flip after the take: %0d errors", errors);
      done = 1;
    end else begin
      // One flip in every field, of a head from the enqueue and of a refilled one, long before
      // the take or in the cycle before it
      number = 0;
      for (int refilled = 0; refilled < 2; refilled++) begin
        for (int field = 0; field < 4; field++) begin
          for (int late = 0; late < 2; late++) begin
            kind = $sformatf(
                "%s head, field %0d, %s",
                refilled ? "refilled" : "enqueued",
                field,
                late ? "before the take" : "before selection"
            );
            bits = '{field_bit(field_e'(field), number * 5)};
            head_case(kind, number % NUM_PORTS, number % NumTc, refilled, bits, -1, 0, late, 1, 0);
            number++;
          end
        end
      end

      // Ring word flips: read back after the take for a head from the enqueue, carried into a
      // refilled head when it comes before the refill, and never read when it comes after
      head_case("ring flip under an enqueued head", 1, 2, 0, none, 3, 0, 0, 1, 0);
      head_case("ring and head flips of one enqueued copy", 2, 3, 0, '{LengthBit + 1}, 5, 0, 0, 1,
                0);
      head_case("ring flip before the refill", 3, 4, 1, none, 7, 0, 0, 1, 0);
      head_case("ring flip after the refill", 4, 5, 1, none, 9, 1, 0, 0, 0);
      head_case("ring flip before the refill and a head flip", 5, 6, 1, '{CellBit + 2}, 11, 0, 0, 0,
                1);

      // Two flips in one waiting head
      head_case("double flip in an enqueued head", 6, 7, 0, '{LengthBit, CellBit}, -1, 0, 0, 0, 1);
      head_case("double flip in a refilled head", 7, 0, 1, '{ActionBit, CheckBit + 1}, -1, 0, 0, 0,
                1);

      // One copy of a flag flipped
      flag_case("valid flag set on an empty queue", 0, 6, 0, 0, 1);
      flag_case("refill wait flag set on an empty queue", 1, 7, 0, 1, 2);
      flag_case("valid flag cleared under a waiting head", 2, 1, 1, 0, 0);
      flag_case("refill wait flag set under a waiting head", 3, 2, 1, 1, 1);

      $display("head upsets: %0d cases, %0d errors", number + 11, errors);
      done = 1;
    end
  end
endmodule

module tb_queue_mgr;
  import mts_pkg::*;

  logic clk = 1'b0;
  logic rst_n;
  logic stop;
  int bus_dequeued, bus_flushes, bus_errors;
  int payload_dequeued, payload_flushes, payload_errors;

  always #1 clk = !clk;

  queue_mgr_harness #(
      .NUM_PORTS  (BusNumPorts),
      .QUEUE_DEPTH(BusQueueDepth),
      .SEED       (5)
  ) bus (
      .clk     (clk),
      .rst_n   (rst_n),
      .stop    (stop),
      .dequeued(bus_dequeued),
      .flushes (bus_flushes),
      .errors  (bus_errors)
  );

  queue_mgr_harness #(
      .NUM_PORTS  (PayloadNumPorts),
      .QUEUE_DEPTH(PayloadQueueDepth),
      .SEED       (9)
  ) payload (
      .clk     (clk),
      .rst_n   (rst_n),
      .stop    (stop),
      .dequeued(payload_dequeued),
      .flushes (payload_flushes),
      .errors  (payload_errors)
  );

  int upset_errors;
  bit upsets_done;

  queue_mgr_upsets upsets (
      .clk   (clk),
      .rst_n (rst_n),
      .errors(upset_errors),
      .done  (upsets_done)
  );

  // Watchdog
  initial begin
    #500000;
    $fatal(1, "watchdog: test did not finish");
  end

  initial begin
    stop  = 1'b0;
    rst_n = 1'b0;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    repeat (60000) @(posedge clk);

    // Reset in mid-traffic, a reservation in the first cycle after it
    rst_n <= 1'b0;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    repeat (60000) @(posedge clk);

    // Drain
    stop <= 1'b1;
    repeat (24000) @(posedge clk);
    if (!upsets_done || upset_errors != 0)
      $fatal(1, "head upsets: %0d errors, finished %b", upset_errors, upsets_done);
    if (bus.check_end() || payload.check_end() || bus_errors != 0 || payload_errors != 0)
      $fatal(1, "errors: bus %0d, payload %0d", bus_errors, payload_errors);
    if (bus_dequeued < 1000 || payload_dequeued < 1000 || bus_flushes == 0 || payload_flushes == 0)
      $fatal(
          1,
          "too little done: %0d and %0d dequeued, %0d and %0d flushes",
          bus_dequeued,
          payload_dequeued,
          bus_flushes,
          payload_flushes
      );
    $display("bus: %0d dequeued, %0d flushes; payload: %0d dequeued, %0d flushes", bus_dequeued,
             bus_flushes, payload_dequeued, payload_flushes);
    $display("TEST PASSED");
    $finish;
  end
endmodule

// One upset scenario of queue_mgr_upsets alone, for the unit folders that run a single case
module tb_queue_mgr_scenario #(
    parameter int unsigned SCENARIO = 1
);

  logic clk = 1'b0;
  logic rst_n;
  int   errors;
  bit   done;

  always #1 clk = !clk;

  queue_mgr_upsets #(
      .SCENARIO(SCENARIO)
  ) u_bench (
      .clk   (clk),
      .rst_n (rst_n),
      .errors(errors),
      .done  (done)
  );

  initial begin
    #100000;
    $fatal(1, "watchdog: test did not finish");
  end

  initial begin
    rst_n = 1'b0;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    wait (done);
    repeat (4) @(posedge clk);
    if (errors != 0) $fatal(1, "%0d errors", errors);
    $display("TEST PASSED");
    $finish;
  end
endmodule
