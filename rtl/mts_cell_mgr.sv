// Cell manager: free list, release pipeline, frame info and the flush.
// The free list and pool, the release pipeline and the flush sequence are units of their own.
// This level holds the four RAMs, so that an upset can be aimed at each of them, and shares the
// frame info RAM port between the init walk, admits and egress reads.
module mts_cell_mgr
  import mts_pkg::*;
#(
    parameter int unsigned NUM_PORTS  = BusNumPorts,
    parameter int unsigned BUF_LANES  = BusBufLanes,
    parameter int unsigned CELL_WORDS = BusCellWords
) (
    input logic clk,
    /* verilator lint_off SYNCASYNCNET */
    // The assertions' disable iff reads the reset as well, never a flop.
    input logic rst_n,
    /* verilator lint_on SYNCASYNCNET */

    // Allocation per ingress port
    input  logic                   alloc_req       [NUM_PORTS],
    input  logic                   alloc_first     [NUM_PORTS],
    input  mm_stream_e             alloc_stream    [NUM_PORTS],
    output logic                   alloc_ack       [NUM_PORTS],
    output logic                   alloc_ok        [NUM_PORTS],
    output logic                   alloc_deny_quota[NUM_PORTS],
    output logic       [CellW-1:0] alloc_cell      [NUM_PORTS],

    // Admission: frame info and reference count
    input  logic                    admit_valid,
    output logic                    admit_ready,
    input  logic        [CellW-1:0] admit_head,
    input  frame_info_t             admit_info,
    input  logic        [      3:0] admit_refcnt,

    // Chain of a dropped frame
    input  logic                free_valid,
    output logic                free_ready,
    input  logic [   CellW-1:0] free_head,
    input  logic [   CellW-1:0] free_tail,
    input  logic [CellCntW-1:0] free_ncells,
    input  logic [   PortW-1:0] free_port,

    // Egress: frame info reads, link reads, releases
    input  logic                    fi_req   [NUM_PORTS],
    input  logic        [CellW-1:0] fi_head  [NUM_PORTS],
    output logic                    fi_ack   [NUM_PORTS],
    output logic                    fi_valid [NUM_PORTS],
    output frame_info_t             fi_data  [NUM_PORTS],
    input  logic                    lk_req   [NUM_PORTS],
    input  logic        [CellW-1:0] lk_cell  [NUM_PORTS],
    output logic                    lk_ack   [NUM_PORTS],
    output logic                    lk_valid [NUM_PORTS],
    output logic        [CellW-1:0] lk_next  [NUM_PORTS],
    input  logic                    rel_valid[NUM_PORTS],
    output logic                    rel_ready[NUM_PORTS],
    input  logic        [CellW-1:0] rel_head [NUM_PORTS],

    input  logic [CellW:0] cfg_quota [NUM_PORTS],
    output logic [CellW:0] cells_used[NUM_PORTS],
    output logic [CellW:0] free_cells,

    // Flush
    input  logic           flush_req_ext,
    input  logic           ingress_idle   [NUM_PORTS],
    input  logic           egress_idle    [NUM_PORTS],
    input  logic           admission_idle,
    output logic           flush_active,
    output logic           flush_clear,
    output logic           evt_flush,
    output logic [CellW:0] evt_frames_lost,

    // Protection of the link (0), frame info (1) and reference count (2) RAMs
    output logic [2:0] evt_ecc_single,
    output logic [2:0] evt_ecc_double,
    input  logic [2:0] inj_req,
    input  logic [2:0] inj_double,
    output logic [2:0] inj_done,

    output logic init_done
);

  localparam int unsigned PortIdxW = NUM_PORTS > 1 ? $clog2(NUM_PORTS) : 1;
  localparam int unsigned ReadLatency = 4;
  localparam int unsigned RefW = 4;
  localparam int unsigned CountWordW = RefW + CellW + CellCntW + PortW;

  function automatic logic [PortIdxW-1:0] next_port(input logic [NUM_PORTS-1:0] request,
                                                    input logic [PortIdxW-1:0] last);
    logic [PortIdxW-1:0] choice;
    choice = '0;
    for (int port = int'(NUM_PORTS) - 1; port >= 0; port--) begin
      if (request[port]) choice = PortIdxW'(port);
    end
    for (int port = int'(NUM_PORTS) - 1; port >= 0; port--) begin
      if (request[port] && PortIdxW'(port) > last) choice = PortIdxW'(port);
    end
    return choice;
  endfunction

  // Sequencer and flush
  logic seq_active;
  logic [CellW-1:0] seq_addr;
  logic seq_last;
  logic own_idle;
  logic pool_idle;
  logic release_idle;
  logic link_double;
  logic info_double;
  logic count_double;
  logic admit_fire;
  logic admit_write;
  logic frame_zero;
  /* verilator lint_off UNUSEDSIGNAL */
  // Read by the bound cell checks and the ownership proof.
  logic [CellW-1:0] zero_head;
  /* verilator lint_on UNUSEDSIGNAL */

  // An admit taken during a flush is dropped and writes no frame info
  assign admit_fire  = admit_valid && admit_ready;
  assign admit_write = admit_fire && !flush_active;

  mts_cell_flush #(
      .NUM_PORTS(NUM_PORTS)
  ) u_flush (
      .clk            (clk),
      .rst_n          (rst_n),
      .flush_req_ext  (flush_req_ext),
      .link_double    (link_double),
      .info_double    (info_double),
      .count_double   (count_double),
      .ingress_idle   (ingress_idle),
      .egress_idle    (egress_idle),
      .admission_idle (admission_idle),
      .own_idle       (own_idle),
      .admit_fire     (admit_write),
      .frame_zero     (frame_zero),
      .seq_active     (seq_active),
      .seq_addr       (seq_addr),
      .seq_last       (seq_last),
      .init_done      (init_done),
      .flush_active   (flush_active),
      .flush_clear    (flush_clear),
      .evt_flush      (evt_flush),
      .evt_frames_lost(evt_frames_lost)
  );

  // Free list, pool and link RAM port
  logic splice_valid;
  logic splice_ready;
  logic [CellW-1:0] splice_head;
  logic [CellW-1:0] splice_tail;
  logic [CellCntW-1:0] splice_ncells;
  logic [PortW-1:0] splice_port;
  logic link_req;
  logic link_we;
  logic [CellW-1:0] link_addr;
  logic [CellW-1:0] link_wdata;
  logic link_rvalid;
  logic [CellW-1:0] link_rdata;
  logic link_single;
  logic link_double_raw;

  mts_cell_pool #(
      .NUM_PORTS(NUM_PORTS)
  ) u_pool (
      .clk             (clk),
      .rst_n           (rst_n),
      .alloc_req       (alloc_req),
      .alloc_first     (alloc_first),
      .alloc_stream    (alloc_stream),
      .alloc_ack       (alloc_ack),
      .alloc_ok        (alloc_ok),
      .alloc_deny_quota(alloc_deny_quota),
      .alloc_cell      (alloc_cell),
      .cfg_quota       (cfg_quota),
      .cells_used      (cells_used),
      .free_cells      (free_cells),
      .splice_valid    (splice_valid),
      .splice_ready    (splice_ready),
      .splice_head     (splice_head),
      .splice_tail     (splice_tail),
      .splice_ncells   (splice_ncells),
      .splice_port     (splice_port),
      .lk_req          (lk_req),
      .lk_cell         (lk_cell),
      .lk_ack          (lk_ack),
      .lk_valid        (lk_valid),
      .lk_next         (lk_next),
      .seq_active      (seq_active),
      .seq_addr        (seq_addr),
      .seq_last        (seq_last),
      .init_done       (init_done),
      .flush_active    (flush_active),
      .link_req        (link_req),
      .link_we         (link_we),
      .link_addr       (link_addr),
      .link_wdata      (link_wdata),
      .link_rvalid     (link_rvalid),
      .link_rdata      (link_rdata),
      .link_double_raw (link_double_raw),
      .link_double     (link_double),
      .idle            (pool_idle)
  );

  // Release pipeline and count RAM port
  logic count_rd_req;
  logic [CellW-1:0] count_rd_addr;
  logic count_wr_req;
  logic [CellW-1:0] count_wr_addr;
  logic [CountWordW-1:0] count_wdata;
  logic count_wr_inject;
  logic count_rvalid;
  logic [CountWordW-1:0] count_rdata;
  logic count_single_raw;
  logic count_double_raw;
  logic count_single;

  mts_cell_release #(
      .NUM_PORTS (NUM_PORTS),
      .BUF_LANES (BUF_LANES),
      .CELL_WORDS(CELL_WORDS),
      .REF_W     (RefW)
  ) u_release (
      .clk               (clk),
      .rst_n             (rst_n),
      .admit_valid       (admit_valid),
      .admit_ready       (admit_ready),
      .admit_head        (admit_head),
      .admit_length      (admit_info.length),
      .admit_tail        (admit_info.tail),
      .admit_port        (admit_info.port),
      .admit_refcnt      (admit_refcnt),
      .free_valid        (free_valid),
      .free_ready        (free_ready),
      .free_head         (free_head),
      .free_tail         (free_tail),
      .free_ncells       (free_ncells),
      .free_port         (free_port),
      .rel_valid         (rel_valid),
      .rel_ready         (rel_ready),
      .rel_head          (rel_head),
      .seq_active        (seq_active),
      .seq_addr          (seq_addr),
      .flush_active      (flush_active),
      .count_rd_req      (count_rd_req),
      .count_rd_addr     (count_rd_addr),
      .count_wr_req      (count_wr_req),
      .count_wr_addr     (count_wr_addr),
      .count_wdata       (count_wdata),
      .count_wr_inject   (count_wr_inject),
      .count_rvalid      (count_rvalid),
      .count_rdata       (count_rdata),
      .count_single      (count_single_raw),
      .count_double      (count_double_raw),
      .count_error_single(count_single),
      .count_error_double(count_double),
      .splice_valid      (splice_valid),
      .splice_ready      (splice_ready),
      .splice_head       (splice_head),
      .splice_tail       (splice_tail),
      .splice_ncells     (splice_ncells),
      .splice_port       (splice_port),
      .frame_zero        (frame_zero),
      .zero_head         (zero_head),
      .idle              (release_idle)
  );

  // Frame info RAM port: sequencer, admit, egress frame info reads
  logic [NUM_PORTS-1:0] fi_request;
  logic [PortIdxW-1:0] fi_last;
  logic [PortIdxW-1:0] fi_port;
  logic fi_grant;

  always_comb begin
    for (int port = 0; port < int'(NUM_PORTS); port++) fi_request[port] = fi_req[port];
  end

  assign fi_port  = next_port(fi_request, fi_last);
  assign fi_grant = |fi_request && !seq_active && !admit_write;

  always_comb begin
    for (int port = 0; port < int'(NUM_PORTS); port++)
    fi_ack[port] = fi_grant && fi_port == PortIdxW'(port);
  end

  logic info_req;
  logic info_we;
  logic [CellW-1:0] info_addr;
  frame_info_t info_wdata;
  logic info_admit;
  logic [NUM_PORTS-1:0] info_pipe_valid[ReadLatency];

  // An armed error goes into an admit's frame info, which the frame's copies read, and never
  // into a zero word of the init walk or the rebuild
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      info_req   <= 1'b0;
      info_we    <= 1'b0;
      info_admit <= 1'b0;
      fi_last    <= '0;
    end else begin
      info_req   <= seq_active || admit_write || fi_grant;
      info_we    <= seq_active || admit_write;
      info_admit <= admit_write;
      if (fi_grant) fi_last <= fi_port;
    end
  end

  always_ff @(posedge clk) begin
    info_addr  <= seq_active ? seq_addr : admit_write ? admit_head : fi_head[fi_port];
    info_wdata <= seq_active ? '0 : admit_info;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int stage = 0; stage < int'(ReadLatency); stage++) info_pipe_valid[stage] <= '0;
    end else begin
      for (int port = 0; port < int'(NUM_PORTS); port++) info_pipe_valid[0][port] <= fi_ack[port];
      for (int stage = 1; stage < int'(ReadLatency); stage++)
      info_pipe_valid[stage] <= info_pipe_valid[stage-1];
    end
  end

  frame_info_t info_rdata;

  always_comb begin
    for (int port = 0; port < int'(NUM_PORTS); port++) begin
      fi_valid[port] = info_pipe_valid[ReadLatency-1][port];
      fi_data[port]  = info_rdata;
    end
  end

  /* verilator lint_off UNUSEDSIGNAL */
  // Raw words and syndromes serve the register block's diagnostics, not this unit.
  logic [CellW-1:0] link_raw;
  logic [4:0] link_syndrome;
  logic [FrameInfoW-1:0] info_raw;
  logic [15:0] info_syndrome;
  logic info_high_inj_done;
  logic [CountWordW-1:0] count_raw;
  logic [5:0] count_syndrome;
  /* verilator lint_on UNUSEDSIGNAL */

  mts_ecc_ram_sp #(
      .DATA_W(CellW),
      .DEPTH (NumCells)
  ) u_link (
      .clk       (clk),
      .rst_n     (rst_n),
      .req       (link_req),
      .we        (link_we),
      .addr      (link_addr),
      .wdata     (link_wdata),
      .rvalid    (link_rvalid),
      .rdata     (link_rdata),
      .ecc_single(link_single),
      .ecc_double(link_double_raw),
      .raw_data  (link_raw),
      .syndrome  (link_syndrome),
      .inj_req   (inj_req[0]),
      .inj_double(inj_double[0]),
      .inj_done  (inj_done[0])
  );

  // Frame info is wider than one Hsiao word, so it is kept as two protected halves
  localparam int unsigned InfoLowW = FrameInfoW / 2;
  localparam int unsigned InfoHighW = FrameInfoW - InfoLowW;

  logic info_rvalid;
  logic info_single;
  /* verilator lint_off UNUSEDSIGNAL */
  // Both halves are read together, so one valid is enough.
  logic [1:0] info_half_rvalid;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [1:0] info_half_single;
  logic [1:0] info_half_double;

  assign info_rvalid = info_half_rvalid[0];
  assign info_single = |info_half_single;
  assign info_double = |info_half_double;

  mts_ecc_ram_sp #(
      .DATA_W(InfoLowW),
      .DEPTH (NumCells)
  ) u_info_low (
      .clk       (clk),
      .rst_n     (rst_n),
      .req       (info_req),
      .we        (info_we),
      .addr      (info_addr),
      .wdata     (info_wdata[InfoLowW-1:0]),
      .rvalid    (info_half_rvalid[0]),
      .rdata     (info_rdata[InfoLowW-1:0]),
      .ecc_single(info_half_single[0]),
      .ecc_double(info_half_double[0]),
      .raw_data  (info_raw[InfoLowW-1:0]),
      .syndrome  (info_syndrome[7:0]),
      .inj_req   (inj_req[1] && info_admit),
      .inj_double(inj_double[1]),
      .inj_done  (inj_done[1])
  );

  mts_ecc_ram_sp #(
      .DATA_W(InfoHighW),
      .DEPTH (NumCells)
  ) u_info_high (
      .clk       (clk),
      .rst_n     (rst_n),
      .req       (info_req),
      .we        (info_we),
      .addr      (info_addr),
      .wdata     (info_wdata[FrameInfoW-1:InfoLowW]),
      .rvalid    (info_half_rvalid[1]),
      .rdata     (info_rdata[FrameInfoW-1:InfoLowW]),
      .ecc_single(info_half_single[1]),
      .ecc_double(info_half_double[1]),
      .raw_data  (info_raw[FrameInfoW-1:InfoLowW]),
      .syndrome  (info_syndrome[15:8]),
      .inj_req   (1'b0),
      .inj_double(1'b0),
      .inj_done  (info_high_inj_done)
  );

  // Count words need a read and a write in every cycle, so they sit in 1R1W RAMs
  mts_cell_count_ram #(
      .DATA_W(CountWordW),
      .DEPTH (NumCells),
      .BANKS (4)
  ) u_count (
      .clk       (clk),
      .rst_n     (rst_n),
      .rd_req    (count_rd_req),
      .rd_addr   (count_rd_addr),
      .wr_req    (count_wr_req),
      .wr_addr   (count_wr_addr),
      .wdata     (count_wdata),
      .wr_inject (count_wr_inject),
      .rvalid    (count_rvalid),
      .rdata     (count_rdata),
      .ecc_single(count_single_raw),
      .ecc_double(count_double_raw),
      .raw_data  (count_raw),
      .syndrome  (count_syndrome),
      .inj_req   (inj_req[2]),
      .inj_double(inj_double[2]),
      .inj_done  (inj_done[2])
  );

  assign evt_ecc_single = {count_single, info_single, link_single};
  assign evt_ecc_double = {count_double, info_double, link_double_raw};

  always_comb begin
    own_idle = pool_idle && release_idle;
    for (int stage = 0; stage < int'(ReadLatency); stage++)
    own_idle = own_idle && info_pipe_valid[stage] == '0;
  end

`ifndef SYNTHESIS
  // Handshakes
  assert property (@(posedge clk) disable iff (!rst_n)
                   admit_valid && !admit_ready |=> admit_valid && $stable(
      {admit_head, admit_info, admit_refcnt}
  ))
  else $error("admit dropped or changed while stalled");

  assert property (@(posedge clk) disable iff (!rst_n)
                   free_valid && !free_ready |=> free_valid && $stable(
      {free_head, free_tail, free_ncells, free_port}
  ))
  else $error("free dropped or changed while stalled");

  assert property (@(posedge clk) disable iff (!rst_n)
                   admit_fire |-> admit_refcnt != '0 && admit_refcnt < 4'd8)
  else $error("admit with a reference count of %0d", admit_refcnt);

  // Past values are kept at module level, because the simulator used for coverage takes the
  // past of a signal in a generate loop from its first instance.
  logic                   alloc_first_past [NUM_PORTS];
  mm_stream_e             alloc_stream_past[NUM_PORTS];
  logic       [CellW-1:0] fi_head_past     [NUM_PORTS];
  logic       [CellW-1:0] lk_cell_past     [NUM_PORTS];
  logic       [CellW-1:0] rel_head_past    [NUM_PORTS];

  always_ff @(posedge clk) begin
    alloc_first_past <= alloc_first;
    alloc_stream_past <= alloc_stream;
    fi_head_past <= fi_head;
    lk_cell_past <= lk_cell;
    rel_head_past <= rel_head;
  end

  for (genvar port = 0; port < NUM_PORTS; port++) begin : gen_port_check
    assert property (@(posedge clk) disable iff (!rst_n) alloc_req[port] && !alloc_ack[port] |=> alloc_req[port] && alloc_first[port] === alloc_first_past[port] && alloc_stream[port] === alloc_stream_past[port])
    else $error("allocation alloc_req[port] of port %0d dropped before its answer", port);

    assert property (@(posedge clk) disable iff (!rst_n)
                     fi_req[port] && !fi_ack[port] |=> fi_req[port] && fi_head[port] === fi_head_past[port])
    else $error("frame info read of port %0d dropped before its answer", port);

    assert property (@(posedge clk) disable iff (!rst_n)
                     lk_req[port] && !lk_ack[port] |=> lk_req[port] && lk_cell[port] === lk_cell_past[port])
    else $error("link read of port %0d dropped before its answer", port);

    assert property (@(posedge clk) disable iff (!rst_n)
                     rel_valid[port] && !rel_ready[port] |=> rel_valid[port] && rel_head[port] === rel_head_past[port])
    else $error("release of port %0d dropped before it was taken", port);
  end

  assert property (@(posedge clk) disable iff (!rst_n) info_rvalid == (info_pipe_valid[ReadLatency-1] != '0))
  else $error("frame info read returned out of step");
`endif

endmodule
