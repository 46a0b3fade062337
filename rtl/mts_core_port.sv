// Core side of one switch port: its ingress and its egress
module mts_core_port
  import mts_pkg::*;
#(
    parameter  int unsigned        PORT          = 0,
    parameter  logic        [31:0] BYTE_TIME_Q16 = ByteTimeGmiiQ16,
    parameter  int unsigned        BUF_LANES     = BusBufLanes,
    parameter  int unsigned        CELL_WORDS    = BusCellWords,
    localparam int unsigned        BUF_W         = 64 * BUF_LANES,
    localparam int unsigned        BUF_ADDR_W    = CellW + $clog2(CELL_WORDS)
) (
    input logic clk,
    input logic rst_n,

    // Receive FIFOs and start-of-frame timestamps of both streams
    input  logic        rx_valid,
    output logic        rx_ready,
    input  rx_word_t    rx_word,
    input  logic        pre_rx_valid,
    output logic        pre_rx_ready,
    input  rx_word_t    pre_rx_word,
    input  logic        rx_link_up,
    input  logic        rx_ts_valid,
    input  ts_capture_t rx_ts,
    input  logic        pre_rx_ts_valid,
    input  ts_capture_t pre_rx_ts,

    // Port configuration
    input logic                      cfg_port_enable,
    input logic [  TcW-1:0]          cfg_default_tc,
    input logic [ VidW-1:0]          cfg_default_vid,
    input logic [NumTc-1:0][TcW-1:0] cfg_pcp_map,
    input logic [     15:0]          cfg_guard_ns,
    input logic [     63:0]          cfg_increment,
    input logic [     15:0]          cfg_path_latency_ns,

    // Lookup
    output logic        lk_req_valid,
    input  logic        lk_req_ready,
    output lookup_req_t lk_req,
    input  logic        lk_rsp_valid,
    input  lookup_rsp_t lk_rsp,

    // Cell allocation
    output logic                   alloc_req,
    output logic                   alloc_first,
    output mm_stream_e             alloc_stream,
    input  logic                   alloc_ack,
    input  logic                   alloc_ok,
    input  logic                   alloc_deny_quota,
    input  logic       [CellW-1:0] alloc_cell,

    // Buffer write and read slots
    output logic                  bw_req,
    output logic [BUF_ADDR_W-1:0] bw_addr,
    output logic [     BUF_W-1:0] bw_data,
    input  logic                  bw_ack,
    output logic                  br_req,
    output logic [BUF_ADDR_W-1:0] br_addr,
    input  logic                  br_ack,
    input  logic                  br_valid,
    input  logic [     BUF_W-1:0] br_data,
    input  logic                  br_bad,

    // End of frame to admission
    output logic       rec_valid,
    input  logic       rec_ready,
    output frame_rec_t rec,

    // Head cache and dequeue
    input  logic                  head_valid[NumTc],
    input  descriptor_t           head_desc [NumTc],
    output logic                  deq_valid,
    output logic        [TcW-1:0] deq_tc,

    // Frame info, links and release
    output logic                    fi_req,
    output logic        [CellW-1:0] fi_head,
    input  logic                    fi_ack,
    input  logic                    fi_valid,
    input  frame_info_t             fi_data,
    output logic                    lk_cell_req,
    output logic        [CellW-1:0] lk_cell,
    input  logic                    lk_cell_ack,
    input  logic                    lk_cell_valid,
    input  logic        [CellW-1:0] lk_next,
    output logic                    rel_valid,
    input  logic                    rel_ready,
    output logic        [CellW-1:0] rel_head,

    // Transmit FIFOs of both streams, and the frame ends on the line by stream
    output logic                             tx_valid,
    input  logic                             tx_ready,
    output tx_word_t                         tx_word,
    output logic                             pre_tx_valid,
    input  logic                             pre_tx_ready,
    output tx_word_t                         pre_tx_word,
    input  logic                             tx_link_up,
    input  logic     [NumStreamsPerPort-1:0] tx_frame_end,

    // Frame preemption
    input logic                    [  NumTc-1:0] class_preempt,
    input logic                                  preempt_hold,
    input logic                    [TimeNsW-1:0] next_hold_ns,
    input mts_mac_pkg::mm_cfg_t                  mm_cfg,
    input mts_mac_pkg::mm_status_t               mm_status,

    // Gates and time
    input logic               gate_open[NumTc],
    input logic [TimeNsW-1:0] close_ns [NumTc],
    input logic [TimeNsW-1:0] now_ns,

    // Transmit timestamp info and events
    output logic         tx_info_valid,
    output tx_ptp_info_t tx_info,
    output logic         pre_tx_info_valid,
    output tx_ptp_info_t pre_tx_info,
    output logic         evt_tx_frame,
    output logic         evt_tx_link_down,
    output logic         evt_tx_flush,
    output logic         evt_tx_uncorrectable,

    input  logic core_ready,
    input  logic flush_active,
    output logic ingress_idle,
    output logic egress_idle
);

  logic [TcW-1:0] pcp_map[NumTc];

  for (genvar pcp = 0; pcp < NumTc; pcp++) begin : gen_pcp
    assign pcp_map[pcp] = cfg_pcp_map[pcp];
  end

  mts_ingress_port #(
      .PORT      (PORT),
      .BUF_LANES (BUF_LANES),
      .CELL_WORDS(CELL_WORDS)
  ) u_ingress (
      .clk             (clk),
      .rst_n           (rst_n),
      .rx_valid        (rx_valid),
      .rx_ready        (rx_ready),
      .rx_word         (rx_word),
      .pre_rx_valid    (pre_rx_valid),
      .pre_rx_ready    (pre_rx_ready),
      .pre_rx_word     (pre_rx_word),
      .rx_link_up      (rx_link_up),
      .ts_valid        (rx_ts_valid),
      .ts              (rx_ts),
      .pre_ts_valid    (pre_rx_ts_valid),
      .pre_ts          (pre_rx_ts),
      .cfg_enable      (cfg_port_enable),
      .cfg_default_tc  (cfg_default_tc),
      .cfg_default_vid (cfg_default_vid),
      .cfg_pcp_map     (pcp_map),
      .lk_req_valid    (lk_req_valid),
      .lk_req_ready    (lk_req_ready),
      .lk_req          (lk_req),
      .lk_rsp_valid    (lk_rsp_valid),
      .lk_rsp          (lk_rsp),
      .alloc_req       (alloc_req),
      .alloc_first     (alloc_first),
      .alloc_stream    (alloc_stream),
      .alloc_ack       (alloc_ack),
      .alloc_ok        (alloc_ok),
      .alloc_deny_quota(alloc_deny_quota),
      .alloc_cell      (alloc_cell),
      .bw_req          (bw_req),
      .bw_addr         (bw_addr),
      .bw_data         (bw_data),
      .bw_ack          (bw_ack),
      .rec_valid       (rec_valid),
      .rec_ready       (rec_ready),
      .rec             (rec),
      .core_ready      (core_ready),
      .flush_active    (flush_active),
      .idle            (ingress_idle)
  );

  mts_egress #(
      .PORT         (PORT),
      .BYTE_TIME_Q16(BYTE_TIME_Q16),
      .BUF_LANES    (BUF_LANES),
      .CELL_WORDS   (CELL_WORDS)
  ) u_egress (
      .clk                (clk),
      .rst_n              (rst_n),
      .head_valid         (head_valid),
      .head_desc          (head_desc),
      .deq_valid          (deq_valid),
      .deq_tc             (deq_tc),
      .fi_req             (fi_req),
      .fi_head            (fi_head),
      .fi_ack             (fi_ack),
      .fi_valid           (fi_valid),
      .fi_data            (fi_data),
      .lk_req             (lk_cell_req),
      .lk_cell            (lk_cell),
      .lk_ack             (lk_cell_ack),
      .lk_valid           (lk_cell_valid),
      .lk_next            (lk_next),
      .rel_valid          (rel_valid),
      .rel_ready          (rel_ready),
      .rel_head           (rel_head),
      .br_req             (br_req),
      .br_addr            (br_addr),
      .br_ack             (br_ack),
      .br_valid           (br_valid),
      .br_data            (br_data),
      .br_bad             (br_bad),
      .tx_valid           (tx_valid),
      .tx_ready           (tx_ready),
      .tx_word            (tx_word),
      .pre_tx_valid       (pre_tx_valid),
      .pre_tx_ready       (pre_tx_ready),
      .pre_tx_word        (pre_tx_word),
      .tx_link_up         (tx_link_up),
      .tx_frame_end       (tx_frame_end),
      .class_preempt      (class_preempt),
      .preempt_hold       (preempt_hold),
      .next_hold_ns       (next_hold_ns),
      .mm_cfg             (mm_cfg),
      .mm_status          (mm_status),
      .gate_open          (gate_open),
      .close_ns           (close_ns),
      .now_ns             (now_ns),
      .cfg_increment      (cfg_increment),
      .cfg_guard_ns       (cfg_guard_ns),
      .cfg_path_latency_ns(cfg_path_latency_ns),
      .tx_info_valid      (tx_info_valid),
      .tx_info            (tx_info),
      .pre_tx_info_valid  (pre_tx_info_valid),
      .pre_tx_info        (pre_tx_info),
      .evt_tx_frame       (evt_tx_frame),
      .evt_drop_link_down (evt_tx_link_down),
      .evt_drop_flush     (evt_tx_flush),
      .evt_uncorrectable  (evt_tx_uncorrectable),
      .core_ready         (core_ready),
      .flush_active       (flush_active),
      .idle               (egress_idle)
  );

endmodule
