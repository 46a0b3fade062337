// Top-level tests of the payload variant, selected by +test=payload_NAME

localparam realtime XgmiiLane = 0.8ns;

// Wire bytes of a copy on XGMII: preamble, frame, IFG and /T/, from a lane 0 start
function automatic int payload_wire_bytes(int length);
  return ((length + 20 + 7) / 8) * 8;
endfunction

task automatic payload_only(string name);
  if (VARIANT != 1) $fatal(1, "%0s needs the payload variant", name);
endtask

// One timestamp FIFO entry with both stamps, popped by the read of TS_RES_NS
task automatic payload_stamp_pop(int port, bit transmit, output bit valid, output int sequence_id,
                                 output longint ptp_ns, output int ptp_fraction,
                                 output longint residence);
  logic [15:0] base = RegStampBase + 16'(port) * RegStampStride + (transmit ? StampTransmit : 16'h0);
  logic [31:0] info;
  logic [31:0] high;
  logic [31:0] low;
  logic [31:0] fraction;
  logic [31:0] nanoseconds;
  apb_driver.read(base, info);
  apb_driver.read(base + 16'h04, high);
  apb_driver.read(base + 16'h08, low);
  apb_driver.read(base + 16'h0C, fraction);
  apb_driver.read(base + 16'h10, nanoseconds);
  valid = info[31];
  sequence_id = info[15:0];
  ptp_ns = longint'({high, low});
  ptp_fraction = fraction[31:16];
  residence = {nanoseconds, fraction[15:0]};
endtask

// PTP stamp minus a simulation time, in ns
function automatic real stamp_offset(longint ptp_ns, int ptp_fraction, realtime at);
  return real'(ptp_ns - scoreboard.ptp_offset) + real'(ptp_fraction) / 65536.0 - at / 1ns;
endfunction

// Line rate
//
// Every port sends back to back to its partner port, lane 0 starts and 12 idle bytes, which is
// the rate at which the transmit MAC sends too. The ideal store-and-forward schedule starts copy i
// at the later of its ingress end and the end of copy i-1, each copy taking its XGMII wire bytes.
task automatic payload_line_rate_report(string target, int first);
  real wire_bytes = 0;
  real frame_bytes = 0;
  real actual = 0;
  real ideal = 0;
  real latency_sum = 0;
  real latency_max = 0;
  int  count = 0;
  real ratio;
  for (int port = 0; port < NumPorts; port++) begin
    int  copies = scoreboard.out_sfd[port].size();
    real free_at = 0;
    real ideal_start = 0;
    if (copies <= first) begin
      $error("port %0d: %0d copies sent, too few to measure", port, copies);
      continue;
    end
    for (int i = 0; i < copies; i++) begin
      real ready = scoreboard.out_ingress_end[port][i] / 1ns;
      real wire_ns = payload_wire_bytes(scoreboard.out_length[port][i]) * (XgmiiLane / 1ns);
      real latency = (scoreboard.out_sfd[port][i] - scoreboard.out_ingress_sfd[port][i]) / 1ns;
      real start = ready > free_at ? ready : free_at;
      if (i == first) ideal_start = start;
      free_at = start + wire_ns;
      if (i < first) continue;
      wire_bytes += payload_wire_bytes(scoreboard.out_length[port][i]);
      frame_bytes += scoreboard.out_length[port][i] + 20;
      latency_sum += latency;
      if (latency > latency_max) latency_max = latency;
      count++;
    end
    ideal += free_at - ideal_start;
    $display(
        "port %0d: latency of copy %0d %0.1f ns, copy %0d %0.1f ns, copy %0d %0.1f ns, fewest idle bytes between copies %0d",
        port, first,
        (scoreboard.out_sfd[port][first] - scoreboard.out_ingress_sfd[port][first]) / 1ns,
        copies / 2,
        (scoreboard.out_sfd[port][copies/2] - scoreboard.out_ingress_sfd[port][copies/2]) / 1ns,
        copies - 1,
        (scoreboard.out_sfd[port][copies-1] - scoreboard.out_ingress_sfd[port][copies-1]) / 1ns,
        xgmii_monitor[port].min_gap);
    // From the /S/ word of the first copy to the end of the last copy's wire bytes
    actual += (scoreboard.out_sfd[port][copies-1] - scoreboard.out_sfd[port][first]) / 1ns +
        payload_wire_bytes(
        scoreboard.out_length[port][copies-1]
    ) * (XgmiiLane / 1ns);
  end
  ratio = ideal / actual;
  $display(
      "make %0s: %0d ports, throughput %0.4f of the XGMII line rate with lane 0 starts (%0.3f Gb/s per port of frames with preamble and 12-byte IFG), %0.4f of the ideal store-and-forward schedule, latency SFD in to SFD out mean %0.1f ns max %0.1f ns over %0d copies",
      target, NumPorts, wire_bytes * (XgmiiLane / 1ns) / actual, frame_bytes * 8.0 / actual, ratio,
      latency_sum / count, latency_max, count);
  if (ratio < 0.999)
    $error(
        "throughput %0.4f of the ideal store-and-forward schedule, expected at least 0.999", ratio
    );
endtask

// About 30 us of steady state per port, of which the first two copies are left out
task automatic test_payload_line_rate();
  int length = 0;
  int frames;
  payload_only("payload_line_rate");
  void'($value$plusargs("length=%d", length));
  frames = length > 0 ? 4 + 30_000 / (payload_wire_bytes(length) * 8 / 10) : 60;
  line_rate_traffic(frames, length);
  payload_line_rate_report(length > 0 ? $sformatf("test-top_payload_line_rate_%0d", length
                           ) : "test-top_payload_line_rate", 2);
  check_cells_full();
endtask

// Broadcast of 64-byte frames from every port at once, with lane 4 starts where they come first,
// so every egress port gets three copies for each one it can send. Classes 0 to 6 stay under
// their queue limits and every egress runs at line rate. Class 7 is held by its gate with a
// queue limit of 4, so its drops do not depend on when copies leave, and each port sends its
// class 7 frames in slots of its own, so their order of admission is known. Broadcasts from idle
// ports follow.
localparam int BroadcastFrames = 160;
localparam int BroadcastClass7Limit = 4;

task automatic test_payload_broadcast();
  int gates[$] = '{8'h7F, 8'hFF};
  longint intervals[$] = '{40_000, 1_000_000 - 40_000};
  longint start;
  longint latest = 0;
  payload_only("payload_broadcast");
  learn_stations();
  start = ptp_time() + 20_000;
  for (int port = 0; port < NumPorts; port++) begin
    logic [31:0] low;
    logic [31:0] high;
    switch_config.queue_limit(port, 7, BroadcastClass7Limit);
    switch_config.gate_list(port, gates, intervals, start, 1_000_000);
    gcl_read(port, GclChangeTimeLow, low);
    gcl_read(port, GclChangeTimeHigh, high);
    if (longint'({high, low}) > latest) latest = longint'({high, low});
  end
  wait_until_ptp(latest + 100);
  for (int port = 0; port < NumPorts; port++) begin
    automatic int ingress = port;
    xgmii_driver[ingress].lane4 = 1;
    fork
      begin
        #(XgmiiLane * 22 * ingress);
        for (int i = 0; i < BroadcastFrames; i++)
        send(ingress, make_frame(48'hFFFF_FFFF_FFFF, 64, i % 16 == 4 * ingress ? 7 : i % 7, 1, 8'(i)
             ));
      end
    join_none
  end
  wait fork;
  drain();
  for (int port = 0; port < NumPorts; port++) xgmii_driver[port].lane4 = 0;
  payload_busy_report("test-top_payload_broadcast");
  for (int port = 0; port < NumPorts; port++) begin
    longint dropped = mts_queue_drops(port, 7);
    if (dropped == 0) $error("port %0d: no class 7 copy dropped, the test lost its point", port);
  end

  // From idle ports: every port broadcasts in the same cycle, then one port at a time, so the
  // copies of one frame leave together and their releases meet
  for (int round = 0; round < 16; round++) begin
    for (int port = 0; port < NumPorts; port++) begin
      automatic int ingress = port;
      fork
        send(ingress, make_frame(48'hFFFF_FFFF_FFFF, 64 + round, 0, 0, 8'(16 * ingress + round)));
      join_none
    end
    wait fork;
    #(2us);
  end
  for (int i = 0; i < 32; i++) begin
    send(i % NumPorts, make_frame(48'hFFFF_FFFF_FFFF, 64, 0, 0, 8'(200 + i)));
    #(400ns);
  end
  drain();
  check_cells_full();
endtask

// Each egress port sends its class 0 to 6 copies back to back, from its first to its last, since
// three copies arrive for every one it can send
task automatic payload_busy_report(string target);
  for (int port = 0; port < NumPorts; port++) begin
    realtime first_sfd = -1;
    realtime last_sfd = 0;
    real wire_ns = 0;
    real last_wire = 0;
    int copies = 0;
    real ratio;
    foreach (scoreboard.out_sfd[port][i]) begin
      if (scoreboard.class_log[port][i] == 7) continue;
      if (first_sfd < 0) first_sfd = scoreboard.out_sfd[port][i];
      last_sfd  = scoreboard.out_sfd[port][i];
      last_wire = payload_wire_bytes(scoreboard.out_length[port][i]) * (XgmiiLane / 1ns);
      wire_ns += last_wire;
      copies++;
    end
    if (copies < 2) begin
      $error("port %0d: %0d copies of classes 0 to 6 sent", port, copies);
      continue;
    end
    ratio = wire_ns / ((last_sfd - first_sfd) / 1ns + last_wire);
    $display(
        "make %0s: port %0d sent %0d copies of classes 0 to 6 at %0.4f of the XGMII line rate, fewest idle bytes between copies %0d, %0d class 7 copies dropped",
        target, port, copies, ratio, xgmii_monitor[port].min_gap, mts_queue_drops(port, 7));
    if (ratio < 0.999)
      $error("port %0d: %0.4f of the line rate under a broadcast load", port, ratio);
  end
endtask

// Lanes: PTP frames that start in lane 0 and in lane 4 alternately, one at a time. The receive
// stamp minus the SFD's time on the line must be the same for both lanes. The synchronizer and
// the core cycle move it by a few ns from frame to frame, so the means of the two lanes are
// compared, where a missing or doubled lane 4 correction shows as 3.2 ns.
localparam int LaneFrames = 24;

task automatic test_payload_lanes();
  real offset_sum[2];
  real offset_min = 1.0e9;
  real offset_max = -1.0e9;
  real difference;
  int count[2];
  payload_only("payload_lanes");
  learn_stations();
  stamps_clear(0);
  stamps_clear(1);
  for (int i = 0; i < LaneFrames; i++) begin
    int lane_index = i % 2;
    bit rx_valid;
    bit tx_valid;
    int rx_id;
    int tx_id;
    longint rx_ns;
    longint tx_ns;
    int rx_fraction;
    int tx_fraction;
    longint rx_residence;
    longint tx_residence;
    longint expected;
    int index = -1;
    int sent_before = scoreboard.ptp_port.size();
    mts_frame_spec spec = make_ptp(station(1), i % 4 >= 2, 0, 700 + i, 64'(i * 4321));
    mts_frame frame = new();
    realtime sfd_wire;
    frame.data = spec.data;
    xgmii_driver[0].force_lane = 4 * lane_index;
    xgmii_driver[0].send(frame);
    void'(scoreboard.predict(frame));
    #(1.5us + 0.37ns * i);
    payload_stamp_pop(0, 0, rx_valid, rx_id, rx_ns, rx_fraction, rx_residence);
    payload_stamp_pop(1, 1, tx_valid, tx_id, tx_ns, tx_fraction, tx_residence);
    if (!rx_valid || !tx_valid || rx_id != 700 + i || tx_id != rx_id) begin
      $error("lane %0d frame %0d: timestamp FIFOs give receive %0d id %0d, transmit %0d id %0d",
             4 * lane_index, i, rx_valid, rx_id, tx_valid, tx_id);
      continue;
    end

    // The SFD is the eighth byte from the /S/, one lane time each
    sfd_wire = frame.sfd_time + (4 * lane_index + 7) * XgmiiLane;
    begin
      real offset = stamp_offset(rx_ns, rx_fraction, sfd_wire);
      offset_sum[lane_index] += offset;
      count[lane_index]++;
      if (offset < offset_min) offset_min = offset;
      if (offset > offset_max) offset_max = offset;
    end

    for (int k = sent_before; k < scoreboard.ptp_port.size(); k++)
    if (scoreboard.ptp_sequence_id[k] == rx_id && scoreboard.ptp_port[k] == 1) index = k;
    if (index < 0) begin
      $error("no PTP frame with sequenceId %0d left port 1", rx_id);
      continue;
    end
    expected = mts_correction(rx_residence, tx_residence, 0, 0);
    if (scoreboard.ptp_added[index] != expected)
      $error(
          "lane %0d sequenceId %0d: correction added %0h, timestamp FIFOs give %0h",
          4 * lane_index,
          rx_id,
          scoreboard.ptp_added[index],
          expected
      );
  end
  xgmii_driver[0].force_lane = -1;
  difference = offset_sum[1] / count[1] - offset_sum[0] / count[0];
  $display(
      "receive stamp minus SFD on the line: lane 0 mean %0.3f ns, lane 4 mean %0.3f ns, difference %0.3f ns, all frames %0.3f to %0.3f ns",
      offset_sum[0] / count[0], offset_sum[1] / count[1], difference, offset_min, offset_max);
  if (difference < -1.6 || difference > 1.6)
    $error("lane 4 receive stamps differ from lane 0 by %0.3f ns against the line", difference);
  if (offset_max - offset_min > 6.4 + 2 * 1.876 + 1.0)
    $error("receive stamps spread over %0.3f ns against the line", offset_max - offset_min);

  // Frames of every size at line rate with lane 4 starts where they come first
  xgmii_driver[2].lane4 = 1;
  xgmii_driver[3].lane4 = 1;
  fork
    for (int length = 64; length <= 600; length += 7)
    send(2, make_frame(station(3), length, 0, 0, 8'(length)));
    for (int length = 64; length <= 600; length += 5)
    send(3, make_frame(station(2), length, 0, 0, 8'(length)));
  join
  drain();
  xgmii_driver[2].lane4 = 0;
  xgmii_driver[3].lane4 = 0;
  check_cells_full();
endtask

// PTP at 10 Gb/s: bursts of four event messages back to back, L2 and UDP, with and without a
// C-tag, on two port pairs at once with non-zero latency registers. The correction added must
// equal the difference of the two FIFO stamps exactly, and each stamp minus the SFD's time on the
// line must stay within the synchronizer's spread.
localparam int PtpRounds = 6;

task automatic test_payload_ptp();
  logic [31:0] rx_latency = {-16'sd212, 16'h2000};
  logic [31:0] tx_latency = {16'd45, 16'hC000};
  real rx_min = 1.0e9;
  real rx_max = -1.0e9;
  real tx_min = 1.0e9;
  real tx_max = -1.0e9;
  int checked = 0;
  payload_only("payload_ptp");
  learn_stations();
  switch_config.port_latency(0, rx_latency, 0);
  switch_config.port_latency(1, 0, tx_latency);
  for (int port = 0; port < NumPorts; port++) begin
    stamps_clear(port);
    xgmii_driver[port].lane4 = 1;
  end
  for (int round = 0; round < PtpRounds; round++) begin
    int base_sent = scoreboard.ptp_port.size();
    mts_frame sent_frames[2][4];
    for (int pair = 0; pair < 2; pair++)
    for (int i = 0; i < 4; i++) begin
      // Round 0 and 1 are untagged L2 Sync only, the earliest correctionField
      bit udp = round >= 2 && i[0];
      bit ctag = round >= 2 && i[1];
      mts_frame_spec spec = make_ptp(
          station(
              2 * pair + 1
          ),
          udp,
          ctag,
          1000 * (pair + 1) + 4 * round + i,
          round == PtpRounds - 1 ? 64'h7FFF_FFFF_FFFF_0000 : 64'(round * 100_003 + i)
      );
      sent_frames[pair][i] = new();
      sent_frames[pair][i].data = spec.data;
      // messageType 0 (Sync) in the early rounds
      if (round < 2) begin
        sent_frames[pair][i].data = sent_frames[pair][i].data[0:spec.data.size()-5];
        sent_frames[pair][i].data[14] = 8'h00;
        append_fcs(sent_frames[pair][i].data);
      end
    end
    fork
      for (int i = 0; i < 4; i++) begin
        xgmii_driver[0].send(sent_frames[0][i]);
        void'(scoreboard.predict(sent_frames[0][i]));
      end
      for (int i = 0; i < 4; i++) begin
        xgmii_driver[2].send(sent_frames[1][i]);
        void'(scoreboard.predict(sent_frames[1][i]));
      end
    join
    drain(200_000);
    for (int pair = 0; pair < 2; pair++)
    for (int i = 0; i < 4; i++) begin
      bit rx_valid;
      bit tx_valid;
      int rx_id;
      int tx_id;
      longint rx_ns;
      longint tx_ns;
      int rx_fraction;
      int tx_fraction;
      longint rx_residence;
      longint tx_residence;
      longint expected;
      int index = -1;
      int wanted = 1000 * (pair + 1) + 4 * round + i;
      payload_stamp_pop(2 * pair, 0, rx_valid, rx_id, rx_ns, rx_fraction, rx_residence);
      payload_stamp_pop(2 * pair + 1, 1, tx_valid, tx_id, tx_ns, tx_fraction, tx_residence);
      if (!rx_valid || !tx_valid || rx_id != wanted || tx_id != wanted) begin
        $error(
            "port %0d to %0d: timestamp FIFOs give receive %0d id %0d, transmit %0d id %0d, expected id %0d",
            2 * pair, 2 * pair + 1, rx_valid, rx_id, tx_valid, tx_id, wanted);
        continue;
      end
      for (int k = base_sent; k < scoreboard.ptp_port.size(); k++)
      if (scoreboard.ptp_sequence_id[k] == wanted && scoreboard.ptp_port[k] == 2 * pair + 1)
        index = k;
      if (index < 0) begin
        $error("no PTP frame with sequenceId %0d left port %0d", wanted, 2 * pair + 1);
        continue;
      end
      expected = mts_correction(rx_residence, tx_residence, 0, 0);
      if (scoreboard.ptp_added[index] != expected)
        $error(
            "sequenceId %0d: correction added %0h, timestamp FIFOs give %0h",
            wanted,
            scoreboard.ptp_added[index],
            expected
        );
      checked++;

      // Stamps against the line, latency registers taken off, for pair 1 whose registers are 0
      if (pair == 1) begin
        real rx_offset = stamp_offset(
            rx_ns,
            rx_fraction,
            sent_frames[pair][i].sfd_time + (sent_frames[pair][i].start_lane + 7) * XgmiiLane
        );
        real tx_offset = stamp_offset(tx_ns, tx_fraction, payload_out_sfd(3, wanted));
        if (rx_offset < rx_min) rx_min = rx_offset;
        if (rx_offset > rx_max) rx_max = rx_offset;
        if (tx_offset < tx_min) tx_min = tx_offset;
        if (tx_offset > tx_max) tx_max = tx_offset;
      end
    end
  end
  for (int port = 0; port < NumPorts; port++) xgmii_driver[port].lane4 = 0;
  $display(
      "PTP at 10 Gb/s: %0d corrections equal to their stamps, receive stamp minus SFD %0.3f to %0.3f ns, transmit stamp minus SFD %0.3f to %0.3f ns",
      checked, rx_min, rx_max, tx_min, tx_max);
  if (checked != 8 * PtpRounds) $error("%0d of %0d corrections checked", checked, 8 * PtpRounds);
  if (rx_max - rx_min > 6.4 + 2 * 1.876 + 1.0)
    $error("receive stamps spread over %0.3f ns against the line", rx_max - rx_min);
  if (tx_max - tx_min > 6.4 + 2 * 1.876 + 1.0)
    $error("transmit stamps spread over %0.3f ns against the line", tx_max - tx_min);
  check_cells_full();
endtask

// SFD time on the line of the copy with a sequenceId that left a port, -1 if none did
function automatic realtime payload_out_sfd(int port, int sequence_id);
  for (int k = 0; k < scoreboard.ptp_port.size(); k++)
  if (scoreboard.ptp_port[k] == port && scoreboard.ptp_sequence_id[k] == sequence_id)
    return scoreboard.ptp_out_sfd[k] + 7 * XgmiiLane;
  return -1;
endfunction

// XGMII errors the GMII tests cannot make: a control character other than /E/ inside the frame,
// and a frame that ends in idles without a /T/. Both are receive errors.
task automatic test_payload_xgmii_errors();
  payload_only("payload_xgmii_errors");
  learn_stations();
  for (int i = 0; i < 8; i++) begin
    mts_frame_spec spec = make_frame(station(2), 64 + 97 * i, 0, 0, 8'(i));
    mts_frame frame = new();
    frame.data = spec.data;
    frame.error = 1;
    frame.error_at = i[0] ? frame.data.size() : 20 + 13 * i;
    xgmii_driver[0].force_lane = i[1] ? 4 : 0;
    payload_send_frame(0, frame, !i[0] ? 8'h07 : 8'h00);
    send(0, make_frame(station(2), 100, 0, 0, 8'(100 + i)));
  end
  xgmii_driver[0].force_lane = -1;
  drain();
  check_cells_full();
endtask

// Send a prepared frame, an idle control character (or /E/ for 0) standing at error_at
task automatic payload_send_frame(int port, mts_frame frame, byte unsigned error_code = 0);
  xgmii_driver[port].error_code = error_code;
  xgmii_driver[port].send(frame);
  xgmii_driver[port].error_code = 0;
  void'(scoreboard.predict(frame));
endtask

// Quota: port 0 may hold 25 cells of 128 bytes, so the third 1,500-byte frame held behind a
// closed gate is truncated, and so is the fourth
task automatic test_payload_quota();
  payload_only("payload_quota");
  learn_stations();
  set_quotas(1024);
  switch_config.port_quota(0, 25);
  hold_port(3, 100_000, 1_000_000);
  repeat (4) send(0, make_frame(station(3), 1500, 0, 0, 8'h33));
  drain();
  check_cells_full();
endtask

// Buffer: two ports fill the buffer toward two held ports with 2,000-byte frames (16 cells),
// together while it is far from full, then one frame at a time
localparam int PayloadFillRounds = 28;
localparam int PayloadLastFrames = 10;

task automatic test_payload_buffer_full();
  longint truncated = 0;
  payload_only("payload_buffer_full");
  learn_stations();
  set_quotas(1024);
  hold_ports(4'b1100, 150_000);
  for (int port = 0; port < 2; port++) begin
    automatic int ingress = port;
    fork
      for (int i = 0; i < PayloadFillRounds; i++)
      send(ingress, make_frame(station(ingress + 2), 2000, i % 8, 1, 8'(i * 4 + ingress)));
    join_none
  end
  wait fork;
  for (int i = 0; i < PayloadLastFrames; i++)
    send(i % 2, make_frame(station(i % 2 + 2), 2000, i % 8, 1, 8'(100 + i)));
  for (int port = 0; port < 2; port++)
    truncated += mts_counter(port, CountDropBase + DropBufferFull);
  if (truncated == 0) $error("the buffer never ran out, %0d cells free", mts_free_cells());
  drain();
  check_cells_full();
endtask

// Broadcast frames into port 2's full queue (limit 16, gates closed) and into port 3 in transmit
// reset
task automatic test_payload_full_queues();
  payload_only("payload_full_queues");
  learn_stations();
  set_quotas(1024);
  switch_config.queue_limit(2, 0, 16);
  hold_port(2, 100_000, 200_000);
  tx_rst_n[3] = 1'b0;
  scoreboard.link_is_down[3] = 1;
  mts_tx_reset(3, 1);
  for (int i = 0; i < 40; i++) send(0, make_frame(48'hFFFF_FFFF_FFFF, 64 + i, 0, 0, 8'(i)));
  repeat (1000) @(posedge clk);
  tx_rst_n[3] = 1'b1;
  scoreboard.ignore_before[3] = $realtime + 10us;
  mts_tx_reset(3, 0);
  scoreboard.link_is_down[3] = 0;
  drain();
  check_cells_full();
endtask

// Strict priority: eight classes queued behind port 3's closed gates leave highest first
task automatic test_payload_strict_priority();
  payload_only("payload_strict_priority");
  learn_stations();
  hold_port(3, 50_000, 1_000_000);
  for (int i = 0; i < 32; i++) send(0, make_frame(station(3), 200, i % 8, 1, 8'(i)));
  drain();
  for (int i = 1; i < scoreboard.class_log[3].size() && i < 32; i++)
    if (scoreboard.class_log[3][i] > scoreboard.class_log[3][i-1])
      $error(
          "port 3: class %0d left after class %0d",
          scoreboard.class_log[3][i],
          scoreboard.class_log[3][i-1]
      );
  check_cells_full();
endtask

// A port's own reset in mid-traffic, then an access in its first cycle out of reset
task automatic wait_xgmii_start(int port);
  @(posedge tx_clk[port] iff xgmii_txc[port][0] === 1'b1 && xgmii_txd[port][7:0] === 8'hFB);
endtask

task automatic test_payload_reset(string domain);
  logic [31:0] value;
  payload_only("payload_reset");
  learn_stations();
  background_traffic(40, domain == "rx" ? 0 : 1);
  #(8us);
  case (domain)
    "rx": begin
      // Port 0 to port 1: a long frame cut by the reset, one that starts in the first cycle
      // after it (ignored and not counted), then one that must be received
      fork
        send(0, make_frame(station(1), 1500, 0, 0, 8'hA5));
        begin
          repeat (60) @(posedge rx_clk[0]);
          xgmii_driver[0].cut_requested = 1;
          rx_rst_n[0] = 1'b0;
        end
      join
      apb_driver.read(switch_config.port_register(0, PortStatus), value);
      if (value[0]) $error("port 0: RX_READY set during the receive reset");
      repeat (4) @(posedge rx_clk[0]);
      rx_rst_n[0] <= 1'b1;
      send(0, make_frame(station(1), 64, 0, 0, 8'hAA), 0, -1, 1);
      apb_driver.read(switch_config.port_register(0, PortStatus), value);
      repeat (100) @(posedge rx_clk[0]);
      apb_driver.read(switch_config.port_register(0, PortStatus), value);
      if (!value[0]) $error("port 0: RX_READY clear 100 cycles after the receive reset");
      send(0, make_frame(station(1), 64, 0, 0, 8'hAB));
    end
    "tx": begin
      // Port 1 alone sends to port 2, long frames back to back, and the reset cuts the second
      // copy on the line. The third frame ends during the reset and is discarded.
      fork
        for (int i = 0; i < 3; i++) send(1, make_frame(station(2), 1500, 0, 0, 8'(40 + i)));
        begin
          repeat (2) wait_xgmii_start(2);
          repeat (60) @(posedge tx_clk[2]);
          scoreboard.tx_reset_begin(2);
          mts_tx_reset(2, 1);
          tx_rst_n[2] = 1'b0;
        end
      join
      apb_driver.read(switch_config.port_register(2, PortStatus), value);
      if (value[1]) $error("port 2: TX_READY set during the transmit reset");
      repeat (2000) @(posedge tx_clk[2]);

      // Nothing is on its way to port 2 around the release, so every copy is either discarded
      // before it or sent after TX_READY
      tx_rst_n[2] <= 1'b1;
      mts_tx_reset(2, 0);
      apb_driver.read(switch_config.port_register(2, PortStatus), value);
      #(1us);
      apb_driver.read(switch_config.port_register(2, PortStatus), value);
      if (!value[1]) $error("port 2: TX_READY clear 1 us after the transmit reset");
      scoreboard.link_is_down[2] = 0;
      foreach (ResetTxLengths[i])
      send(1, make_frame(station(2), ResetTxLengths[i], 0, 0, 8'(48 + i)));
    end
    default: $fatal(1, "unknown reset domain %0s", domain);
  endcase
  wait fork;
  drain();
  if (domain == "tx" && scoreboard.cut_frames != 1)
    $error("port 2: %0d frames cut by the transmit reset, expected 1", scoreboard.cut_frames);
  check_cells_full();
endtask

task automatic test_payload_reset_ptp(string domain);
  if (domain == "core") begin
    core_reset_under_traffic();
    background_traffic(5);
    wait fork;
    drain();
  end else begin
    test_payload_reset(domain);
    calibrate_ptp();
  end
  case (domain)
    "rx": ptp_exact(0, 1, 4, 300);
    "tx": ptp_exact(1, 2, 4, 400);
    default: ptp_exact(2, 3, 4, 500);
  endcase
  check_cells_full();
endtask

// Replication with sequence generation on stream 1 (ports 1 and 2, R-TAG on port 1 only) and
// recovery of two paths (ports 2 and 3) toward port 1 on stream 2
task automatic test_payload_frer();
  payload_only("payload_frer");
  learn_stations();
  switch_config.stream_config(1, 1, 0, 0, 0, 0, 8'b0000_0010);
  switch_config.stream_reset(1);
  switch_config.fdb_insert(48'h0A00_0000_0101, 0, 8'b0000_0110, 1, 1);
  switch_config.stream_config(2, 0, 1, 0, 8, 0, 8'b0000_0000);
  switch_config.stream_reset(2);
  switch_config.fdb_insert(48'h0A00_0000_0202, 0, 8'b0000_0010, 1, 2);
  for (int i = 0; i < 10; i++) send(0, make_frame(48'h0A00_0000_0101, 64 + 50 * i, 0, i[0], 8'(i)));
  for (int i = 0; i < 10; i++) begin
    mts_frame_spec spec = make_frame(48'h0A00_0000_0202, 70 + i, 0, 0, 8'(i));
    spec.data = spec.data[0:spec.data.size()-5];
    spec.data.insert(12, 8'(i));
    spec.data.insert(12, 8'(0));
    spec.data.insert(12, 8'h00);
    spec.data.insert(12, 8'h00);
    spec.data.insert(12, 8'hC1);
    spec.data.insert(12, 8'hF1);
    append_fcs(spec.data);
    fork
      send(3, spec);
      // The second path lags, so the model knows which copy recovery discards
      if (i % 3 != 2) begin
        #(1us);
        send(2, spec);
      end
    join
  end
  drain();
  check_cells_full();
endtask

// Findings 2 and 3 at 10 Gb/s, times a tenth of the bus test's: long class 0 frames back to back
// toward a close, a late class 7 frame, and short frames that fit with little slack
task automatic test_payload_gate_late_priority();
  int gates[$] = '{8'h7F, 8'h80};
  longint intervals[$] = '{4_000, 1_000};
  longint start;
  logic [31:0] low;
  logic [31:0] high;
  payload_only("payload_gate_late_priority");
  learn_stations();
  switch_config.gate_list(2, gates, intervals, ptp_time() + 20_000, 5_000);
  gcl_read(2, GclChangeTimeLow, low);
  gcl_read(2, GclChangeTimeHigh, high);
  start = longint'({high, low});
  wait_until_ptp(start + 5_000 - 1_200);
  fork
    for (int i = 0; i < 6; i++) send(0, make_frame(station(2), 1500, 0, 1, 8'(i)));
    begin
      for (int i = 0; i < 6; i++) send(3, make_frame(station(2), 1500, 0, 1, 8'(16 + i)));
      for (int i = 0; i < 40; i++) send(3, make_frame(station(2), 64 + i, 0, 0, 8'(32 + i)));
    end
    begin
      wait_until_ptp(start + 9_000 - 600);
      send(1, make_frame(station(2), 200, 7, 1, 8'h77));
    end
  join
  drain();
  check_cells_full();
endtask

// Finding 3 at 10 Gb/s: a 64-byte copy (88 wire bytes, 70.4 ns) waits behind a closed gate and
// its class opens for a window just long enough. The check runs GATE_LATENCY cycles after the
// boundary (7.5 to 9.4 ns) with the backlog at its floor of 256 ns. On port 2 the window leaves
// four byte times (3.2 ns) of slack and the copy must go in it, on port 3 it is four byte times
// short and the copy must wait for the next window. One byte time is shorter than a core cycle,
// so four are the least that the cycle of the boundary cannot move.
localparam longint PayloadFitWire = 71;
localparam longint PayloadFitFloor = 256;
localparam longint PayloadFitLatencyEarly = 7;
localparam longint PayloadFitLatencyLate = 10;

task automatic test_payload_gate_fit_edge();
  int fit_gates[$] = '{8'h00, 8'h01, 8'h00};
  longint fit_intervals[$] = '{
      20_000,
      PayloadFitFloor + PayloadFitWire + PayloadFitLatencyLate + 3,
      0
  };
  int miss_gates[$] = '{8'h00, 8'h01, 8'h00, 8'h01, 8'h00};
  longint miss_intervals[$] = '{
      20_000,
      PayloadFitFloor + PayloadFitWire + PayloadFitLatencyEarly - 4,
      8_000,
      20_000,
      0
  };
  longint change[2];
  logic [31:0] low;
  logic [31:0] high;
  payload_only("payload_gate_fit_edge");
  learn_stations();
  fit_intervals[2] = 100_000 - fit_intervals[0] - fit_intervals[1];
  miss_intervals[4] = 100_000 - miss_intervals[0] - miss_intervals[1] - miss_intervals[2] -
      miss_intervals[3];
  switch_config.gate_list(2, fit_gates, fit_intervals, ptp_time() + 20_000, 100_000);
  switch_config.gate_list(3, miss_gates, miss_intervals, ptp_time() + 20_000, 100_000);
  for (int port = 2; port <= 3; port++) begin
    gcl_read(port, GclChangeTimeLow, low);
    gcl_read(port, GclChangeTimeHigh, high);
    change[port-2] = longint'({high, low});
  end
  wait_until_ptp((change[0] > change[1] ? change[0] : change[1]) + 1_000);
  fork
    send(0, make_frame(station(2), 64, 0, 0, 8'h35));
    send(1, make_frame(station(3), 64, 0, 0, 8'h36));
  join
  drain();
  if (scoreboard.out_sfd[2].size() != 1 || scoreboard.out_sfd[3].size() != 1)
    $error(
        "%0d copies left port 2 and %0d port 3, expected one each",
        scoreboard.out_sfd[2].size(),
        scoreboard.out_sfd[3].size()
    );
  else begin
    longint fit_sfd = longint'(scoreboard.out_sfd[2][0] / 1ns) + scoreboard.ptp_offset;
    longint miss_sfd = longint'(scoreboard.out_sfd[3][0] / 1ns) + scoreboard.ptp_offset;
    longint fit_open = change[0] + fit_intervals[0];
    longint miss_open = change[1] + miss_intervals[0] + miss_intervals[1] + miss_intervals[2];
    if (fit_sfd < fit_open || fit_sfd > fit_open + fit_intervals[1])
      $error(
          "port 2: the copy that fits with four byte times to spare left at PTP %0d ns, window %0d to %0d",
          fit_sfd,
          fit_open,
          fit_open + fit_intervals[1]
      );
    if (miss_sfd < miss_open || miss_sfd > miss_open + miss_intervals[3])
      $error(
          "port 3: the copy four byte times too long left at PTP %0d ns, next window %0d to %0d",
          miss_sfd,
          miss_open,
          miss_open + miss_intervals[3]
      );
  end
  check_cells_full();
endtask

// Finding 5: unicast frames whose only queue is full, replicated frames into full queues and a
// port in transmit reset, with the free cell count equal to the model's while frames are held
task automatic test_payload_full_queues_release();
  int free;
  payload_only("payload_full_queues_release");
  learn_stations();
  set_quotas(1024);
  switch_config.queue_limit(2, 0, 3);
  switch_config.queue_limit(3, 0, 2);
  hold_port_from_now(2, 50_000, 100_000);
  hold_port_from_now(3, 50_000, 100_000);
  tx_rst_n[0] = 1'b0;
  scoreboard.link_is_down[0] = 1;
  mts_tx_reset(0, 1);
  for (int i = 0; i < 8; i++) send(0, make_frame(station(2), 300 + i, 0, 0, 8'(i)));
  for (int i = 0; i < 8; i++) send(1, make_frame(48'hFFFF_FFFF_FFFF, 200 + i, 0, 0, 8'(64 + i)));
  #(10us);
  switch_config.free_cells(free);
  if (free != mts_free_cells())
    $error(
        "free cells %0d with frames held behind closed gates, model %0d", free, mts_free_cells()
    );
  tx_rst_n[0] = 1'b1;
  scoreboard.ignore_before[0] = $realtime + 10us;
  mts_tx_reset(0, 0);
  scoreboard.link_is_down[0] = 0;
  drain();
  check_cells_full();
endtask

// Finding 12 on port 3: after two swaps the admin bank reads back the second list, and a re-arm
// with a new base time alone puts it into operation again
task automatic test_payload_gcl_rearm();
  int list1[$] = '{8'h01, 8'hFE};
  longint intervals1[$] = '{5_000, 5_000};
  int list2[$] = '{8'h03, 8'h00, 8'hFC};
  longint intervals2[$] = '{7_000, 3_000, 10_000};
  logic [31:0] value;
  longint base;
  logic [31:0] low;
  logic [31:0] high;
  payload_only("payload_gcl_rearm");
  learn_stations();
  switch_config.gate_list(3, list1, intervals1, ptp_time() + 10_000, 10_000);
  gcl_wait_swap(3, 100_000);
  switch_config.gate_list(3, list2, intervals2, ptp_time() + 10_000, 20_000);
  gcl_wait_swap(3, 100_000);
  gcl_check_admin(3, list2, intervals2, "after the second swap");
  base = ptp_time() + 15_000;
  mts_gate_admin(3, base, 20_000, list2.size());
  foreach (list2[i]) mts_gate_entry(3, i, list2[i], intervals2[i]);
  apb_driver.write(switch_config.gcl_register(3, GclAdminBaseLow), base[31:0]);
  apb_driver.write(switch_config.gcl_register(3, GclAdminBaseHigh), base[63:32]);
  apb_driver.write(switch_config.gcl_register(3, GclCommand), 1 << GclConfigChange);
  gcl_read(3, GclChangeTimeLow, low);
  gcl_read(3, GclChangeTimeHigh, high);
  mts_gate_activate(3, longint'({high, low}));
  gcl_wait_swap(3, 100_000);
  gcl_read(3, GclOperLength, value);
  if (value != 3) $error("OPER_LENGTH %0d after the re-arm, expected 3", value);
  gcl_read(3, GclOperCycle, value);
  if (value != 20_000) $error("OPER_CYCLE %0d after the re-arm, expected 20000", value);
  gcl_check_admin(3, list2, intervals2, "after the re-arm");
  for (int i = 0; i < 16; i++) send(0, make_frame(station(3), 400, i % 8, 1, 8'(i)));
  drain();
  check_cells_full();
endtask

// Finding 6 at 10 Gb/s: a double-bit error in each buffer-management RAM starts a flush. Frames
// are short at this rate, so the traffic is longer than the bus test's and still runs when the
// injected word is written and read back. Each egress port has one ingress port, because the
// model keeps the copies lost in a flush in its queues until the round ends, and two ingress
// ports at line rate would fill them.
task automatic flush_traffic(int frames);
  for (int port = 0; port < NumPorts; port++) begin
    automatic int ingress = port;
    fork
      for (int i = 0; i < frames; i++)
      send(ingress, make_frame(
           station(ingress ^ 1), 64 + (i * 131 + ingress * 53) % 1400, 0, 0, 8'(i)));
    join_none
  end
endtask

task automatic test_payload_flush();
  logic [31:0] value;
  logic [31:0] flushes;
  logic [31:0] lost;
  longint lost_counted = 0;
  payload_only("payload_flush");
  learn_stations();
  scoreboard.lossy = 1;
  for (int ram = 1; ram <= 4; ram++) begin
    int polls = 0;
    if (ram == 4) hold_ports(4'b0101, 20_000);
    flush_traffic(60);
    #(8us);
    apb_driver.write(RegInjectEcc, (1 << InjectArm) | (1 << InjectDouble) | ram);
    inject_wait(RegInjectEcc);
    do begin
      #(1us);
      apb_driver.read(RegFlushCount, flushes);
    end while (flushes != 32'(ram) &&
    ++polls
    < 200);
    if (flushes != 32'(ram))
      $error("RAM %0d: FLUSH_COUNT %0d after a double-bit error, expected %0d", ram, flushes, ram);
    apb_driver.read(RegEccUncorrected + 16'(8 * ram), value);
    if (value == 0) $error("RAM %0d: ECC_UNCORRECTED is 0 after a double-bit injection", ram);
    apb_driver.read(RegStatus, value);
    if (value[StatusFlushBusy]) $error("RAM %0d: FLUSH_BUSY still set", ram);
    wait fork;
    drain_lossy();
    scoreboard.retire_lost();

    // Every egress port forwards again after the flush
    scoreboard.lossy = 0;
    for (int port = 0; port < NumPorts; port++) begin
      automatic int egress = port;
      fork
        send((egress + 1) % NumPorts, make_frame(station(egress), 1500, 0, 0, 8'(16 * ram + egress)
             ));
      join_none
    end
    wait fork;
    drain(50_000);
    if (scoreboard.outstanding()) begin
      $error("RAM %0d: copies stuck after the flush", ram);
      break;
    end
    scoreboard.lossy = 1;
  end
  for (int port = 0; port < NumPorts; port++) begin
    apb_driver.read(switch_config.counter_register(port, CounterTxFrames + 16'(4 * DropFlush)),
                    value);
    lost_counted += value;
  end
  apb_driver.read(RegFlushLost, lost);
  if (lost != 32'(lost_counted))
    $error("FLUSH_LOST %0d, DROP_FLUSH counters sum to %0d", lost, lost_counted);
  scoreboard.lossy = 0;
  check_cells_full();
  finish_without_counters();
endtask

// A double-bit error written into the LINK RAM while the switch is idle. The next LINK write
// takes it, and the read that finds it must count and start a flush, after which every port
// forwards again.
task automatic test_payload_link_error();
  logic [31:0] value;
  int sent = 0;
  payload_only("payload_link_error");
  learn_stations();
  send(0, make_frame(station(1), 1500, 0, 0, 8'h01));
  drain();
  scoreboard.lossy = 1;
  apb_driver.write(RegInjectEcc, (1 << InjectArm) | (1 << InjectDouble) | 1);
  do begin
    send(0, make_frame(station(1), 1500, 0, 0, 8'(16 + sent)));
    sent++;
    apb_driver.read(RegInjectEcc, value);
  end while (value[InjectArm] && sent < 20);
  if (value[InjectArm]) $error("LINK injection still armed after %0d frames", sent);
  for (int i = 0; i < 40; i++) send(2, make_frame(station(3), 1500, 0, 0, 8'(64 + i)));
  drain_lossy();
  apb_driver.read(RegFlushCount, value);
  $display("LINK error: FLUSH_COUNT %0d after %0d frames through the corrupted cell chain", value,
           40);
  apb_driver.read(RegEccUncorrected + 16'(8 * 1), value);
  $display("LINK error: ECC_UNCORRECTED %0d", value);
  scoreboard.retire_lost();
  scoreboard.lossy = 0;
  for (int port = 0; port < NumPorts; port++) begin
    automatic int egress = port;
    fork
      send((egress + 1) % NumPorts, make_frame(station(egress), 1500, 0, 0, 8'(128 + egress)));
    join_none
  end
  wait fork;
  drain(50_000);
  if (scoreboard.outstanding()) $error("copies stuck after the LINK error");
  check_cells_full();
  finish_without_counters();
endtask

// Length limits on XGMII: runts and frames around the 2,000-byte limit, where an oversize frame
// is cut after 2,001 bytes, each followed by a good frame, from lane 0 and from lane 4
localparam int EdgeLengths[10] = '{60, 63, 64, 65, 1999, 2000, 2001, 2002, 2005, 2009};

task automatic test_payload_length_edges();
  payload_only("payload_length_edges");
  learn_stations();
  for (int lane_index = 0; lane_index < 2; lane_index++) begin
    xgmii_driver[0].force_lane = 4 * lane_index;
    foreach (EdgeLengths[i]) begin
      send(0, make_frame(station(2), EdgeLengths[i], 0, 0, 8'(i + 16 * lane_index)));
      send(0, make_frame(station(2), 100, 0, 0, 8'(100 + i + 16 * lane_index)));
    end
  end
  xgmii_driver[0].force_lane = -1;
  drain();
  check_cells_full();
endtask

// A /S/ in a lane other than 0 and 4 is ignored until the line is idle, and the frame after it is
// received
task automatic test_payload_odd_lanes();
  payload_only("payload_odd_lanes");
  learn_stations();
  for (int i = 0; i < 12; i++) begin
    int lane = i % 4 + (i % 8 >= 4 ? 4 : 0);
    if (lane % 4 == 0) lane++;
    xgmii_driver[1].force_lane = lane;
    send(1, make_frame(station(3), 64 + 111 * i, 0, 0, 8'(i)), 0, -1, 1);
    xgmii_driver[1].force_lane = -1;
    send(1, make_frame(station(3), 64 + 50 * i, 0, 0, 8'(64 + i)));
  end
  drain();
  check_cells_full();
endtask

// Broadcasts held behind closed gates on every port, then released at once. Nothing leaves while
// the frames arrive, so every queue level is known and the four egress ports then drain the same
// frames side by side, and the releases of each frame's three copies come close together.
localparam int BurstFrames = 160;

task automatic test_payload_broadcast_burst();
  payload_only("payload_broadcast_burst");
  learn_stations();
  hold_ports(4'b1111, 20_000);
  for (int port = 0; port < NumPorts; port++) begin
    automatic int ingress = port;
    xgmii_driver[ingress].lane4 = 1;
    fork
      begin
        #(XgmiiLane * 22 * ingress);
        for (int i = 0; i < BurstFrames; i++)
        send(ingress, make_frame(48'hFFFF_FFFF_FFFF, 64, i % 8, 1, 8'(i)));
      end
    join_none
  end
  wait fork;
  for (int port = 0; port < NumPorts; port++) xgmii_driver[port].lane4 = 0;
  drain();
  payload_busy_report("test-top_payload_broadcast_burst");
  check_cells_full();
endtask

task automatic run_payload_test(string name, output bit found);
  found = 1;
  case (name)
    "payload_line_rate": test_payload_line_rate();
    "payload_broadcast": test_payload_broadcast();
    "payload_broadcast_burst": test_payload_broadcast_burst();
    "payload_lanes": test_payload_lanes();
    "payload_ptp": test_payload_ptp();
    "payload_xgmii_errors": test_payload_xgmii_errors();
    "payload_quota": test_payload_quota();
    "payload_buffer_full": test_payload_buffer_full();
    "payload_full_queues": test_payload_full_queues();
    "payload_strict_priority": test_payload_strict_priority();
    "payload_reset_rx": test_payload_reset("rx");
    "payload_reset_tx": test_payload_reset("tx");
    "payload_reset_core_ptp": test_payload_reset_ptp("core");
    "payload_reset_rx_ptp": test_payload_reset_ptp("rx");
    "payload_reset_tx_ptp": test_payload_reset_ptp("tx");
    "payload_frer": test_payload_frer();
    "payload_gate_late_priority": test_payload_gate_late_priority();
    "payload_gate_fit_edge": test_payload_gate_fit_edge();
    "payload_full_queues_release": test_payload_full_queues_release();
    "payload_gcl_rearm": test_payload_gcl_rearm();
    "payload_flush": test_payload_flush();
    "payload_odd_lanes": test_payload_odd_lanes();
    "payload_length_edges": test_payload_length_edges();
    "payload_link_error": test_payload_link_error();
    default: found = 0;
  endcase
endtask
