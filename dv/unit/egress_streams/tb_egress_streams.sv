// Egress of one bus port with both transmit streams: class streams, commit order, hold, a change
// of a class's stream, flush and transmit reset with both readers busy
module tb_egress_streams #(
    // 0 runs the whole sequence, and every other value one case of its own
    parameter int unsigned CASE = 0
);
  import mts_pkg::*;

  localparam int unsigned Lanes = BusBufLanes;
  localparam int unsigned CellWords = BusCellWords;
  localparam int unsigned BufW = 64 * Lanes;
  localparam int unsigned AddrW = CellW + $clog2(CellWords);
  localparam int unsigned CellBytes = 8 * Lanes * CellWords;
  localparam int unsigned Port = 3;
  localparam int unsigned Slots = 16;
  localparam int unsigned MaxFrames = 512;
  localparam logic [63:0] Never = '1;

  logic clk = 1'b0;
  always #1 clk = !clk;

  // DUT ports
  logic rst_n;
  logic head_valid[NumTc];
  descriptor_t head_desc[NumTc];
  logic deq_valid;
  logic [TcW-1:0] deq_tc;
  logic fi_req, fi_ack, fi_valid;
  logic [CellW-1:0] fi_head;
  frame_info_t fi_data;
  logic lk_req, lk_ack, lk_valid;
  logic [CellW-1:0] lk_cell, lk_next;
  logic rel_valid, rel_ready;
  logic [CellW-1:0] rel_head;
  logic br_req, br_ack, br_valid, br_bad;
  logic [AddrW-1:0] br_addr;
  logic [ BufW-1:0] br_data;
  logic tx_valid, tx_ready, pre_tx_valid, pre_tx_ready, tx_link_up;
  tx_word_t tx_word, pre_tx_word;
  logic [NumStreamsPerPort-1:0] tx_frame_end;
  logic [NumTc-1:0] class_preempt;
  logic preempt_hold;
  logic [TimeNsW-1:0] next_hold_ns;
  mts_mac_pkg::mm_status_t mm_status;
  logic gate_open[NumTc];
  logic [TimeNsW-1:0] close_ns[NumTc];
  logic [TimeNsW-1:0] now_ns;
  logic tx_info_valid, pre_tx_info_valid;
  tx_ptp_info_t tx_info, pre_tx_info;
  logic evt_tx_frame, evt_drop_link_down, evt_drop_flush, evt_uncorrectable;
  logic core_ready, flush_active, idle;

  mts_egress #(
      .PORT         (Port),
      .BYTE_TIME_Q16(ByteTimeGmiiQ16),
      .BUF_LANES    (Lanes),
      .CELL_WORDS   (CellWords)
  ) dut (
      .clk                (clk),
      .rst_n              (rst_n),
      .head_valid         (head_valid),
      .head_desc          (head_desc),
      .deq_valid          (deq_valid),
      .deq_tc             (deq_tc),
      .fi_req             (fi_req),
      .fi_head            (fi_head),
      .fi_ack             (fi_ack),
      .fi_valid           (fi_valid),
      .fi_data            (fi_data),
      .lk_req             (lk_req),
      .lk_cell            (lk_cell),
      .lk_ack             (lk_ack),
      .lk_valid           (lk_valid),
      .lk_next            (lk_next),
      .rel_valid          (rel_valid),
      .rel_ready          (rel_ready),
      .rel_head           (rel_head),
      .br_req             (br_req),
      .br_addr            (br_addr),
      .br_ack             (br_ack),
      .br_valid           (br_valid),
      .br_data            (br_data),
      .br_bad             (br_bad),
      .tx_valid           (tx_valid),
      .tx_ready           (tx_ready),
      .tx_word            (tx_word),
      .pre_tx_valid       (pre_tx_valid),
      .pre_tx_ready       (pre_tx_ready),
      .pre_tx_word        (pre_tx_word),
      .tx_link_up         (tx_link_up),
      .tx_frame_end       (tx_frame_end),
      .class_preempt      (class_preempt),
      .preempt_hold       (preempt_hold),
      .next_hold_ns       (next_hold_ns),
      .mm_cfg             ('0),
      .mm_status          (mm_status),
      .gate_open          (gate_open),
      .close_ns           (close_ns),
      .now_ns             (now_ns),
      .cfg_increment      (64'h1_E041_8937),
      .cfg_guard_ns       (16'd100),
      .cfg_path_latency_ns(16'd512),
      .tx_info_valid      (tx_info_valid),
      .tx_info            (tx_info),
      .pre_tx_info_valid  (pre_tx_info_valid),
      .pre_tx_info        (pre_tx_info),
      .evt_tx_frame       (evt_tx_frame),
      .evt_drop_link_down (evt_drop_link_down),
      .evt_drop_flush     (evt_drop_flush),
      .evt_uncorrectable  (evt_uncorrectable),
      .core_ready         (core_ready),
      .flush_active       (flush_active),
      .idle               (idle)
  );

  logic [TimeNsW-1:0] hold_time;
  mts_mac_pkg::mm_status_t merge_status;

  assign next_hold_ns = hold_time;
  assign mm_status = merge_status;

  // Frames
  int f_length[MaxFrames];
  int f_head[MaxFrames];
  int f_cells[MaxFrames];
  int next_cell;
  int f_tc[MaxFrames];
  frame_info_t f_info[MaxFrames];
  bit f_released[MaxFrames];
  int frame_count;
  int queue[NumTc][$];

  int errors;
  int cycle;

  task automatic fail(input string text);
    errors++;
    $error("cycle %0d: %s", cycle, text);
    if (errors > 10) $fatal(1, "too many errors");
  endtask

  function automatic int head_cell(input int frame);
    return f_head[frame];
  endfunction

  // Cells are handed out in a ring, so a frame's chain is its head cell and those after it
  function automatic int frame_of_cell(input int cell_index);
    for (int frame = frame_count - 1; frame >= 0; frame--)
    if (cell_index >= f_head[frame] && cell_index < f_head[frame] + f_cells[frame]) return frame;
    return -1;
  endfunction

  function automatic logic [BufW-1:0] word_data(input int frame, input int word);
    return {16'(frame), 16'(word), 32'hA5A5_0000 | 32'(frame * 7 + word)};
  endfunction

  function automatic int make_frame(input int length);
    int frame;
    frame = frame_count++;
    if (frame >= int'(MaxFrames)) $fatal(1, "out of frame records");
    f_length[frame] = length;
    f_cells[frame]  = (length + int'(CellBytes) - 1) / int'(CellBytes);
    if (next_cell + f_cells[frame] > int'(NumCells)) next_cell = 0;
    f_head[frame] = next_cell;
    next_cell += f_cells[frame];
    f_info[frame] = '0;
    f_info[frame].length = LenW'(length);
    f_info[frame].ptp_kind = frame % 3 == 0 ? PtpL2 : PtpNone;
    f_info[frame].ptp_msg_type = 4'(frame);
    f_info[frame].ptp_seq_id = 16'(frame);
    f_info[frame].res_stamp = ResStampW'(frame * 1000);
    f_released[frame] = 1'b0;
    return frame;
  endfunction

  function automatic void update_heads();
    for (int tc = 0; tc < int'(NumTc); tc++) begin
      head_valid[tc] = queue[tc].size() != 0;
      head_desc[tc]  = '0;
      if (queue[tc].size() != 0) begin
        head_desc[tc].head = CellW'(head_cell(queue[tc][0]));
        head_desc[tc].length = LenW'(f_length[queue[tc][0]]);
        head_desc[tc].rtag_action = RtagKeep;
      end
    end
  endfunction

  task automatic enqueue(input int frame, input int tc);
    f_tc[frame] = tc;
    queue[tc].push_back(frame);
    update_heads();
  endtask

  // Stubs of the cell manager and the buffer: four-cycle answers and the port's read slot
  int slot;
  logic [3:0] fi_pipe, lk_pipe, br_pipe;
  int fi_cell[4], lk_from[4], br_at[4];

  assign fi_ack = fi_req;
  assign lk_ack = lk_req;
  assign rel_ready = rel_valid;
  assign br_ack = br_req && slot == int'(2 * Port + 1);
  assign fi_valid = fi_pipe[3];
  assign lk_valid = lk_pipe[3];
  assign br_valid = br_pipe[3];
  assign br_bad = 1'b0;

  always_comb begin
    automatic int frame = frame_of_cell(fi_cell[3]);
    fi_data = frame >= 0 ? f_info[frame] : '0;
    lk_next = CellW'(lk_from[3] + 1);
    frame = frame_of_cell(br_at[3] >> $clog2(CellWords));
    br_data = frame >= 0 ? word_data(
      frame,
      ((br_at[3] >> $clog2(
          CellWords
      )) - head_cell(
        frame)) * CellWords + (br_at[3] % CellWords)
    ) : '0;
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      slot <= 0;
      fi_pipe <= '0;
      lk_pipe <= '0;
      br_pipe <= '0;
    end else begin
      slot <= (slot + 1) % Slots;
      fi_pipe <= {fi_pipe[2:0], fi_req && fi_ack};
      lk_pipe <= {lk_pipe[2:0], lk_req && lk_ack};
      br_pipe <= {br_pipe[2:0], br_req && br_ack};
      fi_cell[0] <= int'(fi_head);
      lk_from[0] <= int'(lk_cell);
      br_at[0] <= int'(br_addr);
      for (int stage = 1; stage < 4; stage++) begin
        fi_cell[stage] <= fi_cell[stage-1];
        lk_from[stage] <= lk_from[stage-1];
        br_at[stage]   <= br_at[stage-1];
      end
    end
  end

  // Commits: the stream of a copy is its class's setting at the commit, and every copy sent
  // gets the next number of the port-wide commit order
  int expect_stream[NumStreamsPerPort][$];
  int expect_seq[NumStreamsPerPort][$];
  int commit_count;
  int commits_of_class[NumTc];
  int taken_order[$];
  bit check_hold;
  int refill[NumTc];

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (rst_n && deq_valid) begin
      automatic int frame = queue[deq_tc].size() != 0 ? queue[deq_tc][0] : -1;
      automatic int stream = int'(class_preempt[deq_tc]);
      if (frame < 0) fail($sformatf("dequeue of empty class %0d", deq_tc));
      else begin
        void'(queue[deq_tc].pop_front());
        commits_of_class[deq_tc]++;
        taken_order.push_back(int'(deq_tc));
        if (check_hold && preempt_hold && class_preempt[deq_tc])
          fail($sformatf("preemptible class %0d committed during a hold", deq_tc));
        if (tx_link_up) begin
          expect_stream[stream].push_back(frame);
          expect_seq[stream].push_back(commit_count % 16);
          commit_count++;
        end
        refill[deq_tc] = 3;
      end
    end
    for (int tc = 0; tc < int'(NumTc); tc++) if (refill[tc] != 0) refill[tc]--;
    update_heads();
    for (int tc = 0; tc < int'(NumTc); tc++) if (refill[tc] != 0) head_valid[tc] = 1'b0;
  end

  // Sinks of both streams, and the ends of frames on the line after a delay
  bit ready_random;
  bit hold_ends;
  int sink_frame[NumStreamsPerPort];
  int sink_word[NumStreamsPerPort];
  int sent[NumStreamsPerPort];
  int cut[NumStreamsPerPort];
  int end_due[NumStreamsPerPort][$];
  int ends_held[NumStreamsPerPort];
  logic [NumStreamsPerPort-1:0] end_pulse;
  // A held preemptible end that goes out in the cycle in which the egress counts a flushed copy
  bit end_meets_flush;
  int flush_events;
  int link_events;
  int tx_events;

  always @(negedge clk) begin
    tx_ready = tx_link_up && (!ready_random || $urandom_range(99, 0) < 60);
    pre_tx_ready = tx_link_up && (!ready_random || $urandom_range(99, 0) < 60);
  end

  task automatic sink(input int stream, input logic valid, input logic ready, input tx_word_t word);
    if (!(valid && ready)) return;
    if (word.meta) begin
      automatic tx_meta_t meta = word.data;
      if (sink_frame[stream] >= 0) fail($sformatf("stream %0d metadata inside a frame", stream));
      if (expect_stream[stream].size() == 0) begin
        fail($sformatf("stream %0d frame with no commit to it", stream));
        return;
      end
      sink_frame[stream] = expect_stream[stream].pop_front();
      sink_word[stream]  = 0;
      if (meta.length != LenW'(f_length[sink_frame[stream]]))
        fail($sformatf("stream %0d frame %0d length %0d", stream, sink_frame[stream], meta.length));
      if (int'(meta.commit_seq) != expect_seq[stream].pop_front())
        fail($sformatf(
             "stream %0d frame %0d commit_seq %0d out of commit order",
             stream,
             sink_frame[stream],
             meta.commit_seq
             ));
    end else begin
      automatic int frame = sink_frame[stream];
      if (frame < 0) begin
        fail($sformatf("stream %0d data word outside a frame", stream));
        return;
      end
      if (word.cut) begin
        cut[stream]++;
        sink_frame[stream] = -1;
        end_due[stream].push_back(cycle + 20);
        return;
      end
      if (word.data != word_data(frame, sink_word[stream]))
        fail($sformatf("stream %0d frame %0d word %0d wrong", stream, frame, sink_word[stream]));
      sink_word[stream]++;
      if (word.last) begin
        if (sink_word[stream] != (f_length[frame] + 7) / 8)
          fail($sformatf(
               "stream %0d frame %0d ended after %0d words", stream, frame, sink_word[stream]));
        sent[stream]++;
        sink_frame[stream] = -1;
        end_due[stream].push_back(cycle + 20);
      end
    end
  endtask

  assign tx_frame_end = end_pulse | {end_meets_flush && evt_drop_flush, 1'b0};

  always @(posedge clk) begin
    end_pulse <= '0;
    // Cleared after the edge, so the egress still samples the pulse that it drives
    if (end_meets_flush && evt_drop_flush) begin
      end_meets_flush <= 1'b0;
      ends_held[1]--;
    end
    if (!rst_n || !tx_link_up) begin
      for (int stream = 0; stream < int'(NumStreamsPerPort); stream++) begin
        sink_frame[stream] = -1;
        end_due[stream].delete();
        ends_held[stream] = 0;
      end
    end else begin
      sink(0, tx_valid, tx_ready, tx_word);
      sink(1, pre_tx_valid, pre_tx_ready, pre_tx_word);
      for (int stream = 0; stream < int'(NumStreamsPerPort); stream++) begin
        if (end_due[stream].size() != 0 && end_due[stream][0] <= cycle) begin
          void'(end_due[stream].pop_front());
          if (hold_ends) ends_held[stream]++;
          else end_pulse[stream] <= 1'b1;
        end else if (!hold_ends && ends_held[stream] != 0) begin
          ends_held[stream]--;
          end_pulse[stream] <= 1'b1;
        end
      end
    end
    if (rst_n) begin
      if (evt_drop_flush) flush_events++;
      if (evt_drop_link_down) link_events++;
      if (evt_tx_frame) tx_events++;
      if (rel_valid && rel_ready) begin
        automatic int frame = frame_of_cell(int'(rel_head));
        if (frame < 0 || f_released[frame]) fail($sformatf("release of cell %0d", rel_head));
        else f_released[frame] = 1'b1;
      end
    end
  end

  // Time base: 1.876 ns a cycle in whole ns is enough for gates that never close
  always @(posedge clk) now_ns <= now_ns + 64'd2;

  task automatic cycles(input int count);
    repeat (count) @(negedge clk);
  endtask

  function automatic bit queues_empty();
    for (int tc = 0; tc < int'(NumTc); tc++) if (queue[tc].size() != 0) return 1'b0;
    return 1'b1;
  endfunction

  task automatic drain(input string what);
    int waited = 0;
    while (!(queues_empty() && idle && end_due[0].size() == 0 && end_due[1].size() == 0) &&
           waited < 100000) begin
      cycles(1);
      waited++;
    end
    if (waited >= 100000) fail($sformatf("%s: did not drain", what));
    cycles(30);
    for (int stream = 0; stream < int'(NumStreamsPerPort); stream++)
      if (expect_stream[stream].size() != 0)
        fail($sformatf(
             "%s: stream %0d has %0d copies never written",
             what,
             stream,
             expect_stream[stream].size()
             ));
  endtask

  task automatic reset_all();
    rst_n = 1'b0;
    core_ready = 1'b0;
    flush_active = 1'b0;
    tx_link_up = 1'b1;
    preempt_hold = 1'b0;
    class_preempt = '0;
    hold_ends = 1'b0;
    end_meets_flush = 1'b0;
    hold_time = Never;
    merge_status = '0;
    ready_random = 1'b0;
    check_hold = 1'b1;
    commit_count = 0;
    now_ns = 64'd1000;
    for (int tc = 0; tc < int'(NumTc); tc++) begin
      gate_open[tc] = 1'b1;
      close_ns[tc]  = Never;
      queue[tc].delete();
      refill[tc] = 0;
      commits_of_class[tc] = 0;
    end
    for (int stream = 0; stream < int'(NumStreamsPerPort); stream++) begin
      expect_stream[stream].delete();
      expect_seq[stream].delete();
    end
    update_heads();
    cycles(4);
    rst_n = 1'b1;
    cycles(2);
    core_ready = 1'b1;
    cycles(20);
  endtask

  // Mixed traffic: classes 1, 2 and 5 preemptible; every frame in its stream, in commit order
  task automatic mixed_traffic();
    class_preempt = 8'b0010_0110;
    ready_random  = 1'b1;
    for (int round = 0; round < 60; round++) begin
      automatic int tc = $urandom_range(7, 0);
      enqueue(make_frame($urandom_range(200, 64)), tc);
      if ($urandom_range(3, 0) == 0) cycles($urandom_range(300, 1));
    end
    drain("mixed traffic");
    if (sent[0] == 0 || sent[1] == 0) fail("mixed traffic left a stream unused");
    if (commit_count <= 16) fail("mixed traffic did not wrap the commit order");
  endtask

  // Hold: no preemptible class is selected while it is set, express ones are
  task automatic hold_case();
    int taken_before;
    class_preempt = 8'b0000_0100;
    preempt_hold  = 1'b1;
    cycles(4);
    taken_before = commits_of_class[2];
    for (int index = 0; index < 4; index++) begin
      enqueue(make_frame(100), 2);
      enqueue(make_frame(100), 6);
    end
    cycles(8000);
    if (commits_of_class[2] != taken_before) fail("class 2 committed during the hold");
    if (queue[6].size() != 0) fail("express class 6 held back by the hold");
    preempt_hold = 1'b0;
    drain("hold release");
    if (commits_of_class[2] != taken_before + 4) fail("class 2 not sent after the hold");
  endtask

  // A class moves to the express stream only once its preemptible frames have ended
  task automatic change_case();
    int held_frames;
    class_preempt = 8'b0000_0100;
    hold_ends = 1'b1;
    for (int index = 0; index < 3; index++) enqueue(make_frame(180), 2);
    while (queue[2].size() != 0 || !idle) cycles(1);
    cycles(40);
    held_frames = ends_held[1];
    if (held_frames != 3) fail($sformatf("%0d preemptible frames held on the line", held_frames));
    class_preempt = 8'b0000_0000;
    enqueue(make_frame(90), 2);
    cycles(2000);
    if (queue[2].size() != 1)
      fail("class 2 moved to the express stream taken_before its frames ended");
    hold_ends = 1'b0;
    drain("status change");
    if (queue[2].size() != 0) fail("class 2 never moved to the express stream");
  endtask

  // Flush while both readers read long copies: both cut, nothing released for them
  task automatic flush_case();
    int express_frame;
    int pre_frame;
    int flush_before;
    class_preempt = 8'b0000_0010;
    ready_random = 1'b0;
    flush_before = flush_events;
    pre_frame = make_frame(1500);
    express_frame = make_frame(1500);
    enqueue(pre_frame, 1);
    enqueue(express_frame, 7);
    while (!(dut.gen_reader[0].u_reader.started && dut.gen_reader[1].u_reader.started)) cycles(1);
    cycles(50);
    flush_active = 1'b1;
    while (!idle) cycles(1);
    cycles(20);
    if (!idle || rel_valid) fail("egress not idle in the flush");
    flush_active = 1'b0;
    if (flush_events - flush_before != 2)
      fail($sformatf("%0d copies counted as flushed", flush_events - flush_before));
    if (f_released[pre_frame] || f_released[express_frame]) fail("flushed copy released");
    if (cut[0] != 1 || cut[1] != 1) fail($sformatf("cut words %0d and %0d", cut[0], cut[1]));
    expect_stream[0].delete();
    expect_stream[1].delete();
    expect_seq[0].delete();
    expect_seq[1].delete();
  endtask

  // Transmit reset while both readers are busy: both discard, and queued copies are discarded
  task automatic link_case();
    int link_before;
    class_preempt = 8'b0000_1000;
    link_before   = link_events;
    enqueue(make_frame(1500), 3);
    enqueue(make_frame(1500), 4);
    enqueue(make_frame(300), 3);
    enqueue(make_frame(300), 4);
    while (!(dut.gen_reader[0].u_reader.active && dut.gen_reader[1].u_reader.active)) cycles(1);
    cycles(100);
    tx_link_up = 1'b0;
    while (!queues_empty() || !idle) cycles(1);
    cycles(20);
    if (link_events - link_before != 4)
      fail($sformatf("%0d copies discarded for the link", link_events - link_before));
    expect_stream[0].delete();
    expect_stream[1].delete();
    expect_seq[0].delete();
    expect_seq[1].delete();
    // The commit order counts from 0 again after a transmit reset
    commit_count = 0;
    tx_link_up = 1'b1;
    cycles(10);
    enqueue(make_frame(64), 3);
    enqueue(make_frame(64), 4);
    drain("after the transmit reset");
  endtask

  // Transmit reset while a copy of each stream has been written whole but not yet ended on the
  // line: both count as discards and neither as sent. A copy ended before the reset counts as sent.
  task automatic link_lost_on_line_case();
    int link_before;
    int tx_before;
    class_preempt = 8'b0000_0100;
    ready_random = 1'b0;
    enqueue(make_frame(120), 5);
    drain("copy before the held ends");
    link_before = link_events;
    tx_before = tx_events;
    hold_ends = 1'b1;
    enqueue(make_frame(200), 2);
    enqueue(make_frame(150), 5);
    while (queue[2].size() != 0 || queue[5].size() != 0 || !idle) cycles(1);
    cycles(40);
    if (ends_held[0] != 1 || ends_held[1] != 1)
      fail($sformatf("%0d and %0d ends held on the line", ends_held[0], ends_held[1]));
    if (tx_events != tx_before)
      fail($sformatf("%0d copies counted as sent before they ended", tx_events - tx_before));
    tx_link_up = 1'b0;
    cycles(20);
    if (link_events - link_before != 2)
      fail($sformatf("%0d copies on the line counted as discards, not 2", link_events - link_before));
    if (tx_events != tx_before)
      fail($sformatf("%0d copies lost on the line counted as sent", tx_events - tx_before));
    hold_ends = 1'b0;
    commit_count = 0;
    tx_link_up = 1'b1;
    cycles(10);
    tx_before = tx_events;
    enqueue(make_frame(64), 5);
    enqueue(make_frame(64), 2);
    drain("after the reset on the line");
    if (tx_events - tx_before != 2)
      fail($sformatf("%0d copies sent after the reset counted, not 2", tx_events - tx_before));
  endtask

  task automatic wait_taken(input int tc, input string what);
    int waited = 0;
    while (queue[tc].size() != 0 && waited < 20000) begin
      cycles(1);
      waited++;
    end
    if (waited >= 20000) fail($sformatf("%s: class %0d never taken", what, tc));
  endtask

  // Flush of a copy committed to the preemptible stream before its metadata word, all cycles
  task automatic flush_fresh_copy(input int tc);
    enqueue(make_frame(1500), tc);
    wait_taken(tc, "fresh copy");
    flush_active = 1'b1;
    cycles(2);
    while (!idle) cycles(1);
    cycles(4);
    flush_active = 1'b0;
    // The dropped copy takes no place in the commit order
    if (expect_stream[1].size() != 1) fail("fresh copy not committed alone");
    commit_count -= expect_stream[1].size();
    expect_stream[1].delete();
    expect_seq[1].delete();
    cycles(4);
  endtask

  // The end of the last preemptible frame on the line comes in the cycle in which a flush drops
  // a later preemptible copy before its metadata word. Both leave the stream, so nothing of the
  // preemptible stream is left, and a class moved from it to the express stream moves at once.
  task automatic end_meets_drop_case();
    int taken;
    class_preempt = 8'b0000_0110;
    hold_ends = 1'b1;
    enqueue(make_frame(200), 1);
    wait_taken(1, "first frame");
    while (!idle || end_due[1].size() != 0) cycles(1);
    if (ends_held[1] != 1) fail($sformatf("%0d preemptible ends held", ends_held[1]));
    end_meets_flush = 1'b1;
    flush_fresh_copy(1);
    if (end_meets_flush || ends_held[1] != 0) fail("held end did not meet the flushed copy");
    hold_ends = 1'b0;
    cycles(100);
    class_preempt = 8'b0000_0010;
    taken = commits_of_class[2];
    enqueue(make_frame(90), 2);
    cycles(3000);
    if (commits_of_class[2] != taken)
      $display("class 2 moved to the express stream and was sent");
    else fail("class 2 still waits for its old stream with no preemptible frame left");
    drain("end and drop in one cycle");
  endtask

  // A class waits for the frames of its old stream at the change, here one preemptible frame on
  // the line. A preemptible copy of another class, committed after the change and dropped by a
  // flush before its metadata word, must not stand in for that frame's end.
  task automatic later_drop_case();
    int taken;
    class_preempt = 8'b0000_0110;
    hold_ends = 1'b1;
    enqueue(make_frame(200), 2);
    wait_taken(2, "old stream frame");
    while (!idle || end_due[1].size() != 0) cycles(1);
    if (ends_held[1] != 1) fail($sformatf("%0d preemptible ends held", ends_held[1]));
    class_preempt = 8'b0000_0010;
    cycles(5);
    flush_fresh_copy(1);
    taken = commits_of_class[2];
    enqueue(make_frame(90), 2);
    cycles(3000);
    if (commits_of_class[2] != taken)
      fail("class 2 moved to the express stream before its preemptible frame ended");
    hold_ends = 1'b0;
    drain("later drop");
    if (commits_of_class[2] != taken + 1) fail("class 2 never moved to the express stream");
  endtask

  // While preemption is active, a preemptible frame must end, with the guard, before the next
  // hold time. A short one fits ahead of it and a long one does not.
  task automatic hold_time_fit_case();
    longint unsigned floor_ns;
    longint unsigned guard;
    longint unsigned short_end;
    longint unsigned long_end;
    int taken;
    floor_ns = 512;
    guard = 100;
    class_preempt = 8'b0000_1100;
    merge_status.active = 1'b1;
    hold_time = now_ns + 64'd6000;
    // Wire times at 8 ns a byte, with the backlog at its floor for the first frame
    short_end = now_ns + floor_ns + (64 + 20) * 8 + guard;
    if (short_end > hold_time) fail("short frame should fit");
    enqueue(make_frame(64), 3);
    cycles(200);
    if (queue[3].size() != 0) fail("short preemptible frame ahead of the hold time not taken");
    taken = commits_of_class[2];
    long_end = now_ns + floor_ns + (1500 + 20) * 8 + guard;
    if (long_end <= hold_time) fail("long frame should not fit");
    enqueue(make_frame(1500), 2);
    cycles(1000);
    if (commits_of_class[2] != taken)
      fail($sformatf(
           "1,500-byte preemptible frame committed to end near %0d ns past a hold at %0d ns",
           long_end,
           hold_time
           ));
    hold_time = Never;
    merge_status = '0;
    drain("hold time fit");
  endtask

  // A class that moves to the preemptible stream is checked against the next hold time from its
  // first choice there. Its 1,500-byte frame waits while the class's last express frame is on the
  // line, and must not be committed across the hold time in the cycle in which the class moves.
  task automatic change_fit_case();
    longint unsigned long_end;
    int taken;
    class_preempt = 8'b0000_0000;
    hold_ends = 1'b1;
    enqueue(make_frame(200), 2);
    wait_taken(2, "express frame");
    while (!idle || end_due[0].size() != 0) cycles(1);
    if (ends_held[0] != 1) fail($sformatf("%0d express ends held", ends_held[0]));
    hold_time = now_ns + 64'd8000;
    class_preempt = 8'b0000_0100;
    enqueue(make_frame(1500), 2);
    cycles(100);
    if (queue[2].size() != 1) fail("class 2 changed stream before its express frame ended");
    // T_P is the floor of 512 ns plus 511 ns, and the wire time 8 ns a byte
    long_end = now_ns + 512 + 511 + (1500 + 20) * 8 + 100;
    if (long_end <= hold_time) fail("long frame should not fit");
    taken = commits_of_class[2];
    hold_ends = 1'b0;
    cycles(1000);
    if (commits_of_class[2] != taken)
      fail($sformatf(
           "1,500-byte frame committed as its class moved, to end near %0d ns past a hold at %0d",
           long_end,
           hold_time
           ));
    hold_time = Never;
    drain("change fit");
    if (commits_of_class[2] != taken + 1) fail("class 2 never sent in its new stream");
  endtask

  // The same change the other way: class 2 moves from the preemptible to the express stream with
  // a frame at its head. The frame fits under either rule, and the selection's own check flags a
  // copy committed on a fit worked out under the old stream.
  task automatic change_back_case();
    int taken;
    class_preempt = 8'b0000_0100;
    hold_ends = 1'b1;
    enqueue(make_frame(200), 2);
    wait_taken(2, "preemptible frame");
    while (!idle || end_due[1].size() != 0) cycles(1);
    if (ends_held[1] != 1) fail($sformatf("%0d preemptible ends held", ends_held[1]));
    class_preempt = 8'b0000_0000;
    enqueue(make_frame(1500), 2);
    cycles(100);
    if (queue[2].size() != 1) fail("class 2 changed stream before its preemptible frame ended");
    taken = commits_of_class[2];
    hold_ends = 1'b0;
    drain("change back");
    if (commits_of_class[2] != taken + 1) fail("class 2 never sent in its new stream");
  endtask

  // While the transmit domain is in reset, head copies are discarded highest class first, one at
  // a time, whatever the stream of their class
  task automatic link_down_order_case();
    int expected[$];
    class_preempt = 8'b1000_0000;
    for (int tc = 0; tc < int'(NumTc); tc++) gate_open[tc] = 1'b0;
    cycles(10);
    for (int index = 0; index < 2; index++) begin
      enqueue(make_frame(300), 1);
      enqueue(make_frame(300), 7);
    end
    expected = '{7, 7, 1, 1};
    cycles(20);
    taken_order.delete();
    tx_link_up = 1'b0;
    while (!queues_empty() || !idle) cycles(1);
    cycles(20);
    if (taken_order != expected)
      fail($sformatf("classes discarded in the order %p, not %p", taken_order, expected));
    tx_link_up = 1'b1;
    for (int tc = 0; tc < int'(NumTc); tc++) gate_open[tc] = 1'b1;
    cycles(20);
  endtask

  // While the transmit domain is in reset the port has no frame on the line to wait for, so a
  // change of a class's stream leaves the discard order alone. Class 7 moves to the preemptible
  // stream in the cycle in which its heads and those of class 1 appear, and class 7 still goes
  // first.
  task automatic link_down_flip_case();
    int expected[$];
    for (int tc = 0; tc < int'(NumTc); tc++) gate_open[tc] = 1'b0;
    tx_link_up = 1'b0;
    cycles(40);
    if (!idle) fail("egress not idle before the flip");
    taken_order.delete();
    class_preempt = 8'b1000_0000;
    for (int index = 0; index < 2; index++) begin
      enqueue(make_frame(300), 1);
      enqueue(make_frame(300), 7);
    end
    expected = '{7, 7, 1, 1};
    cycles(2);
    while (!queues_empty() || !idle) cycles(1);
    cycles(20);
    if (taken_order != expected)
      fail($sformatf("classes discarded in the order %p, not %p", taken_order, expected));
    tx_link_up = 1'b1;
    for (int tc = 0; tc < int'(NumTc); tc++) gate_open[tc] = 1'b1;
    cycles(20);
  endtask

  initial begin
    errors = 0;
    cycle = 0;
    frame_count = 0;
    next_cell = 0;
    flush_events = 0;
    link_events = 0;
    tx_events = 0;
    for (int stream = 0; stream < int'(NumStreamsPerPort); stream++) begin
      sent[stream] = 0;
      cut[stream]  = 0;
    end
    reset_all();
    case (CASE)
      1: end_meets_drop_case();
      2: later_drop_case();
      3: hold_time_fit_case();
      4: link_down_order_case();
      5: link_down_flip_case();
      6: change_fit_case();
      7: change_back_case();
      default: begin
        mixed_traffic();
        hold_case();
        change_case();
        flush_case();
        link_case();
        link_lost_on_line_case();
        reset_all();
        mixed_traffic();
      end
    endcase
    $display("streams: %0d express and %0d preemptible frames, %0d commits", sent[0], sent[1],
             commit_count);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

  initial begin
    repeat (2_000_000) @(posedge clk);
    $fatal(1, "watchdog: test did not finish");
  end
endmodule
