// Read path of the register block. A read passes two register stages behind the APB wait states:
// every group selects its addressed word into its own register, and the groups then combine into
// prdata in the cycle after the read starts. The group registers load in every cycle, so no enable
// fans out to them, and the combine stage still sees the values of the start cycle.
module mts_csr_read
  import mts_pkg::*;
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

    // Read sequence
    input  logic        rd_start,
    input  logic        rd_combine,
    input  logic        rd_done,
    input  logic [15:0] addr,
    output logic [31:0] prdata,

    // Group words of the table and counter blocks, registered and zero outside their group
    input logic [31:0] fdb_data,
    input logic [31:0] stream_data,
    input logic [31:0] gcl_data,
    input logic [31:0] port_count_data,
    input logic [31:0] queue_drop_data,
    input logic [31:0] global_count_data,

    // Global registers and status
    input logic                     core_ready,
    input logic                     flush_active,
    input logic [          CellW:0] free_cells,
    input logic                     scrub_enable,
    input logic [NumIntSources-1:0] int_status,
    input logic [NumIntSources-1:0] int_mask,
    input logic [             15:0] ts_overflow,
    input logic [             31:0] inj_ecc_value,
    input logic [             31:0] inj_tmr_value,

    // PTP clock registers
    input logic [         63:0] increment,
    input logic [  TimeNsW-1:0] set_ns_reg,
    input logic [TimeFracW-1:0] set_frac_reg,
    input logic [  TimeNsW-1:0] add_ns_reg,
    input logic [TimeFracW-1:0] add_frac_reg,
    input logic [  TimeNsW-1:0] snap_ns,
    input logic [TimeFracW-1:0] snap_frac,
    input logic [  TimeNsW-1:0] snap_res_ns,
    input logic [TimeFracW-1:0] snap_res_frac,

    // Port registers and status
    input logic                 port_enable [NUM_PORTS],
    input logic [      TcW-1:0] default_tc  [NUM_PORTS],
    input logic [     VidW-1:0] default_vid [NUM_PORTS],
    input logic [         23:0] pcp_map     [NUM_PORTS],
    input logic [ MaxPorts-1:0] default_mask[NUM_PORTS],
    input logic [      CellW:0] quota       [NUM_PORTS],
    input logic [         31:0] rx_latency  [NUM_PORTS],
    input logic [         31:0] tx_latency  [NUM_PORTS],
    input logic [         11:0] guard       [NUM_PORTS],
    input logic [QueueCntW-1:0] queue_limit [NUM_PORTS][NumTc],
    input logic                 rx_ready    [NUM_PORTS],
    input logic                 tx_ready    [NUM_PORTS],
    input logic [      CellW:0] cells_used  [NUM_PORTS],
    input logic [QueueCntW-1:0] queue_level [NUM_PORTS][NumTc],

    // MAC merge registers and status
    input mts_mac_pkg::mm_cfg_t                mm_config    [NUM_PORTS],
    input logic                    [NumTc-1:0] class_preempt[NUM_PORTS],
    input mts_mac_pkg::mm_status_t             mm_status    [NUM_PORTS],

    // Timestamp FIFOs
    output logic                      ts_pop,
    output logic                      ts_sel_tx,
    output logic      [    PortW-1:0] ts_sel_port,
    input  ts_entry_t                 ts_head,
    input  logic      [ResStampW-1:0] ts_head_res,
    input  logic      [          2:0] ts_count
);

  localparam logic [3:0] Kind = BUF_LANES > 1 ? 4'd1 : 4'd0;
  localparam logic [31:0] VariantValue = {
    Kind, 4'b0, 8'(QUEUE_DEPTH), 4'b0, 4'(CELL_WORDS), 4'(BUF_LANES), 4'(NUM_PORTS)
  };

  // Hold and release advance in ns, by the active state and addFragSize in force
  localparam bit Xgmii = BUF_LANES > 1;
  localparam logic [3:0][31:0] HoldAdvanceActive = {
    hold_advance_ns(Xgmii, 1'b1, 3),
    hold_advance_ns(Xgmii, 1'b1, 2),
    hold_advance_ns(Xgmii, 1'b1, 1),
    hold_advance_ns(Xgmii, 1'b1, 0)
  };
  localparam logic [31:0] HoldAdvanceInactive = hold_advance_ns(Xgmii, 1'b0, 0);
  localparam logic [31:0] ReleaseAdvance = release_advance_ns(Xgmii);

  // ---------------------------------------------------------------------------------------------
  // Decode

  logic global_hit;
  logic ptp_hit;
  logic ts_hit;
  logic port_hit;
  logic [7:0] offset;
  logic [PortW-1:0] port;
  logic [8:0] ts_rel;
  logic [4:0] ts_offset;

  assign offset = addr[7:0];
  assign port = addr[10:8];
  assign global_hit = addr[15:8] == BaseGlobal[15:8];
  assign ptp_hit = addr[15:8] == BasePtp[15:8];
  assign port_hit = addr[15:11] == BasePort[15:11] && 32'(port) < NUM_PORTS;
  assign ts_rel = addr[8:0] - BaseTs[8:0];
  assign ts_hit = addr[15:11] == '0 && addr[10:8] inside {3'd5, 3'd6}
      && 32'(ts_rel[8:6]) < NUM_PORTS;
  assign ts_offset = ts_rel[4:0];

  // ---------------------------------------------------------------------------------------------
  // Timestamp FIFOs

  // TS_RES_NS pops in the start cycle, the cycle whose head the read returns. The place is then
  // free for a push in that cycle or later, and an empty FIFO pops nothing.
  assign ts_sel_port = ts_rel[8:6];
  assign ts_sel_tx = ts_rel[5];
  assign ts_pop = rd_start && ts_hit && ts_offset == RegTsResNs && ts_count != '0;

  // ---------------------------------------------------------------------------------------------
  // Select within each group

  logic [31:0] global_word;
  logic [31:0] ptp_word;
  logic [31:0] port_word;
  logic [31:0] ts_word;

  always_comb begin
    global_word = '0;
    unique case (offset)
      RegId: global_word = IdValue;
      RegVersion: global_word = {VersionMajor, VersionMinor};
      RegVariant: global_word = VariantValue;
      RegCtrl: global_word = {31'b0, scrub_enable};
      RegStatus: global_word = {30'b0, flush_active, core_ready};
      RegFreeCells: global_word = 32'(free_cells);
      RegIntStatus: global_word = 32'(int_status);
      RegIntMask: global_word = 32'(int_mask);
      RegTsOverflow: global_word = {16'b0, ts_overflow};
      RegInjEcc: global_word = inj_ecc_value;
      RegInjTmr: global_word = inj_tmr_value;
      default: ;
    endcase
  end

  always_comb begin
    ptp_word = '0;
    unique case (offset)
      RegIncNs: ptp_word = increment[63:32];
      RegIncFrac: ptp_word = increment[31:0];
      RegSetNsHi: ptp_word = set_ns_reg[63:32];
      RegSetNsLo: ptp_word = set_ns_reg[31:0];
      RegSetFrac: ptp_word = set_frac_reg;
      RegAddNsHi: ptp_word = add_ns_reg[63:32];
      RegAddNsLo: ptp_word = add_ns_reg[31:0];
      RegAddFrac: ptp_word = add_frac_reg;
      RegSnapNsHi: ptp_word = snap_ns[63:32];
      RegSnapNsLo: ptp_word = snap_ns[31:0];
      RegSnapFrac: ptp_word = snap_frac;
      RegResNsHi: ptp_word = snap_res_ns[63:32];
      RegResNsLo: ptp_word = snap_res_ns[31:0];
      RegResFrac: ptp_word = snap_res_frac;
      default: ;
    endcase
  end

  always_comb begin
    port_word = '0;
    for (int index = 0; index < int'(NUM_PORTS); index++) begin
      if (port == PortW'(index)) begin
        unique case (offset)
          RegPortCtrl: begin
            port_word = {
              4'b0, default_vid[index], 9'b0, default_tc[index], 3'b0, port_enable[index]
            };
          end
          RegPortPcpMap: port_word = {8'b0, pcp_map[index]};
          RegPortDefaultMask: port_word = 32'(default_mask[index]);
          RegPortQuota: port_word = 32'(quota[index]);
          RegPortRxLatency: port_word = rx_latency[index];
          RegPortTxLatency: port_word = tx_latency[index];
          RegPortGuard: port_word = 32'(guard[index]);
          RegPortStatus:
          port_word = {5'b0, cells_used[index], 14'b0, tx_ready[index], rx_ready[index]};
          RegMmCtrl: begin
            port_word = {
              26'b0,
              mm_config[index].add_frag_size,
              2'b0,
              mm_config[index].verify_disable,
              mm_config[index].p_enable
            };
          end
          RegMmVerifyTime: port_word = 32'(mm_config[index].verify_time_ms);
          RegMmClassPreempt: port_word = 32'(class_preempt[index]);
          RegMmStatus: begin
            port_word = {
              22'b0,
              mm_status[index].frag_size,
              3'b0,
              mm_status[index].active,
              1'b0,
              mm_status[index].verify_state
            };
          end
          RegMmHoldAdvance: begin
            port_word = mm_status[index].active ? HoldAdvanceActive[mm_status[index].frag_size]
                : HoldAdvanceInactive;
          end
          RegMmReleaseAdvance: port_word = ReleaseAdvance;
          default: begin
            for (int tc = 0; tc < int'(NumTc); tc++) begin
              if (offset == RegPortQueueLimit + 8'(4 * tc)) port_word = 32'(queue_limit[index][tc]);
              if (offset == RegPortQueueLevel + 8'(4 * tc)) port_word = 32'(queue_level[index][tc]);
            end
          end
        endcase
      end
    end
  end

  always_comb begin
    ts_word = '0;
    if (ts_count != '0) begin
      unique case (ts_offset)
        RegTsInfo: ts_word = {1'b1, 11'b0, ts_head.msg_type, ts_head.seq_id};
        RegTsNsHi: ts_word = ts_head.stamp.ns[63:32];
        RegTsNsLo: ts_word = ts_head.stamp.ns[31:0];
        RegTsFrac: ts_word = {ts_head.stamp.frac, ts_head_res[StampFracW-1:0]};
        RegTsResNs: ts_word = ts_head_res[ResStampW-1:StampFracW];
        default: ;
      endcase
    end
  end

  logic [31:0] global_data;
  logic [31:0] ptp_data;
  logic [31:0] port_data;
  logic [31:0] ts_data;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      global_data <= '0;
      ptp_data    <= '0;
      port_data   <= '0;
      ts_data     <= '0;
    end else begin
      global_data <= global_hit ? global_word : '0;
      ptp_data    <= ptp_hit ? ptp_word : '0;
      port_data   <= port_hit ? port_word : '0;
      ts_data     <= ts_hit ? ts_word : '0;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Combine the groups

  // Every group register is zero outside its own addresses, so the groups combine by OR
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) prdata <= '0;
    else if (rd_combine) begin
      prdata <= global_data | ptp_data | port_data | ts_data | fdb_data | stream_data | gcl_data
          | port_count_data | queue_drop_data | global_count_data;
    end else if (rd_done) begin
      prdata <= '0;
    end
  end

`ifndef SYNTHESIS
  a_one_group :
  assert property (@(posedge clk) disable iff (!rst_n) rd_combine |-> $onehot0(
      {
        global_data != '0,
        ptp_data != '0,
        port_data != '0,
        ts_data != '0,
        fdb_data != '0,
        stream_data != '0,
        gcl_data != '0,
        port_count_data != '0,
        queue_drop_data != '0,
        global_count_data != '0
      }
  ))
  else $error("two register groups answered one read");
`endif

endmodule
