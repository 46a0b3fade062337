// Ports and core of either variant: port-side units per port, core reset, switch core
module mts_switch_top
  import mts_pkg::*;
#(
    parameter int unsigned NUM_PORTS   = BusNumPorts,
    parameter int unsigned BUF_LANES   = BusBufLanes,
    parameter int unsigned BUF_DEPTH   = BusBufDepth,
    parameter int unsigned CELL_WORDS  = BusCellWords,
    parameter int unsigned QUEUE_DEPTH = BusQueueDepth,
    parameter bit          XGMII       = 1'b0
) (
    input logic clk,
    input logic rst_n,

    input  logic [NUM_PORTS-1:0]       rx_clk,
    input  logic [NUM_PORTS-1:0]       rx_rst_n,
    input  logic [NUM_PORTS-1:0][63:0] phy_rxd,
    input  logic [NUM_PORTS-1:0][ 7:0] phy_rxc,
    input  logic [NUM_PORTS-1:0]       tx_clk,
    input  logic [NUM_PORTS-1:0]       tx_rst_n,
    output logic [NUM_PORTS-1:0][63:0] phy_txd,
    output logic [NUM_PORTS-1:0][ 7:0] phy_txc,

    input  logic        psel,
    input  logic        penable,
    input  logic        pwrite,
    input  logic [15:0] paddr,
    input  logic [31:0] pwdata,
    output logic [31:0] prdata,
    output logic        pready,
    output logic        pslverr,
    output logic        irq,

    output logic [NUM_PORTS-1:0][NumTc-1:0] gate_state
);

  // Core reset
  logic core_rst_n;

  mts_reset_sync u_core_reset_sync (
      .clk        (clk),
      .rst_async_n(rst_n),
      .rst_sync_n (core_rst_n)
  );

  // Port sides
  logic rx_valid[NUM_PORTS];
  logic rx_ready[NUM_PORTS];
  rx_word_t rx_word[NUM_PORTS];
  logic rx_link_up[NUM_PORTS];
  logic rx_event[NUM_PORTS];
  logic rx_event_lane4[NUM_PORTS];
  logic tx_valid[NUM_PORTS];
  logic tx_ready[NUM_PORTS];
  tx_word_t tx_word[NUM_PORTS];
  logic tx_link_up[NUM_PORTS];
  logic tx_event[NUM_PORTS];
  logic tx_ret_valid[NUM_PORTS];
  logic [ResStampW-1:0] tx_ret_stamp[NUM_PORTS];
  logic [NumTc-1:0] core_gate_state[NUM_PORTS];
  logic core_gate_hold[NUM_PORTS];

  mts_mac_pkg::mm_cfg_t mm_cfg[NUM_PORTS];
  mts_mac_pkg::mm_status_t mm_status[NUM_PORTS];
  mts_mac_pkg::mm_count_t mm_count[NUM_PORTS];

  logic pre_tx_valid[NUM_PORTS];
  logic pre_tx_ready[NUM_PORTS];
  tx_word_t pre_tx_word[NUM_PORTS];
  logic pre_tx_event[NUM_PORTS];
  logic pre_tx_ret_valid[NUM_PORTS];
  logic [ResStampW-1:0] pre_tx_ret_stamp[NUM_PORTS];
  logic [NumStreamsPerPort-1:0] tx_frame_end[NUM_PORTS];

  logic pre_rx_valid[NUM_PORTS];
  logic pre_rx_ready[NUM_PORTS];
  rx_word_t pre_rx_word[NUM_PORTS];
  logic pre_rx_event[NUM_PORTS];
  logic pre_rx_event_lane4[NUM_PORTS];

  for (genvar p = 0; p < NUM_PORTS; p++) begin : gen_port
    mts_port #(
        .XGMII(XGMII)
    ) u_port (
        .clk               (clk),
        .rst_n             (core_rst_n),
        .rx_valid          (rx_valid[p]),
        .rx_ready          (rx_ready[p]),
        .rx_word           (rx_word[p]),
        .rx_link_up        (rx_link_up[p]),
        .rx_event          (rx_event[p]),
        .rx_event_lane4    (rx_event_lane4[p]),
        .tx_valid          (tx_valid[p]),
        .tx_ready          (tx_ready[p]),
        .tx_word           (tx_word[p]),
        .tx_link_up        (tx_link_up[p]),
        .tx_event          (tx_event[p]),
        .tx_ret_valid      (tx_ret_valid[p]),
        .tx_ret_stamp      (tx_ret_stamp[p]),
        .pre_rx_valid      (pre_rx_valid[p]),
        .pre_rx_ready      (pre_rx_ready[p]),
        .pre_rx_word       (pre_rx_word[p]),
        .pre_rx_event      (pre_rx_event[p]),
        .pre_rx_event_lane4(pre_rx_event_lane4[p]),
        .pre_tx_valid      (pre_tx_valid[p]),
        .pre_tx_ready      (pre_tx_ready[p]),
        .pre_tx_word       (pre_tx_word[p]),
        .pre_tx_event      (pre_tx_event[p]),
        .pre_tx_ret_valid  (pre_tx_ret_valid[p]),
        .pre_tx_ret_stamp  (pre_tx_ret_stamp[p]),
        .tx_frame_end      (tx_frame_end[p]),
        .mm_cfg            (mm_cfg[p]),
        .mm_hold           (core_gate_hold[p]),
        .mm_status         (mm_status[p]),
        .mm_count          (mm_count[p]),
        .rx_clk            (rx_clk[p]),
        .rx_rst_n          (rx_rst_n[p]),
        .phy_rxd           (phy_rxd[p]),
        .phy_rxc           (phy_rxc[p]),
        .tx_clk            (tx_clk[p]),
        .tx_rst_n          (tx_rst_n[p]),
        .phy_txd           (phy_txd[p]),
        .phy_txc           (phy_txc[p])
    );

    assign gate_state[p] = core_gate_state[p];
  end

  mts_switch_core #(
      .NUM_PORTS  (NUM_PORTS),
      .BUF_LANES  (BUF_LANES),
      .BUF_DEPTH  (BUF_DEPTH),
      .CELL_WORDS (CELL_WORDS),
      .QUEUE_DEPTH(QUEUE_DEPTH),
      .XGMII      (XGMII)
  ) u_core (
      .clk               (clk),
      .rst_n             (core_rst_n),
      .rx_valid          (rx_valid),
      .rx_ready          (rx_ready),
      .rx_word           (rx_word),
      .rx_link_up        (rx_link_up),
      .rx_event          (rx_event),
      .rx_event_lane4    (rx_event_lane4),
      .pre_rx_valid      (pre_rx_valid),
      .pre_rx_ready      (pre_rx_ready),
      .pre_rx_word       (pre_rx_word),
      .pre_rx_event      (pre_rx_event),
      .pre_rx_event_lane4(pre_rx_event_lane4),
      .tx_valid          (tx_valid),
      .tx_ready          (tx_ready),
      .tx_word           (tx_word),
      .tx_link_up        (tx_link_up),
      .tx_event          (tx_event),
      .tx_ret_valid      (tx_ret_valid),
      .tx_ret_stamp      (tx_ret_stamp),
      .pre_tx_valid      (pre_tx_valid),
      .pre_tx_ready      (pre_tx_ready),
      .pre_tx_word       (pre_tx_word),
      .pre_tx_event      (pre_tx_event),
      .pre_tx_ret_valid  (pre_tx_ret_valid),
      .pre_tx_ret_stamp  (pre_tx_ret_stamp),
      .tx_frame_end      (tx_frame_end),
      .mm_cfg            (mm_cfg),
      .mm_status         (mm_status),
      .mm_count          (mm_count),
      .psel              (psel),
      .penable           (penable),
      .pwrite            (pwrite),
      .paddr             (paddr),
      .pwdata            (pwdata),
      .prdata            (prdata),
      .pready            (pready),
      .pslverr           (pslverr),
      .irq               (irq),
      .gate_state        (core_gate_state),
      .gate_hold         (core_gate_hold)
  );

endmodule
