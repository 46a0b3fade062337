// GMII receive MAC
//
// We find the SFD after the preamble, pack the frame bytes into 64-bit receive FIFO words with the
// FCS kept, and give the frame's status on its last word. A full FIFO ends the frame as aborted
// and the rest of it is dropped, but a frame whose start event was raised always gets a first
// and a last word. A frame that starts while an abort still waits is ignored. While the link is
// down, and until the line has been idle once after that, we ignore the line.
module mts_gmii_rx
  import mts_pkg::*;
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

    output logic     fifo_valid,
    input  logic     fifo_ready,
    output rx_word_t fifo_word,

    output logic sof_event
);

  // Cycles from the SFD on gmii_rxd to sof_event high
  localparam int unsigned SfdToEventCycles = 2;

  localparam logic [7:0] Sfd = 8'hD5;
  localparam logic [LenW-1:0] MaxBytes = LenW'(MaxRxFrameBytes);
  localparam logic [LenW-1:0] MinBytes = LenW'(MinFrameBytes);

  typedef enum logic [1:0] {
    WaitIdle,
    Idle,
    Preamble_,
    Data
  } state_e;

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
  state_e            state;
  logic   [    63:0] pack_data;
  logic   [     3:0] pack_count;
  logic   [LenW-1:0] byte_count;
  logic              first_written;
  logic              error_seen;
  logic   [    31:0] crc;
  logic              fcs_ok;
  logic              abort_pending;
  logic              tail_pending;
  logic              preamble_error;
  logic              abort_first;

  logic   [    31:0] crc_next;
  logic              residue_ok;

  mts_crc32 u_crc (
      .crc_in    (crc),
      .start     (byte_count == '0),
      .data      ({56'd0, rxd}),
      .count     (4'd1),
      .crc_out   (crc_next),
      /* verilator lint_off PINCONNECTEMPTY */
      // Receive checks the residue only, so the FCS output stays open.
      .fcs       (),
      /* verilator lint_on PINCONNECTEMPTY */
      .residue_ok(residue_ok)
  );

  // Line events of this cycle
  logic frame_start;
  logic data_byte;
  logic frame_end;
  logic oversize_end;

  assign frame_start = rx_dv && rxd == Sfd
      && (state == Preamble_ || (state == Idle && !abort_pending));
  assign data_byte = state == Data && rx_dv;
  assign oversize_end = data_byte && byte_count == MaxBytes;
  assign frame_end = (state == Data && !rx_dv) || oversize_end;

  // An oversize end with a full word packed needs two writes, so the full word goes first and
  // the cut byte follows as a one-byte last word once the FIFO takes it.
  logic split_oversize;
  logic tail_error;
  logic [7:0] tail_byte;

  assign split_oversize = oversize_end && pack_count == 4'd8;

  // Word to write this cycle
  logic     emit;
  rx_word_t emit_word;
  logic     overflow;

  always_comb begin
    emit = 1'b0;
    emit_word = '0;
    emit_word.first = !first_written;
    emit_word.data = pack_data;
    emit_word.bytes_m1 = 3'(pack_count - 4'd1);
    emit_word.status = MacOk;

    if (frame_end && split_oversize) begin
      emit = 1'b1;
      emit_word.bytes_m1 = 3'd7;
    end else if (frame_end) begin
      emit = 1'b1;
      emit_word.last = 1'b1;
      if (oversize_end) begin
        emit_word.data = pack_data | (64'(rxd) << (8 * pack_count));
        emit_word.bytes_m1 = pack_count[2:0];
      end else if (pack_count == '0) begin
        emit_word.empty = 1'b1;
        emit_word.bytes_m1 = '0;
      end
      if (error_seen || (data_byte && rx_er)) emit_word.status = MacRxError;
      else if (oversize_end) emit_word.status = MacOversize;
      else if (byte_count < MinBytes) emit_word.status = MacRunt;
      else if (!fcs_ok) emit_word.status = MacFcsError;
    end else if (data_byte && pack_count == 4'd8) begin
      emit = 1'b1;
    end
  end


  // Output queue
  rx_word_t tail_word;
  logic     push_tail;
  logic     push_abort;

  assign tail_word = '{
          first: 1'b0,
          last: 1'b1,
          empty: 1'b0,
          status: tail_error ? MacRxError : MacOversize,
          bytes_m1: 3'd0,
          data: {56'd0, tail_byte}
      };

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
    end else begin
      sof_event <= 1'b0;

      if (!link_up) begin
        state <= WaitIdle;
        abort_pending <= 1'b0;
        tail_pending <= 1'b0;
      end else begin
        unique case (state)
          WaitIdle: if (!rx_dv) state <= Idle;
          // Every byte up to the first SFD counts as preamble
          Idle: begin
            if (rx_dv) begin
              if (abort_pending) state <= WaitIdle;
              else if (rxd == Sfd) state <= Data;
              else state <= Preamble_;
            end
            preamble_error <= rx_dv && rx_er;
          end
          Preamble_: begin
            if (!rx_dv) state <= Idle;
            else if (rxd == Sfd) state <= Data;
            if (rx_er) preamble_error <= 1'b1;
          end
          Data: if (frame_end) state <= oversize_end ? WaitIdle : Idle;
          default: state <= WaitIdle;
        endcase

        // New frame
        if (frame_start) begin
          sof_event <= 1'b1;
          pack_data <= '0;
          pack_count <= '0;
          byte_count <= '0;
          first_written <= 1'b0;
          error_seen <= rx_er || (state == Preamble_ && preamble_error);
        end

        // Byte packing and checks
        if (data_byte && !frame_end) begin
          byte_count <= byte_count + 1'b1;
          crc <= crc_next;
          fcs_ok <= residue_ok;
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
            abort_first   <= emit_word.first;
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
    @(posedge rx_clk) disable iff (!rx_rst_n) fifo_valid && !fifo_word.last |-> fifo_word.status == MacOk;
  endproperty

  property p_no_event_while_down;
    @(posedge rx_clk) disable iff (!rx_rst_n) !link_up |=> !sof_event;
  endproperty

  property p_event_after_sfd;
    @(posedge rx_clk) disable iff (!rx_rst_n) sof_event |-> $past(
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
