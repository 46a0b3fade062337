// Unit testbench of the register block, bus variant with a payload instance for the sizes
interface csr_apb_if (
    input logic clk
);
  logic        psel;
  logic        penable;
  logic        pwrite;
  logic [15:0] paddr;
  logic [31:0] pwdata;
  logic [31:0] prdata;
  logic        pready;
  logic        pslverr;
endinterface

module tb_csr;
  import mts_pkg::*;
  import mts_lookup_pkg::*;
  import mts_gcl_pkg::*;
  import mts_csr_pkg::*;

  localparam int Ports = BusNumPorts;
  localparam int SmallPorts = PayloadNumPorts;
  localparam int WatchdogCycles = 5000000;

  logic clk = 1'b0;
  logic rst_n;
  always #1 clk = !clk;

  longint cyc = 0;
  always @(posedge clk) cyc <= cyc + 1;

  // The cycle that starts at the edge just waited for
  function automatic longint now_cycle();
    return cyc + 1;
  endfunction

  initial begin
    repeat (WatchdogCycles) @(posedge clk);
    $fatal(1, "watchdog: test still running after %0d cycles", WatchdogCycles);
  end

  int errors = 0;

  task automatic check(bit condition, string message);
    if (!condition) begin
      errors++;
      $error("%s", message);
    end
  endtask

  // ---------------------------------------------------------------------------------------------
  // APB master: starts in the cycle after the edge it is called at

  class csr_apb_driver;
    virtual csr_apb_if vif;
    int waits;
    longint first_access;

    function new(virtual csr_apb_if vif);
      this.vif = vif;
    endfunction

    task automatic access (bit write, logic [15:0] address, logic [31:0] wdata,
                           output logic [31:0] rdata, output bit error);
      int waited = 0;
      vif.psel <= 1'b1;
      vif.penable <= 1'b0;
      vif.pwrite <= write;
      vif.paddr <= address;
      vif.pwdata <= wdata;
      @(posedge vif.clk);
      vif.penable <= 1'b1;
      first_access = tb_csr.now_cycle();
      @(negedge vif.clk);
      tb_csr.take_snapshot();
      @(posedge vif.clk);
      while (vif.pready !== 1'b1) begin
        if (++waited > 20000) $fatal(1, "APB access to %04x: no pready", address);
        @(posedge vif.clk);
      end
      waits = waited;
      rdata = vif.prdata;
      error = vif.pslverr;
      vif.psel <= 1'b0;
      vif.penable <= 1'b0;
    endtask

    task automatic write(logic [15:0] address, logic [31:0] data, bit expect_error = 0);
      logic [31:0] unused;
      bit error;
      access (1'b1, address, data, unused, error);
      if (error !== expect_error) begin
        tb_csr.errors++;
        $error("write %04x = %08x: pslverr %0d, expected %0d", address, data, error, expect_error);
      end
    endtask

    task automatic read(logic [15:0] address, output logic [31:0] data);
      bit error;
      access (1'b0, address, '0, data, error);
      if (error !== 1'b0) begin
        tb_csr.errors++;
        $error("read %04x: pslverr", address);
      end
    endtask

    task automatic expect_read(logic [15:0] address, logic [31:0] expected, string what = "");
      logic [31:0] data;
      read(address, data);
      if (data !== expected) begin
        tb_csr.errors++;
        $error("read %04x %s: %08x, expected %08x", address, what, data, expected);
      end
    endtask
  endclass

  // ---------------------------------------------------------------------------------------------
  // Bus instance

  csr_apb_if apb_bus (clk);
  csr_apb_if apb_small (clk);

  logic irq;
  logic core_ready;
  logic flush_active;
  logic [CellW:0] free_cells;
  logic cfg_scrub_enable;
  logic flush_cmd;
  logic cfg_port_enable[Ports];
  logic [TcW-1:0] cfg_default_tc[Ports];
  logic [VidW-1:0] cfg_default_vid[Ports];
  logic [NumTc-1:0][TcW-1:0] cfg_pcp_map[Ports];
  logic [MaxPorts-1:0] cfg_default_mask[Ports];
  logic [CellW:0] cfg_quota[Ports];
  logic [31:0] cfg_rx_latency[Ports];
  logic [31:0] cfg_tx_latency[Ports];
  logic [15:0] cfg_guard_ns[Ports];
  logic [QueueCntW-1:0] cfg_queue_limit[Ports][NumTc];
  logic rx_ready[Ports];
  logic tx_ready[Ports];
  logic [CellW:0] cells_used[Ports];
  logic [QueueCntW-1:0] queue_level[Ports][NumTc];
  logic [QueueCntW-1:0] queue_held[Ports][NumTc];
  mts_mac_pkg::mm_cfg_t mm_cfg[Ports];
  mts_mac_pkg::mm_status_t mm_status[Ports];
  mts_mac_pkg::mm_count_t mm_count[Ports];
  logic gate_hold[Ports];
  logic [63:0] cfg_increment;
  logic set_valid;
  logic [TimeNsW-1:0] set_ns;
  logic [TimeFracW-1:0] set_frac;
  logic add_valid;
  logic [TimeNsW-1:0] add_ns;
  logic [TimeFracW-1:0] add_frac;
  logic [TimeNsW-1:0] now_ns;
  logic [TimeFracW-1:0] now_frac;
  logic [TimeNsW-1:0] res_ns;
  logic [TimeFracW-1:0] res_frac;
  logic ts_pop;
  logic ts_sel_tx;
  logic [PortW-1:0] ts_sel_port;
  ts_entry_t ts_head;
  logic [ResStampW-1:0] ts_head_res;
  logic [2:0] ts_count;
  logic ts_overflow_rx[Ports];
  logic ts_overflow_tx[Ports];
  logic evt_ts_push;
  logic fdb_cmd_valid;
  logic fdb_cmd_ready;
  fdb_cmd_t fdb_cmd;
  logic fdb_rsp_done;
  fdb_rsp_t fdb_rsp;
  logic stream_cmd_valid;
  logic stream_cmd_ready;
  stream_cmd_t stream_cmd;
  logic stream_rsp_valid;
  stream_rsp_t stream_rsp;
  logic gcl_cmd_valid;
  logic gcl_cmd_ready;
  gcl_cmd_t gcl_cmd;
  logic gcl_rsp_valid;
  gcl_rsp_t gcl_rsp;
  logic cfg_gate_enable[Ports];
  logic [TimeNsW-1:0] cfg_admin_base[Ports];
  logic [31:0] cfg_admin_cycle[Ports];
  logic [31:0] cfg_admin_extension[Ports];
  logic [GclIdxW:0] cfg_admin_length[Ports];
  logic gcl_change_valid[Ports];
  logic gcl_change_ready[Ports];
  gcl_change_rsp_t gcl_change_rsp[Ports];
  logic gcl_cancel[Ports];
  gcl_status_t gcl_status[Ports];
  logic evt_gcl_swap[Ports];
  logic adm_evt_valid;
  admit_event_t adm_evt;
  logic [TcW-1:0] adm_evt_tc;
  logic [MaxPorts-1:0] adm_evt_refused;
  logic evt_tx_frame[Ports];
  logic evt_tx_link_down[Ports];
  logic evt_tx_uncorrectable[Ports];
  logic evt_tx_flush[Ports];
  logic flush_clear;
  logic evt_flush;
  logic [NumRams-1:0] evt_ecc_single;
  logic [NumRams-1:0] evt_ecc_double;
  logic [1:0] evt_tmr_clock;
  logic evt_tmr_gcl;
  logic evt_tmr_gate[Ports];
  logic [NumRams-1:0] inj_ecc_req;
  logic inj_ecc_double;
  logic [2:0] inj_ecc_bit;
  logic [1:0] inj_ecc_lane;
  logic [NumRams-1:0] inj_ecc_done;
  logic tmr_inj_clock_valid;
  logic tmr_inj_clock;
  logic tmr_inj_gate_valid[Ports];
  logic tmr_inj_gcl_req;
  logic tmr_inj_gcl_done;
  logic [1:0] tmr_inj_copy;
  logic [6:0] tmr_inj_bit;

  mts_csr #(
      .NUM_PORTS  (Ports),
      .BUF_LANES  (BusBufLanes),
      .CELL_WORDS (BusCellWords),
      .QUEUE_DEPTH(BusQueueDepth)
  ) dut (
      .clk                 (clk),
      .rst_n               (rst_n),
      .psel                (apb_bus.psel),
      .penable             (apb_bus.penable),
      .pwrite              (apb_bus.pwrite),
      .paddr               (apb_bus.paddr),
      .pwdata              (apb_bus.pwdata),
      .prdata              (apb_bus.prdata),
      .pready              (apb_bus.pready),
      .pslverr             (apb_bus.pslverr),
      .irq                 (irq),
      .core_ready          (core_ready),
      .flush_active        (flush_active),
      .free_cells          (free_cells),
      .cfg_scrub_enable    (cfg_scrub_enable),
      .flush_cmd           (flush_cmd),
      .cfg_port_enable     (cfg_port_enable),
      .cfg_default_tc      (cfg_default_tc),
      .cfg_default_vid     (cfg_default_vid),
      .cfg_pcp_map         (cfg_pcp_map),
      .cfg_default_mask    (cfg_default_mask),
      .cfg_quota           (cfg_quota),
      .cfg_rx_latency      (cfg_rx_latency),
      .cfg_tx_latency      (cfg_tx_latency),
      .cfg_guard_ns        (cfg_guard_ns),
      .cfg_queue_limit     (cfg_queue_limit),
      .rx_ready            (rx_ready),
      .tx_ready            (tx_ready),
      .cells_used          (cells_used),
      .queue_level         (queue_level),
      .queue_held          (queue_held),
      .mm_cfg              (mm_cfg),
      .mm_status           (mm_status),
      .mm_count            (mm_count),
      .gate_hold           (gate_hold),
      .cfg_increment       (cfg_increment),
      .set_valid           (set_valid),
      .set_ns              (set_ns),
      .set_frac            (set_frac),
      .add_valid           (add_valid),
      .add_ns              (add_ns),
      .add_frac            (add_frac),
      .now_ns              (now_ns),
      .now_frac            (now_frac),
      .res_ns              (res_ns),
      .res_frac            (res_frac),
      .ts_pop              (ts_pop),
      .ts_sel_tx           (ts_sel_tx),
      .ts_sel_port         (ts_sel_port),
      .ts_head             (ts_head),
      .ts_head_res         (ts_head_res),
      .ts_count            (ts_count),
      .ts_overflow_rx      (ts_overflow_rx),
      .ts_overflow_tx      (ts_overflow_tx),
      .evt_ts_push         (evt_ts_push),
      .fdb_cmd_valid       (fdb_cmd_valid),
      .fdb_cmd_ready       (fdb_cmd_ready),
      .fdb_cmd             (fdb_cmd),
      .fdb_rsp_done        (fdb_rsp_done),
      .fdb_rsp             (fdb_rsp),
      .stream_cmd_valid    (stream_cmd_valid),
      .stream_cmd_ready    (stream_cmd_ready),
      .stream_cmd          (stream_cmd),
      .stream_rsp_valid    (stream_rsp_valid),
      .stream_rsp          (stream_rsp),
      .gcl_cmd_valid       (gcl_cmd_valid),
      .gcl_cmd_ready       (gcl_cmd_ready),
      .gcl_cmd             (gcl_cmd),
      .gcl_rsp_valid       (gcl_rsp_valid),
      .gcl_rsp             (gcl_rsp),
      .cfg_gate_enable     (cfg_gate_enable),
      .cfg_admin_base      (cfg_admin_base),
      .cfg_admin_cycle     (cfg_admin_cycle),
      .cfg_admin_extension (cfg_admin_extension),
      .cfg_admin_length    (cfg_admin_length),
      .gcl_change_valid    (gcl_change_valid),
      .gcl_change_ready    (gcl_change_ready),
      .gcl_change_rsp      (gcl_change_rsp),
      .gcl_cancel          (gcl_cancel),
      .gcl_status          (gcl_status),
      .evt_gcl_swap        (evt_gcl_swap),
      .adm_evt_valid       (adm_evt_valid),
      .adm_evt             (adm_evt),
      .adm_evt_tc          (adm_evt_tc),
      .adm_evt_refused     (adm_evt_refused),
      .evt_tx_frame        (evt_tx_frame),
      .evt_tx_link_down    (evt_tx_link_down),
      .evt_tx_uncorrectable(evt_tx_uncorrectable),
      .evt_tx_flush        (evt_tx_flush),
      .flush_clear         (flush_clear),
      .evt_flush           (evt_flush),
      .evt_ecc_single      (evt_ecc_single),
      .evt_ecc_double      (evt_ecc_double),
      .evt_tmr_clock       (evt_tmr_clock),
      .evt_tmr_gcl         (evt_tmr_gcl),
      .evt_tmr_gate        (evt_tmr_gate),
      .inj_ecc_req         (inj_ecc_req),
      .inj_ecc_double      (inj_ecc_double),
      .inj_ecc_bit         (inj_ecc_bit),
      .inj_ecc_lane        (inj_ecc_lane),
      .inj_ecc_done        (inj_ecc_done),
      .tmr_inj_clock_valid (tmr_inj_clock_valid),
      .tmr_inj_clock       (tmr_inj_clock),
      .tmr_inj_gate_valid  (tmr_inj_gate_valid),
      .tmr_inj_gcl_req     (tmr_inj_gcl_req),
      .tmr_inj_gcl_done    (tmr_inj_gcl_done),
      .tmr_inj_copy        (tmr_inj_copy),
      .tmr_inj_bit         (tmr_inj_bit)
  );

  // ---------------------------------------------------------------------------------------------
  // Payload instance, idle neighbours, for the sizes and the ports it lacks

  logic small_unused_bit[SmallPorts];
  logic small_zero_bit[SmallPorts];
  logic [CellW:0] small_zero_cells[SmallPorts];
  logic [QueueCntW-1:0] small_levels[SmallPorts][NumTc];
  gcl_change_rsp_t small_refusal[SmallPorts];
  gcl_status_t small_status[SmallPorts];
  mts_mac_pkg::mm_cfg_t small_mm_cfg[SmallPorts];
  mts_mac_pkg::mm_status_t small_mm_status[SmallPorts];
  mts_mac_pkg::mm_count_t small_mm_count[SmallPorts];
  mts_mac_pkg::mm_status_t small_report = '{
      verify_state: mts_mac_pkg::VerifyInitial,
      active: 1'b0,
      frag_size: 2'd0
  };

  always_comb begin
    for (int port = 0; port < SmallPorts; port++) begin
      small_zero_bit[port] = 1'b0;
      small_zero_cells[port] = '0;
      small_refusal[port] = '0;
      small_status[port] = '0;
      small_status[port].gates = 8'hFF;
      small_mm_status[port] = port == 2 ? small_report : '{
          verify_state: mts_mac_pkg::VerifyInitial,
          active: 1'b0,
          frag_size: 2'd0
      };
      small_mm_count[port] = '0;
      for (int tc = 0; tc < NumTc; tc++) small_levels[port][tc] = '0;
    end
  end

  mts_csr #(
      .NUM_PORTS  (SmallPorts),
      .BUF_LANES  (PayloadBufLanes),
      .CELL_WORDS (PayloadCellWords),
      .QUEUE_DEPTH(PayloadQueueDepth)
  ) dut_small (
      .clk                 (clk),
      .rst_n               (rst_n),
      .psel                (apb_small.psel),
      .penable             (apb_small.penable),
      .pwrite              (apb_small.pwrite),
      .paddr               (apb_small.paddr),
      .pwdata              (apb_small.pwdata),
      .prdata              (apb_small.prdata),
      .pready              (apb_small.pready),
      .pslverr             (apb_small.pslverr),
      .irq                 (),
      .core_ready          (1'b1),
      .flush_active        (1'b0),
      .free_cells          ('0),
      .cfg_scrub_enable    (),
      .flush_cmd           (),
      .cfg_port_enable     (),
      .cfg_default_tc      (),
      .cfg_default_vid     (),
      .cfg_pcp_map         (),
      .cfg_default_mask    (),
      .cfg_quota           (),
      .cfg_rx_latency      (),
      .cfg_tx_latency      (),
      .cfg_guard_ns        (),
      .cfg_queue_limit     (),
      .rx_ready            (small_zero_bit),
      .tx_ready            (small_zero_bit),
      .cells_used          (small_zero_cells),
      .queue_level         (small_levels),
      .queue_held          (small_levels),
      .mm_cfg              (small_mm_cfg),
      .mm_status           (small_mm_status),
      .mm_count            (small_mm_count),
      .gate_hold           (small_zero_bit),
      .cfg_increment       (),
      .set_valid           (),
      .set_ns              (),
      .set_frac            (),
      .add_valid           (),
      .add_ns              (),
      .add_frac            (),
      .now_ns              ('0),
      .now_frac            ('0),
      .res_ns              ('0),
      .res_frac            ('0),
      .ts_pop              (),
      .ts_sel_tx           (),
      .ts_sel_port         (),
      .ts_head             ('0),
      .ts_head_res         ('0),
      .ts_count            ('0),
      .ts_overflow_rx      (small_zero_bit),
      .ts_overflow_tx      (small_zero_bit),
      .evt_ts_push         (1'b0),
      .fdb_cmd_valid       (),
      .fdb_cmd_ready       (1'b0),
      .fdb_cmd             (),
      .fdb_rsp_done        (1'b0),
      .fdb_rsp             ('0),
      .stream_cmd_valid    (),
      .stream_cmd_ready    (1'b0),
      .stream_cmd          (),
      .stream_rsp_valid    (1'b0),
      .stream_rsp          ('0),
      .gcl_cmd_valid       (),
      .gcl_cmd_ready       (1'b0),
      .gcl_cmd             (),
      .gcl_rsp_valid       (1'b0),
      .gcl_rsp             ('0),
      .cfg_gate_enable     (),
      .cfg_admin_base      (),
      .cfg_admin_cycle     (),
      .cfg_admin_extension (),
      .cfg_admin_length    (),
      .gcl_change_valid    (),
      .gcl_change_ready    (small_zero_bit),
      .gcl_change_rsp      (small_refusal),
      .gcl_cancel          (),
      .gcl_status          (small_status),
      .evt_gcl_swap        (small_zero_bit),
      .adm_evt_valid       (1'b0),
      .adm_evt             ('0),
      .adm_evt_tc          ('0),
      .adm_evt_refused     ('0),
      .evt_tx_frame        (small_zero_bit),
      .evt_tx_link_down    (small_zero_bit),
      .evt_tx_uncorrectable(small_zero_bit),
      .evt_tx_flush        (small_zero_bit),
      .flush_clear         (1'b0),
      .evt_flush           (1'b0),
      .evt_ecc_single      ('0),
      .evt_ecc_double      ('0),
      .evt_tmr_clock       ('0),
      .evt_tmr_gcl         (1'b0),
      .evt_tmr_gate        (small_zero_bit),
      .inj_ecc_req         (),
      .inj_ecc_double      (),
      .inj_ecc_bit         (),
      .inj_ecc_lane        (),
      .inj_ecc_done        ('0),
      .tmr_inj_clock_valid (),
      .tmr_inj_clock       (),
      .tmr_inj_gate_valid  (small_unused_bit),
      .tmr_inj_gcl_req     (),
      .tmr_inj_gcl_done    (1'b0),
      .tmr_inj_copy        (),
      .tmr_inj_bit         ()
  );

  csr_apb_driver apb;
  csr_apb_driver apb_payload;

  `include "tb_csr_stubs.svh"
  `include "tb_csr_tests.svh"

endmodule
