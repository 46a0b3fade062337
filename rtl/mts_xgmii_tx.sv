// XGMII transmit MAC, 64-bit SDR
//
// A frame starts with /S/ in lane 0 the cycle after its first word is pulled, and every later
// word is pulled one cycle after the one before, so a word is held for one cycle while the CRC
// takes it in. The FCS follows the last data byte and /T/ follows the FCS. The next start waits
// for at least 12 idle bytes counted from /T/, rounded up to lane 0, with no deficit idle count.
// An aborted frame carries an inverted FCS and /E/ in place of /T/. The preamble word carries the
// SMD of the mPacket, a preemptible frame keeps its own CRC across its fragments, and a fragment
// marked mcrc ends with the mCRC instead of the FCS.
module mts_xgmii_tx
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

    output logic [63:0] xgmii_txd,
    output logic [ 7:0] xgmii_txc,
    // High while the last FCS octet of a frame is on the line, never for an mCRC or an underrun
    output logic        frame_sent
);

  localparam logic [7:0] Start = 8'hFB;
  localparam logic [7:0] Terminate = 8'hFD;
  localparam logic [7:0] Error = 8'hFE;
  localparam logic [7:0] IdleChar = 8'h07;

  typedef enum logic [2:0] {
    Idle,
    Data,
    Tail,
    Gap
  } state_e;

  state_e           state;
  /* verilator lint_off UNUSEDSIGNAL */
  // The mPacket kind and counts are taken from the pulled first word, not from its held copy
  mac_word_t        held;
  /* verilator lint_on UNUSEDSIGNAL */
  logic             held_valid;
  logic             aborting;
  logic      [31:0] crc;
  logic      [ 3:0] tail_bytes;
  logic      [31:0] tail_fcs;
  logic      [ 1:0] gap_cycles;
  logic             tail_abort;
  logic             tail_ends_frame;
  logic             preemptible;
  logic      [31:0] pre_crc;

  assign mac_ready = state == Idle || (state == Data && held_valid && !held.last);

  logic [31:0] crc_next;
  logic [31:0] fcs_next;
  logic [ 3:0] pull_count;
  logic        resume;
  logic [63:0] preamble_word;

  assign pull_count = {1'b0, mac_word.bytes_m1} + 4'd1;

  // A continuation carries on from the preemptible frame's CRC
  assign resume = state == Idle && mac_word.kind == MpContinue;
  assign preamble_word = {
    smd_octets(mac_word.kind, mac_word.frame_count, mac_word.frag_count), {5{PreambleOctet}}, Start
  };

  mts_crc32 u_crc (
      .crc_in    (resume ? pre_crc : crc),
      .start     (state == Idle && !resume),
      .data      (mac_word.data),
      .count     (pull_count),
      .crc_out   (crc_next),
      /* verilator lint_off PINCONNECTEMPTY */
      // The FCS is taken from the register a cycle later, and the residue is not needed.
      .fcs       (),
      .residue_ok()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  assign fcs_next = (aborting || held.aborted ? crc : ~crc) ^ (held.mcrc ? McrcMask : '0);

  // Cycle carrying the last data bytes, the FCS as far as it fits and /T/ if it fits
  logic [63:0] last_d;
  logic [ 7:0] last_c;
  logic [ 3:0] last_bytes;
  logic [ 3:0] terminate_lane;
  logic [63:0] fcs_lanes;

  always_comb begin
    last_bytes = {1'b0, held.bytes_m1} + 4'd1;
    fcs_lanes  = 64'(fcs_next) << (8 * last_bytes);
    for (int i = 0; i < 8; i++) begin
      if (4'(i) < last_bytes) begin
        last_d[8*i+:8] = held.data[8*i+:8];
        last_c[i] = 1'b0;
      end else if (4'(i) < last_bytes + 4'd4) begin
        last_d[8*i+:8] = fcs_lanes[8*i+:8];
        last_c[i] = 1'b0;
      end else if (4'(i) == last_bytes + 4'd4) begin
        last_d[8*i+:8] = aborting || held.aborted ? Error : Terminate;
        last_c[i] = 1'b1;
      end else begin
        last_d[8*i+:8] = IdleChar;
        last_c[i] = 1'b1;
      end
    end
    terminate_lane = last_bytes + 4'd4;
  end

  // Rest of the FCS and /T/ in the next cycle
  logic [63:0] tail_d;
  logic [ 7:0] tail_c;
  logic [63:0] tail_lanes;

  assign tail_lanes = 64'(tail_fcs);

  always_comb begin
    for (int i = 0; i < 8; i++) begin
      if (4'(i) < tail_bytes) begin
        tail_d[8*i+:8] = tail_lanes[8*i+:8];
        tail_c[i] = 1'b0;
      end else if (4'(i) == tail_bytes) begin
        tail_d[8*i+:8] = tail_abort ? Error : Terminate;
        tail_c[i] = 1'b1;
      end else begin
        tail_d[8*i+:8] = IdleChar;
        tail_c[i] = 1'b1;
      end
    end
  end

  // Idle cycles after the one with /T/ in lane t, so that 12 idle bytes precede the next start
  function automatic logic [1:0] gap_after(input logic [3:0] lane);
    return lane >= 4'd5 ? 2'd2 : 2'd1;
  endfunction

  always_ff @(posedge tx_clk or negedge tx_rst_n) begin
    if (!tx_rst_n) begin
      state <= Idle;
      held <= '0;
      held_valid <= 1'b0;
      aborting <= 1'b0;
      crc <= '0;
      tail_bytes <= '0;
      tail_fcs <= '0;
      gap_cycles <= '0;
      tail_abort <= 1'b0;
      tail_ends_frame <= 1'b0;
      preemptible <= 1'b0;
      pre_crc <= '0;
      xgmii_txd <= {8{IdleChar}};
      xgmii_txc <= '1;
      frame_sent <= 1'b0;
    end else begin
      xgmii_txd <= {8{IdleChar}};
      xgmii_txc <= '1;
      frame_sent <= 1'b0;

      // Pull and CRC
      if (mac_valid && mac_ready) begin
        held <= mac_word;
        crc  <= crc_next;
      end

      unique case (state)
        // A word that does not start a frame is dropped here
        Idle: begin
          if (mac_valid && mac_word.first) begin
            state <= Data;
            held_valid <= 1'b1;
            aborting <= 1'b0;
            preemptible <= mac_word.kind == MpStart || mac_word.kind == MpContinue;
            xgmii_txd <= preamble_word;
            xgmii_txc <= 8'h01;
          end
        end

        Data: begin
          if (!held_valid) begin
            // Underrun: end the frame at once with an error
            xgmii_txd <= {{7{IdleChar}}, Error};
            xgmii_txc <= '1;
            state <= Gap;
            gap_cycles <= gap_after(4'd0);
          end else if (!held.last) begin
            xgmii_txd  <= held.data;
            xgmii_txc  <= '0;
            held_valid <= mac_valid;
            if (held.aborted) aborting <= 1'b1;
          end else begin
            xgmii_txd  <= last_d;
            xgmii_txc  <= last_c;
            held_valid <= 1'b0;
            if (preemptible) pre_crc <= crc;
            // With more than four data bytes the FCS spills into the tail word
            frame_sent <= !held.mcrc && last_bytes <= 4'd4;
            tail_ends_frame <= !held.mcrc && last_bytes > 4'd4;
            if (terminate_lane <= 4'd7) begin
              state <= Gap;
              gap_cycles <= gap_after(terminate_lane);
            end else begin
              state <= Tail;
              tail_bytes <= last_bytes - 4'd4;
              tail_abort <= aborting || held.aborted;
              tail_fcs <= fcs_next >> (8 * (4'd8 - last_bytes));
            end
          end
        end

        Tail: begin
          xgmii_txd <= tail_d;
          xgmii_txc <= tail_c;
          frame_sent <= tail_ends_frame;
          state <= Gap;
          gap_cycles <= gap_after(tail_bytes);
        end

        Gap: begin
          gap_cycles <= gap_cycles - 2'd1;
          if (gap_cycles == 2'd1) state <= Idle;
        end

        default: state <= Idle;
      endcase
    end
  end

`ifndef SYNTHESIS
  property p_first_only_in_idle;
    @(posedge tx_clk) disable iff (!tx_rst_n)
      mac_valid && mac_ready && state != Idle |-> !mac_word.first;
  endproperty

  property p_start_word_held;
    @(posedge tx_clk) disable iff (!tx_rst_n)
      state == Idle && mac_valid && mac_word.first |=> held.first;
  endproperty

  a_first_only_in_idle :
  assert property (p_first_only_in_idle);
  a_start_word_held :
  assert property (p_start_word_held);
`endif

endmodule
