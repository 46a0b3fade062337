// Transmit frame editor, both variants on 64-bit words
//
// The reader (mts_tx_editor_reader) re-checks each frame's stored FCS and repacks its bytes with
// the R-TAG edit and the padding into the edit buffer. A frame is committed into a fixed-delay
// path of PATH_CYCLES cycles once enough of it is buffered that the path can never run dry, and
// words enter that path at exactly the pace at which the MAC pulls them. While a word crosses the
// path the egress stamp comes back, and the correctionField sum, the UDP checksum clear and the
// abort of a frame that failed its re-check are applied as it leaves. A frame waits for the merge
// sublayer's grant before its commit. In the preemptible instance (PAUSABLE) the path is a queue
// that the merge sublayer pulls, so it can pause while the frame is cut.
module mts_tx_editor
  import mts_pkg::*;
  import mts_mac_pkg::*;
  import mts_tx_editor_pkg::*;
#(
    // 0: GMII, a word every 8 cycles; 1: XGMII, a word every cycle
    parameter bit          XGMII            = 1'b0,
    // Cycles from the commit to the MAC's pull of the first word; commit_event is high in the
    // cycle after the commit
    parameter int unsigned PATH_CYCLES      = EditPathCycles,
    // Bound on the egress stamp's round trip, in cycles from the commit
    parameter int unsigned STAMP_ROUND_TRIP = StampRoundTripMax,
    // Transmit FIFO words needed at commit, see the release rule below
    parameter int unsigned RELEASE_WORDS    = 8,
    parameter int unsigned LEVEL_W          = 6,
    // 1: the path pauses while the MAC pulls no word (preemptible stream)
    parameter bit          PAUSABLE         = 1'b0
) (
    input logic tx_clk,
    /* verilator lint_off SYNCASYNCNET */
    // The assertions' disable iff reads the reset as well, never a flop.
    input logic tx_rst_n,
    /* verilator lint_on SYNCASYNCNET */

    input logic link_up,

    input  logic                   fifo_valid,
    output logic                   fifo_ready,
    input  tx_word_t               fifo_word,
    input  logic     [LEVEL_W-1:0] fifo_level,
    // A last word or a metadata word is in the FIFO
    input  logic                   fifo_end,

    // Start request of the head frame, granted by the merge sublayer
    output logic                  start_request,
    output logic [CommitSeqW-1:0] start_seq,
    output logic [      LenW-1:0] start_wire,
    output logic [      LenW-1:0] start_bytes,
    output logic                  idle,
    input  logic                  start_grant,

    output logic commit_event,

    input logic                 egress_stamp_valid,
    input logic [ResStampW-1:0] egress_stamp,

    output logic      mac_valid,
    input  logic      mac_ready,
    output mac_word_t mac_word
);

  // Release rule. A frame is committed when its first edited word heads the edit buffer, the
  // buffer holds EditLead words of it (or all of them), and the edit buffer and the transmit FIFO
  // together hold EditLead + RELEASE_WORDS words (or the FIFO holds every stored word of the frame
  // not yet read). Edited word j needs at most j + 1 stored words, one more after a strip, and one
  // more for the last word of a copy without an insert, because that word waits for the last
  // stored word, which may hold only stored FCS bytes (an unedited 1,025-byte copy takes 129 stored
  // words for 128 edited ones, a stripped one 129 for 127). So the reader needs at most two stored
  // words beyond one per edited word. The words in hand cover a fill pause of up to RELEASE_WORDS
  // word times, and the FIFO fills at 1.7 times line rate or more, whose surplus pays the two
  // extra words. The copies whose last stored word holds only FCS bytes are the tightest case, and
  // at exactly 1.7 times line rate they still leave two word times to spare beyond the pause.
  // Edited words beyond the lead count like FIFO words, because the reader has already taken
  // their stored words out of the FIFO.
  //
  // A copy cut by a flush, or cut short at its source, brings fewer words than its length says,
  // so we also release once its end word (its last word, or the next frame's metadata word) is in
  // the FIFO. It then needs no more fill.
  localparam int unsigned EditDepth = XGMII ? 8 : 4;
  localparam int unsigned EditLead = XGMII ? 5 : 2;

  // Cycles between a frame's feeds: the first word goes in at the commit, word j at
  // FeedFirst + FeedStep * j, so that word j reaches the MAC exactly when it pulls word j.
  localparam int unsigned FeedStep = XGMII ? 1 : 8;
  localparam int unsigned FeedFirst = XGMII ? 0 : 8;
  localparam int unsigned SumCycles = 4;

  // The earliest correctionField starts in edited word 2 (offset 22), and its sum must be ready
  // when that word leaves the path.
  localparam int unsigned CorrFeedMin = FeedFirst + 2 * FeedStep;
  localparam int unsigned PathSlots = XGMII ? 2 ** $clog2(PATH_CYCLES) : 4;
  localparam int unsigned SlotW = $clog2(PathSlots);

  if (PATH_CYCLES + CorrFeedMin < STAMP_ROUND_TRIP + SumCycles + 1) begin : gen_path_check
    $error("PATH_CYCLES is too short for the egress stamp round trip");
  end
  if (!XGMII && PATH_CYCLES < FeedStep + SumCycles + 2) begin : gen_gmii_check
    $error("PATH_CYCLES is too short for the correctionField of the GMII variant");
  end

  localparam int unsigned CtxCount = 4;

  typedef struct packed {
    edit_word_t word;
    logic underrun;
    logic [1:0] seq;
    logic [WordW-1:0] index;
  } path_word_t;

  // ---------------------------------------------------------------------------------------------
  // Reader, re-check and edit buffer

  logic [1:0] info_count;
  edit_info_t info_head;
  logic info_pop;
  logic reading_data;
  logic [WordW-1:0] stored_left;
  logic [$clog2(EditDepth):0] edit_count;
  edit_word_t edit_head;
  logic edit_tail_last;
  logic edit_pop;
  logic [2:0] result_count;
  logic result_head;
  logic result_pop;

  mts_tx_editor_reader #(
      .XGMII     (XGMII),
      .EDIT_DEPTH(EditDepth)
  ) u_reader (
      .tx_clk        (tx_clk),
      .tx_rst_n      (tx_rst_n),
      .link_up       (link_up),
      .fifo_valid    (fifo_valid),
      .fifo_ready    (fifo_ready),
      .fifo_word     (fifo_word),
      .info_count    (info_count),
      .info_head     (info_head),
      .info_pop      (info_pop),
      .reading_data  (reading_data),
      .stored_left   (stored_left),
      .edit_count    (edit_count),
      .edit_head     (edit_head),
      .edit_tail_last(edit_tail_last),
      .edit_pop      (edit_pop),
      .result_count  (result_count),
      .result_head   (result_head),
      .result_pop    (result_pop)
  );

  // ---------------------------------------------------------------------------------------------
  // Commit and feed

  logic [LenW-1:0] gap_timer;
  logic feeding;
  logic [WordW-1:0] feed_index;
  logic [3:0] feed_timer;
  logic feed_drop;
  logic feed_now;
  logic feed_underrun;
  logic [1:0] commit_seq;
  logic [1:0] sum_seq;
  logic [1:0] feed_seq;
  logic [2:0] ctx_used;
  logic commit;
  logic enough_buffered;
  logic [LEVEL_W:0] in_hand;
  logic enough_stored;
  logic path_room;

  assign enough_buffered = edit_count >= ($clog2(
      EditDepth
  ) + 1)'(EditLead) || (edit_count != '0 && edit_tail_last);
  assign in_hand = (LEVEL_W + 1)'(fifo_level) + (LEVEL_W + 1)'(edit_count);
  assign enough_stored = fifo_end || (stored_left < WordW'(RELEASE_WORDS)
      ? fifo_level >= LEVEL_W'(stored_left) : in_hand >= (LEVEL_W + 1)'(EditLead + RELEASE_WORDS));

  // The reader is still on the head frame only when it is the one frame announced
  assign start_request = link_up && info_count != '0 && !feeding && gap_timer == '0
      && edit_count != '0 && edit_head.first && !feed_drop && enough_buffered
      && ctx_used < 3'(CtxCount - 1) && 2'(commit_seq - sum_seq) != 2'd3
      && (info_count == 2'd2 || !reading_data || enough_stored);
  assign start_seq = info_head.commit_seq;
  assign start_wire = info_head.wire_cycles;
  assign start_bytes = info_head.bytes;
  assign idle = !fifo_valid && info_count == '0;
  assign commit = start_request && start_grant;
  assign info_pop = commit;

  assign feed_now = commit || (feeding && feed_timer == '0 && path_room);
  assign feed_underrun = feed_now && edit_count == '0;
  assign edit_pop = edit_count != '0 && (feed_now || feed_drop);

  always_ff @(posedge tx_clk or negedge tx_rst_n) begin
    if (!tx_rst_n) begin
      gap_timer <= '0;
      feeding <= 1'b0;
      feed_index <= '0;
      feed_timer <= '0;
      feed_drop <= 1'b0;
      feed_seq <= '0;
      commit_seq <= '0;
      commit_event <= 1'b0;
    end else if (!link_up) begin
      gap_timer <= '0;
      feeding <= 1'b0;
      feed_index <= '0;
      feed_timer <= '0;
      feed_drop <= 1'b0;
      commit_event <= 1'b0;
    end else begin
      commit_event <= 1'b0;
      if (gap_timer != '0) gap_timer <= gap_timer - 1'b1;
      if (feeding && feed_timer != '0) feed_timer <= feed_timer - 1'b1;

      if (commit) begin
        commit_event <= 1'b1;
        gap_timer <= info_head.wire_cycles - 1'b1;
        feed_seq <= commit_seq;
        commit_seq <= commit_seq + 1'b1;
        feeding <= !edit_head.last;
        feed_index <= WordW'(1);
        feed_timer <= 4'(FeedFirst + FeedStep - 1);
      end else if (feed_now) begin
        feed_index <= feed_index + 1'b1;
        feed_timer <= 4'(FeedStep - 1);
        if (feed_underrun || edit_head.last) feeding <= 1'b0;
      end

      // After an underrun the rest of the frame is dropped from the edit buffer
      if (feed_underrun) feed_drop <= 1'b1;
      if (feed_drop && edit_count != '0 && edit_head.last) feed_drop <= 1'b0;
    end
  end

  // The underrun word closes the frame, so the feed stops with it
  path_word_t feed_word;

  always_comb begin
    feed_word = '0;
    feed_word.word = edit_head;
    feed_word.seq = commit ? commit_seq : feed_seq;
    feed_word.index = commit ? '0 : feed_index;
    if (feed_underrun) begin
      feed_word.underrun = 1'b1;
      feed_word.word.first = commit;
      feed_word.word.last = 1'b1;
      feed_word.word.bytes_m1 = 3'd7;
      feed_word.word.data = '0;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Per-frame contexts, indexed by commit order

  logic [CtxCount-1:0] ctx_ptp;
  logic [CtxCount-1:0] ctx_udp;
  logic [CtxCount-1:0][WordW-1:0] ctx_corr_word;
  logic [CtxCount-1:0][2:0] ctx_corr_lane;
  logic [CtxCount-1:0][WordW-1:0] ctx_udp_word;
  logic [CtxCount-1:0][2:0] ctx_udp_lane;
  logic [CtxCount-1:0][ResStampW-1:0] ctx_ingress;
  logic [CtxCount-1:0][63:0] ctx_field;
  logic [CtxCount-1:0] ctx_captured;
  logic [CtxCount-1:0][63:0] ctx_sum;
  logic [CtxCount-1:0] ctx_sum_valid;
  logic [63:0] capture_high;

  // correctionField bytes of the word fed now, most significant byte first
  logic feed_valid;
  logic [WordW-1:0] feed_word_index;
  logic [1:0] feed_word_seq;
  logic capture_first;
  logic capture_second;
  logic [127:0] capture_window;
  logic [63:0] capture_field;

  assign feed_valid = feed_now && link_up;
  assign feed_word_index = feed_word.index;
  assign feed_word_seq = feed_word.seq;
  assign capture_first = feed_valid && ctx_ptp[feed_word_seq]
      && feed_word_index == ctx_corr_word[feed_word_seq] && !commit;
  assign capture_second = feed_valid && ctx_ptp[feed_word_seq] && !commit
      && ((ctx_corr_lane[feed_word_seq] == '0 && capture_first)
          || (ctx_corr_lane[feed_word_seq] != '0
              && feed_word_index == ctx_corr_word[feed_word_seq] + 1'b1));
  assign capture_window = ctx_corr_lane[feed_word_seq] == '0
      ? {64'd0, feed_word.word.data} : {feed_word.word.data, capture_high};

  always_comb begin
    logic [63:0] bytes;
    bytes = 64'(capture_window >> (8 * ctx_corr_lane[feed_word_seq]));
    for (int i = 0; i < 8; i++) capture_field[8*i+:8] = bytes[8*(7-i)+:8];
  end

  // Sum: egress stamp minus ingress stamp modulo 2^48, added to the field modulo 2^64
  logic [ResStampW-1:0] stamp_word[2];
  logic [1:0] stamp_count;
  logic sum_start;
  logic [SumCycles-1:0] sum_stage;
  logic [63:0] sum_field;
  logic [ResStampW-1:0] sum_egress;
  logic [ResStampW-1:0] sum_ingress;
  logic [32:0] diff_low;
  logic [15:0] diff_high;
  logic [32:0] total_low;

  assign sum_start = sum_stage == '0 && stamp_count != '0 && sum_seq != commit_seq
      && ctx_captured[sum_seq];

  always_ff @(posedge tx_clk) begin
    if (sum_start) begin
      sum_field   <= ctx_field[sum_seq];
      sum_egress  <= stamp_word[0];
      sum_ingress <= ctx_ingress[sum_seq];
    end
    if (sum_stage[0]) diff_low <= {1'b0, sum_egress[31:0]} - {1'b0, sum_ingress[31:0]};
    if (sum_stage[1]) diff_high <= sum_egress[47:32] - sum_ingress[47:32] - 16'(diff_low[32]);
    if (sum_stage[2]) total_low <= {1'b0, sum_field[31:0]} + {1'b0, diff_low[31:0]};
  end

  // Output side
  logic [PATH_CYCLES-1:0] marker;
  path_word_t [PathSlots-1:0] path_slot;
  logic [SlotW-1:0] path_write;
  logic [SlotW-1:0] path_read;
  path_word_t out_word;
  logic out_pop;
  logic out_late;
  logic out_frame_late;
  logic out_corr_high;
  logic out_corr_low;
  logic out_udp;
  logic [1:0] out_frame;

  logic [SlotW:0] path_count;
  logic path_ready;

  assign path_ready = PAUSABLE ? path_count != '0 : marker[PATH_CYCLES-1];
  assign out_pop = PAUSABLE ? path_ready && mac_ready : path_ready;
  assign path_room = !PAUSABLE || path_count != (SlotW + 1)'(PathSlots) || out_pop;
  assign out_word = path_slot[path_read];
  assign out_frame = out_word.seq;
  assign out_corr_high = ctx_ptp[out_frame] && out_word.index == ctx_corr_word[out_frame];
  assign out_corr_low = ctx_ptp[out_frame] && ctx_corr_lane[out_frame] != '0
      && out_word.index == ctx_corr_word[out_frame] + 1'b1;
  assign out_udp = ctx_udp[out_frame] && out_word.index == ctx_udp_word[out_frame];
  assign out_late = out_pop && (out_corr_high || out_corr_low) && !ctx_sum_valid[out_frame];
  // A frame cut by an underrun can leave before its re-check result, which is then dropped
  logic [1:0] result_debt;

  assign result_pop = result_count != '0 && ((out_pop && out_word.word.last) || result_debt != '0);

  always_ff @(posedge tx_clk or negedge tx_rst_n) begin
    if (!tx_rst_n) begin
      ctx_ptp <= '0;
      ctx_udp <= '0;
      ctx_captured <= '0;
      ctx_sum_valid <= '0;
      ctx_used <= '0;
      result_debt <= '0;
      sum_seq <= '0;
      sum_stage <= '0;
      stamp_count <= '0;
      marker <= '0;
      path_write <= '0;
      path_read <= '0;
      path_count <= '0;
      out_frame_late <= 1'b0;
    end else if (!link_up) begin
      ctx_ptp <= '0;
      ctx_udp <= '0;
      ctx_captured <= '0;
      ctx_sum_valid <= '0;
      ctx_used <= '0;
      result_debt <= '0;
      sum_seq <= commit_seq;
      sum_stage <= '0;
      stamp_count <= '0;
      marker <= '0;
      path_write <= '0;
      path_read <= '0;
      path_count <= '0;
      out_frame_late <= 1'b0;
    end else begin
      // Contexts
      ctx_used <= ctx_used + 3'(commit) - 3'(out_pop && out_word.word.last);
      if (out_pop && out_word.word.last && result_count == '0) result_debt <= result_debt + 1'b1;
      else if (result_pop && !(out_pop && out_word.word.last)) result_debt <= result_debt - 1'b1;
      if (commit) begin
        ctx_ptp[commit_seq] <= info_head.ptp_kind != PtpNone;
        ctx_udp[commit_seq] <= info_head.ptp_kind == PtpUdp;
        ctx_captured[commit_seq] <= info_head.ptp_kind == PtpNone;
        ctx_sum_valid[commit_seq] <= 1'b0;
      end
      // A copy cut ahead of its correctionField still takes its stamp, so later sums stay in order
      if (capture_second || (feed_valid && feed_word.word.last)) begin
        ctx_captured[feed_word_seq] <= 1'b1;
      end

      // Stamps in commit order
      stamp_count <= stamp_count + 2'(egress_stamp_valid) - 2'(sum_start);
      sum_stage   <= {sum_stage[SumCycles-2:0], sum_start};
      if (sum_stage[SumCycles-1]) begin
        ctx_sum_valid[sum_seq] <= 1'b1;
        sum_seq <= sum_seq + 1'b1;
      end

      // Path
      marker <= {marker[PATH_CYCLES-2:0], feed_valid};
      if (feed_valid) path_write <= path_write + 1'b1;
      if (out_pop) path_read <= path_read + 1'b1;
      path_count <= path_count + (SlotW + 1)'(feed_valid) - (SlotW + 1)'(out_pop);

      if (out_pop) begin
        if (out_word.word.last) begin
          out_frame_late <= 1'b0;
        end else if (out_late) begin
          out_frame_late <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge tx_clk) begin
    if (egress_stamp_valid) begin
      if (stamp_count == 2'd0 || (stamp_count == 2'd1 && sum_start)) stamp_word[0] <= egress_stamp;
      else stamp_word[1] <= egress_stamp;
    end
    if (sum_start && stamp_count == 2'd2) stamp_word[0] <= stamp_word[1];
    if (sum_stage[SumCycles-1]) begin
      ctx_sum[sum_seq] <= {
        sum_field[63:32] + {16'd0, diff_high} + 32'(total_low[32]), total_low[31:0]
      };
    end
    if (commit) begin
      ctx_corr_word[commit_seq] <= info_head.corr_word;
      ctx_corr_lane[commit_seq] <= info_head.corr_lane;
      ctx_udp_word[commit_seq]  <= info_head.udp_word;
      ctx_udp_lane[commit_seq]  <= info_head.udp_lane;
      ctx_ingress[commit_seq]   <= info_head.ingress;
    end
    if (capture_first) capture_high <= feed_word.word.data;
    if (capture_second) ctx_field[feed_word_seq] <= capture_field;
    if (feed_valid) path_slot[path_write] <= feed_word;
  end

  // Patches as the word leaves
  always_comb begin
    logic [ 63:0] field_bytes;
    logic [127:0] patch;
    logic [127:0] patch_mask;
    for (int i = 0; i < 8; i++) field_bytes[8*i+:8] = ctx_sum[out_frame][8*(7-i)+:8];
    patch = {64'd0, field_bytes} << (8 * ctx_corr_lane[out_frame]);
    patch_mask = {64'd0, {64{1'b1}}} << (8 * ctx_corr_lane[out_frame]);

    mac_word = '0;
    mac_word.first = out_word.word.first;
    mac_word.last = out_word.word.last;
    mac_word.bytes_m1 = out_word.word.bytes_m1;
    mac_word.data = out_word.word.data;
    if (ctx_sum_valid[out_frame] && out_corr_high) begin
      mac_word.data = (mac_word.data & ~patch_mask[63:0]) | patch[63:0];
    end
    if (ctx_sum_valid[out_frame] && out_corr_low) begin
      mac_word.data = (mac_word.data & ~patch_mask[127:64]) | patch[127:64];
    end
    if (out_udp) mac_word.data = mac_word.data & ~(64'hFFFF << (8 * ctx_udp_lane[out_frame]));
    mac_word.aborted = out_word.word.last
        && (out_word.underrun || out_frame_late || out_late || result_count == '0 || result_head);
  end

  assign mac_valid = path_ready;

`ifndef SYNTHESIS
  property p_fifo_held;
    @(posedge tx_clk) disable iff (!tx_rst_n || !link_up)
      fifo_valid && !fifo_ready |=> fifo_valid && $stable(
        fifo_word
    );
  endproperty

  // The stored bytes reach the edit buffer in time, so the path never runs dry
  property p_no_underrun;
    @(posedge tx_clk) disable iff (!tx_rst_n || !link_up) feed_now |-> !feed_underrun;
  endproperty

  // Every commit gets its stamp within the bound, so every sum is ready when its word leaves
  property p_sum_in_time;
    @(posedge tx_clk) disable iff (!tx_rst_n || !link_up) out_pop |-> !out_late;
  endproperty

  property p_result_ready;
    @(posedge tx_clk) disable iff (!tx_rst_n || !link_up)
      out_pop && out_word.word.last |-> result_count != '0;
  endproperty

  property p_stamp_expected;
    @(posedge tx_clk) disable iff (!tx_rst_n || !link_up)
      egress_stamp_valid |-> stamp_count != 2'd2;
  endproperty

  property p_path_room;
    @(posedge tx_clk) disable iff (!tx_rst_n || !link_up)
      feed_valid |-> PAUSABLE ? path_count != (SlotW + 1)'(PathSlots) || out_pop
          : path_write + 1'b1 != path_read || !out_pop;
  endproperty

  // A cut copy never outgrows the whole copy
  logic [LenW-1:0] feed_bytes;

  always_ff @(posedge tx_clk) if (commit) feed_bytes <= info_head.bytes;

  property p_feed_in_length;
    @(posedge tx_clk) disable iff (!tx_rst_n || !link_up)
      feed_valid && !commit |-> {feed_index, 3'd0} < feed_bytes;
  endproperty

  // A commit only on a grant
  property p_commit_granted;
    @(posedge tx_clk) disable iff (!tx_rst_n || !link_up) commit |-> start_grant && start_request;
  endproperty

  a_commit_granted :
  assert property (p_commit_granted);

  // The MAC takes every word of a fixed path in the cycle it leaves
  if (!PAUSABLE) begin : gen_fixed_path_check
    property p_mac_takes;
      @(posedge tx_clk) disable iff (!tx_rst_n || !link_up) mac_valid |-> mac_ready;
    endproperty

    a_mac_takes :
    assert property (p_mac_takes);
  end

  a_fifo_held :
  assert property (p_fifo_held);
  a_no_underrun :
  assert property (p_no_underrun);
  a_sum_in_time :
  assert property (p_sum_in_time);
  a_result_ready :
  assert property (p_result_ready);
  a_stamp_expected :
  assert property (p_stamp_expected);
  a_path_room :
  assert property (p_path_room);
  a_feed_in_length :
  assert property (p_feed_in_length);
`endif

endmodule
