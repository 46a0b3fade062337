// Ingress of one port: takes frames from the receive FIFO and stores them in the packet buffer.
// Words are packed into buffer words, given cells as they need them and written through a short
// staging queue into the port's write slot, while the parser finds the header fields and asks for
// a lookup as soon as the address and VLAN are known. When the last word is written and the lookup
// has answered, the frame's record goes to admission with its timestamp, paired with the frame
// by order.
module mts_ingress
  import mts_pkg::*;
  import mts_mac_pkg::RxStampDepth;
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

    // Receive FIFO
    input  logic     rx_valid,
    output logic     rx_ready,
    /* verilator lint_off UNUSEDSIGNAL */
    // The count of other ends orders the two streams in mts_ingress_port
    input  rx_word_t rx_word,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic     rx_link_up,

    // Start-of-frame timestamps
    input logic        ts_valid,
    input ts_capture_t ts,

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
    output logic             alloc_req,
    output logic             alloc_first,
    input  logic             alloc_ack,
    input  logic             alloc_ok,
    input  logic             alloc_deny_quota,
    input  logic [CellW-1:0] alloc_cell,

    // Buffer write slot
    output logic                  bw_req,
    output logic [BUF_ADDR_W-1:0] bw_addr,
    output logic [     BUF_W-1:0] bw_data,
    input  logic                  bw_ack,

    // End of frame
    output logic       rec_valid,
    input  logic       rec_ready,
    output frame_rec_t rec,
    output logic       frame_end,

    input  logic core_ready,
    input  logic flush_active,
    output logic idle
);

  localparam int unsigned StageDepth = 4;
  localparam int unsigned StageW = $clog2(StageDepth);
  localparam int unsigned LaneW = BUF_LANES > 1 ? $clog2(BUF_LANES) : 1;
  localparam int unsigned RspDepth = 2;

  typedef enum logic [1:0] {
    ModeStore,
    ModeDrop,
    ModeDiscard
  } mode_e;

  function automatic drop_reason_e drop_of(input mac_status_e status);
    unique case (status)
      MacOk: return DropNone;
      MacFcsError: return DropFcs;
      MacRunt: return DropRunt;
      MacOversize: return DropOversize;
      default: return DropRxError;
    endcase
  endfunction

  // Frame under reception
  logic in_frame;
  mode_e mode;
  logic [7:0] word_count;
  logic [LenW-1:0] length;
  drop_reason_e cut_reason;
  logic lk_wanted;
  logic [1:0] quiet;

  logic take;
  logic start;
  logic cut_now;
  logic cut_hold;
  logic cut_pending;
  logic cut_link;
  logic flush_cut;
  logic flush_fin;
  logic rsp_owed;
  logic link_up;
  logic fin_valid;
  logic out_valid;
  logic cur_owed;
  logic lk_busy;

  assign take = rx_valid && rx_ready;
  assign start = take && rx_word.first;

  // A new frame waits until the previous one has its timestamp, and nothing is taken while a
  // lookup request or a cut is on its way, so at most one of each is ever pending. The link and
  // the cut come from flops to keep the inputs off the long handshake paths.
  assign rx_ready = link_up && !out_valid && !lk_busy && !cut_hold && !cut_pending &&
      !(rx_word.first && cur_owed);

  // Header parser
  logic [MacW-1:0] parsed_da;
  logic parsed_ctag;
  logic [2:0] parsed_pcp;
  logic [VidW-1:0] parsed_vid;
  logic parsed_rtag;
  logic [SeqW-1:0] parsed_seq;
  ptp_kind_e parsed_ptp_kind;
  logic [6:0] parsed_ptp_offset;
  logic [3:0] parsed_ptp_msg_type;
  logic [15:0] parsed_ptp_seq_id;

  mts_ingress_parser u_parser (
      .clk         (clk),
      .rst_n       (rst_n),
      .word_valid  (take),
      .word_index  (start ? 8'd0 : word_count),
      .word_data   (rx_word.data),
      .da          (parsed_da),
      .ctag        (parsed_ctag),
      .pcp         (parsed_pcp),
      .vid         (parsed_vid),
      .rtag        (parsed_rtag),
      .seq         (parsed_seq),
      .ptp_kind    (parsed_ptp_kind),
      .ptp_offset  (parsed_ptp_offset),
      .ptp_msg_type(parsed_ptp_msg_type),
      .ptp_seq_id  (parsed_ptp_seq_id)
  );

  // Timestamp pairing: a start takes the oldest event, or the next one if the data came first.
  // The queue has room for the event of every frame that can sit between the MAC and here, so a
  // burst of short frames never pushes into a full queue.
  localparam int unsigned StampDepth = RxStampDepth;
  localparam int unsigned StampW = $clog2(StampDepth);

  ts_capture_t              stamp_queue [StampDepth];
  ts_capture_t              stamp_view  [ 2**StampW];
  logic        [StampW-1:0] stamp_rd;
  logic        [StampW-1:0] stamp_wr;
  logic        [  StampW:0] stamp_count;
  logic                     stamp_push;
  logic                     stamp_pop;
  ts_capture_t              stamp_offer;
  logic                     stamp_taken;
  ts_capture_t              cur_ts;

  function automatic logic [StampW-1:0] stamp_next(input logic [StampW-1:0] index);
    return index == StampW'(StampDepth - 1) ? '0 : index + 1'b1;
  endfunction

  // An event that meets a start on an empty queue is pushed and popped in the same cycle, so that
  // the push never waits for the take.
  assign stamp_push = ts_valid && !cur_owed;
  assign stamp_pop  = start && (stamp_count != '0 || ts_valid);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stamp_rd    <= '0;
      stamp_wr    <= '0;
      stamp_count <= '0;
      cur_owed    <= 1'b0;
    end else if (!rx_link_up) begin
      stamp_rd    <= '0;
      stamp_wr    <= '0;
      stamp_count <= '0;
      cur_owed    <= 1'b0;
    end else begin
      if (stamp_push) stamp_wr <= stamp_next(stamp_wr);
      if (stamp_pop) stamp_rd <= stamp_next(stamp_rd);
      stamp_count <= stamp_count + (StampW + 1)'(stamp_push) - (StampW + 1)'(stamp_pop);
      if (start) cur_owed <= stamp_count == '0 && !ts_valid;
      else if (ts_valid) cur_owed <= 1'b0;
    end
  end

  // Queue read through a power of two of entries, so that the index stays in range
  for (genvar index = 0; index < StampDepth; index++) begin : gen_stamp_entry
    assign stamp_view[index] = stamp_queue[index];
  end
  for (genvar index = StampDepth; index < 2 ** StampW; index++) begin : gen_stamp_pad
    assign stamp_view[index] = '0;
  end

  // The stamp that a start would take is registered every cycle, and the current stamp loads it
  // in the cycle after the start. This keeps the take, which comes late from the receive FIFO's
  // pointer, off the 128-bit load enable. No record reads the stamp in that cycle, because one is
  // loaded two cycles after its start at the earliest. An owed stamp still loads at once.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) stamp_taken <= 1'b0;
    else stamp_taken <= stamp_pop;
  end

  always_ff @(posedge clk) begin
    if (stamp_push) stamp_queue[stamp_wr] <= ts;
    stamp_offer <= stamp_count != '0 ? stamp_view[stamp_rd] : ts;
    if (stamp_taken) cur_ts <= stamp_offer;
    else if (ts_valid && cur_owed) cur_ts <= ts;
  end

  // Gearbox to the buffer word; bytes past the end are zero
  logic [BUF_W-1:0] gather;
  logic [BUF_W-1:0] out_data;
  logic [BUF_W-1:0] word_buffer;
  logic [LaneW-1:0] lane;
  logic [LaneW-1:0] cur_lane;
  logic [63:0] masked_data;
  logic out_last;
  logic out_write;
  logic [CELL_WORD_W-1:0] out_word;
  logic [CELL_WORD_W-1:0] next_word;
  logic word_done;
  logic store_ok;
  mode_e mode_now;
  logic store_word;
  logic out_load;

  always_comb begin
    masked_data = rx_word.data;
    if (rx_word.last) begin
      for (int byte_index = 1; byte_index < 8; byte_index++) begin
        if (3'(byte_index) > rx_word.bytes_m1) masked_data[byte_index*8+:8] = 8'h00;
      end
    end
  end

  assign store_ok = cfg_enable && core_ready && !flush_active;
  assign mode_now = start ? (store_ok ? ModeStore : ModeDiscard) : mode;
  assign store_word = take && mode_now == ModeStore;
  assign cur_lane = start ? '0 : lane;
  assign word_done = rx_word.last || cur_lane == LaneW'(BUF_LANES - 1);
  assign out_load = take && ((mode_now == ModeStore && word_done) ||
                             (mode_now == ModeDrop && rx_word.last));

  always_comb begin
    out_data = gather;
    for (int index = 0; index < int'(BUF_LANES); index++) begin
      if (index == int'(cur_lane)) out_data[index*64+:64] = masked_data;
      else if (index > int'(cur_lane)) out_data[index*64+:64] = '0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) lane <= '0;
    else if (cut_now) lane <= '0;
    else if (take) lane <= word_done ? '0 : cur_lane + 1'b1;
  end

  always_ff @(posedge clk) begin
    if (take && !word_done) gather <= out_data;
    if (out_load) word_buffer <= out_data;
  end

  // Cells: the next one is asked for when the first word that needs it arrives
  logic alloc_pending;
  logic has_cells;
  logic [CellW-1:0] head_cell;
  logic [CellW-1:0] tail_cell;
  logic [CellCntW-1:0] ncells;
  logic alloc_start;

  assign alloc_start = store_word && cur_lane == '0 && (start || next_word == '0);
  assign alloc_req   = alloc_pending && !flush_active;

  // Staging queue in front of the write slot
  logic [BUF_ADDR_W-1:0] stage_addr[StageDepth];
  logic [BUF_W-1:0] stage_data[StageDepth];
  logic [StageW:0] stage_wr;
  logic [StageW:0] stage_rd;
  logic [StageW:0] stage_count;
  logic stage_push;
  logic out_move;
  logic out_end;
  logic fin_load;

  assign stage_count = stage_wr - stage_rd;
  assign stage_push  = out_move && out_write && mode == ModeStore && !flush_active;

  // A word moves once its cell is there; a word of a truncated frame is dropped, and the last
  // word waits for the parser, the timestamp and a free end stage
  always_comb begin
    out_move = 1'b0;
    if (out_valid && !cut_now) begin
      if (out_write && mode == ModeStore) begin
        out_move = !(out_word == '0 && alloc_pending) && stage_count < (StageW + 1)'(StageDepth);
      end else begin
        out_move = 1'b1;
      end
      if (out_last && (fin_valid || quiet != 2'd3 || cur_owed)) out_move = 1'b0;
    end
  end

  assign out_end = out_move && out_last;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid <= 1'b0;
      out_last  <= 1'b0;
      out_write <= 1'b0;
      out_word  <= '0;
      next_word <= '0;
    end else begin
      if (out_move || cut_now) out_valid <= 1'b0;
      if (out_load) begin
        out_valid <= 1'b1;
        out_last  <= rx_word.last;
        out_write <= mode_now == ModeStore;
        out_word  <= start ? '0 : next_word;
      end
      if (start) next_word <= CELL_WORD_W'(word_done);
      else if (store_word && word_done) next_word <= next_word + 1'b1;
    end
  end

  // Frame state
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_frame <= 1'b0;
      mode <= ModeDiscard;
      word_count <= '0;
      length <= '0;
      lk_wanted <= 1'b0;
      quiet <= '0;
      alloc_pending <= 1'b0;
      alloc_first <= 1'b0;
      has_cells <= 1'b0;
      ncells <= '0;
      head_cell <= '0;
      tail_cell <= '0;
      cut_reason <= DropNone;
    end else begin
      quiet <= take ? 2'd0 : quiet == 2'd3 ? quiet : quiet + 1'b1;

      if (take) begin
        word_count <= start ? 8'd1 : word_count == 8'hFF ? word_count : word_count + 1'b1;
        length <= (start ? '0 : length) + (rx_word.empty ? '0 :
            rx_word.last ? LenW'(rx_word.bytes_m1) + 1'b1 : LenW'(8));
        in_frame <= !rx_word.last;
        mode <= mode_now;
        if (start) begin
          lk_wanted <= 1'b0;
          has_cells <= 1'b0;
          ncells <= '0;
          cut_reason <= DropNone;
        end
        if (!start && word_count == 8'd1 && mode != ModeDiscard) lk_wanted <= 1'b1;
      end

      if (alloc_start) begin
        alloc_pending <= 1'b1;
        alloc_first   <= start;
      end else if (alloc_pending && (alloc_ack || flush_active)) begin
        alloc_pending <= 1'b0;
      end

      if (alloc_pending && alloc_ack && !flush_active) begin
        if (alloc_ok) begin
          has_cells <= 1'b1;
          ncells <= ncells + 1'b1;
          tail_cell <= alloc_cell;
          if (alloc_first) head_cell <= alloc_cell;
        end else if (mode == ModeStore) begin
          mode <= ModeDrop;
          cut_reason <= alloc_deny_quota ? DropQuota : DropBufferFull;
        end
      end

      // Cut by a flush or a falling link: the rest is discarded
      if (cut_now) begin
        mode <= ModeDiscard;
        if (cut_link) in_frame <= 1'b0;
      end
    end
  end

  // A frame under reception is cut when the link falls or a flush starts. A cell request in
  // flight is answered first on a link cut, because the cell manager still serves it.
  //
  // A link cut stays pending until it is made, because the record of the frame before can hold
  // it off past the end of a short link drop. Without it the next frame would restart the frame
  // state and the cut frame would never get its record. A frame that ends in the cycle the link
  // falls is whole, so the pending cut goes with it.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cut_hold    <= 1'b0;
      cut_pending <= 1'b0;
      link_up     <= 1'b0;
    end else begin
      cut_hold <= in_frame && mode != ModeDiscard && (flush_active || !rx_link_up);
      if (cut_now || !in_frame) cut_pending <= 1'b0;
      else if (in_frame && mode != ModeDiscard && !rx_link_up) cut_pending <= 1'b1;
      link_up <= rx_link_up;
    end
  end

  assign cut_link = cut_pending || !rx_link_up;
  assign cut_now = (cut_hold || cut_pending) && in_frame && mode != ModeDiscard && !fin_valid &&
      !(alloc_pending && !flush_active);

  // A frame cut by a flush is still received to its end in discard mode, and its record waits
  // for that end so that RX_BYTES gets its whole length. It owns no cells, because the rebuild
  // returns them, and its lookup answer is dropped when it comes.
  assign flush_fin = flush_cut && ((take && rx_word.last) || !rx_link_up);

  // Lookup request, three cycles after the second word so the parser has the tag
  logic [2:0] lk_due;
  logic [1:0] lk_outstanding;

  assign lk_busy = lk_req_valid || |lk_due;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lk_due <= '0;
      lk_req_valid <= 1'b0;
      lk_outstanding <= '0;
    end else begin
      lk_due <= {lk_due[1:0], take && !start && word_count == 8'd1 && mode != ModeDiscard};
      if (lk_due[2]) lk_req_valid <= 1'b1;
      else if (lk_req_ready) lk_req_valid <= 1'b0;
      lk_outstanding <= lk_outstanding + 2'(lk_req_valid && lk_req_ready) -
          2'(lk_rsp_valid && lk_rsp.port == PortW'(PORT));
    end
  end

  always_ff @(posedge clk) begin
    if (lk_due[2]) begin
      lk_req.port <= PortW'(PORT);
      lk_req.da   <= parsed_da;
      lk_req.vid  <= parsed_ctag ? parsed_vid : cfg_default_vid;
    end
  end

  // Lookup answers wait in order for their frames
  lookup_rsp_t rsp_queue[RspDepth];
  logic [1:0] rsp_count;
  logic rsp_push;
  logic rsp_pop;

  assign rsp_push = lk_rsp_valid && lk_rsp.port == PortW'(PORT);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) rsp_count <= '0;
    else rsp_count <= rsp_count + 2'(rsp_push) - 2'(rsp_pop);
  end

  always_ff @(posedge clk) begin
    if (rsp_pop) begin
      rsp_queue[0] <= rsp_queue[1];
      if (rsp_push) rsp_queue[rsp_count[1]] <= lk_rsp;
    end else if (rsp_push) begin
      rsp_queue[rsp_count[0]] <= lk_rsp;
    end
  end

  // Flush cut state
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flush_cut <= 1'b0;
      rsp_owed  <= 1'b0;
    end else begin
      if (cut_now && !cut_link) flush_cut <= 1'b1;
      else if (flush_fin) flush_cut <= 1'b0;

      if (cut_now && !cut_link && lk_wanted) rsp_owed <= 1'b1;
      else if (rsp_count != '0) rsp_owed <= 1'b0;
    end
  end

  // End of frame: waits for its words to be written, its lookup and the admission
  logic [StageW:0] fin_pending;
  logic fin_lookup;
  frame_rec_t fin;
  logic [TcW-1:0] fin_tc;
  drop_reason_e end_drop;
  mac_status_e last_status;

  assign fin_load = out_end || (cut_now && cut_link) || flush_fin;

  always_ff @(posedge clk) begin
    if (take && rx_word.last) last_status <= rx_word.status;
  end

  always_comb begin
    if (flush_fin) end_drop = DropFlush;
    else if (cut_now) end_drop = cut_link ? DropRxError : DropFlush;
    else if (last_status != MacOk) end_drop = drop_of(last_status);
    else if (mode == ModeDrop) end_drop = cut_reason;
    else if (flush_active) end_drop = DropFlush;
    else end_drop = DropNone;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fin_valid   <= 1'b0;
      fin_pending <= '0;
      fin_lookup  <= 1'b0;
    end else begin
      if (fin_load) begin
        fin_valid <= 1'b1;
        fin_lookup <= lk_wanted && !flush_fin;
        fin_pending <= flush_active || flush_fin ? '0 : stage_count + (StageW + 1)'(stage_push) -
            (StageW + 1)'(bw_ack);
      end else begin
        if (rec_valid && rec_ready) fin_valid <= 1'b0;
        if (flush_active) fin_pending <= '0;
        else if (bw_ack && fin_pending != '0) fin_pending <= fin_pending - 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (fin_load) begin
      fin <= '0;
      fin.port <= PortW'(PORT);
      fin.drop <= end_drop;
      fin.has_cells <= has_cells && !flush_fin;
      fin.head <= head_cell;
      fin.tail <= tail_cell;
      fin.ncells <= ncells;
      // A frame cut by a receive reset or aborted by a full receive FIFO adds nothing to
      // RX_BYTES, because how much of it came through before the cut depends on the clock
      // crossing. Its ncells still frees the cells.
      if (flush_fin) begin
        fin.length <= !rx_link_up && !(take && rx_word.last) ||
            take && rx_word.last && rx_word.status == MacAborted ? '0 :
            length + (rx_word.empty ? '0 : LenW'(rx_word.bytes_m1) + 1'b1);
      end else begin
        fin.length <= (cut_now && cut_link) || (!cut_now && last_status == MacAborted) ? '0 : length;
      end
      fin.ctag <= parsed_ctag;
      fin.rtag_present <= parsed_rtag;
      fin.seq <= parsed_seq;
      // PTP fields stay zero unless the message fits, because the parser's header bytes past the
      // end of a short frame are left over from earlier frames and would go into the frame info.
      if (parsed_ptp_kind != PtpNone && length >= LenW'(parsed_ptp_offset) + LenW'(38)) begin
        fin.ptp_kind <= parsed_ptp_kind;
        fin.corr_offset <= 6'(parsed_ptp_offset + 7'd8);
        fin.ptp_msg_type <= parsed_ptp_msg_type;
        fin.ptp_seq_id <= parsed_ptp_seq_id;
      end
      fin.res_stamp <= cur_ts.res;
      fin.ptp_stamp <= cur_ts.ptp;
      fin_tc <= parsed_ctag ? cfg_pcp_map[parsed_pcp] : cfg_default_tc;
    end
  end

  // A frame that will have a record ends here: its last word is taken, or the link cut or the
  // flush cut ends it
  assign frame_end = (take && rx_word.last && mode_now != ModeDiscard) || (cut_now && cut_link) ||
      flush_fin;
  assign rec_valid = fin_valid && fin_pending == '0 &&
      (!fin_lookup || (rsp_count != '0 && !rsp_owed));
  assign rsp_pop = (rec_valid && rec_ready && fin_lookup) || (rsp_owed && rsp_count != '0);

  always_comb begin
    rec = fin;
    rec.tc = fin_tc;
    rec.mask = fin_lookup ? rsp_queue[0].mask : '0;
    rec.stream_valid = fin_lookup && rsp_queue[0].stream_valid;
    rec.stream = fin_lookup ? rsp_queue[0].stream : '0;
  end

  // Write staging
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage_wr <= '0;
      stage_rd <= '0;
    end else begin
      if (stage_push) stage_wr <= stage_wr + 1'b1;
      if (bw_ack) stage_rd <= stage_rd + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (stage_push) begin
      stage_addr[stage_wr[StageW-1:0]] <= {tail_cell, out_word};
      stage_data[stage_wr[StageW-1:0]] <= word_buffer;
    end
  end

  // A flush stops new words, but the staged ones still go out, because the buffer holds every
  // request to its slot. The rebuild waits for them through idle.
  assign bw_req = stage_count != '0;
  assign bw_addr = stage_addr[stage_rd[StageW-1:0]];
  assign bw_data = stage_data[stage_rd[StageW-1:0]];

  assign idle = !fin_valid && !(in_frame && mode != ModeDiscard) && !out_valid &&
      stage_count == '0 && !alloc_pending && !lk_busy && lk_outstanding == '0 && rsp_count == '0;

`ifndef SYNTHESIS
  // Handshakes
  assert property (@(posedge clk) disable iff (!rst_n)
      lk_req_valid && !lk_req_ready |=> lk_req_valid && $stable(
      lk_req
  ));
  assert property (@(posedge clk) disable iff (!rst_n)
      rec_valid && !rec_ready |=> rec_valid && $stable(
      rec
  ));
  assert property (@(posedge clk) disable iff (!rst_n) bw_req && !bw_ack |=> bw_req && $stable(
      {bw_addr, bw_data}
  ));
  assert property (@(posedge clk) disable iff (!rst_n) bw_ack |-> bw_req);
  assert property (@(posedge clk) disable iff (!rst_n) alloc_ack |-> $past(alloc_req) || alloc_req);

  // Queues
  assert property (@(posedge clk) disable iff (!rst_n) stage_count <= (StageW + 1)'(StageDepth));
  assert property (@(posedge clk) disable iff (!rst_n) rsp_count <= 2'(RspDepth));
  assert property (@(posedge clk) disable iff (!rst_n) stamp_count <= (StampW + 1)'(StampDepth));
  assert property (@(posedge clk) disable iff (!rst_n)
      stamp_rd < StampW'(StampDepth) && stamp_wr < StampW'(StampDepth));
  assert property (@(posedge clk) disable iff (!rst_n) !(rsp_push && rsp_count == 2'd2 && !rsp_pop));
  assert property (@(posedge clk) disable iff (!rst_n || !rx_link_up)
      ts_valid && stamp_count == (StampW + 1)'(StampDepth) |-> start);

  // A frame's first word waits for the stamp of the frame before
  assert property (@(posedge clk) disable iff (!rst_n) start |-> !cur_owed);
  assert property (@(posedge clk) disable iff (!rst_n) cur_owed |-> stamp_count == '0);

  // The current stamp loads from the offer a cycle after the start, never with an owed stamp and
  // never in the cycle that a record reads it
  assert property (@(posedge clk) disable iff (!rst_n) stamp_taken |-> !cur_owed && !fin_load);

  // One answer per request
  assert property (@(posedge clk) disable iff (!rst_n) rsp_push |-> lk_outstanding != '0);
  assert property (@(posedge clk) disable iff (!rst_n)
      32'(lk_outstanding) + 32'(rsp_count) + 32'(lk_req_valid) <= 3);

  // The record of a flush cut never waits behind another
  assert property (@(posedge clk) disable iff (!rst_n) flush_fin |-> !fin_valid)
  else $error("record of a frame cut by a flush while another record waits");

  // Receive words: only a last word is short or empty
  assert property (@(posedge clk) disable iff (!rst_n)
      rx_valid && !rx_word.last |-> rx_word.bytes_m1 == 3'd7);
  assert property (@(posedge clk) disable iff (!rst_n) rx_valid && rx_word.empty |-> rx_word.last);
`endif

endmodule
