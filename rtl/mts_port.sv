// Port side of one switch port: MACs, transmit editors, MAC merge and the crossings to the core.
//
// The receive MAC feeds the receive side of the MAC merge sublayer, which splits the line into an
// express and a preemptible stream, each crossing to the core in a CDC FIFO with its own
// start-of-frame event. The MAC merge counter events ride on the express FIFO's link.
// The core feeds one editor per stream through its own CDC FIFO, and the merge sublayer
// (mts_mm_tx) grants the editors' starts and owns the transmit MAC. Each editor's commit event
// crosses to the core and its egress residence stamp crosses back, under its FIFO's link state,
// so a reset on either side drops events together with their frames.
module mts_port
  import mts_pkg::*;
  import mts_mac_pkg::*;
#(
    parameter bit XGMII = 1'b0,
    parameter int unsigned RX_FIFO_DEPTH = RxFifoWords,
    parameter int unsigned TX_FIFO_DEPTH = 16,
    // The preemptible FIFO also holds the words that cover the longest express run on the read
    // slot, see the release level below
    parameter int unsigned PRE_TX_FIFO_DEPTH = 2 * TX_FIFO_DEPTH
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

  localparam int unsigned RxLevelW = $clog2(RX_FIFO_DEPTH) + 1;
  localparam int unsigned TxLevelW = $clog2(TX_FIFO_DEPTH) + 1;
  localparam int unsigned PreLevelW = $clog2(PRE_TX_FIFO_DEPTH) + 1;

  // Release levels in transmit FIFO words. The preemptible editor adds TX_FIFO_DEPTH words, the
  // longest run the express reader can take from the read slot before its own FIFO is full, so the
  // preemptible path never runs dry while express words are read.
  localparam int unsigned ReleaseWords = XGMII ? 8 : 4;
  localparam int unsigned PreReleaseWords = ReleaseWords + TX_FIFO_DEPTH;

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
  logic     rx_pre_link_up;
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
  assign mac_rx_link_up = express_link_up && rx_pre_link_up;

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
  // Levels and marks are not needed on the receive path, and the counter events have no payload
  logic [       RxLevelW-1:0] rx_wr_level;
  logic [       RxLevelW-1:0] rx_rd_level;
  logic [       RxLevelW-1:0] rx_pre_wr_level;
  logic [       RxLevelW-1:0] pre_rd_level;
  logic                       rx_rd_marked;
  logic                       pre_rd_marked;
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
      .rd_marked    (rx_rd_marked),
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
      .wr_level     (rx_pre_wr_level),
      .wr_event     (pre_wr_event),
      .wr_event_data(mac_rx_lane4),
      .wr_link_up   (rx_pre_link_up),
      .rd_clk       (clk),
      .rd_rst_n     (rst_n),
      .rd_valid     (pre_rx_valid),
      .rd_ready     (pre_rx_ready),
      .rd_data      (pre_rx_word),
      .rd_level     (pre_rd_level),
      .rd_marked    (pre_rd_marked),
      .rd_event     (pre_rx_event),
      .rd_event_data(pre_rx_event_lane4),
      .rd_link_up   (pre_rd_link_up)
  );

  // Valid verify and respond mPackets, as toggles into the transmit domain
  //
  // A one-bit FIFO that never takes a word gives the two toggles the reset handshake of the other
  // crossings, so neither side sees a stale event after a reset of the other. Its read link also
  // tells the transmit side of a receive reset, however short, so verification restarts.
  logic       tx_verify_seen;
  logic       tx_respond_seen;

  /* verilator lint_off UNUSEDSIGNAL */
  // Levels, marks, data and links of the event-only crossing
  logic [1:0] mm_event_wr_level;
  logic [1:0] mm_event_rd_level;
  logic       mm_event_marked;
  logic       mm_event_ready;
  logic       mm_event_valid;
  logic       mm_event_data;
  logic       mm_event_wr_link_up;
  logic [1:0] mm_event_payload;
  /* verilator lint_on UNUSEDSIGNAL */
  logic       mm_event_rd_link_up;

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
      .rd_marked    (mm_event_marked),
      .rd_event     ({tx_respond_seen, tx_verify_seen}),
      .rd_event_data(mm_event_payload),
      .rd_link_up   (mm_event_rd_link_up)
  );

  // Transmit crossing. The FIFO flags a last word or a metadata word in hand, which tells the
  // editor that the frame it reads has all its words there even when it ends short.
  localparam tx_word_t FrameEnds = '{meta: 1'b1, last: 1'b1, default: '0};

  logic                    edit_fifo_valid;
  logic                    edit_fifo_ready;
  tx_word_t                edit_fifo_word;
  logic     [TxLevelW-1:0] edit_fifo_level;
  logic                    edit_fifo_end;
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
      .EVENT_W   (1),
      .MARK_MASK (FrameEnds)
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
      .rd_marked    (edit_fifo_end),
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

  // Preemptible transmit crossing
  logic                     pre_fifo_valid;
  logic                     pre_fifo_ready;
  tx_word_t                 pre_fifo_word;
  logic     [PreLevelW-1:0] pre_fifo_level;
  logic                     pre_fifo_end;
  logic                     pre_link_up;
  logic                     pre_core_link_up;

  /* verilator lint_off UNUSEDSIGNAL */
  // As on the express FIFO, commits and stamps cross separately
  logic     [PreLevelW-1:0] pre_wr_level;
  logic                     pre_fifo_event;
  logic                     pre_fifo_event_data;
  /* verilator lint_on UNUSEDSIGNAL */

  mts_cdc_fifo #(
      .WIDTH     ($bits(tx_word_t)),
      .DEPTH     (PRE_TX_FIFO_DEPTH),
      .NUM_EVENTS(1),
      .EVENT_W   (1),
      .MARK_MASK (FrameEnds)
  ) u_pre_tx_fifo (
      .wr_clk       (clk),
      .wr_rst_n     (rst_n),
      .wr_valid     (pre_tx_valid),
      .wr_ready     (pre_tx_ready),
      .wr_data      (pre_tx_word),
      .wr_level     (pre_wr_level),
      .wr_event     (1'b0),
      .wr_event_data(1'b0),
      .wr_link_up   (pre_core_link_up),
      .rd_clk       (tx_clk),
      .rd_rst_n     (tx_rst_sync_n),
      .rd_valid     (pre_fifo_valid),
      .rd_ready     (pre_fifo_ready),
      .rd_data      (pre_fifo_word),
      .rd_level     (pre_fifo_level),
      .rd_marked    (pre_fifo_end),
      .rd_event     (pre_fifo_event),
      .rd_event_data(pre_fifo_event_data),
      .rd_link_up   (pre_link_up)
  );

  logic                 pre_commit;
  logic                 pre_stamp_valid;
  logic [ResStampW-1:0] pre_stamp;

  /* verilator lint_off UNUSEDSIGNAL */
  logic                 pre_commit_data;
  /* verilator lint_on UNUSEDSIGNAL */

  mts_cdc_event #(
      .WIDTH(1)
  ) u_pre_commit_event (
      .src_clk    (tx_clk),
      .src_rst_n  (tx_rst_sync_n),
      .src_link_up(pre_link_up),
      .src_event  (pre_commit),
      .src_data   (1'b0),
      .dst_clk    (clk),
      .dst_rst_n  (rst_n),
      .dst_link_up(pre_core_link_up),
      .dst_event  (pre_tx_event),
      .dst_data   (pre_commit_data)
  );

  mts_cdc_event #(
      .WIDTH(ResStampW)
  ) u_pre_stamp_return (
      .src_clk    (clk),
      .src_rst_n  (rst_n),
      .src_link_up(pre_core_link_up),
      .src_event  (pre_tx_ret_valid),
      .src_data   (pre_tx_ret_stamp),
      .dst_clk    (tx_clk),
      .dst_rst_n  (tx_rst_sync_n),
      .dst_link_up(pre_link_up),
      .dst_event  (pre_stamp_valid),
      .dst_data   (pre_stamp)
  );

  // MAC merge configuration into the transmit domain. We send the held value on every change and
  // again every ResendCycles core cycles, so a value sent while the other side was still in reset
  // is replaced soon after its link comes up. The spacing also lets the slower side take each one.
  localparam int unsigned ResendCycles = 64;
  localparam int unsigned ResendW = $clog2(ResendCycles);

  mm_cfg_t               cfg_sent;
  logic    [ResendW-1:0] cfg_timer;
  logic                  cfg_send;
  logic                  cfg_arrived;
  mm_cfg_t               cfg_arrived_value;
  mm_cfg_t               tx_cfg;

  assign cfg_send = tx_link_up && (cfg_timer == '0
      || (mm_cfg != cfg_sent && cfg_timer <= ResendW'(ResendCycles / 2)));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cfg_sent  <= '0;
      cfg_timer <= '0;
    end else if (!tx_link_up) begin
      cfg_timer <= '0;
    end else if (cfg_send) begin
      cfg_sent  <= mm_cfg;
      cfg_timer <= '1;
    end else if (cfg_timer != '0) begin
      cfg_timer <= cfg_timer - 1'b1;
    end
  end

  mts_cdc_event #(
      .WIDTH($bits(mm_cfg_t))
  ) u_cfg_crossing (
      .src_clk    (clk),
      .src_rst_n  (rst_n),
      .src_link_up(tx_link_up),
      .src_event  (cfg_send),
      .src_data   (mm_cfg),
      .dst_clk    (tx_clk),
      .dst_rst_n  (tx_rst_sync_n),
      .dst_link_up(edit_link_up),
      .dst_event  (cfg_arrived),
      .dst_data   (cfg_arrived_value)
  );

  always_ff @(posedge tx_clk or negedge tx_rst_sync_n) begin
    if (!tx_rst_sync_n) tx_cfg <= '0;
    else if (!edit_link_up) tx_cfg <= '0;
    else if (cfg_arrived) tx_cfg <= cfg_arrived_value;
  end

  logic tx_hold;

  mts_sync #(
      .STAGES(2),
      .WIDTH (1)
  ) u_hold_sync (
      .clk  (tx_clk),
      .rst_n(tx_rst_sync_n),
      .d    (mm_hold),
      .q    (tx_hold)
  );

  // Editors, merge sublayer and MAC
  logic                       exp_request;
  logic      [CommitSeqW-1:0] exp_request_seq;
  logic      [      LenW-1:0] exp_request_wire;
  logic                       exp_idle;
  logic                       exp_grant;
  logic                       exp_valid;
  logic                       exp_ready;
  mac_word_t                  exp_word;

  logic                       pre_request;
  logic      [CommitSeqW-1:0] pre_request_seq;
  logic      [      LenW-1:0] pre_request_wire;
  logic      [      LenW-1:0] pre_request_bytes;
  logic                       pre_idle;
  logic                       pre_grant;
  logic                       pre_valid;
  logic                       pre_pull;
  mac_word_t                  pre_word;

  /* verilator lint_off UNUSEDSIGNAL */
  // The express path never needs a frame's octet count
  logic      [      LenW-1:0] exp_request_bytes;
  /* verilator lint_on UNUSEDSIGNAL */

  logic                       mac_tx_valid;
  logic                       mac_tx_ready;
  mac_word_t                  mac_tx_word;

  mts_tx_editor #(
      .XGMII        (XGMII),
      .RELEASE_WORDS(ReleaseWords),
      .LEVEL_W      (TxLevelW)
  ) u_editor (
      .tx_clk            (tx_clk),
      .tx_rst_n          (tx_rst_sync_n),
      .link_up           (edit_link_up),
      .fifo_valid        (edit_fifo_valid),
      .fifo_ready        (edit_fifo_ready),
      .fifo_word         (edit_fifo_word),
      .fifo_level        (edit_fifo_level),
      .fifo_end          (edit_fifo_end),
      .start_request     (exp_request),
      .start_seq         (exp_request_seq),
      .start_wire        (exp_request_wire),
      .start_bytes       (exp_request_bytes),
      .idle              (exp_idle),
      .start_grant       (exp_grant),
      .commit_event      (edit_commit),
      .egress_stamp_valid(edit_stamp_valid),
      .egress_stamp      (edit_stamp),
      .mac_valid         (exp_valid),
      .mac_ready         (exp_ready),
      .mac_word          (exp_word)
  );

  mts_tx_editor #(
      .XGMII        (XGMII),
      .RELEASE_WORDS(PreReleaseWords),
      .LEVEL_W      (PreLevelW),
      .PAUSABLE     (1'b1)
  ) u_pre_editor (
      .tx_clk            (tx_clk),
      .tx_rst_n          (tx_rst_sync_n),
      .link_up           (pre_link_up),
      .fifo_valid        (pre_fifo_valid),
      .fifo_ready        (pre_fifo_ready),
      .fifo_word         (pre_fifo_word),
      .fifo_level        (pre_fifo_level),
      .fifo_end          (pre_fifo_end),
      .start_request     (pre_request),
      .start_seq         (pre_request_seq),
      .start_wire        (pre_request_wire),
      .start_bytes       (pre_request_bytes),
      .idle              (pre_idle),
      .start_grant       (pre_grant),
      .commit_event      (pre_commit),
      .egress_stamp_valid(pre_stamp_valid),
      .egress_stamp      (pre_stamp),
      .mac_valid         (pre_valid),
      .mac_ready         (pre_pull),
      .mac_word          (pre_word)
  );

  // The express path is never held: the merge sublayer grants only when the MAC will take it
  assign exp_ready = mac_tx_ready;

  mm_status_t                         tx_status;
  logic       [NumStreamsPerPort-1:0] tx_end;
  logic                               tx_frag;

  mts_mm_tx #(
      .XGMII(XGMII)
  ) u_mm_tx (
      .tx_clk           (tx_clk),
      .tx_rst_n         (tx_rst_sync_n),
      .link_up          (edit_link_up && pre_link_up),
      .cfg              (tx_cfg),
      .hold             (tx_hold),
      .verify_seen      (tx_verify_seen),
      .respond_seen     (tx_respond_seen),
      .rx_link_up       (mm_event_rd_link_up),
      .exp_request      (exp_request),
      .exp_request_seq  (exp_request_seq),
      .exp_request_wire (exp_request_wire),
      .exp_idle         (exp_idle),
      .exp_grant        (exp_grant),
      .exp_valid        (exp_valid),
      .exp_word         (exp_word),
      .pre_request      (pre_request),
      .pre_request_seq  (pre_request_seq),
      .pre_request_wire (pre_request_wire),
      .pre_request_bytes(pre_request_bytes),
      .pre_idle         (pre_idle),
      .pre_grant        (pre_grant),
      .pre_valid        (pre_valid),
      .pre_word         (pre_word),
      .pre_pull         (pre_pull),
      .mac_valid        (mac_tx_valid),
      .mac_ready        (mac_tx_ready),
      .mac_word         (mac_tx_word),
      .status           (tx_status),
      .frame_end        (tx_end),
      .frag_tx          (tx_frag)
  );

  // Status, frame ends and the fragment count to the core, as events under the link handshake.
  // The status is sent on a change and again every ResendCycles transmit cycles, so the core sees
  // it after its own link comes up too, and a gap of two cycles lets the core take each one.
  mm_status_t               status_sent;
  logic       [ResendW-1:0] status_timer;
  logic                     status_send;
  logic                     status_arrived;
  mm_status_t               status_arrived_value;

  assign status_send = edit_link_up && status_timer <= ResendW'(ResendCycles - 3)
      && (tx_status != status_sent || status_timer == '0);

  always_ff @(posedge tx_clk or negedge tx_rst_sync_n) begin
    if (!tx_rst_sync_n) begin
      status_sent  <= '{verify_state: VerifyInitial, active: 1'b0, frag_size: 2'd0};
      status_timer <= '0;
    end else if (!edit_link_up) begin
      status_timer <= '0;
    end else if (status_send) begin
      status_sent  <= tx_status;
      status_timer <= '1;
    end else if (status_timer != '0) begin
      status_timer <= status_timer - 1'b1;
    end
  end

  mts_cdc_event #(
      .WIDTH($bits(mm_status_t))
  ) u_status_crossing (
      .src_clk    (tx_clk),
      .src_rst_n  (tx_rst_sync_n),
      .src_link_up(edit_link_up),
      .src_event  (status_send),
      .src_data   (tx_status),
      .dst_clk    (clk),
      .dst_rst_n  (rst_n),
      .dst_link_up(tx_link_up),
      .dst_event  (status_arrived),
      .dst_data   (status_arrived_value)
  );

  // Preemption counts as not active while the transmit side is down
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) mm_status <= '{verify_state: VerifyInitial, active: 1'b0, frag_size: 2'd0};
    else if (!tx_link_up)
      mm_status <= '{verify_state: VerifyInitial, active: 1'b0, frag_size: 2'd0};
    else if (status_arrived) mm_status <= status_arrived_value;
  end

  // Frame ends wait until the MAC has sent the frame's last octet, so that the core counts a frame
  // as sent only once it has left whole, and a transmit reset that cuts the FCS off the line drops
  // the end as well. The MAC marks the cycle of that octet itself, because the delay from the last
  // word depends on the word (a single-word continuation on GMII still has its preamble to send).
  // It holds one frame at a time, so one end waits at most.
  logic                         mac_frame_sent;
  logic [NumStreamsPerPort-1:0] end_pending;
  logic [NumStreamsPerPort-1:0] end_sent;

  always_ff @(posedge tx_clk or negedge tx_rst_sync_n) begin
    if (!tx_rst_sync_n) begin
      end_pending <= '0;
    end else if (!edit_link_up || !pre_link_up) begin
      end_pending <= '0;
    end else if (tx_end != '0) begin
      end_pending <= tx_end;
    end else if (mac_frame_sent) begin
      end_pending <= '0;
    end
  end

  assign end_sent = mac_frame_sent ? end_pending : '0;

  /* verilator lint_off UNUSEDSIGNAL */
  // The frame-end and fragment events carry no payload
  logic [NumStreamsPerPort:0] end_data;
  /* verilator lint_on UNUSEDSIGNAL */

  mts_cdc_event #(
      .WIDTH(1)
  ) u_end_crossing (
      .src_clk    (tx_clk),
      .src_rst_n  (tx_rst_sync_n),
      .src_link_up(edit_link_up),
      .src_event  (end_sent[0]),
      .src_data   (1'b0),
      .dst_clk    (clk),
      .dst_rst_n  (rst_n),
      .dst_link_up(tx_link_up),
      .dst_event  (tx_frame_end[0]),
      .dst_data   (end_data[0])
  );

  mts_cdc_event #(
      .WIDTH(1)
  ) u_pre_end_crossing (
      .src_clk    (tx_clk),
      .src_rst_n  (tx_rst_sync_n),
      .src_link_up(pre_link_up),
      .src_event  (end_sent[1]),
      .src_data   (1'b0),
      .dst_clk    (clk),
      .dst_rst_n  (rst_n),
      .dst_link_up(pre_core_link_up),
      .dst_event  (tx_frame_end[1]),
      .dst_data   (end_data[1])
  );

  mts_cdc_event #(
      .WIDTH(1)
  ) u_frag_crossing (
      .src_clk    (tx_clk),
      .src_rst_n  (tx_rst_sync_n),
      .src_link_up(pre_link_up),
      .src_event  (tx_frag),
      .src_data   (1'b0),
      .dst_clk    (clk),
      .dst_rst_n  (rst_n),
      .dst_link_up(pre_core_link_up),
      .dst_event  (mm_count.frag_tx),
      .dst_data   (end_data[2])
  );

  if (XGMII) begin : gen_xgmii_tx
    mts_xgmii_tx u_mac_tx (
        .tx_clk    (tx_clk),
        .tx_rst_n  (tx_rst_sync_n),
        .mac_valid (mac_tx_valid),
        .mac_ready (mac_tx_ready),
        .mac_word  (mac_tx_word),
        .xgmii_txd (phy_txd),
        .xgmii_txc (phy_txc),
        .frame_sent(mac_frame_sent)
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
        .gmii_tx_er(gmii_tx_er),
        .frame_sent(mac_frame_sent)
    );

    assign phy_txd = {56'd0, gmii_txd};
    assign phy_txc = {6'd0, gmii_tx_er, gmii_tx_en};
  end

`ifndef SYNTHESIS
  // One frame end waits at a time, and never meets the last octet of the frame before
  property p_one_end_waits;
    @(posedge tx_clk) disable iff (!tx_rst_sync_n || !edit_link_up || !pre_link_up)
      tx_end != '0 |-> $onehot(tx_end) && end_pending == '0 && !mac_frame_sent;
  endproperty

  a_one_end_waits :
  assert property (p_one_end_waits);
`endif

endmodule
