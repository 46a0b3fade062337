// Transmit merge sublayer with its MAC, editor models and a line monitor, one variant
module tb_mm_tx_env
  import mts_pkg::*;
  import mts_mac_pkg::*;
#(
    parameter bit XGMII = 1'b0,
    // 0: the main run; 1: a flush-cut preemptible copy that an express frame cuts; 2: the verify
    // time lowered below the time already waited; 3: a flush-cut copy that ends past the word of
    // its second cut; 4: cases around the early preemptible grant; 5: a respond mPacket that waits
    // while preemptible frames wait; 6: an addFragSize change that waits while preemptible frames
    // wait
    parameter int SCENARIO = 0
) (
    output logic done,
    output int   errors
);

  import "DPI-C" function void ref_clear();
  import "DPI-C" function void ref_push(input int value);
  import "DPI-C" function int unsigned ref_crc();

  // Figures of the specification: commit event to SFD, cycles per ms, octets per cycle
  localparam int EventToSfd = XGMII ? 16 : 23;
  localparam int CyclesPerMs = XGMII ? 156_250 : 125_000;
  localparam int OctetsPerCycle = XGMII ? 8 : 1;
  localparam int Path = 16;
  localparam logic [3:0][7:0] SmdS = {8'hB3, 8'h7F, 8'h4C, 8'hE6};
  localparam logic [3:0][7:0] SmdC = {8'h2A, 8'h9E, 8'h52, 8'h61};

  logic clk = 0;
  logic rst_n = 0;
  logic link_up = 0;
  mm_cfg_t cfg = '0;
  logic hold = 0;
  logic verify_seen = 0;
  logic respond_seen = 0;
  logic rx_link_up = 1;

  logic exp_request = 0;
  logic [CommitSeqW-1:0] exp_request_seq = '0;
  logic [LenW-1:0] exp_request_wire = '0;
  logic exp_idle = 1;
  logic exp_grant;
  logic exp_valid = 0;
  mac_word_t exp_word = '0;

  logic pre_request = 0;
  logic [CommitSeqW-1:0] pre_request_seq = '0;
  logic [LenW-1:0] pre_request_wire = '0;
  logic [LenW-1:0] pre_request_bytes = '0;
  logic pre_idle = 1;
  logic pre_grant;
  logic pre_valid = 0;
  mac_word_t pre_word = '0;
  logic pre_pull;

  logic mac_valid;
  logic mac_ready;
  mac_word_t mac_word;
  mm_status_t status;
  logic [1:0] frame_end;
  logic frag_tx;
  logic [63:0] txd;
  logic [7:0] txc;

  if (XGMII) begin : gen_clock_x
    always #3.2 clk = ~clk;
  end else begin : gen_clock_g
    always #4 clk = ~clk;
  end

  mts_mm_tx #(
      .XGMII(XGMII)
  ) u_dut (
      .tx_clk           (clk),
      .tx_rst_n         (rst_n),
      .link_up          (link_up),
      .cfg              (cfg),
      .hold             (hold),
      .verify_seen      (verify_seen),
      .respond_seen     (respond_seen),
      .rx_link_up       (rx_link_up),
      .exp_request      (exp_request),
      .exp_request_seq  (exp_request_seq),
      .exp_request_wire (exp_request_wire),
      .exp_idle         (exp_idle),
      .exp_grant        (exp_grant),
      .exp_valid        (exp_valid),
      .exp_word         (exp_word),
      .pre_request      (pre_request),
      .pre_request_seq  (pre_request_seq),
      .pre_request_wire (pre_request_wire),
      .pre_request_bytes(pre_request_bytes),
      .pre_idle         (pre_idle),
      .pre_grant        (pre_grant),
      .pre_valid        (pre_valid),
      .pre_word         (pre_word),
      .pre_pull         (pre_pull),
      .mac_valid        (mac_valid),
      .mac_ready        (mac_ready),
      .mac_word         (mac_word),
      .status           (status),
      .frame_end        (frame_end),
      .frag_tx          (frag_tx)
  );

  if (XGMII) begin : gen_mac_x
    mts_xgmii_tx u_mac (
        .tx_clk   (clk),
        .tx_rst_n (rst_n),
        .mac_valid(mac_valid),
        .mac_ready(mac_ready),
        .mac_word (mac_word),
        .xgmii_txd(txd),
        .xgmii_txc(txc)
    );
  end else begin : gen_mac_g
    logic [7:0] gmii_txd;
    logic gmii_tx_en;
    logic gmii_tx_er;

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

    assign txd = {56'd0, gmii_txd};
    assign txc = {6'd0, gmii_tx_er, gmii_tx_en};
  end

  int cycle = 0;
  always @(posedge clk) cycle <= cycle + 1;

  // ---------------------------------------------------------------------------------------------
  // Frames in commit order, both streams

  typedef struct {
    bit  preemptible;
    byte data[$];
    // A flush-cut copy leaves the editor after sent octets, aborted, shorter than its metadata,
    // and goes out with all of them, or at least abort_min where a cut falls in its last word
    int  sent;
    int  abort_min;
    int  ready;
    int  grant;
    int  request;
    int  start_a;
  } frame_t;

  frame_t frames[$];
  int next_commit = 0;
  int exp_queue[$];
  int pre_queue[$];
  int line_order[$];

  function automatic int wire_of(input int octets);
    if (XGMII) return (octets + 4 + 12 + 7) / 8 + 1;
    return octets + 24;
  endfunction

  // A frame becomes ready to request at cycle ready
  function automatic void add_frame(input bit preemptible, input int length, input int ready);
    frame_t frame;
    frame.preemptible = preemptible;
    for (int i = 0; i < length; i++) frame.data.push_back(byte'($urandom));
    frame.ready   = ready;
    frame.grant   = -1;
    frame.request = -1;
    frame.start_a = -1;
    frame.sent    = length;
    frame.abort_min = length;
    frames.push_back(frame);
    if (preemptible) pre_queue.push_back(frames.size() - 1);
    else exp_queue.push_back(frames.size() - 1);
  endfunction

  // Express path: the first word PATH_CYCLES after the grant, then one word at every MAC pull
  byte exp_bytes[$];
  int exp_first_due = -1;
  int exp_path[$];
  byte pre_bytes[$];
  int pre_current = -1;
  int pre_path[$];

  task automatic load_word(inout byte source[$], output mac_word_t word, input bit first);
    int count = source.size() > 8 ? 8 : source.size();
    word = '0;
    word.first = first;
    word.last = source.size() <= 8;
    word.bytes_m1 = 3'(count - 1);
    for (int i = 0; i < count; i++) word.data[8*i+:8] = source[i];
  endtask

  always @(posedge clk) begin
    if (!link_up) begin
      exp_bytes = {};
      pre_bytes = {};
      exp_first_due = -1;
      exp_path = {};
      pre_current = -1;
      pre_path = {};
    end else begin
      if (exp_valid && mac_ready) begin
        for (int i = 0; i < 8 && exp_bytes.size() != 0; i++) void'(exp_bytes.pop_front());
      end
      // The path holds granted frames until the one ahead has left
      if (exp_bytes.size() == 0 && exp_path.size() != 0) begin
        automatic int id = exp_path.pop_front();
        exp_bytes = frames[id].data;
        exp_first_due = frames[id].grant + Path;
      end
      if (pre_pull) begin
        for (int i = 0; i < 8 && pre_bytes.size() != 0; i++) void'(pre_bytes.pop_front());
      end
      // The preemptible path is a queue: a frame granted behind another follows its last word
      if (pre_bytes.size() == 0 && pre_path.size() != 0) begin
        pre_current = pre_path.pop_front();
        pre_bytes = frames[pre_current].data[0:frames[pre_current].sent-1];
      end
      if (exp_grant) begin
        automatic int id = exp_queue.pop_front();
        frames[id].grant = cycle;
        line_order.push_back(id);
        if (exp_bytes.size() == 0) begin
          exp_bytes = frames[id].data;
          exp_first_due = cycle + Path;
        end else begin
          exp_path.push_back(id);
        end
      end
      if (pre_grant) begin
        automatic int id = pre_queue.pop_front();
        frames[id].grant = cycle;
        line_order.push_back(id);
        if (pre_bytes.size() == 0) begin
          pre_bytes = frames[id].data[0:frames[id].sent-1];
          pre_current = id;
        end else begin
          pre_path.push_back(id);
        end
      end
    end
  end

  // Idle flags follow the queues at the falling edge with the requests. The rising edge pops a
  // granted frame, and an idle flag that changed there would reach the grant logic in the middle
  // of the same edge.
  always @(negedge clk) begin
    mac_word_t word;
    exp_idle = exp_queue.size() == 0;
    pre_idle = pre_queue.size() == 0;
    exp_request = 0;
    pre_request = 0;
    if (link_up && exp_queue.size() != 0 && frames[exp_queue[0]].ready <= cycle) begin
      automatic int id = exp_queue[0];
      exp_request = 1;
      exp_request_seq = CommitSeqW'(id);
      exp_request_wire = LenW'(wire_of(frames[id].data.size()));
      if (frames[id].request < 0) frames[id].request = cycle;
    end
    // The editor can ask for its next frame while the one before is still being pulled
    if (link_up && pre_queue.size() != 0 && frames[pre_queue[0]].ready <= cycle
        && pre_path.size() < 2) begin
      automatic int id = pre_queue[0];
      pre_request = 1;
      pre_request_seq = CommitSeqW'(id);
      pre_request_wire = LenW'(wire_of(frames[id].data.size()));
      pre_request_bytes = LenW'(frames[id].data.size());
    end
    exp_valid = 0;
    if (exp_bytes.size() != 0 && (cycle == exp_first_due || (cycle > exp_first_due && mac_ready))) begin
      exp_valid = 1;
      load_word(exp_bytes, word, cycle == exp_first_due);
      exp_word = word;
    end
    pre_valid = pre_bytes.size() != 0;
    if (pre_valid) begin
      // As the editor does, the first word of a frame carries its first flag
      load_word(pre_bytes, word, pre_current >= 0 && pre_bytes.size() == frames[pre_current].sent);
      word.aborted = word.last && pre_current >= 0
          && frames[pre_current].sent < frames[pre_current].data.size();
      pre_word = word;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Line monitor: mPackets, reassembly, order, timing and sizes

  byte packet[$];
  int packet_start;
  int packet_a;
  int last_end = -100;
  bit in_packet = 0;
  bit monitor_on = 1;
  byte assembly[$];
  int assembly_id = -1;
  int assembly_a = 0;
  int frame_count = 0;
  int frag_count = 0;
  int verify_seen_count = 0;
  int respond_seen_count = 0;
  int verify_cycles[$];
  int respond_checked[$];
  int cut_count = 0;
  int checked = 0;
  int max_delay = 0;
  int hold_since = -1;
  int start_held = -1;
  int bound_octets;

  function automatic bit same(input byte left[$], input byte right[$]);
    if (left.size() != right.size()) return 0;
    foreach (left[i]) if (left[i] != right[i]) return 0;
    return 1;
  endfunction

  function automatic bit is_start(input byte value);
    for (int i = 0; i < 4; i++) if (value == SmdS[i]) return 1;
    return 0;
  endfunction

  function automatic bit is_continue(input byte value);
    for (int i = 0; i < 4; i++) if (value == SmdC[i]) return 1;
    return 0;
  endfunction

  function automatic logic [31:0] crc_of(input byte data[$]);
    ref_clear();
    foreach (data[i]) ref_push(int'(data[i]) & 8'hff);
    return ref_crc();
  endfunction

  task automatic fail(input string text);
    $error("%s at cycle %0d: %s", XGMII ? "XGMII" : "GMII", cycle, text);
    errors++;
  endtask

  // A frame's start on the line: commit order, and the SFD exactly EventToSfd after the commit
  // event, which follows the grant by one cycle
  task automatic frame_started(input int sfd_cycle);
    int id;
    if (line_order.size() == 0) begin
      fail($sformatf("frame start at %0d without a grant", sfd_cycle));
      return;
    end
    id = line_order.pop_front();
    if (id != checked) fail($sformatf("frame %0d started, %0d expected", id, checked));
    if (sfd_cycle - frames[id].grant != EventToSfd + 1) begin
      fail($sformatf("frame %0d: SFD %0d cycles after the grant", id, sfd_cycle - frames[id].grant
           ));
    end
    if (!frames[id].preemptible && frames[id].request >= 0) begin
      int delay = frames[id].grant - frames[id].request;
      if (delay > max_delay) max_delay = delay;
    end
    checked++;
  endtask

  task automatic check_packet();
    byte data[$];
    logic [31:0] sent;
    logic [31:0] expected;
    int sfd_cycle;
    int a;
    if (packet.size() < 8 + 4) begin
      fail($sformatf("mPacket of %0d octets", packet.size()));
      return;
    end
    sfd_cycle = XGMII ? packet_start : packet_start + 7;
    for (int i = 8; i < packet.size() - 4; i++) data.push_back(packet[i]);
    for (int i = 0; i < 4; i++) sent[8*i+:8] = packet[packet.size()-4+i];
    if (packet_start - last_end < (XGMII ? 2 : 12)) begin
      fail($sformatf("short gap before mPacket at %0d", packet_start));
    end

    if (!is_continue(packet[6]) && (packet[7] == 8'hD5 || is_start(packet[7]))) begin
      // Whole express frame, or a preemptible start
      int id = line_order.size() != 0 ? line_order[0] : -1;
      bit start = packet[7] != 8'hD5;
      frame_started(sfd_cycle);
      if (id < 0) return;
      if (start && !frames[id].preemptible) fail($sformatf("express frame %0d sent as SMD-S", id));
      if (start && packet[7] != SmdS[frame_count%4]) fail("SMD-S frame count");
      if (start && start_held > Path + 24) fail("start while held");
      if (!start || !frames[id].preemptible) begin
        if (!same(data, frames[id].data) || sent != crc_of(data)) begin
          int first_diff = 0;
          while (first_diff < data.size() && first_diff < frames[id].data.size()
                 && data[first_diff] == frames[id].data[first_diff])
          first_diff++;
          fail($sformatf(
               "frame %0d (%s) differs: %0d octets, %0d expected, first at %0d",
               id,
               frames[id].preemptible ? "preemptible" : "express",
               data.size(),
               frames[id].data.size(),
               first_diff
               ));
        end
        return;
      end
      if (assembly_id >= 0) fail("new start while a frame is under way");
      frames[id].start_a = packet_a;
      assembly = data;
      assembly_id = id;
      assembly_a = status.frag_size;
      frag_count = 0;
    end else if (is_continue(packet[6])) begin
      if (assembly_id < 0) begin
        fail("continuation without a start");
        return;
      end
      if (packet[6] != SmdC[frame_count%4] || packet[7] != SmdS[frag_count%4]) begin
        fail("SMD-C or fragment count");
      end
      if (start_held > 24) fail("continuation while held");
      frag_count++;
      foreach (data[i]) assembly.push_back(data[i]);
    end else if (packet[7] == 8'h07 || packet[7] == 8'h19) begin
      if (data.size() != 60 || sent != (crc_of(data) ^ 32'hFFFF_0000)) fail("verify or respond");
      foreach (data[i]) if (data[i] != 0) fail("verify data");
      if (assembly_id >= 0) fail("verify or respond inside a preemptible frame");
      if (packet[7] == 8'h07) begin
        verify_seen_count++;
        verify_cycles.push_back(packet_start);
      end else begin
        respond_seen_count++;
        respond_checked.push_back(checked);
      end
      return;
    end else begin
      fail($sformatf("unknown SMD %h %h", packet[6], packet[7]));
      return;
    end

    // Fragment end of the preemptible frame under way
    if (frames[assembly_id].sent < frames[assembly_id].data.size()
        && assembly.size() <= frames[assembly_id].sent
        && assembly.size() >= (frames[assembly_id].abort_min < frames[assembly_id].sent ?
            frames[assembly_id].abort_min : frames[assembly_id].sent)
        && sent == ~crc_of(assembly)) begin
      // The flush-cut copy ends aborted, with the inverse of its FCS
      if (!same(assembly, frames[assembly_id].data[0:assembly.size()-1]))
        fail($sformatf("aborted frame %0d differs", assembly_id));
      assembly_id = -1;
      frame_count++;
    end else if (sent == crc_of(assembly) && assembly.size() == frames[assembly_id].data.size()) begin
      if (!same(assembly, frames[assembly_id].data))
        fail($sformatf("frame %0d differs", assembly_id));
      assembly_id = -1;
      frame_count++;
    end else if (sent == (crc_of(assembly) ^ 32'hFFFF_0000)) begin
      cut_count++;
      a = assembly_a;
      if (data.size() < 64 * (1 + a) - 4) begin
        fail($sformatf(
             "fragment of %0d octets, a=%0d, in force %0d, at %0d",
             data.size(),
             a,
             status.frag_size,
             packet_start
             ));
      end
      if (frames[assembly_id].data.size() - assembly.size() < 60) fail("short remainder");
    end else begin
      fail("neither mCRC nor FCS");
    end
  endtask

  // Start, frame octets and end (mCRC or not) of every mPacket, for the gap checks
  int mpacket_start[$];
  int mpacket_octets[$];
  bit mpacket_cut[$];

  task automatic log_packet();
    int cuts = cut_count;
    check_packet();
    mpacket_start.push_back(packet_start);
    mpacket_octets.push_back(packet.size() - 12);
    mpacket_cut.push_back(cut_count != cuts);
  endtask

  always @(posedge clk) begin
    if (!monitor_on || !link_up) begin
      in_packet = 0;
      packet = {};
    end else if (XGMII) begin
      for (int i = 0; i < 8; i++) begin
        if (!in_packet && txc[i] && txd[8*i+:8] == 8'hFB) begin
          in_packet = 1;
          packet = {8'h55};
          packet_start = cycle;
          packet_a = status.frag_size;
          start_held = hold_since >= 0 ? cycle - hold_since : -1;
        end else if (in_packet && txc[i]) begin
          in_packet = 0;
          log_packet();
          last_end = cycle;
        end else if (in_packet) begin
          packet.push_back(byte'(txd[8*i+:8]));
        end
      end
    end else begin
      if (txc[0]) begin
        if (!in_packet) begin
          packet_start = cycle;
          packet_a = status.frag_size;
          start_held   = hold_since >= 0 ? cycle - hold_since : -1;
        end
        in_packet = 1;
        packet.push_back(byte'(txd[7:0]));
      end else if (in_packet) begin
        in_packet = 0;
        log_packet();
        packet   = {};
        last_end = cycle;
      end
    end
  end

  always @(posedge clk) begin
    if (hold && hold_since < 0) hold_since = cycle;
    if (!hold) hold_since = -1;
  end

  // Hold bound: from the first cycle that sees the hold, the line carries no preemptible octet
  // after the commit-to-SMD time, the SMD and the run that cannot be cut (Hold and release). The
  // hold input here is already synchronized, so the synchronizer term is left out, and one cycle
  // is allowed for the sampling of the monitor.
  bit check_hold_bound = 0;
  bit hold_bound_failed = 0;
  always @(negedge clk) begin
    int run;
    bit pre_packet;
    run = XGMII ? (123 + 64 * status.frag_size + 7) / 8 : 123 + 64 * status.frag_size;
    pre_packet = in_packet && packet.size() > 8 && (is_continue(packet[6])
        || (packet[6] == 8'h55 && is_start(packet[7])));
    if (!hold) hold_bound_failed = 0;
    if (check_hold_bound && hold && hold_since >= 0 && pre_packet && !hold_bound_failed
        && cycle - hold_since > EventToSfd + 1 + run + 1) begin
      fail($sformatf("preemptible octet %0d cycles into a hold, bound %0d", cycle - hold_since,
                     EventToSfd + 1 + run));
      hold_bound_failed = 1;
    end
  end

  // Active state and addFragSize change only while no preemptible frame is under way
  mm_status_t status_last;
  always @(posedge clk) begin
    if (link_up && (status.active != status_last.active || status.frag_size != status_last.frag_size)
        && assembly_id >= 0 && !in_packet) begin
      fail("active state changed inside a preemptible frame");
    end
    status_last <= status;
  end

  // ---------------------------------------------------------------------------------------------
  // Scenarios

  task automatic wait_drained();
    int guard = 0;
    while ((exp_queue.size() != 0 || pre_queue.size() != 0 || line_order.size() != 0
            || assembly_id >= 0 || exp_bytes.size() != 0 || pre_bytes.size() != 0
            || exp_path.size() != 0 || pre_path.size() != 0)
           && guard < 2_000_000) begin
      @(posedge clk);
      guard++;
    end
    repeat (100) @(posedge clk);
    if (guard >= 2_000_000) begin
      fail($sformatf(
           "traffic did not drain: %0d express, %0d preemptible, %0d on the line, %0d",
           exp_queue.size(),
           pre_queue.size(),
           line_order.size(),
           assembly_id
           ));
    end
  endtask

  task automatic random_traffic(input int count, input int pre_percent);
    int at = cycle + 20;
    for (int n = 0; n < count; n++) begin
      bit pre = $urandom_range(0, 99) < pre_percent;
      add_frame(pre, pre ? $urandom_range(60, 1500) : $urandom_range(60, 300), at);
      at += $urandom_range(0, pre ? 300 : 100) / OctetsPerCycle;
    end
    wait_drained();
  endtask

  // An express frame ready at every offset into a preemptible frame; each pair runs alone
  task automatic offset_sweep(input int pre_length, input int step);
    for (int offset = -Path; offset < (pre_length + 24) / OctetsPerCycle; offset += step) begin
      int at = cycle + 10;
      int bound;
      add_frame(1, pre_length, at);
      add_frame(0, 64, at + Path + offset);
      max_delay = 0;
      wait_drained();
      bound = XGMII ? (143 + 64 * cfg.add_frag_size + 7) / 8 : 143 + 64 * cfg.add_frag_size;
      if (max_delay > bound) begin
        fail($sformatf(
             "express delay %0d cycles at a=%0d, frame %0d, offset %0d, bound %0d",
             max_delay,
             cfg.add_frag_size,
             pre_length,
             offset,
             bound
             ));
      end
    end
  endtask

  // Frames that all wait for the line leave back to back: every mPacket that ends with its FCS is
  // followed by the next one exactly its wire time later (Transmit). The gap after a fragment
  // that ends with an mCRC depends on where the cut fell and is not checked here.
  task automatic back_to_back(input bit preemptible[$], input int lengths[$], input string name);
    int first = mpacket_start.size();
    int at = cycle + 5;
    foreach (lengths[i]) add_frame(preemptible[i], lengths[i], at);
    wait_drained();
    if (mpacket_start.size() - first < lengths.size()) begin
      fail($sformatf("%s: mPackets missing", name));
    end
    for (int k = first; k + 1 < mpacket_start.size(); k++) begin
      if (!mpacket_cut[k] && mpacket_start[k+1] - mpacket_start[k] != wire_of(mpacket_octets[k]))
      begin
        fail($sformatf(
             "%s: mPacket %0d of %0d octets, next one %0d cycles after its start, %0d expected",
             name,
             k - first,
             mpacket_octets[k],
             mpacket_start[k+1] - mpacket_start[k],
             wire_of(mpacket_octets[k])
             ));
      end
    end
  endtask

  task automatic run_back_to_back();
    // Two and three preemptible frames, short ones in every end lane, with and without preemption
    for (int active = 0; active < 2; active++) begin
      cfg.p_enable = 1'(active);
      cfg.verify_disable = 1;
      cfg.add_frag_size = 2'd0;
      repeat (10) @(negedge clk);
      if (status.active != 1'(active)) fail("active state not taken");
      for (int length = 60; length < 68; length++) begin
        back_to_back('{1, 1}, '{length, 200}, "two preemptible");
      end
      back_to_back('{1, 1}, '{1500, 1500}, "two long preemptible");
      back_to_back('{1, 1, 1}, '{1000, 60, 301}, "three preemptible");
      back_to_back('{1, 1, 1}, '{61, 62, 63}, "three short preemptible");
      // An express frame between: the first frame cannot be cut at 100 octets
      back_to_back('{1, 0, 1}, '{100, 200, 300}, "express between");
      back_to_back('{1, 0, 1, 1}, '{119, 64, 65, 1500}, "express between, then two");
    end

    // An express frame between that cuts the first frame: its continuation and the next
    // preemptible frame still follow back to back
    cut_count = 0;
    back_to_back('{1, 0, 1}, '{1500, 64, 300}, "express cut between");
    if (cut_count != 1) begin
      fail($sformatf("%0d cuts by the express frame between, 1 expected", cut_count));
    end

    // A hold seen after the second frame's grant: the first frame ends whole, the second starts
    // at its granted time and is cut at its first allowed octet
    for (int length = 200; length <= 1500; length += 1300) begin
      int id;
      int first = mpacket_start.size();
      cut_count = 0;
      add_frame(1, length, cycle + 5);
      add_frame(1, 1500, cycle + 5);
      id = frames.size() - 1;
      wait_grant(id);
      hold = 1;
      repeat (400) @(negedge clk);
      hold = 0;
      wait_drained();
      if (cut_count != 1 || mpacket_start.size() - first != 3 || mpacket_cut[first]
          || mpacket_octets[first+1] != 60) begin
        fail($sformatf("hold after the next grant behind %0d octets: %0d cuts, %0d mPackets",
                       length, cut_count, mpacket_start.size() - first));
      end
    end
    cut_count = 0;
  endtask

  initial begin
    errors = 0;
    done = 0;
    cfg.verify_time_ms = 8'd1;
    repeat (3) @(negedge clk);
    rst_n = 1;
    @(negedge clk);
    link_up = 1;
    repeat (5) @(negedge clk);
    if (SCENARIO == 1) run_flush_cut();
    else if (SCENARIO == 2) run_verify_time();
    else if (SCENARIO == 3) run_flush_second_cut();
    else if (SCENARIO == 4) run_early_grant();
    else if (SCENARIO == 5) run_mpacket_wait();
    else if (SCENARIO == 6) run_change_wait();
    else if (SCENARIO == 7) run_change_held_grant();
    else run_main();

    $display("%s: %0d frames checked, %0d cuts, max express delay %0d cycles, %0d errors",
             XGMII ? "XGMII" : "GMII", checked, cut_count, max_delay, errors);
    done = 1;
  end

  task automatic run_main();
    run_back_to_back();
    cfg.p_enable = 0;
    cfg.verify_disable = 0;
    repeat (10) @(negedge clk);

    // Preemption off: both streams whole as express frames in commit order
    random_traffic(200, 50);
    if (cut_count != 0) fail("cut while preemption was off");

    // Active without verify, every addFragSize
    for (int a = 0; a < 4; a++) begin
      cfg.p_enable = 1;
      cfg.verify_disable = 1;
      cfg.add_frag_size = 2'(a);
      repeat (10) @(negedge clk);
      if (!status.active || status.frag_size != 2'(a)) fail("not active");
      // Longest uncuttable frame, the shortest cuttable one, and a long one
      cut_count = 0;
      offset_sweep(119 + 64 * a, XGMII ? 1 : 3);
      if (cut_count != 0) fail($sformatf("frame of %0d octets cut", 119 + 64 * a));
      offset_sweep(120 + 64 * a, XGMII ? 1 : 3);
      if (cut_count == 0) fail($sformatf("frame of %0d octets never cut", 120 + 64 * a));
      offset_sweep(1500, XGMII ? 7 : 37);
      random_traffic(150, 40);
    end

    // Hold: no preemptible start or continuation, frames on the line cut early
    cfg.add_frag_size = 2'd0;
    fork
      random_traffic(150, 60);
      begin
        repeat (20) begin
          repeat ($urandom_range(200, 3000)) @(negedge clk);
          hold = 1;
          repeat ($urandom_range(100, 2000)) @(negedge clk);
          hold = 0;
        end
      end
    join

    // Verify: three attempts one verify time apart, then FAILED
    cfg.verify_disable = 0;
    cfg.p_enable = 0;
    repeat (10) @(negedge clk);
    if (status.verify_state != VerifyInitial || status.active) fail("not INITIAL");
    verify_seen_count = 0;
    verify_cycles = {};
    cfg.p_enable = 1;
    repeat (4 * CyclesPerMs) @(negedge clk);
    if (verify_seen_count != 3) fail($sformatf("%0d verify mPackets", verify_seen_count));
    for (int i = 1; i < verify_cycles.size(); i++) begin
      if (verify_cycles[i] - verify_cycles[i-1] < CyclesPerMs
          || verify_cycles[i] - verify_cycles[i-1] > CyclesPerMs + 2 * 84) begin
        fail($sformatf("verify spacing %0d", verify_cycles[i] - verify_cycles[i-1]));
      end
    end
    if (status.verify_state != VerifyFailed || status.active) fail("not FAILED");

    // Restart, then a respond: SUCCEEDED and active
    cfg.p_enable = 0;
    repeat (10) @(negedge clk);
    cfg.p_enable = 1;
    repeat (200) @(negedge clk);
    if (status.verify_state != VerifyVerifying) fail("not VERIFYING");
    respond_seen = 1;
    @(negedge clk);
    respond_seen = 0;
    repeat (10) @(negedge clk);
    if (status.verify_state != VerifySucceeded || !status.active) fail("not SUCCEEDED");

    // Receive reset: back to INITIAL, and a verify mPacket at once when the receive side is back,
    // from SUCCEEDED and again in mid-verify
    verify_seen_count = 0;
    rx_link_up = 0;
    repeat (3) @(negedge clk);
    if (status.verify_state != VerifyInitial || status.active) fail("not INITIAL in a receive reset");
    rx_link_up = 1;
    repeat (300) @(negedge clk);
    if (status.verify_state != VerifyVerifying || verify_seen_count != 1) begin
      fail("no verify after a receive reset");
    end
    rx_link_up = 0;
    @(negedge clk);
    rx_link_up = 1;
    repeat (300) @(negedge clk);
    if (status.verify_state != VerifyVerifying || verify_seen_count != 2) begin
      fail("no verify after a receive reset in mid-verify");
    end
    respond_seen = 1;
    @(negedge clk);
    respond_seen = 0;
    repeat (10) @(negedge clk);
    if (status.verify_state != VerifySucceeded || !status.active) begin
      fail("not SUCCEEDED after a receive reset");
    end

    // A respond for every verify received, between frames
    respond_seen_count = 0;
    fork
      random_traffic(40, 50);
      begin
        repeat (3) begin
          repeat ($urandom_range(100, 2000)) @(negedge clk);
          verify_seen = 1;
          @(negedge clk);
          verify_seen = 0;
        end
      end
    join
    repeat (200) @(negedge clk);
    if (respond_seen_count != 3) fail($sformatf("%0d respond mPackets", respond_seen_count));

    // Active state changes only between preemptible frames
    cfg.verify_disable = 1;
    fork
      random_traffic(100, 60);
      begin
        repeat (10) begin
          repeat ($urandom_range(100, 3000)) @(negedge clk);
          cfg.p_enable = !cfg.p_enable;
          cfg.add_frag_size = 2'($urandom_range(0, 3));
        end
      end
    join

    // Link down in mid-fragment, then traffic from a clean start
    cfg.p_enable = 1;
    cfg.add_frag_size = 2'd0;
    repeat (20) @(negedge clk);
    add_frame(1, 1500, cycle + 5);
    add_frame(0, 100, cycle + 200);
    repeat (300 / OctetsPerCycle + 40) @(negedge clk);
    monitor_on = 0;
    link_up = 0;
    repeat (40) @(negedge clk);
    frames = {};
    exp_queue = {};
    pre_queue = {};
    line_order = {};
    assembly_id = -1;
    frame_count = 0;
    checked = 0;
    link_up = 1;
    monitor_on = 1;
    last_end = cycle;
    random_traffic(100, 50);
  endtask

  // Wait for the grant of frame id
  task automatic wait_grant(input int id);
    while (frames[id].grant < 0) @(negedge clk);
  endtask

  // A flush cut leaves a preemptible copy of 1,500 octets (metadata) aborted after 40 octets on
  // GMII and 200 on XGMII. An express frame becomes ready before its SMD-S on GMII, where the
  // earliest cut is the minimum fragment, past the copy's end, and late in it on XGMII, where the
  // latest cut that keeps the express frame on time is past its end. The copy therefore ends
  // before the chosen cut. A good preemptible frame follows, and an express frame ready early in
  // it must cut it within B, with every fragment in the size rules and every frame intact.
  task automatic run_flush_cut();
    int first;
    int second;
    int bound;
    cfg.p_enable = 1;
    cfg.verify_disable = 1;
    for (int a = 0; a < 2; a++) begin
      cfg.add_frag_size = 2'(a);
      repeat (10) @(negedge clk);
      if (!status.active || status.frag_size != 2'(a)) fail("not active");
      bound = XGMII ? (143 + 64 * a + 7) / 8 : 143 + 64 * a;

      add_frame(1, 1500, cycle + 5);
      first = frames.size() - 1;
      frames[first].sent = XGMII ? 200 : 40;
      wait_grant(first);
      add_frame(0, 64, frames[first].grant + (XGMII ? 34 : 6));
      wait_drained();

      max_delay = 0;
      add_frame(1, 1500, cycle + 5);
      second = frames.size() - 1;
      wait_grant(second);
      add_frame(0, 64, frames[second].grant + Path + 24 / OctetsPerCycle);
      wait_drained();
      if (max_delay > bound) begin
        fail($sformatf("express delay %0d cycles after a flush-cut copy, a=%0d, bound %0d",
                       max_delay, a, bound));
      end

      // The copy ends in the word of a cut at the minimum fragment: at the cut's last octet, and
      // 4 octets short of it. It ends aborted there with no fragment and no continuation.
      for (int extra = 0; extra <= 4; extra += 4) begin
        int cuts = cut_count;
        int minimum = 64 * (1 + a) - 4;
        max_delay = 0;
        add_frame(1, 1500, cycle + 5);
        first = frames.size() - 1;
        frames[first].sent = minimum + extra;
        frames[first].abort_min = minimum;
        wait_grant(first);
        add_frame(0, 64, frames[first].grant + 6);
        wait_drained();
        if (cut_count != cuts)
          fail($sformatf("copy of %0d octets cut in its last word", minimum + extra));
        if (max_delay > bound) begin
          fail($sformatf(
               "express delay %0d cycles on a copy ending in its cut word, a=%0d, bound %0d",
               max_delay,
               a,
               bound
               ));
        end
      end
    end
  endtask

  // The verify time is 5 ms, and 3 ms after the first verify mPacket it is lowered to 2 ms. The
  // time has then run out, so the second verify mPacket follows at once.
  task automatic run_verify_time();
    int change;
    cfg.verify_time_ms = 8'd5;
    cfg.verify_disable = 0;
    cfg.p_enable = 1;
    verify_seen_count = 0;
    verify_cycles = {};
    while (verify_seen_count == 0) @(negedge clk);
    repeat (3 * CyclesPerMs) @(negedge clk);
    if (verify_seen_count != 1) begin
      fail($sformatf("%0d verify mPackets before the change", verify_seen_count));
    end
    cfg.verify_time_ms = 8'd2;
    change = cycle;
    repeat (CyclesPerMs) @(negedge clk);
    if (verify_seen_count != 2) begin
      fail($sformatf("%0d verify mPackets within 1 ms of the change", verify_seen_count));
    end else if (verify_cycles[1] - change > 2 * 84 / OctetsPerCycle) begin
      fail($sformatf("second verify mPacket %0d cycles after the change", verify_cycles[1] - change
           ));
    end
  endtask

  // Two holds cut a preemptible copy of 1,500 octets (metadata) at its minimum fragment, after
  // frame octets 60 and 120, and a flush has cut the copy after octet 128. The second cut lies in
  // octets 117 to 124 of the frame, the continuation's word of octets 57 to 64, and the copy ends
  // past that word. So the second cut is made as usual and a last continuation of octets 121 to
  // 128 goes out aborted (Frame preemption, Transmit).
  task automatic run_flush_second_cut();
    int id;
    int cuts;
    int hold_cycles = XGMII ? 60 : 200;
    cfg.p_enable = 1;
    cfg.verify_disable = 1;
    cfg.add_frag_size = 2'd0;
    repeat (10) @(negedge clk);
    if (!status.active) fail("not active");

    for (int sent = 125; sent <= 128; sent += 3) begin
      cuts = cut_count;
      add_frame(1, 1500, cycle + 5);
      id = frames.size() - 1;
      frames[id].sent = sent;
      wait_grant(id);
      @(negedge clk);
      hold = 1;
      repeat (hold_cycles) @(negedge clk);
      hold = 0;
      @(posedge clk iff frag_tx);
      @(negedge clk);
      hold = 1;
      repeat (hold_cycles) @(negedge clk);
      hold = 0;
      repeat (400) @(negedge clk);
      if (cut_count - cuts != 2) begin
        fail($sformatf("copy of %0d octets: %0d cuts, 2 expected", sent, cut_count - cuts));
      end
      if (assembly_id >= 0 || line_order.size() != 0 || pre_bytes.size() != 0) begin
        fail($sformatf("copy of %0d octets did not end aborted with all its octets", sent));
        assembly_id = -1;
        frame_count++;
      end
    end
  endtask

  // ---------------------------------------------------------------------------------------------
  // Cases around the early grant of the next preemptible frame

  // Link down of the transmit FIFOs (a core reset), alone or with a transmit reset, then traffic
  // from a clean start
  task automatic drop_link(input bit transmit_reset);
    monitor_on = 0;
    link_up = 0;
    hold = 0;
    if (transmit_reset) rst_n = 0;
    repeat (40) @(negedge clk);
    frames = {};
    exp_queue = {};
    pre_queue = {};
    line_order = {};
    assembly_id = -1;
    frame_count = 0;
    checked = 0;
    rst_n = 1;
    @(negedge clk);
    link_up = 1;
    monitor_on = 1;
    last_end = cycle;
    repeat (10) @(negedge clk);
    if (!status.active) fail("not active after the link came back");
  endtask

  task automatic wait_paused();
    int guard = 0;
    while (u_dut.pre_state != u_dut.PrePaused && guard < 5000) begin
      @(negedge clk);
      guard++;
    end
    if (guard >= 5000) fail("preemptible frame never paused");
  endtask

  task automatic run_link_down_phases();
    int id;
    for (int transmit_reset = 0; transmit_reset < 2; transmit_reset++) begin
      for (int phase = 0; phase < 5; phase++) begin
        cfg.add_frag_size = 2'd0;
        repeat (10) @(negedge clk);
        case (phase)
          // Starting: granted, first word not yet on the line
          0: begin
            add_frame(1, 1500, cycle + 5);
            id = frames.size() - 1;
            wait_grant(id);
            repeat (Path / 2) @(negedge clk);
          end
          // Live
          1: begin
            add_frame(1, 1500, cycle + 5);
            id = frames.size() - 1;
            wait_grant(id);
            repeat (Path + 200 / OctetsPerCycle) @(negedge clk);
          end
          // Paused behind an express frame
          2: begin
            add_frame(1, 1500, cycle + 5);
            id = frames.size() - 1;
            wait_grant(id);
            add_frame(0, 600, cycle + Path + 100 / OctetsPerCycle);
            wait_paused();
            repeat (4) @(negedge clk);
          end
          // Paused by a hold
          3: begin
            add_frame(1, 1500, cycle + 5);
            id = frames.size() - 1;
            wait_grant(id);
            @(negedge clk);
            hold = 1;
            wait_paused();
            repeat (20) @(negedge clk);
          end
          // A grant held behind the frame on the line (on GMII the second grant comes when the
          // first frame has left the realigner)
          default: begin
            add_frame(1, 200, cycle + 5);
            add_frame(1, 1500, cycle + 5);
            id = frames.size() - 1;
            wait_grant(id);
            if (XGMII && u_dut.next_granted == '0) fail("no grant held at the link down");
            @(negedge clk);
          end
        endcase
        drop_link(1'(transmit_reset));
        random_traffic(30, 60);
      end
    end
  endtask

  // How often the cases met two held grants, and a hold with a grant held
  int two_held = 0;
  int hold_with_held = 0;
  always @(posedge clk) begin
    if (u_dut.next_granted[1]) two_held++;
    if (hold && u_dut.next_granted != '0) hold_with_held++;
  end

  task automatic run_early_grant();
    int base;
    int delta;
    int id;
    int length;
    cfg.p_enable = 1;
    cfg.verify_disable = 1;
    cfg.add_frag_size = 2'd0;
    repeat (10) @(negedge clk);
    if (!status.active) fail("not active");

    // Back to back: eight shortest frames
    back_to_back('{1, 1, 1, 1, 1, 1, 1, 1}, '{60, 60, 60, 60, 60, 60, 60, 60}, "eight shortest");

    // Where the early grant falls behind a 200-octet frame
    add_frame(1, 200, cycle + 5);
    id = frames.size() - 1;
    add_frame(1, 1500, cycle + 5);
    wait_drained();
    delta = frames[id+1].grant - frames[id].grant;
    if (delta <= 0 || delta > wire_of(200)) fail($sformatf("no early grant (%0d)", delta));

    // An express frame whose request meets the early grant, committed after and before it
    for (int express_first = 0; express_first < 2; express_first++) begin
      for (int offset = -3; offset <= 3; offset++) begin
        add_frame(1, 200, cycle + 5);
        id = frames.size() - 1;
        base = cycle + 5;
        if (express_first) begin
          add_frame(0, 64, 1 << 30);
          add_frame(1, 1500, base);
        end else begin
          add_frame(1, 1500, base);
          add_frame(0, 64, 1 << 30);
        end
        wait_grant(id);
        frames[express_first ? id + 1 : id + 2].ready = frames[id].grant + delta + offset;
        wait_drained();
      end
    end

    // A hold around the early grant, with one held grant and, on XGMII, two; then with the held
    // frame flush-cut past and ahead of its cut word. The preemptible octets after the hold are
    // bounded.
    check_hold_bound = 1;
    for (int shape = 0; shape < 4; shape++) begin
      for (int offset = -3; offset <= 3; offset++) begin
        int cuts = cut_count;
        int hold_set;
        int long_id;
        add_frame(1, 200, cycle + 5);
        id = frames.size() - 1;
        if (shape == 1) add_frame(1, 60, cycle + 5);
        add_frame(1, 1500, cycle + 5);
        long_id = frames.size() - 1;
        if (shape == 2) frames[long_id].sent = 90;
        if (shape == 3) frames[long_id].sent = 50;
        wait_grant(id);
        while (cycle < frames[id].grant + delta + offset) @(negedge clk);
        hold = 1;
        hold_set = cycle;
        repeat (400) @(negedge clk);
        hold = 0;
        wait_drained();
        // Granted before the hold was seen, it starts and is cut at its first allowed octet
        if (shape < 3 && frames[long_id].grant < hold_set && cut_count == cuts) begin
          fail($sformatf("hold at offset %0d, shape %0d: the long frame was not cut", offset,
                         shape));
        end
      end
    end
    check_hold_bound = 0;
    if (XGMII && (two_held == 0 || hold_with_held == 0)) begin
      fail($sformatf("cases not met: %0d cycles with two held grants, %0d held under a hold",
                     two_held, hold_with_held));
    end

    // Core reset in every phase of a preemptible frame
    run_link_down_phases();
  endtask

  // Six preemptible frames wait, and a verify mPacket arrives while the first is on the line. The
  // respond goes out once that frame has ended, ahead of the next one, and delays it by its own
  // 84 octet times (Transmit and Verify under Frame preemption).
  task automatic run_mpacket_wait();
    int first;
    int id;
    cfg.p_enable = 1;
    cfg.verify_disable = 1;
    cfg.add_frag_size = 2'd0;
    repeat (10) @(negedge clk);
    if (!status.active) fail("not active");
    for (int held = 0; held < 2; held++) begin
      first = checked;
      respond_seen_count = 0;
      respond_checked = {};
      for (int i = 0; i < 6; i++) add_frame(1, 200, cycle + 5);
      id = frames.size() - 6;
      wait_grant(id);
      // Once with the second frame not yet granted, once with it held behind the first
      if (held) while (frames[id+1].grant < 0) @(negedge clk);
      else repeat (Path + 2) @(negedge clk);
      verify_seen = 1;
      @(negedge clk);
      verify_seen = 0;
      wait_drained();
      if (respond_seen_count != 1) begin
        fail($sformatf("%0d respond mPackets, 1 expected", respond_seen_count));
      end else if (respond_checked[0] - first > 2 + held) begin
        fail($sformatf("respond mPacket after frame %0d of 6, %0d at the latest",
                       respond_checked[0] - first, 2 + held));
      end
    end
  endtask

  // Six preemptible frames wait, and addFragSize changes while the first is on the line. The
  // change takes effect at the end of that frame (Transmit under Frame preemption).
  task automatic run_change_wait();
    int id;
    cfg.p_enable = 1;
    cfg.verify_disable = 1;
    cfg.add_frag_size = 2'd0;
    repeat (10) @(negedge clk);
    if (!status.active) fail("not active");
    for (int i = 0; i < 6; i++) add_frame(1, 200, cycle + 5);
    id = frames.size() - 6;
    wait_grant(id);
    repeat (Path + 2) @(negedge clk);
    cfg.add_frag_size = 2'd1;
    wait_drained();
    for (int i = 0; i < 6; i++) begin
      if (frames[id+i].start_a != (i == 0 ? 0 : 1)) begin
        fail($sformatf("frame %0d of 6 started with addFragSize %0d, %0d expected", i,
                       frames[id+i].start_a, i == 0 ? 0 : 1));
      end
    end
    if (status.frag_size != 2'd1) fail("addFragSize 1 not in force after the frames");
  endtask

  // The same with the second frame already granted behind the first when addFragSize changes.
  // The change takes effect at the end of the frame already granted behind the one on the line,
  // so the first two frames keep the old setting and no later one does (Transmit under Frame
  // preemption).
  task automatic run_change_held_grant();
    int id;
    cfg.p_enable = 1;
    cfg.verify_disable = 1;
    cfg.add_frag_size = 2'd0;
    repeat (10) @(negedge clk);
    if (!status.active) fail("not active");
    for (int i = 0; i < 6; i++) add_frame(1, 200, cycle + 5);
    id = frames.size() - 6;
    wait_grant(id + 1);
    cfg.add_frag_size = 2'd1;
    wait_drained();
    for (int i = 0; i < 6; i++) begin
      if (frames[id+i].start_a != (i <= 1 ? 0 : 1)) begin
        fail($sformatf("frame %0d of 6 started with addFragSize %0d, %0d expected", i,
                       frames[id+i].start_a, i <= 1 ? 0 : 1));
      end
    end
    if (status.frag_size != 2'd1) fail("addFragSize 1 not in force after the frames");
  endtask

endmodule
