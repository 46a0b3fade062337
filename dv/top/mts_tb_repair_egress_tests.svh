// Top-level tests of gate changes, flushes and transmit resets timed to the cycle, selected by
// +test=NAME

import "DPI-C" function void mts_gate_extension(
  int port,
  longint extension
);

localparam logic [15:0] GclOperStartLowOffset = 16'h30;
localparam logic [15:0] GclOperStartHighOffset = 16'h34;
localparam logic [15:0] PtpSnapNsLowOffset = 16'h0134;
localparam logic [15:0] PtpSnapFractionOffset = 16'h0138;
localparam int PtpCommandLatency = 4;
localparam longint unsigned IncrementUnits = 64'h1_E041_8937;
localparam int EventToSfd = VARIANT == 0 ? 23 : 16;
localparam int StampReturnMax = 10;
localparam realtime LaneSeven = VARIANT == 0 ? 0ns : 7 * 0.8ns;
localparam realtime PreambleTime = VARIANT == 0 ? 7 * 8ns : 0ns;
localparam realtime EgressLatencyMax = VARIANT == 0 ? 512ns : 256ns;

// First access cycle of every APB write, as the value of cycles during that cycle. A write that
// completes in that cycle returns at the same edge as this process runs, so the tasks below
// read it 1 ps later.
longint write_access_cycle = -1;
realtime write_access_end;
bit apb_in_access;

