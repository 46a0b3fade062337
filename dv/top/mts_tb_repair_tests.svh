// Top-level tests of forwarding, recovery and timestamp rules, selected by +test=repair_NAME

import "DPI-C" function int mts_stamp_pop(
  int port,
  int transmit,
  output int message_type,
  output int sequence_id
);
import "DPI-C" function int mts_stamp_count(
  int port,
  int transmit
);
import "DPI-C" function longint mts_stream_recovery(
  int stream,
  int which
);

localparam logic [15:0] RepairTsOverflow = 16'h0028;
localparam int RepairIntTsPushed = 6;
localparam int RepairIntTsOverflow = 7;
localparam logic [15:0] RepairStreamState = 16'h0310;
localparam logic [15:0] RepairStreamHistory = 16'h0314;
localparam logic [15:0] RepairSnapFraction = 16'h0138;
localparam logic [15:0] RepairResNsHigh = 16'h0140;
localparam logic [15:0] RepairResNsLow = 16'h0144;
localparam logic [15:0] RepairResFraction = 16'h0148;
localparam logic [15:0] RepairIncNs = 16'h0100;
localparam logic [15:0] RepairIncFraction = 16'h0104;
// 1.876 ns, the increment at reset, in units of 2^-32 ns
localparam logic [95:0] RepairIncrement = {32'd0, 32'd1, 32'hE041_8937};
localparam int RepairQueueDepth = VARIANT == 0 ? 32 : 64;

localparam bit [47:0] RepairMissKey = 48'h0A00_0000_5E00;
localparam bit [47:0] RepairHitKey = 48'h0A00_0000_5E0E;
localparam bit [47:0] RepairMatchKey = 48'h0A00_0000_5E20;
localparam bit [47:0] RepairLongerKey = 48'h0A00_0000_5E21;
localparam bit [47:0] RepairPtpStreamKey = 48'h0A00_0000_5E22;
localparam int RepairMatchStream = 20;
localparam int RepairLongerStream = 21;
localparam int RepairPtpStream = 22;

// Errors counted per case, so the log names the case behind every failure
int repair_errors_before;
string repair_case;

task automatic repair_begin(string name);
  repair_case = name;
  repair_errors_before = scoreboard.errors;
  $display("repair case %0s: start at %0t", name, $realtime);
endtask

function automatic void repair_fail(string message);
  $error("%0s: %0s", repair_case, message);
  scoreboard.errors++;
endfunction

// Short drain: at most 8,000 cycles for the expected copies, then 1,000 for any copy that should
// not come. The cases send a few short frames, so a copy that never comes must not hold the test
// for the whole limit of drain, and it is forgotten once reported.
task automatic repair_drain();
  longint start = cycles;
  @(posedge clk);
  while (scoreboard.outstanding() && cycles - start < 8_000) repeat (100) @(posedge clk);
  repeat (1000) @(posedge clk);
  scoreboard.report_missing();
  scoreboard.forget_all();
endtask

task automatic repair_end();
  $display("repair case %0s: %0d errors", repair_case, scoreboard.errors - repair_errors_before);
endtask

// Port control

task automatic repair_port_disable(int port);
  apb_driver.write(switch_config.port_register(port, PortControl), 0);
  mts_port_enable(port, 0);
endtask

task automatic repair_tx_frames(int port, output int count);
  logic [31:0] value;
  apb_driver.read(switch_config.counter_register(port, CounterTxFrames), value);
  count = value;
endtask

// A miss (default mask of every port) and a hit on MASK 0x0E from port 0, with port 1 disabled.
// Only ports 2 and up take copies, and port 1 sends nothing.
task automatic repair_forward_without_port1(string name);
  int sent_before;
  int sent_after;
  repair_tx_frames(1, sent_before);
  send(0, make_frame(RepairMissKey, 100, 0, 0, 8'h31));
  send(0, make_frame(RepairHitKey, 100, 0, 0, 8'h32));
  repair_drain();
  repair_tx_frames(1, sent_after);
  if (sent_after != sent_before)
    repair_fail($sformatf("port 1 (ENABLE 0, %0s) sent %0d copies of a miss and an FDB hit",
                          name, sent_after - sent_before));
endtask

// The same port enabled again takes both, so the check above is not vacuous
task automatic repair_forward_with_port1();
  int sent_before;
  int sent_after;
  repair_tx_frames(1, sent_before);
  send(0, make_frame(RepairMissKey, 100, 0, 0, 8'h33));
  send(0, make_frame(RepairHitKey, 100, 0, 0, 8'h34));
  repair_drain();
  repair_tx_frames(1, sent_after);
  if (sent_after != sent_before + 2)
    repair_fail($sformatf("port 1 enabled again sent %0d copies, expected 2",
                          sent_after - sent_before));
endtask

task automatic repair_disabled_after_enable();
  repair_begin("disabled port");
  switch_config.fdb_insert(RepairHitKey, 0, 8'h0E);
  repair_port_disable(1);
  repair_forward_without_port1("cleared after an enable");
  switch_config.port_default(1, (1 << NumPorts) - 1, 0, 0);
  repair_forward_with_port1();
  repair_end();
endtask

// A core reset leaves every PORT_CTRL.ENABLE at 0, and port 1 stays so
task automatic repair_never_enabled();
  logic [31:0] status;
  int polls = 0;
  repair_begin("port never enabled");
  rst_n = 1'b0;
  repeat (30) @(posedge clk);
  scoreboard.forget_all();
  mts_model_core_reset();
  mts_gate_clear();
  release_core_reset();
  do begin
    apb_driver.read(RegStatus, status);
    if (++polls > 1000) $fatal(1, "STATUS.INIT_DONE not set after %0d reads", polls);
  end while (!status[StatusInitDone]);
  for (int port = 0; port < NumPorts; port++)
    if (port != 1) switch_config.port_default(port, (1 << NumPorts) - 1, 0, 0);
  calibrate_ptp();
  switch_config.fdb_insert(RepairHitKey, 0, 8'h0E);
  repair_forward_without_port1("never enabled");
  switch_config.port_default(1, (1 << NumPorts) - 1, 0, 0);
  repair_forward_with_port1();
  repair_end();
endtask

// Recovery state

// READ of the entry: counters against the model, then TakeAny, RecovSeqNum and SequenceHistory
task automatic repair_recovery_check(int stream, string when, longint passed = -1,
                                     longint discarded = -1);
  logic [31:0] numbers;
  logic [31:0] state;
  logic [31:0] history;
  stream_check(stream);
  apb_driver.read(RegStreamSeq, numbers);
  apb_driver.read(RepairStreamState, state);
  apb_driver.read(RepairStreamHistory, history);
  if (numbers[31:16] != 16'(mts_stream_recovery(stream, 1)) ||
      state[0] != mts_stream_recovery(stream, 2) ||
      history != 32'(mts_stream_recovery(stream, 0)))
    repair_fail($sformatf(
                "stream %0d %0s: RECOV_SEQ %0d TAKE_ANY %0d HISTORY %08x, model %0d %0d %08x",
                stream, when, numbers[31:16], state[0], history, mts_stream_recovery(stream, 1),
                mts_stream_recovery(stream, 2), 32'(mts_stream_recovery(stream, 0))));
  if (passed >= 0 && mts_stream_counter(stream, 0) != passed)
    repair_fail($sformatf("model: stream %0d %0s PASSED %0d, the recovery table gives %0d",
                          stream, when, mts_stream_counter(stream, 0), passed));
  if (discarded >= 0 && mts_stream_counter(stream, 1) != discarded)
    repair_fail($sformatf("model: stream %0d %0s DISCARDED %0d, the recovery table gives %0d",
                          stream, when, mts_stream_counter(stream, 1), discarded));
endtask

// Frames of one stream from port 0 in order. Recovery has seen the last one well within 500
// cycles of its end, so a READ after that counts it.
task automatic repair_send_numbers(bit [47:0] key, int numbers[$]);
  foreach (numbers[i]) send(0, make_rtag_frame(key, 64, numbers[i], 0, 8'(numbers[i])));
  repeat (500) @(posedge clk);
endtask

// Match passes 10, 11 and 12 and keeps no history. A WRITE to vector with a history of 8 and no
// RESET keeps RecovSeqNum 12, so 12 again has delta 0 and is discarded whatever the history. 13
// then passes, and a late 11 has history bit 2 clear, so it passes out of order.
task automatic repair_match_to_vector();
  repair_begin("WRITE from match to vector");
  switch_config.stream_config(RepairMatchStream, 0, 1, 1, 0, 0, 8'b0000_0100);
  switch_config.stream_reset(RepairMatchStream);
  switch_config.fdb_insert(RepairMatchKey, 0, 8'b0000_0100, 1, RepairMatchStream);
  repair_send_numbers(RepairMatchKey, '{10, 11, 12});
  repair_recovery_check(RepairMatchStream, "after match passed 10 to 12", 3, 0);
  switch_config.stream_config(RepairMatchStream, 0, 1, 0, 8, 0, 8'b0000_0100);
  repair_recovery_check(RepairMatchStream, "after the WRITE", 3, 0);
  repair_send_numbers(RepairMatchKey, '{12});
  repair_recovery_check(RepairMatchStream, "after 12 again", 3, 1);
  repair_send_numbers(RepairMatchKey, '{13, 11});
  repair_recovery_check(RepairMatchStream, "after 13 and a late 11", 5, 1);
  repair_drain();
  repair_end();
endtask

// Vector with a history of 4 passes 20 to 25, so bits 0 to 3 stand for 25 down to 22. A WRITE to
// a history of 8 keeps them. A late 23 finds its bit set and is discarded, a late 21 (delta -4,
// rogue before the WRITE) finds bit 4 clear and passes out of order, and 17 (delta -8) is rogue.
task automatic repair_longer_history();
  repair_begin("WRITE to a longer history");
  switch_config.stream_config(RepairLongerStream, 0, 1, 0, 4, 0, 8'b0000_0100);
  switch_config.stream_reset(RepairLongerStream);
  switch_config.fdb_insert(RepairLongerKey, 0, 8'b0000_0100, 1, RepairLongerStream);
  repair_send_numbers(RepairLongerKey, '{20, 21, 22, 23, 24, 25});
  repair_recovery_check(RepairLongerStream, "after 20 to 25", 6, 0);
  switch_config.stream_config(RepairLongerStream, 0, 1, 0, 8, 0, 8'b0000_0100);
  repair_recovery_check(RepairLongerStream, "after the WRITE", 6, 0);
  repair_send_numbers(RepairLongerKey, '{23, 21, 17});
  repair_recovery_check(RepairLongerStream, "after 23, 21 and 17", 7, 2);
  if (mts_stream_counter(RepairLongerStream, 3) != 1)
    repair_fail($sformatf("model: ROGUE %0d, the recovery table gives 1",
                          mts_stream_counter(RepairLongerStream, 3)));
  repair_drain();
  repair_end();
endtask

task automatic test_repair_forwarding();
  repair_disabled_after_enable();
  repair_never_enabled();
  repair_match_to_vector();
  repair_longer_history();
  check_cells_full();
endtask

// Timestamp FIFOs and PTP frames

// Empty both FIFOs of a port in the switch and in the model, and clear the flags
task automatic repair_stamps_empty(int port);
  int message_type;
  int sequence_id;
  stamps_clear(port);
  for (int transmit = 0; transmit < 2; transmit++)
    while (mts_stamp_pop(port, transmit, message_type, sequence_id)) begin
    end
  apb_driver.write(RepairTsOverflow, 32'hFFFF);
  apb_driver.write(RegIntStatus, (1 << RepairIntTsPushed) | (1 << RepairIntTsOverflow));
endtask

// Nothing was pushed since the flags were cleared, and every FIFO of the ports is empty
task automatic repair_nothing_pushed(int ports[$], string what);
  logic [31:0] status;
  int none[$];
  apb_driver.read(RegIntStatus, status);
  if (status[RepairIntTsPushed]) repair_fail($sformatf("%0s raised TS_PUSHED", what));
  foreach (ports[i])
  for (int transmit = 0; transmit < 2; transmit++)
  repair_stamps_expect(ports[i], transmit[0], none, what);
endtask

function automatic string repair_list(int values[$]);
  string text = "";
  foreach (values[i]) text = {text, i ? " " : "", $sformatf("%0d", values[i])};
  return text;
endfunction

// Pop every entry of one FIFO and compare the messageType and sequenceId with the model's
// entries and with the sequenceIds that the rules give
task automatic repair_stamps_expect(int port, bit transmit, int identifiers[$], string what);
  logic [31:0] overflow;
  int seen[$];
  for (int i = 0; i < 6; i++) begin
    bit valid;
    int message_type;
    int sequence_id;
    int model_type;
    int model_id;
    longint residence;
    bit model_valid;
    switch_config.stamp_pop(port, transmit, valid, message_type, sequence_id, residence);
    model_valid = mts_stamp_pop(port, transmit, model_type, model_id) != 0;
    if (valid != model_valid || valid && (message_type != model_type || sequence_id != model_id))
      repair_fail($sformatf(
                  "%0s: %0s entry %0d of port %0d valid %0d type %0d id %0d, model %0d %0d %0d",
                  what, transmit ? "transmit" : "receive", i, port, valid, message_type,
                  sequence_id, model_valid, model_type, model_id));
    if (!valid) break;
    seen.push_back(sequence_id);
  end
  if (seen != identifiers)
    repair_fail($sformatf("%0s: %0s FIFO of port %0d held sequenceIds {%0s}, expected {%0s}",
                          what, transmit ? "transmit" : "receive", port, repair_list(seen),
                          repair_list(identifiers)));
  apb_driver.read(RepairTsOverflow, overflow);
  if (overflow[port+8*transmit])
    repair_fail($sformatf("%0s: the %0s FIFO of port %0d refused an entry", what,
                          transmit ? "transmit" : "receive", port));
endtask

// Untagged frames: the IPv4 header at byte 14, the PTP header at 14 (L2) or 42 (UDP)
localparam int RepairIp = 14;
localparam int RepairL2Ptp = 14;
localparam int RepairUdpPtp = 42;

// A Sync from make_ptp with one byte of its IPv4 or PTP header replaced, FCS made again. Over UDP
// the IPv4 identification is the sequenceId, so tshark never joins two of the fragments.
function automatic mts_frame_spec repair_sync(bit [47:0] destination, bit udp, int sequence_id,
                                              int at = -1, bit [7:0] value = 0);
  mts_frame_spec spec = make_ptp(destination, udp, 0, sequence_id, 64'(5 * sequence_id));
  spec.data = spec.data[0:spec.data.size()-5];
  if (udp) begin
    spec.data[RepairIp+4] = 8'(sequence_id >> 8);
    spec.data[RepairIp+5] = 8'(sequence_id);
  end
  if (at >= 0) spec.data[at] = value;
  append_fcs(spec.data);
  return spec;
endfunction

// A PTPv1 Sync over UDP has 124 bytes of message and versionPTP 1 in bytes 0 and 1, where
// version 2 keeps its versionPTP in byte 1 bits 3:0
function automatic mts_frame_spec repair_ptpv1_sync(bit [47:0] destination, int sequence_id);
  mts_frame_spec spec = repair_sync(destination, 1, sequence_id, RepairUdpPtp + 1, 8'h01);
  spec.data = spec.data[0:spec.data.size()-5];
  repeat (80) spec.data.push_back(8'h00);
  spec.data[RepairIp+3] = 8'd152;
  spec.data[RepairIp+25] = 8'd132;
  append_fcs(spec.data);
  return spec;
endfunction

task automatic repair_parser();
  repair_begin("versionPTP and IPv4 fragments");
  learn_stations();
  repair_stamps_empty(0);
  repair_stamps_empty(1);

  // versionPTP 1 on L2 and UDP, more fragments, fragment offset 1
  send(0, repair_sync(station(1), 0, 900, RepairL2Ptp + 1, 8'h01));
  send(0, repair_ptpv1_sync(station(1), 902));
  send(0, repair_sync(station(1), 1, 904, RepairIp + 6, 8'h20));
  send(0, repair_sync(station(1), 1, 906, RepairIp + 7, 8'h01));
  repair_drain();
  repair_nothing_pushed('{0, 1}, "frames that are no PTP event message");

  // DF alone is no fragment, so this one is corrected and stamped at both ports
  send(0, repair_sync(station(1), 1, 908, RepairIp + 6, 8'h40));
  repair_drain();
  repair_stamps_expect(0, 0, '{908}, "Sync with DF");
  repair_stamps_expect(1, 1, '{908}, "Sync with DF");
  if (scoreboard.checked_ptp == 0) repair_fail("no PTP correction checked");
  repair_end();
endtask

// The receive entry is pushed only for an admitted frame
task automatic repair_push_rule();
  repair_begin("receive entries of dropped frames");
  repair_stamps_empty(0);
  repair_stamps_empty(1);

  // Step 3: default mask of port 0 alone, then a destination queue with limit 0
  switch_config.port_default(0, 8'h01, 0, 0);
  send(0, repair_sync(RepairMissKey, 0, 920));
  repair_drain();
  switch_config.port_default(0, (1 << NumPorts) - 1, 0, 0);
  switch_config.queue_limit(1, 0, 0);
  send(0, repair_sync(station(1), 0, 922));
  repair_drain();
  switch_config.queue_limit(1, 0, RepairQueueDepth);
  if (mts_counter(0, CountDropBase + DropNoDest) != 2)
    repair_fail($sformatf("model: %0d DROP_NO_DEST at port 0, expected 2",
                          mts_counter(0, CountDropBase + DropNoDest)));
  repair_nothing_pushed('{0, 1}, "Syncs dropped at admission step 3");
  repair_stamps_empty(0);
  repair_end();

  // Step 4: the second copy of number 5 is discarded, and three Syncs follow. The FIFO must
  // hold the first copy's entry and all three.
  repair_begin("receive entry of a DROP_FRER frame");
  repair_stamps_empty(1);
  switch_config.stream_config(RepairPtpStream, 0, 1, 0, 8, 0, 8'b0000_0010);
  switch_config.stream_reset(RepairPtpStream);
  switch_config.fdb_insert(RepairPtpStreamKey, 0, 8'b0000_0010, 1, RepairPtpStream);
  begin
    mts_frame_spec spec = repair_sync(RepairPtpStreamKey, 0, 924);
    spec.data = spec.data[0:spec.data.size()-5];
    spec.data.insert(12, 8'd5);
    spec.data.insert(12, 8'd0);
    spec.data.insert(12, 8'h00);
    spec.data.insert(12, 8'h00);
    spec.data.insert(12, 8'hC1);
    spec.data.insert(12, 8'hF1);
    append_fcs(spec.data);
    send(0, spec);
    send(0, spec);
  end
  repair_drain();
  if (mts_counter(0, CountDropBase + DropFrer) != 1)
    repair_fail($sformatf("model: %0d DROP_FRER at port 0, expected 1",
                          mts_counter(0, CountDropBase + DropFrer)));
  for (int i = 0; i < 3; i++) begin
    send(0, repair_sync(station(1), 0, 926 + 2 * i));
  end
  repair_drain();
  repair_stamps_expect(0, 0, '{924, 926, 928, 930}, "after the DROP_FRER copy");
  repair_stamps_expect(1, 1, '{924, 926, 928, 930}, "after the DROP_FRER copy");
  repair_end();
endtask

// PTP_CMD access cycle, as the cycle count at the edge that ends its first access cycle
task automatic repair_ptp_command(logic [31:0] command, output longint access);
  fork
    apb_driver.write(RegPtpCommand, command);
    begin
      @(posedge clk iff apb.psel && apb.penable && apb.pwrite && apb.paddr == RegPtpCommand);
      access = cycles;
    end
  join
endtask

task automatic repair_snapshot(output logic [95:0] time_now, output logic [95:0] residence);
  logic [31:0] high;
  logic [31:0] low;
  logic [31:0] fraction;
  apb_driver.read(RegSnapNsHigh, high);
  apb_driver.read(RegSnapNsLow, low);
  apb_driver.read(RepairSnapFraction, fraction);
  time_now = {high, low, fraction};
  apb_driver.read(RepairResNsHigh, high);
  apb_driver.read(RepairResNsLow, low);
  apb_driver.read(RepairResFraction, fraction);
  residence = {high, low, fraction};
endtask

function automatic logic [95:0] repair_after(logic [95:0] start, longint steps);
  return start + RepairIncrement * 96'(steps);
endfunction

function automatic void repair_compare(string what, logic [95:0] seen, logic [95:0] expected);
  logic [95:0] difference = seen - expected;
  if (seen != expected)
    repair_fail($sformatf("%0s %0h.%08h ns, expected %0h.%08h ns (%0s%0h.%08h ns)", what,
                          seen[95:32], seen[31:0], expected[95:32], expected[31:0],
                          difference[95] ? "-" : "+",
                          difference[95] ? (-difference) >> 32 : difference >> 32,
                          difference[95] ? 32'(-difference) : difference[31:0]));
endfunction

// Every snapshot records both clocks of cycle n + 4 for an access in cycle n, with or without a
// step in the same write. A set shows from n + 5 with its value, and an add from n + 5 with the
// offset added to the time that cycle would have had. Only the first snapshot is read as a start.
task automatic repair_snapshot_step();
  logic [31:0] increment_ns;
  logic [31:0] increment_fraction;
  logic [95:0] base_time;
  logic [95:0] base_residence;
  logic [95:0] set_value;
  logic [95:0] offset;
  logic [95:0] time_now;
  logic [95:0] residence;
  longint base_cycle;
  longint set_cycle;
  longint add_cycle;
  longint access;
  repair_begin("snapshot with a set or add");
  apb_driver.read(RepairIncNs, increment_ns);
  apb_driver.read(RepairIncFraction, increment_fraction);
  if ({increment_ns, increment_fraction} != RepairIncrement[63:0])
    $fatal(1, "increment %0h.%08h, not the reset value", increment_ns, increment_fraction);

  repair_ptp_command(1 << PtpSnapshot, base_cycle);
  repair_snapshot(base_time, base_residence);

  // Plain snapshot
  repair_ptp_command(1 << PtpSnapshot, access);
  repair_snapshot(time_now, residence);
  repair_compare("SNAPSHOT: SNAP", time_now, repair_after(base_time, access - base_cycle));
  repair_compare("SNAPSHOT: RES", residence, repair_after(base_residence, access - base_cycle));

  // Snapshot and set
  set_value = base_time + {64'd1_000_000_000, 32'h8000_0000};
  apb_driver.write(RegPtpSetNsHigh, set_value[95:64]);
  apb_driver.write(RegPtpSetNsLow, set_value[63:32]);
  apb_driver.write(RegPtpSetFraction, set_value[31:0]);
  repair_ptp_command((1 << PtpSnapshot) | (1 << PtpSet), set_cycle);
  repair_snapshot(time_now, residence);
  repair_compare("SNAPSHOT and SET: SNAP", time_now,
                 repair_after(base_time, set_cycle - base_cycle));
  repair_compare("SNAPSHOT and SET: RES", residence,
                 repair_after(base_residence, set_cycle - base_cycle));
  repair_ptp_command(1 << PtpSnapshot, access);
  repair_snapshot(time_now, residence);
  repair_compare("SNAPSHOT after the SET: SNAP", time_now,
                 repair_after(set_value, access - set_cycle - 1));

  // Snapshot and add, an offset of -1,000,000,000.5 ns
  offset = -{64'd1_000_000_000, 32'h8000_0000};
  apb_driver.write(RegPtpAddNsHigh, offset[95:64]);
  apb_driver.write(RegPtpAddNsLow, offset[63:32]);
  apb_driver.write(RegPtpAddFraction, offset[31:0]);
  repair_ptp_command((1 << PtpSnapshot) | (1 << PtpAdd), add_cycle);
  repair_snapshot(time_now, residence);
  repair_compare("SNAPSHOT and ADD: SNAP", time_now,
                 repair_after(set_value, add_cycle - set_cycle - 1));
  repair_compare("SNAPSHOT and ADD: RES", residence,
                 repair_after(base_residence, add_cycle - base_cycle));
  repair_ptp_command(1 << PtpSnapshot, access);
  repair_snapshot(time_now, residence);
  repair_compare("SNAPSHOT after the ADD: SNAP", time_now,
                 repair_after(set_value, access - set_cycle - 1) + offset);
  repair_compare("SNAPSHOT after the ADD: RES", residence,
                 repair_after(base_residence, access - base_cycle));
  calibrate_ptp();
  repair_end();
endtask

task automatic test_repair_ptp();
  repair_parser();
  repair_push_rule();
  repair_snapshot_step();
  check_cells_full();
endtask

task automatic run_repair_test(string name, output bit found);
  found = 1;
  case (name)
    "repair_forwarding": test_repair_forwarding();
    "repair_ptp": test_repair_ptp();
    default: found = 0;
  endcase
endtask
