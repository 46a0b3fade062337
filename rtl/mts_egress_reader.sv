// Frame reader of one egress port: one committed copy at a time from the buffer to the transmit FIFO.
// The frame info read, the link reads of the cell chain and the buffer reads start together at the
// commit, and the buffer words are staged two deep and cut into 64-bit words behind the
// metadata word. At the end of the copy the head cell is released, except after a flush, and a
// copy committed or caught by a transmit reset is read no further and never written.
module mts_egress_reader
  import mts_pkg::*;
#(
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

    input logic        commit,
    input descriptor_t commit_desc,
    input logic        commit_discard,

    input logic flush_active,
    input logic tx_link_up,

    // Metadata words of the port's two readers leave in commit order, each with the next number
    input  logic                  meta_allow,
    input  logic [CommitSeqW-1:0] meta_seq,
    output logic                  meta_wait,
    output logic                  meta_load,

    output logic                    fi_req,
    output logic        [CellW-1:0] fi_head,
    input  logic                    fi_ack,
    input  logic                    fi_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    // Length comes from the descriptor, and tail and port are the cell manager's business.
    input  frame_info_t             fi_data,
    /* verilator lint_on UNUSEDSIGNAL */

    output logic             lk_req,
    output logic [CellW-1:0] lk_cell,
    input  logic             lk_ack,
    input  logic             lk_valid,
    input  logic [CellW-1:0] lk_next,

    output logic             rel_valid,
    input  logic             rel_ready,
    output logic [CellW-1:0] rel_head,

    output logic                  br_req,
    output logic [BUF_ADDR_W-1:0] br_addr,
    input  logic                  br_ack,
    input  logic                  br_valid,
    input  logic [     BUF_W-1:0] br_data,
    input  logic                  br_bad,

    output logic     tx_valid,
    input  logic     tx_ready,
    output tx_word_t tx_word,

    output logic         tx_info_valid,
    output tx_ptp_info_t tx_info,

    // The end word of a started copy entered the transmit FIFO: its own last word (whole, and bad
    // after an uncorrectable read) or the cut word
    output logic end_whole,
    output logic end_bad,
    output logic end_cut,

    output logic evt_drop_link_down,
    output logic evt_drop_flush,
    // A copy dropped before any of it entered the transmit FIFO
    output logic evt_vanish,

    output logic busy
);

  localparam int unsigned BufBytesLog2 = $clog2(8 * BUF_LANES);
  localparam int unsigned CellBytesLog2 = $clog2(8 * BUF_LANES * CELL_WORDS);
  localparam int unsigned LaneW = BUF_LANES > 1 ? $clog2(BUF_LANES) : 1;
  localparam logic [LaneW-1:0] LastLane = LaneW'(BUF_LANES - 1);
  localparam logic [CELL_WORD_W-1:0] LastWordInCell = CELL_WORD_W'(CELL_WORDS - 1);
  localparam int unsigned StageDepth = 2;

  typedef enum logic [1:0] {
    OutMeta,
    OutData,
    OutEnd
  } out_phase_e;

  function automatic logic [LenW-1:0] words_of(input logic [LenW-1:0] length,
                                               input int unsigned bytes_log2);
    logic [LenW:0] rounded;
    rounded = {1'b0, length} + ((LenW + 1)'(1) << bytes_log2) - 1'b1;
    return LenW'(rounded >> bytes_log2);
  endfunction

  // Copy state
  logic active;
  logic discard;
  logic abort;
  logic started;
  logic sent;
  logic releasing;
  logic fi_wait;
  logic fi_have;
  logic lk_wait;
  logic cell_ready;
  logic next_valid;
  logic [1:0] inflight;
  logic [CellCntW-1:0] links_left;
  logic [LenW-1:0] reads_left;
  logic [LenW-1:0] out_left;
  logic [CELL_WORD_W-1:0] word_in_cell;
  logic [LaneW-1:0] lane;
  logic copy_bad;
  out_phase_e out_phase;

  logic [CellW-1:0] head_cell;
  logic [LenW-1:0] length;
  rtag_action_e rtag_action;
  logic [CellW-1:0] cur_cell;
  logic [CellW-1:0] next_cell;
  logic [CellW-1:0] link_from;
  // Frame info fields that go into the metadata word
  typedef struct packed {
    logic [SeqW-1:0] seq;
    logic ctag;
    logic rtag_present;
    ptp_kind_e ptp_kind;
    logic [5:0] corr_offset;
    logic [3:0] ptp_msg_type;
    logic [15:0] ptp_seq_id;
    logic [ResStampW-1:0] res_stamp;
  } meta_info_t;

  meta_info_t info;

  // Staging of buffer words
  logic [BUF_W-1:0] stage_data[StageDepth];
  logic stage_bad[StageDepth];
  logic [1:0] stage_count;
  logic stage_read;
  logic stage_write;

  // Output register tags
  logic out_valid;
  logic out_first_meta;
  logic out_frame_end;
  logic out_cut_end;
  logic out_copy_bad;

  // Conditions of this cycle
  logic dropping;
  logic cutting;
  logic out_free;
  logic accepted;
  logic out_done;
  logic quiet;
  logic finish;
  logic issue_read;
  logic issue_link;
  logic read_done;
  logic move_cell;
  logic stage_push;
  logic stage_pop;
  logic load_meta;
  logic load_data;
  logic load_filler;
  logic go_discard;
  logic [2:0] stage_used;

  assign dropping = discard || !tx_link_up;
  assign cutting = abort || flush_active;
  assign out_free = !out_valid || tx_ready;
  assign accepted = out_valid && tx_ready;
  assign out_done = out_phase == OutEnd && !out_valid;
  assign quiet = !fi_req && !fi_wait && !lk_req && !lk_wait && !br_req && inflight == '0;
  assign stage_used = 3'(stage_count) + 3'(inflight) + 3'(br_req);

  assign issue_read = active && !releasing && !dropping && !cutting && !br_req &&
      reads_left != '0 && cell_ready && stage_used < 3'(StageDepth);
  assign issue_link = active && !releasing && !dropping && !cutting && !lk_req && !lk_wait &&
      links_left != '0 && !next_valid;
  assign read_done = br_req && br_ack;
  assign move_cell = read_done && word_in_cell == LastWordInCell && reads_left > LenW'(1);

  // The metadata word waits for the first buffer word, and a flush still lets the staged words
  // out ahead of the cut word. A cut copy on the line therefore always holds at least its first
  // buffer word, which covers the Ethernet header.
  assign load_meta = active && !dropping && !cutting && out_phase == OutMeta && fi_have &&
      stage_count != '0 && out_free && meta_allow;
  assign meta_wait = active && !releasing && !dropping && !cutting && out_phase == OutMeta;
  assign meta_load = load_meta;
  assign load_data = active && !dropping && out_phase == OutData && stage_count != '0 && out_free;
  assign load_filler = active && !dropping && abort && out_phase == OutData && stage_count == '0 &&
      out_free;

  assign stage_push = active && br_valid && !dropping && !cutting;
  assign stage_pop = load_data && (lane == LastLane || out_left == LenW'(1));

  assign go_discard = active && !releasing && !tx_link_up && !out_done;
  assign finish = active && !releasing && quiet &&
      (discard || (abort ? (!started || out_done) : out_done));

  // Copy control
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active <= 1'b0;
      discard <= 1'b0;
      abort <= 1'b0;
      started <= 1'b0;
      sent <= 1'b0;
      releasing <= 1'b0;
      rel_valid <= 1'b0;
      fi_req <= 1'b0;
      fi_wait <= 1'b0;
      fi_have <= 1'b0;
      lk_req <= 1'b0;
      lk_wait <= 1'b0;
      cell_ready <= 1'b0;
      next_valid <= 1'b0;
      br_req <= 1'b0;
      inflight <= '0;
      links_left <= '0;
      reads_left <= '0;
      out_left <= '0;
      word_in_cell <= '0;
      lane <= '0;
      copy_bad <= 1'b0;
      out_phase <= OutMeta;
      evt_drop_link_down <= 1'b0;
      evt_drop_flush <= 1'b0;
      evt_vanish <= 1'b0;
    end else begin
      evt_drop_link_down <= 1'b0;
      evt_drop_flush <= 1'b0;
      evt_vanish <= 1'b0;
      inflight <= inflight + 2'(read_done) - 2'(br_valid);

      if (commit) begin
        active <= 1'b1;
        discard <= commit_discard;
        abort <= 1'b0;
        started <= 1'b0;
        sent <= 1'b0;
        fi_req <= !commit_discard;
        fi_have <= 1'b0;
        cell_ready <= 1'b1;
        next_valid <= 1'b0;
        links_left <= commit_discard ? '0 : cells_of_length(
            commit_desc.length, CellBytesLog2
        ) - 1'b1;
        reads_left <= commit_discard ? '0 : words_of(commit_desc.length, BufBytesLog2);
        out_left <= words_of(commit_desc.length, 3);
        word_in_cell <= '0;
        lane <= '0;
        copy_bad <= 1'b0;
        out_phase <= OutMeta;
      end else begin
        if (go_discard) discard <= 1'b1;
        if (active && !releasing && flush_active) abort <= 1'b1;

        // Frame info
        if (fi_req && fi_ack) begin
          fi_req  <= 1'b0;
          fi_wait <= 1'b1;
        end
        if (fi_valid && fi_wait) begin
          fi_wait <= 1'b0;
          fi_have <= 1'b1;
        end

        // Cell chain
        if (issue_link) lk_req <= 1'b1;
        if (lk_req && lk_ack) begin
          lk_req  <= 1'b0;
          lk_wait <= 1'b1;
        end
        if (lk_valid && lk_wait) begin
          lk_wait <= 1'b0;
          links_left <= links_left - 1'b1;
        end
        if (move_cell) begin
          if (next_valid) next_valid <= 1'b0;
          else if (!(lk_valid && lk_wait)) cell_ready <= 1'b0;
        end else if (lk_valid && lk_wait && cell_ready) begin
          next_valid <= 1'b1;
        end else if (lk_valid && lk_wait) begin
          cell_ready <= 1'b1;
        end

        // Buffer reads
        if (issue_read) br_req <= 1'b1;
        if (read_done) begin
          br_req <= 1'b0;
          reads_left <= reads_left - 1'b1;
          word_in_cell <= word_in_cell + 1'b1;
        end

        // Gearbox and output sequence
        if (load_meta) begin
          started   <= 1'b1;
          out_phase <= OutData;
        end
        if (load_data) begin
          out_left <= out_left - 1'b1;
          if (stage_bad[stage_read]) copy_bad <= 1'b1;
          if (out_left == LenW'(1)) out_phase <= OutEnd;
          lane <= stage_pop ? '0 : lane + 1'b1;
        end
        if (load_filler) out_phase <= OutEnd;
        if (accepted && out_frame_end) sent <= 1'b1;

        // End of the copy
        if (finish) begin
          if (cutting) active <= 1'b0;
          else begin
            releasing <= 1'b1;
            rel_valid <= 1'b1;
          end
          // A copy whose last word entered the FIFO is counted by the egress when it leaves the
          // line or is lost there, even if the preemptible FIFO took it after the link fell
          evt_drop_link_down <= discard && !cutting && !sent;
          // A flush takes every copy that has not sent its last word, a discard included
          evt_drop_flush <= cutting && !sent;
          evt_vanish <= !started && !discard;
        end
        if (rel_valid && rel_ready) begin
          rel_valid <= 1'b0;
          releasing <= 1'b0;
          active <= 1'b0;
        end
      end
    end
  end

  // Addresses and captured fields
  always_ff @(posedge clk) begin
    if (commit) begin
      head_cell <= commit_desc.head;
      length <= commit_desc.length;
      rtag_action <= commit_desc.rtag_action;
      cur_cell <= commit_desc.head;
      link_from <= commit_desc.head;
      fi_head <= commit_desc.head;
    end else begin
      if (issue_link) lk_cell <= link_from;
      if (lk_valid && lk_wait) begin
        link_from <= lk_next;
        if (move_cell || !cell_ready) cur_cell <= lk_next;
        else next_cell <= lk_next;
      end else if (move_cell && next_valid) begin
        cur_cell <= next_cell;
      end
      if (issue_read) br_addr <= {cur_cell, word_in_cell};
    end
    if (fi_valid && fi_wait) begin
      info <= '{
          seq: fi_data.seq,
          ctag: fi_data.ctag,
          rtag_present: fi_data.rtag_present,
          ptp_kind: fi_data.ptp_kind,
          corr_offset: fi_data.corr_offset,
          ptp_msg_type: fi_data.ptp_msg_type,
          ptp_seq_id: fi_data.ptp_seq_id,
          res_stamp: fi_data.res_stamp
      };
    end
    if (finish) rel_head <= head_cell;
  end

  // Staging
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage_count <= '0;
      stage_read  <= 1'b0;
      stage_write <= 1'b0;
    end else if (!active || dropping) begin
      stage_count <= '0;
      stage_read  <= 1'b0;
      stage_write <= 1'b0;
    end else begin
      stage_count <= stage_count + 2'(stage_push) - 2'(stage_pop);
      if (stage_push) stage_write <= !stage_write;
      if (stage_pop) stage_read <= !stage_read;
    end
  end

  always_ff @(posedge clk) begin
    if (stage_push) begin
      stage_data[stage_write] <= br_data;
      stage_bad[stage_write]  <= br_bad;
    end
  end

  // Output register
  tx_meta_t meta_word;
  logic [63:0] lane_data;
  logic [64*(2**LaneW)-1:0] stage_lanes;

  // Lane select over a power of two of lanes, so that a lane count of one stays in range
  assign stage_lanes = (64 * (2 ** LaneW))'(stage_data[stage_read]);
  assign lane_data   = stage_lanes[64*lane+:64];

  always_comb begin
    meta_word = '0;
    meta_word.commit_seq = meta_seq;
    meta_word.length = length;
    meta_word.rtag_action = rtag_action;
    meta_word.seq = info.seq;
    meta_word.ctag = info.ctag;
    meta_word.rtag_present = info.rtag_present;
    meta_word.ptp_kind = info.ptp_kind;
    meta_word.corr_offset = info.corr_offset;
    meta_word.ptp_msg_type = info.ptp_msg_type;
    meta_word.ptp_seq_id = info.ptp_seq_id;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid <= 1'b0;
      out_first_meta <= 1'b0;
      out_frame_end <= 1'b0;
      out_cut_end <= 1'b0;
      out_copy_bad <= 1'b0;
      tx_info_valid <= 1'b0;
      end_whole <= 1'b0;
      end_bad <= 1'b0;
      end_cut <= 1'b0;
    end else begin
      tx_info_valid <= accepted && out_first_meta;
      end_whole <= accepted && out_frame_end;
      end_bad <= accepted && out_frame_end && out_copy_bad;
      end_cut <= accepted && out_cut_end;
      if (go_discard || (active && discard)) begin
        out_valid <= 1'b0;
      end else if (load_meta || load_data || load_filler) begin
        out_valid <= 1'b1;
        out_first_meta <= load_meta;
        out_frame_end <= load_data && out_left == LenW'(1);
        out_cut_end <= load_filler;
        out_copy_bad <= copy_bad || stage_bad[stage_read];
      end else if (accepted) begin
        out_valid <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (load_meta) begin
      tx_word <= '{
          meta: 1'b1,
          last: 1'b0,
          bad: 1'b0,
          cut: 1'b0,
          bytes_m1: 3'd7,
          data: meta_word,
          res_stamp: info.res_stamp
      };
      tx_info <= '{
          is_ptp: info.ptp_kind != PtpNone,
          msg_type: info.ptp_msg_type,
          seq_id: info.ptp_seq_id
      };
    end else if (load_data) begin
      tx_word <= '{
          meta: 1'b0,
          last: out_left == LenW'(1),
          bad: stage_bad[stage_read],
          cut: 1'b0,
          bytes_m1: out_left == LenW'(1) ? 3'(length - 1'b1) : 3'd7,
          data: lane_data,
          res_stamp: '0
      };
    end else if (load_filler) begin
      tx_word <= '{
          meta: 1'b0,
          last: 1'b1,
          bad: 1'b1,
          cut: 1'b1,
          bytes_m1: 3'd7,
          data: 64'h0,
          res_stamp: '0
      };
    end
  end

  assign tx_valid = out_valid;
  assign busy = active || out_valid;