always @(posedge clk) begin
  bit access;
  access = apb.psel === 1'b1 && apb.penable === 1'b1;
  if (access && !apb_in_access && apb.pwrite === 1'b1) begin
    write_access_cycle = cycles;
    write_access_end   = $realtime;
  end
  apb_in_access = access;
end

// A write whose first access cycle is a given cycle. The driver's lead from the call to that
// cycle is measured once on a harmless write.
longint write_lead = -1;

task automatic logged_write(logic [15:0] address, logic [31:0] data);
  apb_driver.write(address, data);
  #(1ps);
endtask

task automatic exact_write(logic [15:0] address, logic [31:0] data, longint target);
  if (write_lead < 0) begin
    longint called;
    @(posedge clk);
    called = cycles;
    logged_write(switch_config.gcl_register(0, GclAdminIndex), 0);
    write_lead = write_access_cycle - called;

  end
  if (target - write_lead <= cycles) $fatal(1, "write to %04x for cycle %0d called too late", address, target);
  while (cycles < target - write_lead - 1) @(posedge clk);
  @(posedge clk);
  logged_write(address, data);
  if (write_access_cycle != target)
    $fatal(1, "write to %04x: access cycle %0d, wanted %0d", address, write_access_cycle, target);
endtask

// PTP time by cycle, from a SET and the reset increment, in units of 2^-32 ns
longint set_ns;
longint set_cycle = -1;

function automatic longint unsigned ptp_units(longint cycle);
  return (longint'(set_ns) << 32) + longint'(cycle - set_cycle) * IncrementUnits;
endfunction

function automatic longint ptp_ns_of(longint cycle);
  return longint'(ptp_units(cycle) >> 32);
endfunction

function automatic longint first_cycle_at(longint time_ns);
  longint unsigned target = longint'(time_ns) << 32;
  return set_cycle + longint'((target - ptp_units(set_cycle) + IncrementUnits - 1) / IncrementUnits);
endfunction

// SET shows from the cycle after the one it acts on. A plain snapshot then checks the count.
task automatic ptp_set_exact(longint time_ns);
  logic [31:0] low;
  logic [31:0] fraction;
  longint snap_cycle;
  longint unsigned expected;
  apb_driver.write(RegPtpSetNsHigh, time_ns[63:32]);
  apb_driver.write(RegPtpSetNsLow, time_ns[31:0]);
  apb_driver.write(RegPtpSetFraction, 0);
  logged_write(RegPtpCommand, 1 << PtpSet);
  set_ns = time_ns;
  set_cycle = write_access_cycle + PtpCommandLatency + 1;
  scoreboard.ptp_offset = time_ns - longint'((write_access_end + PtpCommandLatency * CorePeriod) / 1ns);

  logged_write(RegPtpCommand, 1 << PtpSnapshot);
  snap_cycle = write_access_cycle + PtpCommandLatency;
  apb_driver.read(PtpSnapNsLowOffset, low);
  apb_driver.read(PtpSnapFractionOffset, fraction);
  expected = ptp_units(snap_cycle);
  if (low != expected[63:32] || fraction != expected[31:0])
    $error("snapshot %0d.%08x ns at cycle %0d, the time base gives %0d.%08x", low, fraction,
           snap_cycle, expected[63:32], expected[31:0]);
endtask

// Admin list, parameters and ConfigChange, with the change time checked against T0 of the write
task automatic gate_arm(int port, int gates[$], longint intervals[$], longint base, longint cycle,
                        longint extension, output longint change);
  logic [31:0] low;
  logic [31:0] high;
  longint earliest;
  longint expected = base;
  mts_gate_admin(port, base, cycle, gates.size());
  mts_gate_extension(port, extension);
  apb_driver.write(switch_config.gcl_register(port, GclAdminIndex), 0);
  foreach (gates[i]) begin
    apb_driver.write(switch_config.gcl_register(port, GclAdminGates), gates[i]);
    apb_driver.write(switch_config.gcl_register(port, GclAdminInterval), intervals[i][31:0]);
    mts_gate_entry(port, i, gates[i], intervals[i]);
  end
  apb_driver.write(switch_config.gcl_register(port, GclAdminBaseLow), base[31:0]);
  apb_driver.write(switch_config.gcl_register(port, GclAdminBaseHigh), base[63:32]);
  apb_driver.write(switch_config.gcl_register(port, GclAdminCycle), cycle[31:0]);
  apb_driver.write(switch_config.gcl_register(port, GclAdminExtension), extension[31:0]);
  apb_driver.write(switch_config.gcl_register(port, GclAdminLength), gates.size());
  apb_driver.write(switch_config.gcl_register(port, GclControl), 1);
  logged_write(switch_config.gcl_register(port, GclCommand), 1 << GclConfigChange);
  earliest = ptp_ns_of(write_access_cycle) + ChangeMargin;
  while (expected < earliest) expected += cycle;
  gcl_read(port, GclChangeTimeLow, low);
  gcl_read(port, GclChangeTimeHigh, high);
  change = longint'({high, low});
  if (change != expected)
    $error("port %0d: CHANGE_TIME %0d for base %0d, expected %0d", port, change, base, expected);
endtask

task automatic oper_start(int port, output longint start);
  logic [31:0] low;
  logic [31:0] high;
  gcl_read(port, GclOperStartLowOffset, low);
  gcl_read(port, GclOperStartHighOffset, high);
  start = longint'({high, low});
endtask

function automatic logic [7:0] model_gates(int port, longint time_ns);
  logic [7:0] gates;
  for (int traffic_class = 0; traffic_class < 8; traffic_class++)
    gates[traffic_class] = mts_gate_open(port, traffic_class, time_ns) != 0;
  return gates;
endfunction

// gate_state of every cycle in a range against the model at the time GATE_LATENCY cycles earlier
task automatic gate_trace_check(int port, longint first, longint last, string step);
  int wrong = 0;
  while (cycles < first) @(posedge clk);
  while (cycles <= last) begin
    logic [7:0] expected;
    @(posedge clk);
    expected = model_gates(port, ptp_ns_of(cycles - GateLatencyCycles));
    if (gate_state[port] !== expected) begin
      if (wrong < 4)
        $error("%0s: port %0d gate_state %02x at PTP %0d, expected %02x (list at PTP %0d)", step,
               port, gate_state[port], ptp_ns_of(cycles), expected,
               ptp_ns_of(cycles - GateLatencyCycles));
      wrong++;
    end
  end
  if (wrong > 0) $error("%0s: port %0d gate_state wrong in %0d cycles", step, port, wrong);
endtask

// An oper list whose first entry outlasts the cycle time, and a change that extends its last
// cycle to 1,735 ns. The extended cycle runs entry 1 from 884 ns until the change time.
task automatic gate_extended_cycle();
  int port = 2;
  int gates_old[$] = '{8'h8A, 8'h7C};
  longint intervals_old[$] = '{884, 290};
  int gates_new[$] = '{8'h35};
  longint intervals_new[$] = '{5_000};
  longint first_change;
  longint start;
  longint change;
  gate_arm(port, gates_old, intervals_old, ptp_ns_of(cycles) + 10_000, 562, 1_542, first_change);
  mts_gate_activate(port, first_change);
  while (ptp_ns_of(cycles) < first_change + 1_000) #(1us);

  start = first_change + ((ptp_ns_of(cycles) + 10_000 - first_change) / 562 + 1) * 562;
  gate_arm(port, gates_new, intervals_new, start + 1_735, 5_000, 0, change);
  mts_gate_activate(port, change);
  if (model_gates(port, start - 1) != 8'h8A || model_gates(port, start + 883) != 8'h8A ||
      model_gates(port, start + 884) != 8'h7C || model_gates(port, change - 1) != 8'h7C ||
      model_gates(port, change) != 8'h35)
    $error("gate model: %02x %02x %02x %02x %02x around the extended cycle at %0d", model_gates(
           port, start - 1), model_gates(port, start + 883), model_gates(port, start + 884),
           model_gates(port, change - 1), model_gates(port, change), start);
  gate_trace_check(port, first_cycle_at(start - 1_200) + GateLatencyCycles,
                   first_cycle_at(change + 1_000) + GateLatencyCycles, "extended cycle");
  gcl_wait_swap(port, 100_000);
endtask

// An extended last old cycle against the fit rule. Classes 0 to 2 are open in entry 0, which the
// cycle time cuts, and closed in entry 1, which only the extended cycle S runs. Frames end their
// ingress before S, in S before its cycle end and after it, each too long for the rest of entry 0,
// so the scoreboard's gate check fails any of them that starts before CT.
task automatic gate_extended_fit();
  int port = 3;
  int gates_old[$] = '{8'h07, 8'h00};
  int gates_new[$] = '{8'h07};
  longint intervals_new[$] = '{10_000};
  longint cycle = VARIANT == 0 ? 600 : 400;
  longint intervals_old[$] = VARIANT == 0 ? '{1_000, 200} : '{500, 100};
  longint extension = intervals_old[0];
  longint ingress_end[3] = VARIANT == 0 ? '{-550, 200, 700} : '{-350, 100, 430};
  int length = VARIANT == 0 ? 200 : 800;
  int sent = scoreboard.out_sfd[port].size();
  longint first_change;
  longint start;
  longint change;
  gate_arm(port, gates_old, intervals_old, ptp_ns_of(cycles) + 10_000, cycle, extension,
           first_change);
  mts_gate_activate(port, first_change);
  while (ptp_ns_of(cycles) < first_change + 1_000) #(1us);

  start = first_change + ((ptp_ns_of(cycles) + 10_000 - first_change) / cycle + 1) * cycle;
  gate_arm(port, gates_new, intervals_new, start + intervals_old[0] + intervals_old[1], 10_000, 0,
           change);
  mts_gate_activate(port, change);
  if (model_gates(port, start - 1) != 8'h07 || model_gates(port, start + cycle) != 8'h07 ||
      model_gates(port, start + intervals_old[0]) != 8'h00 || model_gates(port, change) != 8'h07)
    $error("gate model: %02x %02x %02x %02x around the extended cycle at %0d",
           model_gates(port, start - 1), model_gates(port, start + cycle),
           model_gates(port, start + intervals_old[0]), model_gates(port, change), start);

  for (int k = 0; k < 3; k++) begin
    automatic int index = k;
    fork
      begin
        wait_until_ptp(start + ingress_end[index] - longint'((length + 8) * ByteTime / 1ns));
        send(index, make_frame(station(port), length, index, 1, 8'(8'hE0 + index)));
      end
    join_none
  end
  wait fork;
  for (int polls = 0; scoreboard.outstanding() && polls < 200; polls++) #(100ns);
  gcl_wait_swap(port, 100_000);

  if (scoreboard.out_sfd[port].size() != sent + 3)
    $error("extended cycle fit: %0d copies left port %0d, expected 3",
           scoreboard.out_sfd[port].size() - sent, port);
  for (int i = sent; i < scoreboard.out_sfd[port].size(); i++)
    $display("extended cycle fit: copy %0d starts %0d ns after S, entry 0 ends at %0d, CT at %0d",
             i - sent, longint'((scoreboard.out_sfd[port][i] - 7 * ByteTime) / 1ns) +
             scoreboard.ptp_offset - start, intervals_old[0], change - start);
endtask

// CONFIG_CANCEL with its access cycle one before, at and one after the first cycle at CT
task automatic gate_cancel_at_swap(int port, int delta, inout logic [7:0] running);
  logic [7:0] next = running == 8'h11 ? 8'h22 : 8'h11;
  int gates[$] = '{next};
  longint intervals[$] = '{10_000};
  logic [31:0] status;
  longint started;
  longint start_now;
  longint change;
  longint swap_cycle;
  bit swapped = delta >= 0;
  string step = $sformatf("cancel %0d cycles from the swap", delta);
  oper_start(port, started);
  gate_arm(port, gates, intervals, ptp_ns_of(cycles) + 10_000, 10_000, 0, change);
  swap_cycle = first_cycle_at(change);
  if (swapped) mts_gate_activate(port, change);
  fork
    gate_trace_check(port, swap_cycle - 4 + GateLatencyCycles, swap_cycle + 40, step);
    exact_write(switch_config.gcl_register(port, GclCommand), 1 << GclConfigCancel,
                swap_cycle + delta);
  join
  #(2us);
  gcl_read(port, GclStatus, status);
  oper_start(port, start_now);
  if (status[GclPending]) $error("%0s: PENDING still set", step);
  if (start_now != (swapped ? change : started))
    $error("%0s: OPER_START %0d, expected %0d (change time %0d)", step, start_now,
           swapped ? change : started, change);
  if (swapped) running = next;
  while (status[GclCopyBusy]) gcl_read(port, GclStatus, status);
endtask

// Each cancel case runs on a port of its own, so that a wrong outcome of one leaves the others
// alone
task automatic test_repair_gates();
  int ports[3] = '{1, 0, 3};
  int gates[$] = '{8'h11};
  longint intervals[$] = '{10_000};
  ptp_set_exact(ptp_time() + 5_000);
  learn_stations();

  // Both cases wait out the change margin twice, so they share that time on ports of their own
  fork
    gate_extended_cycle();
    gate_extended_fit();
  join

  foreach (ports[i]) begin
    longint change;
    gate_arm(ports[i], gates, intervals, ptp_ns_of(cycles) + 10_000, 10_000, 0, change);
    mts_gate_activate(ports[i], change);
  end
  foreach (ports[i]) gcl_wait_swap(ports[i], 100_000);
  foreach (ports[i]) begin
    logic [7:0] running = 8'h11;
    gate_cancel_at_swap(ports[i], i - 1, running);
  end
