// Unit testbench of the admission pipeline with queue manager, FRER and cell manager stubs
module tb_admission;
  import mts_pkg::*;

  localparam int unsigned NumPorts = BusNumPorts;
  localparam int unsigned WatchdogCycles = 300_000;
  localparam logic [MaxPorts-1:0] Present = MaxPorts'((1 << NumPorts) - 1);

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1 clk = !clk;

  logic rec_valid[NumPorts];
  logic rec_ready[NumPorts];
  frame_rec_t rec[NumPorts];
  logic resv_valid;
  logic [TcW-1:0] resv_tc;
  logic [MaxPorts-1:0] resv_mask;
  logic [MaxPorts-1:0] resv_grant;
  logic resv_ret_valid;
  logic [TcW-1:0] resv_ret_tc;
  logic [MaxPorts-1:0] resv_ret_mask;
  logic frer_req_valid;
  logic frer_req_ready;
  frer_req_t frer_req;
  logic frer_rsp_valid;
  frer_rsp_t frer_rsp;
  logic admit_valid;
  logic admit_ready;
  logic [CellW-1:0] admit_head;
  frame_info_t admit_info;
  logic [3:0] admit_refcnt;
  logic free_valid;
  logic free_ready;
  logic [CellW-1:0] free_head;
  logic [CellW-1:0] free_tail;
  logic [CellCntW-1:0] free_ncells;
  logic [PortW-1:0] free_port;
  logic enq_valid;
  logic enq_ready;
  logic [PortW-1:0] enq_port;
  logic [TcW-1:0] enq_tc;
  descriptor_t enq_desc;
  logic evt_valid;
  admit_event_t evt;
  logic [TcW-1:0] evt_tc;
  logic [MaxPorts-1:0] evt_refused;
  logic rxts_valid[NumPorts];
  ts_entry_t rxts;
  logic [ResStampW-1:0] rxts_res;
  logic core_ready;
  logic flush_active;
  logic idle;

  mts_admission #(
      .NUM_PORTS(NumPorts)
  ) dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .rec_valid     (rec_valid),
      .rec_ready     (rec_ready),
      .rec           (rec),
      .resv_valid    (resv_valid),
      .resv_tc       (resv_tc),
      .resv_mask     (resv_mask),
      .resv_grant    (resv_grant),
      .resv_ret_valid(resv_ret_valid),
      .resv_ret_tc   (resv_ret_tc),
      .resv_ret_mask (resv_ret_mask),
      .frer_req_valid(frer_req_valid),
      .frer_req_ready(frer_req_ready),
      .frer_req      (frer_req),
      .frer_rsp_valid(frer_rsp_valid),
      .frer_rsp      (frer_rsp),
      .admit_valid   (admit_valid),
      .admit_ready   (admit_ready),
      .admit_head    (admit_head),
      .admit_info    (admit_info),
      .admit_refcnt  (admit_refcnt),
      .free_valid    (free_valid),
      .free_ready    (free_ready),
      .free_head     (free_head),
      .free_tail     (free_tail),
      .free_ncells   (free_ncells),
      .free_port     (free_port),
      .enq_valid     (enq_valid),
      .enq_ready     (enq_ready),
      .enq_port      (enq_port),
      .enq_tc        (enq_tc),
      .enq_desc      (enq_desc),
      .evt_valid     (evt_valid),
      .evt           (evt),
      .evt_tc        (evt_tc),
      .evt_refused   (evt_refused),
      .rxts_valid    (rxts_valid),
      .rxts          (rxts),
      .rxts_res      (rxts_res),
      .core_ready    (core_ready),
      .flush_active  (flush_active),
      .idle          (idle)
  );

  // Expected life of one frame; the head cell doubles as its name
  typedef struct {
    frame_rec_t rec;
    int accepted;
    bit resv_done;
    bit reserved;
    logic [MaxPorts-1:0] asked;
    logic [MaxPorts-1:0] grant;
    bit frer_asked;
    bit frer_answered;
    frer_rsp_t answer;
    bit flushed;
    bit taken_in_flush;
    int flush_serial;
    logic [MaxPorts-1:0] at_flush;
    bit admitted_seen;
    logic [MaxPorts-1:0] enqueued;
    int enqueues;
    bit freed;
  } frame_t;

  frame_t frames[$];
  int cycle;
  int errors;
  int next_id;
  int evts_seen;
  int admitted;
  int drops_seen[NumDropReasons];
  int queue_used[MaxPorts][NumTc];
  int queue_resv[MaxPorts][NumTc];
  int queue_limit;
  int rate_rec;
  int rate_ready;
  bit clean_masks;
  bit in_flush;
  frer_rsp_t frer_pipe[$];
  int frer_delay[$];
  int last_evt_cycle;
  int first_evt_cycle;
  int rxts_pushed;
  int completed_in_flush;
  int rxts_held_back[NumDropReasons];
  int flush_serial;
  bit flush_seen;
  int stopped_serial;
  bit request_held;
  int streams_stopped;
  int streams_settled_in_flush;

  function automatic void fail(input string text);
    $error("%s", text);
    errors++;
  endfunction

  function automatic int find(input logic [CellW-1:0] head);
    for (int index = 0; index < frames.size(); index++)
    if (frames[index].rec.head == head) return index;
    return -1;
  endfunction

  // Stub answers, fixed by the request so the model can check them
  function automatic frer_rsp_t frer_answer(input frer_req_t request);
    frer_rsp_t answer;
    automatic
    logic [31:0]
    mix = 32'(request.stream) * 32'h9E37_79B9 ^ 32'(request.seq) * 32'h85EB_CA6B;
    answer.discard = mix[7:0] < 8'd64;
    answer.seq = request.rtag_present ? request.seq : SeqW'(mix[31:16]);
    answer.rtag_mask = MaxPorts'(mix[15:8]) & Present;
    return answer;
  endfunction

  function automatic drop_reason_e expected_drop(input frame_t frame);
    if (frame.rec.drop != DropNone) return frame.rec.drop;
    if (frame.grant == '0) return DropNoDest;
    if (frame.frer_asked && frame.answer.discard) return DropFrer;
    return DropNone;
  endfunction

  function automatic rtag_action_e expected_action(input frame_t frame, input int port);
    if (!frame.frer_asked) return RtagKeep;
    if (frame.answer.rtag_mask[port] && !frame.rec.rtag_present) return RtagInsert;
    if (!frame.answer.rtag_mask[port] && frame.rec.rtag_present) return RtagStrip;
    return RtagKeep;
  endfunction

  function automatic bit needs_frer(input frame_t frame);
    return frame.rec.drop == DropNone && frame.grant != '0 && frame.rec.stream_valid;
  endfunction

  function automatic bit outcome_known(input frame_t frame);
    if (frame.rec.drop != DropNone) return 1;
    if (!frame.resv_done) return 0;
    if (frame.grant != '0 && frame.rec.stream_valid && !frame.frer_answered) return 0;
    return 1;
  endfunction

  // Record drivers
  for (genvar port = 0; port < NumPorts; port++) begin : gen_driver
    always @(posedge clk) begin
      if (rec_valid[port] && rec_ready[port]) rec_valid[port] <= 1'b0;
      if ((!rec_valid[port] || rec_ready[port]) && rate_rec > 0 && $urandom_range(
              99
          ) < rate_rec) begin
        automatic frame_rec_t item;
        automatic int pick = $urandom_range(99);
        item = '0;
        item.port = PortW'(port);
        item.drop = pick < 6 ? drop_reason_e'($urandom_range(1, 6)) : DropNone;
        item.has_cells = item.drop inside {DropNone, DropBufferFull, DropQuota} ||
            $urandom_range(1);
        item.head = CellW'(next_id);
        next_id = (next_id + 1) % NumCells;
        item.tail = CellW'($urandom());
        item.ncells = CellCntW'($urandom_range(1, 32));
        item.length = LenW'($urandom_range(64, 2000));
        item.mask = clean_masks ? (MaxPorts'(1) << ((port + 1) % NumPorts)) :
            MaxPorts'($urandom()) & ~(MaxPorts'(1) << port) & Present;
        if (!clean_masks && $urandom_range(9) == 0) item.mask = '0;
        item.stream_valid = !clean_masks && $urandom_range(2) == 0;
        item.stream = StreamW'($urandom());
        item.tc = TcW'($urandom());
        item.ctag = $urandom_range(1);
        item.rtag_present = $urandom_range(1);
        item.seq = SeqW'($urandom());
        item.ptp_kind = ptp_kind_e'($urandom_range(2));
        item.corr_offset = 6'($urandom());
        item.ptp_msg_type = 4'($urandom_range(3));
        item.ptp_seq_id = 16'($urandom());
        item.res_stamp = {$urandom(), 16'($urandom())};
        item.ptp_stamp = {$urandom(), $urandom(), 16'($urandom())};
        rec_valid[port] <= 1'b1;
        rec[port] <= item;
      end
    end
  end

  // Neighbour stubs: queue manager, FRER answering in order every other cycle, cell manager
  always @(posedge clk) begin
    if (!rst_n) begin
      resv_grant <= '0;
      frer_rsp_valid <= 1'b0;
      frer_req_ready <= 1'b0;
      frer_pipe.delete();
      frer_delay.delete();
    end else begin
      automatic logic [MaxPorts-1:0] grant = '0;
      if (resv_valid) begin
        for (int port = 0; port < MaxPorts; port++) begin
          if (resv_mask[port] && queue_used[port][resv_tc] + queue_resv[port][resv_tc] < queue_limit) begin
            grant[port] = 1'b1;
            queue_resv[port][resv_tc]++;
          end
        end
      end
      resv_grant <= grant;
      if (resv_ret_valid) begin
        for (int port = 0; port < MaxPorts; port++) begin
          if (resv_ret_mask[port]) begin
            if (queue_resv[port][resv_ret_tc] == 0) fail("reservation returned twice");
            else queue_resv[port][resv_ret_tc]--;
          end
        end
      end
      if (enq_valid && enq_ready) begin
        if (queue_resv[enq_port][enq_tc] == 0) fail("enqueue without a reservation");
        else begin
          queue_resv[enq_port][enq_tc]--;
          queue_used[enq_port][enq_tc]++;
        end
      end
      for (int port = 0; port < MaxPorts; port++)
      for (int tc = 0; tc < NumTc; tc++)
      if (queue_used[port][tc] > 0 && $urandom_range(99) < 20) queue_used[port][tc]--;

      if (frer_req_valid && frer_req_ready) begin
        frer_pipe.push_back(frer_answer(frer_req));
        frer_delay.push_back(cycle + $urandom_range(1, 6));
      end
      frer_req_ready <= !frer_req_ready;
      frer_rsp_valid <= 1'b0;
      if (frer_pipe.size() > 0 && frer_delay[0] <= cycle) begin
        frer_rsp_valid <= 1'b1;
        frer_rsp <= frer_pipe.pop_front();
        void'(frer_delay.pop_front());
      end
      admit_ready <= $urandom_range(99) < rate_ready;
      free_ready  <= $urandom_range(99) < rate_ready;
      enq_ready   <= $urandom_range(99) < rate_ready;
    end
  end

  // Model and checks
  always @(posedge clk) begin
    if (!rst_n) request_held = 0;
    if (rst_n) begin
      cycle++;

      // Frames present when the flush was first seen, and their copies enqueued by then
      if (flush_active && !flush_seen) flush_serial++;
      flush_seen = flush_active;
      if (flush_active)
        for (int index = 0; index < frames.size(); index++)
        if (!frames[index].flushed) begin
          frames[index].flushed = 1;
          frames[index].flush_serial = flush_serial;
          frames[index].at_flush = frames[index].enqueued;
        end

      // Handshakes stop while a flush runs, except the enqueues of frames settled past it and a
      // FRER request offered before it
      if (flush_active && (admit_valid || free_valid || resv_valid))
        fail("cell or queue request during a flush");
      if (flush_active && enq_valid) begin
        automatic int index = find(enq_desc.head);
        if (index < 0 || frames[index].taken_in_flush)
          fail("enqueue during a flush of a frame taken during it");
      end
      if (flush_active && frer_req_valid && !request_held)
        fail("FRER request first offered during a flush");
      request_held = frer_req_valid && !frer_req_ready;

      // Reservation of the frame taken one cycle ago
      for (int index = 0; index < frames.size(); index++) begin
        if (frames[index].accepted == cycle - 1) begin
          frames[index].resv_done = 1;
          if (frames[index].rec.drop == DropNone && !flush_active) begin
            automatic
            logic [MaxPorts-1:0]
            asked = frames[index].rec.mask & Present & ~(MaxPorts'(1) << frames[index].rec.port);
            if (!resv_valid || resv_mask !== asked || resv_tc !== frames[index].rec.tc)
              fail($sformatf("reservation of frame %0d", frames[index].rec.head));
            frames[index].reserved = 1;
            frames[index].asked = asked;
          end else if (resv_valid) begin
            fail("reservation for a dropped frame");
          end
          if (flush_active) frames[index].flushed = 1;
        end
        if (frames[index].accepted == cycle - 2 && frames[index].reserved) begin
          frames[index].grant = resv_grant;
        end
      end

      // FRER requests and answers, in frame order
      if (frer_req_valid && frer_req_ready) begin
        automatic int index = -1;
        for (int scan = 0; scan < frames.size() && index < 0; scan++)
        if (frames[scan].grant != '0 && frames[scan].rec.stream_valid && !frames[scan].frer_asked)
          index = scan;
        if (index < 0) fail("FRER request for no frame");
        else begin
          automatic frame_rec_t item = frames[index].rec;
          if (frer_req.stream !== item.stream || frer_req.port !== item.port ||
              frer_req.rtag_present !== item.rtag_present || frer_req.seq !== item.seq)
            fail($sformatf("FRER request fields of frame %0d", item.head));
          frames[index].frer_asked = 1;
          frames[index].answer = frer_answer(frer_req);
        end
      end
      if (frer_rsp_valid) begin
        for (int scan = 0; scan < frames.size(); scan++) begin
          if (frames[scan].frer_asked && !frames[scan].frer_answered) begin
            frames[scan].frer_answered = 1;
            break;
          end
        end
      end

      // Frame info and reference count
      if (admit_valid && admit_ready) begin
        automatic int index = find(admit_head);
        if (index < 0) fail("admit of an unknown frame");
        else begin
          automatic frame_t frame = frames[index];
          automatic logic [SeqW-1:0] seq = frame.frer_asked ? frame.answer.seq : frame.rec.seq;
          if (!outcome_known(frame) || expected_drop(frame) != DropNone || frame.admitted_seen)
            fail($sformatf("admit of frame %0d not expected", frame.rec.head));
          if (admit_refcnt != 4'($countones(frame.grant)))
            fail($sformatf("refcount %0d of frame %0d", admit_refcnt, frame.rec.head));
          if (admit_info.length !== frame.rec.length || admit_info.tail !== frame.rec.tail ||
              admit_info.port !== frame.rec.port || admit_info.ctag !== frame.rec.ctag ||
              admit_info.rtag_present !== frame.rec.rtag_present || admit_info.seq !== seq ||
              admit_info.ptp_kind !== frame.rec.ptp_kind ||
              admit_info.corr_offset !== frame.rec.corr_offset ||
              admit_info.ptp_msg_type !== frame.rec.ptp_msg_type ||
              admit_info.ptp_seq_id !== frame.rec.ptp_seq_id ||
              admit_info.res_stamp !== frame.rec.res_stamp)
            fail($sformatf("frame info of frame %0d", frame.rec.head));
          frames[index].admitted_seen = 1;
        end
      end

      // Enqueues: in frame order, after the frame info, each granted copy once
      if (enq_valid && enq_ready) begin
        automatic int index = find(enq_desc.head);
        if (index < 0) fail("enqueue of an unknown frame");
        else begin
          automatic frame_t frame = frames[index];
          for (int older = 0; older < index; older++)
          if (frames[older].admitted_seen && frames[older].enqueued != frames[older].grant)
            fail("enqueue overtook an older frame");
          // A flush drops the frame info write of a frame that it leaves admitted
          if (!frame.admitted_seen &&
              (!flush_active || !outcome_known(frame) || expected_drop(frame) != DropNone))
            fail($sformatf("enqueue of frame %0d before its frame info", frame.rec.head));
          if (!frame.grant[enq_port] || frame.enqueued[enq_port] ||
              enq_tc !== frame.rec.tc || enq_desc.length !== frame.rec.length ||
              enq_desc.rtag_action !== expected_action(
                  frame, enq_port
              ))
            fail($sformatf("enqueue of frame %0d to port %0d", frame.rec.head, enq_port));
          frames[index].enqueued[enq_port] = 1;
          frames[index].enqueues++;
        end
      end

      // Chain frees of dropped frames
      if (free_valid && free_ready) begin
        automatic int index = find(free_head);
        if (index < 0) fail("free of an unknown frame");
        else begin
          automatic frame_t frame = frames[index];
          if (!outcome_known(
                  frame
              ) || expected_drop(
                  frame
              ) == DropNone || !frame.rec.has_cells || free_tail !== frame.rec.tail ||
                  free_ncells !== frame.rec.ncells || free_port !== frame.rec.port || frame.freed)
            fail($sformatf("free of frame %0d", frame.rec.head));
          frames[index].freed = 1;
        end
      end

      // Receive timestamps: only an admitted PTP frame pushes, with its event
      begin
        automatic logic [NumPorts-1:0] push_expected = '0;
        if (evt_valid && frames.size() > 0) begin
          automatic frame_t frame = frames[0];
          if (frame.rec.ptp_kind != PtpNone) begin
            if (evt.drop == DropNone && (frame.flushed || expected_drop(frame) == DropNone))
              push_expected[frame.rec.port] = 1'b1;
            else rxts_held_back[evt.drop]++;
          end
        end
        for (int port = 0; port < NumPorts; port++) begin
          if (rxts_valid[port] !== push_expected[port])
            fail($sformatf("receive timestamp push %b at port %0d, expected %b", rxts_valid[port],
                           port, push_expected[port]));
        end
        if (push_expected != '0) begin
          automatic frame_rec_t item = frames[0].rec;
          rxts_pushed++;
          if (rxts.msg_type !== item.ptp_msg_type || rxts.seq_id !== item.ptp_seq_id ||
              rxts.stamp !== item.ptp_stamp || rxts_res !== item.res_stamp)
            fail($sformatf("receive timestamp of frame %0d", item.head));
        end
      end

      // One event per frame, in order
      if (evt_valid) begin
        if (frames.size() == 0) fail("event without a frame");
        else begin
          automatic frame_t frame = frames.pop_front();
          automatic drop_reason_e drop = expected_drop(frame);
          automatic bit flush_ok = frame.flushed;
          evts_seen++;
          if (first_evt_cycle < 0) first_evt_cycle = cycle;
          last_evt_cycle = cycle;
          drops_seen[evt.drop]++;
          if (evt.port !== frame.rec.port || evt.length !== frame.rec.length ||
              evt_tc !== frame.rec.tc)
            fail($sformatf("event fields of frame %0d", frame.rec.head));
          if (frame.flushed) begin
            // A frame asked FRER before the flush settles as usual, a stream frame not asked is
            // dropped for the flush, and any other frame takes either outcome
            if (frame.frer_asked ? evt.drop !== drop :
                needs_frer(frame) ? evt.drop !== DropFlush :
                evt.drop !== DropFlush && evt.drop !== drop)
              fail($sformatf("flushed frame %0d: drop %s, asked FRER %0d", frame.rec.head,
                             evt.drop.name(), frame.frer_asked));
            if (evt.drop == DropNone ? evt.copies !== frame.grant || frame.enqueued !== frame.grant :
                evt.copies !== '0 || frame.enqueued !== '0)
              fail($sformatf("flushed frame %0d: copies %h", frame.rec.head, evt.copies));

            // Frames present at the flush pass its point in order, so none settles past it
            // behind one that it dropped
            if (!frame.taken_in_flush && frame.rec.drop == DropNone) begin
              if (evt.drop == DropFlush) stopped_serial = frame.flush_serial;
              else if (stopped_serial == frame.flush_serial)
                fail($sformatf("flushed frame %0d settled behind a frame dropped by the flush",
                               frame.rec.head));
            end
            if (evt.drop == DropNone && frame.at_flush != frame.grant) completed_in_flush++;
            if (needs_frer(frame) && !frame.taken_in_flush) begin
              if (evt.drop == DropFlush) streams_stopped++;
              else streams_settled_in_flush++;
            end
          end else begin
            if (!outcome_known(frame) || evt.drop !== drop)
              fail($sformatf(
                   "frame %0d: drop %s, expected %s", frame.rec.head, evt.drop.name(), drop.name()
                   ));
            else if (drop == DropNone && (evt.copies !== frame.grant ||
                                          frame.enqueued !== frame.grant))
              fail($sformatf(
                   "frame %0d: copies %h, granted %h", frame.rec.head, evt.copies, frame.grant));
            else if (drop != DropNone && frame.rec.has_cells && !frame.freed)
              fail($sformatf("frame %0d dropped without a free", frame.rec.head));
            if (frame.reserved && evt_refused !== (frame.asked & ~frame.grant))
              fail($sformatf("refused ports of frame %0d", frame.rec.head));
          end
          if (drop == DropNone && !flush_ok) admitted++;
        end
      end

      // Frames taken this cycle
      for (int port = 0; port < NumPorts; port++) begin
        if (rec_valid[port] && rec_ready[port]) begin
          frame_t frame;
          frame = '{default: 0};
          frame.rec = rec[port];
          frame.accepted = cycle;
          frame.flushed = flush_active;
          frame.taken_in_flush = flush_active;
          for (int lower = 0; lower < port; lower++)
          if (rec_valid[lower]) fail("a lower port was passed over");
          frames.push_back(frame);
        end
      end
      if (flush_active)
        for (int index = 0; index < frames.size(); index++) frames[index].flushed = 1;
    end
  end

  task automatic run(input int cycles);
    repeat (cycles) @(posedge clk);
  endtask

  task automatic drain();
    automatic int saved = rate_rec;
    rate_rec = 0;
    for (int port = 0; port < NumPorts; port++) while (rec_valid[port]) @(posedge clk);
    while (!idle || frames.size() != 0) @(posedge clk);
    rate_rec = saved;
  endtask

  task automatic reset_all(input int low_cycles);
    rst_n <= 1'b0;
    repeat (low_cycles) @(posedge clk);
    frames.delete();
    for (int port = 0; port < MaxPorts; port++)
      for (int tc = 0; tc < NumTc; tc++) begin
        queue_used[port][tc] = 0;
        queue_resv[port][tc] = 0;
      end
    rst_n <= 1'b1;
  endtask

  initial begin
    errors = 0;
    cycle = 0;
    next_id = 0;
    evts_seen = 0;
    admitted = 0;
    rxts_pushed = 0;
    completed_in_flush = 0;
    flush_serial = 0;
    flush_seen = 0;
    stopped_serial = -1;
    request_held = 0;
    streams_stopped = 0;
    streams_settled_in_flush = 0;
    first_evt_cycle = -1;
    queue_limit = 4;
    rate_rec = 0;
    rate_ready = 70;
    clean_masks = 0;
    core_ready <= 1;
    flush_active <= 0;
    admit_ready = 0;
    free_ready = 0;
    enq_ready = 0;
    for (int port = 0; port < NumPorts; port++) begin
      rec_valid[port] = 0;
      rec[port] = '0;
    end
    for (int reason = 0; reason < NumDropReasons; reason++) begin
      drops_seen[reason] = 0;
      rxts_held_back[reason] = 0;
    end
    for (int port = 0; port < MaxPorts; port++)
    for (int tc = 0; tc < NumTc; tc++) begin
      queue_used[port][tc] = 0;
      queue_resv[port][tc] = 0;
    end

    // Records offered from the first cycle after reset, taken once core_ready rises
    core_ready <= 0;
    rate_rec   = 100;
    run(3);
    rst_n <= 1'b1;
    run(20);
    core_ready <= 1;

    // Random traffic with backpressure and full queues
    run(20000);
    queue_limit = 64;
    rate_ready  = 100;
    run(5000);

    // Reset in mid-traffic, records offered in the first cycle after it
    reset_all(2);
    queue_limit = 8;
    rate_ready  = 60;
    run(10000);

    // Flush in mid-traffic: frames that have not reached their FRER request end as drops, and
    // every frame past it settles and completes its enqueues
    repeat (12) begin
      run($urandom_range(200, 600));
      flush_active <= 1;
      run($urandom_range(5, 40));
      rate_rec = 0;
      while (!idle) @(posedge clk);
      rate_rec = 100;
      for (int port = 0; port < MaxPorts; port++)
      for (int tc = 0; tc < NumTc; tc++) begin
        queue_used[port][tc] = 0;
        queue_resv[port][tc] = 0;
      end
      run(2);
      flush_active <= 0;
    end
    run(3000);
    drain();

    // Throughput: unicast frames with every neighbour ready settle one per cycle or better
    clean_masks = 1;
    rate_ready = 100;
    queue_limit = 1000;
    evts_seen = 0;
    first_evt_cycle = -1;
    run(2000);
    rate_rec = 0;
    drain();
    if (last_evt_cycle - first_evt_cycle > 2 * evts_seen)
      fail("admission slower than one frame every two cycles");
    $display("throughput: %0d frames in %0d cycles", evts_seen, last_evt_cycle - first_evt_cycle);

    for (int port = 0; port < MaxPorts; port++)
    for (int tc = 0; tc < NumTc; tc++)
    if (queue_resv[port][tc] != 0) fail($sformatf("reservation left on queue %0d/%0d", port, tc));

    for (int reason = 0; reason < NumDropReasons; reason++)
    $display("drop %0d: %0d", reason, drops_seen[reason]);
    for (int reason = 1; reason <= 9; reason++)
    if (drops_seen[reason] == 0) fail($sformatf("drop reason %0d never seen", reason));
    $display("admitted %0d", admitted);
    $display("receive timestamps: %0d pushed, held back for no destination %0d, FRER %0d, flush %0d",
             rxts_pushed, rxts_held_back[DropNoDest], rxts_held_back[DropFrer],
             rxts_held_back[DropFlush]);
    if (rxts_pushed < 100 || rxts_held_back[DropNoDest] == 0 || rxts_held_back[DropFrer] == 0 ||
        rxts_held_back[DropFlush] == 0)
      fail("too few receive timestamp cases");
    $display("frames completed during a flush: %0d", completed_in_flush);
    if (completed_in_flush == 0) fail("no frame completed its enqueues during a flush");
    $display("stream frames at a flush: %0d dropped before FRER, %0d settled after it",
             streams_stopped, streams_settled_in_flush);
    if (streams_stopped == 0 || streams_settled_in_flush == 0)
      fail("too few stream frames at a flush");
    if (errors == 0 && admitted > 1000) $display("TEST PASSED");
    else $fatal(1, "TEST FAILED: %0d errors", errors);
    $finish;
  end

  initial begin
    repeat (WatchdogCycles) @(posedge clk);
    $fatal(1, "watchdog: test hung");
  end

endmodule
