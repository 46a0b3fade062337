// Top-level testbench of both switch variants
`timescale 1ns / 1fs

module tb_top;
  import mts_tb_pkg::*;

  parameter int VARIANT = 0;
  localparam int NumPorts = VARIANT == 0 ? 8 : 4;
  localparam realtime CorePeriod = 1.876ns;
  localparam realtime PortPeriod = VARIANT == 0 ? 8.0ns : 6.4ns;
  localparam realtime ByteTime = VARIANT == 0 ? 8.0ns : 0.8ns;

  // Clocks, each port clock at its own ppm offset
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic [NumPorts-1:0] rx_clk;
  logic [NumPorts-1:0] tx_clk;
  logic [NumPorts-1:0] rx_rst_n;
  logic [NumPorts-1:0] tx_rst_n;

  always #(CorePeriod / 2) clk = ~clk;

  for (genvar port = 0; port < NumPorts; port++) begin : g_clocks
    localparam realtime RxHalf = PortPeriod * (1.0 + (port - 3.5) * 20.0e-6) / 2;
    localparam realtime TxHalf = PortPeriod * (1.0 - (port - 3.5) * 15.0e-6) / 2;
    initial begin
      rx_clk[port] = 1'b0;
      #(port * 0.37ns);
      forever #(RxHalf) rx_clk[port] = ~rx_clk[port];
    end
    initial begin
      tx_clk[port] = 1'b0;
      #(port * 0.53ns);
      forever #(TxHalf) tx_clk[port] = ~tx_clk[port];
    end
  end

  // Ports and bus
  logic [NumPorts-1:0][7:0] gmii_rxd;
  logic [NumPorts-1:0] gmii_rx_dv;
  logic [NumPorts-1:0] gmii_rx_er;
  logic [NumPorts-1:0][7:0] gmii_txd;
  logic [NumPorts-1:0] gmii_tx_en;
  logic [NumPorts-1:0] gmii_tx_er;
  logic [NumPorts-1:0][63:0] xgmii_rxd;
  logic [NumPorts-1:0][7:0] xgmii_rxc;
  logic [NumPorts-1:0][63:0] xgmii_txd;
  logic [NumPorts-1:0][7:0] xgmii_txc;
  logic [NumPorts-1:0][7:0] gate_state;
  logic irq;

  mts_apb_if apb (.clk(clk));

  for (genvar port = 0; port < NumPorts; port++) begin : g_ports
    mts_gmii_if gmii_rx (.clk(rx_clk[port]));
    mts_gmii_if gmii_tx (.clk(tx_clk[port]));
    mts_xgmii_if xgmii_rx (.clk(rx_clk[port]));
    mts_xgmii_if xgmii_tx (.clk(tx_clk[port]));

    assign gmii_rxd[port] = gmii_rx.data;
    assign gmii_rx_dv[port] = gmii_rx.enable;
    assign gmii_rx_er[port] = gmii_rx.error;
    assign gmii_tx.data = gmii_txd[port];
    assign gmii_tx.enable = gmii_tx_en[port];
    assign gmii_tx.error = gmii_tx_er[port];
    assign xgmii_rxd[port] = xgmii_rx.data;
    assign xgmii_rxc[port] = xgmii_rx.control;
    assign xgmii_tx.data = xgmii_txd[port];
    assign xgmii_tx.control = xgmii_txc[port];

    initial begin
      gmii_rx.data = 8'h00;
      gmii_rx.enable = 1'b0;
      gmii_rx.error = 1'b0;
      xgmii_rx.data = {8{8'h07}};
      xgmii_rx.control = 8'hFF;
    end
  end

  // Switch
  if (VARIANT == 0) begin : g_bus
    mts_switch_bus dut (
        .clk(clk),
        .rst_n(rst_n),
        .rx_clk(rx_clk),
        .rx_rst_n(rx_rst_n),
        .tx_clk(tx_clk),
        .tx_rst_n(tx_rst_n),
        .gmii_rxd(gmii_rxd),
        .gmii_rx_dv(gmii_rx_dv),
        .gmii_rx_er(gmii_rx_er),
        .gmii_txd(gmii_txd),
        .gmii_tx_en(gmii_tx_en),
        .gmii_tx_er(gmii_tx_er),
        .psel(apb.psel),
        .penable(apb.penable),
        .pwrite(apb.pwrite),
        .paddr(apb.paddr),
        .pwdata(apb.pwdata),
        .prdata(apb.prdata),
        .pready(apb.pready),
        .pslverr(apb.pslverr),
        .irq(irq),
        .gate_state(gate_state)
    );
  end else begin : g_payload
    mts_switch_payload dut (
        .clk(clk),
        .rst_n(rst_n),
        .rx_clk(rx_clk),
        .rx_rst_n(rx_rst_n),
        .tx_clk(tx_clk),
        .tx_rst_n(tx_rst_n),
        .xgmii_rxd(xgmii_rxd),
        .xgmii_rxc(xgmii_rxc),
        .xgmii_txd(xgmii_txd),
        .xgmii_txc(xgmii_txc),
        .psel(apb.psel),
        .penable(apb.penable),
        .pwrite(apb.pwrite),
        .paddr(apb.paddr),
        .pwdata(apb.pwdata),
        .prdata(apb.prdata),
        .pready(apb.pready),
        .pslverr(apb.pslverr),
        .irq(irq),
        .gate_state(gate_state)
    );
  end

  // Upset sites inside the core, in either variant. A netlist has no core module to bind to.
`ifndef MTS_NETLIST
  bind mts_switch_core mts_tb_upset_sites u_upset_sites ();
  bind mts_switch_core mts_tb_flush_probe u_flush_probe ();