endtask

// Core cycle in which a frame's last octet leaves the receive line of a port
task automatic wait_rx_end(int port, output longint last);
  if (VARIANT == 0) @(negedge gmii_rx_dv[port]);
  else begin
    bit found = 0;
    while (!found) begin
      @(posedge rx_clk[port]);
      for (int lane = 0; lane < 8; lane++)
        if (xgmii_rxc[port][lane] === 1'b1 && xgmii_rxd[port][8*lane+:8] === 8'hFD) found = 1;
    end
  end
  last = cycles;
endtask

task automatic wait_flush_done();
  logic [31:0] value;
  int polls = 0;
  do begin
    repeat (100) @(posedge clk);
    apb_driver.read(RegStatus, value);
  end while (value[StatusFlushBusy] && ++polls < 100);
  if (value[StatusFlushBusy]) $error("FLUSH_BUSY still set after %0d polls", polls);
  mts_flush_done();
endtask

task automatic read_counter(int port, int reason, output longint value);
  logic [31:0] word;
  apb_driver.read(switch_config.counter_register(port, CounterTxFrames + 16'(4 * reason)), word);
  value = word;
endtask

// A 200-byte frame from port 1 to port 3 and CMD.FLUSH some cycles after its last octet: the
// frame is lost once, at its ingress or at its egress, unless its copy leaves whole
task automatic flush_count_once(int offset);
  longint ingress_before;
  longint egress_before;
  longint ingress_after;
  longint egress_after;
  longint last;
  logic [31:0] lost_before;
  logic [31:0] lost_after;
  int matched = scoreboard.matched;
  int lost;
  read_counter(1, DropFlush, ingress_before);
  read_counter(3, DropFlush, egress_before);
  apb_driver.read(RegFlushLost, lost_before);
  fork
    send(1, make_frame(station(3), 200, 0, 0, 8'(offset)));
  join_none
  wait_rx_end(1, last);
  exact_write(RegCommand, 32'(1) << CommandFlush, last + offset);
  wait_flush_done();
  wait fork;
  #(2us);
  lost = scoreboard.matched == matched ? 1 : 0;
  read_counter(1, DropFlush, ingress_after);
  read_counter(3, DropFlush, egress_after);
  apb_driver.read(RegFlushLost, lost_after);
  if (ingress_after - ingress_before + egress_after - egress_before != lost ||
      lost_after - lost_before != lost)
    $error("flush %0d cycles after the last octet: DROP_FLUSH %0d at port 1 and %0d at port 3, FLUSH_LOST %0d, expected %0d count in all",
           offset, ingress_after - ingress_before, egress_after - egress_before,
           lost_after - lost_before, lost);
  scoreboard.retire_lost();
  tap_clear();
endtask

// Transmit FIFO entry of a sequenceId, with its PTP stamp in ns
task automatic transmit_stamp(int port, int sequence_id, output bit found, output real stamp_ns);
  logic [15:0] base = RegStampBase + 16'(port) * RegStampStride + StampTransmit;
  found = 0;
  for (int i = 0; i < 8; i++) begin
    logic [31:0] info;
    logic [31:0] high;
    logic [31:0] low;
    logic [31:0] fraction;
    logic [31:0] residence;
    apb_driver.read(base, info);
    if (!info[31]) break;
    apb_driver.read(base + 16'h04, high);
    apb_driver.read(base + 16'h08, low);
    apb_driver.read(base + 16'h0C, fraction);
    apb_driver.read(base + 16'h10, residence);
    if (info[15:0] == 16'(sequence_id)) begin
      found = 1;
      stamp_ns = real'(longint'({high, low}) - scoreboard.ptp_offset) + real'(fraction[31:16]) / 65536.0;
    end
  end
endtask

// The copy that a flush cuts leaves at once, and the next copy leaves TX_EVENT_TO_SFD after its
// commit event, which its transmit stamp shows. The cut copy had its fit check before the flush,
// so its first preamble byte is bound by EGRESS_LATENCY_MAX from the flush.
task automatic flush_cut_leaves(int offset);
  mts_frame_spec spec = make_frame(station(3), 200, 0, 0, 8'(8'h80 + offset));
  mts_frame_spec sync = make_ptp(station(3), 0, 0, 900 + offset, 0);
  int matched = scoreboard.matched;
  int sent_ptp;
  longint last;
  realtime flushed;
  real spread = PortPeriod / 1ns + 2 * CorePeriod / 1ns + 1.0;
  string step = $sformatf("flush %0d cycles after the last octet", offset);
  stamps_clear(3);
  tap_clear();
  fork
    send(1, spec);
  join_none
  wait_rx_end(1, last);
  exact_write(RegCommand, 32'(1) << CommandFlush, last + offset);
  flushed = write_access_end;
  wait_flush_done();
  wait fork;
  #(1us);
  scoreboard.retire_lost();

  sent_ptp = scoreboard.ptp_port.size();
  send(1, sync);
  #(3us);
  if (scoreboard.matched == matched + 2) begin
    $display("%0s: the copy left whole", step);
  end else if (tapped[3].size() != 1) begin
    $error("%0s: %0d aborted frames on port 3, expected the cut copy", step, tapped[3].size());
  end else begin
    realtime start = tapped[3][0].sfd_time - PreambleTime;
    if (!flush_cut_copy(spec.data, tapped[3][0].data))
      $error("%0s: aborted frame is no cut of the copy %s", step, tapped[3][0].describe());
    if (start > flushed + EgressLatencyMax)
      $error("%0s: cut copy of %0d bytes starts %0.1f ns after the flush, over EGRESS_LATENCY_MAX from its fit check",
             step, tapped[3][0].data.size(), (start - flushed) / 1ns);
  end
  begin
    bit found;
    real stamp_ns;
    int index = -1;
    transmit_stamp(3, 900 + offset, found, stamp_ns);
    for (int k = sent_ptp; k < scoreboard.ptp_port.size(); k++)
      if (scoreboard.ptp_port[k] == 3 && scoreboard.ptp_sequence_id[k] == 900 + offset) index = k;
    if (!found || index < 0)
      $error("%0s: Sync after the flush sent %0d, transmit stamp %0d", step, index >= 0, found);
    else begin
      real late = (scoreboard.ptp_out_sfd[index] + LaneSeven) / 1ns - stamp_ns;
      $display("%0s: next copy's SFD %0.1f ns after its transmit stamp", step, late);
      if (late < (EventToSfd - StampReturnMax) * PortPeriod / 1ns - spread ||
          late > EventToSfd * PortPeriod / 1ns + spread)
        $error("%0s: next copy's SFD %0.1f ns after its transmit stamp, TX_EVENT_TO_SFD is %0.1f ns",
               step, late, EventToSfd * PortPeriod / 1ns);
    end
  end
  tap_clear();
endtask

task automatic test_repair_flush();
  learn_stations();
  start_abort_tap();
  scoreboard.lossy = 1;
  for (int offset = VARIANT == 0 ? 26 : 20; offset <= (VARIANT == 0 ? 34 : 28); offset += 2)
    flush_count_once(offset);
  for (int offset = 60; offset <= 80; offset += 4) flush_cut_leaves(offset);
  scoreboard.lossy = 0;
  check_cells_full();
  finish_without_counters();
endtask

// Short frames at the minimum gap from port 0 to port 2, and the transmit reset of port 2 at a
// point of the sixth copy on the line (point 3: in the gap after it)
localparam int LinkDownFrames = 14;

task automatic wait_line_end(int port);
  if (VARIANT == 0) @(negedge gmii_tx_en[port]);
  else begin
    bit found = 0;
    while (!found) begin
      @(posedge tx_clk[port]);
      for (int lane = 0; lane < 8; lane++)
        if (xgmii_txc[port][lane] === 1'b1 && xgmii_txd[port][8*lane+:8] === 8'hFD) found = 1;
    end
  end
endtask

task automatic link_down_case(int point);
  int egress = 2;
  int delays[3] = VARIANT == 0 ? '{30, 45, 75} : '{1, 4, 8};
  longint frames_before;
  longint lost_before;
  longint frames_after;
  longint lost_after;
  longint model_frames = mts_counter(egress, CountTxFrames);
  longint model_lost = mts_counter(egress, CountDropBase + DropLinkDown);
  int matched = scoreboard.matched;
  int cuts = scoreboard.cut_frames;
  int whole;
  string step = $sformatf("transmit reset at point %0d", point);
  read_counter(egress, 0, frames_before);
  read_counter(egress, DropLinkDown, lost_before);
  if (VARIANT == 0) gmii_driver[0].ifg_bytes = 8;
  else begin
    xgmii_driver[0].ifg_bytes = 5;
    xgmii_driver[0].lane4 = 1;
  end
  fork
    for (int i = 0; i < LinkDownFrames; i++)
      send(0, make_frame(station(egress), 64 + (i * 7 + point * 5) % 17, 0, 0, 8'(16 * point + i)));
    begin
      repeat (6) wait_line_start(egress);
      if (point == 3) begin
        wait_line_end(egress);
        repeat (VARIANT == 0 ? 4 : 1) @(posedge tx_clk[egress]);
      end else repeat (delays[point]) @(posedge tx_clk[egress]);
      scoreboard.tx_reset_begin(egress);
      mts_tx_reset(egress, 1);
      tx_rst_n[egress] = 1'b0;
    end
  join
  repeat (500) @(posedge tx_clk[egress]);
  tx_rst_n[egress] <= 1'b1;
  mts_tx_reset(egress, 0);
  #(1us);
  scoreboard.link_is_down[egress] = 0;
  if (VARIANT == 0) gmii_driver[0].ifg_bytes = 12;
  else begin
    xgmii_driver[0].ifg_bytes = 12;
    xgmii_driver[0].lane4 = 0;
  end

  whole = scoreboard.matched - matched;
  read_counter(egress, 0, frames_after);
  read_counter(egress, DropLinkDown, lost_after);
  if (frames_after - frames_before != whole)
    $error("%0s: TX_FRAMES counted %0d, %0d copies left whole on the line", step,
           frames_after - frames_before, whole);
  if (frames_after - frames_before + lost_after - lost_before != LinkDownFrames)
    $error("%0s: TX_FRAMES %0d and DROP_LINK_DOWN %0d for %0d copies", step,
           frames_after - frames_before, lost_after - lost_before, LinkDownFrames);
  if (frames_after - frames_before != mts_counter(egress, CountTxFrames) - model_frames ||
      lost_after - lost_before != mts_counter(egress, CountDropBase + DropLinkDown) - model_lost)
    $error("%0s: TX_FRAMES %0d DROP_LINK_DOWN %0d, model %0d and %0d", step,
           frames_after - frames_before, lost_after - lost_before,
           mts_counter(egress, CountTxFrames) - model_frames,
           mts_counter(egress, CountDropBase + DropLinkDown) - model_lost);
  if (scoreboard.cut_frames - cuts != (point == 3 ? 0 : 1))
    $error("%0s: %0d frames cut on the line", step, scoreboard.cut_frames - cuts);
endtask

task automatic test_repair_link_down();
  learn_stations();
  for (int point = 0; point < 4; point++) link_down_case(point);
  drain();
  check_cells_full();
endtask

// Copies a port has sent whole or lost, from TX_FRAMES, DROP_FLUSH and DROP_LINK_DOWN
task automatic read_copy_counts(output longint drops[MaxPorts], output longint copies[MaxPorts]);
  for (int port = 0; port < NumPorts; port++) begin
    longint sent;
    longint link_down;
    read_counter(port, DropFlush, drops[port]);
    read_counter(port, 0, sent);
    read_counter(port, DropLinkDown, link_down);
    copies[port] = drops[port] + sent + link_down;
  end
endtask

// A broadcast from port 0 while port 1's transmit domain is in reset, and CMD.FLUSH some cycles
// after its last octet. Port 1 discards its copy two cycles after the enqueue, ahead of the
// enqueues of the other copies. A flush before the first enqueue drops the frame at port 0 alone.
// Otherwise all seven copies are enqueued and each counts once at its egress port, whether it
// leaves whole, is cut, is discarded or is cleared from its queue. FLUSH_LOST adds the DROP_FLUSH
// counts.
task automatic flush_stopped_broadcast(int offset);
  longint drops_before[MaxPorts];
  longint drops_after[MaxPorts];
  longint copies_before[MaxPorts];
  longint copies_after[MaxPorts];
  longint last;
  longint ingress;
  longint sum = 0;
  longint egress_sum = 0;
  logic [31:0] lost_before;
  logic [31:0] lost_after;
  string step = $sformatf("broadcast, flush %0d cycles after the last octet", offset);
  read_copy_counts(drops_before, copies_before);
  apb_driver.read(RegFlushLost, lost_before);
  fork
    send(0, make_frame(48'hFFFF_FFFF_FFFF, 64, 0, 0, 8'(8'h40 + offset)));
  join_none
  wait_rx_end(0, last);
  exact_write(RegCommand, 32'(1) << CommandFlush, last + offset);
  wait_flush_done();
  wait fork;
  #(2us);
  read_copy_counts(drops_after, copies_after);
  for (int port = 0; port < NumPorts; port++) begin
    sum += drops_after[port] - drops_before[port];
    if (port != 0) egress_sum += drops_after[port] - drops_before[port];
    if (drops_after[port] - drops_before[port] > 1)
      $error("%0s: DROP_FLUSH %0d at port %0d", step, drops_after[port] - drops_before[port], port);
  end
  apb_driver.read(RegFlushLost, lost_after);
  ingress = drops_after[0] - drops_before[0];
  $display("%0s: DROP_FLUSH %0d at port 0 and %0d at the egress ports, FLUSH_LOST %0d", step,
           ingress, egress_sum, lost_after - lost_before);
  if (ingress == 1 && egress_sum != 0)
    $error("%0s: DROP_FLUSH at port 0 and %0d at the egress ports", step, egress_sum);
  for (int port = 1; port < NumPorts; port++) begin
    if (copies_after[port] - copies_before[port] != 1 - ingress)
      $error("%0s: port %0d counts %0d copies, expected %0d", step, port,
             copies_after[port] - copies_before[port], 1 - ingress);
  end
  if (longint'(lost_after - lost_before) != sum)
    $error("%0s: FLUSH_LOST %0d for DROP_FLUSH %0d in all", step, lost_after - lost_before, sum);
  scoreboard.retire_lost();
endtask

// The same with every link up. A frame from port 6 to ports 1 to 5 ends with a broadcast from
// port 7, so the read-backs of the first frame's takes hold off the enqueues of the broadcast,
// and port 0 takes the broadcast's first copy while its last copies are still to be enqueued.
// Port 7 receives no copy, so its DROP_FLUSH tells whether the broadcast was dropped at its
// ingress, and port 6 counts the frame it sent as well as its copy of the broadcast.
task automatic flush_stopped_held(int offset);
  longint drops_before[MaxPorts];
  longint drops_after[MaxPorts];
  longint copies_before[MaxPorts];
  longint copies_after[MaxPorts];
  longint sent_before;
  longint sent_after;
  longint last;
  longint broadcast_ingress;
  longint frame_ingress;
  longint expected;
  longint sum = 0;
  logic [31:0] lost_before;
  logic [31:0] lost_after;
  string step = $sformatf("held broadcast, flush %0d cycles after the last octet", offset);
  read_copy_counts(drops_before, copies_before);
  read_counter(0, 0, sent_before);
  apb_driver.read(RegFlushLost, lost_before);
  fork
    send(6, make_frame(48'h0A00_0000_00F0, 64, 0, 0, 8'(8'h60 + offset)));
    send(7, make_frame(48'hFFFF_FFFF_FFFF, 65, 0, 0, 8'(8'h70 + offset)));
  join_none
  wait_rx_end(7, last);
  exact_write(RegCommand, 32'(1) << CommandFlush, last + offset);
  wait_flush_done();
  wait fork;
  #(2us);
  read_copy_counts(drops_after, copies_after);
  for (int port = 0; port < NumPorts; port++) begin
    sum += drops_after[port] - drops_before[port];
    if (drops_after[port] - drops_before[port] > 2)
      $error("%0s: DROP_FLUSH %0d at port %0d", step, drops_after[port] - drops_before[port], port);
  end
  read_counter(0, 0, sent_after);
  apb_driver.read(RegFlushLost, lost_after);
  $display("%0s: DROP_FLUSH %0d at port 7, %0d at port 0, TX_FRAMES %0d at port 0, FLUSH_LOST %0d",
           step, drops_after[7] - drops_before[7], drops_after[0] - drops_before[0],
           sent_after - sent_before, lost_after - lost_before);
  if (drops_after[7] - drops_before[7] == 1 &&
      drops_after[0] - drops_before[0] + sent_after - sent_before != 0)
    $error("%0s: the broadcast counts DROP_FLUSH at port 7 and its copy for port 0 counts again",
           step);

  // Every copy once at its egress port, unless its frame counted at its ingress
  broadcast_ingress = copies_after[7] - copies_before[7];
  frame_ingress = copies_after[6] - copies_before[6] - (1 - broadcast_ingress);
  if (broadcast_ingress < 0 || broadcast_ingress > 1 || frame_ingress < 0 || frame_ingress > 1)
    $error("%0s: %0d counts at port 7 and %0d at port 6", step, copies_after[7] - copies_before[7],
           copies_after[6] - copies_before[6]);
  for (int port = 0; port < 6; port++) begin
    expected = (port == 0 ? 0 : 1 - frame_ingress) + 1 - broadcast_ingress;
    if (copies_after[port] - copies_before[port] != expected)
      $error("%0s: port %0d counts %0d copies, expected %0d", step, port,
             copies_after[port] - copies_before[port], expected);
  end
  if (longint'(lost_after - lost_before) != sum)
    $error("%0s: FLUSH_LOST %0d for DROP_FLUSH %0d in all", step, lost_after - lost_before, sum);
  scoreboard.retire_lost();
endtask

task automatic test_repair_flush_stopped();
  logic [31:0] value;
  scoreboard.lossy = 1;
  if (VARIANT == 0) begin
    switch_config.fdb_insert(48'h0A00_0000_00F0, 0, 8'h3E);
    for (int offset = 42; offset <= 51; offset++) flush_stopped_held(offset);
  end

  scoreboard.link_is_down[1] = 1;
  mts_tx_reset(1, 1);
  tx_rst_n[1] = 1'b0;
  #(1us);
  for (int offset = VARIANT == 0 ? 34 : 20; offset <= (VARIANT == 0 ? 41 : 30); offset++)
    flush_stopped_broadcast(offset);
  scoreboard.lossy = 0;
  tx_rst_n[1] = 1'b1;
  mts_tx_reset(1, 0);
  #(2us);
  apb_driver.read(switch_config.port_register(1, PortStatus), value);
  if (!value[1]) $error("port 1: TX_READY clear 2 us after the transmit reset");
  scoreboard.link_is_down[1] = 0;
  check_cells_full();
  finish_without_counters();
endtask

// GEN_SEQ of a stream, read through STREAM_CMD READ
task automatic generated_seq(int stream, output int value);
  logic [31:0] status;
  logic [31:0] word;
  int waited = 0;
  apb_driver.write(RegStreamIndex, stream);
  apb_driver.write(RegStreamCommand, StreamRead);
  do begin
    apb_driver.read(RegStreamStatus, status);
    if (++waited > 100) $fatal(1, "stream READ still busy after %0d reads", waited);
  end while (status[0]);
  apb_driver.read(RegStreamSeq, word);
  value = word[15:0];
endtask

// Recovery counters of a stream (PASSED, DISCARDED), read through STREAM_CMD READ
task automatic recovered_counts(int stream, output longint passed, output longint discarded);
  logic [31:0] status;
  logic [31:0] word;
  int waited = 0;
  apb_driver.write(RegStreamIndex, stream);
  apb_driver.write(RegStreamCommand, StreamRead);
  do begin
    apb_driver.read(RegStreamStatus, status);
    if (++waited > 100) $fatal(1, "stream READ still busy after %0d reads", waited);
  end while (status[0]);
  apb_driver.read(RegStreamPassed, word);
  passed = word;
  apb_driver.read(RegStreamPassed + 16'h4, word);
  discarded = word;
endtask

// Frames of two streams from port 1 to port 3, each with CMD.FLUSH some cycles after its last
// octet. A frame takes GEN_SEQ only when it is admitted, so a generated frame that counts
// DROP_FLUSH at port 1 leaves GEN_SEQ as it was, and one that is admitted moves it by one. A frame
// that recovery passes is admitted as well, so a recovered frame that counts DROP_FLUSH at port 1
// leaves PASSED alone, and the copy of its number that arrives later from port 2 passes and
// reaches port 3. The recovered frames are left out of the scoreboard, whose model cannot tell
// which of them the flush dropped.
localparam bit [47:0] FlushStream = 48'h0A00_0000_0B0B;
localparam bit [47:0] FlushRecovered = 48'h0A00_0000_0C0C;
localparam int FlushGenerated = 11;
localparam int FlushRecovery = 12;

function automatic string flush_step(string kind, int offset);
  return $sformatf("%0s frame, flush %0d cycles after the last octet", kind, offset);
endfunction

task automatic flush_generated(int offset, inout int dropped);
  longint ingress_before;
  longint ingress_after;
  longint last;
  int seq_before;
  int seq_after;
  string step = flush_step("generated", offset);
  read_counter(1, DropFlush, ingress_before);
  generated_seq(FlushGenerated, seq_before);
  fork
    send(1, make_frame(FlushStream, 64, 0, 0, 8'(offset)));
  join_none
  wait_rx_end(1, last);
  exact_write(RegCommand, 32'(1) << CommandFlush, last + offset);
  wait_flush_done();
  wait fork;
  #(1us);
  read_counter(1, DropFlush, ingress_after);
  generated_seq(FlushGenerated, seq_after);
  $display("%0s: DROP_FLUSH %0d at port 1, GEN_SEQ %0d to %0d", step,
           ingress_after - ingress_before, seq_before, seq_after);
  if (ingress_after - ingress_before == 1) begin
    dropped++;
    if (seq_after != seq_before)
      $error("%0s: dropped at port 1 but GEN_SEQ went from %0d to %0d", step, seq_before,
             seq_after);
  end else if (seq_after != (seq_before + 1) % 65536) begin
    $error("%0s: admitted but GEN_SEQ went from %0d to %0d", step, seq_before, seq_after);
  end
  scoreboard.retire_lost();
  tap_clear();
endtask

task automatic flush_recovered(int offset, inout int dropped);
  int number = 100 + offset;
  longint ingress_before;
  longint ingress_after;
  longint sent_before;
  longint sent_after;
  longint passed_before;
  longint passed_flush;
  longint passed_after;
  longint discarded_before;
  longint discarded_after;
  longint last;
  bit stopped;
  string step = flush_step("recovered", offset);
  read_counter(1, DropFlush, ingress_before);
  recovered_counts(FlushRecovery, passed_before, discarded_before);
  fork
    send(1, make_rtag_frame(FlushRecovered, 64, number, 0, 8'(offset)), 0, -1, 1);
  join_none
  wait_rx_end(1, last);
  exact_write(RegCommand, 32'(1) << CommandFlush, last + offset);
  wait_flush_done();
  wait fork;
  #(500ns);
  read_counter(1, DropFlush, ingress_after);
  read_counter(3, 0, sent_before);
  recovered_counts(FlushRecovery, passed_flush, discarded_after);
  stopped = ingress_after - ingress_before == 1;
  if (stopped) dropped++;

  // The other path's copy of the same number
  send(2, make_rtag_frame(FlushRecovered, 64, number, 0, 8'(offset)), 0, -1, 1);
  #(2us);
  read_counter(3, 0, sent_after);
  recovered_counts(FlushRecovery, passed_after, discarded_after);
  $display("%0s: DROP_FLUSH %0d at port 1, PASSED %0d then %0d, DISCARDED %0d, port 3 sent %0d",
           step, ingress_after - ingress_before, passed_flush - passed_before,
           passed_after - passed_flush, discarded_after - discarded_before,
           sent_after - sent_before);
  if (stopped && passed_flush != passed_before)
    $error("%0s: dropped at port 1 but PASSED went from %0d to %0d", step, passed_before,
           passed_flush);
  if (passed_after - passed_before != 1 || discarded_after - discarded_before != !stopped)
    $error("%0s: PASSED %0d and DISCARDED %0d for the two copies of one number", step,
           passed_after - passed_before, discarded_after - discarded_before);
  if (sent_after - sent_before != stopped)
    $error("%0s: port 3 sent %0d copies from port 2", step, sent_after - sent_before);
  tap_clear();
endtask

task automatic test_repair_flush_stream();
  int first = VARIANT == 0 ? 22 : 16;
  int last = VARIANT == 0 ? 34 : 30;
  int generated_dropped = 0;
  int recovered_dropped = 0;
  learn_stations();
  switch_config.stream_config(FlushGenerated, 1, 0, 0, 0, 0, 0);
  switch_config.stream_reset(FlushGenerated);
  switch_config.fdb_insert(FlushStream, 0, 1 << 3, 1, FlushGenerated);
  switch_config.stream_config(FlushRecovery, 0, 1, 0, 8, 0, 0);
  switch_config.stream_reset(FlushRecovery);
  switch_config.fdb_insert(FlushRecovered, 0, 1 << 3, 1, FlushRecovery);
  scoreboard.lossy = 1;
  for (int offset = first; offset <= last; offset++) flush_generated(offset, generated_dropped);
  scoreboard.lossy = 0;

  scoreboard.ignore_before[3] = 1s;
  for (int offset = first; offset <= last; offset++) flush_recovered(offset, recovered_dropped);
  scoreboard.ignore_before[3] = $realtime;
  if (generated_dropped == 0 || generated_dropped > last - first ||
      recovered_dropped == 0 || recovered_dropped > last - first)
    $error("stream frames: flushes dropped %0d generated and %0d recovered frames at port 1 of %0d",
           generated_dropped, recovered_dropped, last - first + 1);
  check_cells_full();
  finish_without_counters();
endtask

task automatic run_repair_egress_test(string name, output bit found);
  found = 1;
  case (name)
    "repair_gates": test_repair_gates();
    "repair_flush": test_repair_flush();
    "repair_flush_stopped": test_repair_flush_stopped();
    "repair_flush_stream": test_repair_flush_stream();
    "repair_link_down": test_repair_link_down();
    default: found = 0;
  endcase
endtask
