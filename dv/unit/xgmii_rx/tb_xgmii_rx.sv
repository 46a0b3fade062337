// XGMII receive MAC: both start lanes, terminate in every lane, errors, backpressure and link
module tb_xgmii_rx;
  import mts_pkg::*;
  import mts_mac_pkg::*;

  import "DPI-C" function void ref_clear();
  import "DPI-C" function void ref_push(input int value);
  import "DPI-C" function int unsigned ref_crc();

  localparam int MaxFrames = 4096;
  localparam int EventLatency = 3;
  localparam int MinGap = 5;

  logic clk = 0;
  logic rst_n = 0;
  logic [63:0] xgmii_rxd = {8{8'h07}};
  logic [7:0] xgmii_rxc = 8'hFF;
  logic link_up = 0;
  logic fifo_valid;
  logic fifo_ready = 1;
  mac_rx_word_t mac_word;
  rx_word_t fifo_word;
  mpacket_e sof_kind;
  logic sof_event;
  logic sof_lane4;

  always #3.2 clk = ~clk;

  mts_xgmii_rx u_dut (
      .rx_clk    (clk),
      .rx_rst_n  (rst_n),
      .xgmii_rxd (xgmii_rxd),
      .xgmii_rxc (xgmii_rxc),
      .link_up   (link_up),
      .fifo_valid(fifo_valid),
      .fifo_ready(fifo_ready),
      .fifo_word (mac_word),
      .sof_event (sof_event),
      .sof_lane4 (sof_lane4),
      .sof_kind  (sof_kind)
  );

  assign fifo_word = mac_word.word;

  byte expected_data[MaxFrames][$];
  mac_status_e expected_status[MaxFrames];
  bit expected_lane4[MaxFrames];

  // mPackets other than express frames: delimiter and CRC result expected on the last word
  bit expected_mpacket[MaxFrames];
  mm_rx_side_t expected_side[MaxFrames];
  int mpackets_checked = 0;

  // Lane stream: bit 8 is the control bit, and a start lane carries the frame id
  int lanes[$];
  int lane_id[$];
  int start_cycle[$];
  int start_id[$];
  int sent = 0;
  int accepted[$];
  int received = 0;
  int aborted = 0;
  int errors = 0;
  int cycle = 0;
  int backpressure = 0;
  int end_lanes[8];
  int start_lanes[2];
  int follow_lanes[7][2];
  byte collected[$];
  bit in_frame = 0;

  always @(posedge clk) cycle <= cycle + 1;

  // Driver: eight lanes a cycle, idle when nothing is queued
  always @(negedge clk) begin
    for (int i = 0; i < 8; i++) begin
      if (lanes.size() != 0) begin
        automatic int value = lanes.pop_front();
        automatic int id = lane_id.pop_front();
        xgmii_rxc[i] = value[8];
        xgmii_rxd[8*i+:8] = value[7:0];
        if (value == 'h1FB) begin
          start_cycle.push_back(cycle + 1);
          start_id.push_back(id);
        end
      end else begin
        xgmii_rxc[i] = 1;
        xgmii_rxd[8*i+:8] = 8'h07;
      end
    end
  end

  // Lanes queued since the last /T/ (or the idle in its place), counting that lane, and the
  // cycle of the last /S/. Both are only known while the queue has not run dry.
  int since_end = 1 << 20;
  int put_count = 0;
  int last_start = -100;
  int last_lane;

  function automatic void put(input int value, input int id = -1);
    lanes.push_back(value);
    lane_id.push_back(id);
    since_end++;
    put_count++;
  endfunction

  // Queue one frame: idles until gap lanes follow the last /T/ (the /T/ counted, as the standard
  // counts the interpacket gap) and the start lane is lane 0, lane 4 or, with either_lane, the
  // first of the two. Then /S/, preamble, SFD, data and /T/. The control character error_code
  // stands in place of error_run data bytes from error_at, and a frame without terminate has an
  // idle in place of its /T/.
  //
  // The expected frame follows the receive rules: a frame ends at its /T/, or where its /T/ was
  // lost, before a run of eight idles or before the idles that lead up to the next /S/ in lane 0
  // or 4, and a /S/ in the cycle right after the cycle of a taken start is no start.
  task automatic send(input int length, input bit bad_fcs, input int error_at, input int gap,
                      input bit lane4, input int error_code = 'h1FE, input int error_run = 1,
                      input bit terminate = 1, input bit either_lane = 0, input bit bare_end = 0);
    byte data[$];
    int id;
    logic [31:0] fcs;
    int kept;
    int start_lane;
    bit ignored;
    mac_status_e status;

    ref_clear();
    for (int i = 0; i < length - 4; i++) begin
      data.push_back(byte'($urandom));
      ref_push(int'(data[i]) & 8'hff);
    end
    fcs = ref_crc();
    if (bad_fcs) fcs ^= 32'h1 << $urandom_range(0, 31);
    for (int i = 0; i < 4 && data.size() < length; i++) data.push_back(byte'(fcs >> (8 * i)));
    while (data.size() < length) data.push_back(byte'($urandom));

    // Placement of /S/. A queue that ran dry was padded to a whole cycle by the driver.
    if (lanes.size() == 0) begin
      since_end  = 1 << 20;
      put_count  = (put_count + 7) / 8 * 8;
      last_start = -100;
    end
    while (since_end < gap || (either_lane ? lanes.size() % 4 != 0 :
                               lanes.size() % 8 != (lane4 ? 4 : 0)))
      put('h107);
    start_lane = lanes.size() % 8;
    ignored = lanes.size() != 0 && put_count / 8 == last_start + 1;
    if (!ignored) last_start = put_count / 8;
    last_lane = start_lane;

    kept = length > MaxRxFrameBytes ? MaxRxFrameBytes + 1 : length;
    // Without its /T/, a trailing run of idles in place of data joins the idles after the frame
    if (!terminate && error_code == 'h107 && error_at >= 0 && error_at + error_run == length &&
        kept == length)
      kept = error_at;
    // A /S/ in lane 0 or 4 in place of data ends the frame there
    if (error_code == 'h1FB && error_at >= 0 && error_at < kept &&
        (start_lane + 8 + error_at) % 4 == 0) begin
      kept = error_at;
      terminate = 1;
    end
    if ((error_at >= 0 && error_at < kept) || (!terminate && length <= MaxRxFrameBytes) ||
        kept < length && error_code == 'h1FB && length <= MaxRxFrameBytes)
      status = MacRxError;
    else if (length > MaxRxFrameBytes) status = MacOversize;
    else if (length < MinFrameBytes) status = MacRunt;
    else if (bad_fcs) status = MacFcsError;
    else status = MacOk;

    if (ignored) begin
      id = -1;
    end else begin
      id = sent++;
      expected_status[id] = status;
      expected_lane4[id] = start_lane == 4;
      expected_data[id] = {};
      for (int i = 0; i < kept; i++)
      expected_data[id].push_back(in_error(i, error_at, error_run) ? byte'(error_code) : data[i]);
      start_lanes[start_lane==4]++;
    end

    put('h1FB, id);
    for (int i = 0; i < 6; i++) put('h055);
    put('h0D5);
    for (int i = 0; i < length; i++)
      put(in_error(i, error_at, error_run) ? error_code : int'(data[i]) & 8'hff);
    end_lanes[lanes.size()%8]++;
    since_end = 0;
    if (terminate || !bare_end) put(terminate ? 'h1FD : 'h107);
    while (lanes.size() > 64) @(negedge clk);
  endtask

  // One mPacket: /S/, five 0x55, the two delimiter octets (0x55 and the SMD, or SMD-C and the
  // fragment count), the octets and /T/
  task automatic send_mpacket(input int octet7, input int octet8, input byte octets[$],
                              input mm_rx_side_t side, input int gap, input bit lane4);
    int id;
    if (lanes.size() == 0) begin
      since_end  = 1 << 20;
      put_count  = (put_count + 7) / 8 * 8;
      last_start = -100;
    end
    while (since_end < gap || lanes.size() % 8 != (lane4 ? 4 : 0)) put('h107);
    last_start = put_count / 8;
    id = sent++;
    expected_mpacket[id] = 1;
    expected_side[id] = side;
    expected_data[id] = octets;
    expected_status[id] = MacOk;
    expected_lane4[id] = lane4;
    put('h1FB, id);
    for (int i = 0; i < 5; i++) put('h055);
    put(octet7);
    put(octet8);
    foreach (octets[i]) put(int'(octets[i]) & 8'hff);
    since_end = 0;
    put('h1FD);
    while (lanes.size() > 64) @(negedge clk);
  endtask

  // /S/ followed by 0x55 in the seven lanes after it, which is no start, then data and /T/. A
  // start event or a frame from it fails, because it registers no frame.
  task automatic send_no_start(input byte octets[$], input bit lane4);
    if (lanes.size() == 0) begin
      since_end = 1 << 20;
      put_count = (put_count + 7) / 8 * 8;
    end
    while (since_end < MinGap || lanes.size() % 8 != (lane4 ? 4 : 0)) put('h107);
    put('h1FB);
    for (int i = 0; i < 7; i++) put('h055);
    foreach (octets[i]) put(int'(octets[i]) & 8'hff);
    since_end = 0;
    put('h1FD);
    while (lanes.size() > 64) @(negedge clk);
  endtask

  function automatic mm_rx_side_t side_of(input mpacket_e kind, input int frame_count,
                                          input int frag_count, input bit fcs_ok,
                                          input bit mcrc_ok);
    mm_rx_side_t side;
    side = '0;
    side.kind = kind;
    side.frame_count = 2'(frame_count);
    side.frag_count = 2'(frag_count);
    side.frag_count_ok = kind == MpContinue;
    side.fcs_ok = fcs_ok;
    side.mcrc_ok = mcrc_ok;
    return side;
  endfunction

  // A preemptible frame of length octets (FCS included) cut after the given frame octets, with
  // an express frame between fragments when asked. The CRCs come from zlib.
  task automatic send_preempted(input int length, input int cuts[$], input int frame_count,
                                input bit express_between, input bit corrupt_last,
                                input int gap = 12);
    byte frame[$];
    byte octets[$];
    logic [31:0] crc;
    int from;
    ref_clear();
    for (int i = 0; i < length - 4; i++) begin
      frame.push_back(byte'($urandom));
      ref_push(int'(frame[i]) & 8'hff);
    end
    crc = ref_crc();
    for (int i = 0; i < 4; i++) frame.push_back(byte'(crc >> (8 * i)));
    if (corrupt_last) frame[length-1] ^= 8'h01;
    cuts.push_back(length);
    from = 0;
    foreach (cuts[k]) begin
      octets = {};
      for (int i = from; i < cuts[k]; i++) octets.push_back(frame[i]);
      if (k < cuts.size() - 1) begin
        ref_clear();
        for (int i = 0; i < cuts[k]; i++) ref_push(int'(frame[i]) & 8'hff);
        crc = ref_crc() ^ 32'hFFFF_0000;
        for (int i = 0; i < 4; i++) octets.push_back(byte'(crc >> (8 * i)));
      end
      if (k == 0) begin
        send_mpacket(
            'h055, int'(SmdStart[frame_count]), octets, side_of(
            MpStart, frame_count, 0, k == cuts.size() - 1 && !corrupt_last, k < cuts.size() - 1),
            gap, $urandom_range(0, 1));
      end else begin
        send_mpacket(int'(SmdContinue[frame_count]), int'(FragCount[(k-1)%4]), octets, side_of(
                     MpContinue,
                     frame_count,
                     (k - 1) % 4,
                     k == cuts.size() - 1 && !corrupt_last,
                     k < cuts.size() - 1
                     ), gap, $urandom_range(0, 1));
      end
      from = cuts[k];
      if (express_between && k < cuts.size() - 1) begin
        send($urandom_range(64, 200), 0, -1, gap, $urandom_range(0, 1));
      end
    end
  endtask

  function automatic bit in_error(input int index, input int error_at, input int error_run);
    return error_at >= 0 && index >= error_at && index < error_at + error_run;
  endfunction

  // The driver takes whole cycles from the head, so queue position n goes out in lane n mod 8

  task automatic drain();
    while (lanes.size() != 0) @(negedge clk);
    repeat (4) @(negedge clk);
    since_end = 1 << 20;
  endtask

  // Start events
  always @(posedge clk) begin
    if (sof_event) begin
      automatic int id = -1;
      while (start_cycle.size() != 0 && start_cycle[0] + EventLatency < cycle + 1) begin
        void'(start_cycle.pop_front());
        void'(start_id.pop_front());
      end
      if (start_cycle.size() != 0 && start_cycle[0] + EventLatency == cycle + 1) begin
        id = start_id.pop_front();
        void'(start_cycle.pop_front());
      end
      if (id < 0) begin
        $error("start event at cycle %0d without a start %0d cycles before", cycle + 1,
               EventLatency);
        errors++;
      end else begin
        if (sof_lane4 != expected_lane4[id]) begin
          $error("frame %0d: lane-4 flag %0d", id, sof_lane4);
          errors++;
        end
        if (sof_kind != (expected_mpacket[id] ? expected_side[id].kind : MpExpress)) begin
          $error("start event of %0d: delimiter %s", id, sof_kind.name());
          errors++;
        end
        accepted.push_back(id);
      end
    end
  end

  // FIFO collector
  always @(posedge clk) begin
    if (!link_up) begin
      in_frame <= 0;
      collected = {};
    end else if (fifo_valid && fifo_ready) begin
      if (fifo_word.first == in_frame) begin
        $error("first flag %0d inside frame %0d", fifo_word.first, in_frame);
        errors++;
      end
      if (!fifo_word.empty) begin
        for (int i = 0; i <= int'(fifo_word.bytes_m1); i++)
        collected.push_back(byte'(fifo_word.data[8*i+:8]));
      end
      in_frame <= !fifo_word.last;
      if (fifo_word.last) check_frame(fifo_word.status, mac_word.side);
    end
  end

  task automatic check_frame(input mac_status_e status, input mm_rx_side_t side);
    int id;
    if (accepted.size() == 0) begin
      $error("frame end without a start event");
      errors++;
      collected = {};
      return;
    end
    id = accepted.pop_front();
    received++;
    if (expected_mpacket[id]) begin
      mpackets_checked++;
      if (side != expected_side[id] || status == MacAborted || collected != expected_data[id]) begin
        $error("mPacket %0d: side %p, expected %p, %0d bytes, %0d expected, status %s", id, side,
               expected_side[id], collected.size(), expected_data[id].size(), status.name());
        errors++;
      end
      collected = {};
      return;
    end
    if (status != MacAborted && (side.kind != MpExpress || side.mcrc_ok)) begin
      $error("frame %0d: delimiter %s, mCRC flag %0d", id, side.kind.name(), side.mcrc_ok);
      errors++;
    end
    if (status == MacAborted) begin
      aborted++;
      if (backpressure == 0) begin
        $error("frame %0d aborted without backpressure", id);
        errors++;
      end
      void'(collected.pop_back());
      for (int i = 0; i < collected.size(); i++) begin
        if (i >= expected_data[id].size() || collected[i] != expected_data[id][i]) begin
          $error("aborted frame %0d: byte %0d differs", id, i);
          errors++;
          break;
        end
      end
    end else begin
      if (status != expected_status[id]) begin
        $error("frame %0d: status %s, expected %s", id, status.name(), expected_status[id].name());
        errors++;
      end
      if (collected != expected_data[id]) begin
        $error("frame %0d: %0d bytes received, %0d expected, or contents differ", id,
               collected.size(), expected_data[id].size());
        errors++;
      end
    end
    collected = {};
  endtask

  always @(negedge clk) begin
    unique case (backpressure)
      0: fifo_ready = 1;
      1: fifo_ready = $urandom_range(0, 3) != 0;
      default: fifo_ready = $urandom_range(0, 15) == 0;
    endcase
  end

  task automatic expect_all(input int from, input string phase);
    drain();
    repeat (10) @(negedge clk);
    if (accepted.size() != 0 || received != sent - from) begin
      $error("%s: %0d frames sent, %0d received, %0d pending", phase, sent - from, received,
             accepted.size());
      errors++;
    end
  endtask

  int length_list[] = '{
      63,
      64,
      65,
      71,
      72,
      73,
      1518,
      1999,
      2000,
      2001,
      2002,
      2007,
      2008,
      2009,
      2050
  };

  initial begin
    int first;
    int length;
    repeat (3) @(negedge clk);
    rst_n = 1;
    repeat (5) @(negedge clk);

    // Link down: nothing taken
    send(100, 0, -1, 12, 0);
    drain();
    if (received != 0 || accepted.size() != 0) begin
      $error("frame taken while the link is down");
      errors++;
    end
    received = 0;
    first = sent;
    link_up = 1;
    repeat (4) @(negedge clk);

    // Every length up to 80 from both start lanes, so /T/ falls in every lane, and the limits
    for (int n = 0; n <= 80; n++) begin
      send(n, 0, -1, 12, 0);
      send(n, 0, -1, 12, 1);
    end
    foreach (length_list[i]) begin
      send(length_list[i], 0, -1, 12, 0);
      send(length_list[i], 0, -1, 12, 1);
    end
    expect_all(first, "lengths");

    // Random mix with errors and short gaps
    received = 0;
    first = sent;
    for (int n = 0; n < 400; n++) begin
      length = $urandom_range(0, 9) == 0 ? $urandom_range(0, 70) : $urandom_range(60, 1600);
      send(length, $urandom_range(0, 5) == 0, $urandom_range(0, 7) == 0 ? $urandom_range(0, length
           ) : -1, $urandom_range(5, 20), $urandom_range(0, 1));
    end
    expect_all(first, "random");
    for (int i = 0; i < 8; i++) begin
      if (end_lanes[i] == 0) begin
        $error("no frame terminated in lane %0d", i);
        errors++;
      end
    end

    // Other control characters, and runs of up to seven idles, in place of data bytes in every
    // lane: the frame runs on to its /T/, except at a /S/ in lane 0 or 4. Frames whose /T/ is an
    // idle followed by the gap end before that idle.
    received = 0;
    first = sent;
    for (int n = 0; n < 16; n++) begin
      send(100 + n, 0, 60 + n, 12, n[0], 'h107);
      send(100 + n, 0, 60 + n, 12, n[0], 'h107, 7);
      send(100 + n, 0, 60 + n, 12, n[0], 'h19C);
      send(100 + n, 0, 60 + n, 12, n[0], 'h1FB);
      send(100 + n, 0, 99 + n - n % 7, 12, n[0], 'h107, 1 + n % 7);
      send(64 + n, 0, -1, 12, n[0], 'h1FE, 1, 0);
      send(64 + n, 0, 50, 12, n[0], 'h107, 3, 0);
    end
    expect_all(first, "control characters");

    // Minimum gap after every kind of frame end, with its /T/ in every lane. The good frames that
    // follow take the first start lane at least MinGap bytes after the /T/, which is lane 0 after
    // a /T/ in lanes 0 to 3 and lane 4 after lanes 4 to 7.
    received = 0;
    first = sent;
    for (int t = 0; t < 8; t++) begin
      for (int kind = 0; kind < 7; kind++) begin
        automatic bit lane4 = (t + kind) % 2 == 1;
        automatic int offset = (t - (lane4 ? 4 : 0) + 16) % 8;
        unique case (kind)
          0: send(64 + offset, 0, -1, MinGap, lane4);
          1: send(2008 + offset, 0, -1, MinGap, lane4);
          2: send(40 + offset, 0, -1, MinGap, lane4);
          3: send(96 + offset, 0, 30, MinGap, lane4);
          4: send(96 + offset, 1, -1, MinGap, lane4);
          5: send(96 + offset, 0, -1, MinGap, lane4, 'h1FE, 1, 0);
          default: send(offset, 0, -1, MinGap, lane4);
        endcase
        send(64 + $urandom_range(0, 7), 0, -1, MinGap, 0, 'h1FE, 1, 1, 1);
        follow_lanes[kind][last_lane==4]++;
        send(64 + $urandom_range(0, 7), 0, -1, MinGap, 0, 'h1FE, 1, 1, 1);
      end
    end
    for (int n = 0; n < 300; n++) send(64 + $urandom_range(0, 7), 0, -1, MinGap, 0, 'h1FE, 1, 1, 1);
    expect_all(first, "minimum gap");
    foreach (follow_lanes[kind]) begin
      if (follow_lanes[kind][0] == 0 || follow_lanes[kind][1] == 0) begin
        $error("frame end %0d: minimum gap starts in lane 0 %0d, lane 4 %0d", kind,
               follow_lanes[kind][0], follow_lanes[kind][1]);
        errors++;
      end
    end

    // Below the minimum gap every frame is still taken: gaps of one to four bytes, which can put
    // /S/ in the cycle of the /T/, and /S/ right after the last byte of a frame whose /T/ was
    // lost. A /S/ in the cycle right after a start ends that frame but starts none.
    received = 0;
    first = sent;
    for (int n = 0; n < 64; n++) begin
      send(64 + n % 8, 0, -1, 1 + n / 16, n[0], 'h1FE, 1, 1, 1);
      send(64 + n % 8, 0, -1, 1 + n / 16, n[0], 'h1FE, 1, 0, 1, 1);
    end
    for (int n = 0; n < 16; n++) begin
      send(n % 2 == 0 ? 4 : 0, 0, -1, MinGap, n[0], 'h1FE, 1, 0, 0, 1);
      send(100, 0, -1, 0, 0, 'h1FE, 1, 1, 1);
      send(64 + n, 0, -1, MinGap, 0, 'h1FE, 1, 1, 1);
    end
    expect_all(first, "below the minimum gap");

    // Heavy backpressure: aborted frames, but every event gets its frame
    backpressure = 2;
    for (int n = 0; n < 200; n++) send($urandom_range(0, 400), 0, -1, 12, $urandom_range(0, 1));
    drain();
    // An abort decided under backpressure can still wait in the queue, so let it out first
    for (int n = 0; n < 2000 && accepted.size() != 0; n++) @(negedge clk);
    backpressure = 0;
    repeat (100) @(negedge clk);
    if (accepted.size() != 0) begin
      $error("heavy backpressure: %0d events without frames", accepted.size());
      errors++;
    end
    if (aborted == 0) begin
      $error("heavy backpressure aborted nothing");
      errors++;
    end

    // Link rises in mid-frame: that frame is ignored, the next one taken
    link_up  = 0;
    received = 0;
    send(600, 0, -1, 12, 0);
    repeat (30) @(negedge clk);
    link_up = 1;
    drain();
    if (received != 0 || accepted.size() != 0) begin
      $error("frame under way when the link rose was taken");
      errors++;
    end
    first = sent;
    send(200, 0, -1, 12, 1);
    expect_all(first, "after link rise");

    // Reset in mid-frame, then a frame right after
    send(600, 0, -1, 12, 0);
    repeat (30) @(negedge clk);
    rst_n   = 0;
    link_up = 0;
    @(negedge clk);
    rst_n   = 1;
    link_up = 1;
    drain();
    accepted = {};
    received = 0;
    first = sent;
    send(64, 0, -1, 5, 0);
    expect_all(first, "after reset");

    // mPackets: preempted frames at every fragment size, express frames between fragments, verify
    // and respond, unknown SMDs, and every mPacket at the minimum gap
    received = 0;
    first = sent;
    for (int a = 0; a < 4; a++) begin
      int cut;
      cut = 64 * (1 + a) - 4;
      send_preempted(cut + 64, '{cut}, a, 0, 0);
      send_preempted(cut + 64 + $urandom_range(0, 300), '{cut}, a, 1, 0);
      send_preempted(3 * cut + 64, '{cut, 2 * cut + 1}, (a + 1) % 4, 1, 0);
      send_preempted(6 * cut + 64, '{cut, 2 * cut, 3 * cut, 4 * cut, 5 * cut}, a, a[0], 0);
      send_preempted(cut + 100, '{cut}, a, 1, 1);
    end
    for (int n = 0; n < 60; n++) begin
      int length;
      int cuts[$];
      int at;
      length = $urandom_range(124, 1500);
      at = 0;
      cuts = {};
      while (length - at >= 64 + 124) begin
        at += $urandom_range(60, length - at - 64);
        cuts.push_back(at);
        if ($urandom_range(0, 2) == 0) break;
      end
      send_preempted(length, cuts, n % 4, $urandom_range(0, 1), $urandom_range(0, 7) == 0,
                     $urandom_range(0, 1) ? MinGap : 12);
    end
    begin
      byte zeros[$];
      byte octets[$];
      logic [31:0] crc;
      mm_rx_side_t side;
      ref_clear();
      for (int i = 0; i < 60; i++) begin
        zeros.push_back(8'h00);
        ref_push(0);
      end
      crc = ref_crc() ^ 32'hFFFF_0000;
      octets = zeros;
      for (int i = 0; i < 4; i++) octets.push_back(byte'(crc >> (8 * i)));
      for (int lane4 = 0; lane4 < 2; lane4++) begin
        send_mpacket('h055, int'(SmdVerify), octets, side_of(MpVerify, 0, 0, 0, 1), MinGap, lane4);
        send_mpacket('h055, int'(SmdRespond), octets, side_of(MpRespond, 0, 0, 0, 1), MinGap,
                     lane4);
        send_mpacket('h055, 'hA5, zeros, side_of(MpUnknown, 0, 0, 0, 0), MinGap, lane4);
        side = side_of(MpContinue, 3, 0, 0, 0);
        side.frag_count_ok = 0;
        send_mpacket(int'(SmdContinue[3]), 'h00, zeros, side, MinGap, lane4);
      end
    end
    expect_all(first, "mPackets");
    if (mpackets_checked == 0) begin
      $error("no mPacket checked");
      errors++;
    end

    // 0x55 where the SMD belongs is no start, and the frame behind it is taken
    received = 0;
    first = sent;
    begin
      byte octets[$];
      for (int i = 0; i < 100; i++) octets.push_back(byte'($urandom));
      for (int lane4 = 0; lane4 < 2; lane4++) begin
        send_no_start(octets, lane4);
        send(100, 0, -1, 12, lane4);
      end
    end
    expect_all(first, "0x55 in place of the SMD");

    $display("%0d frames sent, %0d aborted under backpressure, %0d mPackets checked, %0d errors",
             sent, aborted, mpackets_checked, errors);
    $display("starts in lane 0: %0d, lane 4: %0d", start_lanes[0], start_lanes[1]);
    if (errors == 0) $display("TEST PASSED");
    else $fatal(1, "TEST FAILED");
    $finish;
  end

  // Watchdog
  initial begin
    repeat (800_000) @(posedge clk);
    $fatal(1, "watchdog expired");
  end

endmodule