`endif

  mts_tb_known #(
      .NUM_PORTS(NumPorts),
      .XGMII(VARIANT != 0)
  ) u_known (
      .clk(clk),
      .rst_n(rst_n),
      .tx_clk(tx_clk),
      .tx_rst_n(tx_rst_n),
      .pready(apb.pready),
      .pslverr(apb.pslverr),
      .irq(irq),
      .gate_state(gate_state),
      .gmii_tx_en(gmii_tx_en),
      .gmii_tx_er(gmii_tx_er),
      .xgmii_txc(xgmii_txc)
  );

  // Cover points on the counter block's events
  bind mts_csr_counters mts_tb_cover #(
      .NUM_PORTS(NUM_PORTS)
  ) u_cover (
      .clk                 (clk),
      .rst_n               (rst_n),
      .adm_evt_valid       (adm_evt_valid),
      .adm_evt             (adm_evt),
      .adm_evt_tc          (adm_evt_tc),
      .evt_tx_link_down    (evt_tx_link_down),
      .evt_tx_uncorrectable(evt_tx_uncorrectable),
      .evt_tx_flush        (evt_tx_flush),
      .evt_flush           (evt_flush),
      .evt_ecc_single      (evt_ecc_single),
      .evt_ecc_double      (evt_ecc_double),
      .evt_tmr_clock       (evt_tmr_clock),
      .evt_tmr_gcl         (evt_tmr_gcl),
      .evt_tmr_gate        (evt_tmr_gate)
  );

  // Egress latency and chain return probes
`ifndef MTS_NETLIST
  bind mts_egress_select mts_tb_select_probe u_select_probe (
      .clk           (clk),
      .rst_n         (rst_n),
      .commit        (commit),
      .commit_discard(commit_discard)
  );

  bind mts_csr_counters mts_tb_latency_flush #(
      .NUM_PORTS(NUM_PORTS)
  ) u_flush_probe (
      .clk         (clk),
      .evt_tx_flush(evt_tx_flush),
      .evt_flush   (evt_flush)
  );

  bind mts_cell_mgr mts_tb_return_probe #(
      .NUM_PORTS(NUM_PORTS)
  ) u_return_probe (
      .clk         (clk),
      .rst_n       (rst_n),
      .alloc_first (alloc_first),
      .alloc_ack   (alloc_ack),
      .alloc_ok    (alloc_ok),
      .alloc_cell  (alloc_cell),
      .admit_fire  (admit_valid && admit_ready),
      .admit_head  (admit_head),
      .admit_refcnt(admit_refcnt),
      .free_fire   (free_valid && free_ready),
      .free_offer  (free_valid),
      .free_head   (free_head),
      .free_ncells (free_ncells),
      .free_port   (free_port),
      .rel_valid   (rel_valid),
      .rel_ready   (rel_ready),
      .rel_head    (rel_head),
      .cells_used  (cells_used),
      .flush_active(flush_active)
  );
