// Top-level tests of frame preemption, selected by +test=NAME

localparam int TxEventToSfd = VARIANT == 0 ? 23 : 16;
localparam int TsReturnMax = 10;
localparam int GateLatency = 4;
localparam int MmModeFields = 32'h33;
// C, the cost of one cut in octet times (mCRC, gap and continuation preamble)
localparam int CutCost = VARIANT == 0 ? 24 : 32;
localparam realtime SfdLane = VARIANT == 0 ? 0ns : 7 * 0.8ns;

// Link partner and line checks of every port
mts_line_check line_check[NumPorts];
int partner_rx[NumPorts];
semaphore partner_lock[NumPorts];
realtime partner_starts[NumPorts][$];
bit partner_answers[NumPorts];
bit partner_enabled[NumPorts];
int partner_frame_count[NumPorts];
int partner_ignored_resets;
bit partner_stopped;
bit mm_on;

// One mPacket, preamble and SMD included
class mts_mpacket;
  byte unsigned octets[$];
endclass

// Timestamp FIFO entries read back during a test, per port and direction
typedef struct {
  int sequence_id;
  longint ptp_ns;
  int ptp_fraction;
  longint residence;
} mm_stamp_t;
mm_stamp_t mm_stamps[NumPorts][2][$];
bit stamp_polling;

// holdAdvance and releaseAdvance in whole ns, as Hold and release derives them: the gate latency
// and the hold register, three transmit cycles of the synchronizer, and then a frame granted just before the hold runs
// from its commit event to its SMD and on for the longest run that cannot be cut (a whole frame
// of 2,006 octets while not active), or a waiting frame's grant reaches the line
function automatic int mm_hold_advance_spec(bit active, int add_frag_size);
  int octets = active ? 123 + 64 * add_frag_size : 2006;
  int run = VARIANT == 0 ? octets : (octets + 7) / 8;
  return int'($ceil(((GateLatency + 1) * CorePeriod + (3 + TxEventToSfd + 1 + run) * PortPeriod) /
                    1ns));
endfunction

function automatic int mm_release_advance_spec();
  return int'($ceil(((GateLatency + 1) * CorePeriod + (3 + 16 + 1) * PortPeriod) / 1ns));
endfunction

