// Switch core: every unit of the core clock domain, wired for either variant.
//
// Frames arrive from the receive FIFOs into one ingress per port, which writes them into the
// shared buffer and hands an end-of-frame record to the admission pipeline. Admitted copies
// wait in the queue manager until each port's egress selects them by gate state and priority
// and reads them out into its transmit FIFO. The register block configures every unit and
// collects their events.
module mts_switch_core
  import mts_pkg::*;
  import mts_lookup_pkg::*;
  import mts_csr_pkg::*;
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

    // Receive FIFO read sides
    input  logic     rx_valid      [NUM_PORTS],
    output logic     rx_ready      [NUM_PORTS],
    input  rx_word_t rx_word       [NUM_PORTS],
    input  logic     rx_link_up    [NUM_PORTS],
    input  logic     rx_event      [NUM_PORTS],
    input  logic     rx_event_lane4[NUM_PORTS],

    // Preemptible receive FIFO read sides, under the same link state
    input  logic     pre_rx_valid      [NUM_PORTS],
    output logic     pre_rx_ready      [NUM_PORTS],
    input  rx_word_t pre_rx_word       [NUM_PORTS],
    input  logic     pre_rx_event      [NUM_PORTS],
    input  logic     pre_rx_event_lane4[NUM_PORTS],

    // Transmit FIFO write sides
    output logic                     tx_valid    [NUM_PORTS],
    input  logic                     tx_ready    [NUM_PORTS],
    output tx_word_t                 tx_word     [NUM_PORTS],
    input  logic                     tx_link_up  [NUM_PORTS],
    input  logic                     tx_event    [NUM_PORTS],
    output logic                     tx_ret_valid[NUM_PORTS],
    output logic     [ResStampW-1:0] tx_ret_stamp[NUM_PORTS],

    // Preemptible transmit FIFO write sides, frame ends on the line and MAC merge status
    output logic                                            pre_tx_valid    [NUM_PORTS],
    input  logic                                            pre_tx_ready    [NUM_PORTS],
    output tx_word_t                                        pre_tx_word     [NUM_PORTS],
    input  logic                                            pre_tx_event    [NUM_PORTS],
    output logic                                            pre_tx_ret_valid[NUM_PORTS],
    output logic                    [        ResStampW-1:0] pre_tx_ret_stamp[NUM_PORTS],
    input  logic                    [NumStreamsPerPort-1:0] tx_frame_end    [NUM_PORTS],
    input  mts_mac_pkg::mm_status_t                         mm_status       [NUM_PORTS],

    // MAC merge configuration and counts
    output mts_mac_pkg::mm_cfg_t   mm_cfg  [NUM_PORTS],
    input  mts_mac_pkg::mm_count_t mm_count[NUM_PORTS],

    // APB
    input  logic        psel,
    input  logic        penable,
    input  logic        pwrite,
    input  logic [15:0] paddr,
    input  logic [31:0] pwdata,
    output logic [31:0] prdata,
    output logic        pready,
    output logic        pslverr,
    output logic        irq,

    output logic [NumTc-1:0] gate_state[NUM_PORTS],
    output logic             gate_hold [NUM_PORTS]
);

  localparam int unsigned BUF_W = 64 * BUF_LANES;
  localparam int unsigned BUF_ADDR_W = CellW + $clog2(CELL_WORDS);
  localparam logic [31:0] ByteTimeQ16 = XGMII ? ByteTimeXgmiiQ16 : ByteTimeGmiiQ16;

  // Fixed latency from the egress fit check to the first bit on the wire, in ns: selection,
  // FIFO crossing, the editor path and the MAC. Kept generous so the fit rule never promises
  // a window that the frame misses.
  localparam logic [15:0] PathLatencyNs = XGMII ? 16'd256 : 16'd512;

  // Time base
  logic [TimeNsW-1:0] now_ns;
  logic [TimeFracW-1:0] now_frac;
  logic [TimeNsW-1:0] res_ns;
  logic [TimeFracW-1:0] res_frac;
  logic time_step;

  // Readiness and flush
  logic core_ready;
  logic init_done_cells;
  logic init_done_queues;
  logic init_done_lookup;
  logic init_done_frer;
  logic init_done_gcl;
  logic flush_active;
  logic flush_clear;
  logic flush_req_queues;
  logic flush_active_q;
  logic evt_flush;

  /* verilator lint_off UNUSEDSIGNAL */
  // The register block counts lost frames from the drop events of each port, and counts a flush
  // when it ends rather than when the cell manager starts it
  logic [CellW:0] evt_frames_lost;
  logic flush_started;
  /* verilator lint_on UNUSEDSIGNAL */
  logic ingress_idle[NUM_PORTS];
  logic egress_idle[NUM_PORTS];
  logic admission_idle;
  logic [CellW:0] free_cells;
  logic [CellW:0] cells_used[NUM_PORTS];

  assign core_ready = init_done_cells && init_done_queues && init_done_lookup &&
      init_done_frer && init_done_gcl;

  // Configuration from the register block
  logic cfg_scrub_enable;
  logic flush_cmd;
  logic cfg_port_enable[NUM_PORTS];
  logic [TcW-1:0] cfg_default_tc[NUM_PORTS];
  logic [VidW-1:0] cfg_default_vid[NUM_PORTS];
  logic [NumTc-1:0][TcW-1:0] cfg_pcp_map[NUM_PORTS];
  logic [MaxPorts-1:0] cfg_default_mask[NUM_PORTS];
  logic [CellW:0] cfg_quota[NUM_PORTS];
  logic [31:0] cfg_rx_latency[NUM_PORTS];
  logic [31:0] cfg_tx_latency[NUM_PORTS];
  logic [15:0] cfg_guard_ns[NUM_PORTS];
  logic [QueueCntW-1:0] cfg_queue_limit[NUM_PORTS][NumTc];
  logic [63:0] cfg_increment;
  logic set_valid;
  logic [TimeNsW-1:0] set_ns;
  logic [TimeFracW-1:0] set_frac;
  logic add_valid;
  logic [TimeNsW-1:0] add_ns;
  logic [TimeFracW-1:0] add_frac;

  // Ingress to lookup, cells, buffer and admission
  logic lk_req_valid[NUM_PORTS];
  logic lk_req_ready[NUM_PORTS];
  lookup_req_t lk_req[NUM_PORTS];
  logic lk_rsp_valid;
  lookup_rsp_t lk_rsp;

  logic alloc_req[NUM_PORTS];
  logic alloc_first[NUM_PORTS];
  mm_stream_e alloc_stream[NUM_PORTS];
  logic alloc_ack[NUM_PORTS];
  logic alloc_ok[NUM_PORTS];
  logic alloc_deny_quota[NUM_PORTS];
  logic [CellW-1:0] alloc_cell[NUM_PORTS];

  logic bw_req[NUM_PORTS];
  logic [BUF_ADDR_W-1:0] bw_addr[NUM_PORTS];
  logic [BUF_W-1:0] bw_data[NUM_PORTS];
  logic bw_ack[NUM_PORTS];

  logic rec_valid[NUM_PORTS];
  logic rec_ready[NUM_PORTS];
  frame_rec_t rec[NUM_PORTS];

  logic rx_ts_valid[NUM_PORTS];
  ts_capture_t rx_ts[NUM_PORTS];
  logic pre_rx_ts_valid[NUM_PORTS];
  ts_capture_t pre_rx_ts[NUM_PORTS];
  logic rxts_valid[NUM_PORTS];
  ts_entry_t rxts[NUM_PORTS];
  logic [ResStampW-1:0] rxts_res[NUM_PORTS];
  ts_entry_t adm_rxts;
  logic [ResStampW-1:0] adm_rxts_res;

  // Egress to queues, cells, buffer and time base
  logic head_valid[NUM_PORTS][NumTc];
  descriptor_t head_desc[NUM_PORTS][NumTc];
  logic deq_valid[NUM_PORTS];
  logic [TcW-1:0] deq_tc[NUM_PORTS];
  logic [QueueCntW-1:0] queue_level[NUM_PORTS][NumTc];
  logic [QueueCntW-1:0] queue_held[NUM_PORTS][NumTc];

  logic fi_req[NUM_PORTS];
  logic [CellW-1:0] fi_head[NUM_PORTS];
  logic fi_ack[NUM_PORTS];
  logic fi_valid[NUM_PORTS];
  frame_info_t fi_data[NUM_PORTS];
  logic lk_cell_req[NUM_PORTS];
  logic [CellW-1:0] lk_cell[NUM_PORTS];
  logic lk_cell_ack[NUM_PORTS];
  logic lk_cell_valid[NUM_PORTS];
  logic [CellW-1:0] lk_next[NUM_PORTS];
  logic rel_valid[NUM_PORTS];
  logic rel_ready[NUM_PORTS];
  logic [CellW-1:0] rel_head[NUM_PORTS];

  logic br_req[NUM_PORTS];
  logic [BUF_ADDR_W-1:0] br_addr[NUM_PORTS];
  logic br_ack[NUM_PORTS];
  logic br_valid[NUM_PORTS];
  logic [BUF_W-1:0] br_data[NUM_PORTS];
  logic br_bad[NUM_PORTS];

  logic tx_info_valid[NUM_PORTS];
  tx_ptp_info_t tx_info[NUM_PORTS];
  logic pre_tx_info_valid[NUM_PORTS];
  tx_ptp_info_t pre_tx_info[NUM_PORTS];

  // MM_CLASS_PREEMPT of the register block
  logic [NumTc-1:0] class_preempt[NUM_PORTS];

  logic evt_tx_frame[NUM_PORTS];
  logic evt_tx_link_down[NUM_PORTS];
  logic evt_tx_uncorrectable[NUM_PORTS];
  logic evt_tx_flush[NUM_PORTS];

  logic gate_open[NUM_PORTS][NumTc];
  logic [TimeNsW-1:0] close_ns[NUM_PORTS][NumTc];
  logic [TimeNsW-1:0] hold_ns[NUM_PORTS];

  // Admission to queues, FRER and cells
  logic resv_valid;
  logic [TcW-1:0] resv_tc;
  logic [MaxPorts-1:0] resv_mask;
  logic [MaxPorts-1:0] resv_grant;
  logic resv_ret_valid;
  logic [TcW-1:0] resv_ret_tc;
  logic [MaxPorts-1:0] resv_ret_mask;
  logic frer_req_valid;
  logic frer_req_ready;
  frer_req_t frer_req;
  logic frer_rsp_valid;
  frer_rsp_t frer_rsp;
  logic admit_valid;
  logic admit_ready;
  logic [CellW-1:0] admit_head;
  frame_info_t admit_info;
  logic [3:0] admit_refcnt;
  logic free_valid;
  logic free_ready;
  logic [CellW-1:0] free_head;
  logic [CellW-1:0] free_tail;
  logic [CellCntW-1:0] free_ncells;
  logic [PortW-1:0] free_port;
  logic enq_valid;
  logic enq_ready;
  logic [PortW-1:0] enq_port;
  logic [TcW-1:0] enq_tc;
  descriptor_t enq_desc;
  logic adm_evt_valid;
  admit_event_t adm_evt;
  logic [TcW-1:0] adm_evt_tc;
  logic [MaxPorts-1:0] adm_evt_refused;

  // Tables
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

  // Protection events and injection
  logic [NumRams-1:0] evt_ecc_single;
  logic [NumRams-1:0] evt_ecc_double;
  logic [NumRams-1:0] inj_ecc_req;
  logic inj_ecc_double;

  /* verilator lint_off UNUSEDSIGNAL */
  // Every protected RAM flips its own fixed check bits, so bit and lane selects are not used
  logic [2:0] inj_ecc_bit;
  logic [1:0] inj_ecc_lane;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [NumRams-1:0] inj_ecc_done;
  logic [1:0] evt_tmr_clock;
  logic tmr_inj_clock_valid;
  logic tmr_inj_clock;
  logic tmr_inj_gate_valid[NUM_PORTS];
  logic tmr_inj_gcl_req;
  logic tmr_inj_gcl_done;
  logic [1:0] tmr_inj_copy;
  logic [6:0] tmr_inj_bit;

  // Port units
  for (genvar p = 0; p < NUM_PORTS; p++) begin : gen_port
    mts_core_port #(
        .PORT         (p),
        .BYTE_TIME_Q16(ByteTimeQ16),
        .BUF_LANES    (BUF_LANES),
        .CELL_WORDS   (CELL_WORDS)
    ) u_port (
        .clk                 (clk),
        .rst_n               (rst_n),
        .rx_valid            (rx_valid[p]),
        .rx_ready            (rx_ready[p]),
        .rx_word             (rx_word[p]),
        .pre_rx_valid        (pre_rx_valid[p]),
        .pre_rx_ready        (pre_rx_ready[p]),
        .pre_rx_word         (pre_rx_word[p]),
        .rx_link_up          (rx_link_up[p]),
        .rx_ts_valid         (rx_ts_valid[p]),
        .rx_ts               (rx_ts[p]),
        .pre_rx_ts_valid     (pre_rx_ts_valid[p]),
        .pre_rx_ts           (pre_rx_ts[p]),
        .cfg_port_enable     (cfg_port_enable[p]),
        .cfg_default_tc      (cfg_default_tc[p]),
        .cfg_default_vid     (cfg_default_vid[p]),
        .cfg_pcp_map         (cfg_pcp_map[p]),
        .cfg_guard_ns        (cfg_guard_ns[p]),
        .cfg_increment       (cfg_increment),
        .cfg_path_latency_ns (PathLatencyNs),
        .lk_req_valid        (lk_req_valid[p]),
        .lk_req_ready        (lk_req_ready[p]),
        .lk_req              (lk_req[p]),
        .lk_rsp_valid        (lk_rsp_valid),
        .lk_rsp              (lk_rsp),
        .alloc_req           (alloc_req[p]),
        .alloc_first         (alloc_first[p]),
        .alloc_stream        (alloc_stream[p]),
        .alloc_ack           (alloc_ack[p]),
        .alloc_ok            (alloc_ok[p]),
        .alloc_deny_quota    (alloc_deny_quota[p]),
        .alloc_cell          (alloc_cell[p]),
        .bw_req              (bw_req[p]),
        .bw_addr             (bw_addr[p]),
        .bw_data             (bw_data[p]),
        .bw_ack              (bw_ack[p]),
        .br_req              (br_req[p]),
        .br_addr             (br_addr[p]),
        .br_ack              (br_ack[p]),
        .br_valid            (br_valid[p]),
        .br_data             (br_data[p]),
        .br_bad              (br_bad[p]),
        .rec_valid           (rec_valid[p]),
        .rec_ready           (rec_ready[p]),
        .rec                 (rec[p]),
        .head_valid          (head_valid[p]),
        .head_desc           (head_desc[p]),
        .deq_valid           (deq_valid[p]),
        .deq_tc              (deq_tc[p]),
        .fi_req              (fi_req[p]),
        .fi_head             (fi_head[p]),
        .fi_ack              (fi_ack[p]),
        .fi_valid            (fi_valid[p]),
        .fi_data             (fi_data[p]),
        .lk_cell_req         (lk_cell_req[p]),
        .lk_cell             (lk_cell[p]),
        .lk_cell_ack         (lk_cell_ack[p]),
        .lk_cell_valid       (lk_cell_valid[p]),
        .lk_next             (lk_next[p]),
        .rel_valid           (rel_valid[p]),
        .rel_ready           (rel_ready[p]),
        .rel_head            (rel_head[p]),
        .tx_valid            (tx_valid[p]),
        .tx_ready            (tx_ready[p]),
        .tx_word             (tx_word[p]),
        .pre_tx_valid        (pre_tx_valid[p]),
        .pre_tx_ready        (pre_tx_ready[p]),
        .pre_tx_word         (pre_tx_word[p]),
        .tx_link_up          (tx_link_up[p]),
        .tx_frame_end        (tx_frame_end[p]),
        .class_preempt       (class_preempt[p]),
        .preempt_hold        (gate_hold[p]),
        .next_hold_ns        (hold_ns[p]),
        .mm_cfg              (mm_cfg[p]),
        .mm_status           (mm_status[p]),
        .gate_open           (gate_open[p]),
        .close_ns            (close_ns[p]),
        .now_ns              (now_ns),
        .tx_info_valid       (tx_info_valid[p]),
        .tx_info             (tx_info[p]),
        .pre_tx_info_valid   (pre_tx_info_valid[p]),
        .pre_tx_info         (pre_tx_info[p]),
        .evt_tx_frame        (evt_tx_frame[p]),
        .evt_tx_link_down    (evt_tx_link_down[p]),
        .evt_tx_flush        (evt_tx_flush[p]),
        .evt_tx_uncorrectable(evt_tx_uncorrectable[p]),
        .core_ready          (core_ready),
        .flush_active        (flush_active),
        .ingress_idle        (ingress_idle[p]),
        .egress_idle         (egress_idle[p])
    );
  end

  // Time base and timestamps
  logic ts_pop;
  logic ts_sel_tx;
  logic [PortW-1:0] ts_sel_port;
  ts_entry_t ts_head;
  logic [ResStampW-1:0] ts_head_res;
  logic [2:0] ts_count;
  logic ts_overflow_rx[NUM_PORTS];
  logic ts_overflow_tx[NUM_PORTS];
  logic evt_ts_push;

  mts_ptp_clock #(
      .NUM_PORTS(NUM_PORTS)
  ) u_ptp_clock (
      .clk               (clk),
      .rst_n             (rst_n),
      .cfg_increment     (cfg_increment),
      .set_valid         (set_valid),
      .set_ns            (set_ns),
      .set_frac          (set_frac),
      .add_valid         (add_valid),
      .add_ns            (add_ns),
      .add_frac          (add_frac),
      .now_ns            (now_ns),
      .now_frac          (now_frac),
      .res_ns            (res_ns),
      .res_frac          (res_frac),
      .time_step         (time_step),
      .rx_event          (rx_event),
      .rx_event_lane4    (rx_event_lane4),
      .cfg_rx_latency    (cfg_rx_latency),
      .rx_ts_valid       (rx_ts_valid),
      .rx_ts             (rx_ts),
      .pre_rx_event      (pre_rx_event),
      .pre_rx_event_lane4(pre_rx_event_lane4),
      .pre_rx_ts_valid   (pre_rx_ts_valid),
      .pre_rx_ts         (pre_rx_ts),
      .tx_link_up        (tx_link_up),
      .tx_event          (tx_event),
      .cfg_tx_latency    (cfg_tx_latency),
      .tx_ret_valid      (tx_ret_valid),
      .tx_ret_stamp      (tx_ret_stamp),
      .tx_info_valid     (tx_info_valid),
      .tx_info           (tx_info),
      .pre_tx_event      (pre_tx_event),
      .pre_tx_ret_valid  (pre_tx_ret_valid),
      .pre_tx_ret_stamp  (pre_tx_ret_stamp),
      .pre_tx_info_valid (pre_tx_info_valid),
      .pre_tx_info       (pre_tx_info),
      .rxts_valid        (rxts_valid),
      .rxts              (rxts),
      .rxts_res          (rxts_res),
      .ts_pop            (ts_pop),
      .ts_sel_tx         (ts_sel_tx),
      .ts_sel_port       (ts_sel_port),
      .ts_head           (ts_head),
      .ts_head_res       (ts_head_res),
      .ts_count          (ts_count),
      .ts_overflow_rx    (ts_overflow_rx),
      .ts_overflow_tx    (ts_overflow_tx),
      .evt_ts_push       (evt_ts_push),
      .inj_valid         (tmr_inj_clock_valid),
      .inj_clock         (tmr_inj_clock),
      .inj_copy          (tmr_inj_copy),
      .inj_bit           (tmr_inj_bit),
      .evt_tmr_correct   (evt_tmr_clock)
  );

  // Lookup
  mts_lookup #(
      .NUM_PORTS(NUM_PORTS)
  ) u_lookup (
      .clk             (clk),
      .rst_n           (rst_n),
      .req_valid       (lk_req_valid),
      .req_ready       (lk_req_ready),
      .req             (lk_req),
      .rsp_valid       (lk_rsp_valid),
      .rsp             (lk_rsp),
      .cfg_port_enable (cfg_port_enable),
      .cfg_default_mask(cfg_default_mask),
      .cfg_scrub_enable(cfg_scrub_enable),
      .cmd_valid       (fdb_cmd_valid),
      .cmd_ready       (fdb_cmd_ready),
      .cmd             (fdb_cmd),
      .rsp_done        (fdb_rsp_done),
      .cmd_rsp         (fdb_rsp),
      .evt_ecc_single  (evt_ecc_single[RamFdb]),
      .evt_ecc_double  (evt_ecc_double[RamFdb]),
      .inj_req         (inj_ecc_req[RamFdb]),
      .inj_double      (inj_ecc_double),
      .inj_done        (inj_ecc_done[RamFdb]),
      .init_done       (init_done_lookup)
  );

  // Admission
  mts_admission #(
      .NUM_PORTS(NUM_PORTS)
  ) u_admission (
      .clk           (clk),
      .rst_n         (rst_n),
      .rec_valid     (rec_valid),
      .rec_ready     (rec_ready),
      .rec           (rec),
      .resv_valid    (resv_valid),
      .resv_tc       (resv_tc),
      .resv_mask     (resv_mask),
      .resv_grant    (resv_grant),
      .resv_ret_valid(resv_ret_valid),
      .resv_ret_tc   (resv_ret_tc),
      .resv_ret_mask (resv_ret_mask),
      .frer_req_valid(frer_req_valid),
      .frer_req_ready(frer_req_ready),
      .frer_req      (frer_req),
      .frer_rsp_valid(frer_rsp_valid),
      .frer_rsp      (frer_rsp),
      .admit_valid   (admit_valid),
      .admit_ready   (admit_ready),
      .admit_head    (admit_head),
      .admit_info    (admit_info),
      .admit_refcnt  (admit_refcnt),
      .free_valid    (free_valid),
      .free_ready    (free_ready),
      .free_head     (free_head),
      .free_tail     (free_tail),
      .free_ncells   (free_ncells),
      .free_port     (free_port),
      .enq_valid     (enq_valid),
      .enq_ready     (enq_ready),
      .enq_port      (enq_port),
      .enq_tc        (enq_tc),
      .enq_desc      (enq_desc),
      .evt_valid     (adm_evt_valid),
      .evt           (adm_evt),
      .evt_tc        (adm_evt_tc),
      .evt_refused   (adm_evt_refused),
      .rxts_valid    (rxts_valid),
      .rxts          (adm_rxts),
      .rxts_res      (adm_rxts_res),
      .core_ready    (core_ready),
      .flush_active  (flush_active),
      .idle          (admission_idle)
  );

  // Receive timestamps of admitted frames, offered to every port's FIFO
  always_comb begin
    for (int port = 0; port < int'(NUM_PORTS); port++) begin
      rxts[port] = adm_rxts;
      rxts_res[port] = adm_rxts_res;
    end
  end

  // Stream table
  mts_frer u_frer (
      .clk             (clk),
      .rst_n           (rst_n),
      .req_valid       (frer_req_valid),
      .req_ready       (frer_req_ready),
      .req             (frer_req),
      .rsp_valid       (frer_rsp_valid),
      .rsp             (frer_rsp),
      .now_ns          (res_ns),
      .cfg_scrub_enable(cfg_scrub_enable),
      .cmd_valid       (stream_cmd_valid),
      .cmd_ready       (stream_cmd_ready),
      .cmd             (stream_cmd),
      .cmd_rsp_valid   (stream_rsp_valid),
      .cmd_rsp         (stream_rsp),
      .evt_ecc_single  (evt_ecc_single[RamStream]),
      .evt_ecc_double  (evt_ecc_double[RamStream]),
      .inj_req         (inj_ecc_req[RamStream]),
      .inj_double      (inj_ecc_double),
      .inj_done        (inj_ecc_done[RamStream]),
      .init_done       (init_done_frer)
  );

  // Packet buffer
  mts_buffer #(
      .NUM_PORTS (NUM_PORTS),
      .BUF_LANES (BUF_LANES),
      .BUF_DEPTH (BUF_DEPTH),
      .CELL_WORDS(CELL_WORDS)
  ) u_buffer (
      .clk           (clk),
      .rst_n         (rst_n),
      .bw_req        (bw_req),
      .bw_addr       (bw_addr),
      .bw_data       (bw_data),
      .bw_ack        (bw_ack),
      .br_req        (br_req),
      .br_addr       (br_addr),
      .br_ack        (br_ack),
      .br_valid      (br_valid),
      .br_data       (br_data),
      .br_bad        (br_bad),
      .evt_ecc_single(evt_ecc_single[RamBuffer]),
      .evt_ecc_double(evt_ecc_double[RamBuffer]),
      .inj_req       (inj_ecc_req[RamBuffer]),
      .inj_double    (inj_ecc_double),
      .inj_done      (inj_ecc_done[RamBuffer])
  );

  // Cells, frame info and reference counts
  logic [2:0] cell_ecc_single;
  logic [2:0] cell_ecc_double;
  logic [2:0] cell_inj_done;

  mts_cell_mgr #(
      .NUM_PORTS (NUM_PORTS),
      .BUF_LANES (BUF_LANES),
      .CELL_WORDS(CELL_WORDS)
  ) u_cell_mgr (
      .clk(clk),
      .rst_n(rst_n),
      .alloc_req(alloc_req),
      .alloc_first(alloc_first),
      .alloc_stream(alloc_stream),
      .alloc_ack(alloc_ack),
      .alloc_ok(alloc_ok),
      .alloc_deny_quota(alloc_deny_quota),
      .alloc_cell(alloc_cell),
      .admit_valid(admit_valid),
      .admit_ready(admit_ready),
      .admit_head(admit_head),
      .admit_info(admit_info),
      .admit_refcnt(admit_refcnt),
      .free_valid(free_valid),
      .free_ready(free_ready),
      .free_head(free_head),
      .free_tail(free_tail),
      .free_ncells(free_ncells),
      .free_port(free_port),
      .fi_req(fi_req),
      .fi_head(fi_head),
      .fi_ack(fi_ack),
      .fi_valid(fi_valid),
      .fi_data(fi_data),
      .lk_req(lk_cell_req),
      .lk_cell(lk_cell),
      .lk_ack(lk_cell_ack),
      .lk_valid(lk_cell_valid),
      .lk_next(lk_next),
      .rel_valid(rel_valid),
      .rel_ready(rel_ready),
      .rel_head(rel_head),
      .cfg_quota(cfg_quota),
      .cells_used(cells_used),
      .free_cells(free_cells),
      .flush_req_ext(flush_req_queues || flush_cmd),
      .ingress_idle(ingress_idle),
      .egress_idle(egress_idle),
      .admission_idle(admission_idle),
      .flush_active(flush_active),
      .flush_clear(flush_clear),
      .evt_flush(flush_started),
      .evt_frames_lost(evt_frames_lost),
      .evt_ecc_single(cell_ecc_single),
      .evt_ecc_double(cell_ecc_double),
      .inj_req({inj_ecc_req[RamRefcount], inj_ecc_req[RamFrameInfo], inj_ecc_req[RamLink]}),
      .inj_double({3{inj_ecc_double}}),
      .inj_done(cell_inj_done),
      .init_done(init_done_cells)
  );

  // Flush end: FLUSH_COUNT counts and FLUSH_DONE rises only once FLUSH_BUSY has cleared
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) flush_active_q <= 1'b0;
    else flush_active_q <= flush_active;
  end

  assign evt_flush = flush_active_q && !flush_active;

  assign evt_ecc_single[RamLink] = cell_ecc_single[0];
  assign evt_ecc_single[RamFrameInfo] = cell_ecc_single[1];
  assign evt_ecc_single[RamRefcount] = cell_ecc_single[2];
  assign evt_ecc_double[RamLink] = cell_ecc_double[0];
  assign evt_ecc_double[RamFrameInfo] = cell_ecc_double[1];
  assign evt_ecc_double[RamRefcount] = cell_ecc_double[2];
  assign inj_ecc_done[RamLink] = cell_inj_done[0];
  assign inj_ecc_done[RamFrameInfo] = cell_inj_done[1];
  assign inj_ecc_done[RamRefcount] = cell_inj_done[2];

  // Queues
  mts_queue_mgr #(
      .NUM_PORTS  (NUM_PORTS),
      .QUEUE_DEPTH(QUEUE_DEPTH)
  ) u_queue_mgr (
      .clk            (clk),
      .rst_n          (rst_n),
      .resv_valid     (resv_valid),
      .resv_tc        (resv_tc),
      .resv_mask      (resv_mask),
      .resv_grant     (resv_grant),
      .resv_ret_valid (resv_ret_valid),
      .resv_ret_tc    (resv_ret_tc),
      .resv_ret_mask  (resv_ret_mask),
      .enq_valid      (enq_valid),
      .enq_ready      (enq_ready),
      .enq_port       (enq_port),
      .enq_tc         (enq_tc),
      .enq_desc       (enq_desc),
      .head_valid     (head_valid),
      .head_desc      (head_desc),
      .deq_valid      (deq_valid),
      .deq_tc         (deq_tc),
      .cfg_queue_limit(cfg_queue_limit),
      .queue_level    (queue_level),
      .queue_held     (queue_held),
      .flush_active   (flush_active),
      .flush_clear    (flush_clear),
      .flush_req      (flush_req_queues),
      .init_done      (init_done_queues),
      .evt_ecc_single (evt_ecc_single[RamDescriptor]),
      .evt_ecc_double (evt_ecc_double[RamDescriptor]),
      .inj_req        (inj_ecc_req[RamDescriptor]),
      .inj_double     (inj_ecc_double),
      .inj_done       (inj_ecc_done[RamDescriptor])
  );

  // Scheduled traffic
  logic gcl_cmd_valid;
  logic gcl_cmd_ready;
  mts_gcl_pkg::gcl_cmd_t gcl_cmd;
  logic gcl_rsp_valid;
  mts_gcl_pkg::gcl_rsp_t gcl_rsp;
  logic cfg_gate_enable[NUM_PORTS];
  logic [TimeNsW-1:0] cfg_admin_base[NUM_PORTS];
  logic [31:0] cfg_admin_cycle[NUM_PORTS];
  logic [31:0] cfg_admin_extension[NUM_PORTS];
  logic [GclIdxW:0] cfg_admin_length[NUM_PORTS];
  logic gcl_change_valid[NUM_PORTS];
  logic gcl_change_ready[NUM_PORTS];
  mts_gcl_pkg::gcl_change_rsp_t gcl_change_rsp[NUM_PORTS];
  logic gcl_cancel[NUM_PORTS];
  gcl_status_t gcl_status[NUM_PORTS];
  logic evt_gcl_swap[NUM_PORTS];
  logic evt_tmr_gcl;
  logic evt_tmr_gate[NUM_PORTS];

  mts_gate_sched #(
      .NUM_PORTS(NUM_PORTS)
  ) u_gates (
      .clk                (clk),
      .rst_n              (rst_n),
      .now_ns             (now_ns),
      .time_step          (time_step),
      .cfg_scrub_enable   (cfg_scrub_enable),
      .init_done          (init_done_gcl),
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
      .evt_gcl_swap       (evt_gcl_swap),
      .tmr_inj_gate_valid (tmr_inj_gate_valid),
      .tmr_inj_gcl_req    (tmr_inj_gcl_req),
      .tmr_inj_gcl_done   (tmr_inj_gcl_done),
      .tmr_inj_copy       (tmr_inj_copy),
      .tmr_inj_bit        (tmr_inj_bit),
      .evt_tmr_gcl        (evt_tmr_gcl),
      .evt_tmr_gate       (evt_tmr_gate),
      .gate_open          (gate_open),
      .close_ns           (close_ns),
      .gate_state         (gate_state),
      .gate_hold          (gate_hold),
      .hold_ns            (hold_ns)
  );

  // Register block
  mts_csr #(
      .NUM_PORTS  (NUM_PORTS),
      .BUF_LANES  (BUF_LANES),
      .CELL_WORDS (CELL_WORDS),
      .QUEUE_DEPTH(QUEUE_DEPTH)
  ) u_csr (
      .clk                 (clk),
      .rst_n               (rst_n),
      .psel                (psel),
      .penable             (penable),
      .pwrite              (pwrite),
      .paddr               (paddr),
      .pwdata              (pwdata),
      .prdata              (prdata),
      .pready              (pready),
      .pslverr             (pslverr),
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
      .rx_ready            (rx_link_up),
      .tx_ready            (tx_link_up),
      .cells_used          (cells_used),
      .queue_level         (queue_level),
      .queue_held          (queue_held),
      .mm_cfg              (mm_cfg),
      .mm_class_preempt    (class_preempt),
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

endmodule
