// Unit testbench of the ingress of a port with both streams, both buffer word widths
module streams_harness
  import mts_pkg::*;
#(
    parameter int unsigned PORT = 2,
    parameter int unsigned BUF_LANES = BusBufLanes,
    parameter int unsigned CELL_WORDS = BusCellWords,
    parameter int unsigned SLOTS = 16,
    // Core cycles per 8 bytes on the line, rounded down so the line is never slower than real
    parameter int unsigned WORD_CYCLES = 34,
    // Run only the order case below with the admission held off
    parameter bit ORDER_ONLY = 0
) (
    input  logic clk,
    output logic done,
    output int   errors
);
  localparam int unsigned BufW = 64 * BUF_LANES;
  localparam int unsigned AddrW = CellW + $clog2(CELL_WORDS);
  localparam int unsigned CellBytes = 8 * BUF_LANES * CELL_WORDS;
  localparam int unsigned LookupLatency = 6;
  localparam int unsigned FifoWords = 10;
  localparam int unsigned Cells = 128;

  logic rst_n = 1'b0;
  logic rx_valid[NumStreamsPerPort];
  logic rx_ready[NumStreamsPerPort];
  rx_word_t rx_word[NumStreamsPerPort];
  logic rx_link_up;
  logic ts_valid[NumStreamsPerPort];
  ts_capture_t ts[NumStreamsPerPort];
  logic [TcW-1:0] cfg_pcp_map[8];
  logic lk_req_valid;
  logic lk_req_ready;
  lookup_req_t lk_req;
  logic lk_rsp_valid;
  lookup_rsp_t lk_rsp;
  logic alloc_req;
  logic alloc_first;
  mm_stream_e alloc_stream;
  logic alloc_ack;
  logic alloc_ok;
  logic alloc_deny_quota;
  logic [CellW-1:0] alloc_cell;
  logic bw_req;
  logic [AddrW-1:0] bw_addr;
  logic [BufW-1:0] bw_data;
  logic bw_ack;
  logic rec_valid;
  logic rec_ready;
  frame_rec_t rec;
  logic flush_active;
  logic idle;

  for (genvar pcp = 0; pcp < 8; pcp++) begin : gen_map
    assign cfg_pcp_map[pcp] = TcW'(pcp);
  end

  mts_ingress_port #(
      .PORT      (PORT),
      .BUF_LANES (BUF_LANES),
      .CELL_WORDS(CELL_WORDS)
  ) dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .rx_valid        (rx_valid[StreamExpress]),
      .rx_ready        (rx_ready[StreamExpress]),
      .rx_word         (rx_word[StreamExpress]),
      .pre_rx_valid    (rx_valid[StreamPreemptible]),
      .pre_rx_ready    (rx_ready[StreamPreemptible]),
      .pre_rx_word     (rx_word[StreamPreemptible]),
      .rx_link_up      (rx_link_up),
      .ts_valid        (ts_valid[StreamExpress]),
      .ts              (ts[StreamExpress]),
      .pre_ts_valid    (ts_valid[StreamPreemptible]),
      .pre_ts          (ts[StreamPreemptible]),
      .cfg_enable      (1'b1),
      .cfg_default_tc  (3'd4),
      .cfg_default_vid (12'h05A),
      .cfg_pcp_map     (cfg_pcp_map),
      .lk_req_valid    (lk_req_valid),
      .lk_req_ready    (lk_req_ready),
      .lk_req          (lk_req),
      .lk_rsp_valid    (lk_rsp_valid),
      .lk_rsp          (lk_rsp),
      .alloc_req       (alloc_req),
      .alloc_first     (alloc_first),
      .alloc_stream    (alloc_stream),
      .alloc_ack       (alloc_ack),
      .alloc_ok        (alloc_ok),
      .alloc_deny_quota(alloc_deny_quota),
      .alloc_cell      (alloc_cell),
      .bw_req          (bw_req),
      .bw_addr         (bw_addr),
      .bw_data         (bw_data),
      .bw_ack          (bw_ack),
      .rec_valid       (rec_valid),
      .rec_ready       (rec_ready),
      .rec             (rec),
      .core_ready      (1'b1),
      .flush_active    (flush_active),
      .idle            (idle)
  );

  // A frame on the line, and what the model expects of it once started in the core
  typedef struct {
    byte unsigned bytes[$];
    int number;
    mm_stream_e stream;
  } frame_t;

  typedef struct {
    frame_t frame;
    logic [CellW-1:0] cells[$];
    bit denied;
    bit deny_quota;
    bit cut;
    bit flushed;
  } expect_t;

  rx_word_t line[NumStreamsPerPort][$];
  frame_t pending_start[NumStreamsPerPort][$];
  int events[NumStreamsPerPort][$];
  expect_t items[int];
  int current[NumStreamsPerPort];
  bit receiving[NumStreamsPerPort];
  // Frames in the order in which the line ended them, express first in one cycle, and the ends
  // of each stream on the line since the link came up
  int end_order[$];
  int line_ends[NumStreamsPerPort];
  int cycle;
  int numbers;
  int ready_rate;
  int quota;
  int held;
  int records;
  int stored_checked;
  int records_by_stream[NumStreamsPerPort];
  int quota_drops[NumStreamsPerPort];
  int max_fill[NumStreamsPerPort];
  logic [BufW-1:0] memory[logic [AddrW-1:0]];
  logic [CellW-1:0] free_cells[$];
  logic [CellW-1:0] link[logic [CellW-1:0]];
  logic [CellW-1:0] chain_end[NumStreamsPerPort];

  function automatic void fail(input string text);
    $error("port %0d cycle %0d: %s", PORT, cycle, text);
    errors++;
  endfunction

  function automatic ts_capture_t stamp_of(input int number);
    return '{ptp: '{ns: TimeNsW'(number * 1000), frac: StampFracW'(number)},
             res: ResStampW'(number * 7 + 3)};
  endfunction

  function automatic lookup_rsp_t lookup_answer(input lookup_req_t request);
    lookup_rsp_t answer;
    logic [31:0] mix = request.da[31:0] ^ {request.da[47:32], 4'h0, request.vid} * 32'h9E37_79B9;
    answer.port = request.port;
    answer.hit = mix[0];
    answer.mask = MaxPorts'(mix[15:8]);
    answer.stream_valid = mix[1];
    answer.stream = StreamW'(mix[21:16]);
    return answer;
  endfunction

  // Untagged frames with an EtherType that no rule of the parser takes
  function automatic frame_t build_frame(input mm_stream_e stream, input int size);
    frame_t frame;
    frame.number = numbers++;
    frame.stream = stream;
    for (int index = 0; index < size; index++) frame.bytes.push_back(8'($urandom()));
    frame.bytes[12] = 8'h08;
    frame.bytes[13] = 8'h06;
    return frame;
  endfunction

  function automatic rx_word_t word_of(input frame_t frame, input int word);
    rx_word_t value = '0;
    int length = frame.bytes.size();
    value.first = word == 0;
    value.last = 8 * (word + 1) >= length;
    value.status = MacOk;
    value.bytes_m1 = value.last ? 3'(length - 8 * word - 1) : 3'd7;
    for (int index = 0; index < 8 && 8 * word + index < length; index++)
      value.data[index*8+:8] = frame.bytes[8*word+index];
    return value;
  endfunction

  function automatic int words_of(input frame_t frame);
    return (frame.bytes.size() + 7) / 8;
  endfunction

  // A word into its receive FIFO. A last word carries the ends of the other stream before it.
  function automatic void put_word(input frame_t frame, input int word);
    rx_word_t value = word_of(frame, word);
    if (value.last) begin
      value.other_ends = OtherEndsW'(line_ends[frame.stream == StreamExpress ?
                                               StreamPreemptible : StreamExpress]);
      line_ends[frame.stream]++;
      end_order.push_back(frame.number);
    end
    line[frame.stream].push_back(value);
  endfunction

  // Line: words of one stream at line pace, the start event with the first word
  task automatic send_words(input frame_t frame, input int from, input int upto);
    for (int word = from; word < upto; word++) begin
      repeat (WORD_CYCLES) @(posedge clk);
      put_word(frame, word);
      if (word == 0) begin
        events[frame.stream].push_back(frame.number);
        pending_start[frame.stream].push_back(frame);
      end
    end
  endtask

  task automatic send_frame(input frame_t frame);
    send_words(frame, 0, words_of(frame));
  endtask

  // A preemptible frame cut after some words, with express frames in the pause
  task automatic send_preempted(input int pre_size, input int cut_words, input int express_count);
    frame_t pre = build_frame(StreamPreemptible, pre_size);
    send_words(pre, 0, cut_words);
    repeat (express_count) send_frame(build_frame(StreamExpress, $urandom_range(64, 200)));
    send_words(pre, cut_words, words_of(pre));
  endtask

  // Start events, each in the cycle its first word reaches the FIFO or one later
  always @(posedge clk) begin
    for (int stream = 0; stream < NumStreamsPerPort; stream++) begin
      if (events[stream].size() > 0) begin
        ts_valid[stream] <= 1'b1;
        ts[stream] <= stamp_of(events[stream].pop_front());
      end else begin
        ts_valid[stream] <= 1'b0;
      end
    end
  end

  // Receive FIFOs
  always @(posedge clk) begin
    for (int stream = 0; stream < NumStreamsPerPort; stream++) begin
      if (rx_valid[stream] && rx_ready[stream]) begin
        if (rx_word[stream].first) begin
          expect_t item;
`ifdef VERILATOR
          item.cells.delete();
          item.denied = 0;
          item.deny_quota = 0;
          item.cut = 0;
          item.flushed = 0;
`else
          item = '{default: 0};
`endif
          item.frame = pending_start[stream].pop_front();
          items[item.frame.number] = item;
          current[stream] = item.frame.number;
          receiving[stream] = 1;
        end
        if (rx_word[stream].last) receiving[stream] = 0;
        void'(line[stream].pop_front());
      end
      if (line[stream].size() > max_fill[stream]) max_fill[stream] = line[stream].size();
      if (line[stream].size() > FifoWords)
        fail($sformatf("stream %0d receive FIFO past its %0d words", stream, FifoWords));
    end
  end

  always @(negedge clk) begin
    for (int stream = 0; stream < NumStreamsPerPort; stream++) begin
      rx_valid[stream] = rx_link_up && line[stream].size() > 0;
      rx_word[stream]  = line[stream].size() > 0 ? line[stream][0] : '0;
    end
  end

  // Lookup: in order, a fixed latency, with answers for other ports in between
  lookup_req_t lk_pipe[$];
  int lk_due[$];

  always @(posedge clk) begin
    if (!rst_n) begin
      lk_pipe.delete();
      lk_due.delete();
      lk_rsp_valid <= 1'b0;
      lk_req_ready <= 1'b0;
    end else begin
      lk_req_ready <= $urandom_range(99) < 60;
      if (lk_req_valid && lk_req_ready) begin
        lk_pipe.push_back(lk_req);
        lk_due.push_back(cycle + LookupLatency);
      end
      lk_rsp_valid <= 1'b0;
      if (lk_pipe.size() > 0 && lk_due[0] <= cycle) begin
        lk_rsp_valid <= 1'b1;
        lk_rsp <= lookup_answer(lk_pipe.pop_front());
        void'(lk_due.pop_front());
      end else if ($urandom_range(9) == 0) begin
        lk_rsp_valid <= 1'b1;
        lk_rsp <= lookup_answer('{port: PortW'(PORT + 1), da: '1, vid: '0});
      end
    end
  end

  // Cells: one port quota for both streams, chains linked per stream as the cell manager does.
  // The slow answer comes two or more cycles after the request. The fast one comes in the cycle
  // of the request, as the cell manager gives it, from state sampled at the falling edge.
  int alloc_wait;
  bit fast_alloc;
  logic fast_grant;
  int held_sampled;
  int free_sampled;
  logic [CellW-1:0] next_free;
  logic slow_ack;
  logic slow_ok;
  logic slow_deny_quota;
  logic [CellW-1:0] slow_cell;
  logic [CellW-1:0] parked[$];

  always @(negedge clk) begin
    held_sampled = held;
    free_sampled = free_cells.size();
    next_free = free_cells.size() > 0 ? free_cells[0] : '0;
    fast_grant = $urandom_range(99) < 70;
  end

  always_comb begin
    if (fast_alloc) begin
      alloc_ack = alloc_req && fast_grant;
      alloc_deny_quota = held_sampled >= quota;
      alloc_ok = held_sampled < quota && free_sampled > 0;
      alloc_cell = next_free;
    end else begin
      alloc_ack = slow_ack;
      alloc_deny_quota = slow_deny_quota;
      alloc_ok = slow_ok;
      alloc_cell = slow_cell;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      slow_ack <= 1'b0;
      alloc_wait = 0;
    end else begin
      slow_ack <= 1'b0;
      if (alloc_ack && alloc_ok) begin
        if (!alloc_first) link[chain_end[alloc_stream]] = alloc_cell;
        chain_end[alloc_stream] = alloc_cell;
      end
      if (alloc_ack && items.exists(current[alloc_stream])) begin
        if (alloc_ok) items[current[alloc_stream]].cells.push_back(alloc_cell);
        else if (!items[current[alloc_stream]].denied) begin
          items[current[alloc_stream]].denied = 1;
          items[current[alloc_stream]].deny_quota = alloc_deny_quota;
        end
      end
      if (fast_alloc) begin
        if (alloc_req && alloc_ack && alloc_ok) begin
          void'(free_cells.pop_front());
          held++;
        end
      end else if (alloc_req && !alloc_ack) begin
        alloc_wait++;
        if (alloc_wait >= 2 && $urandom_range(1)) begin
          alloc_wait = 0;
          slow_ack <= 1'b1;
          slow_deny_quota <= held >= quota;
          if (held >= quota || free_cells.size() == 0) begin
            slow_ok <= 1'b0;
          end else begin
            slow_ok   <= 1'b1;
            slow_cell <= free_cells.pop_front();
            held++;
          end
        end
      end else if (!alloc_req) begin
        alloc_wait = 0;
      end
    end
  end

  // Write slot of the port on a wheel
  int slot;
  always @(posedge clk) slot <= rst_n ? (slot + 1) % SLOTS : 0;
  assign bw_ack = rst_n && bw_req && slot == int'((2 * PORT) % SLOTS);

  always @(posedge clk) begin
    cycle++;
    if (rst_n && bw_req && bw_ack) memory[bw_addr] = bw_data;
    rec_ready <= $urandom_range(99) < ready_rate;
  end

  function automatic void check_stored(input expect_t item);
    int length = item.frame.bytes.size();
    int words = (length + 8 * BUF_LANES - 1) / (8 * BUF_LANES);
    for (int word = 0; word < words; word++) begin
      logic [AddrW-1:0] address = {
        item.cells[word/CELL_WORDS], ($clog2(CELL_WORDS))'(word % CELL_WORDS)
      };
      logic [BufW-1:0] expected;
      for (int index = 0; index < 8 * BUF_LANES; index++) begin
        int position = word * 8 * BUF_LANES + index;
        expected[index*8+:8] = position < length ? item.frame.bytes[position] : 8'h00;
      end
      if (!memory.exists(address) || memory[address] !== expected) begin
        fail($sformatf("frame %0d: stored word %0d differs", item.frame.number, word));
        break;
      end
    end
    stored_checked++;
  endfunction

  // Records: in line order, two frames cut by one receive reset in either order
  always @(posedge clk) begin
    if (rst_n && rec_valid && rec_ready) begin
      int position;
      expect_t item;
      bit passed_cut_only;
      // Block variables are static, so they are set here on every record
      position = -1;
      passed_cut_only = 1;
      for (int index = 0; index < end_order.size() && position < 0; index++) begin
        if (items.exists(end_order[index]) && stamp_of(end_order[index]).res == rec.res_stamp)
          position = index;
        else if (!items.exists(end_order[index]) || !items[end_order[index]].cut)
          passed_cut_only = 0;
      end
      // A frame cut by a receive reset ends when the core makes the cut, so it may settle on
      // either side of the frames around it; every other frame keeps line order
      if (position > 0 && !passed_cut_only && !(position == 1 && items[end_order[1]].cut))
        fail($sformatf("frame %0d settled ahead of frame %0d, which ended on the line first",
                       end_order[position], end_order[position-1]));
      if (position < 0) fail($sformatf("record of stamp %h matches no frame", rec.res_stamp));
      else begin
        drop_reason_e drop;
        lookup_rsp_t answer;
        int length;
        item = items[end_order[position]];
        items.delete(end_order[position]);
        end_order.delete(position);
        length = item.cut ? 0 : item.frame.bytes.size();
        drop = item.cut ? DropRxError : item.flushed ? DropFlush : item.denied ?
            (item.deny_quota ? DropQuota : DropBufferFull) : DropNone;
        records++;
        records_by_stream[item.frame.stream]++;
        if (drop == DropQuota) quota_drops[item.frame.stream]++;
        if (rec.port !== PortW'(PORT)) fail("record port");
        if (rec.drop !== drop)
          fail($sformatf("frame %0d: drop %s, expected %s", item.frame.number, rec.drop.name(),
                         drop.name()));
        if (rec.length !== LenW'(length))
          fail($sformatf("frame %0d: length %0d, expected %0d", item.frame.number, rec.length,
                         length));
        if (!item.flushed && (rec.has_cells !== (item.cells.size() > 0) ||
            (item.cells.size() > 0 && (rec.head !== item.cells[0] ||
             rec.tail !== item.cells[$] || rec.ncells !== CellCntW'(item.cells.size())))))
          fail($sformatf("frame %0d: cells", item.frame.number));
        if (item.flushed && rec.has_cells) fail($sformatf("frame %0d: flushed with cells",
                                                          item.frame.number));
        // The chain as the cell manager links it
        if (!item.flushed && item.cells.size() > 1) begin
          for (int index = 0; index + 1 < item.cells.size(); index++)
            if (!link.exists(item.cells[index]) || link[item.cells[index]] !== item.cells[index+1])
              fail($sformatf("frame %0d: chain broken at cell %0d", item.frame.number, index));
        end
        if (drop == DropNone) begin
          lookup_req_t key = '{port: PortW'(PORT), da: '0, vid: 12'h05A};
          for (int index = 0; index < 6; index++) key.da[47-8*index-:8] = item.frame.bytes[index];
          answer = lookup_answer(key);
          if (rec.mask !== answer.mask || rec.stream_valid !== answer.stream_valid ||
              rec.stream !== answer.stream)
            fail($sformatf("frame %0d: lookup answer of the other stream", item.frame.number));
          if (rec.tc !== 3'd4) fail($sformatf("frame %0d: class", item.frame.number));
          if (item.cells.size() != (length + CellBytes - 1) / CellBytes)
            fail($sformatf("frame %0d: %0d cells", item.frame.number, item.cells.size()));
          else check_stored(item);
        end
        if (!item.flushed && rec.has_cells) begin
          foreach (item.cells[index]) free_cells.push_back(item.cells[index]);
          held -= item.cells.size();
        end
      end
    end
  end

  // Frames under reception when a flush starts are dropped
  always @(posedge clk) begin
    if (rst_n && flush_active) begin
      for (int stream = 0; stream < NumStreamsPerPort; stream++)
        if (receiving[stream] && items.exists(current[stream])) items[current[stream]].flushed = 1;
    end
  end

  task automatic wait_quiet();
    int limit = 0;
    while (!(idle && end_order.size() == 0 && line[0].size() == 0 && line[1].size() == 0)) begin
      @(posedge clk);
      if (++limit > 50000) begin
        fail($sformatf("records still owed: %0d", end_order.size()));
        break;
      end
    end
  endtask

  task automatic rebuild();
    free_cells.delete();
    link.delete();
    for (int index = 0; index < Cells; index++) free_cells.push_back(CellW'(index * 37 % NumCells));
    held = 0;
  endtask

  initial begin
    done = 0;
    errors = 0;
    cycle = 0;
    numbers = 1;
    ready_rate = 70;
    quota = Cells;
    records = 0;
    stored_checked = 0;
    records_by_stream = '{0, 0};
    quota_drops = '{0, 0};
    max_fill = '{0, 0};
    line_ends = '{0, 0};
    rx_link_up = 1'b1;
    flush_active = 1'b0;
    fast_alloc = 0;
    receiving = '{0, 0};
    current = '{0, 0};
    rebuild();
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    repeat (4) @(posedge clk);

    // Express frames end on the line while the admission holds the record of the first of them,
    // and the preemptible frame around them ends last. Each stream keeps its order, and every
    // express frame that ended before the preemptible one must be settled before it.
    if (ORDER_ONLY) begin
      for (int round = 0; round < 4; round++) begin
        frame_t pre;
        pre = build_frame(StreamPreemptible, $urandom_range(200, 400));
        ready_rate = 0;
        send_words(pre, 0, 10);
        repeat (3) send_frame(build_frame(StreamExpress, 64));
        send_words(pre, 10, words_of(pre));
        repeat (40) @(posedge clk);
        ready_rate = 70;
        wait_quiet();
      end
      $display("port %0d: %0d records in the order case", PORT, records);
      done = 1;
    end else begin
      // Express frames between the fragments of preemptible ones
      repeat (40) send_preempted($urandom_range(128, 1000), $urandom_range(8, 14),
                                 $urandom_range(1, 3));
      wait_quiet();

      // Both frames end in one cycle: the express one goes first
      for (int round = 0; round < 6; round++) begin
        frame_t express = build_frame(StreamExpress, $urandom_range(64, 300));
        frame_t pre = build_frame(StreamPreemptible, $urandom_range(64, 300));
        fork
          send_words(express, 0, words_of(express) - 1);
          send_words(pre, 0, words_of(pre) - 1);
        join
        repeat (60) @(posedge clk);
        put_word(express, words_of(express) - 1);
        put_word(pre, words_of(pre) - 1);
        wait_quiet();
      end

      // The shared write slot at line rate, with the admission always ready
      ready_rate = 100;
      repeat (30) send_preempted($urandom_range(200, 2000), $urandom_range(8, 20),
                                 $urandom_range(1, 4));
      wait_quiet();
      ready_rate = 70;

      // One quota for both streams: a long preemptible frame and the express frames in its pause
      quota = 384 / CellBytes + 2;
      repeat (20) send_preempted($urandom_range(400, 900), $urandom_range(48, 49),
                                 $urandom_range(2, 4));
      wait_quiet();
      quota = Cells;
      if (quota_drops[StreamExpress] == 0 || quota_drops[StreamPreemptible] == 0)
        fail($sformatf("quota drops %0d express, %0d preemptible", quota_drops[StreamExpress],
                       quota_drops[StreamPreemptible]));

      // Receive reset with a frame of each stream under reception, then frames with their stamps
      for (int round = 0; round < 4; round++) begin
        frame_t express = build_frame(StreamExpress, $urandom_range(200, 400));
        frame_t pre = build_frame(StreamPreemptible, $urandom_range(200, 400));
        send_words(pre, 0, 10);
        send_words(express, 0, 5 + round);
        repeat (10) @(posedge clk);
        rx_link_up <= 1'b0;
        @(posedge clk);
        for (int stream = 0; stream < NumStreamsPerPort; stream++) begin
          line[stream].delete();
          line_ends[stream] = 0;
          pending_start[stream].delete();
          if (!receiving[stream]) fail($sformatf("stream %0d frame not under reception", stream));
          items[current[stream]].cut = 1;
          receiving[stream] = 0;
        end
        end_order.push_back(express.number);
        end_order.push_back(pre.number);
        repeat (20) @(posedge clk);
        rx_link_up <= 1'b1;
        repeat (10) @(posedge clk);
        wait_quiet();
        send_preempted($urandom_range(128, 400), 8, 1);
        wait_quiet();
      end

      // Flush with a frame of each stream under reception: both dropped when their ends arrive
      for (int round = 0; round < 4; round++) begin
        frame_t express = build_frame(StreamExpress, $urandom_range(200, 300));
        frame_t pre = build_frame(StreamPreemptible, $urandom_range(400, 600));
        send_words(pre, 0, 10);
        send_words(express, 0, 6);
        flush_active <= 1'b1;
        send_words(express, 6, words_of(express));
        send_words(pre, 10, words_of(pre));
        wait_quiet();
        rebuild();
        flush_active <= 1'b0;
        @(posedge clk);
        send_preempted($urandom_range(128, 400), 8, 1);
        wait_quiet();
      end

      // Cell answers in the cycle of the request, with one quota for both streams
      fast_alloc = 1;
      repeat (20) send_preempted($urandom_range(128, 1000), $urandom_range(8, 14),
                                 $urandom_range(1, 3));
      wait_quiet();
      quota = 384 / CellBytes + 2;
      repeat (12) send_preempted($urandom_range(400, 900), $urandom_range(48, 49),
                                 $urandom_range(2, 4));
      wait_quiet();
      quota = Cells;

      // Free cells run out while the other stream is in mid-frame
      while (free_cells.size() > 1536 / CellBytes + 2) parked.push_back(free_cells.pop_back());
      repeat (12) send_preempted($urandom_range(600, 1500), $urandom_range(20, 40),
                                 $urandom_range(2, 4));
      wait_quiet();
      while (parked.size() > 0) free_cells.push_back(parked.pop_front());
      fast_alloc = 0;

      // A short receive reset while the express record waits for the admission, so the express
      // frame under reception is cut only once that record has gone
      for (int round = 0; round < 3; round++) begin
        frame_t pre;
        frame_t express;
        frame_t cut_express;
        frame_t late_pre;
        frame_t late_express;
        pre = build_frame(StreamPreemptible, $urandom_range(300, 500));
        express = build_frame(StreamExpress, $urandom_range(80, 120));
        cut_express = build_frame(StreamExpress, $urandom_range(200, 300));
        late_pre = build_frame(StreamPreemptible, $urandom_range(64, 120));
        late_express = build_frame(StreamExpress, 64);
        ready_rate = 0;
        send_words(pre, 0, 10);
        send_frame(express);
        send_words(cut_express, 0, 5);
        repeat (10) @(posedge clk);
        rx_link_up <= 1'b0;
        @(posedge clk);
        for (int stream = 0; stream < NumStreamsPerPort; stream++) begin
          line[stream].delete();
          line_ends[stream] = 0;
          pending_start[stream].delete();
          if (!receiving[stream]) fail($sformatf("stream %0d frame not under reception", stream));
          items[current[stream]].cut = 1;
          receiving[stream] = 0;
        end
        end_order.push_back(cut_express.number);
        end_order.push_back(pre.number);
        repeat (6) @(posedge clk);
        rx_link_up <= 1'b1;
        ready_rate = 70;
        repeat (4) @(posedge clk);
        fork
          send_frame(late_pre);
          begin
            repeat (2) @(posedge clk);
            send_frame(late_express);
          end
        join
        wait_quiet();
      end

      $display("port %0d: %0d records (%0d express, %0d preemptible), %0d stored, %0d quota drops",
               PORT, records, records_by_stream[StreamExpress],
               records_by_stream[StreamPreemptible], stored_checked,
               quota_drops[StreamExpress] + quota_drops[StreamPreemptible]);
      $display("port %0d: receive FIFO fill at most %0d express, %0d preemptible words", PORT,
               max_fill[StreamExpress], max_fill[StreamPreemptible]);
      done = 1;
    end
  end

endmodule

module tb_ingress_streams;
  import mts_pkg::*;

  localparam int unsigned WatchdogCycles = 6_000_000;

  logic clk = 1'b0;
  always #1 clk = !clk;

  logic bus_done;
  logic payload_done;
  int   bus_errors;
  int   payload_errors;

  // GMII: 8 bytes take 64 ns, 34 core cycles; XGMII: 6.4 ns, 3 cycles rounded down
  streams_harness #(
      .PORT(5),
      .BUF_LANES(BusBufLanes),
      .CELL_WORDS(BusCellWords),
      .SLOTS(16),
      .WORD_CYCLES(34)
  ) u_bus (
      .clk   (clk),
      .done  (bus_done),
      .errors(bus_errors)
  );

  streams_harness #(
      .PORT(2),
      .BUF_LANES(PayloadBufLanes),
      .CELL_WORDS(PayloadCellWords),
      .SLOTS(8),
      .WORD_CYCLES(3)
  ) u_payload (
      .clk   (clk),
      .done  (payload_done),
      .errors(payload_errors)
  );

  initial begin
    wait (bus_done && payload_done);
    if (bus_errors == 0 && payload_errors == 0) $display("TEST PASSED");
    else $fatal(1, "TEST FAILED: %0d errors", bus_errors + payload_errors);
    $finish;
  end

  initial begin
    repeat (WatchdogCycles) @(posedge clk);
    $fatal(1, "watchdog: test hung");
  end

endmodule
