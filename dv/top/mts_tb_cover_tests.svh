// Top-level tests for the cover points of the test plan, selected by +test=cover_NAME

// R-TAG insert, strip and keep on 64-byte, mid-size and 2,000-byte frames, with and without a
// C-tag. Port 0 sends untagged frames of a generating stream toward port 1 (insert), port 2 tagged
// frames of a stream whose copies leave port 3 without the tag (strip), and port 1 tagged frames
// of a stream that keeps it on port 2.
localparam int CoverRtagLengths[3] = '{64, 1000, 2000};
localparam bit [47:0] CoverInsertKey = 48'h0A00_0000_3030;
localparam bit [47:0] CoverStripKey = 48'h0A00_0000_3131;
localparam bit [47:0] CoverKeepKey = 48'h0A00_0000_3232;

task automatic test_cover_rtag();
  learn_stations();
  switch_config.stream_config(30, 1, 0, 0, 0, 0, 8'b0000_0010);
  switch_config.stream_reset(30);
  switch_config.fdb_insert(CoverInsertKey, 0, 8'b0000_0010, 1, 30);
  switch_config.stream_config(31, 0, 0, 0, 0, 0, 8'b0000_0000);
  switch_config.stream_reset(31);
  switch_config.fdb_insert(CoverStripKey, 0, 8'b0000_1000, 1, 31);
  switch_config.stream_config(32, 0, 0, 0, 0, 0, 8'b0000_0100);
  switch_config.stream_reset(32);
  switch_config.fdb_insert(CoverKeepKey, 0, 8'b0000_0100, 1, 32);
  fork
    foreach (CoverRtagLengths[i])
    for (int ctag = 0; ctag < 2; ctag++)
    send(0, make_frame(CoverInsertKey, CoverRtagLengths[i], 0, ctag[0], 8'(2 * i + ctag)));
    foreach (CoverRtagLengths[i])
    for (int ctag = 0; ctag < 2; ctag++)
    send(2, make_rtag_frame(CoverStripKey, CoverRtagLengths[i], 2 * i + ctag, ctag[0], 8'(16 + i)));
    foreach (CoverRtagLengths[i])
    for (int ctag = 0; ctag < 2; ctag++)
    send(1, make_rtag_frame(CoverKeepKey, CoverRtagLengths[i], 2 * i + ctag, ctag[0], 8'(32 + i)));
  join
  drain();
  for (int stream = 30; stream <= 32; stream++) stream_check(stream);
  check_cells_full();
endtask

// Every recovery outcome on one stream, vector algorithm with a history of 4 and the shortest
// reset timeout. The numbers come from one port in order, so the model knows the order in which
// recovery sees them: 0 passes after the reset, 1 passes, 1 again is a duplicate, 3 passes out of
// order, 2 passes out of order, 2 again is a duplicate and 40 is rogue. Then the residence clock
// crosses a timeout unit, so 100 resets the recovery and passes, and 101 passes.
localparam bit [47:0] CoverFrerKey = 48'h0A00_0000_4040;
localparam int CoverFrerStream = 40;
localparam longint CoverTimeoutUnit = 64'd1 << 20;

task automatic test_cover_frer();
  int numbers[$] = '{0, 1, 1, 3, 2, 2, 40};
  longint now;
  learn_stations();
  switch_config.stream_config(CoverFrerStream, 0, 1, 0, 4, 1, 8'b0000_0010);
  switch_config.stream_reset(CoverFrerStream);
  switch_config.fdb_insert(CoverFrerKey, 0, 8'b0000_0010, 1, CoverFrerStream);

  // Without a time step the PTP time equals the residence clock. The first numbers must pass
  // within one timeout unit, or the recovery would be reset among them.
  now = ptp_time();
  if (CoverTimeoutUnit - now % CoverTimeoutUnit < 200_000)
    wait_until_ptp(now - now % CoverTimeoutUnit + CoverTimeoutUnit + 20_000);
  foreach (numbers[i]) send(0, make_rtag_frame(CoverFrerKey, 100 + 8 * i, numbers[i], i[0], 8'(i)));
  drain();
  stream_check(CoverFrerStream);

  now = ptp_time();
  wait_until_ptp(now - now % CoverTimeoutUnit + CoverTimeoutUnit + 20_000);
  send(0, make_rtag_frame(CoverFrerKey, 200, 100, 0, 8'h64));
  send(0, make_rtag_frame(CoverFrerKey, 200, 101, 1, 8'h65));
  drain();
  stream_check(CoverFrerStream);
  if (mts_stream_counter(CoverFrerStream, 4) != 1)
    $error("model: %0d recovery resets, expected 1", mts_stream_counter(CoverFrerStream, 4));
  check_cells_full();
endtask

// Sync, Delay_Req, Pdelay_Req and Pdelay_Resp over L2 and over UDP/IPv4, each timestamped at both
// ports with its own messageType, and each correction exactly the difference of the two stamps.
// The peer delay messages are 54 bytes long, so they get ten more zero bytes and the lengths in
// their headers grow to match.
function automatic mts_frame_spec make_ptp_message(bit [47:0] destination, bit udp, bit ctag,
                                                   int message_type, int sequence_id,
                                                   longint correction);
  mts_frame_spec spec = make_ptp(destination, udp, ctag, sequence_id, correction);
  int ip = (ctag ? 16 : 12) + 2;
  int header = ip + (udp ? 28 : 0);
  spec.data = spec.data[0:spec.data.size()-5];
  spec.data[header] = 8'(message_type);
  if (message_type >= 2) begin
    repeat (10) spec.data.insert(header + 44, 8'h00);
    spec.data[header+3] = 8'd54;
    if (udp) begin
      spec.data[ip+3]  = 8'd82;
      spec.data[ip+25] = 8'd62;
    end
  end
  append_fcs(spec.data);
  return spec;
endfunction

task automatic test_cover_ptp_messages();
  learn_stations();
  switch_config.port_latency(0, {-16'sd150, 16'h4000}, 0);
  switch_config.port_latency(1, 0, {16'd60, 16'h1000});
  stamps_clear(0);
  stamps_clear(1);
  for (int udp = 0; udp < 2; udp++) begin
    int base_sent = scoreboard.ptp_port.size();
    for (int message = 0; message < 4; message++) begin
      send(0, make_ptp_message(
           station(1), udp[0], message[0], message, 700 + 4 * udp + message, 64'(1111 * message)));
      #(6us);
    end
    drain();
    for (int message = 0; message < 4; message++) begin
      bit rx_valid;
      bit tx_valid;
      int rx_type;
      int tx_type;
      int rx_id;
      int tx_id;
      longint rx_stamp;
      longint tx_stamp;
      int index = -1;
      int wanted = 700 + 4 * udp + message;
      switch_config.stamp_pop(0, 0, rx_valid, rx_type, rx_id, rx_stamp);
      switch_config.stamp_pop(1, 1, tx_valid, tx_type, tx_id, tx_stamp);
      if (!rx_valid || !tx_valid || rx_id != wanted || tx_id != wanted || rx_type != message ||
          tx_type != message) begin
        $error(
            "timestamp FIFOs: receive %0d type %0d id %0d, transmit %0d type %0d id %0d, expected type %0d id %0d",
            rx_valid, rx_type, rx_id, tx_valid, tx_type, tx_id, message, wanted);
        continue;
      end
      for (int k = base_sent; k < scoreboard.ptp_port.size(); k++)
      if (scoreboard.ptp_sequence_id[k] == wanted && scoreboard.ptp_port[k] == 1) index = k;
      if (index < 0) begin
        $error("no PTP frame with sequenceId %0d left port 1", wanted);
        continue;
      end
      if (scoreboard.ptp_added[index] != mts_correction(rx_stamp, tx_stamp, 0, 0))
        $error(
            "sequenceId %0d (messageType %0d): correction added %0h, timestamp FIFOs give %0h",
            wanted,
            message,
            scoreboard.ptp_added[index],
            mts_correction(
                rx_stamp, tx_stamp, 0, 0
            )
        );
    end
  end
  check_cells_full();
endtask

// Each port's receive and transmit reset alone, once with a frame on its line and once with the
// port idle, then the core reset with the switch idle. Every reset is followed by an access in the
// first cycle after its release and by frames that must pass.
task automatic port_ready(int port, int which, bit expected, string when);
  logic [31:0] value;
  apb_driver.read(switch_config.port_register(port, PortStatus), value);
  if (value[which] != expected)
    $error("port %0d: %0s %0d %0s", port, which == 0 ? "RX_READY" : "TX_READY", value[which], when);
endtask

task automatic cover_rx_reset(int port, bit traffic);
  int partner = (port + 1) % NumPorts;
  if (traffic) begin
    // Other ports keep sending, and this port's long frame is cut
    background_traffic(3, port);
    fork
      send(port, make_frame(station(partner), 1500, 0, 0, 8'(8 * port + 1)));
      begin
        repeat (VARIANT == 0 ? 400 : 60) @(posedge rx_clk[port]);
        if (VARIANT == 0) gmii_driver[port].cut_requested = 1;
        else xgmii_driver[port].cut_requested = 1;
        rx_rst_n[port] = 1'b0;
      end
    join
  end else begin
    @(posedge rx_clk[port]);
    rx_rst_n[port] = 1'b0;
    repeat (50) @(posedge rx_clk[port]);
  end
  port_ready(port, 0, 0, "during the receive reset");
  repeat (VARIANT == 0 ? 1 : 4) @(posedge rx_clk[port]);
  rx_rst_n[port] <= 1'b1;

  // A frame in the first cycle after the release is ignored and not counted
  send(port, make_frame(station(partner), 64, 0, 0, 8'(8 * port + 2)), 0, -1, 1);
  repeat (100) @(posedge rx_clk[port]);
  port_ready(port, 0, 1, "100 cycles after the receive reset");
  send(port, make_frame(station(partner), 64 + 40 * port, 0, 0, 8'(8 * port + 3)));
  wait fork;
  drain();
endtask

task automatic cover_tx_reset(int port, bit traffic);
  int sender = (port + NumPorts - 1) % NumPorts;
  int cut_before = scoreboard.cut_frames;
  logic [31:0] value;
  if (traffic) begin
    // The first copy is cut on the line, and the second ends during the reset
    fork
      for (int i = 0; i < 2; i++)
      send(sender, make_frame(station(port), 1500, 0, 0, 8'(8 * port + 4 + i)));
      begin
        if (VARIANT == 0) @(posedge gmii_tx_en[port]);
        else wait_xgmii_start(port);
        repeat (VARIANT == 0 ? 400 : 60) @(posedge tx_clk[port]);
        scoreboard.tx_reset_begin(port);
        mts_tx_reset(port, 1);
        tx_rst_n[port] = 1'b0;
      end
    join
  end else begin
    @(posedge tx_clk[port]);
    scoreboard.link_is_down[port] = 1;
    mts_tx_reset(port, 1);
    tx_rst_n[port] = 1'b0;
  end
  port_ready(port, 1, 0, "during the transmit reset");
  repeat (2000) @(posedge tx_clk[port]);

  // Nothing is on its way to the port around the release
  tx_rst_n[port] <= 1'b1;
  mts_tx_reset(port, 0);
  apb_driver.read(switch_config.port_register(port, PortStatus), value);
  #(1us);
  port_ready(port, 1, 1, "1 us after the transmit reset");
  scoreboard.link_is_down[port] = 0;
  foreach (ResetTxLengths[i])
    send(sender, make_frame(station(port), ResetTxLengths[i], 0, 0, 8'(8 * port + 6 + i)));
  drain();
  if (traffic && scoreboard.cut_frames != cut_before + 1)
    $error(
        "port %0d: %0d frames cut by the transmit reset, expected 1",
        port,
        scoreboard.cut_frames - cut_before
    );
endtask

task automatic cover_core_reset_idle();
  logic [31:0] value;
  drain();
  rst_n = 1'b0;
  repeat (30) @(posedge clk);
  scoreboard.forget_all();
  mts_model_core_reset();
  mts_gate_clear();
  release_core_reset();
  apb_driver.read(RegId, value);
  if (value != IdValue) $error("ID read %08x in the first cycle after the core reset", value);
  wait_init();
  calibrate_ptp();
  learn_stations();
  for (int port = 0; port < NumPorts; port++)
    send(port, make_frame(station((port + 1) % NumPorts), 64 + 100 * port, 0, 0, 8'(port)));
  drain();
endtask

// APB transfers cut by a core reset, with the switch idle. The master holds each access phase
// across the release, and the switch refuses it with pslverr and zero prdata in the second cycle
// after the core reset ends, which is the fourth cycle after rst_n rises.
task automatic core_reset_for_apb();
  rst_n = 1'b0;
  repeat (30) begin
    @(negedge clk);
    if (apb.pready !== 1'b0 || apb.pslverr !== 1'b0)
      $error("APB transfer completed in the core reset");
  end
  scoreboard.forget_all();
  mts_model_core_reset();
  mts_gate_clear();
endtask

// Called at the clock edge at which the core reset ends
task automatic apb_refused_after_release(string what);
  @(negedge clk);
  if (apb.pready !== 1'b0) $error("%0s: pready in the first cycle after the core reset", what);
  @(negedge clk);
  if (apb.pready !== 1'b1 || apb.pslverr !== 1'b1 || apb.prdata !== '0)
    $error(
        "%0s: pready %b pslverr %b prdata %08x in the second cycle after the core reset",
        what,
        apb.pready,
        apb.pslverr,
        apb.prdata
    );
  @(posedge clk);
  apb.psel <= 1'b0;
  apb.penable <= 1'b0;
endtask

task automatic test_apb_reset();
  logic [31:0] value;

  // A read of ID cut in its wait states
  drain();
  @(posedge clk);
  apb.psel <= 1'b1;
  apb.penable <= 1'b0;
  apb.pwrite <= 1'b0;
  apb.paddr <= RegId;
  @(posedge clk);
  apb.penable <= 1'b1;
  @(posedge clk);
  core_reset_for_apb();
  @(posedge clk);
  rst_n <= 1'b1;
  repeat (2) begin
    @(negedge clk);
    if (apb.pready !== 1'b0) $error("pready while the core reset is being released");
    @(posedge clk);
  end
  apb_refused_after_release("read cut by the core reset");
  apb_driver.read(RegId, value);
  if (value != IdValue) $error("ID read %08x after a refused read", value);
  wait_init();

  // A write of INT_MASK set up in the last cycle of the core reset
  core_reset_for_apb();
  @(posedge clk);
  rst_n <= 1'b1;
  @(posedge clk);
  apb.psel <= 1'b1;
  apb.penable <= 1'b0;
  apb.pwrite <= 1'b1;
  apb.paddr <= RegIntMask;
  apb.pwdata <= 32'h7FF;
  @(posedge clk);
  apb.penable <= 1'b1;
  apb_refused_after_release("write set up in the core reset");
  apb_driver.read(RegIntMask, value);
  if (value != 0) $error("INT_MASK %08x after a refused write", value);

  // A write set up in the first cycle after the core reset takes effect
  core_reset_for_apb();
  release_core_reset();
  apb_driver.write(RegIntMask, 32'h7FF);
  apb_driver.read(RegIntMask, value);
  if (value != 32'h7FF) $error("INT_MASK %08x after a write in the first cycle", value);
  apb_driver.write(RegIntMask, 0);
  wait_init();

  calibrate_ptp();
  learn_stations();
  for (int port = 0; port < NumPorts; port++)
    send(port, make_frame(station((port + 1) % NumPorts), 64 + 100 * port, 0, 0, 8'(port)));
  drain();
  check_cells_full();
endtask

task automatic test_cover_resets();
  learn_stations();
  for (int port = 0; port < NumPorts; port++) begin
    cover_rx_reset(port, 1);
    cover_rx_reset(port, 0);
    cover_tx_reset(port, 1);
    cover_tx_reset(port, 0);
  end
  check_cells_full();
  cover_core_reset_idle();
  check_cells_full();
endtask

// Every traffic class refused by the fit rule just before a close and sent in a later window.
// Port p gates the classes c with c modulo the port count equal to p. Its list opens them for a
// window one byte time (four at 10 Gb/s) too short for a 64-byte copy, which is queued before it
// opens, and then for 20 us, in which every copy must leave.
task automatic test_cover_gate_classes();
  longint short_window = VARIANT == 0 ? FitFloor + FitWire + FitLatencyEarly - 8 :
      PayloadFitFloor + PayloadFitWire + PayloadFitLatencyEarly - 4;
  longint change[MaxPorts];
  longint latest = 0;
  learn_stations();
  for (int port = 0; port < NumPorts; port++) begin
    int classes = 0;
    int gates[$];
    longint intervals[$];
    logic [31:0] low;
    logic [31:0] high;
    for (int traffic_class = port; traffic_class < NumClasses; traffic_class += NumPorts)
    classes |= 1 << traffic_class;
    gates = '{8'h00, classes, 8'h00, classes, 8'h00};
    intervals = '{20_000, short_window, 8_000, 20_000, 0};
    intervals[4] = 100_000 - intervals[0] - intervals[1] - intervals[2] - intervals[3];
    switch_config.gate_list(port, gates, intervals, ptp_time() + 20_000, 100_000);
    gcl_read(port, GclChangeTimeLow, low);
    gcl_read(port, GclChangeTimeHigh, high);
    change[port] = longint'({high, low});
    if (change[port] > latest) latest = change[port];
  end
  wait_until_ptp(latest + 1_000);
  for (int port = 0; port < NumPorts; port++) begin
    automatic int egress = port;
    fork
      for (int traffic_class = egress; traffic_class < NumClasses; traffic_class += NumPorts)
      send((egress + 1) % NumPorts, make_frame(
           station(egress), 64, traffic_class, 1, 8'(traffic_class)));
    join_none
  end
  wait fork;
  drain();
  for (int port = 0; port < NumPorts; port++) begin
    longint open = change[port] + 20_000 + short_window + 8_000;
    if (scoreboard.out_sfd[port].size() != NumClasses / NumPorts)
      $error(
          "port %0d: %0d copies left, expected %0d",
          port,
          scoreboard.out_sfd[port].size(),
          NumClasses / NumPorts
      );
    foreach (scoreboard.out_sfd[port][i]) begin
      longint sfd = longint'(scoreboard.out_sfd[port][i] / 1ns) + scoreboard.ptp_offset;
      if (sfd < open || sfd > open + 20_000)
        $error(
            "port %0d: a copy left at PTP %0d ns, outside the long window %0d to %0d",
            port,
            sfd,
            open,
            open + 20_000
        );
    end
  end
  check_cells_full();
endtask

task automatic run_cover_test(string name, output bit found);
  found = 1;
  case (name)
    "cover_rtag": test_cover_rtag();
    "cover_frer": test_cover_frer();
    "cover_ptp_messages": test_cover_ptp_messages();
    "cover_resets": test_cover_resets();
    "apb_reset": test_apb_reset();
    "cover_gate_classes": test_cover_gate_classes();
    default: found = 0;
  endcase
endtask
