// Top-level tests of the design review cases, selected by +test=NAME

// PTP time helpers
function automatic longint ptp_time();
  return longint'($realtime / 1ns) + scoreboard.ptp_offset;
endfunction

task automatic wait_until_ptp(longint time_ns);
  longint left = time_ns - ptp_time();
  if (left > 0) #(left * 1ns);
endtask

task automatic ptp_set(longint time_ns);
  apb_driver.write(RegPtpSetNsHigh, time_ns[63:32]);
  apb_driver.write(RegPtpSetNsLow, time_ns[31:0]);
  apb_driver.write(RegPtpSetFraction, 0);
  apb_driver.write(RegPtpCommand, 1 << PtpSet);
endtask

// The offset is a 96-bit two's complement number of 2^-32 ns, so whole ns fill the top 64 bits
task automatic ptp_add(longint offset_ns);
  apb_driver.write(RegPtpAddNsHigh, offset_ns[63:32]);
  apb_driver.write(RegPtpAddNsLow, offset_ns[31:0]);
  apb_driver.write(RegPtpAddFraction, 0);
  apb_driver.write(RegPtpCommand, 1 << PtpAdd);
endtask

localparam int ResyncCycles = VARIANT == 0 ? 1280 : 704;
localparam int GateLatencyCycles = 4;
localparam int RtagLengths[4] = '{64, 64, 2000, 2000};

