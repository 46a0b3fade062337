// Top-level tests of uncorrectable RAM errors and of every drop reason, selected by +test=NAME

import "DPI-C" function void mts_fdb_poison(
  longint address,
  int vid
);
import "DPI-C" function void mts_stream_poison(int stream);
import "DPI-C" function void mts_rx_flushed(int port);
import "DPI-C" function void mts_ecc_read(
  int ram,
  int uncorrectable
);
import "DPI-C" function void mts_flush_done();
import "DPI-C" function longint mts_flush_count();
import "DPI-C" function longint mts_flush_lost();
import "DPI-C" function int mts_int_status();
import "DPI-C" function void mts_int_clear(int bits);
import "DPI-C" function int mts_flush_whole(
  int ram,
  int port,
  int traffic_class,
  int position
);

// Registers
localparam logic [15:0] RegControl = 16'h0010;
localparam logic [15:0] RegFdbIndex = 16'h020C;
localparam int FdbReadIndex = 4;
localparam int FdbStatusDouble = 3;
localparam int StreamStatusDouble = 1;
localparam int StreamReadCommand = 2;

// Protected RAMs and the interrupt sources that these tests follow
localparam int EccBuffer = 0;
localparam int EccLink = 1;
localparam int EccFrameInfo = 2;
localparam int EccRefcount = 3;
localparam int EccDescriptor = 4;
localparam int EccFdb = 5;
localparam int EccStream = 6;
localparam int EccRams = 7;
localparam int ErrorInterrupts = 32'h0000_0006;
localparam int FollowedInterrupts = 32'h0000_0007;
localparam string EccRamName[EccRams] = '{
    "BUFFER",
    "LINK",
    "FRAME_INFO",
    "REFCOUNT",
    "DESCRIPTOR",
    "FDB",
    "STREAM"
};

localparam int FlushMax = 2048;
localparam int BufferWordBytes = VARIANT == 0 ? 8 : 32;

// Held runs: frames from port 0 wait behind closed gates, and the error sits in one of them
localparam int HeldRunFrames = 5;
localparam int HeldRunFaulty = 2;
localparam int HeldRunLength = 600;
localparam longint HeldRunClosed = VARIANT == 0 ? 60_000 : 20_000;

// Frames aborted on the line, seen by a monitor of our own beside the scoreboard's. It runs in a
// process of its own, so a test's wait fork never waits for it.
mts_frame tapped[MaxPorts][$];
bit tap_wanted;

task automatic run_abort_tap();
  for (int port = 0; port < NumPorts; port++) begin
    automatic int index = port;
    automatic int pcap = mts_pcap_open($sformatf("%0s/port%0d_tap.pcap", out_dir, port));
    if (pcap < 0) $fatal(1, "cannot write the tap pcap files in %0s", out_dir);
    if (VARIANT == 0) begin
      automatic mts_gmii_monitor monitor = new(gmii_tx_vif[index], index, pcap);
      fork
        monitor.run();
        forever begin
          mts_frame frame;
          monitor.received.get(frame);
          if (frame.error) tapped[index].push_back(frame);
        end
      join_none
    end else begin
      automatic mts_xgmii_monitor monitor = new(xgmii_tx_vif[index], index, pcap);
      fork
        monitor.run();
        forever begin
          mts_frame frame;
          monitor.received.get(frame);
          if (frame.error) tapped[index].push_back(frame);
        end
      join_none
    end
  end
endtask

initial begin
  wait (tap_wanted);
  run_abort_tap();
end

task automatic start_abort_tap();
  tap_wanted = 1;
  @(posedge clk);
endtask

function automatic void tap_clear();
  for (int port = 0; port < MaxPorts; port++) tapped[port].delete();
endfunction

function automatic bit [31:0] frame_fcs(const ref byte unsigned data[$]);
  int length = data.size();
  return {data[length-1], data[length-2], data[length-3], data[length-4]};
endfunction

// A copy sent aborted for an uncorrectable buffer read: its bytes with the inverse of its FCS.
// A flipped buffer word may change the data of that one word (word_bytes), and the FCS is then
// the inverse of the one over the bytes as sent.
function automatic bit aborted_copy(const ref byte unsigned expected[$],
                                    const ref byte unsigned seen[$], input int word_bytes);
  int length = expected.size();
  int first = -1;
  int last = -1;
  bit [31:0] fcs;
  if (seen.size() != length || length < 64) return 0;
  for (int i = 0; i < length - 4; i++)
  if (seen[i] != expected[i]) begin
    if (first < 0) first = i;
    last = i;
  end
  if (first >= 0 && (word_bytes == 0 || last - first >= word_bytes)) return 0;
  fcs = frame_fcs(seen);
  return fcs == ~ethernet_crc(
      expected, length - 4
  ) || first >= 0 && fcs == ~ethernet_crc(
      seen, length - 4
  );
