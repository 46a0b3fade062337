// Port side of one switch port: MACs, transmit editor and the crossings to the core.
//
// The receive MAC feeds the receive side of the MAC merge sublayer, which splits the line into an
// express and a preemptible stream, each crossing to the core in a CDC FIFO with its own
// start-of-frame event. The MAC merge counter events ride on the express FIFO's link.
// The core feeds the editor through a second CDC FIFO. The editor's commit event crosses to the
// core and the egress residence stamp crosses back, both under the transmit FIFO's link state,
// so a reset on either side drops events together with their frames.
module mts_port
  import mts_pkg::*;
  import mts_mac_pkg::*;
#(
    parameter bit XGMII = 1'b0,
    parameter int unsigned RX_FIFO_DEPTH = 8,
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

    // Preemptible stream, beside the express stream above
    output logic     pre_rx_valid,
    input  logic     pre_rx_ready,
    output rx_word_t pre_rx_word,
    output logic     pre_rx_event,
    output logic     pre_rx_event_lane4,

    input  logic     pre_tx_valid,
    output logic     pre_tx_ready,
    input  tx_word_t pre_tx_word,
    output logic     pre_tx_event,

    input logic                 pre_tx_ret_valid,
    input logic [ResStampW-1:0] pre_tx_ret_stamp,

    // MAC merge sublayer: frame ends on the line by stream, configuration, hold, status, counts
    output logic       [NumStreamsPerPort-1:0] tx_frame_end,
    input  mm_cfg_t                            mm_cfg,
    input  logic                               mm_hold,
    output mm_status_t                         mm_status,
    output mm_count_t                          mm_count,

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

  // Transmit side of the MAC merge sublayer not yet in the port: its stream stays idle
  assign pre_tx_ready = 1'b0;
  assign pre_tx_event = 1'b0;
  assign tx_frame_end = '0;
  assign mm_status = '{verify_state: VerifyInitial, active: 1'b0, frag_size: 2'd0};
  assign mm_count.frag_tx = 1'b0;

  /* verilator lint_off UNUSEDSIGNAL */
  logic unused_mm;
  assign unused_mm = ^{pre_tx_valid, pre_tx_word, pre_tx_ret_valid, pre_tx_ret_stamp,
                       mm_cfg.verify_disable, mm_cfg.verify_time_ms, mm_cfg.add_frag_size,
                       mm_hold};
  /* verilator lint_on UNUSEDSIGNAL */

  localparam int unsigned RxLevelW = $clog2(RX_FIFO_DEPTH) + 1;
  localparam int unsigned TxLevelW = $clog2(TX_FIFO_DEPTH) + 1;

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
  logic         mac_rx_valid;
  logic         mac_rx_ready;
  mac_rx_word_t mac_rx_word;
  logic         mac_rx_sof;
  logic         mac_rx_lane4;
  mpacket_e     mac_rx_kind;
  logic         mac_rx_link_up;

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
        .sof_lane4 (mac_rx_lane4),
        .sof_kind  (mac_rx_kind)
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
        .sof_event (mac_rx_sof),
        .sof_kind  (mac_rx_kind)
    );
    assign mac_rx_lane4 = 1'b0;

    /* verilator lint_off UNUSEDSIGNAL */
    // GMII carries one byte and two control bits
    logic [61:0] unused_rx;
    assign unused_rx = {phy_rxd[63:8], phy_rxc[7:2]};
    /* verilator lint_on UNUSEDSIGNAL */
  end

  // Receive side of the MAC merge sublayer
  logic     rx_p_enable;
  logic     express_wr_valid;
  logic     express_wr_ready;
  rx_word_t express_wr_word;
  logic     express_wr_event;
  logic     express_link_up;
  logic     pre_wr_valid;
  logic     pre_wr_ready;
  rx_word_t pre_wr_word;
  logic     pre_wr_event;
  logic     pre_link_up;
  logic     rx_verify_seen;
  logic     rx_respond_seen;
  logic     rx_frag;
  logic     rx_assembly_ok;
  logic     rx_assembly_error;
  logic     rx_smd_error;

  mts_sync #(
      .STAGES(2),
      .WIDTH (1)
  ) u_p_enable_sync (
      .clk  (rx_clk),
      .rst_n(rx_rst_sync_n),
      .d    (mm_cfg.p_enable),
      .q    (rx_p_enable)
  );

  // The MAC takes the line only while both streams can take its frames
  assign mac_rx_link_up = express_link_up && pre_link_up;

  mts_mm_rx u_mm_rx (
      .rx_clk        (rx_clk),
      .rx_rst_n      (rx_rst_sync_n),
      .link_up       (mac_rx_link_up),
      .p_enable      (rx_p_enable),
      .mac_valid     (mac_rx_valid),
      .mac_ready     (mac_rx_ready),
      .mac_word      (mac_rx_word),
      .mac_event     (mac_rx_sof),
      .mac_event_kind(mac_rx_kind),
      .express_valid (express_wr_valid),
      .express_ready (express_wr_ready),
      .express_word  (express_wr_word),
      .express_event (express_wr_event),
      .pre_valid     (pre_wr_valid),
      .pre_ready     (pre_wr_ready),
      .pre_word      (pre_wr_word),
      .pre_event     (pre_wr_event),
      .verify_seen   (rx_verify_seen),
      .respond_seen  (rx_respond_seen),
      .frag_rx       (rx_frag),
      .assembly_ok   (rx_assembly_ok),
      .assembly_error(rx_assembly_error),
      .smd_error     (rx_smd_error)
  );

  // Receive crossings
  //
  // Event 0 of the express FIFO is its start of frame with the lane-4 flag, and events 1 to 4
  // carry the MAC merge counter events under the same link.
  localparam int unsigned RxExpressEvents = 5;

  /* verilator lint_off UNUSEDSIGNAL */
  // Levels are not needed on the receive path, and the counter events have no payload
  logic [       RxLevelW-1:0] rx_wr_level;
  logic [       RxLevelW-1:0] rx_rd_level;
  logic [       RxLevelW-1:0] pre_wr_level;
  logic [       RxLevelW-1:0] pre_rd_level;
  logic [RxExpressEvents-1:0] rx_rd_event_data;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [RxExpressEvents-1:0] rx_rd_event;

  mts_cdc_fifo #(
      .WIDTH     ($bits(rx_word_t)),
      .DEPTH     (RX_FIFO_DEPTH),
      .NUM_EVENTS(RxExpressEvents),
      .EVENT_W   (1)
  ) u_rx_fifo (
      .wr_clk       (rx_clk),
      .wr_rst_n     (rx_rst_sync_n),
      .wr_valid     (express_wr_valid),
      .wr_ready     (express_wr_ready),
      .wr_data      (express_wr_word),
      .wr_level     (rx_wr_level),
      .wr_event     ({rx_smd_error, rx_assembly_error, rx_assembly_ok, rx_frag, express_wr_event}),
      .wr_event_data({4'd0, mac_rx_lane4}),
      .wr_link_up   (express_link_up),
      .rd_clk       (clk),
      .rd_rst_n     (rst_n),
      .rd_valid     (rx_valid),
      .rd_ready     (rx_ready),
      .rd_data      (rx_word),
      .rd_level     (rx_rd_level),
      .rd_event     (rx_rd_event),
      .rd_event_data(rx_rd_event_data),
      .rd_link_up   (rx_link_up)
  );

  assign rx_event = rx_rd_event[0];
  assign rx_event_lane4 = rx_rd_event_data[0];
  assign mm_count.frag_rx = rx_rd_event[1];
  assign mm_count.assembly_ok = rx_rd_event[2];
  assign mm_count.assembly_error = rx_rd_event[3];
  assign mm_count.smd_error = rx_rd_event[4];

  /* verilator lint_off UNUSEDSIGNAL */
  // The core reads the express FIFO's link for both streams
  logic pre_rd_link_up;
  /* verilator lint_on UNUSEDSIGNAL */

  mts_cdc_fifo #(
      .WIDTH     ($bits(rx_word_t)),
      .DEPTH     (RX_FIFO_DEPTH),
      .NUM_EVENTS(1),
      .EVENT_W   (1)
  ) u_pre_rx_fifo (
      .wr_clk       (rx_clk),
      .wr_rst_n     (rx_rst_sync_n),
      .wr_valid     (pre_wr_valid),
      .wr_ready     (pre_wr_ready),
      .wr_data      (pre_wr_word),
      .wr_level     (pre_wr_level),
      .wr_event     (pre_wr_event),
      .wr_event_data(mac_rx_lane4),
      .wr_link_up   (pre_link_up),
      .rd_clk       (clk),
      .rd_rst_n     (rst_n),
      .rd_valid     (pre_rx_valid),
      .rd_ready     (pre_rx_ready),
      .rd_data      (pre_rx_word),
      .rd_level     (pre_rd_level),
      .rd_event     (pre_rx_event),
      .rd_event_data(pre_rx_event_lane4),
      .rd_link_up   (pre_rd_link_up)
  );

  // Valid verify and respond mPackets, as toggles into the transmit domain
  //
  // A one-bit FIFO that never takes a word gives the two toggles the reset handshake of the other
  // crossings, so neither side sees a stale event after a reset of the other.
  logic       tx_verify_seen;
  logic       tx_respond_seen;

  /* verilator lint_off UNUSEDSIGNAL */
  // Levels, data and links of the event-only crossing, and the events until the transmit side
  // of the MAC merge sublayer reads them
  logic [1:0] mm_event_wr_level;
  logic [1:0] mm_event_rd_level;
  logic       mm_event_ready;
  logic       mm_event_valid;
  logic       mm_event_data;
  logic       mm_event_wr_link_up;
  logic       mm_event_rd_link_up;
  logic [1:0] mm_event_payload;
  logic       unused_tx_events;
  assign unused_tx_events = ^{tx_verify_seen, tx_respond_seen};
  /* verilator lint_on UNUSEDSIGNAL */

  mts_cdc_fifo #(
      .WIDTH     (1),
      .DEPTH     (2),
      .NUM_EVENTS(2),
      .EVENT_W   (1)
  ) u_mm_event_link (
      .wr_clk       (rx_clk),
      .wr_rst_n     (rx_rst_sync_n),
      .wr_valid     (1'b0),
      .wr_ready     (mm_event_ready),
      .wr_data      (1'b0),
      .wr_level     (mm_event_wr_level),
      .wr_event     ({rx_respond_seen, rx_verify_seen}),
      .wr_event_data(2'd0),
      .wr_link_up   (mm_event_wr_link_up),
      .rd_clk       (tx_clk),
      .rd_rst_n     (tx_rst_sync_n),
      .rd_valid     (mm_event_valid),
      .rd_ready     (1'b0),
      .rd_data      (mm_event_data),
      .rd_level     (mm_event_rd_level),
      .rd_event     ({tx_respond_seen, tx_verify_seen}),
      .rd_event_data(mm_event_payload),
      .rd_link_up   (mm_event_rd_link_up)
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
