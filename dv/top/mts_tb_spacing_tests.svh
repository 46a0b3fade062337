// Top-level tests of back-to-back starts on one egress port, selected by +test=NAME

localparam int SpacingIngress = 0;
localparam int SpacingEgress = 1;
localparam int SpacingBatch = 24;
localparam longint SpacingCycleNs = 1_000_000;

// PRE_RELEASE_EXTRA in whole transmit cycles, rounded up (64 bus, 40 payload)
localparam int SpacingReleaseExtraNs = VARIANT == 0 ? 511 : 256;
localparam int SpacingTxTenthsNs = VARIANT == 0 ? 80 : 64;
localparam int SpacingReleaseExtraCycles =
    (SpacingReleaseExtraNs * 10 + SpacingTxTenthsNs - 1) / SpacingTxTenthsNs;

// R-TAG actions, and the streams and keys that give them on the egress port
localparam int SpacingPlain = 0;
localparam int SpacingInsert = 1;
localparam int SpacingStrip = 2;
localparam int SpacingKeep = 3;
localparam int SpacingInsertStream = 50;
localparam int SpacingStripStream = 51;
localparam int SpacingKeepStream = 52;
localparam bit [47:0] SpacingPlainKey = 48'h0A00_0000_5A00;
localparam bit [47:0] SpacingInsertKey = 48'h0A00_0000_5A01;
localparam bit [47:0] SpacingStripKey = 48'h0A00_0000_5A02;
localparam bit [47:0] SpacingKeepKey = 48'h0A00_0000_5A03;

typedef struct {
  int action;
  bit ctag;
  int length;
} spacing_copy_t;

// Kinds that the tour puts in every order: short copies of each action with and without a C-tag,
// stripped ones on both sides of the padding edge, and long copies
localparam int SpacingKinds = 11;
localparam string SpacingKindNames[SpacingKinds] = '{
    "strip padded", "strip padded C", "strip", "strip C", "insert", "insert C", "plain", "plain C",
    "keep", "keep C", "long"};
localparam int SpacingLongActions[11] = '{
    SpacingStrip, SpacingInsert, SpacingPlain, SpacingStrip, SpacingInsert, SpacingKeep,
    SpacingStrip, SpacingPlain, SpacingInsert, SpacingKeep, SpacingStrip};
localparam bit SpacingLongTags[11] = '{1, 0, 1, 0, 1, 0, 1, 0, 0, 1, 0};
localparam int SpacingLongLengths[11] = '{
    1129, 1000, 2000, 2000, 2000, 1518, 1517, 1201, 1499, 1777, 1130};

realtime spacing_period;
int spacing_number;
int spacing_pairs;
int spacing_exact;
int spacing_late;
int spacing_late_max;
string spacing_late_worst;
int spacing_allowance;
int spacing_missed[SpacingKinds][SpacingKinds];
int spacing_seen[SpacingKinds][SpacingKinds];

function automatic string spacing_name(spacing_copy_t copy);
  string actions[4] = '{"plain", "inserted", "stripped", "kept"};
  return $sformatf("%0s%0d octets %0s", copy.ctag ? "C-tagged " : "", copy.length,
                   actions[copy.action]);
endfunction

// Length on the line and wire time in transmit cycles, from the transmission selection rule
function automatic int spacing_edited_length(spacing_copy_t copy);
  int length = copy.length;
  if (copy.action == SpacingInsert) length += 6;
  if (copy.action == SpacingStrip) length -= 6;
  return length < 64 ? 64 : length;
endfunction

function automatic int spacing_wire_cycles(spacing_copy_t copy);
  int length = spacing_edited_length(copy);
  return VARIANT == 0 ? length + 20 : payload_wire_bytes(length) / 8;
endfunction