// All gates of a port closed for a while from a change time in the near future, then open
task automatic hold_port_from_now(int port, longint closed_ns, longint cycle_ns);
  int gates[$] = '{8'h00, 8'hFF};
  longint intervals[$] = '{closed_ns, cycle_ns - closed_ns};
  logic [31:0] low;
  logic [31:0] high;
  switch_config.gate_list(port, gates, intervals, ptp_time() + 10_000, cycle_ns);
  gcl_read(port, GclChangeTimeLow, low);
  gcl_read(port, GclChangeTimeHigh, high);
  wait_until_ptp(longint'({high, low}) + 100);
endtask

// Close every gate of the ports in a mask for a while from a common start, then open them for
// the rest of a long cycle
task automatic hold_ports(int mask, longint closed_ns);
  int gates[$] = '{8'h00, 8'hFF};
  longint intervals[$] = '{closed_ns, 100_000_000 - closed_ns};
  longint start = ptp_time() + 20_000;
  longint latest = 0;
  for (int port = 0; port < NumPorts; port++) begin
    logic [31:0] low;
    logic [31:0] high;
    if (!mask[port]) continue;
    switch_config.gate_list(port, gates, intervals, start, 100_000_000);
    gcl_read(port, GclChangeTimeLow, low);
    gcl_read(port, GclChangeTimeHigh, high);
    if (longint'({high, low}) > latest) latest = longint'({high, low});
  end
  wait_until_ptp(latest + 100);
endtask

// Wait until no frame has left for a while, for tests in which frames are lost
task automatic drain_lossy();
  int seen;
  int polls = 0;
  do begin
    seen = scoreboard.matched + scoreboard.aborted;
    #(30us);
  end while (seen != scoreboard.matched + scoreboard.aborted &&
  ++polls
  < 100);
endtask

// Gate control list register access
task automatic gcl_read(int port, logic [15:0] offset, output logic [31:0] value);
  apb_driver.read(switch_config.gcl_register(port, offset), value);
endtask

task automatic gcl_wait_swap(int port, longint limit_ns);
  logic [31:0] status;
  realtime start = $realtime;
  do begin
    #(1us);
    gcl_read(port, GclStatus, status);
  end while ((status[GclPending] || status[GclCopyBusy]) && $realtime - start < limit_ns * 1ns);
  if (status[GclPending] || status[GclCopyBusy] || !status[GclOperValid])
    $error("port %0d: change not swapped in %0d ns, GCL_STATUS %08x", port, limit_ns, status);
endtask

// Admin list read back through ADMIN_INDEX, ADMIN_GATES and ADMIN_INTERVAL
task automatic gcl_check_admin(int port, int gates[$], longint intervals[$], string when);
  apb_driver.write(switch_config.gcl_register(port, GclAdminIndex), 0);
  foreach (gates[i]) begin
    logic [31:0] state;
    logic [31:0] interval;
    gcl_read(port, GclAdminGates, state);
    gcl_read(port, GclAdminInterval, interval);
    if (state[7:0] != 8'(gates[i]) || interval != 32'(intervals[i]))
      $error(
          "port %0d %0s: admin entry %0d reads gates %02x interval %0d, expected %02x %0d",
          port,
          when,
          i,
          state[7:0],
          interval,
          gates[i],
          intervals[i]
      );
  end
endtask

// The change time is the first cycle start at or after the ConfigChange time plus CHANGE_MARGIN
task automatic gcl_check_change_time(int port, longint base, longint cycle, longint issued_early,
                                     longint issued_late);
  logic [31:0] low;
  logic [31:0] high;
  longint change;
  gcl_read(port, GclChangeTimeLow, low);
  gcl_read(port, GclChangeTimeHigh, high);
  change = longint'({high, low});
  if (change < base || (change - base) % cycle != 0 || change < issued_early + ChangeMargin ||
      change - cycle >= issued_late + ChangeMargin)
    $error(
        "port %0d: change time %0d for base %0d cycle %0d, ConfigChange at PTP %0d to %0d",
        port,
        change,
        base,
        cycle,
        issued_early,
        issued_late
    );
endtask

// Empty both timestamp FIFOs of a port
task automatic stamps_clear(int port);
  for (int transmit = 0; transmit < 2; transmit++)
    for (int i = 0; i < 8; i++) begin
      bit valid;
      int message_type;
      int sequence_id;
      longint residence;
      switch_config.stamp_pop(port, transmit[0], valid, message_type, sequence_id, residence);
      if (!valid) break;
    end
endtask

// PTP frames one at a time, spaced so that a stale stamp shows: the correction added must equal
// the difference of the two FIFO entries exactly, and the stamps must match the time on the wire
task automatic ptp_exact(int ingress, int egress, int count, int first_id);
  int base_sent = scoreboard.ptp_port.size();
  realtime sfd_in[int];
  stamps_clear(ingress);
  stamps_clear(egress);
  for (int i = 0; i < count; i++) begin
    mts_frame_spec spec = make_ptp(station(egress), i[0], i[1], first_id + i, 64'(i * 777));
    send(ingress, spec);
    #(6us);
  end
  drain();
  for (int i = 0; i < count; i++) begin
    bit rx_valid;
    bit tx_valid;
    int rx_type;
    int tx_type;
    int rx_id;
    int tx_id;
    longint rx_stamp;
    longint tx_stamp;
    longint expected;
    int index = -1;
    switch_config.stamp_pop(ingress, 0, rx_valid, rx_type, rx_id, rx_stamp);
    switch_config.stamp_pop(egress, 1, tx_valid, tx_type, tx_id, tx_stamp);
    if (!rx_valid || !tx_valid || rx_id != first_id + i || tx_id != rx_id) begin
      $error(
          "port %0d to %0d: timestamp FIFOs give receive %0d id %0d, transmit %0d id %0d, expected id %0d",
          ingress, egress, rx_valid, rx_id, tx_valid, tx_id, first_id + i);
      continue;
    end
    for (int k = base_sent; k < scoreboard.ptp_port.size(); k++)
    if (scoreboard.ptp_sequence_id[k] == rx_id && scoreboard.ptp_port[k] == egress) index = k;
    if (index < 0) begin
      $error("no PTP frame with sequenceId %0d left port %0d", rx_id, egress);
      continue;
    end
    expected = mts_correction(rx_stamp, tx_stamp, 0, 0);
    if (scoreboard.ptp_added[index] != expected)
      $error(
          "sequenceId %0d: correction added %0h, timestamp FIFOs give %0h",
          rx_id,
          scoreboard.ptp_added[index],
          expected
      );
  end
endtask

// Finding 1: class 0 open through seven 5 us entries, 1,518-byte frames must pass each window
task automatic test_gate_open_run();
  int gates[$] = '{8'h01, 8'h01, 8'h01, 8'h01, 8'h01, 8'h01, 8'h01, 8'h00};
  longint intervals[$] = '{5000, 5000, 5000, 5000, 5000, 5000, 5000, 65000};
  logic [31:0] low;
  logic [31:0] high;
  learn_stations();
  switch_config.gate_list(1, gates, intervals, ptp_time() + 20_000, 100_000);
  gcl_read(1, GclChangeTimeLow, low);
  gcl_read(1, GclChangeTimeHigh, high);
  wait_until_ptp(longint'({high, low}) + 2_000);
  for (int i = 0; i < 5; i++) send(0, make_frame(station(1), 1518, 0, 0, 8'(i)));
  drain();
  if (scoreboard.matched != 5)
    $error("%0d of 5 long frames passed the seven short entries", scoreboard.matched);
  check_cells_full();
endtask

// Findings 2 and 3: long class 0 frames back to back toward a close, a class 7 frame arriving
// late in the window, and short frames that fit with little slack
task automatic test_gate_late_priority();
  int gates[$] = '{8'h7F, 8'h80};
  longint intervals[$] = '{40_000, 10_000};
  longint start;
  logic [31:0] low;
  logic [31:0] high;
  learn_stations();
  switch_config.gate_list(2, gates, intervals, ptp_time() + 20_000, 50_000);
  gcl_read(2, GclChangeTimeLow, low);
  gcl_read(2, GclChangeTimeHigh, high);
  start = longint'({high, low});
  wait_until_ptp(start + 50_000 - 12_000);
  fork
    for (int i = 0; i < 6; i++) send(0, make_frame(station(2), 1500, 0, 1, 8'(i)));
    for (int i = 0; i < 6; i++) send(3, make_frame(station(2), 1500, 0, 1, 8'(16 + i)));
    begin
      wait_until_ptp(start + 90_000 - 6_000);
      send(1, make_frame(station(2), 200, 7, 1, 8'h77));
    end
    for (int i = 0; i < 40; i++) send(4, make_frame(station(2), 64 + i, 0, 0, 8'(32 + i)));
  join
  drain();
  check_cells_full();
endtask

// Finding 3: a 64-byte copy waits behind a closed gate, and its class opens for a window just
// long enough for it. The fit check runs GATE_LATENCY cycles after the boundary with the backlog
// at its floor, so the copy needs EGRESS_LATENCY_MAX plus its wire time plus that latency. On
// port 5 the window leaves one byte time of slack and the copy must go in it, on port 6 it is
// one byte time short and the copy must wait for the next window. One byte time is 8 ns, and
// the core cycle in which the boundary falls moves both by under 2 ns.
localparam longint FitWire = 84 * 8;
localparam longint FitFloor = 512;
localparam longint FitLatencyEarly = 7;
localparam longint FitLatencyLate = 10;

task automatic test_gate_fit_edge();
  int fit_gates[$] = '{8'h00, 8'h01, 8'h00};
  longint fit_intervals[$] = '{20_000, FitFloor + FitWire + FitLatencyLate + 8, 0};
  int miss_gates[$] = '{8'h00, 8'h01, 8'h00, 8'h01, 8'h00};
  longint miss_intervals[$] = '{20_000, FitFloor + FitWire + FitLatencyEarly - 8, 8_000, 20_000, 0};
  longint change[2];
  logic [31:0] low;
  logic [31:0] high;
  learn_stations();
  fit_intervals[2] = 100_000 - fit_intervals[0] - fit_intervals[1];
  miss_intervals[4] = 100_000 - miss_intervals[0] - miss_intervals[1] - miss_intervals[2] -
      miss_intervals[3];
  switch_config.gate_list(5, fit_gates, fit_intervals, ptp_time() + 20_000, 100_000);
  switch_config.gate_list(6, miss_gates, miss_intervals, ptp_time() + 20_000, 100_000);
  for (int port = 5; port <= 6; port++) begin
    gcl_read(port, GclChangeTimeLow, low);
    gcl_read(port, GclChangeTimeHigh, high);
    change[port-5] = longint'({high, low});
  end
  wait_until_ptp((change[0] > change[1] ? change[0] : change[1]) + 1_000);
  fork
    send(0, make_frame(station(5), 64, 0, 0, 8'h35));
    send(1, make_frame(station(6), 64, 0, 0, 8'h36));
  join
  drain();
  if (scoreboard.out_sfd[5].size() != 1 || scoreboard.out_sfd[6].size() != 1)
    $error(
        "%0d copies left port 5 and %0d port 6, expected one each",
        scoreboard.out_sfd[5].size(),
        scoreboard.out_sfd[6].size()
    );
  else begin
    longint fit_sfd = longint'(scoreboard.out_sfd[5][0] / 1ns) + scoreboard.ptp_offset;
    longint miss_sfd = longint'(scoreboard.out_sfd[6][0] / 1ns) + scoreboard.ptp_offset;
    longint fit_open = change[0] + fit_intervals[0];
    longint miss_open = change[1] + miss_intervals[0] + miss_intervals[1] + miss_intervals[2];
    if (fit_sfd < fit_open || fit_sfd > fit_open + fit_intervals[1])
      $error(
          "port 5: the copy that fits with one byte time to spare left at PTP %0d ns, window %0d to %0d",
          fit_sfd,
          fit_open,
          fit_open + fit_intervals[1]
      );
    if (miss_sfd < miss_open || miss_sfd > miss_open + miss_intervals[3])
      $error(
          "port 6: the copy one byte time too long left at PTP %0d ns, next window %0d to %0d",
          miss_sfd,
          miss_open,
          miss_open + miss_intervals[3]
      );
  end
  check_cells_full();
endtask

// Finding 5: unicast frames whose only queue is full, replicated frames into full queues and a
// port in transmit reset; the free cell count must equal the model's while frames are held and
// return to 1,024
task automatic test_full_queues_release();
  int free;
  learn_stations();
  set_quotas(1024);
  switch_config.queue_limit(5, 0, 3);
  switch_config.queue_limit(6, 0, 2);
  hold_port_from_now(5, 200_000, 400_000);
  hold_port_from_now(6, 200_000, 400_000);
  tx_rst_n[7] = 1'b0;
  scoreboard.link_is_down[7] = 1;
  mts_tx_reset(7, 1);
  for (int i = 0; i < 8; i++) send(0, make_frame(station(5), 300 + i, 0, 0, 8'(i)));
  for (int i = 0; i < 8; i++) send(1, make_frame(48'hFFFF_FFFF_FFFF, 200 + i, 0, 0, 8'(64 + i)));
  #(10us);
  switch_config.free_cells(free);
  if (free != mts_free_cells())
    $error(
        "free cells %0d with frames held behind closed gates, model %0d", free, mts_free_cells()
    );
  tx_rst_n[7] = 1'b1;
  scoreboard.ignore_before[7] = $realtime + 10us;
  mts_tx_reset(7, 0);
  scoreboard.link_is_down[7] = 0;
  drain();
  check_cells_full();
endtask

// Two ingress ports to each even egress port, so queues grow and descriptors are read back from
// their RAM rather than passed straight to the head cache
task automatic traffic_pairs(int frames);
  for (int port = 0; port < NumPorts; port++) begin
    automatic int ingress = port;
    automatic int egress = (ingress + (ingress[0] ? 1 : 2)) % NumPorts;
    fork
      for (int i = 0; i < frames; i++)
      send(ingress, make_frame(station(egress), 64 + (i * 131 + ingress * 53) % 1400, 0, 0, 8'(i)));
    join_none
  end
endtask

// Finding 6: a double-bit error in each buffer-management RAM under traffic starts a flush
task automatic test_flush();
  logic [31:0] value;
  logic [31:0] flushes;
  logic [31:0] lost;
  longint lost_counted = 0;
  learn_stations();
  scoreboard.lossy = 1;
  for (int ram = 1; ram <= 4; ram++) begin
    int polls = 0;
    // An enqueue into an empty queue goes to the head register and never reads its ring word,
    // so the egress ports are held while the descriptor error is injected and queues are long
    if (ram == 4) hold_ports(8'b0101_0101, 40_000);
    traffic_pairs(8);
    #(8us);
    // A double-bit error in the written word, read back by the traffic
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
    if (scoreboard.outstanding()) $error("RAM %0d: copies stuck after the flush", ram);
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

  // The buffer works after the flushes
  send(0, make_frame(station(3), 64, 0, 0, 8'hF0));
  send(1, make_frame(station(4), 1500, 0, 0, 8'hF1));
  drain();
  if (scoreboard.outstanding())
    for (int port = 0; port < NumPorts; port++)
      for (int traffic_class = 0; traffic_class < NumClasses; traffic_class++) begin
        apb_driver.read(switch_config.port_register(port, PortQueueLevel + 16'(4 * traffic_class)),
                        value);
        if (value != 0)
          $display("port %0d class %0d: PORT_QUEUE_LEVEL %0d", port, traffic_class, value);
      end
  if (scoreboard.outstanding())
    for (int port = 0; port < NumPorts; port++) begin
      logic [31:0] status;
      logic [31:0] frames;
      logic [31:0] sent;
      apb_driver.read(switch_config.port_register(port, PortStatus), status);
      apb_driver.read(switch_config.counter_register(port, CounterRxFrames), frames);
      apb_driver.read(switch_config.counter_register(port, CounterTxFrames), sent);
      $display("port %0d: PORT_STATUS %08x RX_FRAMES %0d TX_FRAMES %0d gate_state %02x", port,
               status, frames, sent, gate_state[port]);
    end
  check_cells_full();
  finish_without_counters();
endtask

// Finding 7: each reset alone in mid-traffic, then PTP frames with exact corrections
// Core reset with traffic on every port. Each port stops starting frames when the reset asserts,
// and only frames that start after INIT_DONE are predicted, because a frame under way when
// receiving resumes is ignored by the switch.
bit traffic_stop;

task automatic traffic_until_stop(int port);
  for (int i = 0; !traffic_stop; i++)
    send(port, make_frame(station((port + 1) % NumPorts), 64 + (i * 131) % 1400, 0, 0, 8'(i)));
endtask

task automatic core_reset_under_traffic();
  logic [31:0] value;
  learn_stations();
  traffic_stop = 0;
  fork
    begin
      for (int port = 0; port < NumPorts; port++) begin
        automatic int ingress = port;
        fork
          traffic_until_stop(ingress);
        join_none
      end
      wait fork;
    end
    begin
      #(40us);
      traffic_stop = 1;
      rst_n = 1'b0;
      for (int port = 0; port < NumPorts; port++) scoreboard.ignore_before[port] = 1s;
      scoreboard.predict_after = 1s;
      repeat (30) @(posedge clk);
      scoreboard.forget_all();
      mts_model_core_reset();
      mts_gate_clear();
      release_core_reset();
      apb_driver.read(RegId, value);
      if (value != IdValue) $error("ID read %08x in the first cycle after the core reset", value);
      wait_init();
    end
  join
  for (int port = 0; port < NumPorts; port++) scoreboard.ignore_before[port] = $realtime;
  scoreboard.predict_after = $realtime;
  calibrate_ptp();
  learn_stations();
endtask

task automatic test_reset_core_ptp();
  core_reset_under_traffic();
  background_traffic(5);
  wait fork;
  drain();
  ptp_exact(5, 6, 4, 500);
  check_cells_full();
endtask

task automatic test_reset_ptp(string domain);
  test_reset(domain);
  calibrate_ptp();
  case (domain)
    "rx": ptp_exact(2, 3, 4, 300);
    "tx": ptp_exact(3, 4, 4, 400);
    default: ptp_exact(5, 6, 4, 500);
  endcase
  check_cells_full();
endtask

// Finding 9: R-TAG insertion and stripping on minimum and maximum frames
task automatic test_rtag_sizes();
  learn_stations();
  switch_config.stream_config(3, 1, 0, 0, 0, 0, 8'b0000_0010);
  switch_config.stream_reset(3);
  switch_config.fdb_insert(48'h0A00_0000_0303, 0, 8'b0000_0010, 1, 3);
  switch_config.stream_config(4, 0, 0, 0, 0, 0, 8'b0000_0000);
  switch_config.stream_reset(4);
  switch_config.fdb_insert(48'h0A00_0000_0404, 0, 8'b0000_0100, 1, 4);
  foreach (RtagLengths[i]) send(0, make_frame(48'h0A00_0000_0303, RtagLengths[i], 0, i[0], 8'(i)));
  foreach (RtagLengths[i]) begin
    mts_frame_spec spec = make_frame(48'h0A00_0000_0404, RtagLengths[i] - 6, 0, i[0], 8'(16 + i));
    int at = i[0] ? 16 : 12;
    spec.data = spec.data[0:spec.data.size()-5];
    spec.data.insert(at, 8'(i));
    spec.data.insert(at, 8'h10);
    spec.data.insert(at, 8'h00);
    spec.data.insert(at, 8'h00);
    spec.data.insert(at, 8'hC1);
    spec.data.insert(at, 8'hF1);
    append_fcs(spec.data);
    send(3, spec);
  end
  drain();
  check_cells_full();
endtask

// Second review, clock step: a time set and an offset add while PTP frames are queued behind
// long frames; the correction must follow the wire time, not the stepped clock
task automatic test_ptp_time_step();
  learn_stations();
  scoreboard.check_gates = 0;
  fork
    for (int i = 0; i < 8; i++) send(0, make_frame(station(1), 2000, 0, 0, 8'(i)));
    for (int i = 0; i < 8; i++) send(2, make_frame(station(1), 2000, 0, 0, 8'(32 + i)));
    begin
      #(20us);
      for (int i = 0; i < 4; i++) send(3, make_ptp(station(1), i[0], i[1], 600 + i, 64'(i)));
    end
    begin
      #(30us);
      ptp_add(1_000_000);
      #(10us);
      ptp_set(64'd5_000_000_000);
      #(10us);
      ptp_add(-2_000_000_000);
    end
  join
  drain();
  if (scoreboard.checked_ptp != 4)
    $error("%0d of 4 PTP corrections checked", scoreboard.checked_ptp);
  calibrate_ptp();
  ptp_exact(3, 1, 3, 610);
  check_cells_full();
endtask

// Just after a step, the ports with a schedule have every gate closed and RESYNC set, and the
// others keep every gate open
task automatic check_resync_closed(string step);
  logic [31:0] status;
  repeat (GateLatencyCycles + 2) @(posedge clk);
  for (int port = 0; port < NumPorts; port++)
    if (gate_state[port] != (port == 1 || port == 2 ? 8'h00 : 8'hFF))
      $error("port %0d: gate_state %02x just after a %0s", port, gate_state[port], step);
  for (int port = 1; port <= 2; port++) begin
    gcl_read(port, GclStatus, status);
    if (!status[GclResync]) $error("port %0d: RESYNC clear just after a %0s", port, step);
  end
endtask

// Finding 16: a time step with gates running; every engine resynchronizes within RESYNC_CYCLES
// and frames keep flowing by the schedule at the new time
task automatic test_gcl_time_step();
  int gates[$] = '{8'h01, 8'h00};
  longint intervals[$] = '{30_000, 20_000};
  logic [31:0] status;
  int polls;
  learn_stations();
  switch_config.gate_list(1, gates, intervals, ptp_time() + 10_000, 50_000);
  switch_config.gate_list(2, gates, intervals, ptp_time() + 10_000, 50_000);
  gcl_wait_swap(1, 100_000);
  gcl_wait_swap(2, 100_000);
  fork
    for (int i = 0; i < 12; i++) send(0, make_frame(station(1), 1000, 0, 0, 8'(i)));
    for (int i = 0; i < 12; i++) send(3, make_frame(station(2), 800, 0, 0, 8'(32 + i)));
    begin
      #(40us);
      scoreboard.check_gates = 0;
      ptp_set(64'd7_000_012_345);
      check_resync_closed("time set");
      repeat (ResyncCycles) @(posedge clk);
      for (int port = 1; port <= 2; port++) begin
        gcl_read(port, GclStatus, status);
        if (status[GclResync])
          $error("port %0d: RESYNC still set %0d cycles after a time set", port, ResyncCycles);
      end
      calibrate_ptp();
      #(20us);
      scoreboard.check_gates = 0;
      ptp_add(-1_000_000_000);
      check_resync_closed("offset add");
      repeat (ResyncCycles) @(posedge clk);
      for (int port = 1; port <= 2; port++) begin
        gcl_read(port, GclStatus, status);
        if (status[GclResync])
          $error("port %0d: RESYNC still set %0d cycles after an offset add", port, ResyncCycles);
      end
      calibrate_ptp();
    end
  join
  drain();
  // The gate outputs follow the schedule at the new time
  for (int i = 0; i < 20; i++) begin
    longint now;
    #(2.3us);
    @(posedge clk);
    now = ptp_time();
    for (int port = 1; port <= 2; port++)
    if (mts_gate_open(
            port, 0, now - 40
        ) == mts_gate_open(
            port, 0, now + 40
        ) && gate_state[port][0] != 1'(mts_gate_open(
            port, 0, now
        )))
      $error(
          "port %0d: gate_state %02x at PTP %0d ns, schedule gives class 0 %0s",
          port,
          gate_state[port],
          now,
          mts_gate_open(
              port, 0, now
          ) ? "open" : "closed"
      );
  end
  check_cells_full();
endtask

// Second review, admin writes: while a change is pending, admin writes are refused with pslverr
// and leave the list alone; ConfigCancel drops the change and a new ConfigChange is checked again
task automatic test_gcl_pending_writes();
  int gates[$] = '{8'hF0, 8'h0F, 8'hFF};
  longint intervals[$] = '{4_000, 3_000, 3_000};
  longint base;
  longint issued_early;
  longint issued_late;
  logic [31:0] status;
  learn_stations();
  // A base far ahead, so the change stays pending and the model never reaches it
  base = ptp_time() + 50_000_000;
  switch_config.gate_list(3, gates, intervals, base, 10_000);
  gcl_read(3, GclStatus, status);
  if (!status[GclPending]) $error("change not pending, GCL_STATUS %08x", status);

  // Refused writes
  apb_driver.write(switch_config.gcl_register(3, GclAdminIndex), 1);
  apb_driver.write(switch_config.gcl_register(3, GclAdminGates), 8'h55, 1);
  apb_driver.write(switch_config.gcl_register(3, GclAdminInterval), 9_999, 1);
  apb_driver.write(switch_config.gcl_register(3, GclAdminBaseLow), 123, 1);
  apb_driver.write(switch_config.gcl_register(3, GclAdminBaseHigh), 1, 1);
  apb_driver.write(switch_config.gcl_register(3, GclAdminCycle), 20_000, 1);
  apb_driver.write(switch_config.gcl_register(3, GclAdminExtension), 5, 1);
  apb_driver.write(switch_config.gcl_register(3, GclAdminLength), 1, 1);
  apb_driver.write(switch_config.gcl_register(3, GclCommand), 1 << GclConfigChange, 1);
  gcl_read(3, GclStatus, status);
  if (!status[GclErrWrite] || !status[GclPending])
    $error("after refused writes GCL_STATUS %08x", status);
  gcl_check_admin(3, gates, intervals, "after refused writes");
  begin
    logic [31:0] value;
    gcl_read(3, GclAdminBaseLow, value);
    if (value != base[31:0])
      $error("ADMIN_BASE_LO %0d after a refused write, expected %0d", value, base[31:0]);
    gcl_read(3, GclAdminLength, value);
    if (value != 3) $error("ADMIN_LENGTH %0d after a refused write, expected 3", value);
  end

  // Cancel, then a shorter list from a nearer base, checked again
  apb_driver.write(switch_config.gcl_register(3, GclStatus), 1 << GclErrWrite);
  apb_driver.write(switch_config.gcl_register(3, GclCommand), 1 << GclConfigCancel);
  gcl_read(3, GclStatus, status);
  if (status[GclPending] || status[GclErrWrite]) $error("after cancel GCL_STATUS %08x", status);
  apb_driver.write(switch_config.gcl_register(3, GclAdminLength), 0);
  apb_driver.write(switch_config.gcl_register(3, GclCommand), 1 << GclConfigChange);
  gcl_read(3, GclStatus, status);
  if (status[GclPending] || !status[GclErrLength])
    $error("length 0 not refused, GCL_STATUS %08x", status);
  apb_driver.write(switch_config.gcl_register(3, GclStatus), 1 << GclErrLength);
  gates = '{8'hF0, 8'h0F};
  intervals = '{6_000, 4_000};
  base = ptp_time() + 3_000;
  issued_early = ptp_time();
  switch_config.gate_list(3, gates, intervals, base, 10_000);
  issued_late = ptp_time();
  gcl_check_change_time(3, base, 10_000, issued_early - 30, issued_late);
  gcl_wait_swap(3, 100_000);
  for (int i = 0; i < 16; i++) send(0, make_frame(station(3), 300, i % 8, 1, 8'(i)));
  drain();
  check_cells_full();
endtask

// Finding 12: after L1 and L2 have been swapped in, the admin bank reads back L2, and a re-arm
// with a new base time alone puts L2 into operation again
task automatic test_gcl_rearm();
  int list1[$] = '{8'h01, 8'hFE};
  longint intervals1[$] = '{5_000, 5_000};
  int list2[$] = '{8'h03, 8'h00, 8'hFC};
  longint intervals2[$] = '{7_000, 3_000, 10_000};
  logic [31:0] value;
  longint base;
  logic [31:0] low;
  logic [31:0] high;
  learn_stations();
  switch_config.gate_list(4, list1, intervals1, ptp_time() + 10_000, 10_000);
  gcl_wait_swap(4, 100_000);
  switch_config.gate_list(4, list2, intervals2, ptp_time() + 10_000, 20_000);
  gcl_wait_swap(4, 100_000);
  gcl_check_admin(4, list2, intervals2, "after the second swap");

  // Re-arm with a new base time only
  base = ptp_time() + 15_000;
  mts_gate_admin(4, base, 20_000, list2.size());
  foreach (list2[i]) mts_gate_entry(4, i, list2[i], intervals2[i]);
  apb_driver.write(switch_config.gcl_register(4, GclAdminBaseLow), base[31:0]);
  apb_driver.write(switch_config.gcl_register(4, GclAdminBaseHigh), base[63:32]);
  apb_driver.write(switch_config.gcl_register(4, GclCommand), 1 << GclConfigChange);
  gcl_read(4, GclChangeTimeLow, low);
  gcl_read(4, GclChangeTimeHigh, high);
  mts_gate_activate(4, longint'({high, low}));
  gcl_wait_swap(4, 100_000);
  gcl_read(4, GclOperLength, value);
  if (value != 3) $error("OPER_LENGTH %0d after the re-arm, expected 3", value);
  gcl_read(4, GclOperCycle, value);
  if (value != 20_000) $error("OPER_CYCLE %0d after the re-arm, expected 20000", value);
  gcl_check_admin(4, list2, intervals2, "after the re-arm");
  for (int i = 0; i < 16; i++) send(0, make_frame(station(4), 400, i % 8, 1, 8'(i)));
  drain();
  check_cells_full();
endtask

// Finding 14: every port armed at once with a base time in the past
task automatic test_gcl_past_base();
  longint issued_early[MaxPorts];
  longint issued_late[MaxPorts];
  longint base[MaxPorts];
  learn_stations();
  for (int port = 0; port < NumPorts; port++) begin
    int gates[$] = '{8'h0F, 8'hF0};
    longint intervals[$] = '{6_000 + 100 * port, 4_000 - 100 * port};
    base[port] = 1_000 + 37 * port;
    mts_gate_admin(port, base[port], 10_000, 2);
    apb_driver.write(switch_config.gcl_register(port, GclAdminIndex), 0);
    foreach (gates[i]) begin
      apb_driver.write(switch_config.gcl_register(port, GclAdminGates), gates[i]);
      apb_driver.write(switch_config.gcl_register(port, GclAdminInterval), intervals[i][31:0]);
      mts_gate_entry(port, i, gates[i], intervals[i]);
    end
    apb_driver.write(switch_config.gcl_register(port, GclAdminBaseLow), base[port][31:0]);
    apb_driver.write(switch_config.gcl_register(port, GclAdminBaseHigh), base[port][63:32]);
    apb_driver.write(switch_config.gcl_register(port, GclAdminCycle), 10_000);
    apb_driver.write(switch_config.gcl_register(port, GclAdminExtension), 0);
    apb_driver.write(switch_config.gcl_register(port, GclAdminLength), 2);
    apb_driver.write(switch_config.gcl_register(port, GclControl), 1);
  end

  // ConfigChange on every port back to back
  for (int port = 0; port < NumPorts; port++) begin
    longint first_cycle = cycles;
    issued_early[port] = ptp_time();
    apb_driver.write(switch_config.gcl_register(port, GclCommand), 1 << GclConfigChange);
    issued_late[port] = ptp_time();
    if (cycles - first_cycle > ChangeAcceptMax + 8)
      $error("port %0d: ConfigChange took %0d cycles", port, cycles - first_cycle);
  end
  for (int port = 0; port < NumPorts; port++) begin
    logic [31:0] low;
    logic [31:0] high;
    longint change;
    gcl_check_change_time(port, base[port], 10_000, issued_early[port] - 30, issued_late[port]);
    gcl_read(port, GclChangeTimeLow, low);
    gcl_read(port, GclChangeTimeHigh, high);
    change = longint'({high, low});
    mts_gate_activate(port, change);
    if (change <= ptp_time())
      $error("port %0d: change time %0d already past at PTP %0d", port, change, ptp_time());
  end
  for (int port = 0; port < NumPorts; port++) gcl_wait_swap(port, 100_000);
  for (int port = 0; port < NumPorts; port++) begin
    automatic int ingress = port;
    fork
      for (int i = 0; i < 6; i++)
      send(ingress, make_frame(station((ingress + 1) % NumPorts), 64 + 40 * i, i, 1, 8'(i)));
    join_none
  end
  wait fork;
  drain();
  check_cells_full();
endtask

// Payload variant: unicast, broadcast and sizes across the XGMII ports
task automatic test_payload_smoke();
  if (VARIANT != 1) $fatal(1, "payload_smoke needs the payload variant");
  learn_stations();
  for (int port = 0; port < NumPorts; port++)
    send(port, make_frame(station((port + 1) % NumPorts), 64 + 301 * port, port, port[0], 8'(port)
         ));
  send(0, make_frame(48'hFFFF_FFFF_FFFF, 65, 0, 0, 8'hBB));
  send(2, make_frame(station(1), 2000, 3, 1, 8'hCC));
  drain();
  check_cells_full();
endtask

// End of a test whose counters the model cannot predict (flush losses)
task automatic finish_without_counters();
  int status;
  mts_pcap_close_all();
  status = check_pcaps();
  if (status != 0) $error("tshark check of the pcap files failed");
  $display("%0s: %0d frames matched, %0d lost in flushes, %0d scoreboard errors", test_name,
           scoreboard.matched, scoreboard.lost, scoreboard.errors);
  if (scoreboard.errors == 0 && status == 0) $display("TEST PASSED");
  else $error("%0s failed", test_name);
  $finish;
endtask

// Upsets in frames held behind closed gates. The words that the frames write are taken from the
// macro pins and one bit of each is flipped while the frames wait, so every flip is read when
// its copy leaves. Every held frame is unicast, so it has one copy, and a buffer word, a chain
// link, a reference count, the frame information and the descriptor of a copy are each read once
// for it. Every ECC_CORRECTED must therefore equal the flips of its RAM, and also the reads of
// flipped words seen at the pins, since every read counts.
localparam int HeldFrames = 12;

task automatic upsets_held_frames();
  int probe[$];
  int address[$];
  int ram[$];
  int flips[MacroRams];
  logic [31:0] start_count[MacroRams];
  logic [31:0] value;
  // Ports 5 and 6 of the bus variant, ports 2 and 3 of the payload variant
  int held = NumPorts > 4 ? 5 : 2;
  for (int which = 0; which < MacroRams; which++)
    apb_driver.read(RegEccCorrected + RegEccStride * 16'(which), start_count[which]);
  hold_ports((1 << held) | (1 << (held + 1)), 150_000);
  mts_tb_probe_pkg::writes.delete();
  mts_tb_probe_pkg::logging = 1;
  fork
    for (int i = 0; i < HeldFrames / 2; i++)
    send(0, make_frame(station(held), 64 + 97 * i, i % 3, 1, 8'(i)));
    for (int i = 0; i < HeldFrames / 2; i++)
    send(1, make_frame(station(held + 1), 2000 - 301 * i, 7 - i % 2, 1, 8'(32 + i)));
  join
  #(2us);
  mts_tb_probe_pkg::logging = 0;

  // One flip a word, then every copy leaves when its gate opens
  logged_words(probe, address, ram);
  mts_tb_probe_pkg::tracking = 1;
  foreach (probe[i]) begin
    probe_flip(probe[i], address[i], (i * 5) % 8);
    flips[ram[i]]++;
  end
  drain();
  if (scoreboard.matched != HeldFrames)
    $error("%0d of %0d held frames left intact", scoreboard.matched, HeldFrames);
  for (int which = 0; which < MacroRams; which++) begin
    int corrected;
    apb_driver.read(RegEccCorrected + RegEccStride * 16'(which), value);
    corrected = int'(value - start_count[which]);
    $display("held frames, RAM %0d: %0d flips, %0d reads of them at the pins, ECC_CORRECTED %0d",
             which, flips[which], probe_reads(which), corrected);
    if (flips[which] == 0) $error("RAM %0d: the held frames wrote no word to flip", which);
    if (corrected != probe_reads(which))
      $error(
          "RAM %0d: ECC_CORRECTED %0d, reads of flipped words %0d",
          which,
          corrected,
          probe_reads(
              which
          )
      );
    if (corrected != flips[which])
      $error("RAM %0d: ECC_CORRECTED %0d, flips %0d", which, corrected, flips[which]);
  end

  // One frame information word per frame and one descriptor per copy
  if (flips[2] != HeldFrames || flips[4] != HeldFrames)
    $error(
        "held frames wrote %0d frame information words and %0d descriptors, expected %0d each",
        flips[2],
        flips[4],
        HeldFrames
    );
endtask

// Stream table registers read back by the 802.1CB tests
localparam logic [15:0] RegStreamSeq = 16'h030C;
localparam logic [15:0] RegStreamPassed = 16'h0318;
localparam int StreamRead = 2;
localparam int StreamCounters = 5;
localparam int StreamGenerated = 5;
localparam string StreamCounterName[StreamCounters] = '{
    "PASSED",
    "DISCARDED",
    "OUT_OF_ORDER",
    "ROGUE",
    "RESETS"
};

// A frame of a stream with an R-TAG after the C-tag, or after the source address when untagged
function automatic mts_frame_spec make_rtag_frame(bit [47:0] destination, int length, int number,
                                                  bit ctag, bit [7:0] fill);
  mts_frame_spec spec = make_frame(destination, length - 6, 0, ctag, fill);
  int at = ctag ? 16 : 12;
  spec.data = spec.data[0:spec.data.size()-5];
  spec.data.insert(at, 8'(number));
  spec.data.insert(at, 8'(number >> 8));
  spec.data.insert(at, 8'h00);
  spec.data.insert(at, 8'h00);
  spec.data.insert(at, 8'hC1);
  spec.data.insert(at, 8'hF1);
  append_fcs(spec.data);
  return spec;
endfunction

// READ of one stream entry, its counters and generated number number against the model
task automatic stream_check(int stream);
  logic [31:0] status;
  logic [31:0] value;
  int waited = 0;
  apb_driver.write(RegStreamIndex, stream);
  apb_driver.write(RegStreamCommand, StreamRead);
  do begin
    apb_driver.read(RegStreamStatus, status);
    if (++waited > 100) $fatal(1, "stream READ still busy after %0d reads", waited);
  end while (status[0]);
  if (status[1]) $error("stream %0d: READ found an uncorrectable error", stream);
  for (int which = 0; which < StreamCounters; which++) begin
    apb_driver.read(RegStreamPassed + 16'(4 * which), value);
    if (value != 32'(mts_stream_counter(stream, which)))
      $error(
          "stream %0d %0s %0d, model %0d",
          stream,
          StreamCounterName[which],
          value,
          mts_stream_counter(
              stream, which
          )
      );
  end
  apb_driver.read(RegStreamSeq, value);
  if (value[15:0] != 16'(mts_stream_counter(stream, StreamGenerated)))
    $error(
        "stream %0d GEN_SEQ %0d, model %0d",
        stream,
        value[15:0],
        mts_stream_counter(
            stream, StreamGenerated
        )
    );
endtask

// Finding 10: path A (port 0) is starved by its quota, so its copy of each number number is
// truncated with a good FCS, and the copy on path B (port 1) must pass recovery. Once the quota
// is free again path A wins and B's copies are discarded, and a copy with a bad FCS on A never
// shadows B either. The stream leaves on the last port.
localparam bit [47:0] QuotaStream = 48'h0A00_0000_0909;

task automatic test_frer_quota();
  int egress = NumPorts - 1;
  int held = NumPorts > 4 ? 5 : 2;
  learn_stations();
  set_quotas(1024);
  switch_config.stream_config(9, 0, 1, 0, 8, 0, 1 << egress);
  switch_config.stream_reset(9);
  switch_config.fdb_insert(QuotaStream, 0, 1 << egress, 1, 9);

  // Two frames held for port 5 take 10 of port 0's 12 cells, so a 4-cell copy is truncated. With
  // the payload variant's 128-byte cells they take 6 of 7 cells, and a copy needs 2.
  switch_config.port_quota(0, NumPorts > 4 ? 12 : 7);
  hold_port_from_now(held, 100_000, 400_000);
  send(0, make_frame(station(held), 320, 0, 0, 8'h50));
  send(0, make_frame(station(held), 320, 0, 0, 8'h51));
  for (int number = 0; number < 6; number++) begin
    send(0, make_rtag_frame(QuotaStream, 256, number, number[0], 8'(number)));
    send(1, make_rtag_frame(QuotaStream, 256, number, number[0], 8'(number)));
  end
  #(1us);
  if (mts_counter(0, CountDropBase + DropQuota) != 6)
    $error(
        "model: %0d copies truncated by the quota, expected 6",
        mts_counter(
            0, CountDropBase + DropQuota
        )
    );
  drain();

  // Quota free again: A passes and B is the duplicate
  for (int number = 6; number < 10; number++) begin
    send(0, make_rtag_frame(QuotaStream, 256, number, 0, 8'(number)));
    send(1, make_rtag_frame(QuotaStream, 256, number, 0, 8'(number)));
  end

  // A bad FCS on A, so B's copy passes
  begin
    mts_frame_spec spec = make_rtag_frame(QuotaStream, 300, 10, 0, 8'h0A);
    spec.data[40] = spec.data[40] ^ 8'h10;
    send(0, spec);
    send(1, make_rtag_frame(QuotaStream, 300, 10, 0, 8'h0A));
  end
  drain();
  stream_check(9);
  if (scoreboard.out_sfd[egress].size() != 11)
    $error(
        "%0d copies of the stream left port %0d, expected 11",
        scoreboard.out_sfd[egress].size(),
        egress
    );
  check_cells_full();
endtask

// Finding 11: one stream for each pair of ports, carried at line rate, so that the two copies
// of every sequence number end within about two core cycles of each other on every port. Each
// pair starts its frames on an edge of its upper port's receive clock, so the lower port's copy
// ends first by the phase step of the testbench clocks plus their drift. The two copies of a
// number are the same bytes, and exactly one of them must pass. Which one is admitted first is
// free, because the time from the end of a frame to its admission may differ by port, so
// DROP_FRER is checked as the sum over each pair. The numbers skip now and then, and one path or
// the other is sometimes silent. The last stream (13, or 11 in the payload variant) uses the match
// algorithm.
localparam int BurstRounds = 30;
localparam realtime BurstGapMax = 1.876ns * 3;
localparam int BurstPairs = NumPorts / 2;

// Sides that have finished each round, and the end of each side's last copy
int burst_finished[BurstPairs];
realtime burst_end[BurstPairs][2];
event burst_step;

task automatic burst_send(int port, mts_frame frame);
  if (VARIANT == 0) gmii_driver[port].send(frame);
  else begin
    xgmii_driver[port].send(frame);
    void'(scoreboard.predict(frame));
  end
endtask

// Rising edge of one receive clock. The wait names the whole clock vector, not the bit, because
// the coverage simulator keeps a task's locals in one static copy once an event control or a
// fork of the task uses them, and the pairs run this at once.
task automatic burst_rx_edge(int port);
  logic was_high = rx_clk[port];
  forever begin
    @(rx_clk);
    if (rx_clk[port] && !was_high) break;
    was_high = rx_clk[port];
  end
endtask

// Each side of a pair sends from a process of its own and meets the other side after every
// round, for the same reason with no fork and no local in a wait
task automatic burst_side(int stream, int side, bit [47:0] destination);
  int pair = stream - 10;
  for (int round = 0; round < BurstRounds; round++) begin
    int length = 64 + (round * 37 + stream * 11) % 160;
    int number = round + round / 6;
    bit lower_sends = round % 13 != 4;
    bit upper_sends = round % 11 != 8;
    mts_frame copy = new();
    copy.data = make_rtag_frame(destination, length, number, 0, 8'(stream)).data;

    // The XGMII driver holds a start until 12 idle bytes have passed since its last terminate,
    // so in the payload variant both sides wait two words more, and a side that was silent in the
    // last round does not start a word ahead of the other.
    repeat (VARIANT == 0 ? 1 : 3) burst_rx_edge(2 * pair + 1);
    if (side == 0 ? lower_sends : upper_sends) begin
      burst_send(2 * pair + side, copy);
      burst_end[pair][side] = copy.end_time;
    end
    burst_finished[pair]++;
    ->burst_step;
    while (burst_finished[pair] < 2 * (round + 1)) @(burst_step);
    if (side == 0 && lower_sends && upper_sends &&
        (burst_end[pair][1] <= burst_end[pair][0] ||
         burst_end[pair][1] - burst_end[pair][0] > BurstGapMax))
      $error(
          "stream %0d round %0d: copies ended %0.3f ns apart, outside 0 to %0.3f ns",
          stream,
          round,
          (burst_end[pair][1] - burst_end[pair][0]) / 1ns,
          BurstGapMax / 1ns
      );
  end
endtask

// Every counter against the model, with DROP_FRER summed over the two ports of each pair
task automatic check_counters_by_pair();
  for (int port = 0; port < NumPorts; port++) begin
    logic [31:0] value;
    for (int reason = 0; reason < NumDropReasons; reason++) begin
      logic [31:0] other;
      longint expected;
      if (reason == 0) begin
        apb_driver.read(switch_config.counter_register(port, CounterTxFrames), value);
        if (value != 32'(mts_counter(port, CountTxFrames)))
          $error(
              "port %0d TX_FRAMES %0d, model %0d", port, value, mts_counter(port, CountTxFrames)
          );
        continue;
      end
      apb_driver.read(switch_config.counter_register(port, CounterTxFrames + 16'(4 * reason)),
                      value);
      expected = mts_counter(port, CountDropBase + reason);
      if (reason == DropFrer) begin
        if (port[0]) continue;
        apb_driver.read(switch_config.counter_register(port + 1, CounterTxFrames + 16'(4 * reason)),
                        other);
        value += other;
        expected += mts_counter(port + 1, CountDropBase + reason);
      end
      if (value != 32'(expected))
        $error(
            "port %0d%0s drop reason %0d: %0d, model %0d",
            port,
            reason == DropFrer ? $sformatf(
                " and %0d", port + 1
            ) : "",
            reason,
            value,
            expected
        );
    end
    apb_driver.read(switch_config.counter_register(port, CounterRxFrames), value);
    if (value != 32'(mts_counter(port, CountRxFrames)))
      $error("port %0d RX_FRAMES %0d, model %0d", port, value, mts_counter(port, CountRxFrames));
    apb_driver.read(switch_config.counter_register(port, CounterRxBytesLow), value);
    if (value != 32'(mts_counter(port, CountRxBytes)))
      $error("port %0d RX_BYTES_LO %0d, model %0d", port, value, mts_counter(port, CountRxBytes));
  end
  switch_config.check_queue_drops();
endtask

task automatic test_frer_burst();
  int status;
  int last = 10 + BurstPairs - 1;
  learn_stations();
  foreach (burst_finished[pair]) burst_finished[pair] = 0;
  for (int stream = 10; stream <= last; stream++) begin
    int egress = (2 * (stream - 10) + 2) % NumPorts;
    switch_config.stream_config(stream, 0, 1, stream == last, 8, 0, 1 << egress);
    switch_config.stream_reset(stream);
    switch_config.fdb_insert(48'h0A00_0000_1000 | 48'(stream), 0, 1 << egress, 1, stream);
  end
  for (int stream = 10; stream <= last; stream++) begin
    for (int side = 0; side < 2; side++) begin
      automatic int index = stream;
      automatic int which = side;
      fork
        burst_side(index, which, 48'h0A00_0000_1000 | 48'(index));
      join_none
    end
  end
  wait fork;
  drain();
  for (int stream = 10; stream <= last; stream++) stream_check(stream);
  check_cells_full();

  // The run ends here, because the common end would compare DROP_FRER port by port
  check_counters_by_pair();
  mts_pcap_close_all();
  status = check_pcaps();
  if (status != 0) $error("tshark check of the pcap files failed");
  $display("%0s: %0d frames matched, %0d scoreboard errors", test_name, scoreboard.matched,
           scoreboard.errors);
  if (scoreboard.errors == 0 && status == 0) $display("TEST PASSED");
  else $error("%0s failed", test_name);
  $finish;
endtask

// Words of one table written while logging, each at its lowest macro, in the order written
task automatic logged_table_words(string name, output int probe[$], output int address[$]);
  int slice[string];
  longint first_at[string];
  bit seen[string];
  longint order[$];
  string keys[$];
  foreach (mts_tb_probe_pkg::writes[i]) begin
    mts_tb_probe_pkg::access_t write = mts_tb_probe_pkg::writes[i];
    string key = $sformatf("%0d %0d", write.at, write.address);
    if (!mts_tb_probe_pkg::path_has(write.probe, name)) continue;
    if (!slice.exists(key)) begin
      keys.push_back(key);
      slice[key] = write.probe;
    end else if (write.probe < slice[key]) slice[key] = write.probe;
  end
  foreach (keys[i]) begin
    longint at;
    int word;
    string word_key;
    void'($sscanf(keys[i], "%d %d", at, word));
    word_key = $sformatf("%0d %0d", slice[keys[i]], word);
    if (seen.exists(word_key)) continue;
    seen[word_key] = 1;
    probe.push_back(slice[keys[i]]);
    address.push_back(word);
  end
endtask

// Reads of flipped words in the macros of one table
function automatic int table_reads(string name);
  int reads = 0;
  foreach (mts_tb_probe_pkg::flipped_reads[probe])
  if (mts_tb_probe_pkg::path_has(probe, name)) reads += mts_tb_probe_pkg::flipped_reads[probe];
  return reads;
endfunction

// Wait for the next read of one word at its macro pins
task automatic wait_read(int probe, int address, longint limit_cycles, output bit seen);
  bit hit = 0;
  mts_tb_probe_pkg::watch_probe   = probe;
  mts_tb_probe_pkg::watch_address = address;
  fork
    begin
      fork
        begin
          @(mts_tb_probe_pkg::watch_hit);
          hit = 1;
        end
        repeat (limit_cycles) @(posedge clk);
      join_any
      disable fork;
    end
  join
  mts_tb_probe_pkg::watch_probe = -1;
  seen = hit;
endtask

function automatic int word_reads(int probe);
  return mts_tb_probe_pkg::flipped_reads.exists(probe) ? mts_tb_probe_pkg::flipped_reads[probe] : 0;
endfunction

function automatic bit still_flipped(int probe, int address);
  return mts_tb_probe_pkg::flipped.exists(probe) &&
      mts_tb_probe_pkg::flipped[probe].exists(address);
endfunction

// Writes of one word in the log, to tell whether a scrub correction landed before the new write
function automatic int logged_writes(int probe, int address);
  int count = 0;
  foreach (mts_tb_probe_pkg::writes[i])
  if (mts_tb_probe_pkg::writes[i].probe == probe && mts_tb_probe_pkg::writes[i].address == address)
    count++;
  return count;
endfunction

// The scrubber reads a word once a pass, and a quiet table's pass has a fixed length. A write is
// aimed at a cycle around the next scrub read of a flipped word, from a few cycles before it to
// a few after, by its distance from the last read.
localparam int ScrubFirstOffset = -6;

task automatic scrub_period(int probe, int address, output longint period);
  bit seen;
  longint first;
  wait_read(probe, address, ScrubWait, seen);
  first = cycles;
  wait_read(probe, address, ScrubWait, seen);
  period = cycles - first;
  if (!seen) $fatal(1, "scrub read of probe %0d word %0d not seen", probe, address);
endtask

// Flip the word just after a scrub read and return the cycle of the next one
task automatic flip_after_read(int probe, int address, int bit_index, output longint next_read);
  bit seen;
  longint period;
  scrub_period(probe, address, period);
  next_read = cycles + period;
  probe_flip(probe, address, bit_index);
endtask

task automatic wait_cycle(longint target);
  while (cycles < target) @(posedge clk);
endtask

// Finding 8: a scrub read, a newer write, and the correction cancelled. A word of each table is
// flipped, the test waits for the scrubber to read it at the macro pins, and then writes the word
// anew after a delay swept over the cycles in which the correction is pending. The new entry must
// read back, and every flip must count once for every read of it.
localparam int ScrubOffsets = 10;
localparam longint ScrubWait = 3 * 4096;
localparam string ScrubFdbRam = "u_lookup.gen_way";
localparam string ScrubStreamRam = "u_frer.gen_lane";
localparam string ScrubGclRam = "u_gates.u_store.gen_copy[0]";
localparam bit [47:0] ScrubKey = 48'h0A00_0000_2222;
localparam int FdbRead = 3;

task automatic scrub_fdb_races(output int cancelled);
  int probe[$];
  int address[$];
  logic [31:0] status;
  logic [31:0] value;
  mts_tb_probe_pkg::writes.delete();
  mts_tb_probe_pkg::logging = 1;
  switch_config.fdb_insert(ScrubKey, 0, 8'h02);
  mts_tb_probe_pkg::logging = 0;
  logged_table_words(ScrubFdbRam, probe, address);
  if (probe.size() == 0) $fatal(1, "the FDB insert wrote no word that the probes saw");
  cancelled = 0;
  for (int offset = 0; offset < ScrubOffsets; offset++) begin
    int mask = 8'h04 << (offset % (NumPorts - 2));
    int waited = 0;
    int reads_before = word_reads(probe[0]);
    longint next_read;
    apb_driver.write(RegFdbKeyLow, ScrubKey[31:0]);
    apb_driver.write(RegFdbKeyHigh, {16'(0), ScrubKey[47:32]});
    apb_driver.write(RegFdbData, mask);
    mts_tb_probe_pkg::writes.delete();
    mts_tb_probe_pkg::logging = 1;
    flip_after_read(probe[0], address[0], offset % 8, next_read);
    wait_cycle(next_read + ScrubFirstOffset + offset - 2);
    apb_driver.write(RegFdbCommand, FdbInsert);
    do begin
      apb_driver.read(RegFdbStatus, status);
      if (++waited > 100) $fatal(1, "FDB insert still busy after %0d reads", waited);
    end while (status[FdbBusy]);
    void'(mts_fdb_insert(longint'(ScrubKey), 0, mask, 0, 0));
    repeat (100) @(posedge clk);
    mts_tb_probe_pkg::logging = 0;
    if (word_reads(probe[0]) != reads_before && logged_writes(probe[0], address[0]) == 1)
      cancelled++;

    // The entry read back after the correction would have landed
    repeat (100) @(posedge clk);
    apb_driver.write(RegFdbCommand, FdbRead);
    do apb_driver.read(RegFdbStatus, status); while (status[FdbBusy]);
    apb_driver.read(RegFdbData, value);
    if (status[FdbNotFound] || value[7:0] != 8'(mask))
      $error(
          "FDB write %0d cycles after the scrub read: entry reads mask %02x, written %02x",
          offset,
          value[7:0],
          mask
      );
    if (still_flipped(probe[0], address[0]))
      $error(
          "FDB word still holds its flip after the write %0d cycles after the scrub read", offset
      );
  end
  send(0, make_frame(ScrubKey, 100, 0, 0, 8'h22));
endtask

task automatic scrub_gcl_races(output int cancelled, output int read_flips);
  int probe[$];
  int address[$];
  int gates[$];
  longint intervals[$];
  for (int entry = 0; entry < 8; entry++) begin
    gates.push_back(8'h11 * (entry + 1));
    intervals.push_back(1000 + 64 * entry);
  end
  mts_tb_probe_pkg::writes.delete();
  mts_tb_probe_pkg::logging = 1;
  apb_driver.write(switch_config.gcl_register(2, GclAdminIndex), 0);
  foreach (gates[entry]) begin
    apb_driver.write(switch_config.gcl_register(2, GclAdminGates), gates[entry]);
    apb_driver.write(switch_config.gcl_register(2, GclAdminInterval), intervals[entry][31:0]);
  end
  repeat (10) @(posedge clk);
  mts_tb_probe_pkg::logging = 0;
  logged_table_words(ScrubGclRam, probe, address);
  if (probe.size() != gates.size())
    $fatal(1, "%0d admin entries written, %0d words seen at the pins", gates.size(), probe.size());
  cancelled  = 0;
  read_flips = 0;
  for (int offset = 0; offset < ScrubOffsets; offset++) begin
    int entry = offset % gates.size();
    longint next_read;
    int reads_before;
    gates[entry] = gates[entry] ^ 8'hA5;
    intervals[entry] = intervals[entry] + 8;
    apb_driver.write(switch_config.gcl_register(2, GclAdminIndex), entry);
    apb_driver.write(switch_config.gcl_register(2, GclAdminGates), gates[entry]);
    reads_before = word_reads(probe[entry]);
    mts_tb_probe_pkg::writes.delete();
    mts_tb_probe_pkg::logging = 1;
    flip_after_read(probe[entry], address[entry], offset % 8, next_read);
    wait_cycle(next_read + ScrubFirstOffset + offset - 2);
    apb_driver.write(switch_config.gcl_register(2, GclAdminInterval), intervals[entry][31:0]);
    repeat (100) @(posedge clk);
    mts_tb_probe_pkg::logging = 0;
    if (word_reads(probe[entry]) != reads_before) begin
      read_flips++;
      if (logged_writes(probe[entry], address[entry]) == 1) cancelled++;
    end
    if (still_flipped(probe[entry], address[entry]))
      $error(
          "admin entry %0d still holds its flip after the write %0d cycles after the scrub read",
          entry,
          offset
      );
  end
  gcl_check_admin(2, gates, intervals, "after writes racing scrub corrections");
endtask

// Frames of one generating stream from four ports, spread a quarter frame apart so that their
// order is known, while lane 0 of the stream's entry is flipped again and again. The stream
// lanes are held in flops, not macros, so no pins show their reads. Each flip is made only once
// the last one has been counted and its correction has had time to land, and always in the same
// bit, so a flip that was never written back is undone rather than doubled. A stale correction
// would hand a sequence number out twice.
localparam int ScrubStream = 20;
localparam int StreamSite = 6;

task automatic stream_corrected(output logic [31:0] value);
  apb_driver.read(RegEccCorrected + RegEccStride * 16'(StreamSite), value);
endtask

task automatic scrub_stream_races(output int flips, output int seen_flips,
                                  output logic [31:0] start_count);
  bit done;
  bit found;
  logic [31:0] count_before;
  logic [31:0] count_after;
  logic [31:0] status;
  flips = 0;
  seen_flips = 0;
  for (int port = 0; port < 4; port++) begin
    int egress = (port + NumPorts / 2) % NumPorts;
    switch_config.fdb_insert(48'h0A00_0000_3000 | 48'(port), 0, 1 << egress, 1, ScrubStream);
  end
  switch_config.stream_config(ScrubStream, 1, 0, 0, 0, 0, 8'hFF);
  switch_config.stream_reset(ScrubStream);

  // The flip lands in this stream's entry: a READ right count_after it counts at once
  stream_corrected(count_before);
  upset_flip(StreamSite, ScrubStream, 3, found);
  if (!found) $fatal(1, "no hierarchical path to the stream table");
  apb_driver.write(RegStreamIndex, ScrubStream);
  apb_driver.write(RegStreamCommand, StreamRead);
  do apb_driver.read(RegStreamStatus, status); while (status[0]);
  stream_corrected(count_after);
  if (count_after == count_before)
    $error("a flip of stream %0d was not counted by its READ", ScrubStream);
  repeat (ScrubWait) @(posedge clk);
  stream_corrected(start_count);

  fork
    begin
      for (int port = 0; port < 4; port++) begin
        automatic int ingress = port;
        fork
          begin
            #(ingress * (VARIANT == 0 ? 170ns : 17ns));
            for (int i = 0; i < 40; i++)
            send(ingress, make_frame(
                 48'h0A00_0000_3000 | 48'(ingress), 64 + (i % 3) * 8, 0, 0, 8'(i)));
          end
        join_none
      end
      wait fork;
      done = 1;
    end
    while (!done) begin
      int polls = 0;
      stream_corrected(count_before);
      upset_flip(StreamSite, ScrubStream, 3, found);
      flips++;
      do
      stream_corrected(count_after);
      while (count_after == count_before &&
      ++polls
      < 200 && !done);
      if (count_after != count_before) seen_flips++;
      repeat (300) @(posedge clk);
    end
  join
  $display("stream %0d: lane 0 flipped %0d times under traffic, %0d of them counted at once",
           ScrubStream, flips, seen_flips);
endtask

task automatic test_scrub_writes();
  logic [31:0] start_fdb;
  logic [31:0] start_stream;
  logic [31:0] start_gcl;
  logic [31:0] value;
  int flips;
  int seen_flips;
  int fdb_cancelled;
  int gcl_cancelled;
  int gcl_read_flips;
  learn_stations();
  apb_driver.read(RegEccCorrected + RegEccStride * 16'd5, start_fdb);
  apb_driver.read(RegTmrGcl, start_gcl);
  mts_tb_probe_pkg::tracking = 1;
  scrub_fdb_races(fdb_cancelled);
  scrub_gcl_races(gcl_cancelled, gcl_read_flips);
  $display("scrub corrections cancelled by a newer write: FDB %0d of %0d, gate list %0d of %0d",
           fdb_cancelled, ScrubOffsets, gcl_cancelled, ScrubOffsets);
  if (fdb_cancelled == 0 || gcl_cancelled == 0)
    $error("no write landed while a scrub correction was pending, so the race was not tested");
  apb_driver.read(RegEccCorrected + RegEccStride * 16'd6, start_stream);
  scrub_stream_races(flips, seen_flips, start_stream);
  drain();
  repeat (ScrubWait) @(posedge clk);
  repeat (100) @(posedge clk);

  apb_driver.read(RegEccCorrected + RegEccStride * 16'd5, value);
  $display("FDB: ECC_CORRECTED %0d, reads of flipped words %0d", value - start_fdb, table_reads(
           ScrubFdbRam));
  if (value - start_fdb != 32'(table_reads(ScrubFdbRam)))
    $error(
        "FDB ECC_CORRECTED %0d, reads of flipped words %0d",
        value - start_fdb,
        table_reads(
            ScrubFdbRam
        )
    );
  apb_driver.read(RegEccCorrected + RegEccStride * 16'd6, value);
  $display("stream table: ECC_CORRECTED %0d for %0d flips under traffic", value - start_stream,
           flips);
  if (value - start_stream < 32'(seen_flips) || value - start_stream > 32'(2 * flips))
    $error(
        "stream ECC_CORRECTED %0d, expected %0d to %0d for %0d flips",
        value - start_stream,
        seen_flips,
        2 * flips,
        flips
    );
  apb_driver.read(RegTmrGcl, value);
  $display("TMR_GCL %0d for %0d flips read before their new write", value - start_gcl,
           gcl_read_flips);
  if (value - start_gcl != 32'(gcl_read_flips))
    $error("TMR_GCL %0d, flips read before their new write %0d", value - start_gcl, gcl_read_flips);
  for (int ram = 0; ram <= 6; ram++) begin
    apb_driver.read(RegEccUncorrected + RegEccStride * 16'(ram), value);
    if (value != 0) $error("RAM %0d: ECC_UNCORRECTED %0d after single-bit flips", ram, value);
  end
  stream_check(ScrubStream);
  check_cells_full();
endtask

// A CMD.FLUSH written while a flush runs starts no second flush, also when its access cycle is
// the last one in which FLUSH_BUSY reads 1. The write is timed from the rebuild address, so that
// its access cycle falls in the closing cycle of the running flush.
task automatic test_flush_at_clear();
  logic [31:0] value;
  logic [31:0] flushes_before;
  int polls = 0;
  apb_driver.read(RegFlushCount, flushes_before);
  apb_driver.write(RegCommand, 32'(1) << CommandFlush);
  @(posedge clk iff (mts_tb_flush_pkg::rebuilding && mts_tb_flush_pkg::rebuild_address == 1021));
  apb_driver.write(RegCommand, 32'(1) << CommandFlush);
  @(posedge clk);
  if (mts_tb_flush_pkg::command_writes != 2)
    $error("%0d CMD.FLUSH writes seen, expected 2", mts_tb_flush_pkg::command_writes);
  if (!mts_tb_flush_pkg::command_write_busy)
    $error("second CMD.FLUSH write did not meet the running flush");
  do begin
    repeat (100) @(posedge clk);
    apb_driver.read(RegStatus, value);
  end while (value[StatusFlushBusy] &&
  ++polls
  < 100);
  if (value[StatusFlushBusy]) $error("FLUSH_BUSY still set after %0d polls", polls);
  repeat (3000) @(posedge clk);
  apb_driver.read(RegFlushCount, value);
  if (value != flushes_before + 1)
    $error(
        "FLUSH_COUNT %0d after a CMD.FLUSH written during a flush, expected %0d",
        value,
        flushes_before + 1
    );
  check_cells_full();
endtask

// An SFD with nothing after it is a runt of no bytes, between good frames
task automatic test_empty_frame();
  learn_stations();
  for (int i = 0; i < 4; i++) begin
    mts_frame_spec spec = make_frame(station(2), 64, 0, 0, 8'(i));
    spec.data.delete();
    send(0, spec);
    send(0, make_frame(station(2), 100, 0, 0, 8'(100 + i)));
  end
  drain();
  check_cells_full();
endtask

task automatic run_review_test(string name, output bit found);
  found = 1;
  case (name)
    "gate_open_run": test_gate_open_run();
    "gate_late_priority": test_gate_late_priority();
    "gate_fit_edge": test_gate_fit_edge();
    "full_queues_release": test_full_queues_release();
    "flush": test_flush();
    "flush_at_clear": test_flush_at_clear();
    "reset_core_ptp": test_reset_core_ptp();
    "reset_rx_ptp": test_reset_ptp("rx");
    "reset_tx_ptp": test_reset_ptp("tx");
    "rtag_sizes": test_rtag_sizes();
    "ptp_time_step": test_ptp_time_step();
    "gcl_time_step": test_gcl_time_step();
    "gcl_pending_writes": test_gcl_pending_writes();
    "gcl_rearm": test_gcl_rearm();
    "gcl_past_base": test_gcl_past_base();
    "payload_smoke": test_payload_smoke();
    "frer_quota": test_frer_quota();
    "frer_burst": test_frer_burst();
    "scrub_writes": test_scrub_writes();
    "empty_frame": test_empty_frame();
    default: found = 0;
  endcase
endtask
