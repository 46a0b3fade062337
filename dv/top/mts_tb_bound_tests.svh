// Top-level tests of the queue head protection, the minimum receive gap and the return bound,
// selected by +test=NAME

import "DPI-C" function int mts_queue_head(
  int port,
  int traffic_class
);
import "DPI-C" function int mts_copy_taken(int handle);
import "DPI-C" function int mts_descriptor_upset(
  int handle,
  int site,
  int bits
);

localparam int DescriptorHead = 0;
localparam int DescriptorRing = 1;
localparam int DescriptorRam = 4;

// Head and ring flips come from two processes at once, and both sites pass their arguments
// through package variables
semaphore flip_lock = new(1);

// First preamble byte of the next frame on a transmit line
task automatic wait_line_start(int port);
  if (VARIANT == 0) begin
    do @(posedge tx_clk[port]); while (gmii_tx_en[port] !== 1'b0);
    do @(posedge tx_clk[port]); while (gmii_tx_en[port] !== 1'b1);
  end else begin
    do @(posedge tx_clk[port]);
    while (!(xgmii_txc[port][0] === 1'b1 && xgmii_txd[port][7:0] === 8'hFB));
  end
endtask

// Descriptor ring words written while logging, in the order written, each at its lowest macro
task automatic ring_words(output int probe[$], output int address[$]);
  longint at[$];
  foreach (mts_tb_probe_pkg::writes[i]) begin
    mts_tb_probe_pkg::access_t write = mts_tb_probe_pkg::writes[i];
    bit merged = 0;
    if (probe_ram(write.probe) != DescriptorRam) continue;
    foreach (at[k])
    if (at[k] == write.at && address[k] == write.address) begin
      if (write.probe < probe[k]) probe[k] = write.probe;
      merged = 1;
    end
    if (merged) continue;
    probe.push_back(write.probe);
    address.push_back(write.address);
    at.push_back(write.at);
  end
endtask

// One bit of a waiting head, told to the model against the copy that waits there
task automatic head_flip(int port, int traffic_class, mts_tb_upset_pkg::head_field_e field,
                         int field_bit, output bit uncorrectable);
  int handle = mts_queue_head(port, traffic_class);
  if (handle < 0) $fatal(1, "port %0d class %0d: no copy in the model's head", port, traffic_class);
  flip_lock.get();
  mts_tb_upset_pkg::flip_head(port, traffic_class, field, field_bit);
  flip_lock.put();
  if (!mts_tb_upset_pkg::found) $fatal(1, "no upset site for the queue heads");
  uncorrectable = mts_descriptor_upset(handle, DescriptorHead, 1) != 0;
endtask

task automatic ring_flip(int handle, int probe, int address, int bit_index);
  flip_lock.get();
  probe_flip(probe, address, bit_index);
  flip_lock.put();
  void'(mts_descriptor_upset(handle, DescriptorRing, 1));
endtask

// The copy on the line has been taken, so the next one of its queue is the head
task automatic take_on_line(int port, int traffic_class);
  int handle = mts_queue_head(port, traffic_class);
  if (handle < 0) $fatal(1, "port %0d class %0d: nothing on the line", port, traffic_class);
  void'(mts_copy_taken(handle));
endtask

task automatic descriptor_counts(output logic [31:0] corrected, output logic [31:0] uncorrected,
                                 output logic [31:0] flushes);
  apb_driver.read(RegEccCorrected + RegEccStride * 16'(DescriptorRam), corrected);
  apb_driver.read(RegEccUncorrected + RegEccStride * 16'(DescriptorRam), uncorrected);
  apb_driver.read(RegFlushCount, flushes);
endtask

// Upsets in waiting queue heads. Frames wait behind closed gates on two ports, each in queues of
// its own class, and single bits are flipped in the head flops of copies that entered an empty
// queue, in ring words under such heads, and in ring words before their refill. Once the gates
// open, refilled heads are flipped while the copy ahead of them is on the line, and one ring
// word after its refill. The model counts each take as the read rule gives, and every copy must
// leave intact. A second round flips two bits of one head, which must count one uncorrectable
// error and flush the queued copies.
localparam int HeadFrames = 11;
localparam int HeadIngress[HeadFrames] = '{0, 0, 0, 0, 0, 0, 0, 1, 1, 1, 1};
localparam int HeadClass[HeadFrames] = '{1, 1, 1, 1, 4, 6, 6, 0, 0, 7, 7};
localparam int HeadLength[HeadFrames] = '{1500, 1200, 800, 300, 200, 100, 64, 1000, 600, 2000, 90};
localparam int HeadDoubleLength[3] = '{64, 500, 1000};
localparam int HeadDoubleClass = 3;

task automatic test_head_upsets();
  int port_a = NumPorts > 4 ? 5 : 2;
  int port_b = port_a + 1;
  longint hold_ns = VARIANT == 0 ? 90_000 : 30_000;
  int probe[$];
  int address[$];
  int handle[HeadFrames];
  int position[HeadFrames];
  int seen[MaxPorts][NumClasses];
  logic [31:0] corrected_start;
  logic [31:0] uncorrected_start;
  logic [31:0] flushes_start;
  logic [31:0] corrected;
  logic [31:0] uncorrected;
  logic [31:0] flushes;
  logic [31:0] lost_start;
  logic [31:0] lost;
  longint expected_single;
  bit uncorrectable;
  learn_stations();
  descriptor_counts(corrected_start, uncorrected_start, flushes_start);
  expected_single = mts_ram_single(DescriptorRam);

  // Frames held on both ports, sent one at a time so that the ring writes come in send order
  hold_ports((1 << port_a) | (1 << port_b), hold_ns);
  mts_tb_probe_pkg::writes.delete();
  mts_tb_probe_pkg::logging = 1;
  for (int i = 0; i < HeadFrames; i++) begin
    int egress = HeadIngress[i] == 0 ? port_a : port_b;
    position[i] = seen[egress][HeadClass[i]]++;
    send(HeadIngress[i], make_frame(station(egress), HeadLength[i], HeadClass[i], 1, 8'(16 + i)));
  end
  #(2us);
  mts_tb_probe_pkg::logging = 0;
  mts_tb_probe_pkg::tracking = 1;
  ring_words(probe, address);
  if (probe.size() != HeadFrames)
    $fatal(1, "held frames wrote %0d descriptor ring words, expected %0d", probe.size(), HeadFrames);
  for (int i = 0; i < HeadFrames; i++) begin
    int egress = HeadIngress[i] == 0 ? port_a : port_b;
    if (scoreboard.expected[egress][HeadClass[i]].size() <= position[i])
      $fatal(1, "held frame %0d has no predicted copy", i);
    handle[i] = scoreboard.expected[egress][HeadClass[i]][position[i]].handle;
  end

  // Heads from the enqueue, ring words under them, and ring words before their refill
  head_flip(port_a, 1, mts_tb_upset_pkg::HeadLength, 3, uncorrectable);
  ring_flip(handle[0], probe[0], address[0], 5);
  ring_flip(handle[1], probe[1], address[1], 9);
  head_flip(port_a, 4, mts_tb_upset_pkg::HeadRtagAction, 0, uncorrectable);
  head_flip(port_a, 6, mts_tb_upset_pkg::HeadCheck, 2, uncorrectable);
  ring_flip(handle[6], probe[6], address[6], 12);
  ring_flip(handle[7], probe[7], address[7], 20);
  head_flip(port_b, 7, mts_tb_upset_pkg::HeadCell, 4, uncorrectable);

  // Refilled heads while the copy ahead is on the line. Port A sends classes 6, 4 and 1 in that
  // order, so its fifth copy is the second of class 1. Port B sends class 7 and then class 0.
  fork
    begin
      repeat (5) wait_line_start(port_a);
      #(100ns);
      take_on_line(port_a, 1);
      head_flip(port_a, 1, mts_tb_upset_pkg::HeadCell, 1, uncorrectable);
      wait_line_start(port_a);
      #(100ns);
      take_on_line(port_a, 1);
      ring_flip(handle[3], probe[3], address[3], 7);
    end
    begin
      wait_line_start(port_b);
      #(100ns);
      take_on_line(port_b, 7);
      head_flip(port_b, 7, mts_tb_upset_pkg::HeadCheck, 0, uncorrectable);
      repeat (2) wait_line_start(port_b);
      #(100ns);
      take_on_line(port_b, 0);
      head_flip(port_b, 0, mts_tb_upset_pkg::HeadLength, 6, uncorrectable);
    end
  join
  drain();
  if (scoreboard.matched != HeadFrames)
    $error("%0d of %0d held frames left intact", scoreboard.matched, HeadFrames);
  repeat (100) @(posedge clk);
  descriptor_counts(corrected, uncorrected, flushes);
  $display("head upsets: DESCRIPTOR ECC_CORRECTED %0d, model %0d, of 12 flips",
           corrected - corrected_start, mts_ram_single(DescriptorRam) - expected_single);
  if (corrected - corrected_start != 32'(mts_ram_single(DescriptorRam) - expected_single))
    $error("DESCRIPTOR ECC_CORRECTED grew by %0d, the read rule gives %0d",
           corrected - corrected_start, mts_ram_single(DescriptorRam) - expected_single);
  if (mts_ram_single(DescriptorRam) - expected_single != 10)
    $error("the model counted %0d corrections, the test plans 10",
           mts_ram_single(DescriptorRam) - expected_single);
  if (uncorrected != uncorrected_start || flushes != flushes_start)
    $error("single flips gave %0d uncorrectable descriptor reads and %0d flushes",
           uncorrected - uncorrected_start, flushes - flushes_start);
  check_cells_full();

  // Two bits in one head from the enqueue, with nothing else in any queue
  apb_driver.read(RegFlushLost, lost_start);
  hold_ports(1 << port_a, hold_ns / 2);
  foreach (HeadDoubleLength[i])
    send(0, make_frame(station(port_a), HeadDoubleLength[i], HeadDoubleClass, 1, 8'(48 + i)));
  #(1us);
  head_flip(port_a, HeadDoubleClass, mts_tb_upset_pkg::HeadLength, 0, uncorrectable);
  if (uncorrectable) $error("one flip made the head uncorrectable in the model");
  head_flip(port_a, HeadDoubleClass, mts_tb_upset_pkg::HeadCell, 2, uncorrectable);
  if (!uncorrectable) $error("two flips left the head correctable in the model");
  begin
    realtime limit = $realtime + hold_ns * 1ns;
    do begin
      #(1us);
      apb_driver.read(RegFlushCount, flushes);
    end while (flushes == flushes_start && $realtime < limit);
  end
  repeat (2100) @(posedge clk);
  scoreboard.retire_lost();
  descriptor_counts(corrected, uncorrected, flushes);
  apb_driver.read(RegFlushLost, lost);
  if (flushes - flushes_start != 1)
    $error("an uncorrectable head gave %0d flushes, expected 1", flushes - flushes_start);
  if (uncorrected - uncorrected_start != 32'(mts_ram_double(DescriptorRam)))
    $error("DESCRIPTOR ECC_UNCORRECTED grew by %0d, expected %0d", uncorrected - uncorrected_start,
           mts_ram_double(DescriptorRam));
  if (corrected - corrected_start != 32'(mts_ram_single(DescriptorRam) - expected_single))
    $error("DESCRIPTOR ECC_CORRECTED grew to %0d in the uncorrectable round, expected %0d",
           corrected - corrected_start, mts_ram_single(DescriptorRam) - expected_single);
  if (lost - lost_start != 3) $error("FLUSH_LOST grew by %0d, expected the 3 queued copies",
                                     lost - lost_start);
  check_cells_full();

  // The switch forwards again after the flush
  for (int i = 0; i < 4; i++) begin
    send(0, make_frame(station(port_a), 64 + 100 * i, i, 1, 8'(64 + i)));
    send(port_a, make_frame(station(0), 80 + 100 * i, 7 - i, 1, 8'(72 + i)));
  end
  drain();
  check_cells_full();
endtask

// Minimum receive gap. Every port sends bursts to its partner port at the minimum gap, 8 idle
// bytes on GMII and 5 on XGMII, where the driver takes a lane 4 start whenever lane 0 would
// leave more. The bursts put an oversize frame, a runt, a receive error, an FCS error and on
// XGMII a lost /T/ each right ahead of a good frame, and GMII frames carry preambles of 7 bytes,
// 1 byte or none before the SFD. The short frames take lengths of 64 to 71 bytes, so the /T/
// falls in every lane. Every frame must be received with its counters as the model gives them.
localparam int GapSteps = 13;
localparam string GapKind[GapSteps] = '{
    "good",
    "oversize",
    "good",
    "runt",
    "good",
    "rx_error",
    "good",
    "fcs",
    "good",
    "lost_terminate",
    "good",
    "long",
    "good"
};

int gap_lane_starts[2];

task automatic gap_send(int port, mts_frame_spec spec, bit error, int error_at, int preamble);
  mts_frame frame = new();
  frame.data = spec.data;
  frame.error = error;
  frame.error_at = error_at;
  if (VARIANT == 0) gmii_driver[port].send(frame, preamble);
  else begin
    xgmii_driver[port].send(frame);
    void'(scoreboard.predict(frame));
    gap_lane_starts[frame.start_lane == 4]++;
  end
endtask

task automatic gap_burst(int port, int rounds);
  int partner = port ^ (NumPorts / 2);
  for (int round = 0; round < rounds; round++)
  for (int step = 0; step < GapSteps; step++) begin
    int short_length = 64 + (round * 3 + step * 5 + port) % 8;
    int preamble = (round + step + port) % 3 == 0 ? 0 : (round + step) % 3 == 1 ? 1 : 7;
    bit [7:0] fill = 8'(round * GapSteps + step + 32 * port);
    mts_frame_spec spec;
    case (GapKind[step])
      "oversize": spec = make_frame(station(partner), 2001 + (round * 7 + port) % 9, 0, 0, fill);
      "runt": spec = make_frame(station(partner), 60 - 4 * (round % 4), 0, 0, fill);
      "rx_error", "fcs", "lost_terminate":
      spec = make_frame(station(partner), 100 + round + step, 0, 0, fill);
      "long": spec = make_frame(station(partner), 1518 - 61 * round, step % 8, 1, fill);
      default: spec = make_frame(station(partner), short_length, (round + step) % 8, 1, fill);
    endcase
    case (GapKind[step])
      "rx_error": gap_send(port, spec, 1, 20 + round, preamble);
      "fcs": begin
        spec.data[spec.data.size()-1-round%4] ^= 8'h10;
        gap_send(port, spec, 0, -1, preamble);
      end
      "lost_terminate":
      if (VARIANT != 0) gap_send(port, spec, 1, spec.data.size(), preamble);
      else gap_send(port, spec, 0, -1, preamble);
      default: gap_send(port, spec, 0, -1, preamble);
    endcase
  end
endtask

task automatic test_rx_gap();
  int rounds = VARIANT == 0 ? 3 : 12;
  learn_stations();
  for (int port = 0; port < NumPorts; port++) begin
    gmii_driver[port].ifg_bytes = 8;
    xgmii_driver[port].ifg_bytes = 5;
    xgmii_driver[port].lane4 = 1;
  end
  for (int port = 0; port < NumPorts; port++) begin
    automatic int ingress = port;
    fork
      gap_burst(ingress, rounds);
    join_none
  end
  wait fork;
  drain();
  if (VARIANT != 0) begin
    $display("minimum gap: %0d frames started in lane 0 and %0d in lane 4", gap_lane_starts[0],
             gap_lane_starts[1]);
    if (gap_lane_starts[0] == 0 || gap_lane_starts[1] == 0)
      $error("the bursts did not use both XGMII start lanes");
  end
  check_cells_full();
endtask

// Chain returns near their bound. Two ports send long frames, each multicast to one pair of the
// other ports, that wait behind the closed gates of those ports, which then open at once. Every
// pair sends frames of one length in step with the others, so the last releases of several
// frames are offered in the same cycles from every pair. Meanwhile the released ports receive
// short frames toward the two senders, some with a bad FCS, so admits and frees of dropped frames
// run between the releases. The return probe bound into the cell manager measures each chain
// return of the two senders.
localparam int ReturnFrames = VARIANT == 0 ? 3 : 8;
localparam int ReturnPairs = (NumPorts - 2) / 2;

function automatic bit [47:0] return_group(int pair);
  return 48'h0A00_0000_0C00 | 48'(pair);
endfunction

task automatic test_cell_return();
  int length = VARIANT == 0 ? 1000 : 2000;
  learn_stations();
  for (int pair = 0; pair < ReturnPairs; pair++)
    switch_config.fdb_insert(return_group(pair), 0, 3 << (2 + 2 * pair));
  hold_ports(((1 << NumPorts) - 1) & ~3, VARIANT == 0 ? 100_000 : 40_000);
  for (int port = 0; port < 2; port++) begin
    automatic int ingress = port;
    fork
      for (int i = 0; i < ReturnFrames; i++)
      for (int pair = 0; pair < ReturnPairs; pair++)
      send(ingress, make_frame(return_group(pair), length, i % 8, 1, 8'(64 * ingress + 8 * i + pair)
           ));
    join_none
  end
  wait fork;
  mts_tb_return_pkg::measuring = 1;
  for (int port = 2; port < NumPorts; port++) begin
    automatic int ingress = port;
    fork
      begin
        wait_line_start(ingress);
        for (int i = 0; i < (VARIANT == 0 ? 40 : 120); i++) begin
          mts_frame_spec spec = make_frame(station(i % 2), 64 + (i * 37 + ingress) % 200, i % 8, 1,
                                           8'(i + 16 * ingress));
          if (i % 5 == 4) spec.data[spec.data.size()-1] ^= 8'h01;
          send(ingress, spec);
        end
      end
    join_none
  end
  wait fork;
  drain();
  mts_tb_return_pkg::measuring = 0;
  mts_tb_return_pkg::report(0);
  mts_tb_return_pkg::report(1);
  if (mts_tb_return_pkg::returns[0] + mts_tb_return_pkg::returns[1] != 2 * ReturnFrames * ReturnPairs)
    $error("%0d chain returns of the two senders measured, expected %0d",
           mts_tb_return_pkg::returns[0] + mts_tb_return_pkg::returns[1],
           2 * ReturnFrames * ReturnPairs);
  if (mts_tb_return_pkg::worst[0] > 64 || mts_tb_return_pkg::worst[1] > 64)
    $error("a chain return took %0d cycles, CELL_RETURN_MAX 64", mts_tb_return_pkg::worst[0] >
           mts_tb_return_pkg::worst[1] ? mts_tb_return_pkg::worst[0] : mts_tb_return_pkg::worst[1]);
  check_cells_full();
endtask

task automatic run_bound_test(string name, output bit found);
  found = 1;
  case (name)
    "head_upsets": test_head_upsets();
    "rx_gap": test_rx_gap();
    "cell_return": test_cell_return();
    default: found = 0;
  endcase
endtask
