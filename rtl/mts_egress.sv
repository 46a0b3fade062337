// Egress of one port: transmission selection and two frame readers, one per stream.
// Selection commits to the next copy of a stream only when that stream's reader has put the last
// word of its current copy into its transmit FIFO, one commit per cycle for the port, express
// first. Both readers share the port's read paths, and their metadata words carry one commit
// order. A class moves to its new stream only once its frames in the old one have left the line.
module mts_egress
  import mts_pkg::*;
#(
    parameter  int unsigned        PORT          = 0,
    parameter  logic        [31:0] BYTE_TIME_Q16 = ByteTimeGmiiQ16,
    parameter  int unsigned        BUF_LANES     = BusBufLanes,
    parameter  int unsigned        CELL_WORDS    = BusCellWords,
    // XGMII starts every frame in lane 0, so its wire time is counted in whole 8-byte words
    parameter  int unsigned        WIRE_ALIGN    = BUF_LANES > 1 ? 8 : 1,
    localparam int unsigned        BUF_W         = 64 * BUF_LANES,
    localparam int unsigned        CELL_WORD_W   = $clog2(CELL_WORDS),
    localparam int unsigned        BUF_ADDR_W    = CellW + CELL_WORD_W
) (
    input logic clk,
    /* verilator lint_off SYNCASYNCNET */
    // The assertions' disable iff reads the reset as well, never a flop.
    input logic rst_n,
    /* verilator lint_on SYNCASYNCNET */

    // Head cache and dequeue
    input  logic                  head_valid[NumTc],
    input  descriptor_t           head_desc [NumTc],
    output logic                  deq_valid,
    output logic        [TcW-1:0] deq_tc,

    // Frame info, links and release
    output logic                    fi_req,
    output logic        [CellW-1:0] fi_head,
    input  logic                    fi_ack,
    input  logic                    fi_valid,
    input  frame_info_t             fi_data,
    output logic                    lk_req,
    output logic        [CellW-1:0] lk_cell,
    input  logic                    lk_ack,
    input  logic                    lk_valid,
    input  logic        [CellW-1:0] lk_next,
    output logic                    rel_valid,
    input  logic                    rel_ready,
    output logic        [CellW-1:0] rel_head,

    // Buffer read slot
    output logic                  br_req,
    output logic [BUF_ADDR_W-1:0] br_addr,
    input  logic                  br_ack,
    input  logic                  br_valid,
    input  logic [     BUF_W-1:0] br_data,
    input  logic                  br_bad,

    // Transmit FIFOs of both streams, and the frame ends on the line by stream
    output logic                             tx_valid,
    input  logic                             tx_ready,
    output tx_word_t                         tx_word,
    output logic                             pre_tx_valid,
    input  logic                             pre_tx_ready,
    output tx_word_t                         pre_tx_word,
    input  logic                             tx_link_up,
    input  logic     [NumStreamsPerPort-1:0] tx_frame_end,

    // Frame preemption: class streams, the MAC merge hold, MM_CTRL and the port's reported state
    input logic                    [  NumTc-1:0] class_preempt,
    input logic                                  preempt_hold,
    input logic                    [TimeNsW-1:0] next_hold_ns,
    input mts_mac_pkg::mm_cfg_t                  mm_cfg,
    input mts_mac_pkg::mm_status_t               mm_status,

    // Gates and time
    input logic               gate_open          [NumTc],
    input logic [TimeNsW-1:0] close_ns           [NumTc],
    input logic [TimeNsW-1:0] now_ns,
    input logic [       63:0] cfg_increment,
    input logic [       15:0] cfg_guard_ns,
    input logic [       15:0] cfg_path_latency_ns,

    output logic         tx_info_valid,
    output tx_ptp_info_t tx_info,
    output logic         pre_tx_info_valid,
    output tx_ptp_info_t pre_tx_info,

    output logic evt_tx_frame,
    output logic evt_drop_link_down,
    output logic evt_drop_flush,
    output logic evt_uncorrectable,

    input  logic core_ready,
    input  logic flush_active,
    output logic idle
);

  localparam int unsigned NumReaders = NumStreamsPerPort;
  localparam int unsigned OutstandingW = 5;

  // Selection
  logic commit;
  mm_stream_e commit_stream;
  logic [TcW-1:0] commit_tc;
  descriptor_t commit_desc;
  logic commit_discard;
  logic [NumTc-1:0] class_stream;
  logic [NumTc-1:0] class_blocked;
  logic reader_busy[NumReaders];

  mts_egress_select #(
      .BYTE_TIME_Q16(BYTE_TIME_Q16),
      .WIRE_ALIGN   (WIRE_ALIGN)
  ) u_select (
      .clk                (clk),
      .rst_n              (rst_n),
      .head_valid         (head_valid),
      .head_desc          (head_desc),
      .gate_open          (gate_open),
      .close_ns           (close_ns),
      .next_hold_ns       (next_hold_ns),
      .now_ns             (now_ns),
      .cfg_increment      (cfg_increment),
      .cfg_guard_ns       (cfg_guard_ns),
      .cfg_path_latency_ns(cfg_path_latency_ns),
      .class_stream       (class_stream),
      .class_blocked      (class_blocked),
      .preempt_hold       (preempt_hold),
      .mm_cfg             (mm_cfg),
      .mm_status          (mm_status),
      .enable             (core_ready && !flush_active && !reader_busy[StreamExpress]),
      .pre_enable         (core_ready && !flush_active && !reader_busy[StreamPreemptible]),
      .hold_off           (flush_active || !core_ready),
      .link_up            (tx_link_up),
      .commit             (commit),
      .commit_stream      (commit_stream),
      .commit_tc          (commit_tc),
      .commit_desc        (commit_desc),
      .commit_discard     (commit_discard)
  );

  // Commit order between the readers. A reader loads its metadata word only when the other
  // has no earlier copy still waiting for its own, so the numbers follow the commits without
  // gaps, also when a flush drops a copy before its metadata word.
  mm_stream_e older;
  logic [CommitSeqW-1:0] next_seq;
  logic meta_wait[NumReaders];
  logic meta_load[NumReaders];
  logic meta_allow[NumReaders];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      older <= StreamExpress;
      next_seq <= '0;
    end else begin
      if (commit)
        older <= reader_busy[!commit_stream] ? mm_stream_e'(!commit_stream) : commit_stream;
      // The port side counts from 0 again after a transmit reset, when both FIFOs are empty
      if (!tx_link_up) next_seq <= '0;
      else if (meta_load[StreamExpress] || meta_load[StreamPreemptible])
        next_seq <= next_seq + 1'b1;
    end
  end

  always_comb begin
    for (int reader = 0; reader < int'(NumReaders); reader++) begin
      meta_allow[reader] = !(meta_wait[1-reader] && older == mm_stream_e'(1 - reader));
    end
  end

  // Readers
  logic rd_fi_req[NumReaders];
  logic [CellW-1:0] rd_fi_head[NumReaders];
  logic rd_fi_ack[NumReaders];
  logic rd_fi_valid[NumReaders];
  logic rd_lk_req[NumReaders];
  logic [CellW-1:0] rd_lk_cell[NumReaders];
  logic rd_lk_ack[NumReaders];
  logic rd_lk_valid[NumReaders];
  logic rd_rel_valid[NumReaders];
  logic [CellW-1:0] rd_rel_head[NumReaders];
  logic rd_rel_ready[NumReaders];
  logic rd_br_req[NumReaders];
  logic [BUF_ADDR_W-1:0] rd_br_addr[NumReaders];
  logic rd_br_ack[NumReaders];
  logic rd_br_valid[NumReaders];
  logic rd_tx_valid[NumReaders];
  logic rd_tx_ready[NumReaders];
  tx_word_t rd_tx_word[NumReaders];
  logic rd_info_valid[NumReaders];
  tx_ptp_info_t rd_info[NumReaders];
  logic rd_end_whole[NumReaders];
  logic rd_end_bad[NumReaders];
  logic rd_end_cut[NumReaders];
  logic rd_evt_link_down[NumReaders];
  logic rd_evt_flush[NumReaders];
  logic rd_evt_vanish[NumReaders];

  assign rd_tx_ready[StreamExpress] = tx_ready;
  assign rd_tx_ready[StreamPreemptible] = pre_tx_ready;

  for (genvar reader = 0; reader < NumReaders; reader++) begin : gen_reader
    mts_egress_reader #(
        .BUF_LANES (BUF_LANES),
        .CELL_WORDS(CELL_WORDS)
    ) u_reader (
        .clk               (clk),
        .rst_n             (rst_n),
        .commit            (commit && commit_stream == mm_stream_e'(reader)),
        .commit_desc       (commit_desc),
        .commit_discard    (commit_discard),
        .flush_active      (flush_active),
        .tx_link_up        (tx_link_up),
        .meta_allow        (meta_allow[reader]),
        .meta_seq          (next_seq),
        .meta_wait         (meta_wait[reader]),
        .meta_load         (meta_load[reader]),
        .fi_req            (rd_fi_req[reader]),
        .fi_head           (rd_fi_head[reader]),
        .fi_ack            (rd_fi_ack[reader]),
        .fi_valid          (rd_fi_valid[reader]),
        .fi_data           (fi_data),
        .lk_req            (rd_lk_req[reader]),
        .lk_cell           (rd_lk_cell[reader]),
        .lk_ack            (rd_lk_ack[reader]),
        .lk_valid          (rd_lk_valid[reader]),
        .lk_next           (lk_next),
        .rel_valid         (rd_rel_valid[reader]),
        .rel_ready         (rd_rel_ready[reader]),
        .rel_head          (rd_rel_head[reader]),
        .br_req            (rd_br_req[reader]),
        .br_addr           (rd_br_addr[reader]),
        .br_ack            (rd_br_ack[reader]),
        .br_valid          (rd_br_valid[reader]),
        .br_data           (br_data),
        .br_bad            (br_bad),
        .tx_valid          (rd_tx_valid[reader]),
        .tx_ready          (rd_tx_ready[reader]),
        .tx_word           (rd_tx_word[reader]),
        .tx_info_valid     (rd_info_valid[reader]),
        .tx_info           (rd_info[reader]),
        .end_whole         (rd_end_whole[reader]),
        .end_bad           (rd_end_bad[reader]),
        .end_cut           (rd_end_cut[reader]),
        .evt_drop_link_down(rd_evt_link_down[reader]),
        .evt_drop_flush    (rd_evt_flush[reader]),
        .evt_vanish        (rd_evt_vanish[reader]),
        .busy              (reader_busy[reader])
    );
  end

  assign tx_valid = rd_tx_valid[StreamExpress];
  assign tx_word = rd_tx_word[StreamExpress];
  assign pre_tx_valid = rd_tx_valid[StreamPreemptible];
  assign pre_tx_word = rd_tx_word[StreamPreemptible];
  assign tx_info_valid = rd_info_valid[StreamExpress];
  assign tx_info = rd_info[StreamExpress];
  assign pre_tx_info_valid = rd_info_valid[StreamPreemptible];
  assign pre_tx_info = rd_info[StreamPreemptible];

  // Shared read paths
  mts_egress_share #(
      .CELL_WORDS(CELL_WORDS)
  ) u_share (
      .clk         (clk),
      .rst_n       (rst_n),
      .older       (older),
      .rd_fi_req   (rd_fi_req),
      .rd_fi_head  (rd_fi_head),
      .rd_fi_ack   (rd_fi_ack),
      .rd_fi_valid (rd_fi_valid),
      .rd_lk_req   (rd_lk_req),
      .rd_lk_cell  (rd_lk_cell),
      .rd_lk_ack   (rd_lk_ack),
      .rd_lk_valid (rd_lk_valid),
      .rd_rel_valid(rd_rel_valid),
      .rd_rel_head (rd_rel_head),
      .rd_rel_ready(rd_rel_ready),
      .rd_br_req   (rd_br_req),
      .rd_br_addr  (rd_br_addr),
      .rd_br_ack   (rd_br_ack),
      .rd_br_valid (rd_br_valid),
      .fi_req      (fi_req),
      .fi_head     (fi_head),
      .fi_ack      (fi_ack),
      .fi_valid    (fi_valid),
      .lk_req      (lk_req),
      .lk_cell     (lk_cell),
      .lk_ack      (lk_ack),
      .lk_valid    (lk_valid),
      .rel_valid   (rel_valid),
      .rel_head    (rel_head),
      .rel_ready   (rel_ready),
      .br_req      (br_req),
      .br_addr     (br_addr),
      .br_ack      (br_ack),
      .br_valid    (br_valid)
  );

  // Copies on their way to the line, per stream and in order, from the cycle their end word
  // entered the transmit FIFO to their end on the line. A copy counts in TX_FRAMES (and in
  // DROP_UNCORRECTABLE after a bad read) when it ends there, and a cut copy, already counted by
  // its flush, in neither. A transmit reset loses every copy still listed, and the ones that would
  // have counted go to DROP_LINK_DOWN. LineDepth covers the FIFO words, the editor and the MAC
  // with the shortest cut copies of three words.
  //
  // The lists take the link state a cycle late, which keeps tx_link_up off their clear, the
  // slowest input of the unit. No end word enters or leaves in the first cycle after the link
  // comes up, and an end in the first cycle after it falls is still listed and then lost.
  localparam int unsigned LineDepth = 32;
  localparam int unsigned LineW = $clog2(LineDepth);

  logic [LineDepth-1:0] line_whole[NumReaders];
  logic [LineDepth-1:0] line_bad[NumReaders];
  logic [LineW-1:0] line_write[NumReaders];
  logic [LineW-1:0] line_read[NumReaders];
  logic [LineW:0] line_count[NumReaders];
  logic [LineW:0] line_counting[NumReaders];
  logic [LineW:0] line_counting_next[NumReaders];
  logic line_push[NumReaders];
  logic line_pop[NumReaders];
  logic line_sent[NumReaders];
  logic line_sent_bad[NumReaders];
  logic [NumReaders-1:0] line_sent_q;
  logic [NumReaders-1:0] line_sent_bad_q;
  logic [LineW+1:0] line_lost;
  logic line_link_up;

  always_comb begin
    for (int reader = 0; reader < int'(NumReaders); reader++) begin
      line_push[reader] = rd_end_whole[reader] || rd_end_cut[reader];
      line_pop[reader] = tx_frame_end[reader] && line_count[reader] != '0;
      line_sent[reader] = line_pop[reader] && line_whole[reader][line_read[reader]];
      line_sent_bad[reader] = line_sent[reader] && line_bad[reader][line_read[reader]];
      line_counting_next[reader] = line_counting[reader] + (LineW + 1)'(rd_end_whole[reader]) -
          (LineW + 1)'(line_sent[reader]);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int reader = 0; reader < int'(NumReaders); reader++) begin
        line_whole[reader] <= '0;
        line_bad[reader] <= '0;
        line_write[reader] <= '0;
        line_read[reader] <= '0;
        line_count[reader] <= '0;
        line_counting[reader] <= '0;
      end
      line_sent_q <= '0;
      line_sent_bad_q <= '0;
      line_lost <= '0;
      line_link_up <= 1'b0;
    end else if (!line_link_up) begin
      line_link_up <= tx_link_up;
      for (int reader = 0; reader < int'(NumReaders); reader++) begin
        line_write[reader] <= '0;
        line_read[reader] <= '0;
        line_count[reader] <= '0;
        line_counting[reader] <= '0;
      end
      for (int reader = 0; reader < int'(NumReaders); reader++) begin
        line_sent_q[reader] <= line_sent[reader];
        line_sent_bad_q[reader] <= line_sent_bad[reader];
      end
      line_lost <= (LineW + 2)'(line_counting_next[0]) + (LineW + 2)'(line_counting_next[1]);
    end else begin
      line_link_up <= tx_link_up;
      for (int reader = 0; reader < int'(NumReaders); reader++) begin
        line_sent_q[reader] <= line_sent[reader];
        line_sent_bad_q[reader] <= line_sent_bad[reader];
        if (line_push[reader]) begin
          line_whole[reader][line_write[reader]] <= rd_end_whole[reader];
          line_bad[reader][line_write[reader]] <= rd_end_bad[reader];
          line_write[reader] <= line_write[reader] + 1'b1;
        end
        if (line_pop[reader]) line_read[reader] <= line_read[reader] + 1'b1;
        line_count[reader] <= line_count[reader] + (LineW + 1)'(line_push[reader]) -
            (LineW + 1)'(line_pop[reader]);
        line_counting[reader] <= line_counting_next[reader];
      end
      line_lost <= '0;
    end
  end

  // Events for the counters, one per cycle of each kind. Events that meet wait in a count, and
  // the copies lost at a transmit reset enter the link-down count all at once.
  localparam int unsigned NumEvents = 4;
  localparam int unsigned PendingW = LineW + 3;
  logic [PendingW-1:0] event_in[NumEvents];
  logic [NumEvents-1:0] event_out;
  logic [PendingW-1:0] event_pending[NumEvents];

  always_comb begin
    event_in[0] = PendingW'(line_sent_q[0]) + PendingW'(line_sent_q[1]);
    event_in[1] = PendingW'(rd_evt_link_down[0]) + PendingW'(rd_evt_link_down[1]) +
        PendingW'(line_lost);
    event_in[2] = PendingW'(rd_evt_flush[0]) + PendingW'(rd_evt_flush[1]);
    event_in[3] = PendingW'(line_sent_bad_q[0]) + PendingW'(line_sent_bad_q[1]);
    for (int kind = 0; kind < int'(NumEvents); kind++) begin
      event_out[kind] = event_pending[kind] != '0 || event_in[kind] != '0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int kind = 0; kind < int'(NumEvents); kind++) event_pending[kind] <= '0;
    end else begin
      for (int kind = 0; kind < int'(NumEvents); kind++) begin
        event_pending[kind] <= event_pending[kind] + event_in[kind] - PendingW'(event_out[kind]);
      end
    end
  end

  assign evt_tx_frame = event_out[0];
  assign evt_drop_link_down = event_out[1];
  assign evt_drop_flush = event_out[2];
  assign evt_uncorrectable = event_out[3];

  // Stream of every class. A change of MM_CLASS_PREEMPT blocks the class at once, and applies
  // when every copy that was in the old stream at the change has ended on the line or was
  // dropped before reaching it. We count the copies per stream rather than per class, so a
  // change may wait for copies of other classes committed before it as well.
  //
  // A line end and the drop of a fresh copy can meet in one cycle, so a stream can lose two
  // copies at once. Ends come in commit order and always count, but a dropped copy is the newest
  // of its stream and counts for a waiting class only if it was in the reader at the change, so
  // each class keeps a flag for that copy until it loads its metadata word or is dropped.
  localparam int unsigned DoneW = 2;

  logic [OutstandingW-1:0] outstanding[NumReaders];
  logic [OutstandingW-1:0] outstanding_next[NumReaders];
  logic [DoneW-1:0] stream_done[NumReaders];
  logic [NumReaders-1:0] stream_commit;
  logic [NumReaders-1:0] unstarted;
  logic [NumReaders-1:0] unstarted_next;
  logic [NumTc-1:0] change_pending;
  logic [OutstandingW-1:0] change_wait[NumTc];
  logic [NumTc-1:0] change_unstarted;

  always_comb begin
    logic [OutstandingW:0] count;
    for (int reader = 0; reader < int'(NumReaders); reader++) begin
      stream_commit[reader] = commit && !commit_discard && commit_stream == mm_stream_e'(reader);
      stream_done[reader] = DoneW'(tx_frame_end[reader]) + DoneW'(rd_evt_vanish[reader]);
      unstarted_next[reader] = stream_commit[reader] ||
          (unstarted[reader] && !meta_load[reader] && !rd_evt_vanish[reader]);
      count = {1'b0, outstanding[reader]} + (OutstandingW + 1)'(stream_commit[reader]);
      if (count < (OutstandingW + 1)'(stream_done[reader])) outstanding_next[reader] = '0;
      else if (count - (OutstandingW + 1)'(stream_done[reader]) > {1'b0, {OutstandingW{1'b1}}})
        outstanding_next[reader] = '1;
      else
        outstanding_next[reader] = OutstandingW'(count - (OutstandingW + 1)'(stream_done[reader]));
    end
  end

  assign class_blocked = class_preempt ^ class_stream;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      class_stream <= '0;
      change_pending <= '0;
      change_unstarted <= '0;
      unstarted <= '0;
      for (int reader = 0; reader < int'(NumReaders); reader++) outstanding[reader] <= '0;
      for (int tc = 0; tc < int'(NumTc); tc++) change_wait[tc] <= '0;
    end else if (!tx_link_up) begin
      // The port side drops the copies of both streams while its transmit domain is in reset
      class_stream <= class_preempt;
      change_pending <= '0;
      change_unstarted <= '0;
      unstarted <= '0;
      for (int reader = 0; reader < int'(NumReaders); reader++) outstanding[reader] <= '0;
      for (int tc = 0; tc < int'(NumTc); tc++) change_wait[tc] <= '0;
    end else begin
      unstarted <= unstarted_next;
      for (int reader = 0; reader < int'(NumReaders); reader++) begin
        outstanding[reader] <= outstanding_next[reader];
      end
      for (int tc = 0; tc < int'(NumTc); tc++) begin
        logic [DoneW-1:0] done;
        done = DoneW'(tx_frame_end[class_stream[tc]]) +
            DoneW'(rd_evt_vanish[class_stream[tc]] && change_unstarted[tc]);
        if (!class_blocked[tc]) begin
          change_pending[tc] <= 1'b0;
        end else if (!change_pending[tc]) begin
          change_pending[tc] <= 1'b1;
          change_wait[tc] <= outstanding_next[class_stream[tc]];
          change_unstarted[tc] <= unstarted_next[class_stream[tc]];
        end else if (change_wait[tc] == '0) begin
          class_stream[tc]   <= class_preempt[tc];
          change_pending[tc] <= 1'b0;
        end else begin
          change_wait[tc] <= change_wait[tc] > OutstandingW'(done) ?
              change_wait[tc] - OutstandingW'(done) : '0;
          if (meta_load[class_stream[tc]] || rd_evt_vanish[class_stream[tc]])
            change_unstarted[tc] <= 1'b0;
        end
      end
    end
  end

  assign deq_valid = commit;
  assign deq_tc = commit_tc;
  assign idle = !reader_busy[StreamExpress] && !reader_busy[StreamPreemptible] && !commit;

`ifndef SYNTHESIS
  assert property (@(posedge clk) disable iff (!rst_n) deq_valid |-> head_valid[deq_tc])
  else $error("port %0d dequeued class %0d with no head", PORT, deq_tc);

  assert property (@(posedge clk) disable iff (!rst_n) deq_valid |-> !reader_busy[commit_stream])
  else $error("port %0d committed while its reader was busy", PORT);

  assert property (@(posedge clk) disable iff (!rst_n) deq_valid |-> core_ready)
  else $error("port %0d committed before the core was ready", PORT);

  assert property (@(posedge clk) disable iff (!rst_n)
                   !(meta_load[StreamExpress] && meta_load[StreamPreemptible]))
  else $error("port %0d loaded two metadata words in one cycle", PORT);

  for (genvar kind = 0; kind < NumEvents; kind++) begin : gen_event_check
    assert property (@(posedge clk) disable iff (!rst_n) event_pending[kind] != '1)
    else $error("port %0d event merge overflow", PORT);
  end

  for (genvar reader = 0; reader < NumReaders; reader++) begin : gen_count_check
    assert property (@(posedge clk) disable iff (!rst_n)
                     tx_link_up |-> {1'b0, outstanding[reader]} +
                         (OutstandingW + 1)'(stream_commit[reader]) >=
                         (OutstandingW + 1)'(stream_done[reader]))
    else $error("port %0d frame end of stream %0d with no copy outstanding", PORT, reader);

    // The list of copies on their way to the line never overflows, and every end on the line
    // has its copy listed
    assert property (@(posedge clk) disable iff (!rst_n)
                     line_push[reader] |-> line_count[reader] != (LineW + 1)'(LineDepth))
    else $error("port %0d stream %0d lists too many copies on their way to the line", PORT, reader);

    assert property (@(posedge clk) disable iff (!rst_n)
                     tx_link_up && tx_frame_end[reader] |-> line_count[reader] != '0)
    else $error("port %0d stream %0d frame end with no copy listed", PORT, reader);

    // A dropped copy is the one in the reader, which has not loaded its metadata word
    assert property (@(posedge clk) disable iff (!rst_n)
                     tx_link_up && rd_evt_vanish[reader] |-> unstarted[reader])
    else $error("port %0d stream %0d dropped a copy that had started", PORT, reader);
  end
`endif

endmodule
