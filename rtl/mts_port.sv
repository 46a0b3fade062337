// Port side of one switch port: MACs, transmit editor and the crossings to the core.
//
// The receive MAC feeds the core through a CDC FIFO that also carries the start-of-frame event.
// The core feeds the editor through a second CDC FIFO. The editor's commit event crosses to the
// core and the egress residence stamp crosses back, both under the transmit FIFO's link state,
// so a reset on either side drops events together with their frames.
module mts_port
  import mts_pkg::*;
  import mts_mac_pkg::*;
#(
    parameter bit XGMII = 1'b0,
    parameter int unsigned RX_FIFO_DEPTH = RxFifoWords,
    parameter int unsigned TX_FIFO_DEPTH = 16
) (
    // Core side
    input logic clk,
    input logic rst_n,

    output logic     rx_valid,
    input  logic     rx_ready,
    output rx_word_t rx_word,
    output logic     rx_link_up,
    output logic     rx_event,
    output logic     rx_event_lane4,

    input  logic     tx_valid,
    output logic     tx_ready,
    input  tx_word_t tx_word,
    output logic     tx_link_up,
    output logic     tx_event,

    input logic                 tx_ret_valid,
    input logic [ResStampW-1:0] tx_ret_stamp,

    // Line side; GMII uses byte 0 of the data and bit 0 (dv/en) and bit 1 (er) of the control
    input  logic        rx_clk,
    input  logic        rx_rst_n,
    input  logic [63:0] phy_rxd,
    input  logic [ 7:0] phy_rxc,
    input  logic        tx_clk,
    input  logic        tx_rst_n,
    output logic [63:0] phy_txd,
    output logic [ 7:0] phy_txc
);

  localparam int unsigned RxLevelW = $clog2(RX_FIFO_DEPTH) + 1;
  localparam int unsigned TxLevelW = $clog2(TX_FIFO_DEPTH) + 1;

  // The ingress sizes its timestamp pairing queue from RxFifoWords, so a deeper receive FIFO
  // would let start events overrun it.
  if (RX_FIFO_DEPTH != RxFifoWords) begin : gen_rx_depth_check
    $error("RX_FIFO_DEPTH must equal RxFifoWords of mts_mac_pkg");
  end

  // Port domain resets
  logic rx_rst_sync_n;
  logic tx_rst_sync_n;

  mts_reset_sync u_rx_reset_sync (
      .clk        (rx_clk),
      .rst_async_n(rx_rst_n),
      .rst_sync_n (rx_rst_sync_n)
  );

  mts_reset_sync u_tx_reset_sync (
      .clk        (tx_clk),
      .rst_async_n(tx_rst_n),
      .rst_sync_n (tx_rst_sync_n)
  );

  // Receive MAC
  logic     mac_rx_valid;
  logic     mac_rx_ready;
  rx_word_t mac_rx_word;
  logic     mac_rx_sof;
  logic     mac_rx_lane4;
  logic     mac_rx_link_up;

  if (XGMII) begin : gen_xgmii_rx
    mts_xgmii_rx u_mac_rx (
        .rx_clk    (rx_clk),
        .rx_rst_n  (rx_rst_sync_n),
        .xgmii_rxd (phy_rxd),
        .xgmii_rxc (phy_rxc),
        .link_up   (mac_rx_link_up),
        .fifo_valid(mac_rx_valid),
        .fifo_ready(mac_rx_ready),
        .fifo_word (mac_rx_word),
        .sof_event (mac_rx_sof),
        .sof_lane4 (mac_rx_lane4)
    );
  end else begin : gen_gmii_rx
    mts_gmii_rx u_mac_rx (
        .rx_clk    (rx_clk),
        .rx_rst_n  (rx_rst_sync_n),
        .gmii_rxd  (phy_rxd[7:0]),
        .gmii_rx_dv(phy_rxc[0]),
        .gmii_rx_er(phy_rxc[1]),
        .link_up   (mac_rx_link_up),
        .fifo_valid(mac_rx_valid),
        .fifo_ready(mac_rx_ready),
        .fifo_word (mac_rx_word),
        .sof_event (mac_rx_sof)
    );
    assign mac_rx_lane4 = 1'b0;

    /* verilator lint_off UNUSEDSIGNAL */
    // GMII carries one byte and two control bits
    logic [61:0] unused_rx;
    assign unused_rx = {phy_rxd[63:8], phy_rxc[7:2]};
    /* verilator lint_on UNUSEDSIGNAL */
  end

  // Receive crossing
  /* verilator lint_off UNUSEDSIGNAL */
  // Levels are not needed on the receive path
  logic [RxLevelW-1:0] rx_wr_level;
  logic [RxLevelW-1:0] rx_rd_level;
  /* verilator lint_on UNUSEDSIGNAL */

  mts_cdc_fifo #(
      .WIDTH     ($bits(rx_word_t)),
      .DEPTH     (RX_FIFO_DEPTH),
      .NUM_EVENTS(1),
      .EVENT_W   (1)
  ) u_rx_fifo (
      .wr_clk       (rx_clk),
      .wr_rst_n     (rx_rst_sync_n),
      .wr_valid     (mac_rx_valid),
      .wr_ready     (mac_rx_ready),
      .wr_data      (mac_rx_word),
      .wr_level     (rx_wr_level),
      .wr_event     (mac_rx_sof),
      .wr_event_data(mac_rx_lane4),
      .wr_link_up   (mac_rx_link_up),
      .rd_clk       (clk),
      .rd_rst_n     (rst_n),
      .rd_valid     (rx_valid),
      .rd_ready     (rx_ready),
      .rd_data      (rx_word),
      .rd_level     (rx_rd_level),
      .rd_event     (rx_event),
      .rd_event_data(rx_event_lane4),
      .rd_link_up   (rx_link_up)
  );

  // Transmit crossing
  logic                    edit_fifo_valid;
  logic                    edit_fifo_ready;
  tx_word_t                edit_fifo_word;
  logic     [TxLevelW-1:0] edit_fifo_level;
  logic                    edit_link_up;

  /* verilator lint_off UNUSEDSIGNAL */
  // The transmit FIFO carries no event of its own: commits and stamps cross separately
  logic     [TxLevelW-1:0] tx_wr_level;
  logic                    tx_fifo_event;
  logic                    tx_fifo_event_data;
  /* verilator lint_on UNUSEDSIGNAL */

  mts_cdc_fifo #(
      .WIDTH     ($bits(tx_word_t)),
      .DEPTH     (TX_FIFO_DEPTH),
      .NUM_EVENTS(1),
      .EVENT_W   (1)
  ) u_tx_fifo (
      .wr_clk       (clk),
      .wr_rst_n     (rst_n),
      .wr_valid     (tx_valid),
      .wr_ready     (tx_ready),
      .wr_data      (tx_word),
      .wr_level     (tx_wr_level),
      .wr_event     (1'b0),
      .wr_event_data(1'b0),
      .wr_link_up   (tx_link_up),
      .rd_clk       (tx_clk),
      .rd_rst_n     (tx_rst_sync_n),
      .rd_valid     (edit_fifo_valid),
      .rd_ready     (edit_fifo_ready),
      .rd_data      (edit_fifo_word),
      .rd_level     (edit_fifo_level),
      .rd_event     (tx_fifo_event),
      .rd_event_data(tx_fifo_event_data),
      .rd_link_up   (edit_link_up)
  );

  // Commit event to the core, residence stamp back to the editor
  logic                 edit_commit;
  logic                 edit_stamp_valid;
  logic [ResStampW-1:0] edit_stamp;

  /* verilator lint_off UNUSEDSIGNAL */
  // The commit event has no payload
  logic                 commit_data;
  /* verilator lint_on UNUSEDSIGNAL */

  mts_cdc_event #(
      .WIDTH(1)
  ) u_commit_event (
      .src_clk    (tx_clk),
      .src_rst_n  (tx_rst_sync_n),
      .src_link_up(edit_link_up),
      .src_event  (edit_commit),
      .src_data   (1'b0),
      .dst_clk    (clk),
      .dst_rst_n  (rst_n),
      .dst_link_up(tx_link_up),
      .dst_event  (tx_event),
      .dst_data   (commit_data)
  );

  mts_cdc_event #(
      .WIDTH(ResStampW)
  ) u_stamp_return (
      .src_clk    (clk),
      .src_rst_n  (rst_n),
      .src_link_up(tx_link_up),
      .src_event  (tx_ret_valid),
      .src_data   (tx_ret_stamp),
      .dst_clk    (tx_clk),
      .dst_rst_n  (tx_rst_sync_n),
      .dst_link_up(edit_link_up),
      .dst_event  (edit_stamp_valid),
      .dst_data   (edit_stamp)
  );

  // Transmit editor and MAC
  logic      mac_tx_valid;
  logic      mac_tx_ready;
  mac_word_t mac_tx_word;

  mts_tx_editor #(
      .XGMII        (XGMII),
      .RELEASE_WORDS(XGMII ? 8 : 4),
      .LEVEL_W      (TxLevelW)
  ) u_editor (
      .tx_clk            (tx_clk),
      .tx_rst_n          (tx_rst_sync_n),
      .link_up           (edit_link_up),
      .fifo_valid        (edit_fifo_valid),
      .fifo_ready        (edit_fifo_ready),
      .fifo_word         (edit_fifo_word),
      .fifo_level        (edit_fifo_level),
      .commit_event      (edit_commit),
      .egress_stamp_valid(edit_stamp_valid),
      .egress_stamp      (edit_stamp),
      .mac_valid         (mac_tx_valid),
      .mac_ready         (mac_tx_ready),
      .mac_word          (mac_tx_word)
  );

  if (XGMII) begin : gen_xgmii_tx
    mts_xgmii_tx u_mac_tx (
        .tx_clk   (tx_clk),
        .tx_rst_n (tx_rst_sync_n),
        .mac_valid(mac_tx_valid),
        .mac_ready(mac_tx_ready),
        .mac_word (mac_tx_word),
        .xgmii_txd(phy_txd),
        .xgmii_txc(phy_txc)
    );
  end else begin : gen_gmii_tx
    logic [7:0] gmii_txd;
    logic       gmii_tx_en;
    logic       gmii_tx_er;

    mts_gmii_tx u_mac_tx (
        .tx_clk    (tx_clk),
        .tx_rst_n  (tx_rst_sync_n),
        .mac_valid (mac_tx_valid),
        .mac_ready (mac_tx_ready),
        .mac_word  (mac_tx_word),
        .gmii_txd  (gmii_txd),
        .gmii_tx_en(gmii_tx_en),
        .gmii_tx_er(gmii_tx_er)
    );

    assign phy_txd = {56'd0, gmii_txd};
    assign phy_txc = {6'd0, gmii_tx_er, gmii_tx_en};
  end

endmodule
