// GMII transmit MAC
//
// We pull an mPacket's first word when the line has been idle for the minimum gap, send eight
// preamble and SMD bytes, then the frame bytes and a fresh FCS, pulling each later word in the
// cycle its first byte goes out. A word marked abort, or a word missing when it is due, ends the
// frame with the FCS inverted and tx_er on its last byte. A preemptible frame keeps its own CRC
// across its fragments, and a fragment marked mcrc ends with the mCRC instead of the FCS.
module mts_gmii_tx
  import mts_pkg::*;
  import mts_mac_pkg::*;
(
    input logic tx_clk,
    /* verilator lint_off SYNCASYNCNET */
    // The assertions' disable iff reads the reset as well, never a flop.
    input logic tx_rst_n,
    /* verilator lint_on SYNCASYNCNET */

    input  logic      mac_valid,
    output logic      mac_ready,
    input  mac_word_t mac_word,

    output logic [7:0] gmii_txd,
    output logic       gmii_tx_en,
    output logic       gmii_tx_er,
    // High while the last FCS octet of a frame is on the line, never for an mCRC or an underrun
    output logic       frame_sent
);

  localparam int unsigned GapBytes = 12;

  typedef enum logic [2:0] {
    Idle,
    Preamble_,
    Data,
    Fcs,
    Gap
  } state_e;

  state_e        state;
  logic   [ 2:0] count;
  logic   [ 3:0] gap_count;
  logic   [63:0] shift;
  logic   [ 3:0] bytes_left;
  logic          word_last;
  logic          word_abort;
  logic          word_mcrc;
  logic          aborting;
  logic          fcs_ends_frame;
  logic   [31:0] crc;
  logic   [31:0] fcs_shift;

  // MAC merge: SMD octets, and the preemptible frame's CRC between its fragments
  logic   [15:0] smd;
  logic          preemptible;
  logic          resuming;
  logic   [31:0] pre_crc;

  // Next data byte, from the word held or from a new word due now
  logic          data_now;
  logic          word_due;
  logic          take;
  logic          underrun;
  logic   [ 7:0] data_byte;
  logic   [ 3:0] data_left;
  logic          data_last;
  logic          data_abort;
  logic          data_mcrc;

  assign data_now = (state == Preamble_ && count == 3'd7) || state == Data;
  assign word_due = state == Data && bytes_left == '0;
  assign mac_ready = state == Idle || word_due;
  assign take = mac_valid && mac_ready;
  assign underrun = word_due && !mac_valid;

  always_comb begin
    if (word_due) begin
      data_byte  = mac_word.data[7:0];
      data_left  = {1'b0, mac_word.bytes_m1};
      data_last  = mac_word.last;
      data_abort = mac_word.aborted;
      data_mcrc  = mac_word.mcrc;
    end else begin
      data_byte  = shift[7:0];
      data_left  = bytes_left - 4'd1;
      data_last  = word_last;
      data_abort = word_abort;
      data_mcrc  = word_mcrc;
    end
  end

  logic [31:0] crc_next;
  logic [31:0] fcs_next;
  logic [31:0] end_next;

  // A non-final fragment ends with the mCRC
  assign end_next = data_mcrc ? fcs_next ^ McrcMask : fcs_next;

  mts_crc32 u_crc (
      .crc_in    (crc),
      .start     (state == Preamble_ && !resuming),
      .data      ({56'd0, data_byte}),
      .count     (4'd1),
      .crc_out   (crc_next),
      .fcs       (fcs_next),
      /* verilator lint_off PINCONNECTEMPTY */
      // Transmit only appends the FCS.
      .residue_ok()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  // Frame sequencer
  always_ff @(posedge tx_clk or negedge tx_rst_n) begin
    if (!tx_rst_n) begin
      state <= Idle;
      count <= '0;
      gap_count <= '0;
      shift <= '0;
      bytes_left <= '0;
      word_last <= 1'b0;
      word_abort <= 1'b0;
      word_mcrc <= 1'b0;
      aborting <= 1'b0;
      fcs_ends_frame <= 1'b0;
      crc <= '0;
      fcs_shift <= '0;
      smd <= '0;
      preemptible <= 1'b0;
      resuming <= 1'b0;
      pre_crc <= '0;
      gmii_txd <= '0;
      gmii_tx_en <= 1'b0;
      gmii_tx_er <= 1'b0;
      frame_sent <= 1'b0;
    end else begin
      frame_sent <= 1'b0;

      unique case (state)
        Idle: begin
          gmii_tx_en <= 1'b0;
          gmii_tx_er <= 1'b0;
          gmii_txd   <= '0;
          // A word that does not start a frame is dropped here
          if (take && mac_word.first) begin
            state <= Preamble_;
            count <= '0;
            aborting <= 1'b0;
            shift <= mac_word.data;
            bytes_left <= {1'b0, mac_word.bytes_m1} + 4'd1;
            word_last <= mac_word.last;
            word_abort <= mac_word.aborted;
            word_mcrc <= mac_word.mcrc;
            smd <= smd_octets(mac_word.kind, mac_word.frame_count, mac_word.frag_count);
            preemptible <= mac_word.kind == MpStart || mac_word.kind == MpContinue;
            // A continuation carries on from the preemptible frame's CRC
            resuming <= mac_word.kind == MpContinue;
            if (mac_word.kind == MpContinue) crc <= pre_crc;
            gmii_tx_en <= 1'b1;
            gmii_txd   <= PreambleOctet;
          end
        end

        Preamble_, Data: begin
          if (!data_now) begin
            count <= count + 3'd1;
            gmii_txd <= count == 3'd6 ? smd[15:8] : count == 3'd5 ? smd[7:0] : PreambleOctet;
          end else if (underrun) begin
            // The inverted FCS is the CRC register itself
            state <= Fcs;
            count <= 3'd1;
            aborting <= 1'b1;
            fcs_ends_frame <= 1'b0;
            gmii_txd <= crc[7:0];
            fcs_shift <= {8'd0, crc[31:8]};
          end else begin
            state <= Data;
            gmii_txd <= data_byte;
            crc <= crc_next;
            if (word_due) begin
              shift <= mac_word.data >> 8;
              word_last <= mac_word.last;
              word_abort <= mac_word.aborted;
              word_mcrc <= mac_word.mcrc;
            end else begin
              shift <= shift >> 8;
            end
            bytes_left <= data_left;
            if (data_abort) aborting <= 1'b1;
            if (data_last && data_left == '0) begin
              state <= Fcs;
              count <= '0;
              fcs_ends_frame <= !data_mcrc;
              fcs_shift <= aborting || data_abort ? ~end_next : end_next;
              if (preemptible) pre_crc <= crc_next;
            end
          end
        end

        // An aborted frame has tx_er with its last byte only
        Fcs: begin
          gmii_txd <= fcs_shift[7:0];
          gmii_tx_er <= aborting && count == 3'd3;
          fcs_shift <= fcs_shift >> 8;
          count <= count + 3'd1;
          if (count == 3'd3) begin
            state <= Gap;
            gap_count <= '0;
            frame_sent <= fcs_ends_frame;
          end
        end

        Gap: begin
          gmii_tx_en <= 1'b0;
          gmii_tx_er <= 1'b0;
          gmii_txd   <= '0;
          gap_count  <= gap_count + 4'd1;
          if (gap_count == 4'(GapBytes - 1)) state <= Idle;
        end

        default: state <= Idle;
      endcase
    end
  end

`ifndef SYNTHESIS
  property p_first_only_in_idle;
    @(posedge tx_clk) disable iff (!tx_rst_n) take && word_due |-> !mac_word.first;
  endproperty

  a_first_only_in_idle :
  assert property (p_first_only_in_idle);
`endif

endmodule
