// Ingress of one port with frame preemption: an express and a preemptible ingress context, each
// with its own receive FIFO, timestamp pairing, parser and write staging, behind one set of
// port requests. Lookups, cell allocation and the write slot go to the express context first,
// and a request once offered keeps the port until it is taken. A context takes the last word of
// a frame only once the other context has taken every end that came before it on the line, as
// the word's count of other ends says, and the records leave in the order of those takes.
module mts_ingress_port
  import mts_pkg::*;
  import mts_mac_pkg::RxFifoWords;
#(
    parameter  int unsigned PORT        = 0,
    parameter  int unsigned BUF_LANES   = BusBufLanes,
    parameter  int unsigned CELL_WORDS  = BusCellWords,
    localparam int unsigned BUF_W       = 64 * BUF_LANES,
    localparam int unsigned CELL_WORD_W = $clog2(CELL_WORDS),
    localparam int unsigned BUF_ADDR_W  = CellW + CELL_WORD_W
) (
    input logic clk,
    /* verilator lint_off SYNCASYNCNET */
    // The assertions' disable iff reads the reset as well, never a flop.
    input logic rst_n,
    /* verilator lint_on SYNCASYNCNET */

    // Receive FIFOs of both streams, under one link state
    input  logic     rx_valid,
    output logic     rx_ready,
    input  rx_word_t rx_word,
    input  logic     pre_rx_valid,
    output logic     pre_rx_ready,
    input  rx_word_t pre_rx_word,
    input  logic     rx_link_up,

    // Start-of-frame timestamps of both streams
    input logic        ts_valid,
    input ts_capture_t ts,
    input logic        pre_ts_valid,
    input ts_capture_t pre_ts,

    // Port configuration
    input logic            cfg_enable,
    input logic [ TcW-1:0] cfg_default_tc,
    input logic [VidW-1:0] cfg_default_vid,
    input logic [ TcW-1:0] cfg_pcp_map    [8],

    // Lookup
    output logic        lk_req_valid,
    input  logic        lk_req_ready,
    output lookup_req_t lk_req,
    input  logic        lk_rsp_valid,
    input  lookup_rsp_t lk_rsp,

    // Cells
    output logic                   alloc_req,
    output logic                   alloc_first,
    output mm_stream_e             alloc_stream,
    input  logic                   alloc_ack,
    input  logic                   alloc_ok,
    input  logic                   alloc_deny_quota,
    input  logic       [CellW-1:0] alloc_cell,

    // Buffer write slot
    output logic                  bw_req,
    output logic [BUF_ADDR_W-1:0] bw_addr,
    output logic [     BUF_W-1:0] bw_data,
    input  logic                  bw_ack,

    // End of frame
    output logic       rec_valid,
    input  logic       rec_ready,
    output frame_rec_t rec,

    input  logic core_ready,
    input  logic flush_active,
    output logic idle
);

  localparam int unsigned Streams = NumStreamsPerPort;
  // Lookups in flight for the port: at most three per context
  localparam int unsigned TagDepth = 8;
  localparam int unsigned TagW = $clog2(TagDepth);

  // Per-context signals, indexed by mm_stream_e
  logic                         ctx_rx_valid    [Streams];
  logic                         ctx_rx_ready    [Streams];
  rx_word_t                     ctx_rx_word     [Streams];
  logic                         ctx_ts_valid    [Streams];
  ts_capture_t                  ctx_ts          [Streams];
  logic                         ctx_lk_req_valid[Streams];
  logic                         ctx_lk_req_ready[Streams];
  lookup_req_t                  ctx_lk_req      [Streams];
  logic                         ctx_lk_rsp_valid[Streams];
  logic                         ctx_alloc_req   [Streams];
  logic                         ctx_alloc_first [Streams];
  logic                         ctx_alloc_ack   [Streams];
  logic                         ctx_bw_req      [Streams];
  logic        [BUF_ADDR_W-1:0] ctx_bw_addr     [Streams];
  logic        [     BUF_W-1:0] ctx_bw_data     [Streams];
  logic                         ctx_bw_ack      [Streams];
  logic                         ctx_rec_valid   [Streams];
  logic                         ctx_rec_ready   [Streams];
  frame_rec_t                   ctx_rec         [Streams];
  logic                         ctx_frame_end   [Streams];
  logic                         ctx_idle        [Streams];

  // Frame ends in line order
  //
  // Each last word carries the ends of the other stream that came before it on the line. It
  // waits in its FIFO until the other context has taken that many last words, so no end is taken
  // ahead of an earlier one, however long a record holds up either context. The count is compared
  // a cycle ahead into end_allowed, which keeps the compare off the take path. A last word is
  // therefore taken a cycle after it reaches the head of its FIFO at the earliest.
  if (2 ** OtherEndsW <= RxFifoWords + 1) begin : gen_other_ends_check
    $error("other_ends must count past the ends that a receive FIFO and the MAC merge hold");
  end

  logic                      raw_valid  [Streams];
  rx_word_t                  raw_word   [Streams];
  logic     [OtherEndsW-1:0] ends_taken [Streams];
  logic                      end_allowed[Streams];
  logic                      last_taken [Streams];

  assign raw_valid[StreamExpress] = rx_valid;
  assign raw_word[StreamExpress] = rx_word;
  assign raw_valid[StreamPreemptible] = pre_rx_valid;
  assign raw_word[StreamPreemptible] = pre_rx_word;
  assign rx_ready = ctx_rx_ready[StreamExpress] && (!rx_word.last || end_allowed[StreamExpress]);
  assign pre_rx_ready = ctx_rx_ready[StreamPreemptible] &&
      (!pre_rx_word.last || end_allowed[StreamPreemptible]);

  for (genvar stream = 0; stream < Streams; stream++) begin : gen_ends
    localparam mm_stream_e Other = stream == StreamExpress ? StreamPreemptible : StreamExpress;

    assign ctx_rx_valid[stream] = raw_valid[stream] &&
        (!raw_word[stream].last || end_allowed[stream]);
    assign ctx_rx_word[stream] = raw_word[stream];
    assign last_taken[stream] = ctx_rx_valid[stream] && ctx_rx_ready[stream] &&
        raw_word[stream].last;

    // The FIFO and the MAC merge restart their counts with the link, and so do we. A last word
    // that stays at the head keeps its match while the other stream takes no end.
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        ends_taken[stream]  <= '0;
        end_allowed[stream] <= 1'b0;
      end else if (!rx_link_up) begin
        ends_taken[stream]  <= '0;
        end_allowed[stream] <= 1'b0;
      end else begin
        if (last_taken[stream]) ends_taken[stream] <= ends_taken[stream] + 1'b1;
        end_allowed[stream] <= raw_valid[stream] && raw_word[stream].last &&
            raw_word[stream].other_ends == ends_taken[Other] && !last_taken[stream] &&
            !last_taken[Other];
      end
    end
  end

  assign ctx_ts_valid[StreamExpress] = ts_valid;
  assign ctx_ts[StreamExpress] = ts;
  assign ctx_ts_valid[StreamPreemptible] = pre_ts_valid;
  assign ctx_ts[StreamPreemptible] = pre_ts;

  // Ingress contexts
  for (genvar stream = 0; stream < Streams; stream++) begin : gen_context
    mts_ingress #(
        .PORT      (PORT),
        .BUF_LANES (BUF_LANES),
        .CELL_WORDS(CELL_WORDS)
    ) u_ingress (
        .clk             (clk),
        .rst_n           (rst_n),
        .rx_valid        (ctx_rx_valid[stream]),
        .rx_ready        (ctx_rx_ready[stream]),
        .rx_word         (ctx_rx_word[stream]),
        .rx_link_up      (rx_link_up),
        .ts_valid        (ctx_ts_valid[stream]),
        .ts              (ctx_ts[stream]),
        .cfg_enable      (cfg_enable),
        .cfg_default_tc  (cfg_default_tc),
        .cfg_default_vid (cfg_default_vid),
        .cfg_pcp_map     (cfg_pcp_map),
        .lk_req_valid    (ctx_lk_req_valid[stream]),
        .lk_req_ready    (ctx_lk_req_ready[stream]),
        .lk_req          (ctx_lk_req[stream]),
        .lk_rsp_valid    (ctx_lk_rsp_valid[stream]),
        .lk_rsp          (lk_rsp),
        .alloc_req       (ctx_alloc_req[stream]),
        .alloc_first     (ctx_alloc_first[stream]),
        .alloc_ack       (ctx_alloc_ack[stream]),
        .alloc_ok        (alloc_ok),
        .alloc_deny_quota(alloc_deny_quota),
        .alloc_cell      (alloc_cell),
        .bw_req          (ctx_bw_req[stream]),
        .bw_addr         (ctx_bw_addr[stream]),
        .bw_data         (ctx_bw_data[stream]),
        .bw_ack          (ctx_bw_ack[stream]),
        .rec_valid       (ctx_rec_valid[stream]),
        .rec_ready       (ctx_rec_ready[stream]),
        .rec             (ctx_rec[stream]),
        .frame_end       (ctx_frame_end[stream]),
        .core_ready      (core_ready),
        .flush_active    (flush_active),
        .idle            (ctx_idle[stream])
    );
  end

  // Lookup requests. The lookup answers a port's requests in order, so a queue of the asking
  // streams steers each answer back to its context.
  mm_stream_e          lk_owner;
  logic                lk_locked;
  mm_stream_e          lk_pick;
  mm_stream_e          tag_queue [TagDepth];
  logic       [TagW:0] tag_wr;
  logic       [TagW:0] tag_rd;
  logic       [TagW:0] tag_count;
  logic                tag_push;
  logic                tag_pop;
  mm_stream_e          tag_head;

  assign lk_pick = lk_locked ? lk_owner :
      ctx_lk_req_valid[StreamExpress] ? StreamExpress : StreamPreemptible;
  assign lk_req_valid = ctx_lk_req_valid[lk_pick];
  assign lk_req = ctx_lk_req[lk_pick];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lk_locked <= 1'b0;
      lk_owner  <= StreamExpress;
    end else begin
      lk_locked <= lk_req_valid && !lk_req_ready;
      lk_owner  <= lk_pick;
    end
  end

  assign tag_count = tag_wr - tag_rd;
  assign tag_push  = lk_req_valid && lk_req_ready;
  assign tag_pop   = lk_rsp_valid && lk_rsp.port == PortW'(PORT);
  assign tag_head  = tag_queue[tag_rd[TagW-1:0]];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tag_wr <= '0;
      tag_rd <= '0;
    end else begin
      if (tag_push) tag_wr <= tag_wr + 1'b1;
      if (tag_pop) tag_rd <= tag_rd + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (tag_push) tag_queue[tag_wr[TagW-1:0]] <= lk_pick;
  end

  // Cell requests
  mm_stream_e alloc_owner;
  logic       alloc_locked;
  mm_stream_e alloc_pick;

  assign alloc_pick = alloc_locked ? alloc_owner :
      ctx_alloc_req[StreamExpress] ? StreamExpress : StreamPreemptible;
  assign alloc_req = ctx_alloc_req[alloc_pick];
  assign alloc_first = ctx_alloc_first[alloc_pick];
  assign alloc_stream = alloc_pick;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      alloc_locked <= 1'b0;
      alloc_owner  <= StreamExpress;
    end else begin
      alloc_locked <= alloc_req && !alloc_ack;
      alloc_owner  <= alloc_pick;
    end
  end

  // Write slot
  mm_stream_e bw_owner;
  logic       bw_locked;
  mm_stream_e bw_pick;

  assign bw_pick = bw_locked ? bw_owner :
      ctx_bw_req[StreamExpress] ? StreamExpress : StreamPreemptible;
  assign bw_req = ctx_bw_req[bw_pick];
  assign bw_addr = ctx_bw_addr[bw_pick];
  assign bw_data = ctx_bw_data[bw_pick];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bw_locked <= 1'b0;
      bw_owner  <= StreamExpress;
    end else begin
      bw_locked <= bw_req && !bw_ack;
      bw_owner  <= bw_pick;
    end
  end

  // Steering of the answers
  localparam int unsigned OrderDepth = 4;
  localparam int unsigned OrderPtrW = $clog2(OrderDepth) + 1;

  mm_stream_e                 order_queue  [OrderDepth];
  logic       [OrderPtrW-1:0] order_wr;
  logic       [OrderPtrW-2:0] order_next;
  logic       [OrderPtrW-1:0] order_rd;
  logic       [OrderPtrW-1:0] order_count;
  logic       [          1:0] order_pushes;
  logic                       order_pop;
  mm_stream_e                 rec_pick;

  for (genvar stream = 0; stream < Streams; stream++) begin : gen_steer
    assign ctx_lk_req_ready[stream] = lk_req_ready && lk_pick == mm_stream_e'(stream);
    assign ctx_lk_rsp_valid[stream] = tag_pop && tag_head == mm_stream_e'(stream);
    assign ctx_alloc_ack[stream] = alloc_ack && alloc_pick == mm_stream_e'(stream);
    assign ctx_bw_ack[stream] = bw_ack && bw_pick == mm_stream_e'(stream);
    assign ctx_rec_ready[stream] = rec_ready && rec_pick == mm_stream_e'(stream);
  end

  // End-of-frame order, in which the contexts take their ends. Each context holds at most two
  // ended frames, one waiting with its record and one in its output stage, so four places are
  // enough.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      order_wr <= '0;
      order_rd <= '0;
    end else begin
      order_wr <= order_wr + OrderPtrW'(order_pushes);
      if (order_pop) order_rd <= order_rd + 1'b1;
    end
  end

  assign order_pushes = 2'(ctx_frame_end[StreamExpress]) + 2'(ctx_frame_end[StreamPreemptible]);
  assign order_count = order_wr - order_rd;
  assign order_next = order_wr[OrderPtrW-2:0] + 1'b1;
  assign order_pop = rec_valid && rec_ready;
  assign rec_pick = order_queue[order_rd[OrderPtrW-2:0]];

  always_ff @(posedge clk) begin
    if (ctx_frame_end[StreamExpress]) begin
      order_queue[order_wr[OrderPtrW-2:0]] <= StreamExpress;
      if (ctx_frame_end[StreamPreemptible]) order_queue[order_next] <= StreamPreemptible;
    end else if (ctx_frame_end[StreamPreemptible]) begin
      order_queue[order_wr[OrderPtrW-2:0]] <= StreamPreemptible;
    end
  end

  assign rec_valid = order_count != '0 && ctx_rec_valid[rec_pick];
  assign rec = ctx_rec[rec_pick];

  assign idle = ctx_idle[StreamExpress] && ctx_idle[StreamPreemptible] && tag_count == '0;