endfunction

// A copy cut by a flush: a prefix of the copy, then eight zero bytes, or fewer where the whole
// copy ends ahead of its FCS sooner, then the inverse of the FCS over the bytes sent. The prefix
// may itself end in zero bytes, so every split that the rule allows is tried.
function automatic bit flush_cut_copy(const ref byte unsigned expected[$],
                                      const ref byte unsigned seen[$]);
  int whole_end = expected.size() - 4;
  int length = seen.size() - 4;
  if (length < 0 || length > whole_end) return 0;
  if (frame_fcs(seen) != ~ethernet_crc(seen, length)) return 0;
  for (int kept = length; kept >= 0 && kept >= length - 8; kept--) begin
    bit match = length - kept == (whole_end - kept < 8 ? whole_end - kept : 8);
    for (int i = 0; i < kept && match; i++) if (seen[i] != expected[i]) match = 0;
    for (int i = kept; i < length && match; i++) if (seen[i] != 8'h00) match = 0;
    if (match) return 1;
  end
  return 0;
endfunction

// Tapped frames of an uncorrectable buffer read, each retired against the copy it stands for
task automatic settle_aborted(int word_bytes, output int settled[MaxPorts]);
  for (int port = 0; port < NumPorts; port++) begin
    settled[port] = 0;
    foreach (tapped[port][k]) begin
      bit found = 0;
      for (int traffic_class = NumClasses - 1; traffic_class >= 0 && !found; traffic_class--)
      for (int i = 0; i < scoreboard.expected[port][traffic_class].size() && !found; i++) begin
        mts_expected copy = scoreboard.expected[port][traffic_class][i];
        if (!aborted_copy(copy.data, tapped[port][k].data, word_bytes)) continue;
        mts_copy_retire(copy.handle, RetireAborted);
        scoreboard.expected[port][traffic_class].delete(i);
        found = 1;
      end
      if (found) settled[port]++;
      else begin
        $error("port %0d: aborted frame matches no copy %s", port, tapped[port][k].describe());
        scoreboard.errors++;
      end
    end
  end
  tap_clear();
endtask

// Tapped frames of a flush, each a cut copy still waiting in the scoreboard
task automatic settle_flush_cuts(output int cuts[MaxPorts]);
  for (int port = 0; port < NumPorts; port++) begin
    cuts[port] = 0;
    foreach (tapped[port][k]) begin
      bit found = 0;
      for (int traffic_class = 0; traffic_class < NumClasses && !found; traffic_class++)
      foreach (scoreboard.expected[port][traffic_class][i])
      if (flush_cut_copy(scoreboard.expected[port][traffic_class][i].data, tapped[port][k].data))
        found = 1;
      if (found) cuts[port]++;
      else begin
        $error("port %0d: frame aborted by the flush is no cut copy %s", port,
               tapped[port][k].describe());
        scoreboard.errors++;
      end
    end
  end
  tap_clear();
endtask

// Error counters, flush counters, the followed interrupt bits and the irq pin against the model
task automatic check_error_state(string step);
  logic [31:0] value;
  int expected_status;
  for (int ram = 0; ram < EccRams; ram++) begin
    apb_driver.read(RegEccCorrected + RegEccStride * 16'(ram), value);
    if (value != 32'(mts_ram_single(ram)))
      $error(
          "%0s: %0s ECC_CORRECTED %0d, model %0d", step, EccRamName[ram], value, mts_ram_single(ram)
      );
    apb_driver.read(RegEccUncorrected + RegEccStride * 16'(ram), value);
    if (value != 32'(mts_ram_double(ram)))
      $error(
          "%0s: %0s ECC_UNCORRECTED %0d, model %0d",
          step,
          EccRamName[ram],
          value,
          mts_ram_double(
              ram
          )
      );
  end
  apb_driver.read(RegFlushCount, value);
  if (value != 32'(mts_flush_count()))
    $error("%0s: FLUSH_COUNT %0d, model %0d", step, value, mts_flush_count());
  apb_driver.read(RegFlushLost, value);
  if (value != 32'(mts_flush_lost()))
    $error("%0s: FLUSH_LOST %0d, model %0d", step, value, mts_flush_lost());
  expected_status = mts_int_status();
  apb_driver.read(RegIntStatus, value);
  if ((value & FollowedInterrupts) != 32'(expected_status))
    $error(
        "%0s: INT_STATUS %03x, model %03x in bits 2:0",
        step,
        value & FollowedInterrupts,
        expected_status
    );
  @(posedge clk);
  if (irq !== ((expected_status & ErrorInterrupts) != 0))
    $error(
        "%0s: irq %b with INT_STATUS %03x and INT_MASK %03x",
        step,
        irq,
        expected_status,
        ErrorInterrupts
    );

  // Clear the bits, and irq falls a cycle after INT_STATUS
  apb_driver.write(RegIntStatus, FollowedInterrupts);
  mts_int_clear(FollowedInterrupts);
  repeat (2) @(posedge clk);
  if (irq !== 1'b0) $error("%0s: irq %b after the error interrupts were cleared", step, irq);
endtask

// Error tests run without scrubbing, so that every read of a bad table word is one that the
// traffic or a command makes. The scoreboard's gate check is off, because an aborted copy holds
// the line without passing through the scoreboard, which then takes the next copy as held back.
task automatic error_setup();
  learn_stations();
  scoreboard.check_gates = 0;
  start_abort_tap();
  apb_driver.write(RegControl, 0);
  apb_driver.write(RegIntStatus, 32'h7FF);
  apb_driver.write(RegIntMask, ErrorInterrupts);
  mts_tb_probe_pkg::tracking = 1;
endtask

// A key whose FDB set no other key of the test uses
bit error_set_used[128];

function automatic bit [47:0] unused_key(bit [47:0] from);
  bit [47:0] key = from;
  for (int port = 0; port < NumPorts; port++)
  error_set_used[mts_fdb_hash(longint'(station(port)), 0)] = 1;
  error_set_used[mts_fdb_hash(longint'(48'hFFFF_FFFF_FFFF), 0)] = 1;
  while (error_set_used[mts_fdb_hash(longint'(key), 0)]) key++;
  error_set_used[mts_fdb_hash(longint'(key), 0)] = 1;
  return key;
endfunction

// Two bits of one word at an upset site, so the word is uncorrectable
task automatic double_flip(int site, int address);
  bit done;
  upset_flip(site, address, 0, done);
  if (!done) $fatal(1, "no hierarchical path for upset site %0s", UpsetSite[site].name);
  upset_flip(site, address, 1, done);
endtask

task automatic double_probe_flip(int probe, int address);
  probe_flip(probe, address, 0);
  probe_flip(probe, address, 1);
endtask

// Wait for FLUSH_BUSY to rise and fall, then read FREE_CELLS at once. The busy time that we see
// is a lower bound of the flush's own.
task automatic await_flush(string step, longint limit_cycles);
  logic [31:0] status;
  logic [31:0] free;
  longint start = cycles;
  longint busy_from = -1;
  forever begin
    apb_driver.read(RegStatus, status);
    if (status[StatusFlushBusy] && busy_from < 0) busy_from = cycles;
    if (!status[StatusFlushBusy] && busy_from >= 0) break;
    if (cycles - start > limit_cycles) begin
      $error("%0s: %0s within %0d cycles", step,
             busy_from < 0 ? "FLUSH_BUSY never seen" : "FLUSH_BUSY still set", limit_cycles);
      return;
    end
  end
  apb_driver.read(RegFreeCells, free);
  $display("%0s: FLUSH_BUSY seen for %0d cycles, FREE_CELLS %0d after it", step,
           cycles - busy_from, free);
  if (cycles - busy_from > FlushMax)
    $error("%0s: FLUSH_BUSY set for %0d cycles, over FLUSH_MAX", step, cycles - busy_from);
  if (free != 1024) $error("%0s: FREE_CELLS %0d after the flush, expected 1024", step, free);
endtask

// Every port sends to the next one, and every copy must arrive
task automatic traffic_resumes(int seed);
  for (int port = 0; port < NumPorts; port++) begin
    automatic int ingress = port;
    fork
      for (int i = 0; i < 2; i++)
      send(ingress, make_frame(
           station((ingress + 1) % NumPorts), 64 + 700 * i, 0, 0, 8'(seed + 2 * ingress + i)));
    join_none
  end
  wait fork;
  drain(200_000);
endtask

// Copies sent intact at a port, counted from the scoreboard's log
function automatic int sent_at(int port);
  return scoreboard.out_sfd[port].size();
endfunction

// A held run. The frames wait at the ports of egress_mask, the error is armed through INJ_ECC
// (or flipped into a word that the faulty frame wrote) before or after the faulty frame, and the
// gates then open. Returns the copies sent intact at each port during the run, and the copies
// that the model leaves whole at the first port of the mask when the error starts a flush.
task automatic held_run(string step, int ram, bit flip, bit [47:0] destination, int egress_mask,
                        bit flush, output int intact[MaxPorts], output int pin_reads,
                        output int whole);
  int sent_before[MaxPorts];
  int reads_before = probe_reads(ram);
  int egress = 0;
  logic [31:0] value;
  foreach (sent_before[port]) sent_before[port] = port < NumPorts ? sent_at(port) : 0;
  while (!egress_mask[egress]) egress++;
  hold_ports(egress_mask, HeldRunClosed);
  for (int i = 0; i < HeldRunFrames; i++) begin
    if (i == HeldRunFaulty) begin
      // Admission of the frame before can write after its end, so the error is armed only once
      // those writes are done, or it lands in that frame instead
      #(2us);
      if (flip) begin
        mts_tb_probe_pkg::writes.delete();
        mts_tb_probe_pkg::logging = 1;
      end else begin
        apb_driver.write(RegInjectEcc, (1 << InjectArm) | (1 << InjectDouble) | ram);
        apb_driver.read(RegInjectEcc, value);
        if (!value[InjectArm]) $error("%0s: INJ_ECC taken before the faulty frame", step);
      end
    end
    send(0, make_frame(destination, HeldRunLength, 0, 0, 8'(16 * ram + i)));
    if (i != HeldRunFaulty) continue;

    // Admission writes the frame information, the count and the descriptors after the end
    #(2us);
    if (flip) begin
      int probe  [$];
      int address[$];
      int which  [$];
      int chosen;
      int words  [$];
      mts_tb_probe_pkg::logging = 0;
      logged_words(probe, address, which);
      foreach (which[k]) if (which[k] == ram) words.push_back(k);
      if (words.size() == 0)
        $fatal(1, "%0s: the faulty frame wrote no %0s word", step, EccRamName[ram]);

      // A buffer word from the middle of the frame, the first word written elsewhere
      chosen = ram == EccBuffer ? words[words.size()/2] : words[0];
      double_probe_flip(probe[chosen], address[chosen]);
    end else begin
      apb_driver.read(RegInjectEcc, value);
      if (value[InjectArm]) $error("%0s: INJ_ECC still armed after the faulty frame", step);
    end
  end
  whole = mts_flush_whole(ram, egress, 0, HeldRunFaulty);
  if (flush) await_flush(step, 200_000);
  else wait_until_ptp(ptp_time() + HeldRunClosed);
  drain_lossy();
  pin_reads = probe_reads(ram) - reads_before;
  foreach (intact[port]) intact[port] = port < NumPorts ? sent_at(port) - sent_before[port] : 0;
endtask

// A double-bit error in a buffer word of the faulty frame, which has a copy at ports 2 and 3.
// Both copies read it, so both go out aborted and count, and the other frames pass intact.
task automatic buffer_error(bit flip);
  string step = flip ? "buffer flip" : "buffer injection";
  bit [47:0] key = unused_key(48'h0A00_0000_0E00);
  int egress_mask = 32'b1100;
  int intact[MaxPorts];
  int settled[MaxPorts];
  int pin_reads;
  int whole;
  switch_config.fdb_insert(key, 0, egress_mask);
  scoreboard.lossy = 1;
  held_run(step, EccBuffer, flip, key, egress_mask, 0, intact, pin_reads, whole);
  settle_aborted(flip ? BufferWordBytes : 0, settled);
  scoreboard.lossy = 0;
  for (int port = 2; port <= 3; port++) begin
    mts_ecc_read(EccBuffer, 1);
    if (settled[port] != 1 || intact[port] != HeldRunFrames - 1)
      $error(
          "%0s: port %0d sent %0d copies intact and %0d aborted, expected %0d and 1",
          step,
          port,
          intact[port],
          settled[port],
          HeldRunFrames - 1
      );
  end
  if (flip && pin_reads != 2)
    $error("%0s: %0d reads of the flipped word at the pins, expected 2", step, pin_reads);
  if (scoreboard.outstanding())
    $error("%0s: %0d copies never left", step, scoreboard.outstanding());
  check_error_state(step);
endtask

// A double-bit error in a buffer-management RAM starts a flush when the word is read. The model
// gives the copies that leave whole before it, and at most one more is cut on the line.
task automatic management_error(int ram, bit flip);
  string step = $sformatf("%0s %0s", EccRamName[ram], flip ? "flip" : "injection");
  int intact[MaxPorts];
  int cuts[MaxPorts];
  int pin_reads;
  int expected_intact;
  scoreboard.lossy = 1;
  held_run(step, ram, flip, station(2), 32'b0100, 1, intact, pin_reads, expected_intact);
  settle_flush_cuts(cuts);
  scoreboard.retire_lost();
  scoreboard.lossy = 0;
  mts_ecc_read(ram, 1);
  mts_flush_done();
  $display("%0s: %0d copies intact, %0d cut on the line, %0d reads of the flipped word", step,
           intact[2], cuts[2], pin_reads);
  if (intact[2] != expected_intact)
    $error(
        "%0s: %0d copies sent intact before the flush, expected %0d",
        step,
        intact[2],
        expected_intact
    );
  if (cuts[2] > 1) $error("%0s: %0d copies cut on the line, expected at most 1", step, cuts[2]);
  if (flip && pin_reads != 1)
    $error("%0s: %0d reads of the flipped word at the pins, expected 1", step, pin_reads);
  check_error_state(step);
  check_cells_full();
  traffic_resumes(16 * ram + 8);
endtask

// A double-bit error in an FDB way: the key misses and its frames flood, every read of the set
// counts, and a new INSERT takes the bad way back
task automatic fdb_command(int command, bit [47:0] key, int index, output logic [31:0] status);
  int waited = 0;
  apb_driver.write(RegFdbKeyLow, key[31:0]);
  apb_driver.write(RegFdbKeyHigh, {16'(0), key[47:32]});
  apb_driver.write(RegFdbIndex, index);
  apb_driver.write(RegFdbCommand, command);
  do begin
    apb_driver.read(RegFdbStatus, status);
    if (++waited > 100) $fatal(1, "FDB command %0d still busy after %0d reads", command, waited);
  end while (status[FdbBusy]);
endtask

task automatic fdb_error(bit flip);
  string step = flip ? "FDB flip" : "FDB injection";
  bit [47:0] key = unused_key(flip ? 48'h0A00_0000_0F80 : 48'h0A00_0000_0F00);
  int set = mts_fdb_hash(longint'(key), 0);
  logic [31:0] status;
  if (flip) begin
    switch_config.fdb_insert(key, 0, 1 << 2);
    double_flip(5, set);
  end else begin
    apb_driver.write(RegInjectEcc, (1 << InjectArm) | (1 << InjectDouble) | EccFdb);
    switch_config.fdb_insert(key, 0, 1 << 2);
    inject_wait(RegInjectEcc);
  end
  mts_fdb_poison(longint'(key), 0);

  // Three frames flood, each lookup counting once
  for (int i = 0; i < 3; i++) begin
    send(1, make_frame(key, 100 + i, 0, 0, 8'(80 + i)));
    mts_ecc_read(EccFdb, 1);
    #(2us);
  end
  drain();
  check_error_state({step, ", frames"});

  // READ misses and READ_INDEX finds the way uncorrectable, each a read of the bad way
  fdb_command(FdbRead, key, 0, status);
  if (!status[FdbNotFound]) $error("%0s: READ of the bad key found it", step);
  fdb_command(FdbReadIndex, key, set << 2, status);
  if (!status[FdbStatusDouble])
    $error("%0s: READ_INDEX of set %0d way 0 without DOUBLE", step, set);
  mts_ecc_read(EccFdb, 1);
  mts_ecc_read(EccFdb, 1);

  // INSERT reads the set once, finds way 0 free and writes the entry anew
  switch_config.fdb_insert(key, 0, 1 << 2);
  mts_ecc_read(EccFdb, 1);
  apb_driver.read(RegFdbIndex, status);
  if (status[8:0] != 9'(set << 2))
    $error("%0s: INSERT wrote index %03x, expected set %0d way 0", step, status[8:0], set);
  send(1, make_frame(key, 200, 0, 0, 8'h8F));
  drain();
  check_error_state({step, ", commands"});
endtask

// A double-bit error in a stream entry: the stream's frames pass unchanged as frames of no
// stream, every command sets DOUBLE, a RESET leaves the entry bad and a WRITE repairs it
task automatic stream_command(int stream, int command, output logic [31:0] status);
  int waited = 0;
  apb_driver.write(RegStreamIndex, stream);
  apb_driver.write(RegStreamCommand, command);
  do begin
    apb_driver.read(RegStreamStatus, status);
    if (++waited > 100) $fatal(1, "stream command %0d still busy after %0d reads", command, waited);
  end while (status[0]);
endtask

task automatic stream_error(bit flip);
  string step = flip ? "stream flip" : "stream injection";
  int stream = flip ? 11 : 10;
  bit [47:0] key = unused_key(flip ? 48'h0A00_0000_5580 : 48'h0A00_0000_5500);
  logic [31:0] status;
  int number = 0;
  switch_config.fdb_insert(key, 0, 32'b1100, 1, stream);
  if (flip) begin
    switch_config.stream_config(stream, 0, 1, 0, 8, 0, 0);
    switch_config.stream_reset(stream);
    send(0, make_rtag_frame(key, 100, number++, 0, 8'h90));
    #(2us);
    double_flip(6, stream);
  end else begin
    apb_driver.write(RegInjectEcc, (1 << InjectArm) | (1 << InjectDouble) | EccStream);
    switch_config.stream_config(stream, 0, 1, 0, 8, 0, 0);
    inject_wait(RegInjectEcc);
  end
  mts_stream_poison(stream);

  // A number twice and the next one, all sent as received with their R-TAG
  for (int i = 0; i < 3; i++) begin
    send(0, make_rtag_frame(key, 100, number + i / 2, 0, 8'(8'h91 + i)));
    mts_ecc_read(EccStream, 1);
    #(2us);
  end
  number += 2;
  drain();
  check_error_state({step, ", frames"});

  stream_command(stream, StreamReadCommand, status);
  if (!status[StreamStatusDouble]) $error("%0s: READ of the bad entry without DOUBLE", step);
  stream_command(stream, StreamReset, status);
  if (!status[StreamStatusDouble]) $error("%0s: RESET of the bad entry without DOUBLE", step);
  mts_ecc_read(EccStream, 1);
  mts_ecc_read(EccStream, 1);
  mts_stream_reset(stream);
  send(0, make_rtag_frame(key, 100, number, 0, 8'h98));
  mts_ecc_read(EccStream, 1);
  #(2us);

  // The WRITE repairs the entry with the state of a RESET, and recovery runs again
  switch_config.stream_config(stream, 0, 1, 0, 8, 0, 0);
  apb_driver.read(RegStreamStatus, status);
  if (!status[StreamStatusDouble]) $error("%0s: WRITE of the bad entry without DOUBLE", step);
  mts_ecc_read(EccStream, 1);
  for (int i = 0; i < 3; i++) begin
    send(0, make_rtag_frame(key, 100, number + 5 + i / 2, 0, 8'(8'hA0 + i)));
    #(2us);
  end
  drain();
  stream_check(stream);
  check_error_state({step, ", commands"});
endtask

// Double-bit errors in every protected RAM, by injection and by flips at the upset sites, each
// under its own traffic so that every frame, counter and interrupt is known. +ram_mask selects
// the RAMs, bit r for RAM r.
task automatic test_uncorrectable();
  int ram_mask = 32'h7F;
  void'($value$plusargs("ram_mask=%h", ram_mask));
  error_setup();
  check_error_state("start");
  if (ram_mask[EccBuffer]) begin
    buffer_error(0);
    buffer_error(1);
  end
  if (ram_mask[EccFdb]) begin
    fdb_error(0);
    fdb_error(1);
  end
  if (ram_mask[EccStream]) begin
    stream_error(0);
    stream_error(1);
  end
  for (int ram = EccLink; ram <= EccDescriptor; ram++) begin
    if (!ram_mask[ram]) continue;
    management_error(ram, 0);
    management_error(ram, 1);
  end
  check_error_state("end");
  check_cells_full();
endtask

// Every drop reason at every port. The admission reasons are counted at the ingress port and
// the egress reasons (link down, uncorrectable, flush) at the egress port.
localparam bit [47:0] DropStreamKey = 48'h0A00_0000_7700;
localparam int DropStream = 12;
localparam bit [47:0] Broadcast = 48'hFFFF_FFFF_FFFF;

task automatic drops_mac();
  for (int port = 0; port < NumPorts; port++) begin
    automatic int ingress = port;
    automatic bit [47:0] destination = station((ingress + 1) % NumPorts);
    fork
      begin
        mts_frame_spec spec = make_frame(destination, 90, 0, 0, 8'(ingress));
        spec.data[60] = spec.data[60] ^ 8'h10;
        send(ingress, spec);
        send(ingress, make_frame(destination, 91, 0, 0, 8'(ingress)), 1, 30);
        spec = make_frame(destination, 60, 0, 0, 8'(ingress));
        send(ingress, spec);
        send(ingress, make_frame(destination, 2001 + ingress, 0, 0, 8'(ingress)));
        send(ingress, make_frame(destination, 92, 0, 0, 8'(ingress)));
      end
    join_none
  end
  wait fork;
  drain();
endtask

// No destination (a key behind its own port), then no cell within the quota
task automatic drops_no_destination_quota();
  for (int port = 0; port < NumPorts; port++) begin
    automatic int ingress = port;
    fork
      send(ingress, make_frame(station(ingress), 100, 0, 0, 8'(ingress)));
    join_none
  end
  wait fork;
  set_quotas(0);
  for (int port = 0; port < NumPorts; port++) begin
    automatic int ingress = port;
    fork
      send(ingress, make_frame(station((ingress + 1) % NumPorts), 100, 0, 0, 8'(ingress)));
    join_none
  end
  wait fork;
  set_quotas(1024);
  drain();
endtask

// One stream, each port sends its own number twice, and recovery discards the second
task automatic drops_frer();
  switch_config.stream_config(DropStream, 0, 1, 0, 32, 0, 8'hFF);
  switch_config.stream_reset(DropStream);
  switch_config.fdb_insert(DropStreamKey, 0, (1 << NumPorts) - 1, 1, DropStream);
  for (int port = 0; port < NumPorts; port++)
    for (int i = 0; i < 2; i++) begin
      send(port, make_rtag_frame(DropStreamKey, 80, port, 0, 8'(port)));
      #(1us);
    end
  drain();
  stream_check(DropStream);
endtask

// The buffer filled exactly by frames held at every port, then one frame from every port
task automatic drops_buffer_full();
  int cells = VARIANT == 0 ? 32 : 16;
  int rounds = 1024 / cells / NumPorts;
  int free;
  hold_ports((1 << NumPorts) - 1, VARIANT == 0 ? 120_000 : 60_000);
  for (int port = 0; port < NumPorts; port++) begin
    automatic int ingress = port;
    fork
      for (int i = 0; i < rounds; i++)
      send(ingress, make_frame(station((ingress + 1) % NumPorts), 2000, 0, 0, 8'(i)));
    join_none
  end
  wait fork;
  #(1us);
  switch_config.free_cells(free);
  if (free != 0 || mts_free_cells() != 0)
    $error("buffer fill: FREE_CELLS %0d, model %0d, expected 0", free, mts_free_cells());
  for (int port = 0; port < NumPorts; port++)
    send(port, make_frame(station((port + 2) % NumPorts), 64, 0, 0, 8'(port)));
  drain();
  check_cells_full();
endtask

// Every transmit domain in reset while two broadcasts arrive
task automatic drops_link_down();
  logic [31:0] value;
  for (int port = 0; port < NumPorts; port++) begin
    tx_rst_n[port] = 1'b0;
    scoreboard.link_is_down[port] = 1;
    mts_tx_reset(port, 1);
  end
  send(0, make_frame(Broadcast, 100, 0, 0, 8'hB0));
  send(1, make_frame(Broadcast, 100, 0, 0, 8'hB1));
  #(5us);
  for (int port = 0; port < NumPorts; port++) begin
    tx_rst_n[port] = 1'b1;
    mts_tx_reset(port, 0);
  end
  #(2us);
  for (int port = 0; port < NumPorts; port++) begin
    apb_driver.read(switch_config.port_register(port, PortStatus), value);
    if (!value[1]) $error("port %0d: TX_READY clear 2 us after the transmit reset", port);
    scoreboard.link_is_down[port] = 0;
  end
endtask

// A double-bit error in the first buffer word of a broadcast, once from port 0 and once from
// port 1, so every port sends an aborted copy
task automatic drops_uncorrectable();
  int settled[MaxPorts];
  int total  [MaxPorts];
  scoreboard.lossy = 1;
  foreach (total[port]) total[port] = 0;
  for (int ingress = 0; ingress < 2; ingress++) begin
    apb_driver.write(RegInjectEcc, (1 << InjectArm) | (1 << InjectDouble) | EccBuffer);
    send(ingress, make_frame(Broadcast, 300, 0, 0, 8'(8'hC0 + ingress)));
    inject_wait(RegInjectEcc);
    drain_lossy();
    settle_aborted(0, settled);
    for (int port = 0; port < NumPorts; port++) begin
      total[port] += settled[port];
      if (port != ingress) mts_ecc_read(EccBuffer, 1);
    end
  end
  scoreboard.lossy = 0;
  for (int port = 0; port < NumPorts; port++)
    if (total[port] != (port < 2 ? 1 : 2))
      $error(
          "port %0d: %0d copies aborted for the buffer errors, expected %0d",
          port,
          total[port],
          port < 2 ? 1 : 2
      );
  if (scoreboard.outstanding())
    $error("buffer errors: %0d copies never left", scoreboard.outstanding());
  check_error_state("uncorrectable at every port");
endtask

// A frame starts on the transmit line of a port: TX_EN up, or /S/ in lane 0
function automatic bit tx_line_starts(int port);
  return VARIANT == 0 ? gmii_tx_en[port] === 1'b1 :
      xgmii_txc[port][0] === 1'b1 && xgmii_txd[port][7:0] === 8'hFB;
endfunction

// Wait until a frame has started on every transmit line. One process watches every line,
// because an event control on a task argument misbehaves under Verilator when several processes
// call the task at once.
task automatic wait_every_line_start();
  bit [MaxPorts-1:0] started = '0;
  while (started != MaxPorts'((1 << NumPorts) - 1)) begin
    @(posedge clk);
    for (int port = 0; port < NumPorts; port++)
    if (tx_line_starts(port)) started[port] = 1'b1;
  end
endtask

// A flush written while every port receives a long frame and sends one, so each port loses a
// frame at admission and a copy on the line. The frames after the flush are forwarded again.
task automatic drops_flush();
  realtime frame_time = 2020 * ByteTime;
  int cuts[MaxPorts];
  scoreboard.lossy = 1;
  for (int port = 0; port < NumPorts; port++) begin
    automatic int ingress = port;
    automatic bit [47:0] destination = station((ingress + 1) % NumPorts);
    fork
      begin
        mts_frame_spec spec = make_frame(destination, 2000, 0, 0, 8'(8'hD0 + ingress));
        send(ingress, make_frame(destination, 2000, 0, 0, 8'(8'hE0 + ingress)));
        send(ingress, spec, 0, -1, 1);
        mts_rx_start(ingress);
        foreach (spec.data[i]) mts_rx_byte(ingress, spec.data[i]);
        mts_rx_flushed(ingress);
      end
    join_none
  end
  wait_every_line_start();
  #(frame_time / 4);
  apb_driver.write(RegCommand, 1);
  await_flush("flush at every port", 20_000);
  mts_flush_done();
  wait fork;
  #(2us);
  settle_flush_cuts(cuts);
  for (int port = 0; port < NumPorts; port++)
    if (cuts[port] != 1)
      $error("port %0d: %0d copies cut on the line by the flush, expected 1", port, cuts[port]);
  scoreboard.retire_lost();
  scoreboard.lossy = 0;
  check_error_state("flush at every port");
  check_cells_full();
  traffic_resumes(8'hF0);
endtask

task automatic test_drop_reasons();
  error_setup();
  drops_mac();
  drops_no_destination_quota();
  drops_frer();
  drops_buffer_full();
  drops_link_down();
  drops_uncorrectable();
  check_cells_full();
endtask

task automatic test_drop_flush();
  error_setup();
  drops_flush();
  check_cells_full();
endtask

task automatic run_error_test(string name, output bit found);
  found = 1;
  case (name)
    "uncorrectable": test_uncorrectable();
    "drop_reasons": test_drop_reasons();
    "drop_flush": test_drop_flush();
    default: found = 0;
  endcase
endtask
