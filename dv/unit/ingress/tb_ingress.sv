// Unit testbench of the ingress, both buffer word widths, with neighbour stubs and a frame model
module ingress_harness
  import mts_pkg::*;
  import mts_mac_pkg::RxStampDepth;
#(
    parameter int unsigned PORT = 3,
    parameter int unsigned BUF_LANES = BusBufLanes,
    parameter int unsigned CELL_WORDS = BusCellWords,
    parameter int unsigned SLOTS = 16,
    parameter int unsigned FRAMES = 1500,
    // Core cycles in which the line brings a 64-byte frame at the minimum receive gap: 73 byte
    // times on GMII with the SFD alone, 80 on XGMII with its start lane rounding
    parameter real LINE_CYCLES = 73.0 * 8.0 * 0.5333
) (
    input  logic clk,
    output logic done,
    output int   errors
);
  localparam int unsigned BufW = 64 * BUF_LANES;
  localparam int unsigned AddrW = CellW + $clog2(CELL_WORDS);
  localparam int unsigned CellBytes = 8 * BUF_LANES * CELL_WORDS;
  localparam int unsigned LookupLatency = 6;

  logic rst_n = 1'b0;
  logic rx_valid;
  logic rx_ready;
  rx_word_t rx_word;
  logic rx_link_up;
  logic ts_valid;
  ts_capture_t ts;
  logic cfg_enable;
  logic [TcW-1:0] cfg_default_tc;
  logic [VidW-1:0] cfg_default_vid;
  logic [TcW-1:0] cfg_pcp_map[8];
  logic lk_req_valid;
  logic lk_req_ready;
  lookup_req_t lk_req;
  logic lk_rsp_valid;
  lookup_rsp_t lk_rsp;
  logic alloc_req;
  logic alloc_first;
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
  logic core_ready;
  logic flush_active;
  logic idle;

  mts_ingress #(
      .PORT      (PORT),
      .BUF_LANES (BUF_LANES),
      .CELL_WORDS(CELL_WORDS)
  ) dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .rx_valid        (rx_valid),
      .rx_ready        (rx_ready),
      .rx_word         (rx_word),
      .rx_link_up      (rx_link_up),
      .ts_valid        (ts_valid),
      .ts              (ts),
      .cfg_enable      (cfg_enable),
      .cfg_default_tc  (cfg_default_tc),
      .cfg_default_vid (cfg_default_vid),
      .cfg_pcp_map     (cfg_pcp_map),
      .lk_req_valid    (lk_req_valid),
      .lk_req_ready    (lk_req_ready),
      .lk_req          (lk_req),
      .lk_rsp_valid    (lk_rsp_valid),
      .lk_rsp          (lk_rsp),
      .alloc_req       (alloc_req),
      .alloc_first     (alloc_first),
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
      .core_ready      (core_ready),
      .flush_active    (flush_active),
      .idle            (idle)
  );

  // Frames as the line carried them
  typedef struct {
    byte unsigned bytes[$];
    mac_status_e status;
    int number;
  } frame_t;

  // What the model expects of a frame that was taken
  typedef struct {
    frame_t frame;
    bit discard;
    bit cut;
    bit flushed;
    logic [CellW-1:0] cells[$];
    bit denied;
    bit deny_quota;
  } expect_t;

  expect_t started[$];
  frame_t to_send[$];
  ts_capture_t stamps[$];
  int cycle;
  int frames_sent;
  int records_checked;
  int stored_checked;
  int ptp_seen;
  int kinds_seen[3];
  int drops_seen[NumDropReasons];
  int deny_rate;
  int ready_rate;
  int gap_rate;
  bit link_cut_now;
  int events_sent;
  int starts_taken;
  int events_ahead;
  int fixed_size;
  int event_rate;
  int stamps_ahead;
  int stamps_pushed;
  logic [BufW-1:0] memory[logic [AddrW-1:0]];
  logic [CellW-1:0] free_cells[$];

  function automatic void fail(input string text);
    $error("port %0d: %s", PORT, text);
    errors++;
  endfunction

  function automatic logic [15:0] get16(input byte unsigned bytes[$], input int offset);
    return {bytes[offset], bytes[offset+1]};
  endfunction

  // Lookup answer of the stub, from the key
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

  // versionPTP 2 under random reserved bits, or now and then any value
  function automatic byte unsigned ptp_version_byte();
    if ($urandom_range(99) < 85) return 8'($urandom_range(15) << 4) | 8'h02;
    return 8'($urandom());
  endfunction

  // Flags and fragment offset: none, DF alone, or now and then MF or an offset
  function automatic logic [15:0] ipv4_fragment();
    int pick = $urandom_range(99);
    if (pick < 40) return 16'h0000;
    if (pick < 80) return 16'h4000;
    if (pick < 87) return 16'h2000 | 16'($urandom_range(1) << 14);
    if (pick < 94) return 16'h0001 | 16'($urandom_range(1) << 14);
    return 16'($urandom());
  endfunction

  // Frame builder: tags, PTP and UDP layouts, good and near-miss headers
  function automatic frame_t build_frame(input int number);
    frame_t frame;
    int kind = $urandom_range(9);
    int size;
    int pick = $urandom_range(99);
    frame.number = number;
    frame.status = MacOk;
    if (pick < 4) frame.status = MacFcsError;
    else if (pick < 6) frame.status = MacRxError;
    else if (pick < 7) frame.status = MacAborted;
    size = $urandom_range(99) < 70 ? $urandom_range(64, 200) : $urandom_range(64, 2000);
    if (fixed_size != 0) begin
      size = fixed_size;
      frame.status = MacOk;
    end else if ($urandom_range(99) < 3) begin
      size = $urandom_range(1, 63);
      frame.status = MacRunt;
    end else if ($urandom_range(99) < 2) begin
      size = 2001;
      frame.status = MacOversize;
    end
    for (int index = 0; index < 6; index++) frame.bytes.push_back(8'($urandom()));
    for (int index = 0; index < 6; index++) frame.bytes.push_back(8'($urandom()));
    if ($urandom_range(1)) begin
      frame.bytes.push_back(8'h81);
      frame.bytes.push_back(8'h00);
      frame.bytes.push_back(8'($urandom()));
      frame.bytes.push_back(8'($urandom()));
    end
    if ($urandom_range(2) == 0) begin
      frame.bytes.push_back(8'hF1);
      frame.bytes.push_back(8'hC1);
      frame.bytes.push_back(8'h00);
      frame.bytes.push_back(8'h00);
      frame.bytes.push_back(8'($urandom()));
      frame.bytes.push_back(8'($urandom()));
    end
    if (kind < 3) begin
      frame.bytes.push_back(8'h88);
      frame.bytes.push_back(8'hF7);
      frame.bytes.push_back(8'($urandom_range(99) < 80 ? $urandom_range(3) : $urandom_range(15
                            )) | 8'($urandom_range(15) << 4));
      frame.bytes.push_back(ptp_version_byte());
    end else if (kind < 6) begin
      logic [15:0] fragment = ipv4_fragment();
      frame.bytes.push_back(8'h08);
      frame.bytes.push_back(8'h00);
      frame.bytes.push_back($urandom_range(9) == 0 ? 8'h46 : 8'h45);
      for (int index = 1; index < 20; index++) begin
        if (index == 6) frame.bytes.push_back(fragment[15:8]);
        else if (index == 7) frame.bytes.push_back(fragment[7:0]);
        else if (index == 9) frame.bytes.push_back($urandom_range(9) == 0 ? 8'd6 : 8'd17);
        else frame.bytes.push_back(8'($urandom()));
      end
      frame.bytes.push_back(8'($urandom()));
      frame.bytes.push_back(8'($urandom()));
      frame.bytes.push_back(8'h01);
      frame.bytes.push_back($urandom_range(9) == 0 ? 8'h40 : 8'h3F);
      for (int index = 0; index < 4; index++) frame.bytes.push_back(8'($urandom()));
      frame.bytes.push_back(8'($urandom_range(99) < 80 ? $urandom_range(3) : $urandom_range(15)));
      frame.bytes.push_back(ptp_version_byte());
    end else begin
      frame.bytes.push_back(8'($urandom()));
      frame.bytes.push_back(8'($urandom()));
    end
    while (frame.bytes.size() < size) frame.bytes.push_back(8'($urandom()));
    while (frame.bytes.size() > size) void'(frame.bytes.pop_back());
    return frame;
  endfunction

  // Reference header parse, the same rules the model applies to the frame without its FCS
  typedef struct {
    bit ctag;
    int pcp;
    logic [VidW-1:0] vid;
    bit rtag;
    logic [SeqW-1:0] seq;
    ptp_kind_e kind;
    int corr;
    int msg;
    logic [15:0] seq_id;
  } header_t;

  function automatic header_t parse(input byte unsigned bytes[$]);
    header_t header;
    int length = bytes.size() - 4;
    int offset = 12;
    int ptp = -1;
    logic [15:0] type_field;
    header = '{default: 0};
    header.kind = PtpNone;
    if (length < 14) return header;
    type_field = get16(bytes, offset);
    if (type_field == 16'h8100) begin
      header.ctag = 1;
      header.pcp  = bytes[14] >> 5;
      header.vid  = VidW'(get16(bytes, 14));
      offset += 4;
      type_field = get16(bytes, offset);
    end
    if (type_field == 16'hF1C1) begin
      header.rtag = 1;
      header.seq  = get16(bytes, offset + 4);
      offset += 6;
      type_field = get16(bytes, offset);
    end
    offset += 2;
    if (type_field == 16'h88F7) begin
      ptp = offset;
      header.kind = PtpL2;
    end else if (type_field == 16'h0800 && length >= offset + 28 && bytes[offset] == 8'h45 &&
                 (bytes[offset+6] & 8'h3F) == 0 && bytes[offset+7] == 0 &&
                 bytes[offset+9] == 8'd17 && get16(
            bytes, offset + 22
        ) == 16'd319) begin
      ptp = offset + 28;
      header.kind = PtpUdp;
    end
    if (ptp >= 0 && length >= ptp + 34 && (bytes[ptp] & 8'h0F) <= 3 &&
        (bytes[ptp+1] & 8'h0F) == 2) begin
      header.corr = ptp + 8;
      header.msg = bytes[ptp] & 8'h0F;
      header.seq_id = get16(bytes, ptp + 30);
    end else begin
      header.kind = PtpNone;
    end
    return header;
  endfunction

  function automatic drop_reason_e mac_drop(input mac_status_e status);
    case (status)
      MacOk: return DropNone;
      MacFcsError: return DropFcs;
      MacRunt: return DropRunt;
      MacOversize: return DropOversize;
      default: return DropRxError;
    endcase
  endfunction

  // Receive FIFO driver. The drop of rx_valid after a word stands above the raise for the next
  // word, because Verilator commits the nonblocking writes of one process in source order.
  task automatic send_frame(input frame_t frame);
    int words = (frame.bytes.size() + 7) / 8;
    for (int word = 0; word <= words; word++) begin
      rx_word_t item;
      int count = word == words - 1 ? frame.bytes.size() - 8 * word : 8;
      if (word > 0) begin
        rx_valid <= 1'b0;
        if (link_cut_now || word == words) return;
      end
      while ($urandom_range(99) < gap_rate) @(posedge clk);
      item = '0;
      item.first = word == 0;
      item.last = word == words - 1;
      item.status = item.last ? frame.status : MacOk;
      item.bytes_m1 = 3'(count - 1);
      for (int lane = 0; lane < 8; lane++)
      item.data[lane*8+:8] = lane < count ? frame.bytes[8*word+lane] : 8'($urandom());
      rx_valid <= 1'b1;
      rx_word  <= item;
      @(posedge clk);
      while (!rx_ready) begin
        if (link_cut_now) break;
        @(posedge clk);
      end
    end
  endtask

  // Start-of-frame events: in order, at most two ahead of the starts taken, sometimes late
  always @(posedge clk) begin
    ts_valid <= 1'b0;
    if (rst_n && rx_link_up && stamps.size() > 0 && events_sent < starts_taken + events_ahead &&
        $urandom_range(
            99
        ) < event_rate) begin
      ts_valid <= 1'b1;
      ts <= stamps.pop_front();
      events_sent++;
    end
  end

  // Neighbour stubs
  lookup_req_t lk_pipe[$];
  int lk_due[$];
  int alloc_wait;
  int slot;

  always @(posedge clk) begin
    if (!rst_n) begin
      lk_pipe.delete();
      lk_due.delete();
      lk_rsp_valid <= 1'b0;
      alloc_ack <= 1'b0;
      alloc_wait = 0;
    end else begin
      cycle++;
      lk_req_ready <= $urandom_range(99) < 60;
      rec_ready <= $urandom_range(99) < ready_rate;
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
        automatic lookup_req_t other = '{port: PortW'(PORT + 1), da: '1, vid: '0};
        lk_rsp_valid <= 1'b1;
        lk_rsp <= lookup_answer(other);
      end

      // Cells: granted from a free list a few cycles after the request, sometimes denied
      alloc_ack <= 1'b0;
      if (alloc_req && !alloc_ack) begin
        alloc_wait++;
        if (alloc_wait >= 2 && $urandom_range(1)) begin
          alloc_wait = 0;
          alloc_ack <= 1'b1;
          alloc_deny_quota <= $urandom_range(1);
          if (free_cells.size() == 0 || $urandom_range(999) < deny_rate) begin
            alloc_ok <= 1'b0;
          end else begin
            alloc_ok   <= 1'b1;
            alloc_cell <= free_cells.pop_front();
          end
        end
      end

      // Buffer write slot
      if (bw_req && bw_ack) memory[bw_addr] = bw_data;
    end
  end

  // The slot counter changes on the clock edge like the buffer's wheel, so the ingress and the
  // memory model see the same acknowledge
  always @(posedge clk) slot <= rst_n ? (slot + 1) % SLOTS : 0;

  assign bw_ack = rst_n && bw_req && slot == int'((2 * PORT) % SLOTS);

  // Model side of the cell stub and the frame starts
  always @(posedge clk) begin
    if (rst_n) begin
      if (rx_valid && rx_ready) begin
        if (rx_word.first) begin
          expect_t item;
          // The coverage build (Verilator 5.052) emits C++ that does not compile for a default
          // assigned to the queue member, so there the members are cleared one by one.
`ifdef VERILATOR
          item.discard = 0;
          item.cut = 0;
          item.flushed = 0;
          item.cells.delete();
          item.denied = 0;
          item.deny_quota = 0;
`else
          item = '{default: 0};
`endif
          item.frame   = to_send.pop_front();
          item.discard = !cfg_enable || !core_ready || flush_active;
          item.flushed = flush_active;
          started.push_back(item);
          starts_taken++;
        end
      end
      if (alloc_ack && started.size() > 0) begin
        if (alloc_ok) started[$].cells.push_back(alloc_cell);
        else if (!started[$].denied) begin
          started[$].denied = 1;
          started[$].deny_quota = alloc_deny_quota;
        end
      end
      if (flush_active)
        for (int index = 0; index < started.size(); index++) started[index].flushed = 1;
    end
  end

  // Record and timestamp checks
  always @(posedge clk) begin
    if (rst_n && rec_valid && rec_ready) begin
      expect_t item;
      header_t header;
      drop_reason_e drop;
      lookup_req_t key;
      lookup_rsp_t answer;
      int length;
      while (started.size() > 0 && started[0].discard) void'(started.pop_front());
      if (started.size() == 0) fail("record without a frame");
      else begin
        item   = started.pop_front();
        length = item.frame.bytes.size();
        header = parse(item.frame.bytes);
        drop   = mac_drop(item.frame.status);
        if (item.cut) drop = DropRxError;
        else if (drop == DropNone && item.denied)
          drop = item.deny_quota ? DropQuota : DropBufferFull;
        // A frame cut by the link, or aborted by a full receive FIFO, carries no bytes for RX_BYTES
        if (item.cut || item.frame.status == MacAborted) length = 0;
        drops_seen[rec.drop]++;
        records_checked++;
        if (rec.port !== PortW'(PORT)) fail("record port");
        if (rec.drop !== drop && !(item.flushed && rec.drop == DropFlush))
          fail($sformatf(
               "frame %0d: drop %s, expected %s", item.frame.number, rec.drop.name(), drop.name()));
        if (rec.length !== LenW'(length))
          fail($sformatf(
               "frame %0d: length %0d, expected %0d", item.frame.number, rec.length, length));
        // A frame cut by a flush leaves its cells to the rebuild, so its record carries none
        if (!(item.flushed && rec.drop == DropFlush && !rec.has_cells) &&
            (rec.has_cells !== (item.cells.size() > 0) || (item.cells.size() > 0 &&
             (rec.head !== item.cells[0] || rec.tail !== item.cells[$] ||
              rec.ncells !== CellCntW'(item.cells.size())))))
          fail($sformatf("frame %0d: cells", item.frame.number));
        if (!item.cut && !item.flushed && drop == DropNone) begin
          key.port = PortW'(PORT);
          key.da = {
            item.frame.bytes[0],
            item.frame.bytes[1],
            item.frame.bytes[2],
            item.frame.bytes[3],
            item.frame.bytes[4],
            item.frame.bytes[5]
          };
          key.vid = header.ctag ? header.vid : cfg_default_vid;
          answer = lookup_answer(key);
          if (rec.mask !== answer.mask || rec.stream_valid !== answer.stream_valid ||
              rec.stream !== answer.stream)
            fail($sformatf("frame %0d: lookup result", item.frame.number));
          if (rec.ctag !== header.ctag || rec.rtag_present !== header.rtag ||
              (header.rtag && rec.seq !== header.seq))
            fail($sformatf("frame %0d: tags", item.frame.number));
          if (rec.tc !== (header.ctag ? cfg_pcp_map[header.pcp] : cfg_default_tc))
            fail($sformatf("frame %0d: class", item.frame.number));
          if (rec.ptp_kind !== header.kind || (header.kind != PtpNone &&
              (rec.corr_offset !== 6'(header.corr) || rec.ptp_msg_type !== 4'(header.msg) ||
               rec.ptp_seq_id !== header.seq_id)))
            fail($sformatf("frame %0d: PTP fields %p", item.frame.number, header));
          if (rec.res_stamp !== ResStampW'(item.frame.number * 7 + 3))
            fail($sformatf("frame %0d: timestamp %h", item.frame.number, rec.res_stamp));
          if (rec.ptp_stamp.ns !== TimeNsW'(item.frame.number) ||
              rec.ptp_stamp.frac !== StampFracW'(item.frame.number))
            fail($sformatf("frame %0d: PTP timestamp %p", item.frame.number, rec.ptp_stamp));
          kinds_seen[header.kind]++;
          if (header.kind != PtpNone) ptp_seen++;
          if (rec.has_cells) check_stored(item);
        end
        if (!flush_active && rec.has_cells) free_chain(item);
      end
    end
  end

  // Stored words, bytes past the end zero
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
        fail($sformatf(
             "frame %0d: stored word %0d at %h: %h, expected %h",
             item.frame.number,
             word,
             address,
             memory.exists(
                 address
             ) ? memory[address] : 'x,
             expected
             ));
        break;
      end
    end
    stored_checked++;
  endfunction

  function automatic void free_chain(input expect_t item);
    foreach (item.cells[index]) begin
      for (int word = 0; word < CELL_WORDS; word++)
      memory.delete({item.cells[index], ($clog2(CELL_WORDS))'(word)});
      free_cells.push_back(item.cells[index]);
    end
  endfunction

  task automatic reset_all(input int low_cycles);
    rst_n <= 1'b0;
    repeat (low_cycles) @(posedge clk);
    started.delete();
    stamps.delete();
    memory.delete();
    free_cells.delete();
    for (int entry = 0; entry < 64; entry++) free_cells.push_back(CellW'(entry * 13 % NumCells));
    events_sent  = 0;
    starts_taken = 0;
    rst_n <= 1'b1;
  endtask

  // Stamps of the frames to come, stamps_ahead of the frame being sent, so events can run that
  // far ahead of the data
  task automatic run_frames(input int count);
    repeat (count) begin
      frame_t frame = build_frame(frames_sent);
      if (stamps.size() == 0 && stamps_pushed < frames_sent) stamps_pushed = frames_sent;
      while (stamps_pushed <= frames_sent + stamps_ahead) begin
        stamps.push_back('{ptp: '{ns: TimeNsW'(stamps_pushed), frac: StampFracW'(stamps_pushed)},
                         res: ResStampW'(stamps_pushed * 7 + 3)});
        stamps_pushed++;
      end
      to_send.push_back(frame);
      frames_sent++;
      send_frame(frame);
      if (link_cut_now) return;
    end
  endtask

  function automatic int records_owed();
    int count = 0;
    foreach (started[index]) if (!started[index].discard) count++;
    return count;
  endfunction

  task automatic wait_idle();
    int limit = 0;
    while (!(idle && records_owed() == 0)) begin
      @(posedge clk);
      limit++;
      if (limit > 20000) begin
        fail("ingress never went idle");
        break;
      end
    end
    started.delete();
  endtask

  initial begin
    done = 0;
    errors = 0;
    cycle = 0;
    frames_sent = 0;
    records_checked = 0;
    stored_checked = 0;
    ptp_seen = 0;
    deny_rate = 0;
    ready_rate = 80;
    gap_rate = 20;
    link_cut_now = 0;
    events_ahead = 2;
    event_rate = 30;
    stamps_ahead = 0;
    stamps_pushed = 0;
    fixed_size = 0;
    rx_valid = 0;
    rx_word = '0;
    rx_link_up = 1;
    ts_valid = 0;
    cfg_enable = 1;
    cfg_default_tc = 3'd5;
    cfg_default_vid = 12'h123;
    for (int pcp = 0; pcp < 8; pcp++) cfg_pcp_map[pcp] = TcW'(7 - pcp);
    core_ready = 1;
    flush_active = 0;
    lk_req_ready = 0;
    rec_ready = 0;
    alloc_ok = 0;
    alloc_deny_quota = 0;
    alloc_cell = '0;
    for (int reason = 0; reason < NumDropReasons; reason++) drops_seen[reason] = 0;
    for (int kind = 0; kind < 3; kind++) kinds_seen[kind] = 0;

    // A frame offered in the first cycle after reset, while core_ready is still low, is
    // discarded whole, and the next one is stored
    reset_all(3);
    core_ready = 0;
    run_frames(1);
    core_ready <= 1;
    run_frames(400);

    // Backpressure everywhere and denied cells
    ready_rate = 20;
    gap_rate   = 0;
    deny_rate  = 30;
    run_frames(300);
    deny_rate = 0;
    ready_rate = 80;

    // Events of every frame that fits between the MAC and the ingress ahead of the data, as a
    // burst of short frames at the minimum gap can bring them
    events_ahead = RxStampDepth;
    stamps_ahead = RxStampDepth;
    event_rate = 100;
    run_frames(300);
    repeat (50) @(posedge clk);
    if (int'(dut.stamp_count) != RxStampDepth)
      fail($sformatf("only %0d events ahead of the frames", dut.stamp_count));
    events_ahead = 2;
    stamps_ahead = 0;
    event_rate   = 30;

    // Shortest frames offered back to back with the neighbours always ready: the ingress must
    // take them faster than the line brings them at the minimum gap
    begin
      int  first_cycle;
      real per_frame;
      ready_rate = 100;
      gap_rate   = 0;
      fixed_size = 64;
      event_rate = 100;
      run_frames(10);
      first_cycle = cycle;
      run_frames(200);
      per_frame = real'(cycle - first_cycle) / 200.0;
      $display("port %0d: 64-byte frames taken every %0.1f cycles, line brings one every %0.1f",
               PORT, per_frame, LINE_CYCLES);
      if (per_frame >= LINE_CYCLES) fail("ingress slower than the line at the minimum gap");
      fixed_size = 0;
      event_rate = 30;
      ready_rate = 80;
      gap_rate   = 20;
    end

    // Disabled port: frames go without a record
    cfg_enable <= 0;
    run_frames(20);
    cfg_enable <= 1;
    run_frames(100);

    // Link falls in mid-frame: the frame ends as a receive error with the cells it took
    fork
      run_frames(100000);
      begin
        repeat ($urandom_range(2000, 4000)) @(posedge clk);
        while (!(dut.in_frame && dut.has_cells)) @(posedge clk);
        link_cut_now   = 1;
        started[$].cut = 1;
        rx_link_up <= 0;
        rx_valid   <= 0;
      end
    join_any
    disable fork;
    repeat (20) @(posedge clk);
    rx_valid <= 0;
    stamps.delete();
    to_send.delete();
    events_sent  = 0;
    starts_taken = 0;
    rx_link_up <= 1;
    link_cut_now = 0;
    repeat (5) @(posedge clk);
    run_frames(200);

    // Flush under traffic: the frame being received ends as a flush drop, the port goes idle
    fork
      run_frames(60);
      begin
        repeat ($urandom_range(1000, 3000)) @(posedge clk);
        flush_active <= 1;
        repeat (3) @(posedge clk);
        while (!idle) @(posedge clk);
        repeat (10) @(posedge clk);
        memory.delete();
        free_cells.delete();
        for (int entry = 0; entry < 64; entry++)
        free_cells.push_back(CellW'(entry * 13 % NumCells));
        flush_active <= 0;
      end
    join
    run_frames(200);

    // Core reset in mid-traffic
    fork
      run_frames(100000);
      begin
        repeat ($urandom_range(500, 2000)) @(posedge clk);
        reset_all(2);
      end
    join_any
    disable fork;
    rx_valid <= 0;
    to_send.delete();
    stamps.delete();
    @(posedge clk);
    reset_all(2);
    run_frames(FRAMES);
    wait_idle();

    $display("port %0d: %0d frames, %0d records, %0d stored, %0d PTP, kinds %0d/%0d/%0d", PORT,
             frames_sent, records_checked, stored_checked, ptp_seen, kinds_seen[0], kinds_seen[1],
             kinds_seen[2]);
    for (int reason = 1; reason <= 9; reason++)
    if (drops_seen[reason] == 0 && reason != int'(DropNoDest) && reason != int'(DropFrer))
      fail($sformatf("drop reason %0d never seen", reason));
    if (stored_checked < 500 || ptp_seen < 50) fail("too few frames checked");
    done = 1;
  end

endmodule

module tb_ingress;
  import mts_pkg::*;

  localparam int unsigned WatchdogCycles = 3_000_000;

  logic clk = 1'b0;
  always #1 clk = !clk;

  logic bus_done;
  logic payload_done;
  int   bus_errors;
  int   payload_errors;

  ingress_harness #(
      .PORT(3),
      .BUF_LANES(BusBufLanes),
      .CELL_WORDS(BusCellWords),
      .SLOTS(16),
      .LINE_CYCLES(73.0 * 8.0 * 0.5333)
  ) u_bus (
      .clk   (clk),
      .done  (bus_done),
      .errors(bus_errors)
  );

  ingress_harness #(
      .PORT(1),
      .BUF_LANES(PayloadBufLanes),
      .CELL_WORDS(PayloadCellWords),
      .SLOTS(8),
      .LINE_CYCLES(80.0 * 0.8 * 0.5333)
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
