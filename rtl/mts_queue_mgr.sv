// Egress queues: one descriptor ring per (port, traffic class) in a single SECDED RAM.
// Admission reserves slots against used + reserved depth, then turns each reservation into a
// used slot by an enqueue. Every queue head waits in flops as a ring code word with its check
// bits, and is corrected on its way to transmission selection, so egress chooses without a RAM
// read and no single upset in a waiting head reaches a choice or a take. The take decodes the
// head once more and counts its error. A head that entered an empty queue also has its ring word
// read back after the take, so every enqueued descriptor is read from the ring exactly once.
module mts_queue_mgr
  import mts_pkg::*;
#(
    parameter  int unsigned NUM_PORTS   = BusNumPorts,
    parameter  int unsigned QUEUE_DEPTH = BusQueueDepth,
    localparam int unsigned NumQueues   = NUM_PORTS * NumTc,
    localparam int unsigned QueueIdxW   = $clog2(NumQueues),
    localparam int unsigned PtrW        = $clog2(QUEUE_DEPTH),
    localparam int unsigned RingDepth   = NumQueues * QUEUE_DEPTH,
    localparam int unsigned RingAddrW   = QueueIdxW + PtrW
) (
    input logic clk,
    /* verilator lint_off SYNCASYNCNET */
    // The assertions' disable iff reads the reset as well, never a flop.
    input logic rst_n,
    /* verilator lint_on SYNCASYNCNET */

    // Reservation and return
    input  logic                resv_valid,
    input  logic [     TcW-1:0] resv_tc,
    input  logic [MaxPorts-1:0] resv_mask,
    output logic [MaxPorts-1:0] resv_grant,
    input  logic                resv_ret_valid,
    input  logic [     TcW-1:0] resv_ret_tc,
    input  logic [MaxPorts-1:0] resv_ret_mask,

    // Enqueue
    input  logic                    enq_valid,
    output logic                    enq_ready,
    input  logic        [PortW-1:0] enq_port,
    input  logic        [  TcW-1:0] enq_tc,
    input  descriptor_t             enq_desc,

    // Head cache and dequeue
    output logic                  head_valid[NUM_PORTS][NumTc],
    output descriptor_t           head_desc [NUM_PORTS][NumTc],
    input  logic                  deq_valid [NUM_PORTS],
    input  logic        [TcW-1:0] deq_tc    [NUM_PORTS],

    input  logic [QueueCntW-1:0] cfg_queue_limit[NUM_PORTS][NumTc],
    output logic [QueueCntW-1:0] queue_level    [NUM_PORTS][NumTc],
    output logic [QueueCntW-1:0] queue_held     [NUM_PORTS][NumTc],

    // Flush and init
    input  logic flush_active,
    input  logic flush_clear,
    output logic flush_req,
    output logic init_done,

    // Descriptor RAM protection
    output logic evt_ecc_single,
    output logic evt_ecc_double,
    input  logic inj_req,
    input  logic inj_double,
    output logic inj_done
);

  localparam int unsigned FillLatency = 4;
  localparam int unsigned DescCheckW = DescriptorW <= 26 ? 6 : 7;
  localparam int unsigned EventW = $clog2(NUM_PORTS + 2) + 1;
  localparam int unsigned OwedW = EventW + 3;
  localparam int unsigned CheckPortW = NUM_PORTS > 1 ? $clog2(NUM_PORTS) : 1;

  // A limit above the ring depth acts as the depth
  function automatic logic [QueueCntW-1:0] limit_of(input logic [QueueCntW-1:0] limit);
    return limit > QueueCntW'(QUEUE_DEPTH) ? QueueCntW'(QUEUE_DEPTH) : limit;
  endfunction

  // Lowest set bit, found by halves so that the depth grows with the log of the width. A loop
  // over the bits with the last match winning is mapped as a chain through every queue.
  localparam int unsigned TreeW = 1 << QueueIdxW;

  function automatic logic [QueueIdxW-1:0] lowest_of(input logic [NumQueues-1:0] bits);
    logic [TreeW-1:0] found;
    logic [QueueIdxW-1:0] index[TreeW];
    found = TreeW'(bits);
    for (int node = 0; node < int'(TreeW); node++) index[node] = '0;
    for (int level = 0; level < int'(QueueIdxW); level++) begin
      for (int node = 0; node < int'(TreeW >> (level + 1)); node++) begin
        index[node] = found[2*node] ? index[2*node] : index[2*node+1] | QueueIdxW'(1 << level);
        found[node] = found[2*node] || found[2*node+1];
      end
    end
    return index[0];
  endfunction

  // Entry of the lowest set bit, by the same halving tree, so that no encoded index has to
  // select among every queue afterwards
  function automatic logic [PtrW-1:0] lowest_entry(input logic [NumQueues-1:0] bits,
                                                   input logic [NumQueues*PtrW-1:0] entries);
    logic [TreeW-1:0] found;
    logic [PtrW-1:0] entry[TreeW];
    found = TreeW'(bits);
    for (int node = 0; node < int'(TreeW); node++) begin
      entry[node] = node < int'(NumQueues) ? entries[node*PtrW+:PtrW] : '0;
    end
    for (int level = 0; level < int'(QueueIdxW); level++) begin
      for (int node = 0; node < int'(TreeW >> (level + 1)); node++) begin
        entry[node] = found[2*node] ? entry[2*node] : entry[2*node+1];
        found[node] = found[2*node] || found[2*node+1];
      end
    end
    return entry[0];
  endfunction

  function automatic logic [CheckPortW-1:0] lowest_port(input logic [NUM_PORTS-1:0] bits);
    logic [CheckPortW-1:0] index;
    index = '0;
    for (int port = int'(NUM_PORTS) - 1; port >= 0; port--) begin
      if (bits[port]) index = CheckPortW'(port);
    end
    return index;
  endfunction

  function automatic logic [QueueIdxW-1:0] queue_of(input logic [PortW-1:0] port,
                                                    input logic [TcW-1:0] tc);
    return QueueIdxW'({port, tc});
  endfunction

  // Init sequencer
  logic [RingAddrW-1:0] init_addr;
  logic initializing;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      init_addr <= '0;
      initializing <= 1'b1;
      init_done <= 1'b0;
    end else if (initializing) begin
      init_addr <= init_addr + 1'b1;
      if (init_addr == RingAddrW'(RingDepth - 1)) begin
        initializing <= 1'b0;
        init_done <= 1'b1;
      end
    end
  end

  // Queue state
  logic [PtrW-1:0] head_ptr[NumQueues];
  logic [PtrW-1:0] tail_ptr[NumQueues];
  logic [QueueCntW-1:0] used[NumQueues];
  logic [QueueCntW-1:0] level[NumQueues];
  logic [NumQueues-1:0] cached;
  logic [NumQueues-1:0] fill_wait;

  // Waiting heads, corrected, and their errors
  descriptor_t head_fixed[NumQueues];
  logic [NumQueues-1:0] head_single;
  logic [NumQueues-1:0] head_double;
  logic [NumQueues-1:0] head_bad;

  // Accepted requests of this cycle
  logic accepting;
  logic enq_fire;
  logic [QueueIdxW-1:0] enq_queue;
  logic [NumQueues-1:0] enq_hit;
  logic [NumQueues-1:0] enq_direct;
  logic [NumQueues-1:0] deq_hit;
  logic [NumQueues-1:0] resv_hit;
  logic [NumQueues-1:0] ret_hit;
  logic [MaxPorts-1:0] grant;
  logic check_issue;

  // Enqueues are still taken during a flush, because the clear at its end empties every queue.
  // A read-back holds off the enqueue of its cycle, so the slot it reads is never rewritten first.
  assign accepting = init_done && !flush_active;
  assign enq_ready = init_done && !check_issue;
  assign enq_fire  = enq_valid && enq_ready;
  assign enq_queue = queue_of(enq_port, enq_tc);

  // Room of every queue, from registers only, so the class of a reservation selects one bit per
  // port. Comparing with the limit and with the depth apart equals comparing with limit_of(), and
  // keeps the two compares side by side.
  logic [NumQueues-1:0] room;
  logic [NumTc-1:0] resv_class;

  always_comb begin
    for (int queue = 0; queue < int'(NumQueues); queue++) begin
      room[queue] = level[queue] < cfg_queue_limit[queue/NumTc][queue%NumTc] &&
          level[queue] < QueueCntW'(QUEUE_DEPTH);
    end
  end

  assign resv_class = NumTc'(1) << resv_tc;

  always_comb begin
    grant = '0;
    for (int port = 0; port < int'(NUM_PORTS); port++) begin
      grant[port] = resv_valid && accepting && resv_mask[port] &&
          |(room[port*NumTc+:NumTc] & resv_class);
    end
  end

  always_comb begin
    for (int queue = 0; queue < int'(NumQueues); queue++) begin
      enq_hit[queue] = enq_fire && enq_queue == QueueIdxW'(queue);
      enq_direct[queue] = enq_hit[queue] && used[queue] == '0;
      resv_hit[queue] = grant[queue/NumTc] && resv_class[queue%NumTc];
      ret_hit[queue]  = resv_ret_valid && resv_ret_mask[queue/NumTc] &&
          resv_ret_tc == TcW'(queue % NumTc);
      deq_hit[queue] = deq_valid[queue/NumTc] && deq_tc[queue/NumTc] == TcW'(queue % NumTc);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) resv_grant <= '0;
    else resv_grant <= grant;
  end

  // A waiting head with an uncorrectable word leaves selection at once, and the lowest of them is
  // withdrawn and counted at the next edge. A head taken in the same cycle is counted by its take.
  logic withdraw;
  logic [QueueIdxW-1:0] withdraw_queue;

  assign head_bad = cached & head_double & ~deq_hit;
  assign withdraw = |head_bad;
  assign withdraw_queue = lowest_of(head_bad);

  // Heads loaded from the enqueue, whose ring word has not been read yet. The flags are held in
  // three copies because a flipped flag would add or lose a ring read and its count.
  logic [2:0][NumQueues-1:0] unread_next;
  logic [2:0][NumQueues-1:0] unread_voted;
  logic [NumQueues-1:0] unread;
  /* verilator lint_off UNUSEDSIGNAL */
  logic unread_mismatch;
  /* verilator lint_on UNUSEDSIGNAL */

  always_comb begin
    for (int copy = 0; copy < 3; copy++) begin
      unread_next[copy] = flush_clear ? '0 : (unread_voted[copy] & ~deq_hit) | enq_direct;
    end
  end

  mts_tmr_reg #(
      .WIDTH(NumQueues)
  ) u_unread (
      .clk       (clk),
      .rst_n     (rst_n),
      .next_state(unread_next),
      .voted     (unread_voted),
      .inj_valid (1'b0),
      .inj_copy  (2'd0),
      .inj_mask  ('0),
      .mismatch  (unread_mismatch)
  );

  assign unread = unread_voted[0];

  // Takes of this cycle, per port
  logic [NUM_PORTS-1:0] take_single;
  logic [NUM_PORTS-1:0] take_double;
  logic [NUM_PORTS-1:0] take_unread;
  logic [QueueIdxW-1:0] take_queue  [NUM_PORTS];

  always_comb begin
    for (int port = 0; port < int'(NUM_PORTS); port++) begin
      take_queue[port] = queue_of(PortW'(port), deq_tc[port]);
      take_unread[port] = deq_valid[port] && unread[take_queue[port]];
      take_double[port] = deq_valid[port] && !unread[take_queue[port]] &&
          head_double[take_queue[port]];
      take_single[port] = deq_valid[port] && !unread[take_queue[port]] &&
          head_single[take_queue[port]] && !head_double[take_queue[port]];
    end
  end

  // Read-backs owed by the takes of heads loaded from the enqueue, one per port, issued round
  // robin ahead of every other RAM access. A port takes at most once in eight cycles, and
  // round robin issues each read-back within NUM_PORTS cycles, so none is overwritten.
  logic [NUM_PORTS-1:0] check_pending;
  logic [RingAddrW-1:0] check_addr[NUM_PORTS];
  logic [1:0] check_head[NUM_PORTS];
  logic [CheckPortW-1:0] check_port;
  logic [CheckPortW-1:0] check_last;
  logic [NUM_PORTS-1:0] check_after_last;

  always_comb begin
    for (int port = 0; port < int'(NUM_PORTS); port++)
    check_after_last[port] = check_pending[port] && CheckPortW'(port) > check_last;
  end

  assign check_issue = |check_pending && !initializing;
  assign check_port = |check_after_last ? lowest_port(
      check_after_last
  ) : lowest_port(
      check_pending
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      check_pending <= '0;
      check_last <= '0;
    end else begin
      if (check_issue) begin
        check_pending[check_port] <= 1'b0;
        check_last <= check_port;
      end
      for (int port = 0; port < int'(NUM_PORTS); port++) begin
        if (take_unread[port]) check_pending[port] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int port = 0; port < int'(NUM_PORTS); port++) begin
      if (take_unread[port]) begin
        check_addr[port] <= {take_queue[port], head_ptr[take_queue[port]]};
        check_head[port] <= {
          head_double[take_queue[port]],
          head_single[take_queue[port]] && !head_double[take_queue[port]]
        };
      end
    end
  end

  // Refill choice: round robin over the waiting queues, when no enqueue holds the port. The
  // queues after the last one refilled are kept as a mask, loaded with each refill, and the
  // head pointer is picked along with the queue, so neither waits for a compare or an index.
  logic refill_issue;
  logic [QueueIdxW-1:0] refill_queue;
  logic [NumQueues-1:0] refill_after;
  logic [NumQueues-1:0] wait_after_last;
  logic any_after_last;
  logic [NumQueues*PtrW-1:0] head_ptr_flat;
  logic [PtrW-1:0] refill_ptr;

  always_comb begin
    for (int queue = 0; queue < int'(NumQueues); queue++) begin
      head_ptr_flat[queue*PtrW+:PtrW] = head_ptr[queue];
    end
  end

  assign wait_after_last = fill_wait & refill_after;
  assign any_after_last = |wait_after_last;

  // Both candidate sets are searched side by side, and the set is chosen last
  assign refill_issue = |fill_wait && !initializing && !check_issue && !enq_fire && !flush_clear;
  assign refill_queue = any_after_last ? lowest_of(wait_after_last) : lowest_of(fill_wait);
  assign refill_ptr = any_after_last ? lowest_entry(wait_after_last, head_ptr_flat) :
      lowest_entry(fill_wait, head_ptr_flat);

  // From reset the round starts as if queue 0 had just been refilled
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      refill_after <= ~NumQueues'(1);
    end else if (refill_issue) begin
      for (int queue = 0; queue < int'(NumQueues); queue++) begin
        refill_after[queue] <= QueueIdxW'(queue) > refill_queue;
      end
    end
  end

  // Read pipeline: RAM request, array read, output register, decode register. A flush drops the
  // refills in flight but keeps the read-backs, whose copies have already left their queues.
  logic [FillLatency-1:0] fill_valid;
  logic [QueueIdxW-1:0] fill_queue[FillLatency];
  logic [FillLatency-1:0] check_valid;
  logic [1:0] check_stage_head[FillLatency];

  /* verilator lint_off UNUSEDSIGNAL */
  // The corrected word is not needed, since a refill keeps the raw one.
  descriptor_t ram_rdata;
  /* verilator lint_on UNUSEDSIGNAL */
  logic ram_rvalid;
  logic ram_single;
  logic ram_double;
  logic fill_done;
  logic [QueueIdxW-1:0] fill_done_queue;
  logic check_done;
  logic [1:0] check_done_head;

  assign fill_done = fill_valid[FillLatency-1];
  assign fill_done_queue = fill_queue[FillLatency-1];
  assign check_done = check_valid[FillLatency-1];
  assign check_done_head = check_stage_head[FillLatency-1];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fill_valid  <= '0;
      check_valid <= '0;
      for (int stage = 0; stage < int'(FillLatency); stage++) begin
        fill_queue[stage] <= '0;
        check_stage_head[stage] <= '0;
      end
    end else begin
      fill_valid <= flush_clear ? '0 : {fill_valid[FillLatency-2:0], refill_issue};
      check_valid <= {check_valid[FillLatency-2:0], check_issue};
      fill_queue[0] <= refill_queue;
      check_stage_head[0] <= check_head[check_port];
      for (int stage = 1; stage < int'(FillLatency); stage++) begin
        fill_queue[stage] <= fill_queue[stage-1];
        check_stage_head[stage] <= check_stage_head[stage-1];
      end
    end
  end

  // Head words
  logic [DescriptorW-1:0] ram_raw;
  logic [ DescCheckW-1:0] ram_syndrome;

  mts_queue_heads #(
      .NUM_QUEUES(NumQueues)
  ) u_heads (
      .clk          (clk),
      .enq_load     (enq_direct),
      .enq_desc     (enq_desc),
      .fill_load    (fill_done),
      .fill_queue   (fill_done_queue),
      .fill_raw     (ram_raw),
      .fill_syndrome(ram_syndrome),
      .head_desc    (head_fixed),
      .head_single  (head_single),
      .head_double  (head_double)
  );

  // Level after returns and dequeues, with and without this cycle's reservation. The grant
  // arrives last, so it only picks one of the two.
  logic [QueueCntW-1:0] level_kept[NumQueues];
  logic [QueueCntW-1:0] level_up  [NumQueues];

  always_comb begin
    for (int queue = 0; queue < int'(NumQueues); queue++) begin
      level_kept[queue] = level[queue] - QueueCntW'(ret_hit[queue]) - QueueCntW'(deq_hit[queue]);
      level_up[queue] = level[queue] + QueueCntW'(1) - QueueCntW'(ret_hit[queue]) -
          QueueCntW'(deq_hit[queue]);
    end
  end

  // Queue updates
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int queue = 0; queue < int'(NumQueues); queue++) begin
        head_ptr[queue] <= '0;
        tail_ptr[queue] <= '0;
        used[queue] <= '0;
        level[queue] <= '0;
      end
    end else if (flush_clear) begin
      for (int queue = 0; queue < int'(NumQueues); queue++) begin
        head_ptr[queue] <= '0;
        tail_ptr[queue] <= '0;
        used[queue] <= '0;
        level[queue] <= '0;
      end
    end else begin
      for (int queue = 0; queue < int'(NumQueues); queue++) begin
        used[queue] <= used[queue] + QueueCntW'(enq_hit[queue]) - QueueCntW'(deq_hit[queue]);
        level[queue] <= resv_hit[queue] ? level_up[queue] : level_kept[queue];
        tail_ptr[queue] <= tail_ptr[queue] + PtrW'(enq_hit[queue]);
        head_ptr[queue] <= head_ptr[queue] + PtrW'(deq_hit[queue]);
      end
    end
  end

  // Head valid and refill wait flags, held in three copies. A flag flipped on would show a stale
  // ring word as a head, and its copy would be sent and its cells released a second time.
  logic [NumQueues-1:0] head_clear;
  logic [NumQueues-1:0] head_set;
  logic [NumQueues-1:0] wait_set;
  logic [NumQueues-1:0] wait_clear;
  logic [2:0][2*NumQueues-1:0] flags_next;
  logic [2:0][2*NumQueues-1:0] flags_voted;
  /* verilator lint_off UNUSEDSIGNAL */
  logic flags_mismatch;
  /* verilator lint_on UNUSEDSIGNAL */

  // A dequeue leaves a hole until the next head comes back from the ring, even when an enqueue
  // lands in the same cycle, because its write goes to the RAM ahead of the read. A withdrawn
  // head is not refilled, and its queue stays stalled until the flush clears it.
  always_comb begin
    for (int queue = 0; queue < int'(NumQueues); queue++) begin
      head_clear[queue] = deq_hit[queue] || (withdraw && withdraw_queue == QueueIdxW'(queue));
      head_set[queue]   = enq_direct[queue] || (fill_done && fill_done_queue == QueueIdxW'(queue));
      wait_set[queue]   = deq_hit[queue] && (used[queue] > QueueCntW'(1) || enq_hit[queue]);
      wait_clear[queue] = refill_issue && refill_queue == QueueIdxW'(queue);
    end

    for (int copy = 0; copy < 3; copy++) begin
      if (flush_clear) begin
        flags_next[copy] = '0;
      end else begin
        flags_next[copy][NumQueues-1:0] = (flags_voted[copy][NumQueues-1:0] | head_set) &
            ~head_clear;
        flags_next[copy][2*NumQueues-1:NumQueues] =
            ((flags_voted[copy][2*NumQueues-1:NumQueues] & ~deq_hit) | wait_set) & ~wait_clear;
      end
    end
  end

  mts_tmr_reg #(
      .WIDTH(2 * NumQueues)
  ) u_flags (
      .clk       (clk),
      .rst_n     (rst_n),
      .next_state(flags_next),
      .voted     (flags_voted),
      .inj_valid (1'b0),
      .inj_copy  (2'd0),
      .inj_mask  ('0),
      .mismatch  (flags_mismatch)
  );

  assign cached = flags_voted[0][NumQueues-1:0];
  assign fill_wait = flags_voted[0][2*NumQueues-1:NumQueues];

  // Descriptor RAM
  logic ram_req;
  logic ram_we;
  logic [RingAddrW-1:0] ram_addr;
  descriptor_t ram_wdata;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ram_req <= 1'b0;
      ram_we  <= 1'b0;
    end else begin
      ram_req <= initializing || check_issue || enq_fire || refill_issue;
      ram_we  <= initializing || enq_fire;
    end
  end

  always_ff @(posedge clk) begin
    if (initializing) begin
      ram_addr  <= init_addr;
      ram_wdata <= '0;
    end else if (check_issue) begin
      ram_addr  <= check_addr[check_port];
      ram_wdata <= '0;
    end else if (enq_fire) begin
      ram_addr  <= {enq_queue, tail_ptr[enq_queue]};
      ram_wdata <= enq_desc;
    end else begin
      ram_addr  <= {refill_queue, refill_ptr};
      ram_wdata <= '0;
    end
  end

  mts_ecc_ram_sp #(
      .DATA_W(DescriptorW),
      .DEPTH (RingDepth)
  ) u_ring (
      .clk       (clk),
      .rst_n     (rst_n),
      .req       (ram_req),
      .we        (ram_we),
      .addr      (ram_addr),
      .wdata     (ram_wdata),
      .rvalid    (ram_rvalid),
      .rdata     (ram_rdata),
      .ecc_single(ram_single),
      .ecc_double(ram_double),
      .raw_data  (ram_raw),
      .syndrome  (ram_syndrome),
      .inj_req   (inj_req),
      .inj_double(inj_double),
      .inj_done  (inj_done)
  );

  // Error events. A read-back counts once with the head it was taken from, so its result is the
  // worse of the two words. Several events can meet in one cycle, so they are summed into a
  // register, then owed and sent one a cycle.
  logic [EventW-1:0] single_add;
  logic [EventW-1:0] double_add;
  logic check_single;
  logic check_double;
  logic [OwedW-1:0] owed_single;
  logic [OwedW-1:0] owed_double;

  assign check_double = check_done && (ram_double || check_done_head[1]);
  assign check_single = check_done && !check_double && (ram_single || check_done_head[0]);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      single_add <= '0;
      double_add <= '0;
      owed_single <= '0;
      owed_double <= '0;
      evt_ecc_single <= 1'b0;
      evt_ecc_double <= 1'b0;
      flush_req <= 1'b0;
    end else begin
      single_add <= EventW'($countones(take_single)) + EventW'(check_single);
      double_add <= EventW'($countones(take_double)) + EventW'(withdraw) + EventW'(check_double);
      owed_single <= owed_single + OwedW'(single_add) - OwedW'(owed_single != '0);
      owed_double <= owed_double + OwedW'(double_add) - OwedW'(owed_double != '0);
      evt_ecc_single <= owed_single != '0;
      evt_ecc_double <= owed_double != '0;
      flush_req <= |take_double || withdraw || check_double;
    end
  end

  // Outputs per port and class. A head whose word turns uncorrectable in the cycle of its take
  // stays valid through that take, because its port committed to it while it was good. The take
  // counts the error and asks for the flush, which cuts the copy.
  always_comb begin
    for (int port = 0; port < int'(NUM_PORTS); port++) begin
      for (int tc = 0; tc < int'(NumTc); tc++) begin
        head_valid[port][tc] = cached[port*NumTc+tc] &&
            (!head_double[port*NumTc+tc] || deq_hit[port*NumTc+tc]);
        head_desc[port][tc] = head_fixed[port*NumTc+tc];
        queue_level[port][tc] = level[port*NumTc+tc];
        queue_held[port][tc] = used[port*NumTc+tc];
      end
    end
  end

`ifndef SYNTHESIS
  assert property (@(posedge clk) disable iff (!rst_n) ram_rvalid == (fill_done || check_done))
  else $error("descriptor read returned out of step");

  assert property (@(posedge clk) disable iff (!rst_n) !(fill_done && check_done))
  else $error("refill and read-back returned together");

  assert property (@(posedge clk) disable iff (!rst_n) !(fill_done && enq_direct[fill_done_queue]))
  else $error("queue %0d loaded from the enqueue and the ring at once", fill_done_queue);

  // Enqueue handshake, not checked during a flush, whose clear empties the queues
  assert property (@(posedge clk) disable iff (!rst_n || flush_active)
                   enq_valid && !enq_ready |=> enq_valid && $stable(
      {enq_port, enq_tc, enq_desc}
  ))
  else $error("enqueue dropped or changed while stalled");

  assert property (@(posedge clk) disable iff (!rst_n) enq_fire |-> {1'b0, enq_port} < (PortW + 1)'(NUM_PORTS))
  else $error("enqueue to a port that does not exist");

  // Owed events stay far below the counter width
  assert property (@(posedge clk) disable iff (!rst_n) !owed_single[OwedW-1] && !owed_double[OwedW-1])
  else $error("owed descriptor ECC events %0d and %0d", owed_single, owed_double);

  // Dequeue only a valid head, and never while the port's read-back is still owed
  for (genvar port = 0; port < NUM_PORTS; port++) begin : gen_deq_check
    logic dequeue;
    logic head_ok;
    logic owed;

    assign dequeue = deq_valid[port];
    assign head_ok = cached[queue_of(PortW'(port), deq_tc[port])];
    assign owed = check_pending[port];

    assert property (@(posedge clk) disable iff (!rst_n) dequeue |-> head_ok)
    else $error("dequeue of an invalid head at port %0d", port);

    assert property (@(posedge clk) disable iff (!rst_n) dequeue && owed |-> check_issue && check_port == CheckPortW'(port))
    else $error("port %0d took again before its read-back was issued", port);
  end

  // Depth invariants
  for (genvar queue = 0; queue < NumQueues; queue++) begin : gen_queue_check
    logic [QueueCntW-1:0] limit;
    logic [QueueCntW-1:0] queue_used;
    logic [QueueCntW-1:0] queue_level_now;
    logic enqueue;
    logic returned;
    logic head_shown;

    assign limit = limit_of(cfg_queue_limit[queue/NumTc][queue%NumTc]);
    assign queue_used = used[queue];
    assign queue_level_now = level[queue];
    assign enqueue = enq_hit[queue];
    assign returned = ret_hit[queue];
    assign head_shown = head_valid[queue/NumTc][queue%NumTc];

    assert property (@(posedge clk) disable iff (!rst_n)
                     queue_used <= queue_level_now && queue_level_now <= QueueCntW'(QUEUE_DEPTH))
    else $error("queue %0d: used %0d, used + reserved %0d", queue, queue_used, queue_level_now);

    assert property (@(posedge clk) disable iff (!rst_n) resv_hit[queue] |-> queue_level_now < limit)
    else $error("queue %0d reserved past its limit", queue);

    assert property (@(posedge clk) disable iff (!rst_n)
                     enqueue || returned |-> queue_level_now > queue_used)
    else $error("queue %0d: enqueue or return without a reservation", queue);

    // A shown head is held by its queue and decodes without an uncorrectable error, except in
    // the cycle of its take
    assert property (@(posedge clk) disable iff (!rst_n)
                     head_shown |-> queue_used != '0 && (!head_double[queue] || deq_hit[queue]))
    else $error("queue %0d shows a head it does not hold", queue);
  end

  // FIFO order against a shadow of every queue, on the corrected head. An uncorrectable head is
  // only popped, since its corrected word means nothing.
  descriptor_t shadow[NumQueues][$];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n || flush_clear) begin
      for (int queue = 0; queue < int'(NumQueues); queue++) shadow[queue].delete();
    end else begin
      for (int queue = 0; queue < int'(NumQueues); queue++) begin
        if (deq_hit[queue]) begin
          assert (shadow[queue].size() > 0 &&
                  (head_double[queue] || shadow[queue][0] == head_fixed[queue]))
          else $error("queue %0d dequeued out of order", queue);
          if (shadow[queue].size() > 0) void'(shadow[queue].pop_front());
        end
        if (enq_hit[queue]) shadow[queue].push_back(enq_desc);
      end
    end
  end
`endif

endmodule
