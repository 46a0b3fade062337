// Unit testbench of the egress, bus and payload variants side by side
module tb_egress #(
    // Run only the flush of a copy whose last word is staged
    parameter bit FLUSH_LAST = 1'b0
);
  logic clk = 1'b0;
  always #1 clk = !clk;

  logic bus_done;
  logic payload_done;

  egress_bench #(
      .PAYLOAD   (1'b0),
      .FLUSH_LAST(FLUSH_LAST)
  ) u_bus (
      .clk (clk),
      .done(bus_done)
  );

  egress_bench #(
      .PAYLOAD   (1'b1),
      .FLUSH_LAST(FLUSH_LAST)
  ) u_payload (
      .clk (clk),
      .done(payload_done)
  );

  initial begin
    wait (bus_done && payload_done);
    repeat (4) @(posedge clk);
    $display("TEST PASSED");
    $finish;
  end

  // Watchdog
  initial begin
    repeat (3_000_000) @(posedge clk);
    $fatal(1, "watchdog: test did not finish");
  end
endmodule

// One egress with stubs of the queue manager, position manager, buffer and transmit FIFO
module egress_bench #(
    parameter bit PAYLOAD = 1'b0,
    parameter bit FLUSH_LAST = 1'b0
) (
    input  logic clk,
    output logic done
);
  import mts_pkg::*;

  localparam int unsigned Lanes = PAYLOAD ? PayloadBufLanes : BusBufLanes;
  localparam int unsigned CellWords = PAYLOAD ? PayloadCellWords : BusCellWords;
  localparam int unsigned BufW = 64 * Lanes;
  localparam int unsigned CellWordW = $clog2(CellWords);
  localparam int unsigned AddrW = CellW + CellWordW;
  localparam int unsigned CellBytes = 8 * Lanes * CellWords;
  localparam int unsigned Port = PAYLOAD ? 2 : 5;
  localparam int unsigned Slots = PAYLOAD ? 8 : 16;
  localparam logic [31:0] ByteTime = PAYLOAD ? ByteTimeXgmiiQ16 : ByteTimeGmiiQ16;
  localparam int unsigned FloorNs = PAYLOAD ? 256 : 512;
  localparam int unsigned CheckDelay = 7;
  localparam int unsigned MaxFrames = 4096;
  localparam int unsigned FifoDepth = 16;
  localparam logic [63:0] Never = '1;
  localparam string Name = PAYLOAD ? "payload" : "bus";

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
  logic tx_valid, tx_ready, tx_link_up;
  tx_word_t tx_word;
  logic gate_open[NumTc];
  logic [TimeNsW-1:0] close_ns[NumTc];
  logic [TimeNsW-1:0] now_ns;
  logic [63:0] cfg_increment;
  logic [15:0] cfg_guard_ns;
  logic [15:0] cfg_path_latency_ns;
  logic tx_info_valid;
  tx_ptp_info_t tx_info;
  logic evt_tx_frame, evt_drop_link_down, evt_drop_flush, evt_uncorrectable;
  logic core_ready, flush_active, idle;
  logic pre_tx_valid, pre_tx_ready;
  tx_word_t pre_tx_word;
  logic [NumStreamsPerPort-1:0] tx_frame_end;
  logic [NumTc-1:0] class_preempt;
  logic preempt_hold;
  logic [TimeNsW-1:0] next_hold_ns;
  mts_mac_pkg::mm_status_t mm_status;
  logic pre_tx_info_valid;
  tx_ptp_info_t pre_tx_info;

  // Every class express and preemption not active, as after a reset of the register block
  assign class_preempt = '0;
  assign preempt_hold = 1'b0;
  assign next_hold_ns = Never;
  assign mm_status = '0;
  assign tx_frame_end = {1'b0, line_end};
  assign pre_tx_ready = 1'b1;

  mts_egress #(
      .PORT         (Port),
      .BYTE_TIME_Q16(ByteTime),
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
      .cfg_increment      (cfg_increment),
      .cfg_guard_ns       (cfg_guard_ns),
      .cfg_path_latency_ns(cfg_path_latency_ns),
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

  // Frames and their cells
  typedef enum int {
    CopyNone,
    CopyQueued,
    CopySending,
    CopyDone,
    CopyAborted,
    CopyDiscarded
  } copy_state_e;

  int unsigned f_length[MaxFrames];
  rtag_action_e f_action[MaxFrames];
  int f_tc[MaxFrames];
  int f_head[MaxFrames];
  int f_cells[MaxFrames][$];
  byte unsigned f_bytes[MaxFrames][$];
  frame_info_t f_info[MaxFrames];
  bit f_bad[MaxFrames];
  copy_state_e f_state[MaxFrames];
  bit f_released[MaxFrames];
  bit f_flushed[MaxFrames];
  bit f_link_lost[MaxFrames];
  bit f_line_sent[MaxFrames];
  bit f_line_lost[MaxFrames];
  int f_enqueue_cycle[MaxFrames];
  int f_commit_cycle[MaxFrames];
  int f_first_word_cycle[MaxFrames];
  int f_last_word_cycle[MaxFrames];
  int frame_count;

  logic [BufW-1:0] mem[int];
  bit bad_addr[int];
  int link_of[int];
  int head_frame[int];
  int free_pool[$];

  // Queue stub state
  int queue[NumTc][$];
  int refill[NumTc];

  // Counters
  int errors;
  int commits;
  int sent_frames;
  int sent_bad_frames;
  int aborted_frames;
  int evt_tx_count;
  int evt_drop_count;
  int evt_flush_count;
  int evt_bad_count;
  int info_count;
  int meta_words;
  int releases;
  int current;
  int sink_words;
  int info_expect[$];

  task automatic fail(input string text);
    errors++;
    $error("%s: %s", Name, text);
    if (errors > 10) $fatal(1, "%s: too many errors", Name);
  endtask

  // Wire time of a copy in 2^-16 ns, from the specification
  function automatic longint wire_q16(input int unsigned length, input rtag_action_e action);
    int unsigned edited;
    int unsigned bytes;
    edited = action == RtagInsert ? length + 6 : action == RtagStrip ? length - 6 : length;
    if (edited < 64) edited = 64;
    bytes = edited + 20;
    if (PAYLOAD) bytes = (bytes + 7) / 8 * 8;
    return longint'(bytes) * longint'(ByteTime);
  endfunction

  function automatic int buffer_words(input int unsigned length);
    return (length + 8 * Lanes - 1) / (8 * Lanes);
  endfunction

  function automatic int address_of(input int frame, input int word);
    return (f_cells[frame][word/CellWords] << CellWordW) | (word % CellWords);
  endfunction

  // Store a frame in the buffer model; bad_word >= 0 marks that buffer word uncorrectable
  function automatic int make_frame(input int unsigned length, input rtag_action_e action,
                                    input int bad_word);
    int frame;
    int cells;
    frame = frame_count++;
    if (frame >= MaxFrames) $fatal(1, "%s: out of frame records", Name);
    cells = (length + CellBytes - 1) / CellBytes;
    if (free_pool.size() < cells) $fatal(1, "%s: buffer model full", Name);
    f_length[frame] = length;
    f_action[frame] = action;
    f_cells[frame].delete();
    f_bytes[frame].delete();
    for (int position = 0; position < cells; position++)
    f_cells[frame].push_back(free_pool.pop_front());
    for (int position = 0; position + 1 < cells; position++)
    link_of[f_cells[frame][position]] = f_cells[frame][position+1];
    f_head[frame] = f_cells[frame][0];
    head_frame[f_head[frame]] = frame;
    for (int index = 0; index < int'(length); index++) f_bytes[frame].push_back(8'($urandom));
    for (int word = 0; word < buffer_words(length); word++) begin
      logic [BufW-1:0] data;
      data = '0;
      for (int index = 0; index < 8 * int'(Lanes); index++) begin
        int offset;
        offset = word * 8 * Lanes + index;
        if (offset < int'(length)) data[8*index+:8] = f_bytes[frame][offset];
      end
      mem[address_of(frame, word)] = data;
      if (word == bad_word) bad_addr[address_of(frame, word)] = 1'b1;
    end
    f_bad[frame] = bad_word >= 0 && bad_word < buffer_words(length);
    f_info[frame] = '0;
    f_info[frame].length = LenW'(length);
    f_info[frame].tail = CellW'(f_cells[frame][cells-1]);
    f_info[frame].port = PortW'($urandom);
    f_info[frame].ctag = 1'($urandom);
    f_info[frame].rtag_present = action == RtagStrip;
    f_info[frame].seq = SeqW'($urandom);
    f_info[frame].ptp_kind = ptp_kind_e'($urandom_range(0, 2));
    f_info[frame].corr_offset = 6'($urandom);
    f_info[frame].ptp_msg_type = 4'($urandom);
    f_info[frame].ptp_seq_id = 16'($urandom);
    f_info[frame].res_stamp = ResStampW'({$urandom, $urandom});
    f_state[frame] = CopyNone;
    f_released[frame] = 1'b0;
    f_flushed[frame] = 1'b0;
    f_link_lost[frame] = 1'b0;
    f_line_sent[frame] = 1'b0;
    f_line_lost[frame] = 1'b0;
    return frame;
  endfunction

  function automatic void free_frame(input int frame);
    for (int word = 0; word < buffer_words(f_length[frame]); word++)
    bad_addr.delete(address_of(frame, word));
    foreach (f_cells[frame][position]) free_pool.push_back(f_cells[frame][position]);
    head_frame.delete(f_head[frame]);
  endfunction

  // Queue stub: heads follow the queue, and a dequeue leaves a refill gap
  function automatic void update_heads();
    for (int tc = 0; tc < int'(NumTc); tc++) begin
      head_valid[tc] = queue[tc].size() != 0 && refill[tc] == 0;
      if (queue[tc].size() != 0) begin
        head_desc[tc].head = CellW'(f_head[queue[tc][0]]);
        head_desc[tc].length = LenW'(f_length[queue[tc][0]]);
        head_desc[tc].rtag_action = f_action[queue[tc][0]];
      end
    end
  endfunction

  task automatic enqueue(input int frame, input int tc);
    f_tc[frame] = tc;
    f_state[frame] = CopyQueued;
    f_enqueue_cycle[frame] = cycle;
    queue[tc].push_back(frame);
    update_heads();
  endtask

  // Requests answered on random cycles
  logic fi_grant, lk_grant, rel_grant, ready_draw;
  int grant_percent;
  int ready_percent;

  assign fi_ack = fi_req && fi_grant;
  assign lk_ack = lk_req && lk_grant;
  assign rel_ready = rel_valid && rel_grant;

  always @(negedge clk) begin
    fi_grant   <= $urandom_range(99, 0) < grant_percent;
    lk_grant   <= $urandom_range(99, 0) < grant_percent;
    rel_grant  <= $urandom_range(99, 0) < grant_percent;
    ready_draw <= $urandom_range(99, 0) < ready_percent;
  end

  // Buffer read slot and the four-cycle answers
  int slot;
  logic [3:0] fi_pipe;
  logic [3:0] lk_pipe;
  logic [3:0] br_pipe;
  int fi_pipe_cell[4];
  int lk_pipe_cell[4];
  int br_pipe_addr[4];

  assign br_ack   = br_req && slot == int'(2 * Port + 1) && rst_n;
  assign fi_valid = fi_pipe[3];
  assign lk_valid = lk_pipe[3];
  assign br_valid = br_pipe[3];

  always_comb begin
    fi_data = '0;
    lk_next = '0;
    br_data = '0;
    br_bad  = 1'b0;
    if (fi_pipe[3] && head_frame.exists(fi_pipe_cell[3]))
      fi_data = f_info[head_frame[fi_pipe_cell[3]]];
    if (lk_pipe[3] && link_of.exists(lk_pipe_cell[3])) lk_next = CellW'(link_of[lk_pipe_cell[3]]);
    if (br_pipe[3] && mem.exists(br_pipe_addr[3])) br_data = mem[br_pipe_addr[3]];
    if (br_pipe[3]) br_bad = bad_addr.exists(br_pipe_addr[3]);
  end

  // Transmit FIFO sink drained at line rate
  int fifo_level;
  longint drain_credit;
  bit unlimited_fifo;
  assign tx_ready = tx_link_up && (fifo_level < int'(FifoDepth) || unlimited_fifo) && ready_draw;

  // Time base
  logic [95:0] now_full;
  logic step_request;
  logic [63:0] step_to;
  assign now_ns = now_full[95:32];

  // Reference backlog in 2^-32 ns and the inputs of recent cycles
  longint ref_backlog;
  int cycle;
  int since_reset;
  longint h_now[16];
  longint h_backlog[16];
  logic [63:0] h_close[16][NumTc];
  bit h_open[16][NumTc];
  bit h_valid[16][NumTc];
  longint h_wire[16][NumTc];
  bit h_link[16];

  function automatic longint floor_q32();
    return longint'(cfg_path_latency_ns) <<< 32;
  endfunction

  // Margin of the fit check in 2^-32 ns, saturated far from the close
  function automatic longint fit_margin(input int slot_index, input int tc);
    longint slack;
    if (h_close[slot_index][tc] == Never) return 64'sh7fff_ffff_ffff_ffff;
    if (h_close[slot_index][tc] < 64'(h_now[slot_index])) return -(64'sd1 <<< 40);
    slack = longint'(h_close[slot_index][tc] - 64'(h_now[slot_index]));
    if (slack > (64'sd1 <<< 24)) return 64'sh7fff_ffff_ffff_ffff;
    return (slack <<< 32) - h_backlog[slot_index] - (h_wire[slot_index][tc] <<< 16) -
        (longint'(cfg_guard_ns) <<< 32);
  endfunction

  always @(posedge clk) begin
    automatic int now_slot = cycle % 16;
    automatic int check_slot = (cycle - int'(CheckDelay)) % 16;
    automatic int choice_slot = (cycle - 1) % 16;

    // Record this cycle
    h_now[now_slot] <= longint'(now_ns);
    h_backlog[now_slot] <= ref_backlog;
    h_link[now_slot] <= tx_link_up;
    for (int tc = 0; tc < int'(NumTc); tc++) begin
      h_close[now_slot][tc] <= close_ns[tc];
      h_open[now_slot][tc]  <= gate_open[tc];
      h_valid[now_slot][tc] <= head_valid[tc];
      h_wire[now_slot][tc]  <= wire_q16(head_desc[tc].length, head_desc[tc].rtag_action);
    end
    cycle <= cycle + 1;

    if (!rst_n) begin
      since_reset <= 0;
      ref_backlog <= 0;
    end else begin
      since_reset <= since_reset + 1;

      // Reference backlog, in step with the specified rule
      if (deq_valid && h_link[choice_slot]) begin
        ref_backlog <= ref_backlog + (wire_q16(
            head_desc[deq_tc].length, head_desc[deq_tc].rtag_action
        ) <<< 16);
        if (ref_backlog + (wire_q16(
                head_desc[deq_tc].length, head_desc[deq_tc].rtag_action
            ) <<< 16) > (longint'(32'hFFFF_FFFF) <<< 16))
          ref_backlog <= longint'(32'hFFFF_FFFF) <<< 16;
      end else if (ref_backlog - longint'(cfg_increment) < floor_q32()) begin
        ref_backlog <= floor_q32();
      end else begin
        ref_backlog <= ref_backlog - longint'(cfg_increment);
      end

      // Selection checks at every commit
      if (deq_valid) begin
        automatic int frame = queue[deq_tc].size() != 0 ? queue[deq_tc][0] : -1;
        commits++;
        if (!head_valid[deq_tc] || frame < 0)
          fail($sformatf("dequeue of class %0d with no head", deq_tc));
        if (current >= 0 && f_state[current] == CopySending && f_link_lost[current] &&
            f_released[current])
          f_state[current] = CopyDiscarded;
        if (current >= 0 && f_state[current] == CopySending)
          fail("commit before the previous copy left the reader");
        if (since_reset > 16 && frame >= 0) begin
          if (!h_link[choice_slot]) begin
            for (int tc = int'(NumTc) - 1; tc > int'(deq_tc); tc--)
            if (h_valid[choice_slot][tc])
              fail($sformatf("link-down discard took class %0d over %0d", deq_tc, tc));
          end else begin
            if (!h_open[check_slot][deq_tc] || !h_open[choice_slot][deq_tc] || !gate_open[deq_tc])
              fail($sformatf("class %0d committed with its gate closed", deq_tc));
            if (fit_margin(check_slot, deq_tc) < 0)
              fail($sformatf(
                   "class %0d committed %0d ns past its close",
                   deq_tc,
                   -fit_margin(
                       check_slot, deq_tc
                   ) >>> 32
                   ));
            for (int tc = int'(NumTc) - 1; tc > int'(deq_tc); tc--) begin
              if (h_valid[check_slot][tc] && h_valid[choice_slot][tc] && h_open[check_slot][tc] &&
                  h_open[choice_slot][tc] && gate_open[tc] &&
                  fit_margin(
                      check_slot, tc
                  ) > (64'sd1 <<< 30))
                fail($sformatf("class %0d committed while class %0d fit", deq_tc, tc));
            end
          end
        end
        if (frame >= 0) begin
          void'(queue[deq_tc].pop_front());
          refill[deq_tc] = $urandom_range(5, 2);
          f_commit_cycle[frame] = cycle;
          if (h_link[choice_slot]) begin
            f_state[frame] = CopySending;
            current = frame;
            sink_words = 0;
          end else begin
            f_state[frame] = CopyDiscarded;
          end
        end
      end
    end

    for (int tc = 0; tc < int'(NumTc); tc++) if (refill[tc] != 0) refill[tc]--;
    update_heads();

    // Time base
    if (step_request) begin
      now_full <= {step_to, now_full[31:0]};
      step_request <= 1'b0;
    end else begin
      now_full <= now_full + {32'h0, cfg_increment};
    end
  end

  // Cell manager and buffer stubs
  always @(posedge clk) begin
    if (!rst_n) begin
      fi_pipe <= '0;
      lk_pipe <= '0;
      br_pipe <= '0;
      slot <= 0;
    end else begin
      slot <= (slot + 1) % Slots;
      fi_pipe <= {fi_pipe[2:0], fi_ack};
      lk_pipe <= {lk_pipe[2:0], lk_ack};
      br_pipe <= {br_pipe[2:0], br_ack};
      fi_pipe_cell[0] <= int'(fi_head);
      lk_pipe_cell[0] <= int'(lk_cell);
      br_pipe_addr[0] <= int'(br_addr);
      for (int stage = 1; stage < 4; stage++) begin
        fi_pipe_cell[stage] <= fi_pipe_cell[stage-1];
        lk_pipe_cell[stage] <= lk_pipe_cell[stage-1];
        br_pipe_addr[stage] <= br_pipe_addr[stage-1];
      end

      // Reads stay within the copy being sent
      if (fi_ack && (current < 0 || int'(fi_head) != f_head[current]))
        fail($sformatf("frame info read of position %0d outside the current copy", fi_head));
      if (lk_ack) begin
        automatic bit found = 1'b0;
        if (current >= 0)
          for (int position = 0; position + 1 < f_cells[current].size(); position++)
          if (f_cells[current][position] == int'(lk_cell)) found = 1'b1;
        if (!found) fail($sformatf("link read of position %0d outside the current chain", lk_cell));
      end
      if (br_ack) begin
        automatic bit found = 1'b0;
        if (current >= 0)
          for (int word = 0; word < buffer_words(f_length[current]); word++)
          if (address_of(current, word) == int'(br_addr)) found = 1'b1;
        if (!found)
          fail($sformatf("buffer read of address 0x%0h outside the current copy", br_addr));
      end

      // Releases, once per copy, never for a copy cut by a flush
      if (rel_valid && rel_ready) begin
        automatic int frame = head_frame.exists(int'(rel_head)) ? head_frame[int'(rel_head)] : -1;
        releases++;
        if (frame < 0) fail($sformatf("release of position %0d that heads no frame", rel_head));
        else begin
          if (f_released[frame]) fail($sformatf("frame %0d released twice", frame));
          if (f_flushed[frame] && f_state[frame] != CopyDone)
            fail($sformatf("frame %0d released after its flush", frame));
          f_released[frame] = 1'b1;
          free_frame(frame);
        end
      end
    end
  end

  // Line model: each end word that the FIFO took (a last word or a cut word) ends its copy on
  // the line once the drain has passed it, with a frame-end pulse. A transmit reset loses the
  // copies still in the FIFO.
  int words_in;
  int words_out;
  bit drain_hold;
  int line_word[$];
  int line_frame[$];
  bit line_whole[$];
  logic line_end;

  function automatic int line_pending();
    return line_word.size();
  endfunction

  // Transmit FIFO sink and events
  always @(posedge clk) begin
    line_end <= 1'b0;
    if (!rst_n || !tx_link_up) begin
      fifo_level   <= 0;
      drain_credit <= 0;
      sink_words   <= 0;
      if (current >= 0 && f_state[current] == CopySending && !tx_link_up && rst_n)
        f_link_lost[current] = 1'b1;
      if (rst_n) begin
        foreach (line_frame[index]) if (line_whole[index]) f_line_lost[line_frame[index]] = 1'b1;
      end
      line_word.delete();
      line_frame.delete();
      line_whole.delete();
      words_in  = 0;
      words_out = 0;
    end else begin
      // Line-rate drain, one 8-byte word at a time
      drain_credit <= drain_credit + longint'(cfg_increment[47:16]);
      if (fifo_level != 0 && drain_credit >= longint'(ByteTime) * 8 && !drain_hold) begin
        drain_credit <= drain_credit + longint'(cfg_increment[47:16]) - longint'(ByteTime) * 8;
        words_out++;
      end
      fifo_level <= fifo_level + int'(tx_valid && tx_ready) -
          int'(fifo_level != 0 && drain_credit >= longint'(ByteTime) * 8 && !drain_hold);
      if (tx_valid && tx_ready) words_in++;
      if (line_word.size() != 0 && line_word[0] <= words_out) begin
        line_end <= 1'b1;
        if (line_whole[0]) f_line_sent[line_frame[0]] = 1'b1;
        void'(line_word.pop_front());
        void'(line_frame.pop_front());
        void'(line_whole.pop_front());
      end
    end

    if (rst_n && pre_tx_valid) fail("preemptible stream written with every class express");
    if (rst_n) begin
      if (evt_tx_frame) evt_tx_count++;
      if (evt_drop_link_down) evt_drop_count++;
      if (evt_drop_flush) evt_flush_count++;
      if (evt_uncorrectable) evt_bad_count++;
      if (evt_uncorrectable && !evt_tx_frame) fail("uncorrectable event without its frame");
      if (tx_info_valid) begin
        info_count++;
        if (info_expect.size() == 0) fail("transmit info with no frame started");
        else begin
          automatic int frame = info_expect.pop_front();
          if (tx_info.is_ptp != (f_info[frame].ptp_kind != PtpNone) ||
              tx_info.msg_type != f_info[frame].ptp_msg_type ||
              tx_info.seq_id != f_info[frame].ptp_seq_id)
            fail($sformatf("transmit info of frame %0d wrong", frame));
        end
      end
    end

    // The port side counts from 0 again after its own reset, and so must the metadata words
    if (!tx_link_up) meta_words = 0;

    if (rst_n && tx_valid && tx_ready) begin
      automatic int frame = current;
      automatic int index = sink_words;
      sink_words <= sink_words + 1;
      if (frame < 0 || f_state[frame] != CopySending) begin
        fail("transmit word with no copy being sent");
      end else if (index == 0) begin
        automatic tx_meta_t meta = tx_word.data;
        automatic tx_meta_t want = '0;
        f_first_word_cycle[frame] = cycle;
        // Metadata words are numbered port-wide from the last reset of either side, modulo 16
        want.commit_seq = CommitSeqW'(meta_words);
        meta_words++;
        want.length = LenW'(f_length[frame]);
        want.rtag_action = f_action[frame];
        want.seq = f_info[frame].seq;
        want.ctag = f_info[frame].ctag;
        want.rtag_present = f_info[frame].rtag_present;
        want.ptp_kind = f_info[frame].ptp_kind;
        want.corr_offset = f_info[frame].corr_offset;
        want.ptp_msg_type = f_info[frame].ptp_msg_type;
        want.ptp_seq_id = f_info[frame].ptp_seq_id;
        if (!tx_word.meta || tx_word.last || tx_word.bad || meta != want ||
            tx_word.res_stamp != f_info[frame].res_stamp)
          fail($sformatf("frame %0d metadata word wrong: %h", frame, tx_word));
        info_expect.push_back(frame);
      end else begin
        automatic int word = index - 1;
        automatic int words = (f_length[frame] + 7) / 8;
        automatic bit word_bad = bad_addr.exists(address_of(frame, word * 8 / (8 * Lanes)));
        if (tx_word.meta) fail($sformatf("frame %0d data word %0d marked meta", frame, word));
        if (f_flushed[frame] && tx_word.last && tx_word.bad && word < words - 1) begin
          f_state[frame] = CopyAborted;
          aborted_frames++;
          line_word.push_back(words_in);
          line_frame.push_back(frame);
          line_whole.push_back(1'b0);
        end else if (word >= words) begin
          fail($sformatf("frame %0d runs past its length", frame));
        end else begin
          automatic int valid_bytes = word == words - 1 ? f_length[frame] - 8 * word : 8;
          if (tx_word.last != (word == words - 1) || tx_word.bytes_m1 != 3'(valid_bytes - 1))
            fail($sformatf(
                 "frame %0d word %0d has last %0d bytes_m1 %0d",
                 frame,
                 word,
                 tx_word.last,
                 tx_word.bytes_m1
                 ));
          if (tx_word.bad != word_bad && !(f_flushed[frame] && tx_word.last))
            fail($sformatf("frame %0d word %0d bad flag %0d", frame, word, tx_word.bad));
          for (int index_byte = 0; index_byte < valid_bytes; index_byte++)
          if (tx_word.data[8*index_byte+:8] != f_bytes[frame][8*word+index_byte])
            fail($sformatf("frame %0d byte %0d wrong", frame, 8 * word + index_byte));
          if (tx_word.last) begin
            f_state[frame] = CopyDone;
            f_last_word_cycle[frame] = cycle;
            line_word.push_back(words_in);
            line_frame.push_back(frame);
            line_whole.push_back(1'b1);
            sent_frames++;
            if (f_bad[frame]) sent_bad_frames++;
          end
        end
      end
    end
  end

  // Sequencing helpers, all acting between clock edges
  task automatic cycles(input int count);
    repeat (count) @(negedge clk);
  endtask

  task automatic set_gate(input int tc, input bit open, input logic [63:0] close);
    gate_open[tc] = open;
    close_ns[tc]  = close;
  endtask

  task automatic open_all();
    for (int tc = 0; tc < int'(NumTc); tc++) set_gate(tc, 1'b1, Never);
  endtask

  function automatic bit queues_empty();
    for (int tc = 0; tc < int'(NumTc); tc++) if (queue[tc].size() != 0) return 1'b0;
    return 1'b1;
  endfunction

  task automatic drain(input string what, input int limit);
    int waited;
    waited = 0;
    while (!(queues_empty() && idle && !rel_valid && line_pending() == 0) && waited < limit) begin
      cycles(1);
      waited++;
    end
    if (waited >= limit) fail($sformatf("%s: traffic did not drain", what));
    cycles(8);
  endtask

  // Every copy ended as its events and releases say
  task automatic settle_check(input string what);
    int done_count;
    int done_bad;
    int dropped;
    int cut;
    done_count = 0;
    done_bad = 0;
    dropped = 0;
    cut = 0;
    for (int frame = 0; frame < frame_count; frame++) begin
      case (f_state[frame])
        CopyDone: begin
          // A copy whose last word entered the FIFO counts once it has left on the line, and
          // as a discard if a transmit reset lost it there
          if (f_line_sent[frame]) begin
            done_count++;
            if (f_bad[frame]) done_bad++;
          end else if (f_line_lost[frame]) begin
            dropped++;
          end else begin
            fail($sformatf("%s: frame %0d never left the transmit FIFO", what, frame));
          end
          if (!f_released[frame] && !f_flushed[frame])
            fail($sformatf("%s: frame %0d sent but not released", what, frame));
        end
        CopyDiscarded: begin
          dropped++;
          if (!f_released[frame] && !f_flushed[frame])
            fail($sformatf("%s: frame %0d discarded but not released", what, frame));
        end
        CopySending: begin
          if (f_link_lost[frame] && f_released[frame]) begin
            dropped++;
            f_state[frame] = CopyDiscarded;
          end else if (f_flushed[frame] && !f_released[frame]) begin
            f_state[frame] = CopyAborted;
          end else begin
            fail($sformatf("%s: frame %0d never finished", what, frame));
          end
        end
        CopyAborted:
        if (f_released[frame]) fail($sformatf("%s: aborted frame %0d released", what, frame));
        default: ;
      endcase

      // A committed copy that a flush stops before its last word is lost at this port
      if (f_state[frame] == CopyAborted) cut++;
    end
    if (evt_tx_count != done_count)
      fail($sformatf("%s: %0d frame events for %0d frames sent", what, evt_tx_count, done_count));
    if (evt_bad_count != done_bad)
      fail($sformatf(
           "%s: %0d uncorrectable events for %0d bad frames", what, evt_bad_count, done_bad));
    if (evt_drop_count != dropped)
      fail($sformatf("%s: %0d link-down events for %0d discards", what, evt_drop_count, dropped));
    if (evt_flush_count != cut)
      fail($sformatf("%s: %0d flush loss events for %0d copies cut", what, evt_flush_count, cut));
    if (info_expect.size() != 0) fail($sformatf("%s: transmit info missing", what));
  endtask

  task automatic wait_commit(input int frame, input int limit, input string what);
    int waited;
    waited = 0;
    while (f_state[frame] == CopyQueued && waited < limit) begin
      cycles(1);
      waited++;
    end
    if (f_state[frame] == CopyQueued) fail($sformatf("%s: frame %0d not committed", what, frame));
  endtask

  task automatic wait_sent(input int frame, input int limit, input string what);
    int waited;
    waited = 0;
    while (f_state[frame] != CopyDone && waited < limit) begin
      cycles(1);
      waited++;
    end
    if (f_state[frame] != CopyDone) fail($sformatf("%s: frame %0d not sent", what, frame));
  endtask

  function automatic int max_frame_cycles();
    return PAYLOAD ? 4000 : 40000;
  endfunction

  // Core reset with every stub cleared, as a core reset loses every frame
  task automatic core_reset(input bit ready_at_release, input int first_frame_tc);
    int frame;
    rst_n = 1'b0;
    core_ready = 1'b0;
    meta_words = 0;
    for (int tc = 0; tc < int'(NumTc); tc++) begin
      foreach (queue[tc][index]) begin
        f_state[queue[tc][index]] = CopyNone;
        free_frame(queue[tc][index]);
      end
      queue[tc].delete();
      refill[tc] = 0;
    end
    if (current >= 0 && f_state[current] == CopySending) begin
      f_state[current] = CopyNone;
      free_frame(current);
    end
    current = -1;
    info_expect.delete();
    update_heads();
    cycles(3);
    evt_tx_count = 0;
    evt_drop_count = 0;
    evt_flush_count = 0;
    evt_bad_count = 0;
    for (int index = 0; index < frame_count; index++) f_state[index] = CopyNone;

    // A head and a ready core in the first cycle after the release
    if (first_frame_tc >= 0) begin
      frame = make_frame(PAYLOAD ? 200 : 120, RtagKeep, -1);
      enqueue(frame, first_frame_tc);
    end
    core_ready = ready_at_release;
    rst_n = 1'b1;
    if (first_frame_tc >= 0) begin
      wait_sent(frame, max_frame_cycles(), "first cycle after reset");
      drain("first cycle after reset", max_frame_cycles());
    end
  endtask

  // Fit exactly one byte time either side of the close, from an idle port
  task automatic idle_backlog();
    while (ref_backlog != floor_q32()) cycles(1);
    cycles(10);
  endtask

  task automatic fit_edge(input int unsigned length, input rtag_action_e action, input int tc);
    int early;
    int late;
    longint need_q16;
    open_all();
    drain("fit edge setup", max_frame_cycles());
    idle_backlog();
    early = make_frame(length, action, -1);
    late = make_frame(length, action, -1);

    // One byte short of the close: fits
    need_q16 = (longint'(cfg_path_latency_ns) <<< 16) + wire_q16(length, action) +
        (longint'(cfg_guard_ns) <<< 16);
    set_gate(tc, 1'b1, now_ns + 64'((need_q16 + longint'(ByteTime) + 65535) >>> 16));
    enqueue(early, tc);
    wait_commit(early, 20, $sformatf("fit edge %0d bytes early", length));
    if (f_commit_cycle[early] - f_enqueue_cycle[early] != int'(CheckDelay))
      fail($sformatf(
           "fit edge: commit %0d cycles after the head, not %0d",
           f_commit_cycle[early] - f_enqueue_cycle[early],
           CheckDelay
           ));
    wait_sent(early, max_frame_cycles(), "fit edge");
    drain("fit edge", max_frame_cycles());
    idle_backlog();

    // One byte past the close: never fits
    need_q16 = (longint'(cfg_path_latency_ns) <<< 16) + wire_q16(length, action) +
        (longint'(cfg_guard_ns) <<< 16);
    set_gate(tc, 1'b1, now_ns + 64'((need_q16 - longint'(ByteTime)) >>> 16));
    enqueue(late, tc);
    cycles(200);
    if (f_state[late] != CopyQueued)
      fail($sformatf("fit edge: %0d-byte frame with action %0d sent one byte late", length, action
           ));
    set_gate(tc, 1'b1, Never);
    wait_sent(late, max_frame_cycles(), "fit edge release");
    drain("fit edge release", max_frame_cycles());
  endtask

  // Close kept one byte either side of the projected end while a long frame is ahead
  task automatic backlog_edge(input bit fits);
    int first;
    int second;
    longint need_q32;
    open_all();
    drain("backlog setup", max_frame_cycles());
    first  = make_frame(1500, RtagKeep, -1);
    second = make_frame(64, RtagKeep, -1);
    enqueue(first, 0);
    wait_commit(first, 40, "backlog first");
    enqueue(second, 3);
    while (f_state[second] == CopyQueued && f_state[first] != CopyDone) begin
      need_q32 = ref_backlog + (wire_q16(64, RtagKeep) <<< 16) + (longint'(cfg_guard_ns) <<< 32);
      if (fits)
        set_gate(3, 1'b1,
                 now_ns + 64'((need_q32 + (longint'(ByteTime) <<< 16) + 64'hFFFF_FFFF) >>> 32));
      else set_gate(3, 1'b1, now_ns + 64'((need_q32 - (longint'(ByteTime) <<< 16)) >>> 32));
      cycles(1);
    end
    repeat (300) begin
      need_q32 = ref_backlog + (wire_q16(64, RtagKeep) <<< 16) + (longint'(cfg_guard_ns) <<< 32);
      if (fits)
        set_gate(3, 1'b1,
                 now_ns + 64'((need_q32 + (longint'(ByteTime) <<< 16) + 64'hFFFF_FFFF) >>> 32));
      else set_gate(3, 1'b1, now_ns + 64'((need_q32 - (longint'(ByteTime) <<< 16)) >>> 32));
      cycles(1);
    end
    if (fits && f_state[second] == CopyQueued) fail("backlog edge: frame one byte early not sent");
    if (!fits && f_state[second] != CopyQueued) fail("backlog edge: frame one byte late sent");
    set_gate(3, 1'b1, Never);
    wait_sent(second, max_frame_cycles(), "backlog edge");
    drain("backlog edge", max_frame_cycles());
  endtask

  // Two long frames near a class 0 close and a late class 7 arrival
  task automatic long_frames_near_close();
    int first;
    int second;
    int urgent;
    longint window_q16;
    open_all();
    drain("close setup", max_frame_cycles());
    idle_backlog();
    first = make_frame(1500, RtagKeep, -1);
    second = make_frame(1500, RtagKeep, -1);
    urgent = make_frame(64, RtagKeep, -1);
    window_q16 = (longint'(cfg_path_latency_ns) <<< 16) + wire_q16(1500, RtagKeep) * 3 / 2 +
        (longint'(cfg_guard_ns) <<< 16);
    set_gate(0, 1'b1, now_ns + 64'(window_q16 >>> 16));
    enqueue(first, 0);
    enqueue(second, 0);
    wait_commit(first, 20, "long frames");
    cycles(30);
    enqueue(urgent, 7);
    wait_sent(urgent, max_frame_cycles(), "late class 7");
    if (f_state[first] != CopyDone) fail("late class 7 frame overtook a committed copy");
    cycles(200);
    if (f_state[second] != CopyQueued) fail("second long frame sent past the close");
    set_gate(0, 1'b0, now_ns);
    cycles(100);
    set_gate(0, 1'b1, Never);
    wait_sent(second, max_frame_cycles(), "second long frame");
    drain("second long frame", max_frame_cycles());
  endtask

  // Strict priority among heads that all wait behind one long copy
  task automatic strict_priority();
    int blocker;
    int frames[NumTc];
    int order[$];
    open_all();
    drain("priority setup", max_frame_cycles());
    blocker = make_frame(PAYLOAD ? 1000 : 400, RtagKeep, -1);
    enqueue(blocker, 0);
    wait_commit(blocker, 40, "priority blocker");
    for (int tc = 0; tc < int'(NumTc); tc++) begin
      frames[tc] = make_frame($urandom_range(64, 300), rtag_action_e'($urandom_range(0, 2)), -1);
      enqueue(frames[tc], tc);
    end
    for (int tc = int'(NumTc) - 1; tc >= 0; tc--) begin
      wait_commit(frames[tc], max_frame_cycles(), "priority");
      for (int lower = tc - 1; lower >= 0; lower--)
      if (f_state[frames[lower]] != CopyQueued)
        fail($sformatf("class %0d went before class %0d", lower, tc));
    end
    drain("priority", 10 * max_frame_cycles());
  endtask

  // Transmit reset: discards at commit and in mid-copy
  task automatic link_down();
    int frames[$];
    int long_frame;
    int after;
    open_all();
    drain("link setup", max_frame_cycles());
    tx_link_up = 1'b0;
    for (int index = 0; index < 6; index++) begin
      frames.push_back(make_frame($urandom_range(64, 2000), RtagKeep, -1));
      enqueue(frames[index], index % 3 * 3);
    end
    for (int tc = 0; tc < int'(NumTc); tc++) set_gate(tc, 1'b0, now_ns);
    drain("link down discards", 2000);
    foreach (frames[index])
      if (f_state[frames[index]] != CopyDiscarded)
        fail($sformatf("frame %0d not discarded while the link was down", frames[index]));
    tx_link_up = 1'b1;
    open_all();

    // Link lost with a copy half written
    long_frame = make_frame(1200, RtagKeep, -1);
    enqueue(long_frame, 2);
    wait_commit(long_frame, 40, "mid-copy link");
    while (sink_words < 6) cycles(1);
    tx_link_up = 1'b0;
    cycles(40);
    tx_link_up = 1'b1;
    after = make_frame(300, RtagInsert, -1);
    enqueue(after, 5);
    wait_sent(after, max_frame_cycles(), "after link down");
    drain("link up", max_frame_cycles());
  endtask

  // Transmit reset while a whole copy waits in the FIFO behind the copy being read: the copy in
  // the FIFO never leaves, so it counts as a discard like the copy being read and the queued
  // ones. With a flush running, the copy that the flush cuts counts only as a flush loss, and the
  // whole copy ahead of it in the FIFO still as a discard.
  task automatic link_down_in_fifo(input bit with_flush);
    int first;
    int second;
    int queued;
    int after;
    bit whole_waiting;
    open_all();
    drain("FIFO reset setup", max_frame_cycles());
    first  = make_frame(64, RtagKeep, -1);
    second = make_frame(1000, RtagKeep, -1);
    queued = make_frame(80, RtagKeep, -1);
    // The line is busy, so the copies stay in the FIFO
    drain_hold = 1'b1;
    enqueue(first, 6);
    enqueue(second, 6);
    enqueue(queued, 6);
    wait_sent(first, max_frame_cycles(), "first copy into the FIFO");
    while (!(f_state[second] == CopySending && sink_words >= 3)) cycles(1);
    if (with_flush) begin
      flush_active = 1'b1;
      f_flushed[second] = 1'b1;
      while (f_state[second] != CopyAborted) cycles(1);
    end
    whole_waiting = 1'b0;
    foreach (line_frame[index]) if (line_frame[index] == first) whole_waiting = 1'b1;
    if (!whole_waiting) fail("no whole copy waited in the FIFO at the transmit reset");
    tx_link_up = 1'b0;
    drain_hold = 1'b0;
    while (!idle || (!with_flush && !queues_empty())) cycles(1);
    cycles(40);
    if (!f_line_lost[first]) fail("copy in the FIFO not lost at the transmit reset");
    if (with_flush) begin
      if (f_state[queued] != CopyQueued) fail("copy left its queue during a flush");
      foreach (queue[6][index]) begin
        f_flushed[queue[6][index]] = 1'b1;
        f_state[queue[6][index]]   = CopyNone;
        free_frame(queue[6][index]);
      end
      queue[6].delete();
      free_frame(second);
      update_heads();
      cycles(2);
    end
    tx_link_up = 1'b1;
    flush_active = 1'b0;
    after = make_frame(100, RtagKeep, -1);
    enqueue(after, 5);
    wait_sent(after, max_frame_cycles(), "after the transmit reset");
    drain("after the transmit reset", max_frame_cycles());
  endtask

  // Flush: cut in mid-copy, right after commit or as the last word leaves, then the queues are
  // cleared. Only a copy stopped before its last word counts as lost at the egress; the copies
  // left in the queues are counted by the flush clear.
  typedef enum int {
    FlushMidCopy,
    FlushEarly,
    FlushAtEnd,
    FlushLastStaged
  } flush_point_e;

  task automatic flush_abort(input flush_point_e point);
    int victim;
    int left;
    int after;
    int waited;
    open_all();
    drain("flush setup", max_frame_cycles());
    victim = make_frame(1000, RtagKeep, -1);
    left   = make_frame(200, RtagKeep, -1);
    enqueue(victim, 4);
    enqueue(left, 1);
    wait_commit(victim, 40, "flush victim");
    if (point == FlushMidCopy) while (sink_words < 8) cycles(1);
    if (point == FlushAtEnd) while (f_state[victim] != CopyDone) cycles(1);
    // Every word of the copy is read and staged, and the last one is still short of the FIFO
    if (point == FlushLastStaged) begin
      while (!(dut.gen_reader[0].u_reader.reads_left == '0 && dut.gen_reader[0].u_reader.inflight == '0 &&
               dut.gen_reader[0].u_reader.stage_count != '0 && dut.gen_reader[0].u_reader.out_left > LenW'(1)))
      cycles(1);
    end
    flush_active = 1'b1;
    f_flushed[victim] = 1'b1;
    waited = 0;
    while (!idle && waited < 4000) begin
      cycles(1);
      waited++;
    end
    if (!idle) fail("egress did not go idle in a flush");
    cycles(20);
    if (f_state[left] != CopyQueued) fail("commit during a flush");
    if (point == FlushMidCopy && f_state[victim] != CopyAborted)
      fail("flushed copy not sent aborted");
    if (point == FlushEarly && sink_words != 0)
      fail("copy flushed before its first word was written");
    if (point == FlushAtEnd && f_state[victim] != CopyDone) fail("finished copy lost in a flush");
    if (point == FlushLastStaged && f_state[victim] != CopyDone)
      fail("copy read whole from the buffer was cut by a flush");

    // Flush clear empties the queues
    for (int tc = 0; tc < int'(NumTc); tc++) begin
      foreach (queue[tc][index]) begin
        f_flushed[queue[tc][index]] = 1'b1;
        f_state[queue[tc][index]]   = CopyNone;
        free_frame(queue[tc][index]);
      end
      queue[tc].delete();
    end
    if (!f_released[victim]) free_frame(victim);
    if (point != FlushAtEnd && point != FlushLastStaged) f_state[victim] = CopyAborted;
    update_heads();
    cycles(2);
    flush_active = 1'b0;
    after = make_frame(150, RtagStrip, -1);
    enqueue(after, 6);
    wait_sent(after, max_frame_cycles(), "after flush");
    drain("after flush", max_frame_cycles());
  endtask

  // One uncorrectable buffer word marks its word and counts once
  task automatic bad_word();
    int frame;
    open_all();
    frame = make_frame(500, RtagKeep, 3);
    enqueue(frame, 2);
    frame = make_frame(100, RtagKeep, 0);
    enqueue(frame, 2);
    drain("bad words", 2 * max_frame_cycles());
  endtask

  // Close above a 2^32 ns boundary that now has not crossed yet
  task automatic boundary_fit();
    drain("boundary setup", max_frame_cycles());
    step_to = 64'h0000_0005_0000_0000 - 64'd300;
    step_request = 1'b1;
    cycles(2);
    fit_edge(1500, RtagKeep, 3);
    fit_edge(64, RtagInsert, 2);
  endtask

  // Latencies and back-to-back rate with every request answered at once
  task automatic measure();
    int frames[$];
    int first;
    int last;
    open_all();
    drain("measure setup", max_frame_cycles());
    while (fifo_level != 0) cycles(1);
    grant_percent  = 100;
    ready_percent  = 100;
    unlimited_fifo = 1'b1;
    for (int index = 0; index < 20; index++) begin
      frames.push_back(make_frame(64, RtagKeep, -1));
      enqueue(frames[index], 4);
    end
    drain("measure", 20 * max_frame_cycles());
    first = frames[0];
    last  = frames[19];
    $display("%s: commit to metadata word %0d cycles, to last word of a 64-byte frame %0d cycles",
             Name, f_first_word_cycle[first] - f_commit_cycle[first],
             f_last_word_cycle[first] - f_commit_cycle[first]);
    $display("%s: 64-byte frames back to back every %0d cycles (wire time %0d cycles)", Name,
             (f_commit_cycle[last] - f_commit_cycle[frames[10]]) / 9, int'(wire_q16(64, RtagKeep
             ) / longint'(cfg_increment[47:16])));
    grant_percent  = 60;
    ready_percent  = 80;
    unlimited_fifo = 1'b0;
  endtask

  // Random traffic with gates, close times, backpressure and time steps
  task automatic random_traffic(input int frames, input bit with_reset);
    int sent;
    int reset_at;
    sent = 0;
    reset_at = with_reset ? frames / 2 : -1;
    while (sent < frames) begin
      automatic int frame;
      automatic int tc = $urandom_range(7, 0);
      automatic
      int
      length = $urandom_range(
          99, 0
      ) < 30 ? $urandom_range(
          64, 80
      ) : $urandom_range(
          64, 2000
      );
      automatic rtag_action_e action = rtag_action_e'($urandom_range(2, 0));
      if (action == RtagInsert && length > 2000) action = RtagKeep;
      if (free_pool.size() < 80 || queue[tc].size() > 6) begin
        cycles($urandom_range(200, 20));
        continue;
      end
      frame = make_frame(length, action, $urandom_range(99, 0) < 5 ? $urandom_range(3, 0) : -1);
      enqueue(frame, tc);
      sent++;
      cycles($urandom_range(PAYLOAD ? 60 : 400, 1));

      // Gate states and close times: open, near, past, far and never
      if ($urandom_range(99, 0) < 30) begin
        automatic int gate = $urandom_range(7, 0);
        case ($urandom_range(
            4, 0
        ))
          0: set_gate(gate, 1'b1, Never);
          1: set_gate(gate, 1'b1, now_ns + 64'($urandom_range(40_000, 300)));
          2: set_gate(gate, 1'b0, now_ns + 64'($urandom_range(5000, 0)));
          3: set_gate(gate, 1'b1, now_ns + 64'h1_0000_0000 + 64'($urandom));
          default: set_gate(gate, 1'b1, now_ns + 64'($urandom_range(4_000, 100)));
        endcase
      end
      if ($urandom_range(999, 0) < 3) begin
        step_to = now_ns + ($urandom_range(1, 0) ? 64'd1_000_000_000 : -64'd1_000_000_000);
        step_request = 1'b1;
      end
      if (sent == reset_at) begin
        automatic int waited = 0;
        open_all();
        while (!(current >= 0 && f_state[current] == CopySending && sink_words > 3) &&
               waited < 20 * max_frame_cycles()) begin
          cycles(1);
          waited++;
        end
        if (waited >= 20 * max_frame_cycles()) fail("random traffic: no copy to reset in");
        cycles($urandom_range(8, 0));
        core_reset(1'b1, $urandom_range(7, 0));
        open_all();
      end
    end
    open_all();
    drain("random traffic", 40 * max_frame_cycles());
  endtask

  initial begin
    done = 1'b0;
    errors = 0;
    frame_count = 0;
    current = -1;
    cycle = 0;
    commits = 0;
    releases = 0;
    sent_frames = 0;
    sent_bad_frames = 0;
    aborted_frames = 0;
    evt_tx_count = 0;
    evt_drop_count = 0;
    evt_bad_count = 0;
    info_count = 0;
    grant_percent = 60;
    ready_percent = 80;
    step_request = 1'b0;
    unlimited_fifo = 1'b0;
    drain_hold = 1'b0;
    for (int position = 0; position < int'(NumCells); position++) free_pool.push_back(position);
    free_pool.shuffle();
    for (int tc = 0; tc < int'(NumTc); tc++) begin
      refill[tc] = 0;
      gate_open[tc] = 1'b1;
      close_ns[tc] = Never;
    end
    update_heads();

    // Time starts just below a 2^32 ns boundary, so the split compare carries early on
    now_full = {64'h0000_0000_FFFF_0000, 32'h0};
    cfg_increment = {32'd1, 32'hE041_8937};
    cfg_guard_ns = 16'd100;
    cfg_path_latency_ns = 16'(FloorNs);
    tx_link_up = 1'b1;
    flush_active = 1'b0;
    core_ready = 1'b0;
    rst_n = 1'b0;
    cycles(5);
    rst_n = 1'b1;
    cycles(20);
    core_ready = 1'b1;

    core_reset(1'b1, 3);
    settle_check("reset");

    if (FLUSH_LAST) begin
      flush_abort(FlushLastStaged);
      settle_check("flush of a staged last word");
    end else begin
      strict_priority();
      settle_check("strict priority");

      measure();
      settle_check("measure");

      fit_edge(64, RtagStrip, 1);
      fit_edge(66, RtagStrip, 2);
      fit_edge(64, RtagKeep, 0);
      fit_edge(65, RtagInsert, 7);
      fit_edge(1500, RtagKeep, 4);
      fit_edge(2000, RtagInsert, 5);
      fit_edge(2000, RtagStrip, 6);
      boundary_fit();
      settle_check("fit edge");

      backlog_edge(1'b1);
      backlog_edge(1'b0);
      settle_check("backlog edge");

      long_frames_near_close();
      settle_check("long frames near a close");

      link_down();
      settle_check("link down");

      link_down_in_fifo(1'b0);
      settle_check("transmit reset with a copy in the FIFO");
      link_down_in_fifo(1'b1);
      settle_check("transmit reset in a flush with a copy in the FIFO");

      flush_abort(FlushMidCopy);
      flush_abort(FlushEarly);
      flush_abort(FlushAtEnd);
      settle_check("flush");

      bad_word();
      settle_check("bad words");

      grant_percent = 30;
      ready_percent = 50;
      random_traffic(PAYLOAD ? 600 : 150, 1'b1);
      settle_check("random traffic");
    end

    $display("%s: %0d commits, %0d frames sent (%0d with bad words), %0d aborted, %0d releases",
             Name, commits, sent_frames, sent_bad_frames, aborted_frames, releases);
    if (errors != 0) $fatal(1, "%s: %0d errors", Name, errors);
    done = 1'b1;
  end
endmodule
