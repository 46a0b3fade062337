// Transmit editor, FIFO side: reader, re-check and composer
//
// We take each frame's metadata word and its stored words from the transmit FIFO, re-check
// the stored FCS over the unmodified bytes, and repack the bytes with the R-TAG inserted or
// stripped, the stored FCS dropped and zero padding up to 60 bytes into the edit buffer. The frame
// info, the edit buffer and the re-check results wait here in queues until the commit and the
// output side of the editor take them.
module mts_tx_editor_reader
  import mts_pkg::*;
  import mts_tx_editor_pkg::*;
#(
    // 0: GMII, 1: XGMII
    parameter bit XGMII = 1'b0,
    parameter int unsigned EDIT_DEPTH = 4,
    localparam int unsigned EditCountW = $clog2(EDIT_DEPTH) + 1
) (
    input logic tx_clk,
    /* verilator lint_off SYNCASYNCNET */
    // The assertions' disable iff reads the reset as well, never a flop.
    input logic tx_rst_n,
    /* verilator lint_on SYNCASYNCNET */

    input logic link_up,

    input  logic     fifo_valid,
    output logic     fifo_ready,
    input  tx_word_t fifo_word,

    // Frame info and reader position
    output logic       [      1:0] info_count,
    output edit_info_t             info_head,
    input  logic                   info_pop,
    output logic                   reading_data,
    output logic       [WordW-1:0] stored_left,

    // Edit buffer
    output logic       [EditCountW-1:0] edit_count,
    output edit_word_t                  edit_head,
    output logic                        edit_tail_last,
    input  logic                        edit_pop,

    // Re-check results, one per frame in order
    output logic [2:0] result_count,
    output logic       result_head,
    input  logic       result_pop
);

  localparam int unsigned EditDepth = EDIT_DEPTH;
  localparam logic [LenW-1:0] MinBytes = LenW'(MinFrameBytes);

  typedef enum logic [1:0] {
    ReadMeta,
    ReadData,
    ReadSkip
  } read_state_e;

  read_state_e read_state;
  /* verilator lint_off UNUSEDSIGNAL */
  // The PTP message fields reach the time base through the egress, so the editor skips them.
  tx_meta_t meta;
  tx_meta_t meta_in;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [WordW-1:0] stored_index;
  logic [WordW-1:0] stored_words;
  logic [LenW-1:0] edited_bytes;
  logic [LenW-1:0] rtag_position;
  logic frame_bad;
  logic [31:0] crc;

  logic info_push;
  edit_info_t info_in;

  logic result_push;
  logic result_bad;

  // Composer
  logic [127:0] acc;
  logic [4:0] acc_count;
  logic comp_first;
  logic comp_stored_done;
  // Out bytes of the frame not yet in the accumulator, only zero bytes once its stored words are in
  logic [LenW-1:0] comp_left;

  // Edit buffer
  edit_word_t [EditDepth-1:0] edit_word;
  logic edit_push;
  edit_word_t edit_in;

  // Derived values of the metadata word at the FIFO head
  logic [LenW-1:0] meta_edited;
  logic [LenW-1:0] meta_padded;
  logic [LenW-1:0] meta_out_bytes;
  logic [6:0] meta_corr;

  assign meta_in = tx_meta_t'(fifo_word.data);

  always_comb begin
    unique case (meta_in.rtag_action)
      RtagInsert: begin
        meta_edited = meta_in.length + LenW'(RtagBytes);
        meta_corr   = {1'b0, meta_in.corr_offset} + 7'd6;
      end
      RtagStrip: begin
        meta_edited = meta_in.length - LenW'(RtagBytes);
        meta_corr   = {1'b0, meta_in.corr_offset} - 7'd6;
      end
      default: begin
        meta_edited = meta_in.length;
        meta_corr   = {1'b0, meta_in.corr_offset};
      end
    endcase
    meta_padded = meta_edited < MinBytes ? MinBytes : meta_edited;
    meta_out_bytes = meta_padded - 11'd4;
  end

  // Chunk of one stored word: head lanes, the R-TAG, tail lanes up to the stored FCS
  logic [3:0] chunk_limit;
  logic [3:0] chunk_head;
  logic [3:0] chunk_tail;
  logic chunk_tag;
  logic [111:0] chunk;
  logic [3:0] chunk_count;
  logic [LenW-1:0] word_base;
  logic [47:0] rtag_bytes;

  function automatic logic [3:0] clamp8(input logic [LenW:0] value);
    if (value[LenW]) return 4'd0;
    if (value[LenW-1:0] > 11'd8) return 4'd8;
    return value[3:0];
  endfunction

  assign word_base = {stored_index, 3'd0};
  assign rtag_bytes = {
    meta.seq[7:0], meta.seq[15:8], 16'h0000, EtherTypeRtag[7:0], EtherTypeRtag[15:8]
  };

  always_comb begin
    chunk_limit = clamp8({1'b0, meta.length} - 12'd4 - {1'b0, word_base});
    chunk_head  = '0;
    chunk_tail  = '0;
    chunk_tag   = 1'b0;
    unique case (meta.rtag_action)
      RtagInsert: begin
        if (rtag_position[LenW-1:3] == stored_index) begin
          chunk_head = {1'b0, rtag_position[2:0]};
          chunk_tail = {1'b0, rtag_position[2:0]};
          chunk_tag  = 1'b1;
        end
      end
      RtagStrip: begin
        chunk_head = clamp8({1'b0, rtag_position} - {1'b0, word_base});
        chunk_tail = clamp8({1'b0, rtag_position} + 12'd6 - {1'b0, word_base});
      end
      default: ;
    endcase
    if (chunk_head > chunk_limit) chunk_head = chunk_limit;
    if (chunk_tail > chunk_limit) chunk_tail = chunk_limit;

    chunk = {48'd0, fifo_word.data} & ~({112{1'b1}} << (8 * chunk_head));
    if (chunk_tag) chunk = chunk | (112'(rtag_bytes) << (8 * chunk_head));
    chunk = chunk | (((112'(fifo_word.data) >> (8 * chunk_tail))
        & ~({112{1'b1}} << (8 * (chunk_limit - chunk_tail))))
        << (8 * (chunk_head + (chunk_tag ? 4'd6 : 4'd0))));
    chunk_count = chunk_head + (chunk_tag ? 4'd6 : 4'd0) + (chunk_limit - chunk_tail);

    // The closing word of a cut brings no stored byte. Its zero bytes come from comp_left.
    if (fifo_word.cut) begin
      chunk = '0;
      chunk_count = 4'd0;
    end
  end

  // Re-check over the stored bytes, FCS included
  logic [31:0] crc_next;
  logic        residue_ok;

  mts_crc32 u_crc (
      .crc_in    (crc),
      .start     (stored_index == '0),
      .data      (fifo_word.data),
      .count     ({1'b0, fifo_word.bytes_m1} + 4'd1),
      .crc_out   (crc_next),
      /* verilator lint_off PINCONNECTEMPTY */
      // Only the residue is checked here.
      .fcs       (),
      /* verilator lint_on PINCONNECTEMPTY */
      .residue_ok(residue_ok)
  );

  // Emit from the accumulator, then append a stored word. The accumulator is zero above its count,
  // so zero bytes are never appended: an emit past the frame's stored words takes them from
  // comp_left as it fills its word.
  localparam logic [EditCountW-1:0] EditFull = EditCountW'(EditDepth);

  logic comp_ending;
  logic comp_last;
  logic [4:0] comp_rest;
  logic emit;
  logic [4:0] count_after_emit;
  logic [127:0] acc_after_emit;
  logic [LenW-1:0] left_after_emit;
  logic [LenW-1:0] left_after_take;
  logic data_word;
  logic data_take;
  logic stored_last;
  logic stored_cut;

  assign comp_ending = comp_stored_done && (acc_count != '0 || comp_left != '0);
  assign comp_rest = acc_count + 5'(comp_left[3:0]);
  assign comp_last = comp_stored_done && comp_left <= LenW'(8) && comp_rest <= 5'd8;

  // The word that holds the frame's last byte waits for its last stored word, which may hold
  // only stored FCS bytes or be the closing word of a cut.
  assign emit = (acc_count > 5'd8 || (acc_count == 5'd8 && comp_left != '0) || comp_ending)
      && edit_count != EditFull;
  assign count_after_emit = emit ? (acc_count >= 5'd8 ? acc_count - 5'd8 : 5'd0) : acc_count;
  assign acc_after_emit = emit ? acc >> 64 : acc;
  always_comb begin
    left_after_emit = comp_left;
    if (emit && acc_count < 5'd8) begin
      left_after_emit = comp_last ? '0 : comp_left - LenW'(5'd8 - acc_count);
    end
  end

  // The next frame's first word enters in the cycle in which the frame before emits its last
  // word. A frame boundary then costs the reader no cycle beyond the metadata word, so on XGMII a
  // copy takes no more reader cycles than wire cycles and the edit buffer keeps its lead back to
  // back.
  logic previous_busy;

  assign previous_busy = comp_ending && !(emit && comp_last);
  assign data_word = read_state == ReadData && fifo_valid && !fifo_word.meta;
  assign data_take = data_word && !previous_busy && (stored_index == '0 || !comp_stored_done)
      && count_after_emit + 5'(chunk_count) <= 5'd16;
  assign stored_last = stored_index == stored_words - 1'b1;
  // A frame cut short by its source ends here, a metadata word showing up in its place
  assign stored_cut = read_state == ReadData && fifo_valid && fifo_word.meta && !previous_busy;
  assign left_after_take = (stored_index == '0 ? edited_bytes : comp_left) - LenW'(chunk_count);

  always_comb begin
    edit_in = '0;
    edit_in.first = comp_first;
    edit_in.data = acc[63:0];
    edit_in.last = comp_last;
    edit_in.bytes_m1 = comp_last ? 3'(comp_rest - 5'd1) : 3'd7;
    edit_push = emit;
  end

  always_comb begin
    fifo_ready = 1'b0;
    unique case (read_state)
      ReadMeta: fifo_ready = info_count != 2'd2 && result_count < 3'd3;
      ReadData: fifo_ready = data_take;
      ReadSkip: fifo_ready = !fifo_word.meta;
      default:  ;
    endcase
    if (!link_up) fifo_ready = 1'b0;
  end

  assign info_push = link_up && read_state == ReadMeta && fifo_valid && fifo_ready && fifo_word.meta;

  always_comb begin
    logic [LenW-1:0] udp_offset;
    info_in = '0;
    info_in.commit_seq = meta_in.commit_seq;
    info_in.bytes = meta_out_bytes;
    if (XGMII) info_in.wire_cycles = LenW'(((meta_padded + 11'd12 + 11'd7) >> 3) + 11'd1);
    else info_in.wire_cycles = meta_padded + LenW'(WireOverheadBytes);
    info_in.ptp_kind = meta_in.ptp_kind;
    info_in.corr_word = WordW'(meta_corr[6:3]);
    info_in.corr_lane = meta_corr[2:0];
    udp_offset = LenW'(meta_corr) - 11'd10;
    info_in.udp_word = WordW'(udp_offset[LenW-1:3]);
    info_in.udp_lane = udp_offset[2:0];
    info_in.ingress = fifo_word.res_stamp;
  end

  always_ff @(posedge tx_clk or negedge tx_rst_n) begin
    if (!tx_rst_n) begin
      read_state <= ReadMeta;
      meta <= '0;
      stored_index <= '0;
      stored_words <= '0;
      edited_bytes <= '0;
      rtag_position <= '0;
      frame_bad <= 1'b0;
      crc <= '0;
      acc <= '0;
      acc_count <= '0;
      comp_first <= 1'b0;
      comp_stored_done <= 1'b1;
      comp_left <= '0;
    end else if (!link_up) begin
      read_state <= ReadMeta;
      stored_index <= '0;
      frame_bad <= 1'b0;
      acc <= '0;
      acc_count <= '0;
      comp_first <= 1'b0;
      comp_stored_done <= 1'b1;
      comp_left <= '0;
    end else begin
      // Reader
      unique case (read_state)
        ReadMeta: begin
          if (fifo_valid && fifo_ready && fifo_word.meta) begin
            meta <= meta_in;
            read_state <= ReadData;
            stored_index <= '0;
            stored_words <= WordW'((meta_in.length + 11'd7) >> 3);
            edited_bytes <= meta_out_bytes;
            rtag_position <= meta_in.ctag ? 11'd16 : 11'd12;
            frame_bad <= 1'b0;
          end
        end
        ReadData: begin
          if (stored_cut) read_state <= ReadMeta;
          else if (data_take && stored_last) read_state <= fifo_word.last ? ReadMeta : ReadSkip;
          else if (data_take && fifo_word.last) read_state <= ReadMeta;
        end
        ReadSkip: begin
          if (fifo_valid && (fifo_word.meta || fifo_word.last)) read_state <= ReadMeta;
        end
        default: read_state <= ReadMeta;
      endcase

      if (data_take) begin
        stored_index <= stored_index + 1'b1;
        crc <= crc_next;
        if (fifo_word.bad) frame_bad <= 1'b1;
      end

      // Composer
      acc_count <= count_after_emit;
      acc <= acc_after_emit;
      comp_left <= left_after_emit;
      if (emit) comp_first <= 1'b0;

      if (data_take) begin
        if (stored_index == '0) comp_first <= 1'b1;
        // A cut copy ends with up to eight zero bytes, never past the whole copy's end
        if (fifo_word.cut && left_after_take > LenW'(8)) comp_left <= LenW'(8);
        else comp_left <= left_after_take;
        acc <= acc_after_emit | ({16'd0, chunk} << (8 * count_after_emit));
        acc_count <= count_after_emit + 5'(chunk_count);
        comp_stored_done <= stored_last || fifo_word.last;
      end else if (stored_cut) begin
        comp_stored_done <= 1'b1;
        if (stored_index == '0) begin
          comp_first <= 1'b1;
          comp_left  <= edited_bytes;
        end
      end
    end
  end

  // Result of the re-check, one per frame in order
  assign result_push = link_up && (stored_cut || (data_take && (stored_last || fifo_word.last)));
  assign result_bad = stored_cut || frame_bad || fifo_word.bad || !stored_last || !fifo_word.last
      || !residue_ok;

  // Queues to the commit and the output

  edit_info_t [1:0] info_word;
  logic [2:0] result_word;

  // Entry above each one, with the new word above the last, so that no shift reads past the end
  logic [2:0] result_above;
  edit_word_t [EditDepth-1:0] edit_above;

  assign result_above = {result_bad, result_word[2:1]};
  assign edit_above   = {edit_in, edit_word[EditDepth-1:1]};

  always_ff @(posedge tx_clk or negedge tx_rst_n) begin
    if (!tx_rst_n) begin
      info_count   <= '0;
      result_count <= '0;
      edit_count   <= '0;
    end else if (!link_up) begin
      info_count   <= '0;
      result_count <= '0;
      edit_count   <= '0;
    end else begin
      info_count <= info_count + 2'(info_push) - 2'(info_pop);
      result_count <= result_count + 3'(result_push) - 3'(result_pop);
      edit_count <= edit_count + ($clog2(
          EditDepth
      ) + 1)'(edit_push) - ($clog2(
          EditDepth
      ) + 1)'(edit_pop);
    end
  end

  // Shift queues: the head is entry 0
  always_ff @(posedge tx_clk) begin
    if (info_pop) begin
      info_word[0] <= info_count == 2'd2 ? info_word[1] : info_in;
      if (info_push) info_word[1] <= info_in;
    end else if (info_push) begin
      if (info_count == 2'd0) info_word[0] <= info_in;
      else info_word[1] <= info_in;
    end

    for (int i = 0; i < 3; i++) begin
      if (result_pop) begin
        if (3'(i + 1) < result_count) result_word[i] <= result_above[i];
        else if (3'(i + 1) == result_count && result_push) result_word[i] <= result_bad;
      end else if (result_push && 3'(i) == result_count) begin
        result_word[i] <= result_bad;
      end
    end

    for (int i = 0; i < EditDepth; i++) begin
      if (edit_pop) begin
        if (i + 1 < int'(edit_count)) edit_word[i] <= edit_above[i];
        else if (i + 1 == int'(edit_count) && edit_push) edit_word[i] <= edit_in;
      end else if (edit_push && i == int'(edit_count)) begin
        edit_word[i] <= edit_in;
      end
    end
  end

  assign info_head   = info_word[0];
  assign result_head = result_word[0];

  assign edit_head   = edit_word[0];

  always_comb begin
    edit_tail_last = 1'b0;
    for (int i = 0; i < EditDepth; i++) begin
      if (int'(edit_count) == i + 1) edit_tail_last = edit_word[i].last;
    end
  end

  assign reading_data = read_state == ReadData;
  assign stored_left  = stored_words - stored_index;

`ifndef SYNTHESIS
  // Queue bounds
  property p_info_room;
    @(posedge tx_clk) disable iff (!tx_rst_n || !link_up)
      info_push |-> info_count != 2'd2 || info_pop;
  endproperty

  property p_result_room;
    @(posedge tx_clk) disable iff (!tx_rst_n || !link_up)
      result_push |-> result_count != 3'd3 || result_pop;
  endproperty

  property p_edit_room;
    @(posedge tx_clk) disable iff (!tx_rst_n || !link_up) edit_push |-> edit_count != EditFull;
  endproperty

  property p_info_pop;
    @(posedge tx_clk) disable iff (!tx_rst_n || !link_up) info_pop |-> info_count != '0;
  endproperty

  property p_edit_pop;
    @(posedge tx_clk) disable iff (!tx_rst_n || !link_up) edit_pop |-> edit_count != '0;
  endproperty

  // Zero above the count, which the emits rely on for padding and the zeros of a cut
  property p_acc_clear;
    @(posedge tx_clk) disable iff (!tx_rst_n || !link_up)
      acc_count <= 5'd16 && (acc >> (8 * acc_count)) == '0;
  endproperty

  // Stored bytes never run past the frame's out length
  property p_take_in_length;
    @(posedge tx_clk) disable iff (!tx_rst_n || !link_up)
      data_take |-> LenW'(chunk_count) <= (stored_index == '0 ? edited_bytes : comp_left);
  endproperty

  a_info_room :
  assert property (p_info_room);
  a_result_room :
  assert property (p_result_room);
  a_edit_room :
  assert property (p_edit_room);
  a_info_pop :
  assert property (p_info_pop);
  a_edit_pop :
  assert property (p_edit_pop);
  a_acc_clear :
  assert property (p_acc_clear);
  a_take_in_length :
  assert property (p_take_in_length);
`endif

endmodule
