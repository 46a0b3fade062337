// Top-level tests of flush cuts near the end of a copy, selected by +test=flush_NAME

localparam int CutIngress = 0;
localparam int CutEgress = 1;
localparam bit [47:0] CutDestination = 48'h0A00_0000_C0C0;
localparam bit [47:0] CutStripKey = 48'h0A00_0000_C1C1;
localparam bit [47:0] CutInsertKey = 48'h0A00_0000_C2C2;
localparam int CutStripStream = 24;
localparam int CutInsertStream = 25;
localparam int CutNextLength = 100;
localparam int CutKeep = 0;
localparam int CutStrip = 1;
localparam int CutInsert = 2;
localparam realtime CutNextLimit = 20us;
localparam int CutFirstWatched = 3;
localparam int CutTries = 6;

// A word read at the macro pins at least CutReadBefore cycles ahead of the flush's first cycle
// has been read when the flush starts, and one read after that cycle has not. A read in between
// may have its data still in the RAM's pipeline, so a try with one there aims again.
localparam int CutReadBefore = 3;

typedef struct {
  string name;
  int first_length;
  int length;
  int action;
  bit ctag;
  int unread;
} cut_case_t;

// Errors counted per case, so the log gives each case its verdict
string cut_name;
int cut_errors_before;
int cut_passed;
int cut_failed;
string cut_failures;
realtime cut_reference[$];
int cut_flush_delay;

task automatic cut_begin(string name);
  cut_name = name;
  cut_errors_before = scoreboard.errors;
  $display("cut case %0s: start at %0t", name, $realtime);
endtask

function automatic void cut_fail(string message);
  $error("%0s: %0s", cut_name, message);
  scoreboard.errors++;
endfunction

task automatic cut_end();
  int errors = scoreboard.errors - cut_errors_before;
  $display("cut case %0s: %0s (%0d errors)", cut_name, errors ? "FAIL" : "pass", errors);
  if (errors) begin
    cut_failed++;
    cut_failures = {cut_failures, " ", cut_name};
  end else cut_passed++;
endtask

// GMII error marks on the egress line: for every frame, its bytes after the SFD and where
// gmii_tx_er was high (a mark in the preamble counts at -1)
int cut_line_bytes[$];
int cut_line_first_mark[$];
int cut_line_marks[$];
bit cut_marks_wanted;