`endif

  mts_tb_egress_latency #(
      .NUM_PORTS(NumPorts),
      .XGMII(VARIANT != 0),
      .LIMIT(VARIANT == 0 ? 512ns : 256ns),
      .LINE_GAP(VARIANT == 0 ? 96ns : 12.8ns)
  ) u_egress_latency (
      .clk       (clk),
      .rst_n     (rst_n),
      .tx_rst_n  (tx_rst_n),
      .gmii_tx_en(gmii_tx_en),
      .xgmii_txd (xgmii_txd),
      .xgmii_txc (xgmii_txc)
  );

  `include "mts_tb_upsets.svh"

  // Environment
  string test_name;
  string out_dir;
  longint max_cycles = 4_000_000;
  longint cycles;
  mts_apb_driver apb_driver;
  mts_switch_config switch_config;
  mts_scoreboard scoreboard;
  mts_gmii_driver gmii_driver[NumPorts];
  mts_gmii_monitor gmii_monitor[NumPorts];
  mts_xgmii_driver xgmii_driver[NumPorts];
  mts_xgmii_monitor xgmii_monitor[NumPorts];
  mts_upset upsets = new();
  bit check_gates;
  longint guard_ns = 0;
  int seed = 1;

  // Cycle watchdog
  always @(posedge clk) begin
    cycles <= cycles + 1;
    if (cycles > max_cycles)
      $fatal(1, "watchdog: %0s still running after %0d core cycles", test_name, max_cycles);
  end

  // Virtual interfaces by port, built once
  virtual mts_gmii_if  gmii_rx_vif [NumPorts];
  virtual mts_gmii_if  gmii_tx_vif [NumPorts];
  virtual mts_xgmii_if xgmii_rx_vif[NumPorts];
  virtual mts_xgmii_if xgmii_tx_vif[NumPorts];
  for (genvar port = 0; port < NumPorts; port++) begin : g_vif
    initial begin
      gmii_rx_vif[port]  = g_ports[port].gmii_rx;
      gmii_tx_vif[port]  = g_ports[port].gmii_tx;
      xgmii_rx_vif[port] = g_ports[port].xgmii_rx;
      xgmii_tx_vif[port] = g_ports[port].xgmii_tx;
    end
  end

  task automatic build();
    apb.psel = 1'b0;
    apb.penable = 1'b0;
    apb.pwrite = 1'b0;
    apb.paddr = '0;
    apb.pwdata = '0;
    mts_model_init(VARIANT);
    mts_gate_clear();
    apb_driver = new(apb);
    switch_config = new(apb_driver, NumPorts);
    scoreboard = new(NumPorts);
    #0;
    for (int port = 0; port < NumPorts; port++) begin
      int pcap_in = mts_pcap_open($sformatf("%0s/port%0d_in.pcap", out_dir, port));
      int pcap_out = mts_pcap_open($sformatf("%0s/port%0d_out.pcap", out_dir, port));
      if (pcap_in < 0 || pcap_out < 0) $fatal(1, "cannot write pcap files in %0s", out_dir);
      gmii_driver[port]   = new(gmii_rx_vif[port], port, pcap_in);
      gmii_monitor[port]  = new(gmii_tx_vif[port], port, pcap_out);
      xgmii_driver[port]  = new(xgmii_rx_vif[port], port, pcap_in);
      xgmii_monitor[port] = new(xgmii_tx_vif[port], port, pcap_out);
    end
  endtask

  // Monitors feed the scoreboard, drivers feed the model
  task automatic start_checkers();
    for (int port = 0; port < NumPorts; port++) begin
      automatic int index = port;
      fork
        if (VARIANT == 0) gmii_monitor[index].run();
        else xgmii_monitor[index].run();
        forever begin
          mts_frame frame;
          if (VARIANT == 0) gmii_monitor[index].received.get(frame);
          else xgmii_monitor[index].received.get(frame);
          scoreboard.observe(frame);
        end
        forever begin
          mts_frame frame;
          gmii_driver[index].sent.get(frame);
          void'(scoreboard.predict(frame));
        end
      join_none
    end
  endtask

  // The core leaves reset at the second clock edge at which rst_n is high, and the APB driver sets
  // up its transfer in the cycle after the edge at which it is called. Returning one edge after
  // the release puts the next transfer's setup phase in the first cycle after the core reset.
  task automatic release_core_reset();
    @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
  endtask

  task automatic reset_all();
    rst_n = 1'b0;
    for (int port = 0; port < NumPorts; port++) begin
      rx_rst_n[port] = 1'b0;
      tx_rst_n[port] = 1'b0;
    end
    repeat (20) @(posedge clk);
    for (int port = 0; port < NumPorts; port++) begin
      rx_rst_n[port] = 1'b1;
      tx_rst_n[port] = 1'b1;
    end
    release_core_reset();
    wait_init();
  endtask

  // Table accesses wait until the init sequencer is done, so a read of the free cell count
  // returns only then.
  task automatic wait_init();
    logic [31:0] status;
    int polls = 0;
    do begin
      apb_driver.read(RegStatus, status);
      if (++polls > 1000) $fatal(1, "STATUS.INIT_DONE not set after %0d reads", polls);
    end while (!status[StatusInitDone]);
    switch_config.enable_ports();
  endtask

  // PTP time against simulation time, from one snapshot that acts PTP_CMD_LATENCY cycles after
  // the first access cycle of its write
  task automatic calibrate_ptp();
    longint  now;
    realtime issued;
    @(posedge clk);
    issued = $realtime + CorePeriod;
    switch_config.ptp_now(now);
    scoreboard.ptp_offset  = now - longint'((issued + 4 * CorePeriod) / 1ns);
    scoreboard.byte_time   = ByteTime;
    scoreboard.check_gates = 1;
  endtask

  task automatic send(int port, mts_frame_spec spec, bit error = 0, int error_at = -1,
                      bit ignore = 0);
    mts_frame frame = new();
    frame.data = spec.data;
    frame.error = error;
    frame.error_at = error_at;
    frame.ignore = ignore;
    if (VARIANT == 0) gmii_driver[port].send(frame);
    else begin
      xgmii_driver[port].send(frame);
      void'(scoreboard.predict(frame));
    end
  endtask

  function automatic mts_frame_spec make_frame(bit [47:0] destination, int length, int pcp = 0,
                                               bit ctag = 0, bit [7:0] fill = 0);
    mts_frame_spec spec = new();
    spec.destination = destination;
    spec.length = length;
    spec.pcp = 3'(pcp);
    spec.ctag = ctag;
    spec.vid = 0;
    spec.ethertype = 16'h88B5;
    spec.seed = fill;
    spec.build();
    return spec;
  endfunction

  // Wait until every predicted copy has left, then for the line to settle
  task automatic drain(longint limit_cycles = 2_000_000);
    longint start = cycles;
    // A frame that a driver has just sent is predicted by the checker process; let it run first
    @(posedge clk);
    while (scoreboard.outstanding() && cycles - start < limit_cycles) repeat (100) @(posedge clk);
    repeat (5000) @(posedge clk);
    scoreboard.report_missing();
  endtask

  task automatic check_cells_full();
    int free;
    switch_config.free_cells(free);
    if (free != 1024) $error("free cells %0d at the end, expected 1024", free);
    if (mts_free_cells() != 1024) $error("model holds %0d free cells at the end", mts_free_cells());
  endtask

  // The coverage runs leave the tshark check to the same tests under make test
  function automatic int check_pcaps();
    if ($test$plusargs("no_pcap_check")) return 0;
    return $system($sformatf("python3 dv/top/pcap_check.py %0s", out_dir));
  endfunction

  task automatic finish();
    int status;
    switch_config.check_counters();
    switch_config.check_queue_drops();
    mts_pcap_close_all();
    u_known.report();
    status = check_pcaps();
    if (status != 0) $error("tshark check of the pcap files failed");
    $display("%0s: %0d frames matched, %0d PTP corrections checked, %0d scoreboard errors",
             test_name, scoreboard.matched, scoreboard.checked_ptp, scoreboard.errors);
    if (scoreboard.errors == 0 && status == 0) $display("TEST PASSED");
    else $error("%0s failed", test_name);
    $finish;
  endtask

  `include "mts_tb_tests.svh"

  `include "mts_tb_review_tests.svh"

  `include "mts_tb_payload_tests.svh"

  `include "mts_tb_cover_tests.svh"

  `include "mts_tb_plan_cover.svh"

  `include "mts_tb_error_tests.svh"
  `include "mts_tb_bound_tests.svh"

  `include "mts_tb_mm_tests.svh"

  `include "mts_tb_repair_egress_tests.svh"

  `include "mts_tb_repair_tests.svh"

  `include "mts_tb_spacing_tests.svh"
  `include "mts_tb_cut_tests.svh"

  // The checkers run in a process of their own, so a test's wait fork never waits for them
  bit built;
  initial begin
    wait (built);
    start_checkers();
  end

  initial begin
    bit found;
    if (!$value$plusargs("test=%s", test_name)) test_name = "smoke";
    if (!$value$plusargs("out_dir=%s", out_dir)) out_dir = ".";
    void'($value$plusargs("max_cycles=%d", max_cycles));
    void'($value$plusargs("seed=%d", seed));
    build();
    built = 1;
    reset_all();
    calibrate_ptp();
    run_review_test(test_name, found);
    if (!found) run_payload_test(test_name, found);
    if (!found) run_cover_test(test_name, found);
    if (!found) run_error_test(test_name, found);
    if (!found) run_bound_test(test_name, found);
    if (!found) run_mm_test(test_name, found);
    if (!found) run_repair_egress_test(test_name, found);
    if (!found) run_repair_test(test_name, found);
    if (!found) run_spacing_test(test_name, found);
    if (!found) run_cut_test(test_name, found);
    if (!found) run_test(test_name);
    finish();
  end
endmodule
