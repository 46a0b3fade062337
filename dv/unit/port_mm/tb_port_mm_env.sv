`timescale 1ps / 1ps
// One variant of the port testbench: core-side feeds, link partner, line monitor and the model
module tb_port_mm_env
  import mts_pkg::*;
  import mts_mac_pkg::*;
  import tb_port_mm_pkg::*;
#(
    parameter bit XGMII = 1'b0
) (
    output logic done,
    output int   errors
);
  localparam real LinePeriod = XGMII ? 6400.0 : 8000.0;
  localparam real OctetTime = XGMII ? 800.0 : 8000.0;
  localparam int EventToSfd = XGMII ? XgmiiTxEventToSfd : GmiiTxEventToSfd;
  localparam int Variant = XGMII ? 1 : 0;
  localparam int MaxFrames = 2048;
  localparam int MaxErrors = 200;
  localparam int DelayFrameBytes = 128;
  // Clock crossing jitter allowed on top of B, in transmit cycles
  localparam int DelaySlackCycles = 3;
  // Core cycles after a port reset asserts before its ports must refuse transfers
  localparam int ResetRefuseCycles = 24;
  localparam string Name = XGMII ? "payload" : "bus";

  // Clocks and resets
  logic clk = 0;
  logic tx_clk = 0;
  logic rx_clk = 0;
  logic rst_n = 0;
  logic tx_rst_n = 0;
  logic rx_rst_n = 0;

  always #938 clk = ~clk;
  initial begin
    #1300;
    forever #(LinePeriod / 2) tx_clk = ~tx_clk;
  end
  initial begin
    #2100;
    forever #(LinePeriod / 2) rx_clk = ~rx_clk;
  end

  // Device under test
  logic rx_valid;
  logic rx_ready = 1;
  rx_word_t rx_word;
  logic rx_link_up;
  logic rx_event;
  logic rx_event_lane4;
  logic tx_valid = 0;
  logic tx_ready;
  tx_word_t tx_word = '0;
  logic tx_link_up;
  logic tx_event;
  logic tx_ret_valid = 0;
  logic [ResStampW-1:0] tx_ret_stamp = '0;
  logic pre_rx_valid;
  logic pre_rx_ready = 1;
  rx_word_t pre_rx_word;
  logic pre_rx_event;
  logic pre_rx_event_lane4;
  logic pre_tx_valid = 0;
  logic pre_tx_ready;
  tx_word_t pre_tx_word = '0;
  logic pre_tx_event;
  logic pre_tx_ret_valid = 0;
  logic [ResStampW-1:0] pre_tx_ret_stamp = '0;
  logic [NumStreamsPerPort-1:0] tx_frame_end;
  mm_cfg_t mm_cfg = '{
      p_enable: 1'b0,
      verify_disable: 1'b0,
      verify_time_ms: 8'd1,
      add_frag_size: 2'd0
  };
  logic mm_hold = 0;
  mm_status_t mm_status;
  mm_count_t mm_count;
  logic [63:0] phy_rxd = XGMII ? {8{8'h07}} : '0;
  logic [7:0] phy_rxc = XGMII ? 8'hFF : 8'h00;
  logic [63:0] phy_txd;
  logic [7:0] phy_txc;

  mts_port #(
      .XGMII(XGMII)
  ) u_dut (
      .clk               (clk),
      .rst_n             (rst_n),
      .rx_valid          (rx_valid),
      .rx_ready          (rx_ready),
      .rx_word           (rx_word),
      .rx_link_up        (rx_link_up),
      .rx_event          (rx_event),
      .rx_event_lane4    (rx_event_lane4),
      .tx_valid          (tx_valid),
      .tx_ready          (tx_ready),
      .tx_word           (tx_word),
      .tx_link_up        (tx_link_up),
      .tx_event          (tx_event),
      .tx_ret_valid      (tx_ret_valid),
      .tx_ret_stamp      (tx_ret_stamp),
      .pre_rx_valid      (pre_rx_valid),
      .pre_rx_ready      (pre_rx_ready),
      .pre_rx_word       (pre_rx_word),
      .pre_rx_event      (pre_rx_event),
      .pre_rx_event_lane4(pre_rx_event_lane4),
      .pre_tx_valid      (pre_tx_valid),
      .pre_tx_ready      (pre_tx_ready),
      .pre_tx_word       (pre_tx_word),
      .pre_tx_event      (pre_tx_event),
      .pre_tx_ret_valid  (pre_tx_ret_valid),
      .pre_tx_ret_stamp  (pre_tx_ret_stamp),
      .tx_frame_end      (tx_frame_end),
      .mm_cfg            (mm_cfg),
      .mm_hold           (mm_hold),
      .mm_status         (mm_status),
      .mm_count          (mm_count),
      .rx_clk            (rx_clk),
      .rx_rst_n          (rx_rst_n),
      .phy_rxd           (phy_rxd),
      .phy_rxc           (phy_rxc),
      .tx_clk            (tx_clk),
      .tx_rst_n          (tx_rst_n),
      .phy_txd           (phy_txd),
      .phy_txc           (phy_txc)
  );

  int line_handle;
  int rx_handle;
  int pcap_handle = -1;
  longint core_cycle = 0;
  always @(posedge clk) core_cycle <= core_cycle + 1;

  task automatic fail(input string message);
    errors++;
    if (errors <= MaxErrors) $error("%s: %s", Name, message);
  endtask

  // Frames committed to the port, in commit order
  byte frame_bytes[MaxFrames][$];
  int frame_stream[MaxFrames];
  int frame_seq[MaxFrames];
  // Bytes read ahead of the cut word of a copy cut by a flush, or -1
  int frame_cut[MaxFrames];
  real accept_time[MaxFrames];
  bit check_delay[MaxFrames];
  bit baseline_frame[MaxFrames];
  int frames_made = 0;
  int next_seq = 0;
  int start_order[$];

  // Transmit FIFO feeds. The queues change at the falling edge, away from the DUT's sampling edge.
  tx_word_t express_q[$];
  tx_word_t preempt_q[$];
  int express_id_q[$];
  int preempt_id_q[$];
  bit express_take;
  bit preempt_take;


  always @(posedge clk) begin
    express_take = tx_valid && tx_ready;
    preempt_take = pre_tx_valid && pre_tx_ready;
  end

  always @(negedge clk) begin
    tx_word_t word;
    if (express_take) begin
      word = express_q.pop_front();
      if (word.meta) accept_time[express_id_q.pop_front()] = $realtime;
    end
    if (preempt_take) begin
      word = preempt_q.pop_front();
      if (word.meta) accept_time[preempt_id_q.pop_front()] = $realtime;
    end
    express_take = 0;
    preempt_take = 0;
    tx_valid = express_q.size() != 0;
    tx_word = tx_valid ? express_q[0] : '0;
    pre_tx_valid = preempt_q.size() != 0;
    pre_tx_word = pre_tx_valid ? preempt_q[0] : '0;
  end

  // Stamp returns, three core cycles after each commit event
  longint express_due[$];
  longint preempt_due[$];
  always @(posedge clk) begin
    tx_ret_valid <= 1'b0;
    pre_tx_ret_valid <= 1'b0;
    if (tx_event === 1'b1) express_due.push_back(core_cycle + 3);
    if (pre_tx_event === 1'b1) preempt_due.push_back(core_cycle + 3);
    if (express_due.size() != 0 && express_due[0] <= core_cycle) begin
      void'(express_due.pop_front());
      tx_ret_valid <= 1'b1;
      tx_ret_stamp <= {$urandom, $urandom};
    end
    if (preempt_due.size() != 0 && preempt_due[0] <= core_cycle) begin
      void'(preempt_due.pop_front());
      pre_tx_ret_valid <= 1'b1;
      pre_tx_ret_stamp <= {$urandom, $urandom};
    end
  end

  // A frame with a good FCS from the model's encoder, into its stream's FIFO feed
  task automatic commit_frame(input int stream, input int length, output int id);
    tx_meta_t meta;
    int words;
    id = frames_made++ % MaxFrames;
    mts_mm_enc_clear();
    for (int i = 0; i < length - 4; i++) begin
      int value;
      if (i < 6) value = i == 5 ? id & 8'hff : i == 0 ? 8'h02 : 0;
      else if (i < 12) value = 8'h10 + i;
      else if (i == 12) value = 8'h88;
      else if (i == 13) value = 8'hB5;
      else value = $urandom_range(0, 255);
      mts_mm_enc_byte(value);
    end
    void'(mts_mm_enc_build(KindExpress, 0, 0, 0));
    frame_bytes[id].delete();
    for (int i = 8; i < mts_mm_enc_length(0); i++)
      frame_bytes[id].push_back(byte'(mts_mm_enc_octet(0, i)));
    frame_stream[id] = stream;
    frame_seq[id] = next_seq;
    frame_cut[id] = -1;
    check_delay[id] = 0;
    baseline_frame[id] = 0;
    accept_time[id] = 0;

    meta = '0;
    meta.commit_seq = CommitSeqW'(next_seq);
    meta.length = LenW'(length);
    meta.rtag_action = RtagKeep;
    meta.ptp_kind = PtpNone;
    next_seq = (next_seq + 1) % (1 << CommitSeqW);
    start_order.push_back(id);

    words = (length + 7) / 8;
    if (stream == 0) begin
      express_q.push_back('{meta: 1'b1, last: 1'b0, bad: 1'b0, cut: 1'b0, bytes_m1: 3'd7,
                          data: meta, res_stamp: {$urandom, $urandom}});
      express_id_q.push_back(id);
    end else begin
      preempt_q.push_back('{meta: 1'b1, last: 1'b0, bad: 1'b0, cut: 1'b0, bytes_m1: 3'd7,
                          data: meta, res_stamp: {$urandom, $urandom}});
      preempt_id_q.push_back(id);
    end
    for (int w = 0; w < words; w++) begin
      tx_word_t word = '0;
      int bytes = length - 8 * w > 8 ? 8 : length - 8 * w;
      for (int i = 0; i < bytes; i++) word.data[8*i+:8] = frame_bytes[id][8*w+i];
      word.bytes_m1 = 3'(bytes - 1);
      word.last = w == words - 1;
      if (stream == 0) express_q.push_back(word);
      else preempt_q.push_back(word);
    end
  endtask

  // A copy cut by a flush after its first read_words words: those words, then the cut word in
  // place of the rest
  task automatic commit_cut_frame(input int stream, input int length, input int read_words,
                                  output int id);
    commit_frame(stream, length, id);
    frame_cut[id] = 8 * read_words;
    repeat ((length + 7) / 8 - read_words) begin
      if (stream == 0) void'(express_q.pop_back());
      else void'(preempt_q.pop_back());
    end
    if (stream == 0)
      express_q.push_back('{meta: 1'b0, last: 1'b1, bad: 1'b1, cut: 1'b1, bytes_m1: 3'd7,
                          data: 64'd0, res_stamp: '0});
    else
      preempt_q.push_back('{meta: 1'b0, last: 1'b1, bad: 1'b1, cut: 1'b1, bytes_m1: 3'd7,
                          data: 64'd0, res_stamp: '0});
  endtask

  // Transmit line monitor
  bit in_packet = 0;
  bit after_reset = 1;
  bit smd_seen = 0;
  bit frag_next = 0;
  bit packet_error = 0;
  bit packet_preemptible = 0;
  bit hold_violation = 0;
  real packet_start;
  real smd_time;
  int idle_octets = 0;
  int packet_frame_id = -1;
  int assembly_id = -1;
  int packet_frag = -1;
  int packet_octets = 0;
  bit expect_active = 0;
  bit expect_inactive = 1;
  bit auto_respond = 0;
  real hold_start = -1.0;
  real baseline_delay = -1.0;
  real worst_excess = 0.0;
  real case_worst = 0.0;
  int delay_checks = 0;

  // Counts of what the line carried
  int starts_seen = 0;
  int smd_starts = 0;
  int smd_continuations = 0;
  int first_cut = -1;
  real continuation_time = 0.0;
  int continuations_seen = 0;
  int verifies_seen = 0;
  int responds_seen = 0;
  int ended_seen[2] = '{0, 0};

  // Transmit cycles of the frame ends that the port side sends to the core, and of the last octet
  // on the line. Every frame that ends on the line must have its end in the cycle of its last FCS
  // octet.
  longint line_cycle = 0;
  longint last_octet_cycle = -1;
  longint end_cycles[2][$];
  int frames_checked = 0;

  function automatic string findings_text(input int findings);
    string text = "";
    string names[13] = '{
        "preamble",
        "unknown SMD",
        "frame count",
        "fragment count",
        "continuation without start",
        "inside a frame",
        "neither mCRC nor FCS",
        "short fragment",
        "short remainder",
        "gap under 12",
        "verify body",
        "express mCRC",
        "unfinished"
    };
    for (int i = 0; i < 13; i++) if (findings[i]) text = {text, " ", names[i]};
    return text;
  endfunction

  task automatic monitor_reset();
    in_packet = 0;
    after_reset = 1;
    smd_seen = 0;
    assembly_id = -1;
    mts_mm_line_reset(line_handle);
    for (int s = 0; s < 2; s++) end_cycles[s].delete();
  endtask

  task automatic packet_begin(input real now);
    in_packet = 1;
    packet_start = now;
    smd_seen = 0;
    frag_next = 0;
    packet_error = 0;
    packet_preemptible = 0;
    packet_frag = -1;
    packet_octets = 0;
  endtask

  task automatic packet_octet(input logic [7:0] value, input real now);
    mts_mm_line_octet(line_handle, int'(value));
    packet_octets++;
    last_octet_cycle = line_cycle;
    if (frag_next) begin
      packet_frag = mts_mm_decode_frag(int'(value));
      frag_next   = 0;
    end
    if (!smd_seen && value != 8'h55) begin
      int index;
      int kind = mts_mm_decode_smd(int'(value), index);
      smd_seen = 1;
      smd_time = XGMII ? packet_start : now;
      packet_preemptible = kind == KindStart || kind == KindContinue;
      if (kind == KindStart || kind == KindExpress) smd_starts++;
      if (kind == KindStart) mts_mm_line_frag_size(line_handle, int'(mm_status.frag_size));
      if (kind == KindContinue) begin
        smd_continuations++;
        continuation_time = smd_time;
      end
      frag_next = kind == KindContinue;
    end
    if (packet_preemptible && expect_active && mm_hold && hold_start >= 0.0
        && now - hold_start > hold_bound() && !hold_violation) begin
      hold_violation = 1;
      fail($sformatf(
           "preemptible octet %0.1f ns after the hold was set, bound %0.1f ns",
           (now - hold_start) / 1000.0,
           hold_bound() / 1000.0
           ));
    end
  endtask

  function automatic real hold_bound();
    return (4 + EventToSfd + DelaySlackCycles) * LinePeriod +
        real'(mts_mm_blocking_bound(Variant, int'(mm_status.frag_size))) * OctetTime;
  endfunction

  task automatic packet_end();
    int findings;
    int kind;
    int index;
    int gap = after_reset ? -1 : idle_octets;
    in_packet = 0;
    after_reset = 0;
    idle_octets = 0;
    findings = mts_mm_line_packet(line_handle, longint'(packet_start), gap, int'(packet_error));
    kind = mts_mm_line_kind(line_handle);
    index = mts_mm_line_index(line_handle);
    if (findings != 0)
      fail($sformatf(
           "mPacket %0d (kind %0d, %0d octets) at %0.1f ns:%s",
           starts_seen,
           kind,
           packet_octets,
           packet_start / 1000.0,
           findings_text(
               findings
           )
           ));
    sample_smd(0, kind, index, packet_frag);
    unique case (kind)
      KindExpress, KindStart: frame_start(kind);
      KindContinue: begin
        continuations_seen++;
        if (mts_mm_line_end(line_handle) == EndMcrc)
          sample_cut(int'(mm_status.frag_size), mts_mm_line_data(line_handle
                     ) == mts_mm_min_fragment(int'(mm_status.frag_size)) ? CutFirst : CutMiddle);
      end
      KindVerify: begin
        verifies_seen++;
        if (!mm_cfg.p_enable || mm_cfg.verify_disable)
          fail("verify mPacket sent while P_ENABLE is clear or VERIFY_DISABLE is set");
        if (auto_respond) queue_special(KindRespond);
      end
      KindRespond: responds_seen++;
      default: ;
    endcase
    if (kind == KindStart && mts_mm_line_end(line_handle) == EndMcrc)
      first_cut = mts_mm_line_data(line_handle);
    if (kind == KindStart && mts_mm_line_end(line_handle) == EndMcrc)
      sample_cut(int'(mm_status.frag_size), mts_mm_line_data(line_handle) == mts_mm_min_fragment(
                 int'(mm_status.frag_size)) ? CutFirst : CutMiddle);
    drain_line_frames();
  endtask

  task automatic frame_start(input int kind);
    int  id;
    int  seq;
    real commit_time;
    starts_seen++;
    if (start_order.size() == 0) begin
      fail("frame on the line with nothing committed");
      packet_frame_id = -1;
      return;
    end
    id = start_order.pop_front();
    packet_frame_id = id;
    if (kind == KindStart) assembly_id = id;
    if (frame_stream[id] == 0 && kind == KindStart)
      fail($sformatf("express frame %0d sent with SMD-S", id));
    if (frame_stream[id] == 1 && kind == KindExpress && expect_active)
      fail($sformatf("preemptible frame %0d sent with SMD-E while preemption is active", id));
    if (frame_stream[id] == 1 && kind == KindStart && expect_inactive)
      fail($sformatf("preemptible frame %0d sent with SMD-S while preemption is not active", id));

    // SFD or SMD-S against the frame's commit event
    if (commit_seq_q[Variant].size() == 0) begin
      fail($sformatf("frame %0d (seq %0d) started with no commit event", id, frame_seq[id]));
    end else begin
      seq = commit_seq_q[Variant].pop_front();
      commit_time = commit_time_q[Variant].pop_front();
      if (seq != frame_seq[id])
        fail($sformatf(
             "frame %0d started on the line, commit seq %0d, but the commit was seq %0d",
             id,
             frame_seq[id],
             seq
             ));
      if (smd_time - commit_time != EventToSfd * LinePeriod)
        fail($sformatf(
             "frame %0d: SFD or SMD %0.1f transmit cycles after its commit event, expected %0d",
             id,
             (smd_time - commit_time) / LinePeriod,
             EventToSfd
             ));
    end

    // Express delay against the idle-line baseline
    if (frame_stream[id] == 0 && baseline_frame[id]) begin
      real delay = smd_time - accept_time[id];
      if (baseline_delay < 0.0 || delay < baseline_delay) baseline_delay = delay;
    end
    if (frame_stream[id] == 0 && check_delay[id] && baseline_delay >= 0.0) begin
      real excess = smd_time - accept_time[id] - baseline_delay;
      real bound = real'(mts_mm_blocking_bound(
          Variant, int'(mm_status.frag_size)
      )) * OctetTime + DelaySlackCycles * LinePeriod;
      delay_checks++;
      if (excess > worst_excess) worst_excess = excess;
      if (excess > case_worst) case_worst = excess;
      if (excess > bound)
        fail($sformatf(
             "express frame %0d waited %0.1f ns behind preemptible traffic, B allows %0.1f ns",
             id,
             excess / 1000.0,
             bound / 1000.0
             ));
    end
  endtask

  task automatic check_end_cycle(input int id);
    int s = frame_stream[id];
    while (end_cycles[s].size() != 0 && end_cycles[s][0] < last_octet_cycle) begin
      fail($sformatf(
           "stream %0d frame end %0d transmit cycles before the last octet of frame %0d",
           s,
           last_octet_cycle - end_cycles[s][0],
           id
           ));
      void'(end_cycles[s].pop_front());
    end
    if (end_cycles[s].size() != 0 && end_cycles[s][0] == last_octet_cycle)
      void'(end_cycles[s].pop_front());
    else fail($sformatf("frame %0d: no frame end in the cycle of its last octet", id));
  endtask

  task automatic drain_line_frames();
    bit stopped_at_cut;
    int stream;
    int length;
    int status;
    int fragments;
    longint start;
    int kept;
    int zeros;
    while (mts_mm_line_frames(
        line_handle
    ) != 0) begin
      int id;
      void'(mts_mm_line_frame_info(line_handle, stream, length, status, fragments, start));
      id = stream == 0 ? packet_frame_id : assembly_id;
      if (stream == 1) assembly_id = -1;
      if (id >= 0) begin
        frames_checked++;
        ended_seen[frame_stream[id]]++;
        check_end_cycle(id);
        if (frame_cut[id] >= 0) begin
          // The data bytes read, at most eight zero bytes up to the whole copy's padded length,
          // and the inverted FCS, aborted. A preemptible copy that ends in the word of a cut stops
          // at the cut octet, so some zero bytes can be left off. That cut was placed by the
          // express frame now next in line, at an allowed octet.
          kept = frame_cut[id] < frame_bytes[id].size() - 4 ? frame_cut[id] :
              frame_bytes[id].size() - 4;
          zeros = frame_bytes[id].size() - 4 < 60 ? 60 - kept : frame_bytes[id].size() - 4 - kept;
          if (zeros > 8) zeros = 8;
          stopped_at_cut = frame_stream[id] == 1 && expect_active && length >= kept + 5
              && length < kept + zeros + 4 && start_order.size() != 0
              && frame_stream[start_order[0]] == 0
              && mts_mm_line_data(line_handle) >= mts_mm_min_fragment(int'(mm_status.frag_size));
          if (status == 0) fail($sformatf("cut frame %0d ends without an error", id));
          if (stopped_at_cut) begin
            for (int i = 0; i < length - 4; i++) begin
              if (byte'(mts_mm_line_frame_byte(line_handle, i)) !=
                  (i < kept ? frame_bytes[id][i] : 8'h00)) begin
                fail($sformatf("cut frame %0d octet %0d differs", id, i));
                break;
              end
            end
          end else if (length != kept + zeros + 4) begin
            fail($sformatf(
                 "cut frame %0d has %0d octets, expected %0d", id, length, kept + zeros + 4));
          end else begin
            for (int i = 0; i < kept + zeros; i++) begin
              if (byte'(mts_mm_line_frame_byte(line_handle, i)) !=
                  (i < kept ? frame_bytes[id][i] : 8'h00)) begin
                fail($sformatf("cut frame %0d octet %0d differs", id, i));
                break;
              end
            end
          end
        end else begin
          if (status != 0) fail($sformatf("frame %0d ends with status %0d", id, status));
          if (length != frame_bytes[id].size()) begin
            fail($sformatf(
                 "frame %0d reassembled as %0d octets, committed %0d",
                 id,
                 length,
                 frame_bytes[id].size()
                 ));
          end else begin
            for (int i = 0; i < length; i++) begin
              if (byte'(mts_mm_line_frame_byte(line_handle, i)) != frame_bytes[id][i]) begin
                fail($sformatf("frame %0d octet %0d differs", id, i));
                break;
              end
            end
          end
        end
        if (pcap_handle >= 0) begin
          for (int i = 0; i < length; i++)
          mts_pcap_byte(pcap_handle, mts_mm_line_frame_byte(line_handle, i));
          mts_pcap_frame(pcap_handle, start / 1000, $sformatf("%0d %0d", stream, fragments));
        end
      end
      mts_mm_line_frame_pop(line_handle);
    end
  endtask

  always @(posedge tx_clk) begin
    line_cycle++;
    for (int s = 0; s < 2; s++) if (u_dut.end_sent[s] === 1'b1) end_cycles[s].push_back(line_cycle);
    if (tx_rst_n !== 1'b1) begin
      monitor_reset();
    end else if (!XGMII) begin
      if (phy_txc[0]) begin
        if (!in_packet) packet_begin($realtime);
        packet_octet(phy_txd[7:0], $realtime);
        if (phy_txc[1]) packet_error = 1;
      end else begin
        if (in_packet) packet_end();
        idle_octets++;
      end
    end else begin
      for (int lane = 0; lane < 8; lane++) begin
        logic control;
        logic [7:0] value;
        control = phy_txc[lane];
        value   = phy_txd[8*lane+:8];
        if (!in_packet) begin
          if (control && value == 8'hFB) begin
            if (lane != 0) fail($sformatf("start in lane %0d", lane));
            packet_begin($realtime);
            packet_octet(8'h55, $realtime);
          end else begin
            if (!(control && value == 8'h07))
              fail($sformatf("lane %0d between mPackets is %h", lane, value));
            idle_octets++;
          end
        end else if (control) begin
          if (value == 8'hFD || value == 8'hFE) begin
            packet_error = value == 8'hFE;
            packet_end();
            idle_octets = 1;
          end else begin
            fail($sformatf("control character %h inside an mPacket", value));
          end
        end else begin
          packet_octet(value, $realtime);
        end
      end
    end
  end

  // Link partner
  rx_item rx_queue[$];
  bit rx_busy = 0;
  int rx_pending_idle = 16;

  task automatic rx_send(input rx_item item);
    if (!XGMII) begin
      repeat (item.gap) begin
        @(posedge rx_clk);
        phy_rxc <= 8'h00;
        phy_rxd <= '0;
      end
      foreach (item.octets[i]) begin
        @(posedge rx_clk);
        phy_rxd <= {56'd0, item.octets[i]};
        phy_rxc <= {6'd0, item.line_error, 1'b1};
      end
      @(posedge rx_clk);
      phy_rxc <= 8'h00;
      phy_rxd <= '0;
      rx_pending_idle = 1;
    end else begin
      int lanes[$];
      while (rx_pending_idle < item.gap) begin
        @(posedge rx_clk);
        phy_rxd <= {8{8'h07}};
        phy_rxc <= 8'hFF;
        rx_pending_idle += 8;
      end
      lanes.push_back(9'h1FB);
      for (int i = 1; i < item.octets.size(); i++) lanes.push_back({1'b0, item.octets[i]});
      lanes.push_back(9'h1FD);
      rx_pending_idle = 0;
      while (lanes.size() % 8 != 0) begin
        lanes.push_back(9'h107);
        rx_pending_idle++;
      end
      rx_pending_idle++;
      for (int w = 0; w < lanes.size() / 8; w++) begin
        logic [63:0] data;
        logic [ 7:0] control;
        for (int lane = 0; lane < 8; lane++) begin
          data[8*lane+:8] = lanes[8*w+lane][7:0];
          control[lane]   = lanes[8*w+lane][8];
        end
        @(posedge rx_clk);
        phy_rxd <= data;
        phy_rxc <= control;
      end
      @(posedge rx_clk);
      phy_rxd <= {8{8'h07}};
      phy_rxc <= 8'hFF;
      rx_pending_idle += 8;
    end
  endtask

  initial begin : link_partner
    forever begin
      @(posedge rx_clk);
      if (rx_queue.size() != 0) begin
        automatic rx_item item = rx_queue.pop_front();
        rx_busy = 1;
        // The model takes the mPacket before it goes out, because the port may end a frame
        // under assembly at the SMD of a continuation, long before that continuation ends
        if (!item.ignored) begin
          foreach (item.octets[i]) mts_mm_rx_octet(rx_handle, int'(item.octets[i]) & 8'hff);
          void'(mts_mm_rx_packet(rx_handle, int'(item.line_error)));
        end
        rx_send(item);
        rx_busy = rx_queue.size() != 0;
      end
    end
  end

  // Encoded mPackets of the link partner
  task automatic encode_frame(input int kind, input int length, input int frame_count,
                              input int first_frag, input int cuts[$], input bit bad_fcs,
                              output rx_item items[$]);
    int packets;
    items.delete();
    mts_mm_enc_clear();
    for (int i = 0; i < length - 4; i++) mts_mm_enc_byte(i < 6 ? 8'h02 : $urandom_range(0, 255));
    foreach (cuts[i]) mts_mm_enc_cut(cuts[i]);
    packets = mts_mm_enc_build(kind, frame_count, first_frag, int'(bad_fcs));
    for (int p = 0; p < packets; p++) begin
      rx_item item = new();
      for (int i = 0; i < mts_mm_enc_length(p); i++)
      item.octets.push_back(byte'(mts_mm_enc_octet(p, i)));
      items.push_back(item);
    end
  endtask

  task automatic queue_items(input rx_item items[$]);
    foreach (items[i]) begin
      int index;
      int kind = mts_mm_decode_smd(
          int'(items[i].octets[(items[i].octets[6]==8'h55)?7 : 6]) & 8'hff, index
      );
      int frag = kind == KindContinue ? mts_mm_decode_frag(int'(items[i].octets[7]) & 8'hff) : -1;
      sample_smd(1, kind, index, frag);
      rx_busy = 1;
      rx_queue.push_back(items[i]);
    end
  endtask

  task automatic queue_special(input int kind);
    rx_item items[$];
    int none[$];
    encode_frame(kind, 64, 0, 0, none, 0, items);
    queue_items(items);
  endtask

  task automatic wait_rx_idle();
    while (rx_busy || rx_queue.size() != 0) @(posedge rx_clk);
    repeat (4) @(posedge rx_clk);
  endtask

  // Receive streams against the model
  byte collected[2][$];
  bit collecting[2] = '{0, 0};
  bit rx_check_off = 0;
  bit monitors_on = 0;
  int events_seen[2] = '{0, 0};
  int count_seen[5] = '{0, 0, 0, 0, 0};
  int end_toggles[2] = '{0, 0};
  logic [NumStreamsPerPort-1:0] frame_end_last = '0;
  int rx_frames_checked = 0;

  task automatic take_word(input int stream, input rx_word_t word);
    int length;
    int status;
    if (word.first) begin
      collected[stream].delete();
      collecting[stream] = 1;
    end else if (!collecting[stream]) begin
      if (!rx_check_off) fail($sformatf("stream %0d: receive word outside a frame", stream));
      return;
    end
    if (!word.empty)
      for (int i = 0; i <= int'(word.bytes_m1); i++)
        collected[stream].push_back(byte'(word.data[8*i+:8]));
    if (!word.last) return;
    collecting[stream] = 0;
    if (rx_check_off) return;
    rx_frames_checked++;
    if (mts_mm_rx_frames(rx_handle, stream) == 0) begin
      fail($sformatf(
           "stream %0d: frame of %0d octets with status %0d that the model does not have",
           stream,
           collected[stream].size(),
           word.status
           ));
      return;
    end
    void'(mts_mm_rx_frame_info(rx_handle, stream, length, status));
    if (int'(word.status) != status)
      fail($sformatf(
           "stream %0d: frame status %0d, model %0d (%0d octets, model %0d)",
           stream,
           word.status,
           status,
           collected[stream].size(),
           length
           ));
    if (collected[stream].size() != length) begin
      fail($sformatf(
           "stream %0d: frame of %0d octets, model %0d", stream, collected[stream].size(), length));
    end else begin
      for (int i = 0; i < length; i++) begin
        if (collected[stream][i] != byte'(mts_mm_rx_frame_byte(rx_handle, stream, i))) begin
          fail($sformatf("stream %0d: octet %0d differs from the model", stream, i));
          break;
        end
      end
    end
    mts_mm_rx_frame_pop(rx_handle, stream);
  endtask

  always @(posedge clk) begin
    if (rx_link_up !== 1'b1 || !monitors_on) collecting = '{0, 0};
    if (monitors_on && rx_link_up === 1'b1 && rx_valid === 1'b1 && rx_ready) take_word(0, rx_word);
    if (monitors_on && rx_link_up === 1'b1 && pre_rx_valid === 1'b1 && pre_rx_ready)
      take_word(1, pre_rx_word);
    if (rx_event === 1'b1) events_seen[0]++;
    if (pre_rx_event === 1'b1) events_seen[1]++;
    if (mm_count.frag_tx === 1'b1) count_seen[0]++;
    if (mm_count.frag_rx === 1'b1) count_seen[1]++;
    if (mm_count.assembly_ok === 1'b1) count_seen[2]++;
    if (mm_count.assembly_error === 1'b1) count_seen[3]++;
    if (mm_count.smd_error === 1'b1) count_seen[4]++;
    // A frame end is one pulse, so count rising edges
    for (int s = 0; s < 2; s++)
    if (tx_frame_end[s] === 1'b1 && frame_end_last[s] === 1'b0) end_toggles[s]++;
    frame_end_last <= tx_frame_end;
  end

  // Counts at the start of a case, so each case compares its own deltas
  int base_events[2];
  int base_count[5];
  int base_toggles[2];
  int base_ended[2];
  int base_continuations;
  int base_responds;
  longint base_model[8];

  task automatic snapshot();
    base_events = events_seen;
    base_count = count_seen;
    base_toggles = end_toggles;
    base_ended = ended_seen;
    base_continuations = continuations_seen;
    base_responds = responds_seen;
    for (int i = 0; i < 8; i++) base_model[i] = mts_mm_rx_counter(rx_handle, i);
  endtask

  function automatic int model_delta(input int which);
    return int'(mts_mm_rx_counter(rx_handle, which) - base_model[which]);
  endfunction

  task automatic compare(input string label);
    int model_counts[5];
    string names[5] = '{"frag_tx", "frag_rx", "assembly_ok", "assembly_error", "smd_error"};
    $display("%s: %s, checked at %0.1f us, longest express wait %0.1f ns", Name, label,
             $realtime / 1.0e6, case_worst / 1000.0);
    case_worst = 0.0;
    model_counts[0] = continuations_seen - base_continuations;
    model_counts[1] = model_delta(CountFragRx);
    model_counts[2] = model_delta(CountAssemblyOk);
    model_counts[3] = model_delta(CountAssemblyError);
    model_counts[4] = model_delta(CountSmdError);
    for (int i = 0; i < 5; i++)
      if (count_seen[i] - base_count[i] != model_counts[i])
        fail($sformatf(
             "%s: mm_count.%s pulsed %0d times, expected %0d",
             label,
             names[i],
             count_seen[i] - base_count[i],
             model_counts[i]
             ));
    if (events_seen[0] - base_events[0] != model_delta(CountEventExpress))
      fail($sformatf(
           "%s: %0d express receive events, model %0d",
           label,
           events_seen[0] - base_events[0],
           model_delta(
               CountEventExpress
           )
           ));
    if (events_seen[1] - base_events[1] != model_delta(CountEventPreemptible))
      fail($sformatf(
           "%s: %0d preemptible receive events, model %0d",
           label,
           events_seen[1] - base_events[1],
           model_delta(
               CountEventPreemptible
           )
           ));
    for (int s = 0; s < 2; s++) begin
      if (mts_mm_rx_frames(rx_handle, s) != 0)
        fail($sformatf(
             "%s: stream %0d missed %0d frames of the model",
             label,
             s,
             mts_mm_rx_frames(
                 rx_handle, s
             )
             ));
      while (mts_mm_rx_frames(rx_handle, s) != 0) mts_mm_rx_frame_pop(rx_handle, s);
      if (end_toggles[s] - base_toggles[s] != ended_seen[s] - base_ended[s])
        fail($sformatf(
             "%s: tx_frame_end[%0d] toggled %0d times for %0d frames ended on the line",
             label,
             s,
             end_toggles[s] - base_toggles[s],
             ended_seen[s] - base_ended[s]
             ));
    end
    if (responds_seen - base_responds != model_delta(CountVerifySeen))
      fail($sformatf(
           "%s: %0d respond mPackets sent for %0d valid verify mPackets received",
           label,
           responds_seen - base_responds,
           model_delta(
               CountVerifySeen
           )
           ));
    if (start_order.size() != 0) begin
      fail($sformatf("%s: %0d committed frames never started on the line", label, start_order.size()
           ));
      flush_transmit();
    end
  endtask

  // After a failed case, a transmit reset takes back the frames that are still offered, because
  // the FIFO handshake lets a write be withdrawn only while its link is down
  task automatic flush_transmit();
    @(negedge tx_clk);
    reset_transmit();
  endtask

  // Transmit reset of ten cycles from now, with the frames of both streams dropped
  task automatic reset_transmit();
    tx_rst_n = 0;
    repeat (10) @(posedge tx_clk);
    start_order.delete();
    express_q.delete();
    preempt_q.delete();
    express_id_q.delete();
    preempt_id_q.delete();
    commit_clear(Variant);
    next_seq = 0;
    assembly_id = -1;
    @(negedge tx_clk);
    tx_rst_n = 1;
    #(2us);
  endtask

  // Waits, each with its own limit, so a missing feature fails the case instead of hanging it
  task automatic settle(input string label, input int limit_us = 60);
    real deadline = $realtime + limit_us * 1.0e6;
    while ((express_q.size() != 0 || preempt_q.size() != 0 || start_order.size() != 0 || in_packet
            || assembly_id >= 0 || rx_busy || rx_queue.size() != 0) && $realtime < deadline)
      @(posedge clk);
    if ($realtime >= deadline)
      fail($sformatf(
           "%s: not drained in %0d us (%0d and %0d words left, %0d frames unstarted)",
           label,
           limit_us,
           express_q.size(),
           preempt_q.size(),
           start_order.size()
           ));
    #(1us);
    compare(label);
  endtask

  task automatic wait_status(input verify_state_e state, input bit active, input int limit_us,
                             input string label);
    real deadline = $realtime + limit_us * 1.0e6;
    while (!(mm_status.verify_state == state && mm_status.active == active) && $realtime < deadline)
      @(posedge clk);
    if (mm_status.verify_state != state || mm_status.active != active)
      fail($sformatf(
           "%s: MM_STATUS verify state %0d active %0d, expected %0d and %0d",
           label,
           mm_status.verify_state,
           mm_status.active,
           state,
           active
           ));
  endtask

  task automatic set_cfg(input bit p_enable, input bit verify_disable, input int add_frag_size);
    wait_rx_idle();
    @(posedge clk);
    mm_cfg.p_enable <= p_enable;
    mm_cfg.verify_disable <= verify_disable;
    mm_cfg.add_frag_size <= 2'(add_frag_size);
    mts_mm_rx_enable(rx_handle, int'(p_enable));
    #(1us);
  endtask

  task automatic wait_line_event(ref int counter, input int target, input int limit_us);
    real deadline = $realtime + limit_us * 1.0e6;
    while (counter < target && $realtime < deadline) @(posedge tx_clk);
    if (counter < target)
      fail($sformatf("line: waited %0d us for an mPacket that never came", limit_us));
  endtask

  // Cover points
  int cover_direction;
  int cover_smd;
  int cover_frag;
  int cover_state;
  int cover_error;
  int cover_cut;
  int cover_size;

  covergroup cg_smd;
    direction: coverpoint cover_direction {bins tx = {0}; bins rx = {1};}
    smd: coverpoint cover_smd {
      bins express = {0};
      bins start[] = {[10 : 13]};
      bins continuation[] = {[20 : 23]};
      bins verify = {30};
      bins respond = {40};
    }
    direction_smd: cross direction, smd;
  endgroup

  covergroup cg_frag;
    direction: coverpoint cover_direction {bins tx = {0}; bins rx = {1};}
    count: coverpoint cover_frag {bins value[] = {[0 : 3]};}
    direction_count: cross direction, count;
  endgroup

  covergroup cg_verify;
    state: coverpoint cover_state {bins value[] = {[0 : 4]};}
  endgroup

  covergroup cg_error;
    kind: coverpoint cover_error {
      bins no_start = {ErrorNoStart};
      bins frame_count = {ErrorFrameCount};
      bins frag_count = {ErrorFragCount};
      bins new_start = {ErrorNewStart};
      bins bad_mcrc = {ErrorBadMcrc};
      bins unknown_smd = {ErrorUnknownSmd};
      bins start_disabled = {ErrorStartDisabled};
    }
  endgroup

  covergroup cg_cut;
    size: coverpoint cover_size {bins value[] = {[0 : 3]};}
    position: coverpoint cover_cut {
      bins first = {CutFirst}; bins middle = {CutMiddle}; bins last = {CutLast};
    }
    size_position: cross size, position;
  endgroup

  cg_smd smd_cover = new();
  cg_frag frag_cover = new();
  cg_verify verify_cover = new();
  cg_error error_cover = new();
  cg_cut cut_cover = new();

  task automatic sample_smd(input int direction, input int kind, input int index, input int frag);
    cover_direction = direction;
    unique case (kind)
      KindExpress: cover_smd = 0;
      KindStart: cover_smd = 10 + index;
      KindContinue: cover_smd = 20 + index;
      KindVerify: cover_smd = 30;
      KindRespond: cover_smd = 40;
      default: cover_smd = 99;
    endcase
    smd_cover.sample();
    if (kind == KindContinue && frag >= 0) begin
      cover_frag = frag;
      frag_cover.sample();
    end
  endtask

  task automatic sample_cut(input int size, input cut_class_e position);
    cover_size = size;
    cover_cut  = position;
    cut_cover.sample();
  endtask

  task automatic sample_error(input rx_error_e kind);
    cover_error = kind;
    error_cover.sample();
  endtask

  always @(posedge clk) begin
    if (rst_n && mm_status.verify_state !== verify_state_e'(cover_state)) begin
      cover_state = int'(mm_status.verify_state);
      verify_cover.sample();
    end
  end

  // No transfer while the domain behind a port is in reset
  longint tx_reset_since = -1;
  longint rx_reset_since = -1;
  always @(posedge clk) begin
    tx_reset_since <= tx_rst_n === 1'b1 ? -1 : tx_reset_since < 0 ? core_cycle : tx_reset_since;
    rx_reset_since <= rx_rst_n === 1'b1 ? -1 : rx_reset_since < 0 ? core_cycle : rx_reset_since;
    if (rst_n === 1'b1 && tx_reset_since >= 0 && core_cycle - tx_reset_since > ResetRefuseCycles
        && (tx_ready === 1'b1 || pre_tx_ready === 1'b1))
      fail("a transmit FIFO takes a word while the transmit domain is in reset");
    if (rst_n === 1'b1 && rx_reset_since >= 0 && core_cycle - rx_reset_since > ResetRefuseCycles
        && (rx_valid === 1'b1 || pre_rx_valid === 1'b1))
      fail("a receive stream offers a word while the receive domain is in reset");
  end

  // Cases
  task automatic case_inactive();
    int id;
    snapshot();
    expect_inactive = 1;
    expect_active   = 0;
    commit_frame(0, DelayFrameBytes, id);
    baseline_frame[id] = 1;
    settle("baseline");
    commit_frame(0, DelayFrameBytes, id);
    baseline_frame[id] = 1;
    settle("baseline again");
    if (baseline_delay < 0.0) fail("no express baseline delay measured");
    snapshot();
    for (int i = 0; i < 12; i++) commit_frame($urandom_range(0, 1), $urandom_range(64, 600), id);
    settle("both streams, preemption not active");
  endtask

  task automatic case_express_receive();
    rx_item items[$];
    int none[$];
    snapshot();
    for (int i = 0; i < 6; i++) begin
      encode_frame(KindExpress, i == 0 ? 60 : $urandom_range(64, 1518), 0, 0, none, i == 1, items);
      items[0].gap = 12 + $urandom_range(0, 4);
      queue_items(items);
    end
    settle("express receive, P_ENABLE clear");
  endtask

  task automatic case_verify_answered();
    snapshot();
    auto_respond = 1;
    set_cfg(1, 0, 0);
    wait_status(VerifySucceeded, 1'b1, 40, "verify answered");
    if (verifies_seen != 1)
      fail($sformatf("verify answered: %0d verify mPackets, expected 1", verifies_seen));
    expect_inactive = 0;
    expect_active   = 1;
    settle("verify answered");
  endtask

  task automatic case_preempt(input int add_frag_size);
    int preempt_id;
    int express_id;
    int starts;
    string label = $sformatf("preempted at addFragSize %0d", add_frag_size);
    set_cfg(1, 1, add_frag_size);
    wait_status(VerifyDisabled, 1'b1, 20, label);
    expect_active   = 1;
    expect_inactive = 0;
    begin
      real deadline = $realtime + 20.0e6;
      while (mm_status.frag_size != 2'(add_frag_size) && $realtime < deadline) @(posedge clk);
      if (mm_status.frag_size != 2'(add_frag_size))
        fail($sformatf("%s: MM_STATUS.FRAG_SIZE is %0d", label, mm_status.frag_size));
    end
    snapshot();
    for (int i = 0; i < (XGMII ? 3 : 2); i++) begin
      int length = $urandom_range(200, XGMII ? 1200 : 500);
      commit_frame(1, length, preempt_id);
      starts = smd_starts;
      wait_line_event(smd_starts, starts + 1, 40);
      #(OctetTime * $urandom_range(1, length - 1));
      commit_frame(0, DelayFrameBytes, express_id);
      check_delay[express_id] = 1;
      settle(label);
    end

    // Longest run that cannot be cut. A first pass measures where the port cuts a frame for an
    // express frame committed right behind it and when the remainder starts. The later passes
    // size the frame so that the remainder is exactly 123 + 64a octets and commit a second
    // express frame that requests the line just after the remainder starts.
    begin
      int  run = 123 + 64 * add_frag_size;
      int  cut = -1;
      real remainder_at = -1.0;
      for (int pass = 0; pass < 3; pass++) begin
        real committed;
        int  length = pass == 0 || cut < 0 ? 2 * run + 64 : cut + run;
        commit_frame(1, length, preempt_id);
        committed = $realtime;
        commit_frame(0, DelayFrameBytes, express_id);
        if (pass == 0) begin
          starts = smd_continuations;
          wait_line_event(smd_continuations, starts + 1, 40);
          cut = first_cut;
          remainder_at = continuation_time - committed;
        end else if (remainder_at >= 0.0) begin
          // The express frame requests the line EventToSfd cycles ahead of its SFD, so it must
          // be committed that much earlier than the remainder's first preamble octet
          real request_lead = baseline_delay - EventToSfd * LinePeriod;
          real preamble_start = remainder_at - (XGMII ? 0.0 : 6 * OctetTime);
          real wait_time = preamble_start - request_lead + OctetTime + (pass - 1) * LinePeriod;
          if (wait_time > 0.0) #(wait_time);
          commit_frame(0, DelayFrameBytes, express_id);
          check_delay[express_id] = 1;
        end
        settle($sformatf("%s, longest remainder", label));
      end
    end

    // Mixed traffic committed back to back
    for (int i = 0; i < 6; i++)
      commit_frame($urandom_range(0, 1), $urandom_range(64, XGMII ? 1200 : 400), preempt_id);
    settle($sformatf("%s, mixed", label));
  endtask

  task automatic case_hold();
    int id;
    int starts;
    snapshot();
    commit_frame(1, 1500, id);
    starts = smd_starts;
    wait_line_event(smd_starts, starts + 1, 40);
    #(OctetTime * 200);
    @(posedge clk);
    mm_hold <= 1'b1;
    hold_start = $realtime;
    hold_violation = 0;
    commit_frame(0, 200, id);
    commit_frame(0, 300, id);
    #(20us);
    @(posedge clk);
    mm_hold <= 1'b0;
    hold_start = -1.0;
    settle("hold and release");
  endtask

  task automatic send_cut_frame(input int add_frag_size, input cut_class_e position,
                                input int count);
    rx_item items[$];
    rx_item express[$];
    int cuts[$];
    int none[$];
    int length = 400 + 64 * add_frag_size;
    int first = mts_mm_min_fragment(add_frag_size);
    unique case (position)
      CutFirst:  cuts = '{first};
      CutMiddle: cuts = '{(first + mts_mm_last_cut(length)) / 2};
      default:   cuts = '{mts_mm_last_cut(length)};
    endcase
    sample_cut(add_frag_size, position);
    encode_frame(KindStart, length, count, 0, cuts, 0, items);
    encode_frame(KindExpress, 100, 0, 0, none, 0, express);
    queue_items('{items[0]});
    queue_items(express);
    for (int i = 1; i < items.size(); i++) queue_items('{items[i]});
  endtask

  task automatic case_receive();
    rx_item items[$];
    rx_item extra[$];
    int cuts[$];
    int none[$];
    int count = 0;
    set_cfg(1, mm_cfg.verify_disable, 0);
    snapshot();

    // Preempted frames at every addFragSize and cut position, with express frames between
    for (int a = 0; a < 4; a++) begin
      for (int p = 0; p < 3; p++) begin
        send_cut_frame(a, cut_class_e'(p), count);
        count = (count + 1) % 4;
      end
    end
    // Five fragments, so the fragment count wraps
    cuts = '{60, 124, 188, 252, 316};
    encode_frame(KindStart, 600, count, 0, cuts, 0, items);
    queue_items(items);
    count = (count + 1) % 4;
    wait_rx_idle();
    settle("receive, preempted frames");

    // Verify and respond from the link partner
    snapshot();
    queue_special(KindVerify);
    queue_special(KindRespond);
    queue_special(KindVerify);
    settle("receive, verify and respond");

    // Reassembly errors, each followed by a good frame
    snapshot();
    cuts = '{60};
    encode_frame(KindStart, 200, count, 0, cuts, 0, items);
    queue_items('{items[1]});
    sample_error(ErrorNoStart);

    encode_frame(KindStart, 200, count, 0, cuts, 0, items);
    encode_frame(KindStart, 200, (count + 1) % 4, 0, cuts, 0, extra);
    queue_items('{items[0], extra[1]});
    sample_error(ErrorFrameCount);

    encode_frame(KindStart, 200, count, 0, cuts, 0, items);
    encode_frame(KindStart, 200, count, 2, cuts, 0, extra);
    queue_items('{items[0], extra[1]});
    sample_error(ErrorFragCount);

    encode_frame(KindStart, 200, count, 0, cuts, 0, items);
    encode_frame(KindStart, 300, (count + 1) % 4, 0, none, 0, extra);
    queue_items('{items[0]});
    queue_items(extra);
    sample_error(ErrorNewStart);

    encode_frame(KindStart, 200, count, 0, cuts, 0, items);
    items[0].octets[items[0].octets.size()-2] ^= 8'h01;
    queue_items(items);
    sample_error(ErrorBadMcrc);

    encode_frame(KindStart, 200, count, 0, cuts, 1, items);
    queue_items(items);

    encode_frame(KindExpress, 100, 0, 0, none, 0, items);
    items[0].octets[7] = 8'h3C;
    queue_items(items);
    sample_error(ErrorUnknownSmd);

    encode_frame(KindStart, 500, count, 0, '{100, 300}, 0, items);
    queue_items(items);
    settle("receive, reassembly errors");

    // SMD-S with P_ENABLE clear, then verification again
    snapshot();
    auto_respond = 1;
    set_cfg(0, 0, 0);
    expect_active   = 0;
    expect_inactive = 1;
    encode_frame(KindStart, 200, 0, 0, none, 0, items);
    queue_items(items);
    sample_error(ErrorStartDisabled);
    encode_frame(KindStart, 200, 1, 0, cuts, 0, items);
    queue_items(items);
    queue_special(KindVerify);
    encode_frame(KindExpress, 100, 0, 0, none, 0, items);
    queue_items(items);
    settle("receive, P_ENABLE clear");
    set_cfg(1, 0, 0);
    wait_status(VerifySucceeded, 1'b1, 40, "verify after P_ENABLE set again");
    expect_active   = 1;
    expect_inactive = 0;
    settle("verify after P_ENABLE set again");
  endtask

  task automatic case_verify_ignored_late();
    int id;
    int verifies;
    snapshot();
    auto_respond = 0;
    set_cfg(0, 0, 0);
    expect_active   = 0;
    expect_inactive = 1;
    wait_status(VerifyInitial, 1'b0, 20, "P_ENABLE clear");
    verifies = verifies_seen;
    set_cfg(1, 0, 0);
    wait_status(VerifyVerifying, 1'b0, 20, "verify ignored");
    #(30us);
    if (verifies_seen - verifies != 1)
      fail($sformatf(
           "verify ignored: %0d verify mPackets within 30 us, expected 1", verifies_seen - verifies
           ));
    wait_status(VerifyVerifying, 1'b0, 1, "verify ignored, 30 us on");
    commit_frame(1, 400, id);
    commit_frame(0, 100, id);
    settle("verify ignored");

    // A respond that comes after P_ENABLE was cleared is an SMD error and changes nothing
    snapshot();
    set_cfg(0, 0, 0);
    wait_status(VerifyInitial, 1'b0, 20, "late respond");
    queue_special(KindRespond);
    wait_rx_idle();
    #(5us);
    wait_status(VerifyInitial, 1'b0, 1, "late respond");
    settle("late respond");

    // Verify disabled: no verify mPacket, active at once, a respond is consumed
    snapshot();
    verifies = verifies_seen;
    set_cfg(1, 1, 0);
    wait_status(VerifyDisabled, 1'b1, 20, "verify disabled");
    expect_active   = 1;
    expect_inactive = 0;
    queue_special(KindRespond);
    commit_frame(1, 400, id);
    settle("verify disabled");
    if (verifies_seen != verifies) fail("verify disabled: a verify mPacket was sent");
    wait_status(VerifyDisabled, 1'b1, 1, "verify disabled, after a respond");
  endtask

  task automatic case_tx_reset();
    int preempt_id;
    int id;
    int starts;
    string label = "transmit reset in a continuation";
    set_cfg(1, 1, 0);
    wait_status(VerifyDisabled, 1'b1, 20, label);
    expect_active   = 1;
    expect_inactive = 0;
    snapshot();
    commit_frame(1, 1500, preempt_id);
    starts = smd_starts;
    wait_line_event(smd_starts, starts + 1, 40);
    #(OctetTime * 100);
    commit_frame(0, 100, id);
    starts = smd_continuations;
    wait_line_event(smd_continuations, starts + 1, 40);
    #(OctetTime * 40);
    @(negedge tx_clk);
    tx_rst_n = 0;
    expect_active = 0;

    // The core side drops the frames of both streams, and its commit sequence starts from 0
    // again, since the port side expects 0 first after its own reset
    repeat (10) @(posedge tx_clk);
    next_seq = 0;
    start_order.delete();
    express_q.delete();
    preempt_q.delete();
    express_id_q.delete();
    preempt_id_q.delete();
    commit_clear(Variant);
    next_seq = 0;
    assembly_id = -1;
    snapshot();
    commit_frame(0, 200, id);
    commit_frame(1, 300, id);
    @(negedge tx_clk);
    tx_rst_n = 1;

    // Both frames wait at the FIFO inputs and go in the first cycle the port takes them
    settle(label);
    if (continuations_seen != base_continuations)
      fail({label, ": a continuation came after the reset"});
    expect_active = 1;
    restart_after_reset(1);
  endtask

  // A transmit reset while the MAC sends the FCS of an express frame cuts the frame off the
  // line, so the core must get no end for it, and a reset two transmit cycles after the last FCS
  // octet must leave the end counted. The reset comes a given number of transmit cycles after
  // the cycle in which the MAC took the frame's last word. A 100-byte frame ends in a word of 8
  // bytes, and a 101-byte frame in a word of one byte.
  task automatic case_fcs_reset(input int length, input int wait_cycles, input int ended,
                                input string label);
    int id;
    snapshot();
    commit_frame(0, length, id);
    @(posedge tx_clk iff u_dut.tx_end[0] === 1'b1);
    repeat (wait_cycles) @(posedge tx_clk);
    reset_transmit();
    if (tx_link_up !== 1'b1) fail({label, ": transmit link not up 2 us after the reset"});
    if (ended_seen[0] - base_ended[0] != ended)
      fail($sformatf("%s: %0d frames ended on the line, expected %0d", label,
                     ended_seen[0] - base_ended[0], ended));
    compare(label);
  endtask

  // A copy cut by a flush in either stream, alone in its FIFO, leaves at once and aborted. The
  // 74-byte copy is cut with only its last stored word unread, so it ends after its 70 data bytes
  // with no zero byte.
  task automatic case_cut_copy();
    int id;
    int ended;
    int lengths[2] = '{200, 74};
    int reads[2] = '{12, 9};
    string label = "copies cut by a flush";
    snapshot();
    for (int stream = 0; stream < 2; stream++) begin
      foreach (lengths[n]) begin
        real deadline;
        ended = ended_seen[stream];
        commit_cut_frame(stream, lengths[n], reads[n], id);
        deadline = $realtime + 3.0e6;
        while (ended_seen[stream] == ended && $realtime < deadline) @(posedge clk);
        if (ended_seen[stream] == ended)
          fail($sformatf(
               "%s: stream %0d copy of %0d bytes still waits 3 us after its cut word",
               label,
               stream,
               lengths[n]
               ));
        commit_frame(stream, 100, id);
        settle(label);
      end
    end
  endtask

  // A preemptible copy with its R-TAG stripped, cut by a flush after 8 words, leaves 58 read bytes
  // and 8 zero bytes. An express frame committed right behind it cuts it at the first allowed
  // octet (60, or 64 on XGMII), so it resumes with a continuation of one word. On GMII that word is
  // both first and last, and its FCS leaves 18 transmit cycles after the MAC takes it, behind the
  // preamble and SMD-C. A second pass resets the transmit domain 14 cycles after that word is
  // taken, before its FCS leaves, and the copy must then give no frame end.
  task automatic case_short_continuation();
    int read_words = 8;
    int target = XGMII ? 64 : 60;
    int id;
    bit landed = 0;
    bit reset_done = 0;
    string label = "single-word continuation";
    set_cfg(1, 1, 0);
    wait_status(VerifyDisabled, 1'b1, 20, label);
    expect_active   = 1;
    expect_inactive = 0;
    for (int pass = 0; pass < 4 && !(landed && (XGMII || reset_done)); pass++) begin
      bit single = 0;
      int meta_index;
      tx_meta_t meta;
      snapshot();
      first_cut = -1;
      commit_cut_frame(1, 200, read_words, id);
      meta_index = preempt_q.size() - read_words - 2;
      meta = tx_meta_t'(preempt_q[meta_index].data);
      meta.rtag_action = RtagStrip;
      preempt_q[meta_index].data = meta;
      for (int i = 0; i < 6; i++) frame_bytes[id].delete(12);
      frame_cut[id] -= 6;
      commit_frame(0, 100, id);

      if (landed && !XGMII) begin
        real deadline = $realtime + 20.0e6;
        while (u_dut.tx_end[1] !== 1'b1 && $realtime < deadline) @(posedge tx_clk);
        single = u_dut.tx_end[1] === 1'b1 && u_dut.mac_tx_word.first === 1'b1;
      end
      if (single) begin
        repeat (14) @(posedge tx_clk);
        expect_active = 0;
        reset_transmit();
        if (tx_link_up !== 1'b1) fail({label, ": transmit link not up 2 us after the reset"});
        if (ended_seen[1] != base_ended[1] || end_toggles[1] != base_toggles[1])
          fail($sformatf(
               "%s: reset before the last FCS octet, %0d frame ends for %0d frames ended",
               label,
               end_toggles[1] - base_toggles[1],
               ended_seen[1] - base_ended[1]
               ));
        $display("%s: %s, reset before the last FCS octet at %0.1f us", Name, label,
                 $realtime / 1.0e6);
        reset_done = 1;
        wait_status(VerifyDisabled, 1'b1, 20, label);
        expect_active = 1;
        continue;
      end

      settle(label);
      if (first_cut == target) landed = 1;
    end
    if (!landed) fail($sformatf("%s: no cut landed at octet %0d", label, target));
    else if (!XGMII && !reset_done) fail({label, ": no continuation of one word to reset in"});
  endtask

  // A reset of either port domain restarts verification, so a new verify mPacket goes out at
  // once instead of after the verify time
  task automatic restart_after_reset(input bit transmit);
    int verifies;
    real deadline;
    string label = transmit ? "verify after a transmit reset" : "verify after a receive reset";
    auto_respond = 0;
    set_cfg(1, 0, 0);
    wait_status(VerifyVerifying, 1'b0, 20, label);
    expect_active   = 0;
    expect_inactive = 1;
    #(5us);
    verifies = verifies_seen;
    @(negedge clk);
    if (transmit) tx_rst_n = 0;
    else rx_rst_n = 0;
    #(200ns);
    if (transmit) next_seq = 0;
    if (transmit) tx_rst_n = 1;
    else rx_rst_n = 1;
    deadline = $realtime + 30.0e6;
    while (verifies_seen == verifies && $realtime < deadline) @(posedge clk);
    if (verifies_seen == verifies) fail({label, ": no verify mPacket within 30 us"});
    wait_status(VerifyVerifying, 1'b0, 5, label);
  endtask

  task automatic case_rx_reset();
    rx_item items[$];
    rx_item first[$];
    int cuts[$];
    int none[$];
    string label = "receive reset in a reassembly";
    set_cfg(1, 1, 0);
    wait_status(VerifyDisabled, 1'b1, 20, label);
    snapshot();
    cuts = '{200};
    encode_frame(KindStart, 600, 2, 0, cuts, 0, items);
    queue_items('{items[0]});
    items[1].ignored = 1;
    queue_items('{items[1]});
    while (rx_queue.size() != 0) @(posedge rx_clk);
    repeat (XGMII ? 20 : 100) @(posedge rx_clk);
    @(negedge rx_clk);
    rx_rst_n = 0;
    rx_check_off = 1;
    mts_mm_rx_reset(rx_handle);
    while (rx_busy) @(posedge rx_clk);
    repeat (10) @(posedge rx_clk);

    // A frame in the first cycle after the release is ignored
    encode_frame(KindExpress, 100, 0, 0, none, 0, first);
    first[0].ignored = 1;
    first[0].gap = 0;
    rx_busy = 1;
    rx_queue.push_back(first[0]);
    @(negedge rx_clk);
    rx_rst_n = 1;
    wait_rx_idle();
    #(2us);
    rx_check_off = 0;
    snapshot();

    // The old continuation now has no frame under assembly, and a new frame is received
    items[1].ignored = 0;
    queue_items('{items[1]});
    encode_frame(KindStart, 300, 3, 0, none, 0, items);
    queue_items(items);
    encode_frame(KindExpress, 100, 0, 0, none, 0, items);
    queue_items(items);
    settle(label);
    restart_after_reset(0);
  endtask

  // +case=NAME runs one case alone, for debugging
  function automatic bit runs(input string name);
    string only;
    if (!$value$plusargs("case=%s", only)) return 1;
    return only == name;
  endfunction

  initial begin
    string out_dir;
    done = 0;
    errors = 0;
    line_handle = mts_mm_line_open(Variant);
    rx_handle = mts_mm_rx_open();
    if ($value$plusargs("out_dir=%s", out_dir))
      pcap_handle = mts_pcap_open({out_dir, "/tx_", Name, ".pcap"});

    #(20ns);
    rst_n = 1;
    tx_rst_n = 1;
    rx_rst_n = 1;
    #(2us);
    monitors_on = 1;
    if (tx_link_up !== 1'b1 || rx_link_up !== 1'b1) fail("links not up 2 us after the resets");

    fork
      begin
        if (runs("fcs_reset")) begin
          // The last FCS octet leaves 12 (GMII) or 3 (XGMII) cycles after an 8-byte last word,
          // and 5 or 2 after a 1-byte one
          case_fcs_reset(100, XGMII ? 2 : 10, 0, "transmit reset in the FCS");
          case_fcs_reset(101, XGMII ? 4 : 7, 1, "transmit reset two cycles after the FCS");
        end
        if (runs("cut_copy")) case_cut_copy();
        if (runs("express_receive")) case_express_receive();
        if (runs("inactive")) case_inactive();
        if (runs("preempt")) for (int a = 0; a < 4; a++) case_preempt(a);
        if (runs("hold")) case_hold();
        if (runs("verify_answered")) case_verify_answered();
        if (runs("receive")) case_receive();
        if (runs("verify_ignored_late")) case_verify_ignored_late();
        if (runs("tx_reset")) case_tx_reset();
        if (runs("rx_reset")) case_rx_reset();
        if (runs("short_continuation")) case_short_continuation();
      end
      begin
        #(700us);
        fail("time-out of the whole run");
      end
    join_any
    disable fork;
    $display("%s: %0d line and %0d received frames, %0d delays, worst %0.1f ns over %0.1f ns",
             Name, frames_checked, rx_frames_checked, delay_checks, worst_excess / 1000.0,
             baseline_delay / 1000.0);
    $display("%s: %0d continuations, %0d verify and %0d respond mPackets sent", Name,
             continuations_seen, verifies_seen, responds_seen);
    done = 1;
  end

endmodule