`ifndef SYNTHESIS
  // Handshakes
  assert property (@(posedge clk) disable iff (!rst_n)
      lk_req_valid && !lk_req_ready |=> lk_req_valid && $stable(
      lk_req
  ));
  assert property (@(posedge clk) disable iff (!rst_n)
      alloc_req && !alloc_ack |=> alloc_req && $stable(
      {alloc_first, alloc_stream}
  ));
  assert property (@(posedge clk) disable iff (!rst_n) bw_req && !bw_ack |=> bw_req && $stable(
      {bw_addr, bw_data}
  ));
  assert property (@(posedge clk) disable iff (!rst_n)
      rec_valid && !rec_ready |=> rec_valid && $stable(
      rec
  ));

  // Lookup answer queue
  assert property (@(posedge clk) disable iff (!rst_n)
      tag_count <= (TagW + 1)'(TagDepth) && !(tag_push && tag_count == (TagW + 1)'(TagDepth)));
  assert property (@(posedge clk) disable iff (!rst_n) tag_pop |-> tag_count != '0);

  // Last words of both streams are never taken in one cycle, because one of them ended first,
  // and every last word is taken with exactly its count of earlier ends of the other stream
  assert property (@(posedge clk) disable iff (!rst_n)
      !(last_taken[StreamExpress] && last_taken[StreamPreemptible]));
  for (genvar stream = 0; stream < Streams; stream++) begin : gen_end_check
    assert property (@(posedge clk) disable iff (!rst_n)
        last_taken[stream] |-> raw_word[stream].other_ends == ends_taken[Streams-1-stream]);
  end

  // No record passes an older end
  assert property (@(posedge clk) disable iff (!rst_n)
      32'(order_count) + 32'(order_pushes) <= 32'(OrderDepth) + 32'(order_pop));
  for (genvar stream = 0; stream < Streams; stream++) begin : gen_order_check
    assert property (@(posedge clk) disable iff (!rst_n)
        ctx_rec_valid[stream] |-> order_count != '0);
  end
`endif

endmodule
