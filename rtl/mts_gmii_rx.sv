// GMII receive MAC
//
// We find the SFD or SMD after the preamble, pack the frame bytes into 64-bit receive FIFO words
// with the FCS or mCRC kept, and give the mPacket's status on its last word. The CRC register of a
// preemptible frame is restored for each continuation from the mCRC octets that ended its last
// fragment, and the last word tells whether the register ended on the FCS or the mCRC residue. A full FIFO ends the frame as aborted
// and the rest of it is dropped, but a frame whose start event was raised always gets a first
// and a last word. A frame that starts while an abort still waits is ignored. While the link is
// down, and until the line has been idle once after that, we ignore the line.
module mts_gmii_rx
  import mts_pkg::*;
  import mts_mac_pkg::*;
(
    input logic rx_clk,
    /* verilator lint_off SYNCASYNCNET */
    // The assertions' disable iff reads the reset as well, never a flop.
    input logic rx_rst_n,
    /* verilator lint_on SYNCASYNCNET */

    input logic [7:0] gmii_rxd,
    input logic       gmii_rx_dv,
    input logic       gmii_rx_er,

    input logic link_up,

    output logic         fifo_valid,
    input  logic         fifo_ready,
    output mac_rx_word_t fifo_word,

    output logic     sof_event,
    output mpacket_e sof_kind
);

  // Cycles from the SFD on gmii_rxd to sof_event high
  localparam int unsigned SfdToEventCycles = 2;

  localparam logic [7:0] Sfd = SmdExpress;
  localparam logic [LenW-1:0] MaxBytes = LenW'(MaxRxFrameBytes);
  localparam logic [LenW-1:0] MinBytes = LenW'(MinFrameBytes);

  typedef enum logic [1:0] {
    WaitIdle,
    Idle,
    Preamble_,
    Data
  } state_e;

  // Leading preamble octets counted up to one past the longest SMD preamble
  localparam int unsigned LeadW = 4;
  localparam logic [LeadW-1:0] LeadMax = LeadW'(8);
  localparam logic [LeadW-1:0] LeadStart = LeadW'(7);
  localparam logic [LeadW-1:0] LeadContinue = LeadW'(6);

  // Input registers
  logic [7:0] rxd;
  logic       rx_dv;
  logic       rx_er;

  always_ff @(posedge rx_clk or negedge rx_rst_n) begin
    if (!rx_rst_n) begin
      // Start as if the line were busy, so that a frame under way is ignored until it ends
      rxd   <= '0;
      rx_dv <= 1'b1;
      rx_er <= 1'b0;
    end else begin
      rxd   <= gmii_rxd;
      rx_dv <= gmii_rx_dv;
      rx_er <= gmii_rx_er;
    end
  end

  // Frame state
  state_e                  state;
  logic        [     63:0] pack_data;
  logic        [      3:0] pack_count;
  logic        [ LenW-1:0] byte_count;
  logic                    first_written;
  logic                    error_seen;
  logic        [     31:0] crc;
  logic                    fcs_ok;
  logic                    abort_pending;
  logic        [     31:0] pre_crc;
  logic                    tail_pending;
  logic                    preamble_error;
  logic                    abort_first;

  // mPacket state
  logic        [LeadW-1:0] lead_count;
  logic                    lead_clean;
  mm_rx_side_t             side;
  logic                    continuing;
  logic                    frag_pending;
  logic                    mcrc_ok;
  logic        [     31:0] last_octets;
  logic        [     31:0] frame_crc;

  logic        [     31:0] crc_next;
  logic                    residue_ok;

  mts_crc32 u_crc (
      .crc_in    (crc),
      .start     (byte_count == '0 && !continuing),
      .data      ({56'd0, rxd}),
      .count     (4'd1),
      .crc_out   (crc_next),
      /* verilator lint_off PINCONNECTEMPTY */
      // Receive checks the residue only, so the FCS output stays open.
      .fcs       (),
      /* verilator lint_on PINCONNECTEMPTY */
      .residue_ok(residue_ok)
  );

  // Delimiter decode
  //
  // Every octet up to the first 0xD5 is preamble, as without preemption. The other SMDs count only
  // after exactly seven 0x55 octets (six for SMD-C) from the start of the burst. Any other octet
  // after exactly seven is an unknown SMD.
  logic     [LeadW-1:0] lead_before;
  logic                 clean_before;
  logic                 smd_found;
  mpacket_e             smd_kind;
  logic     [      1:0] smd_index;

  assign lead_before  = state == Preamble_ ? lead_count : '0;
  assign clean_before = state == Preamble_ ? lead_clean : 1'b1;

  always_comb begin
    smd_found = 1'b0;
    smd_kind  = MpExpress;
    smd_index = '0;
    if (rxd == Sfd) begin
      smd_found = 1'b1;
    end else if (clean_before && lead_before == LeadStart && rxd != PreambleOctet) begin
      smd_found = 1'b1;
      smd_kind  = MpUnknown;
      for (int i = 0; i < 4; i++) begin
        if (rxd == SmdStart[i]) begin
          smd_kind  = MpStart;
          smd_index = 2'(i);
        end
      end
      if (rxd == SmdVerify) smd_kind = MpVerify;
      if (rxd == SmdRespond) smd_kind = MpRespond;
    end else if (clean_before && lead_before == LeadContinue) begin
      for (int i = 0; i < 4; i++) begin
        if (rxd == SmdContinue[i]) begin
          smd_found = 1'b1;
          smd_kind  = MpContinue;
          smd_index = 2'(i);
        end
      end
    end
  end

  // Fragment count octet of a continuation
  logic       frag_known;
  logic [1:0] frag_index;

  always_comb begin
    frag_known = 1'b0;
    frag_index = '0;
    for (int i = 0; i < 4; i++) begin
      if (rxd == FragCount[i]) begin
        frag_known = 1'b1;
        frag_index = 2'(i);
      end
    end
  end

  // Line events of this cycle
  logic frame_start;
  logic data_byte;
  logic frag_byte;
  logic frame_byte;
  logic frame_end;
  logic oversize_end;

  assign frame_start = rx_dv && smd_found
      && (state == Preamble_ || (state == Idle && !abort_pending));
  assign data_byte = state == Data && rx_dv;
  assign frag_byte = data_byte && frag_pending;
  assign frame_byte = data_byte && !frag_pending;
  assign oversize_end = frame_byte && byte_count == MaxBytes;
  assign frame_end = (state == Data && !rx_dv) || oversize_end;

  // The CRC register before a good mCRC, kept for the next continuation
  logic mcrc_end;

  assign mcrc_end  = frame_end && !oversize_end && mcrc_ok && byte_count >= LenW'(McrcBytes);
  assign frame_crc = last_octets ^ McrcRestoreMask;

  // An oversize end with a full word packed needs two writes, so the full word goes first and
  // the cut byte follows as a one-byte last word once the FIFO takes it.
  logic split_oversize;
  logic tail_error;
  logic [7:0] tail_byte;

  assign split_oversize = oversize_end && pack_count == 4'd8;

  // Word to write this cycle
  logic         emit;
  mac_rx_word_t emit_word;
  logic         overflow;

  always_comb begin
    emit = 1'b0;
    emit_word = '0;
    emit_word.side = side;
    emit_word.word.first = !first_written;
    emit_word.word.data = pack_data;
    emit_word.word.bytes_m1 = 3'(pack_count - 4'd1);
    emit_word.word.status = MacOk;

    if (frame_end && split_oversize) begin
      emit = 1'b1;
      emit_word.word.bytes_m1 = 3'd7;
    end else if (frame_end) begin
      emit = 1'b1;
      emit_word.word.last = 1'b1;
      emit_word.side.fcs_ok = !oversize_end && fcs_ok;
      emit_word.side.mcrc_ok = mcrc_end;
      if (oversize_end) begin
        emit_word.word.data = pack_data | (64'(rxd) << (8 * pack_count));
        emit_word.word.bytes_m1 = pack_count[2:0];
      end else if (pack_count == '0) begin
        emit_word.word.empty = 1'b1;
        emit_word.word.bytes_m1 = '0;
      end
      if (error_seen || (data_byte && rx_er)) emit_word.word.status = MacRxError;
      else if (oversize_end) emit_word.word.status = MacOversize;
      else if (byte_count < MinBytes) emit_word.word.status = MacRunt;
      else if (!fcs_ok) emit_word.word.status = MacFcsError;
    end else if (frame_byte && pack_count == 4'd8) begin
      emit = 1'b1;
    end
  end


  // Output queue
  mac_rx_word_t tail_word;
  logic         push_tail;
  logic         push_abort;

  always_comb begin
    tail_word = '0;
    tail_word.side = side;
    tail_word.word = '{
        first: 1'b0,
        last: 1'b1,
        empty: 1'b0,
        status: tail_error ? MacRxError : MacOversize,
        other_ends: '0,
        bytes_m1: 3'd0,
        data: {56'd0, tail_byte}
    };
  end

  mts_rx_queue u_queue (
      .rx_clk       (rx_clk),
      .rx_rst_n     (rx_rst_n),
      .link_up      (link_up),
      .emit         (emit),
      .emit_word    (emit_word),
      .tail_pending (tail_pending),
      .tail_word    (tail_word),
      .abort_pending(abort_pending),
      .abort_first  (abort_first),
      .abort_side   (side),
      .overflow     (overflow),
      .push_tail    (push_tail),
      .push_abort   (push_abort),
      .fifo_valid   (fifo_valid),
      .fifo_ready   (fifo_ready),
      .fifo_word    (fifo_word)
  );

  // Frame state machine
  always_ff @(posedge rx_clk or negedge rx_rst_n) begin
    if (!rx_rst_n) begin
      state <= WaitIdle;
      pack_data <= '0;
      pack_count <= '0;
      byte_count <= '0;
      first_written <= 1'b0;
      error_seen <= 1'b0;
      crc <= '0;
      fcs_ok <= 1'b0;
      abort_pending <= 1'b0;
      abort_first <= 1'b0;
      preamble_error <= 1'b0;
      tail_pending <= 1'b0;
      tail_error <= 1'b0;
      tail_byte <= '0;
      sof_event <= 1'b0;
      sof_kind <= MpExpress;
      lead_count <= '0;
      lead_clean <= 1'b0;
      side <= '0;
      continuing <= 1'b0;
      frag_pending <= 1'b0;
      mcrc_ok <= 1'b0;
      last_octets <= '0;
      pre_crc <= '0;
    end else begin
      sof_event <= 1'b0;

      if (!link_up) begin
        state <= WaitIdle;
        abort_pending <= 1'b0;
        tail_pending <= 1'b0;
      end else begin
        unique case (state)
          WaitIdle: if (!rx_dv) state <= Idle;
          // Every byte up to the first delimiter counts as preamble
          Idle: begin
            if (rx_dv) begin
              if (abort_pending) state <= WaitIdle;
              else if (smd_found) state <= Data;
              else state <= Preamble_;
            end
            preamble_error <= rx_dv && rx_er;
            lead_count <= rx_dv && rxd == PreambleOctet ? LeadW'(1) : '0;
            lead_clean <= rxd == PreambleOctet;
          end
          Preamble_: begin
            if (!rx_dv) state <= Idle;
            else if (smd_found) state <= Data;
            if (rx_er) preamble_error <= 1'b1;
            if (rxd != PreambleOctet) lead_clean <= 1'b0;
            else if (lead_count != LeadMax) lead_count <= lead_count + 1'b1;
          end
          Data: if (frame_end) state <= oversize_end ? WaitIdle : Idle;
          default: state <= WaitIdle;
        endcase

        // New mPacket
        if (frame_start) begin
          sof_event <= 1'b1;
          sof_kind <= smd_kind;
          pack_data <= '0;
          pack_count <= '0;
          byte_count <= '0;
          first_written <= 1'b0;
          error_seen <= rx_er || (state == Preamble_ && preamble_error);
          side <= '{
              kind: smd_kind,
              frame_count: smd_index,
              frag_count: 2'd0,
              frag_count_ok: 1'b0,
              fcs_ok: 1'b0,
              mcrc_ok: 1'b0
          };
          fcs_ok <= 1'b0;
          mcrc_ok <= 1'b0;
          continuing <= smd_kind == MpContinue;
          frag_pending <= smd_kind == MpContinue;
          if (smd_kind == MpContinue) crc <= pre_crc;
        end

        // Fragment count octet
        if (frag_byte) begin
          frag_pending <= 1'b0;
          side.frag_count <= frag_index;
          side.frag_count_ok <= frag_known;
          if (rx_er) error_seen <= 1'b1;
        end

        // Preemptible frame's CRC register across its fragments
        if (mcrc_end && (side.kind == MpStart || side.kind == MpContinue)) pre_crc <= frame_crc;

        // Byte packing and checks
        if (frame_byte && !frame_end) begin
          byte_count <= byte_count + 1'b1;
          crc <= crc_next;
          fcs_ok <= residue_ok;
          mcrc_ok <= crc_next == McrcResidue;
          last_octets <= {rxd, last_octets[31:8]};
          if (rx_er) error_seen <= 1'b1;
          if (pack_count == 4'd8) begin
            pack_data  <= {56'd0, rxd};
            pack_count <= 4'd1;
          end else begin
            pack_data  <= pack_data | (64'(rxd) << (8 * pack_count));
            pack_count <= pack_count + 1'b1;
          end
        end

        // Writes, or the abort when the previous word is still waiting
        if (overflow) begin
          if (!abort_pending) begin
            abort_pending <= 1'b1;
            abort_first   <= emit_word.word.first;
          end
          if (state == Data && !frame_end) state <= WaitIdle;
        end else if (emit) begin
          if (split_oversize) begin
            tail_pending <= 1'b1;
            tail_error <= error_seen || rx_er;
            tail_byte <= rxd;
          end
          first_written <= 1'b1;
        end
        if (push_tail) tail_pending <= 1'b0;
        if (push_abort) abort_pending <= 1'b0;
      end
    end
  end

`ifndef SYNTHESIS
  // Handshake and framing invariants
  property p_valid_held;
    @(posedge rx_clk) disable iff (!rx_rst_n || !link_up) fifo_valid && !fifo_ready |=> fifo_valid;
  endproperty

  property p_word_stable;
    @(posedge rx_clk) disable iff (!rx_rst_n || !link_up) fifo_valid && !fifo_ready |=> $stable(
        fifo_word
    );
  endproperty

  property p_status_on_last;
    @(posedge rx_clk) disable iff (!rx_rst_n)
      fifo_valid && !fifo_word.word.last |-> fifo_word.word.status == MacOk;
  endproperty

  property p_no_event_while_down;
    @(posedge rx_clk) disable iff (!rx_rst_n) !link_up |=> !sof_event;
  endproperty

  property p_event_after_sfd;
    @(posedge rx_clk) disable iff (!rx_rst_n) sof_event && sof_kind == MpExpress |-> $past(
        gmii_rx_dv && gmii_rxd == Sfd, SfdToEventCycles
    );
  endproperty

  a_valid_held :
  assert property (p_valid_held);
  a_word_stable :
  assert property (p_word_stable);
  a_status_on_last :
  assert property (p_status_on_last);
  a_no_event_while_down :
  assert property (p_no_event_while_down);
  a_event_after_sfd :
  assert property (p_event_after_sfd);
`endif

endmodule
