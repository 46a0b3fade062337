// Register block: the APB3 slave with the global, PTP clock and port registers, interrupts and
// error injection, around the counter bank, the table access engines and the read path. Address,
// direction and write data are registered in the setup phase, so every decision in the access
// phase comes from flops. Writes complete in their first access cycle unless their group holds
// them. Reads complete after ApbReadWait wait states. A timestamp pop happens in the cycle in
// which the read starts, and the other read side effects in the cycle in which it completes.
module mts_csr
  import mts_pkg::*;
  import mts_lookup_pkg::*;
  import mts_gcl_pkg::*;
  import mts_csr_pkg::*;
#(
    parameter int unsigned NUM_PORTS   = BusNumPorts,
    parameter int unsigned BUF_LANES   = BusBufLanes,
    parameter int unsigned CELL_WORDS  = BusCellWords,
    parameter int unsigned QUEUE_DEPTH = BusQueueDepth
) (
    input logic clk,
    /* verilator lint_off SYNCASYNCNET */
    // The assertions' disable iff reads the reset as well, never a flop.
    input logic rst_n,
    /* verilator lint_on SYNCASYNCNET */

    // APB3
    input  logic        psel,
    input  logic        penable,
    input  logic        pwrite,
    input  logic [15:0] paddr,
    input  logic [31:0] pwdata,
    output logic [31:0] prdata,
    output logic        pready,
    output logic        pslverr,
    output logic        irq,

    // Core state
    input  logic           core_ready,
    input  logic           flush_active,
    input  logic [CellW:0] free_cells,
    output logic           cfg_scrub_enable,
    output logic           flush_cmd,

    // Port configuration and status
    output logic                          cfg_port_enable [NUM_PORTS],
    output logic [      TcW-1:0]          cfg_default_tc  [NUM_PORTS],
    output logic [     VidW-1:0]          cfg_default_vid [NUM_PORTS],
    output logic [    NumTc-1:0][TcW-1:0] cfg_pcp_map     [NUM_PORTS],
    output logic [ MaxPorts-1:0]          cfg_default_mask[NUM_PORTS],
    output logic [      CellW:0]          cfg_quota       [NUM_PORTS],
    output logic [         31:0]          cfg_rx_latency  [NUM_PORTS],
    output logic [         31:0]          cfg_tx_latency  [NUM_PORTS],
    output logic [         15:0]          cfg_guard_ns    [NUM_PORTS],
    output logic [QueueCntW-1:0]          cfg_queue_limit [NUM_PORTS][NumTc],
    input  logic                          rx_ready        [NUM_PORTS],
    input  logic                          tx_ready        [NUM_PORTS],
    input  logic [      CellW:0]          cells_used      [NUM_PORTS],
    input  logic [QueueCntW-1:0]          queue_level     [NUM_PORTS][NumTc],
    input  logic [QueueCntW-1:0]          queue_held      [NUM_PORTS][NumTc],

    // MAC merge sublayer of each port, and the voted hold of its gate engine
    output mts_mac_pkg::mm_cfg_t                mm_cfg          [NUM_PORTS],
    output logic                    [NumTc-1:0] mm_class_preempt[NUM_PORTS],
    input  mts_mac_pkg::mm_status_t             mm_status       [NUM_PORTS],
    input  mts_mac_pkg::mm_count_t              mm_count        [NUM_PORTS],
    input  logic                                gate_hold       [NUM_PORTS],

    // PTP clock
    output logic [         63:0] cfg_increment,
    output logic                 set_valid,
    output logic [  TimeNsW-1:0] set_ns,
    output logic [TimeFracW-1:0] set_frac,
    output logic                 add_valid,
    output logic [  TimeNsW-1:0] add_ns,
    output logic [TimeFracW-1:0] add_frac,
    input  logic [  TimeNsW-1:0] now_ns,
    input  logic [TimeFracW-1:0] now_frac,
    input  logic [  TimeNsW-1:0] res_ns,
    input  logic [TimeFracW-1:0] res_frac,

    // Timestamp FIFOs
    output logic                      ts_pop,
    output logic                      ts_sel_tx,
    output logic      [    PortW-1:0] ts_sel_port,
    input  ts_entry_t                 ts_head,
    input  logic      [ResStampW-1:0] ts_head_res,
    input  logic      [          2:0] ts_count,
    input  logic                      ts_overflow_rx[NUM_PORTS],
    input  logic                      ts_overflow_tx[NUM_PORTS],
    input  logic                      evt_ts_push,

    // FDB
    output logic     fdb_cmd_valid,
    input  logic     fdb_cmd_ready,
    output fdb_cmd_t fdb_cmd,
    input  logic     fdb_rsp_done,
    input  fdb_rsp_t fdb_rsp,

    // Stream table
    output logic        stream_cmd_valid,
    input  logic        stream_cmd_ready,
    output stream_cmd_t stream_cmd,
    input  logic        stream_rsp_valid,
    input  stream_rsp_t stream_rsp,

    // Gate control lists and gate engines
    output logic                          gcl_cmd_valid,
    input  logic                          gcl_cmd_ready,
    output gcl_cmd_t                      gcl_cmd,
    input  logic                          gcl_rsp_valid,
    input  gcl_rsp_t                      gcl_rsp,
    output logic                          cfg_gate_enable    [NUM_PORTS],
    output logic            [TimeNsW-1:0] cfg_admin_base     [NUM_PORTS],
    output logic            [       31:0] cfg_admin_cycle    [NUM_PORTS],
    output logic            [       31:0] cfg_admin_extension[NUM_PORTS],
    output logic            [  GclIdxW:0] cfg_admin_length   [NUM_PORTS],
    output logic                          gcl_change_valid   [NUM_PORTS],
    input  logic                          gcl_change_ready   [NUM_PORTS],
    input  gcl_change_rsp_t               gcl_change_rsp     [NUM_PORTS],
    output logic                          gcl_cancel         [NUM_PORTS],
    input  gcl_status_t                   gcl_status         [NUM_PORTS],
    input  logic                          evt_gcl_swap       [NUM_PORTS],

    // Counter events
    input logic                        adm_evt_valid,
    input admit_event_t                adm_evt,
    input logic         [     TcW-1:0] adm_evt_tc,
    input logic         [MaxPorts-1:0] adm_evt_refused,
    input logic                        evt_tx_frame        [NUM_PORTS],
    input logic                        evt_tx_link_down    [NUM_PORTS],
    input logic                        evt_tx_uncorrectable[NUM_PORTS],
    input logic                        evt_tx_flush        [NUM_PORTS],
    input logic                        flush_clear,
    input logic                        evt_flush,

    // Protection events and error injection
    input  logic [NumRams-1:0] evt_ecc_single,
    input  logic [NumRams-1:0] evt_ecc_double,
    input  logic [        1:0] evt_tmr_clock,
    input  logic               evt_tmr_gcl,
    input  logic               evt_tmr_gate       [NUM_PORTS],
    output logic [NumRams-1:0] inj_ecc_req,
    output logic               inj_ecc_double,
    output logic [        2:0] inj_ecc_bit,
    output logic [        1:0] inj_ecc_lane,
    input  logic [NumRams-1:0] inj_ecc_done,
    output logic               tmr_inj_clock_valid,
    output logic               tmr_inj_clock,
    output logic               tmr_inj_gate_valid [NUM_PORTS],
    output logic               tmr_inj_gcl_req,
    input  logic               tmr_inj_gcl_done,
    output logic [        1:0] tmr_inj_copy,
    output logic [        6:0] tmr_inj_bit
);

  localparam logic [MaxPorts-1:0] PortsPresent = MaxPorts'((1 << NUM_PORTS) - 1);
  localparam logic [23:0] PcpIdentity = 24'hFA_C688;
  localparam logic [CellW:0] QuotaReset = (CellW + 1)'(NumCells);

  // ---------------------------------------------------------------------------------------------
  // APB front

  logic [15:0] addr;
  logic [31:0] wdata;
  logic write;
  logic released;
  logic setup_seen;
  logic stray;
  logic access;
  logic hold;
  logic refuse;
  logic mm_refuse;
  logic wr_en;
  logic rd_start;
  logic rd_combine;
  logic rd_done;
  logic [1:0] rd_phase;

  // Setup phase registers; they hold through the access phase, which keeps paddr stable
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      addr  <= '0;
      wdata <= '0;
      write <= 1'b0;
    end else if (psel && !penable) begin
      addr  <= {paddr[15:2], 2'b00};
      wdata <= pwdata;
      write <= pwrite;
    end
  end

  // A core reset can fall between the two phases of a transfer, and the setup registers then hold
  // their reset values. Until a setup phase has been seen after the release, an access phase is
  // refused with pslverr and does nothing. The refusal waits for the second cycle after the
  // release, because every flop still holds its reset value in the first.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      released   <= 1'b0;
      setup_seen <= 1'b0;
    end else begin
      released <= 1'b1;
      if (psel && !penable) setup_seen <= 1'b1;
    end
  end

  assign access = psel && penable && setup_seen;
  assign stray  = psel && penable && released && !setup_seen;

  // Read sequence: start, combine the groups, complete
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) rd_phase <= '0;
    else if (rd_start) rd_phase <= 2'd1;
    else if (rd_phase != '0) rd_phase <= rd_phase == 2'(ApbReadWait) ? 2'd0 : rd_phase + 1'b1;
  end

  assign rd_start = access && !write && rd_phase == '0 && !hold;
  assign rd_combine = rd_phase == 2'(ApbReadWait - 1);
  assign rd_done = rd_phase == 2'(ApbReadWait);
  assign wr_en = access && write && !hold;
  assign pready = wr_en || rd_done || stray;
  assign pslverr = (wr_en && (refuse || mm_refuse)) || stray;

  // ---------------------------------------------------------------------------------------------
  // Decode

  logic global_hit;
  logic ptp_hit;
  logic port_hit;
  logic [7:0] offset;
  logic [PortW-1:0] port;

  assign offset = addr[7:0];
  assign port = addr[10:8];
  assign global_hit = addr[15:8] == BaseGlobal[15:8];
  assign ptp_hit = addr[15:8] == BasePtp[15:8];
  assign port_hit = addr[15:11] == BasePort[15:11] && 32'(port) < NUM_PORTS;

  // ---------------------------------------------------------------------------------------------
  // PTP commands: the write waits PtpCmdLatency cycles and acts on the time of its last one

  logic ptp_cmd_hit;
  logic [2:0] ptp_wait;
  logic ptp_first;
  logic ptp_hold;
  logic ptp_snapshot;

  assign ptp_cmd_hit = access && write && ptp_hit && offset == RegPtpCmd;
  assign ptp_first = ptp_cmd_hit && ptp_wait == '0;
  assign ptp_hold = ptp_cmd_hit && ptp_wait != 3'(PtpCmdLatency);
  assign set_valid = ptp_first && wdata[1];
  assign add_valid = ptp_first && wdata[2] && !wdata[1];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ptp_wait     <= '0;
      ptp_snapshot <= 1'b0;
    end else if (ptp_cmd_hit) begin
      ptp_wait <= ptp_wait == 3'(PtpCmdLatency) ? '0 : ptp_wait + 1'b1;
      if (ptp_first) ptp_snapshot <= wdata[0];
    end else begin
      ptp_wait <= '0;
    end
  end

  // The snapshot takes the time of the last cycle of the write, which a step in the same write
  // changes only from the cycle after
  logic snap_take;
  logic [TimeNsW-1:0] snap_ns;
  logic [TimeFracW-1:0] snap_frac;
  logic [TimeNsW-1:0] snap_res_ns;
  logic [TimeFracW-1:0] snap_res_frac;

  assign snap_take = ptp_cmd_hit && ptp_snapshot && ptp_wait == 3'(PtpCmdLatency);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      snap_ns       <= '0;
      snap_frac     <= '0;
      snap_res_ns   <= '0;
      snap_res_frac <= '0;
    end else if (snap_take) begin
      snap_ns       <= now_ns;
      snap_frac     <= now_frac;
      snap_res_ns   <= res_ns;
      snap_res_frac <= res_frac;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Tables and counters

  logic table_hold;
  logic [31:0] fdb_data;
  logic [31:0] stream_data;
  logic [31:0] gcl_data;
  logic [31:0] port_count_data;
  logic [31:0] queue_drop_data;
  logic [31:0] global_count_data;
  logic evt_fdb_done;
  logic evt_stream_done;
  logic evt_gcl_refused;

  mts_csr_tables #(
      .NUM_PORTS(NUM_PORTS)
  ) u_tables (
      .clk                (clk),
      .rst_n              (rst_n),
      .access             (access),
      .write              (write),
      .wr_en              (wr_en),
      .addr               (addr),
      .wdata              (wdata),
      .rd_done            (rd_done),
      .fdb_data           (fdb_data),
      .stream_data        (stream_data),
      .gcl_data           (gcl_data),
      .hold               (table_hold),
      .refuse             (refuse),
      .core_ready         (core_ready),
      .fdb_cmd_valid      (fdb_cmd_valid),
      .fdb_cmd_ready      (fdb_cmd_ready),
      .fdb_cmd            (fdb_cmd),
      .fdb_rsp_done       (fdb_rsp_done),
      .fdb_rsp            (fdb_rsp),
      .stream_cmd_valid   (stream_cmd_valid),
      .stream_cmd_ready   (stream_cmd_ready),
      .stream_cmd         (stream_cmd),
      .stream_rsp_valid   (stream_rsp_valid),
      .stream_rsp         (stream_rsp),
      .gcl_cmd_valid      (gcl_cmd_valid),
      .gcl_cmd_ready      (gcl_cmd_ready),
      .gcl_cmd            (gcl_cmd),
      .gcl_rsp_valid      (gcl_rsp_valid),
      .gcl_rsp            (gcl_rsp),
      .cfg_gate_enable    (cfg_gate_enable),
      .cfg_admin_base     (cfg_admin_base),
      .cfg_admin_cycle    (cfg_admin_cycle),
      .cfg_admin_extension(cfg_admin_extension),
      .cfg_admin_length   (cfg_admin_length),
      .gcl_change_valid   (gcl_change_valid),
      .gcl_change_ready   (gcl_change_ready),
      .gcl_change_rsp     (gcl_change_rsp),
      .gcl_cancel         (gcl_cancel),
      .gcl_status         (gcl_status),
      .evt_fdb_done       (evt_fdb_done),
      .evt_stream_done    (evt_stream_done),
      .evt_gcl_refused    (evt_gcl_refused)
  );

  assign hold = table_hold || ptp_hold;

  mts_csr_counters #(
      .NUM_PORTS(NUM_PORTS)
  ) u_counters (
      .clk                 (clk),
      .rst_n               (rst_n),
      .adm_evt_valid       (adm_evt_valid),
      .adm_evt             (adm_evt),
      .adm_evt_tc          (adm_evt_tc),
      .adm_evt_refused     (adm_evt_refused),
      .evt_tx_frame        (evt_tx_frame),
      .evt_tx_link_down    (evt_tx_link_down),
      .evt_tx_uncorrectable(evt_tx_uncorrectable),
      .evt_tx_flush        (evt_tx_flush),
      .flush_clear         (flush_clear),
      .queue_held          (queue_held),
      .evt_flush           (evt_flush),
      .evt_ecc_single      (evt_ecc_single),
      .evt_ecc_double      (evt_ecc_double),
      .evt_tmr_clock       (evt_tmr_clock),
      .evt_tmr_gcl         (evt_tmr_gcl),
      .evt_tmr_gate        (evt_tmr_gate),
      .mm_count            (mm_count),
      .gate_hold           (gate_hold),
      .rd_done             (rd_done),
      .rd_addr             (addr),
      .port_count_data     (port_count_data),
      .queue_drop_data     (queue_drop_data),
      .global_count_data   (global_count_data)
  );

  // ---------------------------------------------------------------------------------------------
  // Global and PTP registers

  logic scrub_enable;
  logic [NumIntSources-1:0] int_status;
  logic [NumIntSources-1:0] int_mask;
  logic [15:0] ts_overflow;
  logic [63:0] increment;
  logic [TimeNsW-1:0] set_ns_reg;
  logic [TimeFracW-1:0] set_frac_reg;
  logic [TimeNsW-1:0] add_ns_reg;
  logic [TimeFracW-1:0] add_frac_reg;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scrub_enable <= 1'b1;
      int_mask     <= '0;
      increment    <= 64'h0000_0001_E041_8937;
      set_ns_reg   <= '0;
      set_frac_reg <= '0;
      add_ns_reg   <= '0;
      add_frac_reg <= '0;
      flush_cmd    <= 1'b0;
    end else begin
      // A write in the last cycle of a running flush would reach the flush sequence when it is
      // idle again, so the command is dropped while the flush is active.
      flush_cmd <= wr_en && global_hit && offset == RegCmd && wdata[0] && core_ready &&
          !flush_active;
      if (wr_en && global_hit) begin
        unique case (offset)
          RegCtrl: scrub_enable <= wdata[0];
          RegIntMask: int_mask <= wdata[NumIntSources-1:0];
          default: ;
        endcase
      end
      if (wr_en && ptp_hit) begin
        unique case (offset)
          RegIncNs: increment[63:32] <= wdata;
          RegIncFrac: increment[31:0] <= wdata;
          RegSetNsHi: set_ns_reg[63:32] <= wdata;
          RegSetNsLo: set_ns_reg[31:0] <= wdata;
          RegSetFrac: set_frac_reg <= wdata;
          RegAddNsHi: add_ns_reg[63:32] <= wdata;
          RegAddNsLo: add_ns_reg[31:0] <= wdata;
          RegAddFrac: add_frac_reg <= wdata;
          default: ;
        endcase
      end
    end
  end

  assign cfg_scrub_enable = scrub_enable;
  assign cfg_increment = increment;
  assign set_ns = set_ns_reg;
  assign set_frac = set_frac_reg;
  assign add_ns = add_ns_reg;
  assign add_frac = add_frac_reg;

  // ---------------------------------------------------------------------------------------------
  // Interrupts: sources registered once, status set wins over a clear in the same cycle

  logic [NumIntSources-1:0] int_sources;
  logic [NumIntSources-1:0] int_clear;
  logic [15:0] overflow_sources;
  logic [15:0] overflow_clear;
  logic ready_prev[NUM_PORTS][2];
  logic port_change;
  logic gate_tmr_any;
  logic swap_any;

  always_comb begin
    overflow_sources = '0;
    port_change = 1'b0;
    gate_tmr_any = 1'b0;
    swap_any = 1'b0;
    for (int index = 0; index < int'(NUM_PORTS); index++) begin
      overflow_sources[index]   = ts_overflow_rx[index];
      overflow_sources[8+index] = ts_overflow_tx[index];
      if (rx_ready[index] != ready_prev[index][0] || tx_ready[index] != ready_prev[index][1]) begin
        port_change = 1'b1;
      end
      gate_tmr_any = gate_tmr_any || evt_tmr_gate[index];
      swap_any = swap_any || evt_gcl_swap[index];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      int_sources <= '0;
      for (int index = 0; index < int'(NUM_PORTS); index++) begin
        ready_prev[index][0] <= 1'b0;
        ready_prev[index][1] <= 1'b0;
      end
    end else begin
      int_sources[IntEccCorrected]   <= |evt_ecc_single;
      int_sources[IntEccUncorrected] <= |evt_ecc_double;
      int_sources[IntFlushDone]      <= evt_flush;
      int_sources[IntTmrCorrected]   <= |evt_tmr_clock || evt_tmr_gcl || gate_tmr_any;
      int_sources[IntGclRefused]     <= evt_gcl_refused;
      int_sources[IntGclSwapped]     <= swap_any;
      int_sources[IntTsPushed]       <= evt_ts_push;
      int_sources[IntTsOverflow]     <= |overflow_sources;
      int_sources[IntFdbDone]        <= evt_fdb_done;
      int_sources[IntStreamDone]     <= evt_stream_done;
      int_sources[IntPortChange]     <= port_change;
      for (int index = 0; index < int'(NUM_PORTS); index++) begin
        ready_prev[index][0] <= rx_ready[index];
        ready_prev[index][1] <= tx_ready[index];
      end
    end
  end

  assign int_clear = wr_en && global_hit && offset == RegIntStatus ? wdata[NumIntSources-1:0] : '0;
  assign overflow_clear = wr_en && global_hit && offset == RegTsOverflow ? wdata[15:0] : '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      int_status  <= '0;
      ts_overflow <= '0;
      irq         <= 1'b0;
    end else begin
      int_status  <= int_status & ~int_clear | int_sources;
      ts_overflow <= ts_overflow & ~overflow_clear | overflow_sources;
      irq         <= |(int_status & int_mask);
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Error injection

  logic [31:0] inj_ecc_value;
  logic [31:0] inj_tmr_value;

  mts_csr_inject #(
      .NUM_PORTS(NUM_PORTS)
  ) u_inject (
      .clk                (clk),
      .rst_n              (rst_n),
      .ecc_write          (wr_en && global_hit && offset == RegInjEcc),
      .tmr_write          (wr_en && global_hit && offset == RegInjTmr),
      .wdata              (wdata),
      .ecc_value          (inj_ecc_value),
      .tmr_value          (inj_tmr_value),
      .inj_ecc_req        (inj_ecc_req),
      .inj_ecc_double     (inj_ecc_double),
      .inj_ecc_bit        (inj_ecc_bit),
      .inj_ecc_lane       (inj_ecc_lane),
      .inj_ecc_done       (inj_ecc_done),
      .tmr_inj_clock_valid(tmr_inj_clock_valid),
      .tmr_inj_clock      (tmr_inj_clock),
      .tmr_inj_gate_valid (tmr_inj_gate_valid),
      .tmr_inj_gcl_req    (tmr_inj_gcl_req),
      .tmr_inj_gcl_done   (tmr_inj_gcl_done),
      .tmr_inj_copy       (tmr_inj_copy),
      .tmr_inj_bit        (tmr_inj_bit)
  );

  // ---------------------------------------------------------------------------------------------
  // Port configuration

  logic port_enable[NUM_PORTS];
  logic [TcW-1:0] default_tc[NUM_PORTS];
  logic [VidW-1:0] default_vid[NUM_PORTS];
  logic [23:0] pcp_map[NUM_PORTS];
  logic [MaxPorts-1:0] default_mask[NUM_PORTS];
  logic [CellW:0] quota[NUM_PORTS];
  logic [31:0] rx_latency[NUM_PORTS];
  logic [31:0] tx_latency[NUM_PORTS];
  logic [11:0] guard[NUM_PORTS];
  logic [QueueCntW-1:0] queue_limit[NUM_PORTS][NumTc];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int index = 0; index < int'(NUM_PORTS); index++) begin
        port_enable[index]  <= 1'b0;
        default_tc[index]   <= '0;
        default_vid[index]  <= '0;
        pcp_map[index]      <= PcpIdentity;
        default_mask[index] <= PortsPresent;
        quota[index]        <= QuotaReset;
        rx_latency[index]   <= '0;
        tx_latency[index]   <= '0;
        guard[index]        <= '0;
        for (int tc = 0; tc < int'(NumTc); tc++) queue_limit[index][tc] <= QueueCntW'(QUEUE_DEPTH);
      end
    end else if (wr_en && port_hit) begin
      for (int index = 0; index < int'(NUM_PORTS); index++) begin
        if (port == PortW'(index)) begin
          unique case (offset)
            RegPortCtrl: begin
              port_enable[index] <= wdata[0];
              default_tc[index]  <= wdata[6:4];
              default_vid[index] <= wdata[27:16];
            end
            RegPortPcpMap: pcp_map[index] <= wdata[23:0];
            RegPortDefaultMask: default_mask[index] <= wdata[7:0];
            RegPortQuota: quota[index] <= wdata[10:0];
            RegPortRxLatency: rx_latency[index] <= wdata;
            RegPortTxLatency: tx_latency[index] <= wdata;
            RegPortGuard: guard[index] <= wdata[11:0];
            default: begin
              for (int tc = 0; tc < int'(NumTc); tc++) begin
                if (offset == RegPortQueueLimit + 8'(4 * tc)) queue_limit[index][tc] <= wdata[6:0];
              end
            end
          endcase
        end
      end
    end
  end

  // A queue limit above the depth acts as the depth
  always_comb begin
    for (int index = 0; index < int'(NUM_PORTS); index++) begin
      cfg_port_enable[index]  = port_enable[index];
      cfg_default_tc[index]   = default_tc[index];
      cfg_default_vid[index]  = default_vid[index];
      cfg_pcp_map[index]      = pcp_map[index];
      cfg_default_mask[index] = default_mask[index];
      cfg_quota[index]        = quota[index];
      cfg_rx_latency[index]   = rx_latency[index];
      cfg_tx_latency[index]   = tx_latency[index];
      cfg_guard_ns[index]     = 16'(guard[index]);
      for (int tc = 0; tc < int'(NumTc); tc++) begin
        cfg_queue_limit[index][tc] = queue_limit[index][tc] > QueueCntW'(QUEUE_DEPTH) ?
            QueueCntW'(QUEUE_DEPTH) : queue_limit[index][tc];
      end
    end
  end

  // ---------------------------------------------------------------------------------------------
  // MAC merge configuration

  localparam mts_mac_pkg::mm_cfg_t MmCfgReset = '{
      p_enable: 1'b0,
      verify_disable: 1'b0,
      verify_time_ms: mts_mac_pkg::VerifyTimeW'(mts_mac_pkg::VerifyTimeResetMs),
      add_frag_size: 2'd0
  };

  mts_mac_pkg::mm_cfg_t mm_config[NUM_PORTS];
  logic [NumTc-1:0] class_preempt[NUM_PORTS];

  // A verify time outside its range is refused as a whole word, so the port never sees zero
  assign mm_refuse = port_hit && offset == RegMmVerifyTime
      && (wdata < 32'(mts_mac_pkg::VerifyTimeMinMs) || wdata > 32'(mts_mac_pkg::VerifyTimeMaxMs));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int index = 0; index < int'(NUM_PORTS); index++) begin
        mm_config[index]     <= MmCfgReset;
        class_preempt[index] <= '0;
      end
    end else if (wr_en && port_hit) begin
      for (int index = 0; index < int'(NUM_PORTS); index++) begin
        if (port == PortW'(index)) begin
          unique case (offset)
            RegMmCtrl: begin
              mm_config[index].p_enable       <= wdata[0];
              mm_config[index].verify_disable <= wdata[1];
              mm_config[index].add_frag_size  <= wdata[5:4];
            end
            RegMmVerifyTime: begin
              if (!mm_refuse) begin
                mm_config[index].verify_time_ms <= wdata[mts_mac_pkg::VerifyTimeW-1:0];
              end
            end
            RegMmClassPreempt: class_preempt[index] <= wdata[NumTc-1:0];
            default: ;
          endcase
        end
      end
    end
  end

  assign mm_cfg = mm_config;
  assign mm_class_preempt = class_preempt;

`ifndef SYNTHESIS
  for (genvar index = 0; index < NUM_PORTS; index++) begin : gen_verify_time_check
    a_verify_time_range :
    assert property (@(posedge clk) disable iff (!rst_n)
        32'(mm_config[index].verify_time_ms) >= mts_mac_pkg::VerifyTimeMinMs
        && 32'(mm_config[index].verify_time_ms) <= mts_mac_pkg::VerifyTimeMaxMs)
    else $error("port %0d verify time out of range", index);
  end
`endif

  // ---------------------------------------------------------------------------------------------
  // Read path

  // FLUSH_BUSY takes in the command pulse, because the cell manager shows the flush a cycle later
  mts_csr_read #(
      .NUM_PORTS  (NUM_PORTS),
      .BUF_LANES  (BUF_LANES),
      .CELL_WORDS (CELL_WORDS),
      .QUEUE_DEPTH(QUEUE_DEPTH)
  ) u_read (
      .clk              (clk),
      .rst_n            (rst_n),
      .rd_start         (rd_start),
      .rd_combine       (rd_combine),
      .rd_done          (rd_done),
      .addr             (addr),
      .prdata           (prdata),
      .fdb_data         (fdb_data),
      .stream_data      (stream_data),
      .gcl_data         (gcl_data),
      .port_count_data  (port_count_data),
      .queue_drop_data  (queue_drop_data),
      .global_count_data(global_count_data),
      .core_ready       (core_ready),
      .flush_active     (flush_active || flush_cmd),
      .free_cells       (free_cells),
      .scrub_enable     (scrub_enable),
      .int_status       (int_status),
      .int_mask         (int_mask),
      .ts_overflow      (ts_overflow),
      .inj_ecc_value    (inj_ecc_value),
      .inj_tmr_value    (inj_tmr_value),
      .increment        (increment),
      .set_ns_reg       (set_ns_reg),
      .set_frac_reg     (set_frac_reg),
      .add_ns_reg       (add_ns_reg),
      .add_frac_reg     (add_frac_reg),
      .snap_ns          (snap_ns),
      .snap_frac        (snap_frac),
      .snap_res_ns      (snap_res_ns),
      .snap_res_frac    (snap_res_frac),
      .port_enable      (port_enable),
      .default_tc       (default_tc),
      .default_vid      (default_vid),
      .pcp_map          (pcp_map),
      .default_mask     (default_mask),
      .quota            (quota),
      .rx_latency       (rx_latency),
      .tx_latency       (tx_latency),
      .guard            (guard),
      .queue_limit      (queue_limit),
      .rx_ready         (rx_ready),
      .tx_ready         (tx_ready),
      .cells_used       (cells_used),
      .queue_level      (queue_level),
      .mm_config        (mm_config),
      .class_preempt    (class_preempt),
      .mm_status        (mm_status),
      .ts_pop           (ts_pop),
      .ts_sel_tx        (ts_sel_tx),
      .ts_sel_port      (ts_sel_port),
      .ts_head          (ts_head),
      .ts_head_res      (ts_head_res),
      .ts_count         (ts_count)
  );

`ifndef SYNTHESIS
  // APB protocol
  a_apb_setup_first :
  assert property (@(posedge clk) disable iff (!rst_n) psel && penable |-> $past(psel))
  else $error("APB access phase without a setup phase");

  a_apb_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      psel && penable && !pready |=> psel && penable && $stable(
      paddr
  ) && $stable(
      pwrite
  ) && (!pwrite || $stable(
      pwdata
  )))
  else $error("APB transfer changed while pready was low");

  a_apb_enable_after_setup :
  assert property (@(posedge clk) disable iff (!rst_n) psel && !penable |=> psel && penable)
  else $error("APB setup phase not followed by an access phase");

  a_pready_in_access :
  assert property (@(posedge clk) disable iff (!rst_n) pready |-> psel && penable)
  else $error("pready outside an access phase");

  a_pslverr_with_pready :
  assert property (@(posedge clk) disable iff (!rst_n) pslverr |-> pready && (write || stray))
  else $error("pslverr without a completing write or a refused access");

  a_stray_refused :
  assert property (@(posedge clk) disable iff (!rst_n)
      stray |-> pready && pslverr && prdata == '0 && !rd_start)
  else $error("access phase without a setup phase since reset was not refused");

  a_read_waits :
  assert property (@(posedge clk) disable iff (!rst_n) rd_start |=> !pready ##1 pready)
  else $error("read did not complete after its wait states");

  a_table_waits_init :
  assert property (@(posedge clk) disable iff (!rst_n)
      pready && !core_ready |-> !(addr[15:8] inside {BaseFdb[15:8], BaseStream[15:8]}
      || addr[15:11] == BaseGcl[15:11]) || $past(
      rd_start, 2
  ))
  else $error("table access completed during the init sequence");

  a_ts_pop_sampled :
  assert property (@(posedge clk) disable iff (!rst_n) ts_pop |-> ts_count != '0 && rd_start)
  else $error("timestamp FIFO popped while empty or outside a read start");
`endif

endmodule