// MM_HOLD_ADVANCE and MM_RELEASE_ADVANCE of a port against the spec for the state that the line
// check follows, and the register values as its bounds. The bounds allow one core period from
// the boundary to the first cycle that reaches it, where the figures start, and the release bound
// one transmit cycle more, because the monitor stamps an mPacket at the edge after its first octet.
task automatic mm_advance_taken(int port);
  logic [31:0] hold;
  logic [31:0] release_value;
  int expected_hold = mm_hold_advance_spec(line_check[port].active, line_check[port].frag_size);
  apb_driver.read(switch_config.port_register(port, PortMmHoldAdvance), hold);
  apb_driver.read(switch_config.port_register(port, PortMmReleaseAdvance), release_value);
  if (hold !== 32'(expected_hold))
    $error("port %0d: MM_HOLD_ADVANCE %0d ns, expected %0d ns (active %0d, a = %0d)", port, hold,
           expected_hold, line_check[port].active, line_check[port].frag_size);
  if (release_value !== 32'(mm_release_advance_spec()))
    $error("port %0d: MM_RELEASE_ADVANCE %0d ns, expected %0d ns", port, release_value,
           mm_release_advance_spec());
  line_check[port].hold_bound = hold * 1ns + CorePeriod;
  line_check[port].release_bound = release_value * 1ns + CorePeriod + PortPeriod;
endtask

task automatic mm_start();
  for (int port = 0; port < NumPorts; port++) begin
    mts_line_check check;
    if (VARIANT == 0)
      check = new(port, VARIANT, gmii_monitor[port].pcap, ByteTime, gmii_monitor[port].received);
    else check = new(port, VARIANT, xgmii_monitor[port].pcap, ByteTime, xgmii_monitor[port].received);
    check.checks = 1;
    check.hold_check = 1;
    check.ptp_offset = scoreboard.ptp_offset;
    line_check[port] = check;
    if (VARIANT == 0) gmii_monitor[port].line = check;
    else xgmii_monitor[port].line = check;
    partner_rx[port] = mts_mm_rx_open();
    if (partner_rx[port] < 0) $fatal(1, "no receive handle left in the merge model");
    partner_lock[port] = new(1);
    mts_tb_latency_pkg::skip[port] = 1;
    scoreboard.mode[port] = ModeInactive;
  end
  mm_on = 1;
endtask

// The link partner answers verify mPackets, and the timestamp poller runs, in processes of their
// own, so a test's wait fork never waits for them
for (genvar port = 0; port < NumPorts; port++) begin : g_mm_answer
  initial begin
    wait (mm_on);
    forever begin
      int seen;
      line_check[port].verify_seen.get(seen);
      if (partner_answers[port]) partner_send(port, partner_special(KindRespond));
    end
  end
end

initial
  forever begin
    wait (stamp_polling);
    stamp_poll();
    #(2us);
  end

// Transmit resets restart the frame count and the gap on the line
for (genvar port = 0; port < NumPorts; port++) begin : g_mm_reset
  always @(negedge tx_rst_n[port]) if (mm_on) line_check[port].reset($realtime);
  always @(negedge rx_rst_n[port])
    if (mm_on) begin
      mts_mm_rx_reset(partner_rx[port]);
      partner_starts[port].delete();
    end
end

// Encoded mPackets of a frame given without its FCS, cut after the frame octets in cuts
function automatic void partner_encode(int kind, const ref byte unsigned frame[$], input int cuts[$],
                                       input int frame_count, input int first_frag,
                                       input bit bad_fcs, ref mts_mpacket packets[$]);
  int count;
  packets.delete();
  mts_mm_enc_clear();
  foreach (frame[i]) mts_mm_enc_byte(frame[i]);
  foreach (cuts[i]) mts_mm_enc_cut(cuts[i]);
  count = mts_mm_enc_build(kind, frame_count, first_frag, bad_fcs);
  for (int p = 0; p < count; p++) begin
    mts_mpacket packet = new();
    for (int i = 0; i < mts_mm_enc_length(p); i++) packet.octets.push_back(8'(mts_mm_enc_octet(p, i)));
    packets.push_back(packet);
  end
endfunction

function automatic mts_mpacket partner_special(int kind);
  mts_mpacket packets[$];
  byte unsigned none[$];
  int cuts[$];
  partner_encode(kind, none, cuts, 0, 0, 0, packets);
  return packets[0];
endfunction

// The frames of a port's receive model, to the reference model and the input pcap file
task automatic partner_collect(int port, realtime sfd, realtime finish);
  for (int stream = 0; stream < 2; stream++)
    while (mts_mm_rx_frames(partner_rx[port], stream) != 0) begin
      mts_frame frame = new();
      int length;
      int status;
      void'(mts_mm_rx_frame_info(partner_rx[port], stream, length, status));
      for (int i = 0; i < length; i++)
        frame.data.push_back(8'(mts_mm_rx_frame_byte(partner_rx[port], stream, i)));
      mts_mm_rx_frame_pop(partner_rx[port], stream);
      frame.port = port;
      frame.stream = stream;
      frame.error = status == MergeReceiveError;
      frame.sfd_time = stream == 0 || partner_starts[port].size() == 0 ? sfd :
          partner_starts[port].pop_front();
      frame.end_time = finish;
      for (int i = 0; i < frame.data.size(); i++) mts_pcap_byte(gmii_driver[port].pcap, frame.data[i]);
      mts_pcap_frame(gmii_driver[port].pcap, longint'(frame.sfd_time), expect_line(frame.data, 0));
      void'(scoreboard.predict(frame));
    end
endtask

// One mPacket from the link partner. The model takes it before it goes out, because the port
// may end a frame under assembly at the SMD of a continuation.
task automatic partner_send(int port, mts_mpacket packet, bit line_error = 0, int error_at = -1);
  mts_frame frame = new();
  int kind;
  frame.data = packet.octets;
  frame.error = line_error;
  frame.error_at = error_at;
  partner_lock[port].get();
  foreach (packet.octets[i]) mts_mm_rx_octet(partner_rx[port], packet.octets[i]);
  kind = mts_mm_rx_packet(partner_rx[port], line_error);
  if (VARIANT == 0) gmii_driver[port].send_packet(frame);
  else xgmii_driver[port].send_packet(frame);
  if (kind == KindStart && partner_enabled[port]) partner_starts[port].push_back(frame.sfd_time);
  partner_collect(port, frame.sfd_time, frame.end_time);
  partner_lock[port].put();
endtask

// A frame from the link partner, preemptible with SMD-S and cut after the octets in cuts, or
// express. Express frames may be sent between the fragments by the caller.
task automatic partner_frame(int port, mts_frame_spec spec, bit preemptible, int cuts[$],
                             ref mts_mpacket packets[$]);
  byte unsigned frame[$] = spec.data[0:spec.data.size()-5];
  partner_encode(preemptible ? KindStart : KindExpress, frame, cuts, partner_frame_count[port], 0,
                 0, packets);
  if (preemptible) partner_frame_count[port] = (partner_frame_count[port] + 1) % 4;
endtask

task automatic partner_whole(int port, mts_frame_spec spec, bit preemptible, int cuts[$]);
  mts_mpacket packets[$];
  partner_frame(port, spec, preemptible, cuts, packets);
  foreach (packets[i]) partner_send(port, packets[i]);
endtask

// MAC merge configuration of a port, waiting until MM_STATUS reports it
task automatic mm_config(int port, bit p_enable, bit verify_disable, int add_frag_size,
                         bit wait_status = 1);
  logic [31:0] status;
  int polls = 0;
  bit active = p_enable && verify_disable;
  apb_driver.write(switch_config.port_register(port, PortMmControl),
                   {26'(0), 2'(add_frag_size), 2'(0), verify_disable, p_enable});
  partner_enabled[port] = p_enable;
  mts_mm_rx_enable(partner_rx[port], p_enable);
  partner_collect(port, $realtime, $realtime);
  if (!wait_status) return;
  do begin
    #(200ns);
    apb_driver.read(switch_config.port_register(port, PortMmStatus), status);
    if (++polls > 500) begin
      $error("port %0d: MM_STATUS %08x, expected active %0d and a = %0d", port, status, active,
             add_frag_size);
      break;
    end
  end while (status[4] != active || (active && status[9:8] != 2'(add_frag_size)));
  mm_status_taken(port, status);
endtask

// The line checks and the scoreboard follow what the port reported
task automatic mm_status_taken(int port, logic [31:0] status);
  line_check[port].active = status[4];
  if (status[4]) line_check[port].frag_size = int'(status[9:8]);
  scoreboard.mode[port] = status[4] ? ModeActive : ModeInactive;
  mm_advance_taken(port);
endtask

task automatic mm_classes(int port, int mask);
  apb_driver.write(switch_config.port_register(port, PortMmClassPreempt), mask);
  scoreboard.class_preempt_written(port, mask);
endtask

task automatic mm_status(int port, output logic [31:0] status);
  apb_driver.read(switch_config.port_register(port, PortMmStatus), status);
endtask

// Admin list with entry operations, then ConfigChange
task automatic gate_list_ops(int port, int gates[$], int ops[$], longint intervals[$], longint base,
                             longint cycle);
  logic [31:0] low;
  logic [31:0] high;
  mts_gate_admin(port, base, cycle, gates.size());
  apb_driver.write(switch_config.gcl_register(port, GclAdminIndex), 0);
  foreach (gates[i]) begin
    apb_driver.write(switch_config.gcl_register(port, GclAdminGates), {22'(0), 2'(ops[i]), 8'(gates[i])});
    apb_driver.write(switch_config.gcl_register(port, GclAdminInterval), intervals[i][31:0]);
    mts_gate_entry(port, i, gates[i], intervals[i]);
    mts_gate_entry_op(port, i, ops[i]);
    if (ops[i] == 1) scoreboard.hold_list[port] = 1;
  end
  apb_driver.write(switch_config.gcl_register(port, GclAdminBaseLow), base[31:0]);
  apb_driver.write(switch_config.gcl_register(port, GclAdminBaseHigh), base[63:32]);
  apb_driver.write(switch_config.gcl_register(port, GclAdminCycle), cycle[31:0]);
  apb_driver.write(switch_config.gcl_register(port, GclAdminExtension), 0);
  apb_driver.write(switch_config.gcl_register(port, GclAdminLength), gates.size());
  apb_driver.write(switch_config.gcl_register(port, GclControl), 1);
  apb_driver.write(switch_config.gcl_register(port, GclCommand), 1 << GclConfigChange);
  apb_driver.read(switch_config.gcl_register(port, GclChangeTimeLow), low);
  apb_driver.read(switch_config.gcl_register(port, GclChangeTimeHigh), high);
  mts_gate_activate(port, longint'({high, low}));
endtask

// Timestamp FIFOs of every port, read while the test runs so that none overflows
task automatic stamp_poll();
  for (int port = 0; port < NumPorts; port++)
    for (int transmit = 0; transmit < 2; transmit++)
      for (int i = 0; i < 8; i++) begin
        logic [15:0] base = RegStampBase + 16'(port) * RegStampStride + (transmit ? StampTransmit : 16'h0);
        logic [31:0] info;
        logic [31:0] high;
        logic [31:0] low;
        logic [31:0] fraction;
        logic [31:0] nanoseconds;
        mm_stamp_t entry;
        apb_driver.read(base, info);
        if (!info[31]) break;
        apb_driver.read(base + 16'h04, high);
        apb_driver.read(base + 16'h08, low);
        apb_driver.read(base + 16'h0C, fraction);
        apb_driver.read(base + 16'h10, nanoseconds);
        entry.sequence_id = info[15:0];
        entry.ptp_ns = longint'({high, low});
        entry.ptp_fraction = fraction[31:16];
        entry.residence = {nanoseconds, fraction[15:0]};
        mm_stamps[port][transmit].push_back(entry);
      end
endtask

task automatic stamp_poller_start();
  stamp_polling = 1;
endtask

// Every PTP copy sent: its correction equals the two FIFO entries exactly, its transmit stamp
// stands TX_EVENT_TO_SFD from its SFD or SMD-S like every other copy of its port, and the
// transmit entries come in the order of the frames on the line, which is the commit order.
task automatic mm_check_stamps(int expected);
  realtime ingress_sfd[int];
  int ingress_port[int];
  int checked = 0;
  real tx_low = 1.0e9;
  real tx_high = -1.0e9;
  real rx_low = 1.0e9;
  real rx_high = -1.0e9;
  real spread = PortPeriod / 1ns + 2 * CorePeriod / 1ns + 1.0;
  stamp_polling = 0;
  #(3us);
  stamp_poll();
  foreach (scoreboard.ptp_port[k]) begin
    ingress_sfd[scoreboard.ptp_sequence_id[k]] = scoreboard.ptp_in_sfd[k];
    ingress_port[scoreboard.ptp_sequence_id[k]] = scoreboard.ptp_ingress[k];
  end
  for (int port = 0; port < NumPorts; port++) begin
    real port_low = 1.0e9;
    real port_high = -1.0e9;
    realtime last_sfd = -1;
    foreach (mm_stamps[port][1][i]) begin
      mm_stamp_t entry = mm_stamps[port][1][i];
      int index = -1;
      int ingress;
      real offset;
      bit found = 0;
      mm_stamp_t received;
      for (int k = 0; k < scoreboard.ptp_port.size(); k++)
        if (scoreboard.ptp_port[k] == port && scoreboard.ptp_sequence_id[k] == entry.sequence_id)
          index = k;
      if (index < 0 || !ingress_port.exists(entry.sequence_id)) begin
        $error("port %0d: transmit stamp of sequenceId %0d with no PTP copy sent", port,
               entry.sequence_id);
        continue;
      end
      ingress = ingress_port[entry.sequence_id];
      foreach (mm_stamps[ingress][0][j])
        if (mm_stamps[ingress][0][j].sequence_id == entry.sequence_id) begin
          received = mm_stamps[ingress][0][j];
          found = 1;
        end
      if (!found) begin
        $error("port %0d: no receive stamp of sequenceId %0d", ingress, entry.sequence_id);
        continue;
      end
      if (scoreboard.ptp_added[index] != mts_correction(received.residence, entry.residence, 0, 0))
        $error("port %0d sequenceId %0d: correction added %0h, timestamp FIFOs give %0h", port,
               entry.sequence_id, scoreboard.ptp_added[index],
               mts_correction(received.residence, entry.residence, 0, 0));
      offset = (scoreboard.ptp_out_sfd[index] + SfdLane) / 1ns -
          (real'(entry.ptp_ns - scoreboard.ptp_offset) + real'(entry.ptp_fraction) / 65536.0);
      if (offset < port_low) port_low = offset;
      if (offset > port_high) port_high = offset;
      if (offset < (TxEventToSfd - TsReturnMax) * PortPeriod / 1ns - spread ||
          offset > TxEventToSfd * PortPeriod / 1ns + spread)
        $error("port %0d sequenceId %0d: SFD or SMD-S %0.3f ns after its transmit stamp, TX_EVENT_TO_SFD is %0.1f ns",
               port, entry.sequence_id, offset, TxEventToSfd * PortPeriod / 1ns);
      if (scoreboard.ptp_out_sfd[index] < last_sfd)
        $error("port %0d sequenceId %0d: transmit stamp taken after a later frame's, so frames left out of commit order",
               port, entry.sequence_id);
      last_sfd = scoreboard.ptp_out_sfd[index];
      offset = real'(received.ptp_ns - scoreboard.ptp_offset) + real'(received.ptp_fraction) /
          65536.0 - (ingress_sfd[entry.sequence_id] + SfdLane) / 1ns;
      if (offset < rx_low) rx_low = offset;
      if (offset > rx_high) rx_high = offset;
      checked++;
    end
    if (port_high - port_low > spread)
      $error("port %0d: transmit stamps spread over %0.3f ns against the line", port,
             port_high - port_low);
    if (port_low < tx_low) tx_low = port_low;
    if (port_high > tx_high) tx_high = port_high;
  end
  $display("PTP with preemption: %0d corrections equal to their stamps, SFD or SMD-S minus transmit stamp %0.3f to %0.3f ns, receive stamp minus SFD or SMD-S %0.3f to %0.3f ns",
           checked, tx_low, tx_high, rx_low, rx_high);
  if (rx_high - rx_low > spread + 2 * PortPeriod / 1ns)
    $error("receive stamps spread over %0.3f ns against the line", rx_high - rx_low);
  if (checked != expected) $error("%0d PTP copies checked against their stamps, %0d sent", checked, expected);
  for (int port = 0; port < NumPorts; port++) begin
    mm_stamps[port][0].delete();
    mm_stamps[port][1].delete();
  end
endtask

// Expected MAC merge counts at the last core reset, which clears the counters
longint mm_counter_base[NumPorts][6];

function automatic void mm_expected_counts(int port, longint hold_from, output longint expected[6]);
  expected[0] = line_check[port].continuations;
  expected[1] = mts_mm_rx_counter(partner_rx[port], CountFragRx);
  expected[2] = mts_mm_rx_counter(partner_rx[port], CountAssemblyOk);
  expected[3] = mts_mm_rx_counter(partner_rx[port], CountAssemblyError);
  expected[4] = mts_mm_rx_counter(partner_rx[port], CountSmdError);
  expected[5] = hold_from < 0 ? 0 : mts_gate_hold_count(port, hold_from, ptp_time());
  for (int i = 0; i < 6; i++) expected[i] -= mm_counter_base[port][i];
endfunction

// MAC merge counters of every port against the merge model and the line
task automatic mm_check_counters(longint hold_from = -1);
  for (int port = 0; port < NumPorts; port++) begin
    logic [31:0] value;
    longint expected[6];
    string names[6] = '{"MM_FRAG_TX", "MM_FRAG_RX", "MM_ASSEMBLY_OK", "MM_ASSEMBLY_ERROR",
                        "MM_SMD_ERROR", "MM_HOLD"};
    mm_expected_counts(port, hold_from, expected);
    for (int i = 0; i < 6; i++) begin
      apb_driver.read(switch_config.counter_register(port, CounterMmFirst + 16'(4 * i)), value);
      if (value != 32'(expected[i]))
        $error("port %0d %0s %0d, expected %0d", port, names[i], value, expected[i]);
    end
  end
endtask

task automatic mm_finish();
  int line_errors = 0;
  for (int port = 0; port < NumPorts; port++) begin
    line_errors += line_check[port].errors;
    $display("port %0d line: %0d express and %0d preemptible starts, %0d continuations, %0d verify, %0d respond, latest preemptible octet %0.1f ns into a hold",
             port, line_check[port].express_starts, line_check[port].preemptible_starts,
             line_check[port].continuations, line_check[port].verifies, line_check[port].responds,
             line_check[port].hold_worst / 1ns);
  end
  if (line_errors != 0) $error("%0d line check errors", line_errors);
endtask


// Reset values, read-back and refused verify times of every port's MAC merge registers, with the
// ports that the variant lacks reading as zero
task automatic test_mm_regs();
  logic [31:0] data;
  logic [31:0] refused[$] = '{32'd0, 32'(MmVerifyTimeMax + 1), 32'h100, 32'hFFFF_FFFF};
  logic [31:0] control = 32'(1 << MmVerifyDisable) | 32'(3 << MmAddFragSize);

  // Reset values
  for (int port = 0; port < NumPorts; port++) begin
    apb_driver.read(switch_config.port_register(port, PortMmControl), data);
    if (data !== 0) $error("port %0d MM_CTRL %08x at reset, expected 0", port, data);
    apb_driver.read(switch_config.port_register(port, PortMmVerifyTime), data);
    if (data !== MmVerifyTimeReset)
      $error("port %0d MM_VERIFY_TIME %0d at reset, expected %0d", port, data, MmVerifyTimeReset);
    apb_driver.read(switch_config.port_register(port, PortMmClassPreempt), data);
    if (data !== 0) $error("port %0d MM_CLASS_PREEMPT %08x at reset, expected 0", port, data);
    apb_driver.read(switch_config.port_register(port, PortMmStatus), data);
    if (data !== MmVerifyInitial)
      $error("port %0d MM_STATUS %08x at reset, expected INITIAL, inactive, a = 0", port, data);
    apb_driver.read(switch_config.port_register(port, PortMmHoldAdvance), data);
    if (data !== 32'(mm_hold_advance_spec(0, 0)))
      $error("port %0d MM_HOLD_ADVANCE %0d at reset, expected %0d", port, data,
             mm_hold_advance_spec(0, 0));
    apb_driver.read(switch_config.port_register(port, PortMmReleaseAdvance), data);
    if (data !== 32'(mm_release_advance_spec()))
      $error("port %0d MM_RELEASE_ADVANCE %0d at reset, expected %0d", port, data,
             mm_release_advance_spec());
    for (int offset = CounterMmFirst; offset <= CounterMmLast; offset += 4) begin
      apb_driver.read(RegCounterBase + 16'(port) * RegCounterStride + 16'(offset), data);
      if (data !== 0) $error("port %0d counter +%02x %0d at reset, expected 0", port, offset, data);
    end
  end

  // Read-back, with P_ENABLE clear or verify disabled so that no verify mPacket goes out
  for (int port = 0; port < NumPorts; port++) begin
    logic [15:0] time_register = switch_config.port_register(port, PortMmVerifyTime);
    apb_driver.write(switch_config.port_register(port, PortMmControl), control);
    apb_driver.read(switch_config.port_register(port, PortMmControl), data);
    if (data !== control) $error("port %0d MM_CTRL %08x, expected %08x", port, data, control);
    apb_driver.write(switch_config.port_register(port, PortMmControl),
                     control | 32'(1 << MmPEnable));
    apb_driver.read(switch_config.port_register(port, PortMmControl), data);
    if (data !== (control | 32'(1 << MmPEnable)))
      $error("port %0d MM_CTRL %08x with P_ENABLE", port, data);
    apb_driver.write(switch_config.port_register(port, PortMmControl), 0);

    apb_driver.write(switch_config.port_register(port, PortMmClassPreempt), 32'hFFFF_FF00 | port);
    apb_driver.read(switch_config.port_register(port, PortMmClassPreempt), data);
    if (data !== port) $error("port %0d MM_CLASS_PREEMPT %08x, expected %08x", port, data, port);
    apb_driver.write(switch_config.port_register(port, PortMmClassPreempt), 0);

    for (int index = 0; index < 2; index++) begin
      int value = index == 0 ? MmVerifyTimeMin : MmVerifyTimeMax;
      apb_driver.write(time_register, value);
      apb_driver.read(time_register, data);
      if (data !== value) $error("port %0d MM_VERIFY_TIME %0d, expected %0d", port, data, value);
    end
    foreach (refused[index]) begin
      apb_driver.write(time_register, refused[index], 1);
      apb_driver.read(time_register, data);
      if (data !== MmVerifyTimeMax)
        $error("port %0d MM_VERIFY_TIME %0d after refused %08x", port, data, refused[index]);
    end
    apb_driver.write(time_register, MmVerifyTimeReset);
  end

  // Ports above the variant's last
  for (int port = NumPorts; port < 8; port++) begin
    for (int offset = PortMmControl; offset <= PortMmReleaseAdvance; offset += 4) begin
      apb_driver.write(switch_config.port_register(port, 16'(offset)), 32'hFFFF_FFFF);
      apb_driver.write(switch_config.port_register(port, 16'(offset)), 0);
      apb_driver.read(switch_config.port_register(port, 16'(offset)), data);
      if (data !== 0) $error("absent port %0d register +%02x reads %08x", port, offset, data);
    end
  end
endtask


// Frames and PTP messages for the preemption tests. Classes 0 to 3 are preemptible and 4 to 7
// express in most tests, and the frames are tagged so that the PCP gives the class.
function automatic mts_frame_spec mm_frame(int egress, int length, int traffic_class, int fill);
  return make_frame(station(egress), length, traffic_class, 1, 8'(fill));
endfunction

// A PTP Sync of class 5 (tagged) or of the port default class 0 (untagged), padded to a length
function automatic mts_frame_spec mm_ptp(int egress, bit express, int sequence_id, int length = 0);
  mts_frame_spec spec = make_ptp(station(egress), 0, express, sequence_id, 64'(sequence_id * 1001));
  if (length > spec.data.size()) begin
    spec.data = spec.data[0:spec.data.size()-5];
    while (spec.data.size() < length - 4) spec.data.push_back(8'(spec.data.size()));
    append_fcs(spec.data);
  end
  return spec;
endfunction

// Express latency from the ingress end to the SFD on an idle line, per egress port
realtime calibration_low[NumPorts];
realtime calibration_high[NumPorts];

task automatic mm_calibrate();
  int first[NumPorts];
  for (int port = 0; port < NumPorts; port++) first[port] = scoreboard.out_sfd[port].size();
  for (int round = 0; round < 4; round++) begin
    for (int port = 0; port < NumPorts; port++)
      fork
        automatic int ingress = port;
        send(ingress, mm_frame(ingress ^ (NumPorts / 2), 64 + 61 * round, 4 + round, 200 + round));
      join_none
    wait fork;
    #(3us);
  end
  drain();
  for (int port = 0; port < NumPorts; port++) begin
    calibration_low[port] = 1s;
    calibration_high[port] = 0;
    for (int i = first[port]; i < scoreboard.out_sfd[port].size(); i++) begin
      realtime latency = scoreboard.out_sfd[port][i] - scoreboard.out_ingress_end[port][i];
      if (latency < calibration_low[port]) calibration_low[port] = latency;
      if (latency > calibration_high[port]) calibration_high[port] = latency;
    end
    $display("port %0d: express latency on an idle line %0.1f to %0.1f ns", port,
             calibration_low[port] / 1ns, calibration_high[port] / 1ns);
  end
endtask

// No express frame waits longer than B behind preemptible traffic. Frames start in commit order,
// so an express frame may start once it is through the switch (the idle line latency), the
// express frame ahead of it has left with its gap and the next preamble, and the preemptible
// frame committed last ahead of it has started, and then within B. Returns the worst wait.
function automatic realtime mm_check_blocking(int port, int first, ref realtime waits[$]);
  realtime worst = 0;
  realtime bound = mts_mm_blocking_bound(VARIANT, line_check[port].frag_size) * ByteTime +
      3 * PortPeriod;
  for (int i = first; i < scoreboard.out_sfd[port].size(); i++) begin
    realtime ready;
    realtime wait_time;
    realtime sfd = scoreboard.out_sfd[port][i];
    if (scoreboard.out_stream[port][i] != 0) continue;
    ready = scoreboard.out_ingress_end[port][i] + calibration_high[port];
    for (int j = first; j < scoreboard.out_sfd[port].size(); j++) begin
      realtime other = scoreboard.out_sfd[port][j];
      if (other >= sfd || j == i) continue;
      if (scoreboard.out_stream[port][j] != 0 && other > ready) ready = other;
      if (scoreboard.out_stream[port][j] == 0 &&
          scoreboard.out_end[port][j] + (20 + (VARIANT == 0 ? 0 : 7)) * ByteTime > ready)
        ready = scoreboard.out_end[port][j] + (20 + (VARIANT == 0 ? 0 : 7)) * ByteTime;
    end
    wait_time = sfd - ready;
    if (wait_time < 0) wait_time = 0;
    waits.push_back(wait_time);
    if (wait_time > worst) worst = wait_time;
    if (wait_time > bound)
      $error("port %0d: express frame %0d of %0d bytes waited %0.1f ns behind preemptible traffic, B allows %0.1f ns",
             port, i, scoreboard.out_length[port][i], wait_time / 1ns, bound / 1ns);
  end
  return worst;
endfunction

// Wire time of the copies of a port from copy first on against the ideal schedule of the same
// copies, in order of their ingress ends, each with its wire time and every cut with its cost
function automatic void mm_throughput(int port, int first, inout real ideal, inout real actual,
                                      inout int cuts);
  real ready[$];
  real wire_ns[$];
  int order[$];
  real free_at = 0;
  real start = -1;
  real first_start = 1.0e12;
  real last_end = 0;
  real cut_time = 0;
  int copies = scoreboard.out_sfd[port].size();
  for (int i = first; i < copies; i++) begin
    ready.push_back(scoreboard.out_ingress_end[port][i] / 1ns);
    wire_ns.push_back((VARIANT == 0 ? scoreboard.out_length[port][i] + 20 :
                    payload_wire_bytes(scoreboard.out_length[port][i])) * (ByteTime / 1ns));
    order.push_back(i - first);
    cuts += scoreboard.out_fragments[port][i] - 1;
    cut_time += (scoreboard.out_fragments[port][i] - 1) * CutCost * (ByteTime / 1ns);
    if (scoreboard.out_sfd[port][i] / 1ns < first_start) first_start = scoreboard.out_sfd[port][i] / 1ns;
    if (scoreboard.out_end[port][i] / 1ns > last_end) last_end = scoreboard.out_end[port][i] / 1ns;
  end
  order.sort(x) with (ready[x]);
  if ($test$plusargs("mm_dump"))
    for (int i = first; i < copies; i++)
      $display("port %0d copy %0d: stream %0d class %0d, %0d bytes in %0d fragments, ingress end %0.1f, SFD %0.1f, end %0.1f ns",
               port, i, scoreboard.out_stream[port][i], scoreboard.out_class[port][i],
               scoreboard.out_length[port][i], scoreboard.out_fragments[port][i],
               scoreboard.out_ingress_end[port][i] / 1ns, scoreboard.out_sfd[port][i] / 1ns,
               scoreboard.out_end[port][i] / 1ns);
  foreach (order[k]) begin
    real at = ready[order[k]] > free_at ? ready[order[k]] : free_at;
    if (k == 0) start = at;
    free_at = at + wire_ns[order[k]];
  end
  ideal += free_at + cut_time - start;
  actual += last_end - first_start + 19 * (ByteTime / 1ns);
endfunction

// Sorted values at a few quantiles, in ns
function automatic string mm_distribution(realtime values[$]);
  realtime sorted[$] = values;
  int count = sorted.size();
  sorted.sort();
  if (count == 0) return "none";
  return $sformatf("min %0.1f, median %0.1f, 90%% %0.1f, 99%% %0.1f, max %0.1f ns over %0d frames",
                   sorted[0] / 1ns, sorted[count/2] / 1ns, sorted[count*9/10] / 1ns,
                   sorted[count*99/100] / 1ns, sorted[count-1] / 1ns, count);
endfunction

// Verify answered on the even ports and ignored on the odd ones, a respond for every verify of
// the link partner, then frames through both kinds of port
task automatic test_mm_verify();
  logic [31:0] status;
  int fail_port = 1;
  bit wait_failed = $test$plusargs("verify_failed") && !$test$plusargs("verify_short");
  mm_start();
  learn_stations();
  for (int port = 0; port < NumPorts; port++) begin
    partner_answers[port] = port % 2 == 0;
    apb_driver.write(switch_config.port_register(port, PortMmVerifyTime), 1);
    mm_classes(port, 8'h0F);
  end
  for (int port = 0; port < NumPorts; port++) mm_config(port, 1, 0, port % 4, 0);
  #(20us);
  for (int port = 0; port < NumPorts; port++) begin
    mm_status(port, status);
    if (port % 2 == 0 && (status[2:0] != 3 || !status[4] || status[9:8] != 2'(port % 4)))
      $error("port %0d: MM_STATUS %08x after an answered verify, expected SUCCEEDED, active, a = %0d",
             port, status, port % 4);
    if (port % 2 == 1 && (status[2:0] != 2 || status[4]))
      $error("port %0d: MM_STATUS %08x with verify unanswered, expected VERIFYING, not active",
             port, status);
    if (line_check[port].verifies != 1)
      $error("port %0d: %0d verify mPackets in the first 20 us, expected 1", port,
             line_check[port].verifies);
    mm_status_taken(port, status);
  end

  // A respond for every verify from the link partner, in any verify state
  for (int port = 0; port < NumPorts; port++)
    fork
      automatic int index = port;
      partner_send(index, partner_special(KindVerify));
    join_none
  wait fork;
  #(5us);
  for (int port = 0; port < NumPorts; port++)
    if (line_check[port].responds != 1)
      $error("port %0d: %0d respond mPackets for one verify", port, line_check[port].responds);

  // Long class 0 frames cut by class 6 frames where preemption is active, whole elsewhere
  for (int port = 0; port < NumPorts; port++)
    fork
      automatic int ingress = port;
      for (int i = 0; i < 4; i++) begin
        send(ingress, mm_frame(ingress ^ 1, 1500, 0, 10 * i + ingress));
        send(ingress, mm_frame(ingress ^ 1, 64, 6, 10 * i + ingress + 5));
      end
    join_none
  wait fork;
  drain();

  // FAILED only after three verify times of 1 ms each, which make soak runs and make test leaves
  // out
  if (wait_failed) begin
    #(3.2ms);
    for (int port = 1; port < NumPorts; port += 2) begin
      mm_status(port, status);
      if (status[2:0] != 4 || status[4])
        $error("port %0d: MM_STATUS %08x three verify times unanswered, expected FAILED", port,
               status);
      if (line_check[port].verifies != 3)
        $error("port %0d: %0d verify mPackets, expected 3", port, line_check[port].verifies);
    end
  end
  mm_check_counters();
  mm_finish();
  check_cells_full();
endtask

// Express and preemptible frames at line rate with frequent cuts on every port, some of them sent
// preempted by the link partner, and PTP messages in both streams
task automatic test_mm_traffic();
  int frames = VARIANT == 0 ? 14 : 60;
  int first[NumPorts];
  int ptp_sent = 0;
  realtime waits[$];
  realtime latencies[$];
  realtime worst = 0;
  real ideal = 0;
  real actual = 0;
  int cuts = 0;
  mm_start();
  learn_stations();
  for (int port = 0; port < NumPorts; port++) begin
    mm_config(port, 1, 1, port % 4);
    mm_classes(port, 8'h0F);
  end
  stamp_poller_start();
  mm_calibrate();
  for (int port = 0; port < NumPorts; port++) first[port] = scoreboard.out_sfd[port].size();

  for (int port = 0; port < NumPorts; port++)
    fork
      automatic int ingress = port;
      automatic int egress = port ^ (NumPorts / 2);
      for (int i = 0; i < frames; i++) begin
        int length = 300 + (i * 397 + ingress * 131) % 1700;
        int express_length = 64 + (i * 53 + ingress * 29) % 200;
        int id = 1000 + 100 * ingress + i;
        mts_frame_spec preemptible = i % 5 == 4 ? mm_ptp(egress, 0, id, length) :
            mm_frame(egress, length, i % 4, i);
        mts_frame_spec express = i % 5 == 2 ? mm_ptp(egress, 1, id + 50) :
            mm_frame(egress, express_length, 4 + i % 4, i + 100);
        if (i % 5 == 4) ptp_sent++;
        if (i % 5 == 2) ptp_sent++;
        if (ingress % 2 == 0 && length > 400) begin
          mts_mpacket packets[$];
          int cut_at[$];
          cut_at.push_back(mts_mm_min_fragment(0) + (i * 37) % (length - 4 - 124));
          partner_frame(ingress, preemptible, 1, cut_at, packets);
          partner_send(ingress, packets[0]);
          partner_whole(ingress, express, 0, '{});
          for (int k = 1; k < packets.size(); k++) partner_send(ingress, packets[k]);
        end else begin
          send(ingress, preemptible);
          send(ingress, express);
        end
      end
    join_none
  wait fork;
  drain();

  for (int port = 0; port < NumPorts; port++) begin
    realtime port_worst = mm_check_blocking(port, first[port], waits);
    if (port_worst > worst) worst = port_worst;
    mm_throughput(port, first[port], ideal, actual, cuts);
    for (int i = first[port]; i < scoreboard.out_sfd[port].size(); i++)
      if (scoreboard.out_stream[port][i] == 0)
        latencies.push_back(scoreboard.out_sfd[port][i] - scoreboard.out_ingress_end[port][i]);
  end
  $display("make test-%0s: %0d cuts, throughput %0.4f of the ideal schedule with the cut costs",
           test_name, cuts, ideal / actual);
  $display("express latency, ingress end to SFD: %0s", mm_distribution(latencies));
  $display("express wait behind preemptible traffic: %0s, B %0d octet times at a = 0",
           mm_distribution(waits), mts_mm_blocking_bound(VARIANT, 0));
  if (ideal / actual < 0.999)
    $error("throughput %0.4f of the ideal schedule with the cut costs, expected at least 0.999",
           ideal / actual);
  if (cuts < NumPorts * frames / 4) $error("only %0d cuts in the run", cuts);
  mm_check_stamps(ptp_sent);
  mm_check_counters();
  mm_finish();
  check_cells_full();
endtask


// Every port with preemption active at one addFragSize, classes 0 to 3 preemptible
task automatic mm_all_active(int add_frag_size, int mask = 8'h0F);
  for (int port = 0; port < NumPorts; port++) begin
    mm_config(port, 1, 1, add_frag_size);
    mm_classes(port, mask);
  end
endtask

// Frame lengths on the line in octet times, preamble and SFD included
function automatic realtime mm_line_time(int octets);
  return octets * ByteTime;
endfunction

// Finding 15: a preemptible frame of the first fragment and the longest remainder that cannot be
// cut, cut by one express frame and met by a second express frame near the start of the
// remainder, at every addFragSize. The second one's wait is checked against B.
task automatic test_mm_block();
  int step = VARIANT == 0 ? 4 : 2;
  int trials = VARIANT == 0 ? 7 : 13;
  mm_start();
  learn_stations();
  mm_all_active(0);
  mm_calibrate();
  for (int size = 0; size < 4; size++) begin
    int first;
    int length = mts_mm_min_fragment(size) + 123 + 64 * size;
    realtime waits[$];
    realtime worst;
    int cut = 0;
    mm_all_active(size);
    first = scoreboard.out_sfd[0].size();
    for (int trial = 0; trial < trials; trial++) begin
      int offset = 168 + 64 * size - 8 + step * trial;
      fork
        send(1, mm_frame(0, length, 1, trial + 16 * size));
        begin
          #(mm_line_time(8 + length - 72) + 40ns);
          send(2, mm_frame(0, 64, 6, trial + 16 * size));
        end
        begin
          #(mm_line_time(8 + length - 72 + offset));
          send(3, mm_frame(0, 64, 7, trial + 16 * size));
        end
      join
      #(mm_line_time(8 + length) + 2us);
    end
    drain();
    worst = mm_check_blocking(0, first, waits);
    for (int i = first; i < scoreboard.out_sfd[0].size(); i++)
      if (scoreboard.out_stream[0][i] != 0 && scoreboard.out_fragments[0][i] == 2) cut++;
    $display("addFragSize %0d: %0d of %0d preemptible frames of %0d octets cut once, longest express wait %0.1f ns, B %0.1f ns",
             size, cut, trials, length, worst / 1ns,
             mts_mm_blocking_bound(VARIANT, size) * ByteTime / 1ns);
    if (cut != trials) $error("addFragSize %0d: %0d of %0d frames cut once", size, cut, trials);
  end
  mm_check_counters();
  mm_finish();
  check_cells_full();
endtask

// Finding 16: PTP event messages in both streams, preempted, preempting and sent preempted by the
// link partner, at every addFragSize, each correction exact against the timestamp FIFOs
task automatic test_mm_ptp();
  int sent = 0;
  int id = 2000;
  mm_start();
  learn_stations();
  stamp_poller_start();
  for (int size = 0; size < 4; size++) begin
    mm_all_active(size);
    for (int round = 0; round < 2; round++) begin
      fork
        send(1, mm_ptp(0, 0, id, 1200 + 200 * round));
        begin
          #(mm_line_time(1208 + 200 * round) + 150ns + round * 30 * ByteTime);
          send(2, mm_ptp(0, 1, id + 1));
        end
        begin
          mts_mpacket packets[$];
          int cuts[$];
          cuts.push_back(mts_mm_min_fragment(size) + 40 * round);
          partner_frame(3, mm_ptp(0, 0, id + 2, 900), 1, cuts, packets);
          partner_send(3, packets[0]);
          partner_whole(3, mm_ptp(0, 1, id + 3), 0, '{});
          partner_send(3, packets[1]);
        end
      join
      sent += 4;
      id += 4;
      #(mm_line_time(1500) + 2us);
    end
  end
  drain();
  mm_check_stamps(sent);
  mm_check_counters();
  mm_finish();
  check_cells_full();
endtask

// Hold list of a port: the hold set for the second half of every cycle
task automatic mm_hold_list(int port, longint cycle, output longint change);
  int gates[$] = '{8'hFF, 8'hFF, 8'hFF};
  int ops[$] = '{2, 1, 0};
  longint intervals[$] = '{cycle / 2, cycle / 4, cycle / 4};
  logic [31:0] low;
  logic [31:0] high;
  gate_list_ops(port, gates, ops, intervals, ptp_time() + 20_000, cycle);
  apb_driver.read(switch_config.gcl_register(port, GclChangeTimeLow), low);
  apb_driver.read(switch_config.gcl_register(port, GclChangeTimeHigh), high);
  change = longint'({high, low});
endtask

// Finding 17: holds inside the open windows of preemptible classes, with traffic in both streams
// and PTP messages in both, so the transmit stamps show that frames start in commit order
task automatic test_mm_hold();
  longint cycle = VARIANT == 0 ? 40_000 : 10_000;
  longint change;
  int frames = VARIANT == 0 ? 12 : 40;
  int sent = 0;
  logic [31:0] advance;
  logic [31:0] release_advance;
  mm_start();
  learn_stations();
  mm_all_active(0);
  stamp_poller_start();
  mm_hold_list(0, cycle, change);
  apb_driver.read(switch_config.port_register(0, PortMmHoldAdvance), advance);
  apb_driver.read(switch_config.port_register(0, PortMmReleaseAdvance), release_advance);
  $display("MM_HOLD_ADVANCE %0d ns, MM_RELEASE_ADVANCE %0d ns", advance, release_advance);
  wait_until_ptp(change + 100);
  fork
    for (int i = 0; i < frames; i++) begin
      send(1, i % 4 == 3 ? mm_ptp(0, 0, 3000 + i, 700 + 97 * i % 900) :
           mm_frame(0, 600 + (i * 211) % 1300, i % 4, i));
      if (i % 4 == 3) sent++;
    end
    for (int i = 0; i < frames; i++) begin
      send(2, i % 3 == 1 ? mm_ptp(0, 1, 3100 + i) : mm_frame(0, 64 + (i * 37) % 300, 4 + i % 4,
           i + 50));
      if (i % 3 == 1) sent++;
      #(mm_line_time(900));
    end
  join
  drain();
  mm_check_stamps(sent);
  mm_check_counters(change - 1);
  // The line check held every preemptible octet to the register's bound
  if (advance == 0 || release_advance == 0 || line_check[0].hold_bound < advance * 1ns)
    $error("MM_HOLD_ADVANCE %0d ns and MM_RELEASE_ADVANCE %0d ns were not the line check's bounds",
           advance, release_advance);
  $display("latest preemptible octet %0.1f ns after a hold boundary, %0d continuations after a release on an idle line, the latest %0.1f ns after it",
           line_check[0].hold_worst / 1ns, line_check[0].release_checks,
           line_check[0].release_worst / 1ns);
  mm_finish();
  check_cells_full();
endtask

// Finding 18: the preemption status of loaded class 2 flipped during a hold and in mid-frame,
// with its frames checked in order
task automatic test_mm_flip();
  longint cycle = VARIANT == 0 ? 40_000 : 10_000;
  longint change;
  longint hold;
  mm_start();
  learn_stations();
  mm_all_active(0);
  mm_hold_list(0, cycle, change);
  wait_until_ptp(change + 100);

  // During a hold: class 2 waits as preemptible, then moves to express
  hold = mts_gate_next_hold(0, ptp_time(), 10 * cycle);
  wait_until_ptp(hold + 200);
  scoreboard.mode[0] = ModeUnknown;
  for (int i = 0; i < 4; i++) send(1, mm_frame(0, 300 + 100 * i, 2, i));
  mm_classes(0, 8'h0B);
  drain();

  // In mid-frame: a class 2 frame on the line as express, then as preemptible under cuts
  fork
    for (int i = 0; i < 6; i++) send(1, mm_frame(0, 1500, 2, 10 + i));
    for (int i = 0; i < 12; i++) send(2, mm_frame(0, 64 + 13 * i, 6, 30 + i));
    begin
      #(mm_line_time(1508) + 1us);
      mm_classes(0, 8'h0F);
      #(mm_line_time(3000));
      mm_classes(0, 8'h0B);
      #(mm_line_time(3000));
      mm_classes(0, 8'h0F);
    end
  join
  drain();
  mm_status_taken(0, 32'h13);
  mm_check_counters(change - 1);
  mm_finish();
  check_cells_full();
endtask

// Finding 19: SMD-S and other mPackets with P_ENABLE clear, rejected and broken starts while
// assembling, then PTP messages in both streams with exact corrections
task automatic test_mm_smd();
  mts_mpacket packets[$];
  mts_mpacket broken[$];
  mts_mpacket unknown = new();
  int cuts[$];
  int sent = 0;
  mm_start();
  learn_stations();
  stamp_poller_start();
  mm_config(0, 1, 1, 0);
  mm_classes(0, 8'h0F);

  // P_ENABLE clear at port 1: every mPacket but SMD-E is an SMD error
  partner_whole(1, mm_ptp(0, 0, 4000, 200), 1, '{});
  partner_whole(1, mm_frame(0, 300, 0, 1), 1, '{});
  cuts.push_back(100);
  partner_whole(1, mm_frame(0, 400, 0, 2), 1, cuts);
  partner_send(1, partner_special(KindVerify));
  partner_whole(1, mm_ptp(0, 1, 4001), 0, '{});
  sent++;
  #(5us);

  // P_ENABLE set: a start behind a first fragment, a continuation of the wrong frame count and
  // one with no frame under assembly, an unknown SMD, each followed by a good frame
  mm_config(1, 1, 1, 0);
  partner_frame(1, mm_frame(0, 600, 1, 3), 1, cuts, broken);
  partner_send(1, broken[0]);
  partner_whole(1, mm_frame(0, 500, 1, 4), 1, '{});
  partner_send(1, broken[1]);
  partner_frame(1, mm_frame(0, 600, 2, 5), 1, cuts, packets);
  partner_send(1, packets[0]);
  packets[1].octets[6] = 8'(mts_mm_smd(KindContinue, partner_frame_count[1] + 1));
  partner_send(1, packets[1]);
  partner_whole(1, mm_frame(0, 250, 3, 6), 1, '{});
  repeat (7) unknown.octets.push_back(8'h55);
  unknown.octets.push_back(8'h12);
  repeat (64) unknown.octets.push_back(8'h00);
  partner_send(1, unknown);
  partner_whole(1, mm_frame(0, 250, 3, 7), 1, '{});
  #(5us);

  // PTP in both streams, the preemptible ones whole and cut
  for (int i = 0; i < 4; i++) begin
    int ptp_cuts[$];
    if (i % 2 == 1) ptp_cuts.push_back(mts_mm_min_fragment(0) + 17 * i);
    partner_frame(1, mm_ptp(0, 0, 4010 + i, 300 + 200 * i), 1, ptp_cuts, packets);
    partner_send(1, packets[0]);
    if (packets.size() > 1) begin
      partner_whole(1, mm_ptp(0, 1, 4020 + i), 0, '{});
      partner_send(1, packets[1]);
    end else partner_whole(1, mm_ptp(0, 1, 4020 + i), 0, '{});
    sent += 2;
    #(3us);
  end
  drain();
  mm_check_stamps(sent);
  mm_check_counters();
  mm_finish();
  check_cells_full();
endtask


// Verify of one port answered by the link partner, until SUCCEEDED
task automatic mm_verify_port(int port, string when);
  logic [31:0] status;
  int polls = 0;
  partner_answers[port] = 1;
  mm_config(port, 1, 0, 0, 0);
  do begin
    #(500ns);
    mm_status(port, status);
  end while (status[2:0] != 3 && ++polls < 100);
  if (status[2:0] != 3 || !status[4]) $error("port %0d %0s: MM_STATUS %08x, expected SUCCEEDED and active", port, when, status);
  mm_status_taken(port, status);
endtask

// Each domain's reset alone with preemption on: the transmit reset of port 0 in mid-fragment,
// the receive reset of port 2 in mid-reassembly and the core reset under preempted traffic,
// each with an access in the first cycle after it ends and verify restarting after the port
// resets
task automatic test_mm_resets();
  logic [31:0] value;
  bit refused;
  int verifies;
  mts_mpacket packets[$];
  int cuts[$];
  mm_start();
  learn_stations();
  mm_all_active(0);
  mm_verify_port(0, "before the transmit reset");
  mm_verify_port(2, "before the receive reset");

  // Transmit reset of port 0 while a preemptible frame is in its continuation
  verifies = line_check[0].verifies;
  fork
    for (int i = 0; i < 3; i++) send(1, mm_frame(0, 1800, i, 1 + i));
    for (int i = 0; i < 6; i++) begin
      #(mm_line_time(1300));
      send(3, mm_frame(0, 64, 6, 10 + i));
    end
    begin
      int seen = line_check[0].continuations;
      wait (line_check[0].continuations > seen);
      @(posedge (VARIANT == 0 ? gmii_tx_en[0] : xgmii_txc[0][0]));
      repeat (40) @(posedge tx_clk[0]);
      scoreboard.mode[0] = ModeUnknown;
      scoreboard.tx_reset_begin(0);
      mts_tx_reset(0, 1);
      tx_rst_n[0] = 1'b0;
    end
  join
  repeat (2000) @(posedge tx_clk[0]);
  @(posedge tx_clk[0]);
  tx_rst_n[0] <= 1'b1;
  mts_tx_reset(0, 0);
  mm_status(0, value);
  if (value[4]) $error("port 0: MM_STATUS %08x active in the first access after the transmit reset", value);
  #(1us);
  scoreboard.link_is_down[0] = 0;
  mm_verify_port(0, "after the transmit reset");
  if (line_check[0].verifies == verifies)
    $error("port 0: no verify mPacket after the transmit reset");
  for (int i = 0; i < 4; i++) begin
    send(1, mm_frame(0, 900, i, 20 + i));
    send(3, mm_frame(0, 80, 5, 30 + i));
  end
  drain();

  // Receive reset of port 2 in the continuation of a preemptible frame; the frame under assembly
  // is dropped as a receive error, a frame from the first cycle after the release is ignored, and
  // the continuation of the lost frame finds no frame under assembly
  verifies = line_check[2].verifies;
  cuts.push_back(300);
  partner_frame(2, mm_frame(0, 1200, 1, 40), 1, cuts, packets);
  partner_send(2, packets[0]);
  partner_whole(2, mm_frame(0, 64, 6, 41), 0, '{});
  fork
    begin
      mts_frame frame = new();
      frame.data = packets[1].octets;
      if (VARIANT == 0) gmii_driver[2].send_packet(frame);
      else xgmii_driver[2].send_packet(frame);
    end
    begin
      repeat (100) @(posedge rx_clk[2]);
      rx_rst_n[2] = 1'b0;
      mts_rx_cut(2, 0);
    end
  join
  repeat (200) @(posedge rx_clk[2]);
  @(posedge rx_clk[2]);
  rx_rst_n[2] <= 1'b1;
  send(2, mm_frame(0, 64, 6, 42), 0, -1, 1);
  repeat (100) @(posedge rx_clk[2]);
  partner_send(2, packets[1]);
  partner_whole(2, mm_frame(0, 700, 1, 43), 1, cuts);
  mm_verify_port(2, "after the receive reset");
  if (line_check[2].verifies == verifies)
    $error("port 2: no verify mPacket after the receive reset");
  drain();

  // Core reset under preempted traffic from every link partner. The partners send nothing after
  // the mPacket on the line at the reset, so no old frame meets the new traffic. The senders are
  // children of the first branch, so that branch waits for them itself.
  partner_stopped = 0;
  fork
    begin
      for (int port = 0; port < NumPorts; port++)
        fork
          automatic int ingress = port;
          for (int i = 0; i < 4 && !partner_stopped; i++) begin
            mts_mpacket frame_packets[$];
            int frame_cuts[$];
            frame_cuts.push_back(200 + 50 * i);
            partner_frame(ingress, mm_frame(ingress ^ 1, 900, i, 50 + i), 1, frame_cuts,
                          frame_packets);
            foreach (frame_packets[j])
              if (!partner_stopped) partner_send(ingress, frame_packets[j]);
            if (!partner_stopped)
              partner_whole(ingress, mm_frame(ingress ^ 1, 70, 7, 60 + i), 0, '{});
          end
        join_none
      wait fork;
    end
    begin
      #(mm_line_time(1500));
      rst_n = 1'b0;
      partner_stopped = 1;
      for (int port = 0; port < NumPorts; port++) begin
        scoreboard.ignore_before[port] = 1s;
        line_check[port].checks = 0;
      end
      scoreboard.predict_after = 1s;
      // MM_CTRL returns to 0, so the port side sees P_ENABLE clear
      for (int port = 0; port < NumPorts; port++) begin
        partner_enabled[port] = 0;
        mts_mm_rx_enable(partner_rx[port], 0);
        partner_collect(port, $realtime, $realtime);
        partner_answers[port] = 0;
      end
      repeat (30) @(posedge clk);
      scoreboard.forget_all();
      mts_model_core_reset();
      mts_gate_clear();
      for (int port = 0; port < NumPorts; port++) begin
        scoreboard.class_preempt_written(port, 0);
        line_check[port].abort();
      end
      rst_n <= 1'b1;
      // Its setup phase falls in the core reset, so the read is refused (Resets)
      apb_driver.access(0, switch_config.port_register(1, PortMmControl), 0, value, refused);
      if (!refused || value != 0)
        $error("MM_CTRL %08x, pslverr %0d in the first access after the core reset", value,
               refused);
      apb_driver.read(switch_config.port_register(1, PortMmControl), value);
      if (value != 0) $error("MM_CTRL %08x in the second access after the core reset", value);
    end
  join
  for (int port = 0; port < NumPorts; port++) partner_starts[port].delete();
  #(5us);

  // The counters restart at the reset. The base is taken once the lines are idle, because the
  // line check counts a continuation cut by the reset only at its aborted end.
  for (int port = 0; port < NumPorts; port++) begin
    longint counts[6];
    mm_counter_base[port] = '{0, 0, 0, 0, 0, 0};
    mm_expected_counts(port, -1, counts);
    mm_counter_base[port] = counts;
  end
  for (int port = 0; port < NumPorts; port++) begin
    mm_status(port, value);
    if (value != MmVerifyInitial) $error("port %0d: MM_STATUS %08x after the core reset", port, value);
    mm_status_taken(port, value);
  end
  wait_init();
  for (int port = 0; port < NumPorts; port++) begin
    scoreboard.ignore_before[port] = $realtime;
    line_check[port].checks = 1;
  end
  scoreboard.predict_after = $realtime;
  calibrate_ptp();
  learn_stations();
  mm_all_active(1);
  for (int port = 0; port < NumPorts; port++)
    fork
      automatic int ingress = port;
      for (int i = 0; i < 3; i++) begin
        int frame_cuts[$];
        frame_cuts.push_back(150 + 70 * i);
        partner_whole(ingress, mm_frame(ingress ^ 1, 1000, i, 70 + i), 1, frame_cuts);
        send(ingress, mm_frame(ingress ^ 1, 90, 6, 80 + i));
      end
    join_none
  wait fork;
  drain();
  mm_check_counters();
  mm_finish();
  check_cells_full();
endtask

// Start of a frame on the line from its SFD time as the monitors take it. The merge monitor of
// the payload variant takes the SFD time at the /S/ word.
function automatic realtime mm_line_start(realtime sfd);
  return VARIANT == 0 ? sfd - 7 * ByteTime : sfd;
endfunction

function automatic longint mm_ptp_at(realtime at);
  return longint'(at / 1ns) + scoreboard.ptp_offset;
endfunction

// Every whole frame of a class that was preemptible from its arrival to its start, on a port with
// a hold in its list, starts while the hold is clear and ends by the next Set-And-Hold-MAC
// boundary, whether or not preemption is active (Fit rule with preemption). A cut frame may run
// on into a hold, and a frame whose class changed stream in that span is left out.
function automatic int mm_check_hold_windows();
  int checked = 0;
  for (int port = 0; port < NumPorts; port++) begin
    if (!scoreboard.hold_list[port]) continue;
    foreach (scoreboard.out_sfd[port][i]) begin
      realtime start = mm_line_start(scoreboard.out_sfd[port][i]);
      longint start_ptp = mm_ptp_at(start);
      longint end_ptp = mm_ptp_at(scoreboard.out_end[port][i]);
      int traffic_class = scoreboard.out_class[port][i];
      longint hold;
      if (scoreboard.out_fragments[port][i] > 1) continue;
      if (scoreboard.class_streams(port, traffic_class, scoreboard.out_ingress_end[port][i],
                                   start) != 2)
        continue;
      checked++;
      hold = mts_gate_hold_since(port, start_ptp, 100_000_000);
      if (hold >= 0) begin
        $error("port %0d class %0d: frame of a preemptible class starts at PTP %0d ns in the hold set at %0d ns",
               port, traffic_class, start_ptp, hold);
        scoreboard.errors++;
        continue;
      end
      hold = mts_gate_next_hold(port, start_ptp, end_ptp - start_ptp);
      if (hold >= 0) begin
        $error("port %0d class %0d: frame of a preemptible class from PTP %0d to %0d ns ends %0d ns past the Set-And-Hold-MAC boundary at %0d ns",
               port, traffic_class, start_ptp, end_ptp, end_ptp - hold, hold);
        scoreboard.errors++;
      end
    end
  end
  return checked;
endfunction

// Index of the first copy of a class sent on a port from copy first on, -1 if none
function automatic int mm_copy_of(int port, int traffic_class, int first);
  for (int i = first; i < scoreboard.out_class[port].size(); i++)
    if (scoreboard.out_class[port][i] == traffic_class) return i;
  return -1;
endfunction

// Frame x_frame from ingress to port, sent to end about lead ns before the next hold boundary
// (returned in hold), where delay is the time from a send to the end of such a frame on an idle
// line. In the first core cycle that sees its first octet on the line, MM_CLASS_PREEMPT of the
// port is written with mask and frame moving starts on the receive line of port mover.
task automatic mm_change_behind(int port, int ingress, int mover, mts_frame_spec x_frame,
                                mts_frame_spec moving, int mask, longint lead, realtime delay,
                                output longint hold);
  hold = mts_gate_next_hold(port, ptp_time() + lead + longint'(delay / 1ns) + 2_000, 1_000_000);
  if (hold < 0) $fatal(1, "port %0d: no hold boundary ahead", port);
  wait_until_ptp(hold - lead - longint'(delay / 1ns));
  fork
    send(ingress, x_frame);
    begin
      do @(posedge clk); while (!tx_line_starts(port));
      fork
        mm_classes(port, mask);
        send(mover, moving);
      join
    end
  join
  drain();
endtask

// A class that changes stream next to a hold while preemption is not active. Forward: class 2
// becomes preemptible while express frame X (class 3) is on the line, and its frame P arrives
// and waits for the move at X's end. X ends so close to the hold that P cannot end before it from
// X's end, so P must wait for the release. Reverse: class 2 becomes express again while
// preemptible frame X2 (class 1) is on the line, and its frame Q arrives behind X2. Q is then
// checked against its close time alone, so it leaves after X2 without waiting for the release
// and may run into the hold.
task automatic test_mm_stream_change_hold();
  int port = 0;
  longint cycle = VARIANT == 0 ? 90_000 : 10_000;
  int gates[$] = '{8'hFF, 8'hFF, 8'hFF};
  int ops[$] = '{0, 1, 2};
  longint intervals[$] = '{40_000, 20_000, 30_000};
  int p_length = VARIANT == 0 ? 1500 : 900;
  int q_length = 1500;
  longint lead = VARIANT == 0 ? 6_100 : 500;
  longint reverse_lead = VARIANT == 0 ? 6_100 : 900;
  realtime egress_latency_max = VARIANT == 0 ? 512ns : 256ns;
  realtime pre_release_extra = VARIANT == 0 ? 511ns : 256ns;
  bit [47:0] second_station = 48'h0A00_0000_0100 | 48'(port + 1);
  realtime delay;
  realtime called;
  realtime allowance;
  longint hold;
  longint release_at;
  longint x_end;
  longint p_start;
  longint p_end;
  longint q_start;
  longint q_end;
  int seen;
  int x_index;
  int p_index;
  int q_index;
  int checked;
  if (VARIANT != 0) intervals = '{5_000, 2_000, 3_000};
  mm_start();
  switch_config.fdb_insert(station(port), 0, 1 << port);
  switch_config.fdb_insert(second_station, 0, 1 << port);

  gate_list_ops(port, gates, ops, intervals, ptp_time() + 12_000, cycle);

  // Send to line end of a 2,000-byte express frame, from a 64-byte one before the list runs.
  // Both are stored before they are forwarded, so the longer one takes its extra octets twice.
  seen = scoreboard.out_end[port].size();
  called = $realtime;
  send(port + 2, mm_frame(port, 64, 3, 1));
  while (scoreboard.out_end[port].size() == seen) @(posedge clk);
  delay = scoreboard.out_end[port][seen] - called + 2 * (2000 - 64) * ByteTime;

  // Forward: class 2 to the preemptible stream behind X
  seen = scoreboard.out_end[port].size();
  mm_change_behind(port, port + 2, port + 1, mm_frame(port, 2000, 3, 2),
                   make_frame(second_station, p_length, 2, 1, 8'd3), 8'h04, lead, delay, hold);
  x_index = mm_copy_of(port, 3, seen);
  p_index = mm_copy_of(port, 2, seen);
  if (x_index < 0 || p_index < 0) $fatal(1, "port %0d: X or P not sent", port);
  x_end = mm_ptp_at(scoreboard.out_end[port][x_index]);
  p_start = mm_ptp_at(mm_line_start(scoreboard.out_sfd[port][p_index]) - PortPeriod);
  p_end = mm_ptp_at(scoreboard.out_end[port][p_index]);
  release_at = mts_gate_release_before(port, hold + cycle - 1, cycle);

  // P commits no earlier than X's end, so from there it cannot end before the hold. Once the
  // release reaches selection after GATE_LATENCY and the hold register, P fits against the next
  // hold and leaves within EGRESS_LATENCY_MAX from T_P, which is PRE_RELEASE_EXTRA later, with a
  // core cycle for the boundary, one for the late placement and nine quiet cycles. P's start is
  // taken a transmit cycle ahead of the monitor's edge, the earliest its first octet can be seen.
  if (hold - x_end <= 0 ||
      hold - x_end >= ((p_length + 20) * ByteTime + pre_release_extra) / 1ns) begin
    $error("X ended %0d ns before the hold at PTP %0d ns, so P could fit ahead of it",
           hold - x_end, hold);
    scoreboard.errors++;
  end
  if (scoreboard.out_ingress_end[port][p_index] >= scoreboard.out_end[port][x_index]) begin
    $error("P arrived after X ended, so it never waited for its class to move");
    scoreboard.errors++;
  end
  allowance = (GateLatency + 1 + 1 + 1 + 9) * CorePeriod + egress_latency_max + pre_release_extra;
  $display("forward: X ends %0d ns before the hold at PTP %0d ns, P runs from %0d to %0d ns, release at %0d ns, expected start %0d to %0d ns",
           hold - x_end, hold, p_start, p_end, release_at, release_at,
           release_at + longint'(allowance / 1ns));
  if (p_start < release_at || p_start > release_at + longint'(allowance / 1ns)) begin
    $error("P started at PTP %0d ns, expected after the release at %0d ns and within %0.1f ns of it",
           p_start, release_at, allowance / 1ns);
    scoreboard.errors++;
  end

  // Reverse: class 2 back to the express stream behind preemptible X2 of class 1
  mm_classes(port, 8'h06);
  seen = scoreboard.out_end[port].size();
  mm_change_behind(port, port + 2, port + 1, mm_frame(port, 2000, 1, 4),
                   make_frame(second_station, q_length, 2, 1, 8'd5), 8'h02, reverse_lead, delay,
                   hold);
  x_index = mm_copy_of(port, 1, seen);
  q_index = mm_copy_of(port, 2, seen);
  if (x_index < 0 || q_index < 0) $fatal(1, "port %0d: X2 or Q not sent", port);
  x_end = mm_ptp_at(scoreboard.out_end[port][x_index]);
  q_start = mm_ptp_at(mm_line_start(scoreboard.out_sfd[port][q_index]));
  q_end = mm_ptp_at(scoreboard.out_end[port][q_index]);
  if (hold - x_end <= 0 || hold - x_end >= (q_length + 20) * ByteTime / 1ns) begin
    $error("X2 ended %0d ns before the hold at PTP %0d ns, so Q could fit ahead of it",
           hold - x_end, hold);
    scoreboard.errors++;
  end
  if (scoreboard.out_ingress_end[port][q_index] >= scoreboard.out_end[port][x_index]) begin
    $error("Q arrived after X2 ended, so it never waited for its class to move");
    scoreboard.errors++;
  end
  $display("reverse: X2 ends %0d ns before the hold at PTP %0d ns, Q runs from %0d to %0d ns",
           hold - x_end, hold, q_start, q_end);
  if (q_start < x_end || q_start >= hold) begin
    $error("Q started at PTP %0d ns, expected after X2 ended at %0d ns and before the hold at %0d ns",
           q_start, x_end, hold);
    scoreboard.errors++;
  end

  checked = mm_check_hold_windows();
  $display("%0d frames of preemptible classes checked against the hold windows", checked);
  if (checked < 2) begin
    $error("only %0d frames of preemptible classes checked", checked);
    scoreboard.errors++;
  end
  mm_finish();
  check_cells_full();
endtask

task automatic run_mm_test(string name, output bit found);
  found = 1;
  case (name)
    "mm_regs": test_mm_regs();
    "mm_verify": test_mm_verify();
    "mm_traffic": test_mm_traffic();
    "mm_block": test_mm_block();
    "mm_ptp": test_mm_ptp();
    "mm_hold": test_mm_hold();
    "mm_flip": test_mm_flip();
    "mm_smd": test_mm_smd();
    "mm_resets": test_mm_resets();
    "mm_stream_change_hold": test_mm_stream_change_hold();
    default:   found = 0;
  endcase
endtask