initial begin
  wait (cut_marks_wanted);
  if (VARIANT == 0)
    forever begin
      int bytes;
      int first;
      int marks;
      bit data;
      @(posedge tx_clk[CutEgress] iff gmii_tx_en[CutEgress] === 1'b1);
      bytes = 0;
      first = -2;
      marks = 0;
      data = 0;
      while (gmii_tx_en[CutEgress] === 1'b1) begin
        if (gmii_tx_er[CutEgress] === 1'b1) begin
          if (first == -2) first = data ? bytes : -1;
          marks++;
        end
        if (data) bytes++;
        else if (gmii_txd[CutEgress] == 8'hD5) data = 1;
        @(posedge tx_clk[CutEgress]);
      end
      cut_line_bytes.push_back(bytes);
      cut_line_first_mark.push_back(first);
      cut_line_marks.push_back(marks);
    end
end

// Buffer words written while the RAM log ran, in write order. The macros that hold slices of one
// word are written in the same cycle, and the word is named by its lowest probe.
task automatic cut_buffer_words(output int probe[$], output int address[$]);
  longint last_at = -1;
  probe.delete();
  address.delete();
  foreach (mts_tb_probe_pkg::writes[i]) begin
    mts_tb_probe_pkg::access_t write = mts_tb_probe_pkg::writes[i];
    if (probe_ram(write.probe) != EccBuffer) continue;
    if (write.at == last_at) begin
      if (write.probe < probe[probe.size()-1]) begin
        probe[probe.size()-1] = write.probe;
        address[address.size()-1] = write.address;
      end
      continue;
    end
    last_at = write.at;
    probe.push_back(write.probe);
    address.push_back(write.address);
  end
endtask

function automatic int cut_words(int length);
  return (length + BufferWordBytes - 1) / BufferWordBytes;
endfunction

// The cut copy by the rule of Flush, step 2: the edited bytes of the stored bytes read, stored FCS
// bytes left out, then up to eight zero bytes, never past the end of the whole copy ahead of its
// FCS, then the inverse of the FCS over all of them. An inserted R-TAG comes with the stored byte
// at its place, and a stripped one loses only the bytes read.
function automatic void cut_expected(const ref byte unsigned whole[$], input int length,
                                     input int action, input bit ctag, input int words_read,
                                     ref byte unsigned cut[$]);
  int at = ctag ? 16 : 12;
  int read = words_read * BufferWordBytes;
  int data = read < length - 4 ? read : length - 4;
  int kept = data;
  int whole_end = whole.size() - 4;
  int zeros;
  bit [31:0] fcs;
  if (action == CutStrip && data > at) kept = data >= at + 6 ? data - 6 : at;
  if (action == CutInsert && data > at) kept = data + 6;
  zeros = whole_end - kept < 8 ? whole_end - kept : 8;
  cut.delete();
  for (int i = 0; i < kept; i++) cut.push_back(whole[i]);
  repeat (zeros) cut.push_back(8'h00);
  fcs = ~ethernet_crc(cut, cut.size());
  for (int i = 0; i < 4; i++) cut.push_back(fcs[8*i+:8]);
endfunction

function automatic string cut_difference(const ref byte unsigned expected[$],
                                         const ref byte unsigned seen[$]);
  for (int i = 0; i < expected.size() && i < seen.size(); i++)
  if (seen[i] != expected[i])
    return $sformatf("first difference at byte %0d: %02x, expected %02x", i, seen[i], expected[i]);
  return "";
endfunction

task automatic cut_queue_state(output int queued, output int cells, output int free);
  logic [31:0] value;
  queued = 0;
  for (int traffic_class = 0; traffic_class < NumClasses; traffic_class++) begin
    apb_driver.read(switch_config.port_register(CutEgress, PortQueueLevel + 16'(4 * traffic_class)),
                    value);
    queued += value[6:0];
  end
  apb_driver.read(switch_config.port_register(CutIngress, PortStatus), value);
  cells = value[26:16];
  switch_config.free_cells(free);
endtask

// Copy of the newest frame that the model gave the egress port
function automatic mts_expected cut_newest_copy();
  mts_expected newest;
  for (int traffic_class = 0; traffic_class < NumClasses; traffic_class++)
  foreach (scoreboard.expected[CutEgress][traffic_class][i])
  if (newest == null || scoreboard.expected[CutEgress][traffic_class][i].ingress_sfd > newest.ingress_sfd)
    newest = scoreboard.expected[CutEgress][traffic_class][i];
  return newest;
endfunction

// A frame to the egress port that leaves on a free line, and the time from its SFD at the ingress
// to its SFD at the egress, or -1 when it does not leave
task automatic cut_next_frame(int fill, output realtime latency);
  realtime start = $realtime;
  int sent = scoreboard.out_sfd[CutEgress].size();
  send(CutIngress, make_frame(CutDestination, CutNextLength, 0, 0, 8'(fill)));
  while (scoreboard.out_sfd[CutEgress].size() == sent && $realtime - start < CutNextLimit)
    #(1us);
  if (scoreboard.out_sfd[CutEgress].size() == sent) begin
    latency = -1;
    return;
  end
  latency = scoreboard.out_sfd[CutEgress][sent] - scoreboard.out_ingress_sfd[CutEgress][sent];
  #(2us);
endtask

function automatic mts_frame_spec cut_frame(cut_case_t spec, int fill);
  if (spec.action == CutStrip)
    return make_rtag_frame(CutStripKey, spec.length, fill, spec.ctag, 8'(fill));
  if (spec.action == CutInsert) return make_frame(CutInsertKey, spec.length, 0, spec.ctag, 8'(fill));
  return make_frame(CutDestination, spec.length, 0, spec.ctag, 8'(fill));
endfunction

// One run of frames A and B from the ingress port to the egress port. B's reads stop while the
// transmit path holds A, so they come at the line's pace in the read slots of the port, which the
// macro pins show. A rehearsal (pace < 0) sends both whole and measures the slot and the slots
// from the read of B's word before the last word to be read to the read of that word. A try
// writes CMD.FLUSH so that the flush starts midway between the slot expected to read the last
// word to be read and the slot after it. The pins then give the count of B's words read, and the
// cut copy is judged by that count. Outcome 0: the count was the one aimed at, 1: it was not and
// the next try takes the pace learnt here, 2: the port hung or the run could not be aimed.
task automatic cut_try(cut_case_t spec, int fill, inout int pace, inout int slot,
                       output int outcome);
  mts_frame_spec first = make_frame(CutDestination, spec.first_length, 0, 0, 8'(fill + 1));
  mts_frame_spec second = cut_frame(spec, fill);
  bit rehearsal = pace < 0;
  int words = cut_words(spec.length);
  int first_words = cut_words(spec.first_length);
  int aimed = words - spec.unread;
  int last = CutFirstWatched + aimed - 2;
  int probe[$];
  int address[$];
  int watched_probe[$];
  int watched_address[$];
  int read = 0;
  int unclear = 0;
  int matched = scoreboard.matched;
  int writes_before = mts_tb_flush_pkg::command_writes;
  int starts_before = mts_tb_flush_pkg::starts;
  int polls = 0;
  int queued;
  int cells;
  int free;
  bit first_sent = 0;
  bit sent = 0;
  bit recording = 1;
  bit whole_sent;
  longint read_cycle[$];
  realtime read_at[$];
  longint target;
  longint frames_before = mts_counter(CutEgress, CountTxFrames);
  longint drops_before = mts_counter(CutEgress, CountDropBase + DropFlush);
  logic [31:0] value;
  mts_expected whole;
  byte unsigned cut[$];
  realtime latency;
  string reads = "";
  outcome = 2;
  tap_clear();
  cut_line_bytes.delete();
  cut_line_first_mark.delete();
  cut_line_marks.delete();
  scoreboard.lossy = !rehearsal;
  mts_tb_probe_pkg::writes.delete();
  mts_tb_probe_pkg::logging = 1;
  fork
    begin
      send(CutIngress, first);
      first_sent = 1;
      send(CutIngress, second);
      sent = 1;
    end
  join_none

  // A's last words, watched from its end on, since its copy is read only after that
  wait (first_sent);
  do begin
    repeat (10) @(posedge clk);
    cut_buffer_words(probe, address);
  end while (probe.size() < first_words && ++polls < 200);
  if (probe.size() < first_words) begin
    cut_fail($sformatf("%0d buffer words written for a frame of %0d words", probe.size(), first_words));
    mts_tb_probe_pkg::logging = 0;
    return;
  end
  for (int i = first_words - CutFirstWatched; i < first_words; i++) begin
    watched_probe.push_back(probe[i]);
    watched_address.push_back(address[i]);
  end

  // Reads of the watched words at the macro pins, in order, until the recorder is stopped
  fork
    begin
      for (int i = 0; recording; i++) begin
        bit seen = 0;
        wait (i < watched_probe.size() || !recording);
        if (!recording) break;
        mts_tb_probe_pkg::watch_probe   = watched_probe[i];
        mts_tb_probe_pkg::watch_address = watched_address[i];
        fork
          begin
            @(mts_tb_probe_pkg::watch_hit);
            seen = 1;
          end
          wait (!recording);
        join_any
        disable fork;
        if (!seen) break;
        read_cycle.push_back(cycles);
        read_at.push_back($realtime);
      end
      mts_tb_probe_pkg::watch_probe = -1;
    end
  join_none

  // B's words, the last ones written
  wait (sent);
  polls = 0;
  do begin
    repeat (10) @(posedge clk);
    cut_buffer_words(probe, address);
  end while (probe.size() < first_words + words && ++polls < 200);
  mts_tb_probe_pkg::logging = 0;
  if (probe.size() != first_words + words) begin
    cut_fail($sformatf("%0d buffer words written for frames of %0d and %0d words, cannot aim",
                       probe.size(), first_words, words));
    recording = 0;
    return;
  end
  for (int i = first_words; i < probe.size(); i++) begin
    watched_probe.push_back(probe[i]);
    watched_address.push_back(address[i]);
  end
  polls = 0;
  while (scoreboard.outstanding() < 2 && ++polls < 100) @(posedge clk);
  whole = cut_newest_copy();
  if (whole == null) begin
    cut_fail("no copy of B predicted");
    recording = 0;
    return;
  end

  // A rehearsal reads every word and learns the slot and the pace
  if (rehearsal) begin
    polls = 0;
    while (read_cycle.size() < watched_probe.size() && ++polls < 20_000) @(posedge clk);
    recording = 0;
    if (read_cycle.size() < watched_probe.size()) begin
      cut_fail($sformatf("rehearsal: %0d of the %0d watched words read", read_cycle.size(),
                         watched_probe.size()));
      return;
    end
    for (int i = 1; i < read_cycle.size(); i++)
    if (read_cycle[i] - read_cycle[i-1] < slot) slot = read_cycle[i] - read_cycle[i-1];
    pace = (read_cycle[last+1] - read_cycle[last] + slot / 2) / slot;
    polls = 0;
    while (scoreboard.matched < matched + 2 && ++polls < 40) #(500ns);
    #(1us);
    if (scoreboard.matched != matched + 2 || tapped[CutEgress].size() != 0)
      cut_fail($sformatf("rehearsal: %0d copies left whole and %0d aborted", scoreboard.matched - matched,
                         tapped[CutEgress].size()));
    foreach (read_cycle[i]) reads = {reads, $sformatf(" %0d", read_cycle[i] - read_cycle[0])};
    $display("%0s: rehearsal reads in cycles from the first:%0s, slot %0d, pace %0d", spec.name, reads,
             slot, pace);
    outcome = 1;
    return;
  end

  // The flush's first cycle midway between two slots
  polls = 0;
  while (read_cycle.size() <= last && ++polls < 20_000) @(posedge clk);
  if (read_cycle.size() <= last) begin
    cut_fail($sformatf("%0d of the watched words read, cannot aim", read_cycle.size()));
    recording = 0;
    return;
  end
  target = read_cycle[last] + pace * slot + slot / 2 - cut_flush_delay;
  if (target <= cycles + write_lead) target = cycles + write_lead + 1;
  exact_write(RegCommand, 32'(1) << CommandFlush, target);
  if (mts_tb_flush_pkg::command_writes != writes_before + 1 || mts_tb_flush_pkg::command_write_busy)
    cut_fail($sformatf("CMD.FLUSH write seen %0d times, busy %0d",
                       mts_tb_flush_pkg::command_writes - writes_before,
                       mts_tb_flush_pkg::command_write_busy));
  wait_flush_done();
  recording = 0;
  repeat (2) @(posedge clk);
  if (mts_tb_flush_pkg::starts != starts_before + 1) begin
    cut_fail($sformatf("%0d flush starts seen for one CMD.FLUSH", mts_tb_flush_pkg::starts - starts_before));
    return;
  end

  // B's words read when the flush started, and the pace to take next
  for (int i = CutFirstWatched; i < read_at.size(); i++) begin
    longint offset = longint'((read_at[i] - mts_tb_flush_pkg::started_at) / CorePeriod);
    reads = {reads, $sformatf(" %0d", offset)};
    if (offset <= -CutReadBefore) read++;
    else if (offset <= 0) unclear++;
  end
  $display("%0s: pace %0d of %0d cycles, reads of B's words from the flush start:%0s", spec.name,
           pace, slot, reads);
  outcome = unclear != 0 || read != aimed;
  if (outcome == 1) begin
    int learnt = read_cycle.size() > last + 1 ?
        (read_cycle[last+1] - read_cycle[last] + slot / 2) / slot : pace + 1;
    pace = learnt == pace ? pace + 1 : learnt;
  end

  // A whole, B cut by the words read, whole when all were read, and dropped when none was
  polls = 0;
  while (tapped[CutEgress].size() == 0 && ++polls < 40) #(500ns);
  #(2us);
  whole_sent = read == words && unclear == 0;
  if (unclear == 0) begin
    if (scoreboard.matched != matched + 1 + whole_sent)
      cut_fail($sformatf("%0d copies left whole, expected %0d", scoreboard.matched - matched,
                         1 + whole_sent));
    if (!whole_sent && (scoreboard.outstanding() != 1 || cut_newest_copy() != whole))
      cut_fail($sformatf("%0d copies still expected, expected B alone", scoreboard.outstanding()));
  end
  if (unclear == 0 && (whole_sent || read == 0)) begin
    if (tapped[CutEgress].size() != 0)
      cut_fail($sformatf("%0d aborted frames on the egress line with %0d of B's %0d words read",
                         tapped[CutEgress].size(), read, words));
  end else if (tapped[CutEgress].size() != 1) begin
    cut_fail($sformatf("%0d aborted frames on the egress line, expected B cut", tapped[CutEgress].size()));
  end else begin
    mts_frame seen = tapped[CutEgress][0];
    if (!flush_cut_copy(whole.data, seen.data))
      cut_fail($sformatf("cut copy breaks the flush rule %s", seen.describe()));
    if (seen.data.size() > whole.data.size())
      cut_fail($sformatf("cut copy of %0d bytes is longer than the whole copy of %0d",
                         seen.data.size(), whole.data.size()));
    if (unclear == 0) begin
      cut_expected(whole.data, spec.length, spec.action, spec.ctag, read, cut);
      $display("%0s: B of %0d bytes (whole copy %0d) with %0d words read leaves aborted as %0d bytes, expected %0d",
               spec.name, spec.length, whole.data.size(), read, seen.data.size(), cut.size());
      if (seen.data.size() != cut.size() || cut_difference(cut, seen.data) != "")
        cut_fail($sformatf("cut copy of %0d bytes, expected %0d, %0s", seen.data.size(), cut.size(),
                           cut_difference(cut, seen.data)));
    end
    if (VARIANT == 0) begin
      int index = cut_line_bytes.size() - 1;
      if (index < 0 || cut_line_marks[index] != 1 ||
          cut_line_first_mark[index] != cut_line_bytes[index] - 1)
        cut_fail($sformatf("gmii_tx_er of the cut copy: %0d marks, the first at byte %0d of %0d",
                           index < 0 ? 0 : cut_line_marks[index],
                           index < 0 ? -1 : cut_line_first_mark[index],
                           index < 0 ? 0 : cut_line_bytes[index]));
    end
  end
  if (VARIANT == 0)
    for (int i = 0; i + 1 < cut_line_bytes.size(); i++)
    if (cut_line_marks[i] != 0) cut_fail($sformatf("gmii_tx_er in frame %0d of the try", i));
  scoreboard.retire_lost();
  scoreboard.lossy = 0;

  // The next copy leaves as it does on an idle switch, and the queue and the cells are empty again
  cut_next_frame(fill + 2, latency);
  cut_queue_state(queued, cells, free);
  if (latency < 0) begin
    cut_fail($sformatf("the next copy did not leave within %0.0f us, QUEUE_LEVEL %0d at port %0d, CELLS_USED %0d at port %0d",
                       CutNextLimit / 1us, queued, CutEgress, cells, CutIngress));
    outcome = 2;
  end else begin
    realtime tolerance = 2 * PortPeriod + 4 * CorePeriod;
    $display("%0s: next copy leaves %0.1f ns after its ingress SFD, %0.1f to %0.1f ns on an idle switch",
             spec.name, latency / 1ns, cut_reference[0] / 1ns, cut_reference[$] / 1ns);
    if (latency < cut_reference[0] - tolerance || latency > cut_reference[$] + tolerance)
      cut_fail($sformatf("next copy leaves %0.1f ns after its ingress SFD, %0.1f to %0.1f ns on an idle switch",
                         latency / 1ns, cut_reference[0] / 1ns, cut_reference[$] / 1ns));
    if (queued != 0 || cells != 0 || free != 1024)
      cut_fail($sformatf("QUEUE_LEVEL %0d, CELLS_USED %0d, FREE_CELLS %0d after the next copy",
                         queued, cells, free));
  end

  // Counters of the try against the model
  begin
    longint frames;
    longint drops;
    longint model_frames = mts_counter(CutEgress, CountTxFrames);
    longint model_drops = mts_counter(CutEgress, CountDropBase + DropFlush);
    read_counter(CutEgress, 0, frames);
    read_counter(CutEgress, DropFlush, drops);
    if (frames != model_frames || drops != model_drops)
      cut_fail($sformatf("TX_FRAMES %0d DROP_FLUSH %0d, model %0d and %0d", frames, drops,
                         model_frames, model_drops));
    if (unclear == 0 &&
        (model_frames - frames_before != 1 + whole_sent + (latency >= 0) ||
         model_drops - drops_before != !whole_sent))
      cut_fail($sformatf("model counts %0d sent and %0d cut", model_frames - frames_before,
                         model_drops - drops_before));
  end
  apb_driver.read(RegFlushCount, value);
  if (value != 32'(mts_flush_count()))
    cut_fail($sformatf("FLUSH_COUNT %0d, model %0d", value, mts_flush_count()));
  apb_driver.read(RegFlushLost, value);
  if (value != 32'(mts_flush_lost()))
    cut_fail($sformatf("FLUSH_LOST %0d, model %0d", value, mts_flush_lost()));
  tap_clear();
endtask

// A case rehearses, then tries until the flush finds the aimed count of B's words read. Returns
// 1 when the egress port hung.
task automatic cut_case(cut_case_t spec, int fill, output bit hung);
  int outcome;
  int pace = -1;
  int slot = 1 << 30;
  cut_begin(spec.name);
  cut_try(spec, fill, pace, slot, outcome);
  for (int try_index = 0; try_index < CutTries && outcome == 1; try_index++) begin
    if (try_index) $display("%0s: aimed at %0d words read and missed, try %0d", spec.name,
                            cut_words(spec.length) - spec.unread, try_index + 1);
    // A few bytes less of A move B's reads against the slots, in case the pace swings
    spec.first_length -= 3;
    cut_try(spec, fill + 4 * (try_index + 1), pace, slot, outcome);
  end
  if (outcome == 1)
    cut_fail($sformatf("no flush of %0d tries found %0d of B's %0d words read", CutTries,
                       cut_words(spec.length) - spec.unread, cut_words(spec.length)));
  hung = outcome == 2;
  cut_end();
endtask

task automatic cut_setup();
  realtime latency;
  int starts = mts_tb_flush_pkg::starts;
  switch_config.port_default(CutIngress, 1 << CutEgress, 0);
  switch_config.stream_config(CutStripStream, 0, 0, 0, 0, 0, 0);
  switch_config.stream_reset(CutStripStream);
  switch_config.fdb_insert(CutStripKey, 0, 1 << CutEgress, 1, CutStripStream);
  switch_config.stream_config(CutInsertStream, 1, 0, 0, 0, 0, 1 << CutEgress);
  switch_config.stream_reset(CutInsertStream);
  switch_config.fdb_insert(CutInsertKey, 0, 1 << CutEgress, 1, CutInsertStream);
  start_abort_tap();
  cut_marks_wanted = 1;

  // A flush on the idle switch gives the cycles from the access cycle of CMD.FLUSH to the flush's
  // first cycle, and the driver's lead to an access cycle is measured on the way
  @(posedge clk);
  exact_write(RegCommand, 32'(1) << CommandFlush, cycles + 40);
  wait_flush_done();
  if (mts_tb_flush_pkg::starts != starts + 1)
    $fatal(1, "%0d flush starts seen for one CMD.FLUSH", mts_tb_flush_pkg::starts - starts);
  cut_flush_delay = int'((mts_tb_flush_pkg::started_at - write_access_end) / CorePeriod);
  $display("flush starts %0d cycles after the access cycle of CMD.FLUSH", cut_flush_delay);

  // The same frame as after each cut, on an idle switch
  for (int i = 0; i < 2; i++) begin
    cut_next_frame(8'hF0 + i, latency);
    if (latency < 0) $fatal(1, "reference frame to port %0d never left", CutEgress);
    cut_reference.push_back(latency);
  end
  cut_reference.sort();
endtask

// +cut_case=NAME runs one case alone
task automatic cut_run(cut_case_t cases[$]);
  string only = "";
  int ran = 0;
  void'($value$plusargs("cut_case=%s", only));
  cut_setup();
  foreach (cases[i]) begin
    bit hung;
    if (only != "" && cases[i].name != only) continue;
    ran++;
    cut_case(cases[i], 16 * i, hung);
    if (hung) begin
      $error("the egress port hung in case %0s, the cases after it were not run", cases[i].name);
      scoreboard.errors++;
      break;
    end
  end
  if (ran == 0) $fatal(1, "no cut case named %0s", only);
  $display("cut cases: %0d passed, %0d failed:%0s", cut_passed, cut_failed, cut_failures);
  check_cells_full();
endtask

function automatic cut_case_t cut_make(string name, int first_length, int length,
                                      int action = CutKeep, bit ctag = 0, int unread = 1);
  cut_case_t spec;
  spec.name = name;
  spec.first_length = first_length;
  spec.length = length;
  spec.action = action;
  spec.ctag = ctag;
  spec.unread = unread;
  return spec;
endfunction

// B's last buffer word holds only stored FCS octets (74 bytes on GMII, 130 on XGMII), behind an
// A of three lengths
task automatic test_flush_fcs_word();
  int firsts[3] = VARIANT == 0 ? '{400, 300, 1000} : '{1200, 800, 2000};
  int length = VARIANT == 0 ? 74 : 130;
  cut_case_t cases[$];
  foreach (firsts[i])
  cases.push_back(cut_make($sformatf("fcs_word_after_%0d", firsts[i]), firsts[i], length));
  cut_run(cases);
endtask

// Every residue of B's length against the buffer word, with only the last word unread or the last
// two, and R-TAG strip, insert and a short padded copy as B
task automatic test_flush_cut_sweep();
  int firsts[3] = VARIANT == 0 ? '{300, 400, 600} : '{800, 1200, 1500};
  int base = VARIANT == 0 ? 72 : 128;
  int longer = VARIANT == 0 ? 128 : 256;
  cut_case_t cases[$];
  for (int residue = 1; residue <= 8; residue++) begin
    cases.push_back(cut_make($sformatf("length_%0d", base + residue), firsts[residue % 3],
                             base + residue));
    cases.push_back(cut_make($sformatf("length_%0d", longer + residue), firsts[(residue + 1) % 3],
                             longer + residue));
  end

  // Last words of 8 and 16 data octets on XGMII: the eight zero bytes reach the end or stop short
  if (VARIANT != 0) begin
    cases.push_back(cut_make("length_140", firsts[1], 140));
    cases.push_back(cut_make("length_148", firsts[1], 148));
  end
  cases.push_back(cut_make($sformatf("two_words_%0d", base + 2), firsts[1], base + 2, CutKeep, 0, 2));
  cases.push_back(cut_make($sformatf("two_words_%0d", base + 8), firsts[1], base + 8, CutKeep, 0, 2));
  cases.push_back(cut_make($sformatf("strip_%0d", base + 4), firsts[1], base + 4, CutStrip));
  cases.push_back(cut_make($sformatf("strip_ctag_%0d", base + 8), firsts[1], base + 8, CutStrip, 1));
  cases.push_back(cut_make($sformatf("insert_%0d", base + 2), firsts[1], base + 2, CutInsert));
  cases.push_back(cut_make("strip_padded_66", firsts[1], 66, CutStrip));

  // On XGMII the same copy with two words unread has only its first word read (see below)
  if (VARIANT == 0) cases.push_back(cut_make("strip_padded_66_two_words", firsts[1], 66, CutStrip, 0, 2));
  cut_run(cases);
endtask

// Cuts near the start of B: its first word alone read, unedited, stripped and with an R-TAG to be
// inserted, and on GMII the second word too, which takes the inserted R-TAG and part of the one
// to be stripped
task automatic test_flush_cut_start();
  int first = VARIANT == 0 ? 400 : 1200;
  int length = VARIANT == 0 ? 64 : 96;
  cut_case_t cases[$];
  cases.push_back(cut_make($sformatf("first_word_%0d", length), first, length, CutKeep, 0,
                           cut_words(length) - 1));
  cases.push_back(cut_make("strip_padded_66_first_word", first, 66, CutStrip, 0, cut_words(66) - 1));
  cases.push_back(cut_make($sformatf("insert_%0d_first_word", length), first, length, CutInsert, 0,
                           cut_words(length) - 1));
  if (VARIANT == 0) begin
    cases.push_back(cut_make("second_word_64", first, 64, CutKeep, 0, 6));
    cases.push_back(cut_make("strip_padded_66_second_word", first, 66, CutStrip, 0, 7));
    cases.push_back(cut_make("insert_64_second_word", first, 64, CutInsert, 0, 6));
  end
  cut_run(cases);
endtask

task automatic run_cut_test(string name, output bit found);
  found = 1;
  case (name)
    "flush_fcs_word": test_flush_fcs_word();
    "flush_cut_sweep": test_flush_cut_sweep();
    "flush_cut_start": test_flush_cut_start();
    default: found = 0;
  endcase
endtask