`ifndef SYNTHESIS
  // Requests held until answered, payload stable
  assert property (@(posedge clk) disable iff (!rst_n) fi_req && !fi_ack |=> fi_req && $stable(
      fi_head
  ))
  else $error("frame info read dropped before its answer");

  assert property (@(posedge clk) disable iff (!rst_n) lk_req && !lk_ack |=> lk_req && $stable(
      lk_cell
  ))
  else $error("link read dropped before its answer");

  assert property (@(posedge clk) disable iff (!rst_n) br_req && !br_ack |=> br_req && $stable(
      br_addr
  ))
  else $error("buffer read dropped before its slot");

  assert property (@(posedge clk) disable iff (!rst_n)
                   rel_valid && !rel_ready |=> rel_valid && $stable(
      rel_head
  ))
  else $error("release dropped before it was taken");

  // The transmit FIFO may drop a word only when its write side goes down
  assert property (@(posedge clk) disable iff (!rst_n)
                   tx_valid && !tx_ready && tx_link_up |=> !tx_link_up || (tx_valid && $stable(
      tx_word
  )))
  else $error("transmit word dropped or changed before it was taken");

  // Answers only to questions asked, and no commit into a busy reader
  assert property (@(posedge clk) disable iff (!rst_n) fi_valid |-> fi_wait)
  else $error("frame info answer with no read outstanding");

  assert property (@(posedge clk) disable iff (!rst_n) lk_valid |-> lk_wait)
  else $error("link answer with no read outstanding");

  assert property (@(posedge clk) disable iff (!rst_n) br_valid |-> inflight != '0)
  else $error("buffer answer with no read outstanding");

  assert property (@(posedge clk) disable iff (!rst_n) commit |-> !busy)
  else $error("commit while the reader is busy");

  assert property (@(posedge clk) disable iff (!rst_n) !(evt_drop_flush && evt_drop_link_down))
  else $error("copy counted both as a flush loss and a link-down discard");

  // Staging never overflows, and reads never run past the copy
  assert property (@(posedge clk) disable iff (!rst_n) stage_used <= 3'(StageDepth))
  else $error("buffer word staging overflow");

  assert property (@(posedge clk) disable iff (!rst_n) stage_pop |-> stage_count != '0)
  else $error("buffer word staging underflow");

  assert property (@(posedge clk) disable iff (!rst_n) issue_read |-> cell_ready)
  else $error("buffer read issued before its cell is known");

  assert property (@(posedge clk) disable iff (!rst_n)
                   active && !releasing && !dropping && !cutting && out_phase == OutData &&
                   reads_left == '0 && quiet |-> stage_count != '0 || out_valid)
  else $error("copy ran out of buffer words before its last word");
`endif

endmodule