// The copy of a kind at its nth occurrence, so the lengths of a kind step through their range
function automatic spacing_copy_t spacing_kind_copy(int kind, int occurrence);
  spacing_copy_t copy;
  copy.ctag = kind % 2;
  case (kind)
    0, 1: begin
      copy.action = SpacingStrip;
      copy.length = 64 + (occurrence + 3 * kind) % 6;
    end
    2, 3: begin
      copy.action = SpacingStrip;
      copy.length = 70 + (occurrence * 7 + kind) % 11;
    end
    4, 5: begin
      copy.action = SpacingInsert;
      copy.length = 64 + (occurrence * 3 + kind) % 17;
    end
    6, 7: begin
      copy.action = SpacingPlain;
      copy.length = 64 + (occurrence * 5 + kind) % 17;
    end
    8, 9: begin
      copy.action = SpacingKeep;
      copy.length = 64 + (occurrence * 11 + kind) % 17;
    end
    default: begin
      copy.action = SpacingLongActions[occurrence % 11];
      copy.ctag = SpacingLongTags[occurrence % 11];
      copy.length = SpacingLongLengths[occurrence % 11];
    end
  endcase
  return copy;
endfunction

// An Euler circuit of the complete digraph on the kinds, loops included, so every kind follows
// every kind once
function automatic void spacing_tour(ref int tour[$]);
  int next[SpacingKinds];
  int stack[$];
  tour.delete();
  stack.push_back(0);
  while (stack.size() != 0) begin
    int node = stack[$];
    if (next[node] < SpacingKinds) begin
      stack.push_back(next[node]);
      next[node]++;
    end else begin
      tour.push_front(node);
      void'(stack.pop_back());
    end
  end
endfunction

function automatic mts_frame_spec spacing_frame(spacing_copy_t copy);
  bit [7:0] fill = 8'(spacing_number * 37);
  spacing_number++;
  case (copy.action)
    SpacingInsert: return make_frame(SpacingInsertKey, copy.length, 0, copy.ctag, fill);
    SpacingStrip:
    return make_rtag_frame(SpacingStripKey, copy.length, spacing_number, copy.ctag, fill);
    SpacingKeep:
    return make_rtag_frame(SpacingKeepKey, copy.length, spacing_number, copy.ctag, fill);
    default: return make_frame(SpacingPlainKey, copy.length, 0, copy.ctag, fill);
  endcase
endfunction

