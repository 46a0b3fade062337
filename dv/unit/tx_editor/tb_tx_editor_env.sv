// One variant of the transmit editor testbench: FIFO model, stamp return, editor, MAC and reference
module tb_tx_editor_env #(
    parameter bit XGMII = 1'b0,
    // 0: every case, 1: a run of stripped copies only, 2: copies cut by a flush only, 3: pairs of
    // short copies back to back, 4: cut copies between two whole ones, 5: a fill pause at every
    // commit
    parameter int SCENARIO = 0,
    // Transmit FIFO words at release, raised by the FIFO depth for a preemptible editor
    parameter int RELEASE_WORDS = XGMII ? 8 : 4
) (
    output logic done,
    output int   errors
);
  import mts_pkg::*;
  import mts_mac_pkg::*;

  import "DPI-C" function void ref_clear();
  import "DPI-C" function void ref_push(input int value);
  import "DPI-C" function int unsigned ref_crc();

  localparam int LevelW = 6;
  localparam int FifoDepth = 32;
  localparam int MaxFrames = 16384;
  localparam int PathCycles = EditPathCycles;
  localparam int EventToSfd = XGMII ? XgmiiTxEventToSfd : GmiiTxEventToSfd;

  logic clk = 0;
  logic rst_n = 0;
  logic link_up = 0;
  logic fifo_valid;
  logic fifo_ready;
  tx_word_t fifo_word;
  logic [LevelW-1:0] fifo_level;
  logic fifo_end = 0;
  logic commit_event;
  logic egress_stamp_valid = 0;
  logic [ResStampW-1:0] egress_stamp = '0;
  logic mac_valid;
  logic mac_ready;
  mac_word_t mac_word;
  logic [7:0] gmii_txd;
  logic gmii_tx_en;
  logic gmii_tx_er;
  logic [63:0] xgmii_txd;
  logic [7:0] xgmii_txc;

  if (XGMII) begin : gen_clock_x
    always #3.2 clk = ~clk;
  end else begin : gen_clock_g
    always #4 clk = ~clk;
  end

  // Every request is granted at once, as on a port without preemptible traffic
  logic start_request;

  mts_tx_editor #(
      .XGMII        (XGMII),
      .RELEASE_WORDS(RELEASE_WORDS),
      .LEVEL_W      (LevelW)
  ) u_dut (
      .tx_clk            (clk),
      .tx_rst_n          (rst_n),
      .link_up           (link_up),
      .fifo_valid        (fifo_valid),
      .fifo_ready        (fifo_ready),
      .fifo_word         (fifo_word),
      .fifo_level        (fifo_level),
      .fifo_end          (fifo_end),
      .start_request     (start_request),
      .start_seq         (),
      .start_wire        (),
      .start_bytes       (),
      .idle              (),
      .start_grant       (start_request),
      .commit_event      (commit_event),
      .egress_stamp_valid(egress_stamp_valid),
      .egress_stamp      (egress_stamp),
      .mac_valid         (mac_valid),
      .mac_ready         (mac_ready),
      .mac_word          (mac_word)
  );

  if (XGMII) begin : gen_mac_x
    mts_xgmii_tx u_mac (
        .tx_clk   (clk),
        .tx_rst_n (rst_n),
        .mac_valid(mac_valid),
        .mac_ready(mac_ready),
        .mac_word (mac_word),
        .xgmii_txd(xgmii_txd),
        .xgmii_txc(xgmii_txc)
    );
    assign gmii_txd   = '0;
    assign gmii_tx_en = 1'b0;
    assign gmii_tx_er = 1'b0;
  end else begin : gen_mac_g
    mts_gmii_tx u_mac (
        .tx_clk    (clk),
        .tx_rst_n  (rst_n),
        .mac_valid (mac_valid),
        .mac_ready (mac_ready),
        .mac_word  (mac_word),
        .gmii_txd  (gmii_txd),
        .gmii_tx_en(gmii_tx_en),
        .gmii_tx_er(gmii_tx_er)
    );
    assign xgmii_txd = '0;
    assign xgmii_txc = '1;
  end

  int cycle = 0;
  always @(posedge clk) cycle <= cycle + 1;

  // Frames as stored, their metadata and what the test did to them
  byte stored[MaxFrames][$];
  tx_meta_t meta[MaxFrames];
  logic [ResStampW-1:0] ingress[MaxFrames];
  logic [ResStampW-1:0] egress[MaxFrames];
  bit bad_fcs[MaxFrames];
  int bad_word[MaxFrames];
  bit late[MaxFrames];
  int cut_bytes[MaxFrames];
  int queued = 0;
  int committed = 0;
  int checked = 0;
  int commit_cycle[MaxFrames];
  int stats_insert = 0;
  int stats_strip = 0;
  int stats_pad = 0;
  int stats_udp = 0;
  int stats_l2 = 0;
  int stats_aborted = 0;
  bit back_to_back = 0;

  // Transmit FIFO model
  tx_word_t fifo_q[$];
  tx_word_t source_q[$];
  int fill_mode = 0;
  int fill_credit = 0;
  int pause_delay = 0;
  int pause_start = -1;
  int pause_end = -1;

  assign fifo_valid = fifo_q.size() != 0;
  assign fifo_word  = fifo_valid ? fifo_q[0] : '0;
  assign fifo_level = fifo_q.size() > 63 ? 6'd63 : LevelW'(fifo_q.size());

  // The queue changes at the falling edge, away from the edge at which the editor samples it
  bit fifo_take;
  always @(posedge clk) fifo_take = fifo_valid && fifo_ready;

  always @(negedge clk) begin
    int pushes;
    if (fifo_take) void'(fifo_q.pop_front());
    fifo_take = 0;
    // Fill: all at once, at about 1.7 times line rate, or at exactly 1.7 times line rate with no
    // word for RELEASE_WORDS word times from pause_delay cycles after every commit
    unique case (fill_mode)
      0: pushes = 8;
      2: begin
        // The first push after a commit comes at this edge, in its commit_event cycle
        if (commit_event) begin
          pause_start = cycle + pause_delay;
          pause_end   = pause_start + RELEASE_WORDS * (XGMII ? 1 : 8);
        end
        if (cycle >= pause_start && cycle < pause_end) begin
          pushes = 0;
          fill_credit = 0;
        end else begin
          fill_credit += 17;
          pushes = fill_credit / (XGMII ? 10 : 80);
          fill_credit -= pushes * (XGMII ? 10 : 80);
        end
      end
      default: pushes = XGMII ? (cycle % 3 == 0 ? 1 : 2) : (cycle % 4 == 0 ? 1 : 0);
    endcase
    for (int i = 0; i < pushes && source_q.size() != 0 && fifo_q.size() < FifoDepth; i++)
    fifo_q.push_back(source_q.pop_front());
    fifo_end = 0;
    foreach (fifo_q[i]) if (fifo_q[i].meta || fifo_q[i].last) fifo_end = 1;
  end

  // Stamp return
  int stamp_due[$];
  int stamp_id[$];
  int stamp_delay = 6;
  always @(posedge clk) begin
    egress_stamp_valid <= 0;
    if (commit_event && rst_n) begin
      automatic int id = committed;
      committed++;
      commit_cycle[id] = cycle + 1;
      stamp_due.push_back(cycle + (late[id] ? 200 : stamp_delay));
      stamp_id.push_back(id);
      egress[id] = {$urandom, $urandom};
    end
    if (stamp_due.size() != 0 && stamp_due[0] <= cycle) begin
      void'(stamp_due.pop_front());
      egress_stamp_valid <= 1;
      egress_stamp <= egress[stamp_id.pop_front()];
    end
  end

  // Frame builder: headers as the switch sees them, random payload, FCS by zlib
  task automatic add_frame(input int length, input rtag_action_e action, input bit ctag,
                           input ptp_kind_e kind, input bit corrupt_fcs, input int bad_index,
                           input bit late_stamp);
    int id = queued++;
    byte frame[$];
    int offset;
    int corr = 0;
    logic [31:0] fcs;
    bit has_rtag = action == RtagStrip || (action == RtagKeep && $urandom_range(0, 1));

    for (int i = 0; i < 12; i++) frame.push_back(byte'($urandom));
    if (ctag) begin
      frame.push_back(8'h81);
      frame.push_back(8'h00);
      frame.push_back(byte'($urandom));
      frame.push_back(byte'($urandom));
    end
    if (has_rtag) begin
      frame.push_back(8'hF1);
      frame.push_back(8'hC1);
      frame.push_back(8'h00);
      frame.push_back(8'h00);
      frame.push_back(byte'($urandom));
      frame.push_back(byte'($urandom));
    end
    unique case (kind)
      PtpL2: begin
        frame.push_back(8'h88);
        frame.push_back(8'hF7);
        corr = frame.size() + 8;
      end
      PtpUdp: begin
        frame.push_back(8'h08);
        frame.push_back(8'h00);
        offset = frame.size();
        for (int i = 0; i < 20; i++) frame.push_back(byte'($urandom));
        frame[offset]   = 8'h45;
        frame[offset+9] = 8'd17;
        for (int i = 0; i < 8; i++) frame.push_back(byte'($urandom));
        frame[offset+22] = 8'h01;
        frame[offset+23] = 8'h3F;
        corr = frame.size() + 8;
      end
      default: begin
        frame.push_back(byte'($urandom));
        frame.push_back(byte'($urandom));
      end
    endcase
    // A PTP header is 34 bytes, and the correctionField starts at its byte 8
    while (frame.size() < length - 4 || (corr != 0 && frame.size() < corr + 26))
      frame.push_back(byte'($urandom));
    ref_clear();
    foreach (frame[i]) ref_push(int'(frame[i]) & 8'hff);
    fcs = ref_crc();
    if (corrupt_fcs) fcs ^= 32'h0100_0000;
    for (int i = 0; i < 4; i++) frame.push_back(byte'(fcs >> (8 * i)));

    stored[id] = frame;
    meta[id] = '0;
    meta[id].length = LenW'(frame.size());
    meta[id].rtag_action = action;
    meta[id].seq = 16'($urandom);
    meta[id].ctag = ctag;
    meta[id].rtag_present = has_rtag;
    meta[id].ptp_kind = kind;
    meta[id].corr_offset = 6'(corr);
    ingress[id] = {$urandom, $urandom};
    bad_fcs[id] = corrupt_fcs;
    bad_word[id] = bad_index;
    late[id] = late_stamp;
    cut_bytes[id] = -1;

    source_q.push_back('{meta: 1'b1, last: 1'b0, bad: 1'b0, cut: 1'b0, bytes_m1: 3'd7,
                       data: meta[id], res_stamp: ingress[id]});
    for (int w = 0; w < (frame.size() + 7) / 8; w++) begin
      tx_word_t word = '0;
      int bytes = frame.size() - 8 * w > 8 ? 8 : frame.size() - 8 * w;
      for (int i = 0; i < bytes; i++) word.data[8*i+:8] = frame[8*w+i];
      word.bytes_m1 = 3'(bytes - 1);
      word.last = w == (frame.size() + 7) / 8 - 1;
      word.bad = w == bad_index;
      source_q.push_back(word);
    end
  endtask

  // A copy cut by a flush after its first read_bytes: those words, then the cut word, and
  // nothing more of the stored frame
  task automatic add_cut_frame(input int length, input rtag_action_e action, input bit ctag,
                               input int read_bytes);
    int id = queued;
    int words = read_bytes / 8;
    add_frame(length, action, ctag, PtpNone, 0, -1, 0);
    cut_bytes[id] = read_bytes;
    repeat ((stored[id].size() + 7) / 8 - words) void'(source_q.pop_back());
    source_q.push_back('{meta: 1'b0, last: 1'b1, bad: 1'b1, cut: 1'b1, bytes_m1: 3'd7,
                       data: 64'd0, res_stamp: '0});
  endtask

  // Data bytes of the whole copy, edited and padded
  function automatic int whole_bytes(input int id);
    int bytes = stored[id].size() - 4;
    if (meta[id].rtag_action == RtagInsert) bytes += 6;
    if (meta[id].rtag_action == RtagStrip) bytes -= 6;
    return bytes < 60 ? 60 : bytes;
  endfunction

  // Reference edit, written from the rule
  task automatic reference(input int id, output byte edited[$], output bit aborted,
                           output int corr_at);
    int position = meta[id].ctag ? 16 : 12;
    int kept = stored[id].size() - 4;
    logic [63:0] field;
    logic [47:0] residence;
    // A cut copy keeps the data bytes read. The R-TAG is inserted only when the stored byte at its
    // position was read, and only the R-TAG bytes read are stripped.
    if (cut_bytes[id] >= 0 && cut_bytes[id] < kept) kept = cut_bytes[id];
    edited = stored[id][0:kept-1];
    unique case (meta[id].rtag_action)
      RtagInsert: begin
        byte tag[6];
        tag = '{8'hF1, 8'hC1, 8'h00, 8'h00, meta[id].seq[15:8], meta[id].seq[7:0]};
        if (kept > position) for (int i = 5; i >= 0; i--) edited.insert(position, tag[i]);
      end
      RtagStrip: for (int i = 0; i < 6 && position < edited.size(); i++) edited.delete(position);
      default:   ;
    endcase
    // Then at most eight zero bytes, which stop where the whole copy, edited and padded, would
    // end ahead of its FCS
    if (cut_bytes[id] >= 0) begin
      int zeros = whole_bytes(id) - edited.size() < 8 ? whole_bytes(id) - edited.size() : 8;
      repeat (zeros) edited.push_back(8'h00);
      aborted = 1;
      corr_at = -1;
      return;
    end
    while (edited.size() < 60) edited.push_back(8'h00);
    corr_at = -1;
    if (meta[id].ptp_kind != PtpNone) begin
      corr_at = int'(meta[id].corr_offset) + (meta[id].rtag_action == RtagInsert ? 6 :
          meta[id].rtag_action == RtagStrip ? -6 : 0);
      for (int i = 0; i < 8; i++) field[8*(7-i)+:8] = edited[corr_at+i];
      residence = egress[id] - ingress[id];
      field = field + 64'(residence);
      if (!late[id]) for (int i = 0; i < 8; i++) edited[corr_at+i] = field[8*(7-i)+:8];
      if (meta[id].ptp_kind == PtpUdp) begin
        edited[corr_at-10] = 8'h00;
        edited[corr_at-9]  = 8'h00;
      end
    end
    aborted = bad_fcs[id] || bad_word[id] >= 0 || late[id];
  endtask

  // Output monitor at the MAC port
  byte out_bytes[$];
  bit out_aborted;
  int first_pull;
  int previous_commit = -1;
  int previous_wire = 0;

  always @(posedge clk) begin
    if (rst_n && mac_valid && mac_ready) begin
      if (mac_word.first) begin
        out_bytes  = {};
        first_pull = cycle + 1;
      end
      for (int i = 0; i <= int'(mac_word.bytes_m1); i++)
      out_bytes.push_back(byte'(mac_word.data[8*i+:8]));
      if (mac_word.last) begin
        out_aborted = mac_word.aborted;
        check_frame();
      end
    end
    if (rst_n && mac_valid && !mac_ready) begin
      $error("MAC not ready for a word leaving the path");
      errors++;
    end
  end

  task automatic check_frame();
    int id = checked++;
    byte edited[$];
    bit aborted;
    int corr_at;
    int wire_bytes;
    int wire_time;
    reference(id, edited, aborted, corr_at);
    if (out_aborted != aborted) begin
      $error("%s frame %0d: aborted %0d, expected %0d", XGMII ? "XGMII" : "GMII", id, out_aborted,
             aborted);
      errors++;
    end
    if (out_bytes.size() != edited.size()) begin
      $error("%s frame %0d: %0d bytes, expected %0d", XGMII ? "XGMII" : "GMII", id,
             out_bytes.size(), edited.size());
      errors++;
    end else begin
      foreach (edited[i]) begin
        if (late[id] && corr_at >= 0 && i >= corr_at && i < corr_at + 8) continue;
        if (out_bytes[i] != edited[i]) begin
          $error("%s frame %0d: byte %0d is %h, expected %h (action %s, corr at %0d)",
                 XGMII ? "XGMII" : "GMII", id, i, out_bytes[i], edited[i],
                 meta[id].rtag_action.name(), corr_at);
          errors++;
          break;
        end
      end
    end
    if (first_pull - commit_cycle[id] != PathCycles - 1) begin
      $error("frame %0d: first word pulled %0d cycles after the commit event", id,
             first_pull - commit_cycle[id]);
      errors++;
    end

    // Commits follow each other by at least the wire time of the frame before, the whole copy's
    // for a cut one
    wire_bytes = whole_bytes(id);
    wire_time = XGMII ? 1 + (wire_bytes + 4 + 12 + 7) / 8 : wire_bytes + 4 + 20;
    if (previous_commit >= 0 && commit_cycle[id] - previous_commit < previous_wire) begin
      $error("frame %0d: committed %0d cycles after the previous one, wire time %0d", id,
             commit_cycle[id] - previous_commit, previous_wire);
      errors++;
    end
    // From a full FIFO the next frame follows at exactly the wire time
    if (previous_commit >= 0 && fill_mode == 0 && back_to_back
        && commit_cycle[id] - previous_commit != previous_wire) begin
      $error("%s frame %0d: committed %0d cycles after the previous one, wire time %0d",
             XGMII ? "XGMII" : "GMII", id, commit_cycle[id] - previous_commit, previous_wire);
      errors++;
    end
    previous_commit = commit_cycle[id];
    previous_wire   = wire_time;

    if (meta[id].rtag_action == RtagInsert) stats_insert++;
    if (meta[id].rtag_action == RtagStrip) stats_strip++;
    if (stored[id].size() - 4 + (meta[id].rtag_action == RtagInsert ? 6 :
        meta[id].rtag_action == RtagStrip ? -6 : 0) < 60)
      stats_pad++;
    if (meta[id].ptp_kind == PtpUdp) stats_udp++;
    if (meta[id].ptp_kind == PtpL2) stats_l2++;
    if (aborted) stats_aborted++;
  endtask

  // SFD on the line against the commit event
  int sfd_seen = 0;
  bit line_active = 0;
  always @(posedge clk) begin
    if (rst_n) begin
      if (XGMII) begin
        if (xgmii_txc[0] && xgmii_txd[7:0] == 8'hFB) check_sfd(cycle + 1);
      end else begin
        if (gmii_tx_en && gmii_txd == 8'hD5 && !line_active) check_sfd(cycle + 1);
        line_active <= gmii_tx_en && (line_active || gmii_txd == 8'hD5);
      end
    end
  end

  task automatic check_sfd(input int at);
    int id = sfd_seen++;
    if (at - commit_cycle[id] != EventToSfd) begin
      $error("%s frame %0d: SFD %0d cycles after the commit event, expected %0d",
             XGMII ? "XGMII" : "GMII", id, at - commit_cycle[id], EventToSfd);
      errors++;
    end
  endtask

  task automatic wait_idle();
    while (checked < queued || source_q.size() != 0) @(posedge clk);
    repeat (40) @(posedge clk);
  endtask

  function automatic rtag_action_e random_action();
    int pick = $urandom_range(0, 2);
    return pick == 0 ? RtagKeep : pick == 1 ? RtagInsert : RtagStrip;
  endfunction

  function automatic ptp_kind_e random_kind();
    int pick = $urandom_range(0, 2);
    return pick == 0 ? PtpNone : pick == 1 ? PtpL2 : PtpUdp;
  endfunction

  initial begin
    done   = 0;
    errors = 0;
    repeat (3) @(negedge clk);
    rst_n   = 1;
    link_up = 1;

    if (SCENARIO == 1) begin
      strip_run();
      done = 1;
    end else if (SCENARIO == 2) begin
      cut_copies();
      report_counts();
      done = 1;
    end else if (SCENARIO == 3) begin
      short_pairs();
      report_counts();
      done = 1;
    end else if (SCENARIO == 4) begin
      cut_between();
      report_counts();
      done = 1;
    end else if (SCENARIO == 5) begin
      release_pause();
      report_counts();
      done = 1;
    end else begin
      every_case();
      done = 1;
    end
  end

  // Ten stripped copies of 1,129 bytes back to back from an idle line. Each one takes 142 stored
  // words in the FIFO and 143 cycles on the XGMII line, so every commit must follow the one before
  // it by exactly 143 cycles.
  task automatic strip_run();
    back_to_back = 1;
    stamp_delay = 9;
    previous_commit = -1;
    for (int n = 0; n < 10; n++) add_frame(1129, RtagStrip, 0, PtpNone, 0, -1, 0);
    wait_idle();
    previous_commit = -1;
    for (int n = 0; n < 10; n++) add_frame(1129, RtagStrip, n % 2, PtpL2, 0, -1, 0);
    wait_idle();
    back_to_back = 0;
    report_counts();
  endtask

  // Copies cut by a flush, each alone in the FIFO with no later frame behind it. Each must leave
  // at once, and the next frame no earlier than the whole cut copy's wire time after it.
  task automatic cut_copies();
    int lengths[4] = '{200, 600, 1500, 200};
    int reads  [4] = '{96, 32, 64, 8};
    foreach (lengths[n]) begin
      int committed_before = committed;
      int waited = 0;
      repeat (100) @(posedge clk);
      add_cut_frame(lengths[n], RtagKeep, 0, reads[n]);
      while (committed == committed_before && waited < 200) begin
        @(posedge clk);
        waited++;
      end
      if (committed == committed_before) begin
        $error("%s: copy of %0d bytes cut after %0d waits in the editor", XGMII ? "XGMII" : "GMII",
               lengths[n], reads[n]);
        errors++;
      end
      add_frame(100, RtagKeep, 0, PtpNone, 0, -1, 0);
      wait_idle();
    end
  endtask

  // A cut copy between two whole ones, all three back to back, then a padded stripped copy. The
  // unedited cuts leave the last stored word unread, where it holds only stored FCS bytes or a few
  // data bytes and the FCS. The edited ones cut an inserted copy ahead of, at and past the R-TAG
  // position, cut a stripped copy ahead of, inside and past its R-TAG, and cut short stripped
  // copies whose zero bytes stop at their padded length. Each copy must start exactly the wire
  // time of the whole copy before it after that one.
  typedef struct {
    int length;
    rtag_action_e action;
    bit ctag;
    int read_bytes;
  } cut_case_t;

  task automatic cut_between();
    cut_case_t cases[$] = '{
        '{74, RtagKeep, 0, 72},
        '{73, RtagKeep, 0, 72},
        '{76, RtagKeep, 0, 72},
        '{78, RtagKeep, 0, 72},
        '{130, RtagKeep, 0, 128},
        '{132, RtagKeep, 0, 128},
        '{134, RtagKeep, 0, 128},
        '{600, RtagKeep, 0, 96},
        '{1025, RtagKeep, 0, 1024},
        '{100, RtagInsert, 0, 8},
        '{100, RtagInsert, 0, 16},
        '{100, RtagInsert, 1, 8},
        '{100, RtagInsert, 1, 16},
        '{100, RtagInsert, 1, 24},
        '{100, RtagInsert, 0, 96},
        '{64, RtagInsert, 0, 56},
        '{64, RtagInsert, 1, 56},
        '{70, RtagInsert, 1, 64},
        '{66, RtagStrip, 0, 64},
        '{66, RtagStrip, 0, 56},
        '{66, RtagStrip, 0, 8},
        '{66, RtagStrip, 0, 16},
        '{66, RtagStrip, 1, 16},
        '{65, RtagStrip, 1, 64},
        '{65, RtagStrip, 1, 56},
        '{69, RtagStrip, 0, 64},
        '{69, RtagStrip, 1, 64},
        '{69, RtagStrip, 0, 56},
        '{69, RtagStrip, 1, 56},
        '{70, RtagStrip, 0, 64},
        '{130, RtagStrip, 0, 128},
        '{1025, RtagStrip, 1, 1024},
        '{200, RtagStrip, 1, 96}
    };
    foreach (cases[n]) begin
      int waited = 0;
      back_to_back = 1;
      previous_commit = -1;
      add_frame(400, RtagKeep, 0, PtpNone, 0, -1, 0);
      add_cut_frame(cases[n].length, cases[n].action, cases[n].ctag, cases[n].read_bytes);
      add_frame(66, RtagStrip, 0, PtpNone, 0, -1, 0);
      add_frame(100, RtagKeep, 0, PtpNone, 0, -1, 0);
      while ((checked < queued || source_q.size() != 0) && waited < 8000) begin
        @(posedge clk);
        waited++;
      end
      if (checked < queued) begin
        $error("%s: copy of %0d bytes (%s, C-tag %0d) cut after %0d, %0d of the 4 copies out",
               XGMII ? "XGMII" : "GMII", cases[n].length, cases[n].action.name(), cases[n].ctag,
               cases[n].read_bytes, 4 - (queued - checked));
        errors++;
        break;
      end
      back_to_back = 0;
      wait_idle();
    end
  endtask

  // Pairs of copies back to back from an idle line, each pair followed by a third copy. The first
  // copy of a pair is released with the least lead in the edit buffer, and the next two must
  // each start exactly the wire time of the copy before after it. The
  // XGMII sweep takes every R-TAG action, with and without a C-tag, for every length of 64 to 72
  // bytes (stripped copies of up to 69 bytes are padded) and two long ones. The GMII sweep takes
  // the padded stripped copies only. Last, a run of every padded stripped copy twice over, then
  // an unedited one.
  task automatic short_pairs();
    int sizes[$];
    rtag_action_e actions[$];
    bit ctags[$];
    rtag_action_e swept[3] = '{RtagStrip, RtagKeep, RtagInsert};
    for (int length = 64; length <= 72; length++) begin
      foreach (swept[a]) begin
        for (int ctag = 0; ctag < 2; ctag++) begin
          if (XGMII || (swept[a] == RtagStrip && length <= 69)) begin
            sizes.push_back(length);
            actions.push_back(swept[a]);
            ctags.push_back(ctag);
          end
        end
      end
    end
    if (XGMII) begin
      foreach (swept[a]) begin
        for (int ctag = 0; ctag < 2; ctag++) begin
          sizes.push_back(1129);
          actions.push_back(swept[a]);
          ctags.push_back(ctag);
          sizes.push_back(1130);
          actions.push_back(swept[a]);
          ctags.push_back(ctag);
        end
      end
    end
    stamp_delay = 9;
    foreach (sizes[x]) begin
      foreach (sizes[y]) begin
        int z = (7 * x + y) % sizes.size();
        back_to_back = 1;
        previous_commit = -1;
        add_frame(sizes[x], actions[x], ctags[x], PtpNone, 0, -1, 0);
        add_frame(sizes[y], actions[y], ctags[y], PtpNone, 0, -1, 0);
        add_frame(sizes[z], actions[z], ctags[z], PtpNone, 0, -1, 0);
        wait_idle();
        back_to_back = 0;
      end
    end

    back_to_back = 1;
    previous_commit = -1;
    repeat (2) begin
      for (int length = 64; length <= 69; length++) begin
        add_frame(length, RtagStrip, 1, PtpNone, 0, -1, 0);
        add_frame(length < 69 ? length + 1 : 64, RtagStrip, 0, PtpNone, 0, -1, 0);
      end
    end
    add_frame(64, RtagKeep, 0, PtpNone, 0, -1, 0);
    wait_idle();
    back_to_back = 0;
  endtask

  // Copies fed at exactly 1.7 times line rate from an idle editor, so each is committed with the
  // least it may hold, and a fill pause of RELEASE_WORDS word times from its commit, moved a word
  // time later each round. The lengths include those whose last stored word holds only stored FCS
  // bytes, and the release rule must keep the path from running dry.
  task automatic release_pause();
    int lengths[$] = '{64, 65, 66, 68, 69, 70, 72, 73, 76, 77, 80, 129, 130, 1025, 1026, 2000};
    rtag_action_e swept[3] = '{RtagStrip, RtagKeep, RtagInsert};
    fill_mode = 2;
    stamp_delay = 3;
    for (int delay = 0; delay <= 2 * RELEASE_WORDS; delay++) begin
      pause_delay = delay * (XGMII ? 1 : 8);
      foreach (lengths[n]) begin
        foreach (swept[a]) begin
          for (int ctag = 0; ctag < 2; ctag++) begin
            add_frame(lengths[n], swept[a], ctag, PtpNone, 0, -1, 0);
            wait_idle();
          end
        end
      end
    end
    fill_mode = 0;
  endtask

  task automatic report_counts();
    $display(
        "%s: %0d frames, %0d inserts, %0d strips, %0d padded, %0d L2 PTP, %0d UDP PTP, %0d aborted",
        XGMII ? "XGMII" : "GMII", queued, stats_insert, stats_strip, stats_pad, stats_l2,
        stats_udp, stats_aborted);
    if (checked != queued || sfd_seen != queued) begin
      $error("%0d frames queued, %0d checked, %0d SFDs", queued, checked, sfd_seen);
      errors++;
    end
  endtask

  task automatic every_case();
    automatic rtag_action_e actions[3] = '{RtagKeep, RtagInsert, RtagStrip};
    automatic ptp_kind_e kinds[3] = '{PtpNone, PtpL2, PtpUdp};

    // Minimum and maximum frames with every edit, tag and message kind
    foreach (actions[a]) begin
      foreach (kinds[k]) begin
        for (int ctag = 0; ctag < 2; ctag++) begin
          add_frame(64, actions[a], ctag, kinds[k], 0, -1, 0);
          add_frame(65, actions[a], ctag, kinds[k], 0, -1, 0);
          add_frame(69, actions[a], ctag, kinds[k], 0, -1, 0);
          add_frame(70, actions[a], ctag, kinds[k], 0, -1, 0);
          add_frame(2000, actions[a], ctag, kinds[k], 0, -1, 0);
        end
      end
    end
    wait_idle();

    // Bad FCS, bad words anywhere, late stamp
    for (int n = 0; n < 12; n++)
      add_frame($urandom_range(64, 300), random_action(), n % 2, random_kind(), 1, -1, 0);
    for (int n = 0; n < 12; n++) add_frame(200, random_action(), n % 2, random_kind(), 0, n * 2, 0);
    wait_idle();
    $assertoff(0, u_dut.a_sum_in_time);
    add_frame(128, RtagKeep, 0, PtpL2, 0, -1, 1);
    add_frame(128, RtagInsert, 1, PtpUdp, 0, -1, 1);
    wait_idle();
    while (stamp_due.size() != 0) @(posedge clk);
    repeat (10) @(posedge clk);
    $asserton(0, u_dut.a_sum_in_time);

    // Random traffic, back to back from a full FIFO
    back_to_back = 1;
    stamp_delay = 9;
    previous_commit = -1;

    // Three stripped frames of 1,129 bytes from an idle line, each read from the FIFO in one
    // cycle more than its wire time
    for (int n = 0; n < 3; n++) add_frame(1129, RtagStrip, 0, PtpNone, 0, -1, 0);
    wait_idle();
    previous_commit = -1;

    // A stripped L2 PTP frame right after a frame with a bad word
    add_frame(690, RtagKeep, 0, PtpNone, 0, 6, 0);
    add_frame(1134, RtagStrip, 0, PtpL2, 0, -1, 0);

    for (int n = 0; n < 150; n++) begin
      add_frame($urandom_range(0, 3) == 0 ? $urandom_range(64, 80) : $urandom_range(64, 1500),
                random_action(), $urandom_range(0, 1), random_kind(), $urandom_range(0, 15) == 0,
                $urandom_range(0, 20) == 0 ? $urandom_range(0, 7) : -1, 0);
    end
    wait_idle();
    back_to_back = 0;

    // Fill at about 1.7 times line rate: the release rule keeps the path from running dry
    fill_mode = 1;
    stamp_delay = 3;
    for (int n = 0; n < 60; n++) begin
      add_frame($urandom_range(64, 1500), random_action(), $urandom_range(0, 1), random_kind(), 0,
                -1, 0);
    end
    wait_idle();
    fill_mode = 0;

    cut_copies();
    cut_between();

    // Reset in mid-frame, then a frame at once
    add_frame(1500, RtagKeep, 0, PtpL2, 0, -1, 0);
    while (committed < queued) @(posedge clk);
    repeat (30) @(negedge clk);
    rst_n   = 0;
    link_up = 0;
    @(negedge clk);
    rst_n = 1;
    link_up = 1;
    fifo_q = {};
    source_q = {};
    stamp_due = {};
    stamp_id = {};
    checked = queued;
    sfd_seen = queued;
    committed = queued;
    previous_commit = -1;
    add_frame(64, RtagInsert, 0, PtpUdp, 0, -1, 0);
    wait_idle();
    report_counts();
  endtask

endmodule
