// GMII receive MAC: framing, status, packing, FIFO backpressure, link changes and mPackets
module tb_gmii_rx;
  import mts_pkg::*;
  import mts_mac_pkg::*;

  import "DPI-C" function void ref_clear();
  import "DPI-C" function void ref_push(input int value);
  import "DPI-C" function int unsigned ref_crc();

  localparam int MaxFrames = 4096;
  localparam int MaxBytes = 2100;
  localparam int EventLatency = 2;
  localparam int MinGap = 8;

  logic clk = 0;
  logic rst_n = 0;
  logic [7:0] gmii_rxd = 0;
  logic gmii_rx_dv = 0;
  logic gmii_rx_er = 0;
  logic link_up = 0;
  logic fifo_valid;
  logic fifo_ready = 1;
  mac_rx_word_t mac_word;
  rx_word_t fifo_word;
  mpacket_e sof_kind;
  logic sof_event;

  always #4 clk = ~clk;

  mts_gmii_rx u_dut (
      .rx_clk    (clk),
      .rx_rst_n  (rst_n),
      .gmii_rxd  (gmii_rxd),
      .gmii_rx_dv(gmii_rx_dv),
      .gmii_rx_er(gmii_rx_er),
      .link_up   (link_up),
      .fifo_valid(fifo_valid),
      .fifo_ready(fifo_ready),
      .fifo_word (mac_word),
      .sof_event (sof_event),
      .sof_kind  (sof_kind)
  );

  assign fifo_word = mac_word.word;

  // Expected frames, indexed by the id given when the SFD goes out
  byte expected_data[MaxFrames][$];
  mac_status_e expected_status[MaxFrames];
  int sfd_cycle[MaxFrames];
  int sent_backpressure[MaxFrames];
  int sent = 0;
  int current = -1;

  // mPackets other than express frames: delimiter and CRC result expected on the last word
  bit expected_mpacket[MaxFrames];
  mm_rx_side_t expected_side[MaxFrames];
  int mpackets_checked = 0;

  int accepted[$];
  int received = 0;
  int aborted = 0;
  int errors = 0;
  int cycle = 0;
  int backpressure = 0;
  byte collected[$];
  bit in_frame = 0;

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

  always @(posedge clk) cycle <= cycle + 1;

  // Line driver
  task automatic idle(input int cycles);
    repeat (cycles) begin
      @(negedge clk);
      gmii_rx_dv = 0;
      gmii_rx_er = 0;
      gmii_rxd   = 8'h00;
    end
  endtask

  // length counts the bytes after the SFD; the FCS is appended when it fits
  // A preamble_error puts gmii_rx_er into the preamble, which makes it a receive error too
  task automatic send(input int length, input bit bad_fcs, input int error_at, input int preamble,
                      input bit odd_preamble = 0, input bit preamble_error = 0);
    byte data[$];
    int id;
    logic [31:0] fcs;
    mac_status_e status;
    int kept;

    ref_clear();
    for (int i = 0; i < length - 4; i++) begin
      data.push_back(byte'($urandom));
      ref_push(int'(data[i]) & 8'hff);
    end
    fcs = ref_crc();
    if (bad_fcs) fcs ^= 32'h1 << $urandom_range(0, 31);
    for (int i = 0; i < 4 && data.size() < length; i++) data.push_back(byte'(fcs >> (8 * i)));
    while (data.size() < length) data.push_back(byte'($urandom));

    kept = length > MaxRxFrameBytes ? MaxRxFrameBytes + 1 : length;
    if ((error_at >= 0 && error_at < kept) || (preamble_error && preamble > 0)) status = MacRxError;
    else if (length > MaxRxFrameBytes) status = MacOversize;
    else if (length < MinFrameBytes) status = MacRunt;
    else if (bad_fcs) status = MacFcsError;
    else status = MacOk;

    id = sent++;
    expected_status[id] = status;
    expected_data[id] = {};
    for (int i = 0; i < kept; i++) expected_data[id].push_back(data[i]);

    for (int i = 0; i < preamble; i++) begin
      @(negedge clk);
      gmii_rx_dv = 1;
      gmii_rxd   = odd_preamble ? 8'($urandom_range(0, 8'hD4)) : 8'h55;
      gmii_rx_er = preamble_error && i == preamble - 1;
    end
    @(negedge clk);
    gmii_rxd = 8'hD5;
    gmii_rx_dv = 1;
    gmii_rx_er = 0;
    current = id;
    sfd_cycle[id] = cycle + 1;
    sent_backpressure[id] = backpressure;
    for (int i = 0; i < length; i++) begin
      @(negedge clk);
      gmii_rxd   = data[i];
      gmii_rx_er = i == error_at;
    end
    @(negedge clk);
    gmii_rx_dv = 0;
    gmii_rx_er = 0;
  endtask

  // Start events name the frame on the line
  always @(posedge clk) begin
    if (sof_event) begin
      if (current < 0 || sfd_cycle[current] + EventLatency != cycle + 1) begin
        $error("start event at cycle %0d does not follow an SFD by %0d cycles", cycle,
               EventLatency);
        errors++;
      end
      if (current >= 0 && sof_kind != (expected_mpacket[current] ? expected_side[current].kind :
                                       MpExpress)) begin
        $error("start event of %0d: delimiter %s", current, sof_kind.name());
        errors++;
      end
      accepted.push_back(current);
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
    if (side.kind != MpExpress || side.mcrc_ok) begin
      $error("frame %0d: delimiter %s, mCRC flag %0d", id, side.kind.name(), side.mcrc_ok);
      errors++;
    end
    if (status == MacAborted) begin
      aborted++;
      // A frame sent under backpressure can end after it is lifted
      if (sent_backpressure[id] == 0) begin
        $error("frame %0d aborted without backpressure", id);
        errors++;
      end
      // Only the bytes before the abort word are data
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

  // FIFO ready pattern: always, light or heavy backpressure
  always @(negedge clk) begin
    unique case (backpressure)
      0: fifo_ready = 1;
      1: fifo_ready = $urandom_range(0, 3) != 0;
      default: fifo_ready = $urandom_range(0, 15) == 0;
    endcase
  end

  // One mPacket: preamble octets, delimiter, optional fragment count octet, then the octets
  task automatic send_mpacket(input int preamble, input byte smd, input int frag_octet,
                              input byte octets[$], input mm_rx_side_t side);
    int id;
    id = sent++;
    expected_mpacket[id] = 1;
    expected_side[id] = side;
    expected_data[id] = octets;
    expected_status[id] = MacOk;
    for (int i = 0; i < preamble; i++) begin
      @(negedge clk);
      gmii_rx_dv = 1;
      gmii_rx_er = 0;
      gmii_rxd   = 8'h55;
    end
    @(negedge clk);
    gmii_rxd = smd;
    current = id;
    sfd_cycle[id] = cycle + 1;
    sent_backpressure[id] = backpressure;
    if (frag_octet >= 0) begin
      @(negedge clk);
      gmii_rxd = 8'(frag_octet);
    end
    foreach (octets[i]) begin
      @(negedge clk);
      gmii_rxd = octets[i];
    end
    @(negedge clk);
    gmii_rx_dv = 0;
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
            7, SmdStart[frame_count], -1, octets, side_of(
            MpStart, frame_count, 0, k == cuts.size() - 1 && !corrupt_last, k < cuts.size() - 1));
      end else begin
        send_mpacket(6, SmdContinue[frame_count], int'(FragCount[(k-1)%4]), octets, side_of(
                     MpContinue,
                     frame_count,
                     (k - 1) % 4,
                     k == cuts.size() - 1 && !corrupt_last,
                     k < cuts.size() - 1
                     ));
      end
      from = cuts[k];
      idle(gap);
      if (express_between && k < cuts.size() - 1) begin
        send($urandom_range(64, 200), 0, -1, 7);
        idle(gap);
      end
    end
  endtask

  task automatic expect_all(input int from, input string phase);
    idle(20);
    if (accepted.size() != 0 || received != sent - from) begin
      $error("%s: %0d frames sent, %0d received, %0d pending", phase, sent - from, received,
             accepted.size());
      errors++;
    end
  endtask

  initial begin
    int first;
    int length;
    repeat (3) @(negedge clk);
    rst_n = 1;
    idle(5);

    // Link down: nothing taken
    send(100, 0, -1, 7);
    idle(12);
    if (received != 0 || accepted.size() != 0) begin
      $error("frame taken while the link is down");
      errors++;
    end
    received = 0;
    first = sent;
    link_up = 1;
    idle(4);

    // Lengths around every word boundary and the limits
    for (int n = 0; n <= 80; n++) begin
      send(n, 0, -1, 7);
      idle(12);
    end
    foreach (length_list[i]) begin
      send(length_list[i], 0, -1, 7);
      idle(12);
    end
    expect_all(first, "lengths");

    // Random mix of errors, preambles and gaps
    received = 0;
    first = sent;
    for (int n = 0; n < 300; n++) begin
      length = $urandom_range(0, 9) == 0 ? $urandom_range(0, 70) : $urandom_range(60, 1600);
      send(length, $urandom_range(0, 5) == 0, $urandom_range(0, 7) == 0 ? $urandom_range(0, length
           ) : -1, $urandom_range(0, 7), $urandom_range(0, 3) == 0, $urandom_range(0, 15) == 0);
      idle($urandom_range(1, 14));
    end
    expect_all(first, "random");

    // Every kind of frame end followed by good frames, at the minimum gap of eight cycles with
    // gmii_rx_dv low and at every shorter gap down to one cycle
    received = 0;
    first = sent;
    for (int gap = 1; gap <= MinGap; gap++) begin
      for (int kind = 0; kind < 6; kind++) begin
        unique case (kind)
          0: send(64 + gap, 0, -1, 7);
          1: send(2000 + gap, 0, -1, 7);
          2: send(40 + gap, 0, -1, 7);
          3: send(100 + gap, 0, 30, 7);
          4: send(100 + gap, 1, -1, 7);
          default: send(gap - 1, 0, -1, 7);
        endcase
        idle(gap);
        send(64 + $urandom_range(0, 8), 0, -1, 7);
        idle(gap);
        send(64 + $urandom_range(0, 8), 0, -1, $urandom_range(0, 7));
        idle(gap);
      end
    end
    for (int n = 0; n < 200; n++) begin
      send(64, 0, -1, 7);
      idle(MinGap);
    end
    expect_all(first, "minimum gap");

    // Light backpressure never aborts, because a word waits for eight cycles
    received = 0;
    first = sent;
    backpressure = 1;
    for (int n = 0; n < 100; n++) begin
      send($urandom_range(64, 600), 0, -1, 7);
      idle(12);
    end
    expect_all(first, "light backpressure");
    if (aborted != 0) begin
      $error("light backpressure aborted %0d frames", aborted);
      errors++;
    end

    // Heavy backpressure: aborted frames, frames ignored, but every event gets its frame
    backpressure = 2;
    for (int n = 0; n < 200; n++) begin
      send($urandom_range(0, 400), 0, -1, 7);
      idle($urandom_range(1, 12));
    end
    backpressure = 0;
    idle(100);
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
    fork
      send(300, 0, -1, 7);
      begin
        repeat (100) @(negedge clk);
        link_up = 1;
      end
    join
    idle(12);
    if (received != 0 || accepted.size() != 0) begin
      $error("frame under way when the link rose was taken");
      errors++;
    end
    first = sent;
    send(200, 0, -1, 7);
    expect_all(first, "after link rise");

    // Link falls in mid-frame: the partial frame is lost with the FIFO
    fork
      send(500, 0, -1, 7);
      begin
        repeat (200) @(negedge clk);
        link_up = 0;
      end
    join
    accepted = {};
    idle(5);
    link_up = 1;
    received = 0;
    first = sent;
    send(120, 0, -1, 7);
    expect_all(first, "after link fall");

    // Reset in mid-frame, then a frame right after
    fork
      send(300, 0, -1, 7);
      begin
        repeat (100) @(negedge clk);
        rst_n   = 0;
        link_up = 0;
        @(negedge clk);
        rst_n   = 1;
        link_up = 1;
      end
    join
    accepted = {};
    received = 0;
    first = sent;
    idle(1);
    send(64, 0, -1, 7);
    expect_all(first, "after reset");

    // mPackets: preempted frames at every fragment size, express frames between fragments, verify
    // and respond, unknown SMDs, and delimiters after the wrong number of preamble octets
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
    for (int n = 0; n < 40; n++) begin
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
      send_preempted(length, cuts, n % 4, $urandom_range(0, 1), $urandom_range(0, 7) == 0);
    end
    begin
      byte zeros[$];
      byte octets[$];
      logic [31:0] crc;
      ref_clear();
      for (int i = 0; i < 60; i++) begin
        zeros.push_back(8'h00);
        ref_push(0);
      end
      crc = ref_crc() ^ 32'hFFFF_0000;
      octets = zeros;
      for (int i = 0; i < 4; i++) octets.push_back(byte'(crc >> (8 * i)));
      send_mpacket(7, SmdVerify, -1, octets, side_of(MpVerify, 0, 0, 0, 1));
      idle(12);
      send_mpacket(7, SmdRespond, -1, octets, side_of(MpRespond, 0, 0, 0, 1));
      idle(12);
      octets[3] ^= 8'h10;
      send_mpacket(7, SmdVerify, -1, octets, side_of(MpVerify, 0, 0, 0, 0));
      idle(12);
      send_mpacket(7, 8'hA5, -1, zeros, side_of(MpUnknown, 0, 0, 0, 0));
      idle(12);
      send_mpacket(7, SmdContinue[1], -1, zeros, side_of(MpUnknown, 0, 0, 0, 0));
      idle(12);
    end
    // A continuation with an unknown fragment count octet
    begin
      byte octets[$];
      mm_rx_side_t side;
      for (int i = 0; i < 70; i++) octets.push_back(byte'($urandom));
      side = side_of(MpContinue, 2, 0, 0, 0);
      side.frag_count_ok = 0;
      send_mpacket(6, SmdContinue[2], 8'h00, octets, side);
      idle(12);
    end
    // SMD-S after six or eight preamble octets is no delimiter, so the burst is ignored
    for (int pre = 6; pre <= 8; pre += 2) begin
      for (int i = 0; i < pre; i++) begin
        @(negedge clk);
        gmii_rx_dv = 1;
        gmii_rxd   = 8'h55;
      end
      for (int i = 0; i < 80; i++) begin
        @(negedge clk);
        gmii_rxd = i == 0 ? SmdStart[0] : 8'($urandom_range(0, 8'hD4));
      end
      idle(12);
    end
    // Back to back at the minimum gap
    for (int n = 0; n < 20; n++) begin
      send_preempted(124 + 64 * (n % 4), '{60 + 64 * (n % 4)}, n % 4, n % 2, 0, MinGap);
    end
    expect_all(first, "mPackets");
    if (mpackets_checked == 0) begin
      $error("no mPacket checked");
      errors++;
    end

    $display("%0d frames sent, %0d aborted under backpressure, %0d mPackets checked, %0d errors",
             sent, aborted, mpackets_checked, errors);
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