task automatic spacing_setup();
  int mask = 1 << SpacingEgress;
  logic [31:0] low;
  logic [31:0] high;
  // The gates change by GATE_ENABLE writes, which the gate model does not follow
  scoreboard.check_gates = 0;
  switch_config.fdb_insert(SpacingPlainKey, 0, mask);
  switch_config.stream_config(SpacingInsertStream, 1, 0, 0, 0, 0, mask);
  switch_config.stream_reset(SpacingInsertStream);
  switch_config.fdb_insert(SpacingInsertKey, 0, mask, 1, SpacingInsertStream);
  switch_config.stream_config(SpacingStripStream, 0, 0, 0, 0, 0, 0);
  switch_config.stream_reset(SpacingStripStream);
  switch_config.fdb_insert(SpacingStripKey, 0, mask, 1, SpacingStripStream);
  switch_config.stream_config(SpacingKeepStream, 0, 0, 0, 0, 0, mask);
  switch_config.stream_reset(SpacingKeepStream);
  switch_config.fdb_insert(SpacingKeepKey, 0, mask, 1, SpacingKeepStream);

  // One entry with every gate closed, so the port sends only while GATE_ENABLE is clear
  switch_config.gate_list(SpacingEgress, '{8'h00}, '{SpacingCycleNs}, ptp_time() + 10_000,
                          SpacingCycleNs);
  gcl_read(SpacingEgress, GclChangeTimeLow, low);
  gcl_read(SpacingEgress, GclChangeTimeHigh, high);
  wait_until_ptp(longint'({high, low}) + 100);

  // Transmit period of the egress port, over many edges because of its ppm offset
  begin
    realtime first;
    @(posedge tx_clk[SpacingEgress]);
    first = $realtime;
    repeat (1000) @(posedge tx_clk[SpacingEgress]);
    spacing_period = ($realtime - first) / 1000;
  end
endtask

// Queue the copies behind the closed gates, clear GATE_ENABLE, and check every start against the
// start of the copy before it plus that copy's wire time. A start may be late by up to
// spacing_allowance cycles, which is nonzero only in the preemptible stream, where a frame waits
// for its release level of words.
task automatic spacing_batch(string label, spacing_copy_t copies[$], int kinds[$] = '{});
  int first = scoreboard.out_sfd[SpacingEgress].size();
  int count = copies.size();
  int exact = 0;
  int late = 0;
  logic [31:0] level;
  int polls = 0;
  apb_driver.write(switch_config.gcl_register(SpacingEgress, GclControl), 1);
  #(100ns);
  foreach (copies[i]) send(SpacingIngress, spacing_frame(copies[i]));
  do begin
    #(200ns);
    apb_driver.read(switch_config.port_register(SpacingEgress, PortQueueLevel), level);
  end while (level != 32'(count) && ++polls < 500);
  if (level != 32'(count)) begin
    $error("%0s: %0d copies queued behind the closed gates, %0d sent", label, level, count);
    scoreboard.errors++;
  end
  apb_driver.write(switch_config.gcl_register(SpacingEgress, GclControl), 0);

  polls = 0;
  while (scoreboard.out_sfd[SpacingEgress].size() < first + count && ++polls < 2000) #(1us);
  if (scoreboard.out_sfd[SpacingEgress].size() < first + count) begin
    $error("%0s: %0d of %0d copies left", label, scoreboard.out_sfd[SpacingEgress].size() - first,
           count);
    scoreboard.errors++;
    return;
  end

  for (int i = 0; i < count; i++) begin
    int length = scoreboard.out_length[SpacingEgress][first+i];
    int seen;
    int expected;
    if (length != spacing_edited_length(copies[i])) begin
      $error("%0s: copy %0d (%0s) left as %0d octets, expected %0d", label, i,
             spacing_name(copies[i]), length, spacing_edited_length(copies[i]));
      scoreboard.errors++;
    end
    if (i == 0) continue;
    seen = int'((scoreboard.out_sfd[SpacingEgress][first+i] -
                 scoreboard.out_sfd[SpacingEgress][first+i-1]) / spacing_period);
    expected = spacing_wire_cycles(copies[i-1]);
    spacing_pairs++;
    if ($test$plusargs("spacing_dump"))
      $display("%0s: %0s, then %0s: %0d cycles, wire time %0d", label, spacing_name(copies[i-1]),
               spacing_name(copies[i]), seen, expected);
    if (kinds.size() == count) spacing_seen[kinds[i-1]][kinds[i]]++;
    if (seen == expected) begin
      exact++;
      continue;
    end
    if (kinds.size() == count) spacing_missed[kinds[i-1]][kinds[i]]++;
    if (seen > expected && seen - expected <= spacing_allowance) begin
      late++;
      if (seen - expected > spacing_late_max) begin
        spacing_late_max = seen - expected;
        spacing_late_worst = $sformatf("%0s, copy %0d (%0s) after copy %0d (%0s)", label, i,
                                       spacing_name(copies[i]), i - 1, spacing_name(copies[i-1]));
      end
      continue;
    end
    $error("%0s: copy %0d (%0s) starts %0d transmit cycles after copy %0d (%0s), whose wire time is %0d cycles, allowed %0d to %0d",
           label, i, spacing_name(copies[i]), seen, i - 1, spacing_name(copies[i-1]), expected,
           expected, expected + spacing_allowance);
    scoreboard.errors++;
  end
  spacing_exact += exact;
  spacing_late += late;
  $display("%0s: %0d copies, %0d of %0d spacings equal to the wire time, %0d late within %0d cycles",
           label, count, exact, count - 1, late, spacing_allowance);
endtask

task automatic spacing_run();
  spacing_copy_t pair[$];
  spacing_copy_t copies[$];
  int tour[$];
  int kinds[$];
  int occurrences[SpacingKinds];
  string label;
  spacing_setup();

  // C-tagged 65 octets stripped, then untagged 66 octets stripped, both padded to 64
  pair.push_back('{SpacingStrip, 1, 65});
  pair.push_back('{SpacingStrip, 0, 66});
  copies = {pair, pair, pair};
  spacing_batch("stripped and padded pairs", copies);

  // Every stripped length across the padding edge, untagged and then C-tagged
  copies.delete();
  for (int length = 64; length <= 76; length++)
    for (int ctag = 0; ctag < 2; ctag++) copies.push_back('{SpacingStrip, ctag[0], length});
  spacing_batch("stripped lengths 64 to 76", copies);

  // Longer copies right behind the first short copies of a run
  copies = '{'{SpacingPlain, 0, 64}, '{SpacingInsert, 0, 1499}};
  spacing_batch("plain 64 then inserted 1,499", copies);
  copies = '{'{SpacingStrip, 1, 77}, '{SpacingStrip, 0, 2000}};
  spacing_batch("stripped 77 then stripped 2,000", copies);
  copies = '{'{SpacingStrip, 0, 68}, '{SpacingKeep, 0, 74}, '{SpacingPlain, 0, 300}};
  spacing_batch("stripped 68, kept 74, then plain 300", copies);

  // The tour in batches that share their end copies, so every pair of neighbours is measured once
  spacing_tour(tour);
  for (int start = 0; start + 1 < tour.size(); start += SpacingBatch - 1) begin
    copies.delete();
    kinds.delete();
    for (int i = start; i < start + SpacingBatch && i < tour.size(); i++) begin
      int kind = tour[i];
      spacing_copy_t copy = spacing_kind_copy(kind, occurrences[kind]);
      occurrences[kind] = occurrences[kind] + 1;
      copies.push_back(copy);
      kinds.push_back(kind);
    end
    label = $sformatf("tour copies %0d to %0d", start, start + copies.size() - 1);
    spacing_batch(label, copies, kinds);
  end

  $display("%0s: %0d of %0d spacings equal to the wire time, %0d late, at most %0d transmit cycles late (allowed %0d)",
           test_name, spacing_exact, spacing_pairs, spacing_late, spacing_late_max,
           spacing_allowance);
  if (spacing_late_max != 0) $display("%0s: latest start in %0s", test_name, spacing_late_worst);
  for (int earlier = 0; earlier < SpacingKinds; earlier++) begin
    string row = "";
    for (int later = 0; later < SpacingKinds; later++) begin
      if (spacing_seen[earlier][later] == 0)
        $error("kind %0s is never followed by kind %0s", SpacingKindNames[earlier],
               SpacingKindNames[later]);
      if (spacing_missed[earlier][later] != 0)
        row = {row, $sformatf(" %0s (%0d of %0d)", SpacingKindNames[later],
                              spacing_missed[earlier][later], spacing_seen[earlier][later])};
    end
    if (row != "") $display("spacing not exact after %0s:%0s", SpacingKindNames[earlier], row);
  end
  drain();
endtask

task automatic test_spacing();
  spacing_run();
  check_cells_full();
endtask

// The same copies in the preemptible stream, with preemption active and no express frame. A frame
// committed while a short one is on the line may start up to PRE_RELEASE_EXTRA late.
task automatic test_spacing_preemptible();
  spacing_allowance = SpacingReleaseExtraCycles;
  mm_start();
  mm_config(SpacingEgress, 1, 1, 0);
  mm_classes(SpacingEgress, 8'h01);
  spacing_run();
  for (int i = 0; i < scoreboard.out_stream[SpacingEgress].size(); i++)
    if (scoreboard.out_stream[SpacingEgress][i] != 1 ||
        scoreboard.out_fragments[SpacingEgress][i] != 1) begin
      $error("copy %0d left in stream %0d as %0d fragments, expected one preemptible mPacket", i,
             scoreboard.out_stream[SpacingEgress][i], scoreboard.out_fragments[SpacingEgress][i]);
      scoreboard.errors++;
    end
  mm_check_counters();
  mm_finish();
  check_cells_full();
endtask

task automatic run_spacing_test(string name, output bit found);
  found = 1;
  case (name)
    "spacing": test_spacing();
    "spacing_preemptible": test_spacing_preemptible();
    default: found = 0;
  endcase
endtask
