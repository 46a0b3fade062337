// XGMII receive MAC, 64-bit SDR
//
// We accept a start in lane 0 or lane 4 and take the frame bytes lane by lane up to the terminate,
// so a lane-4 start is realigned by four bytes into the 64-bit receive FIFO words. One cycle of
// look-ahead tells whether the next cycle ends the frame in lane 0, so every word knows whether it
// is the last. A start is taken in the same cycle as the end of the frame before it, which keeps
// every frame at the shortest gap. Status, backpressure, link handling and the MAC merge
// delimiters, counts and CRC context follow the GMII MAC.
module mts_xgmii_rx
  import mts_pkg::*;
  import mts_mac_pkg::*;
(
    input logic rx_clk,
    /* verilator lint_off SYNCASYNCNET */
    // The assertions' disable iff reads the reset as well, never a flop.
    input logic rx_rst_n,
    /* verilator lint_on SYNCASYNCNET */

    input logic [63:0] xgmii_rxd,
    input logic [ 7:0] xgmii_rxc,

    input logic link_up,

    output logic         fifo_valid,
    input  logic         fifo_ready,
    output mac_rx_word_t fifo_word,

    output logic     sof_event,
    output logic     sof_lane4,
    output mpacket_e sof_kind
);

  // Cycles from the cycle carrying /S/ to sof_event high, for both start lanes
  localparam int unsigned StartToEventCycles = 3;

  localparam logic [7:0] Start = 8'hFB;
  localparam logic [7:0] Terminate = 8'hFD;
  localparam logic [7:0] Idle_ = 8'h07;
  localparam logic [7:0] Preamble = PreambleOctet;
  localparam logic [LenW-1:0] MaxBytes = LenW'(MaxRxFrameBytes);
  localparam logic [LenW-1:0] MinBytes = LenW'(MinFrameBytes);

  typedef enum logic [1:0] {
    WaitIdle,
    Idle,
    Data
  } state_e;

  // Input stage and look-ahead stage
  logic [63:0] next_d;
  logic [ 7:0] next_c;
  logic [63:0] cur_d;
  logic [ 7:0] cur_c;

  always_ff @(posedge rx_clk or negedge rx_rst_n) begin
    if (!rx_rst_n) begin
      next_d <= {8{Idle_}};
      next_c <= '1;
      cur_d  <= {8{Idle_}};
      cur_c  <= '1;
    end else begin
      next_d <= xgmii_rxd;
      next_c <= xgmii_rxc;
      cur_d  <= next_d;
      cur_c  <= next_c;
    end
  end

  function automatic logic [7:0] lane(input logic [63:0] d, input int unsigned index);
    return d[8*index+:8];
  endfunction

  // Lane decode of this cycle and the next
  //
  // A frame ends at /T/, or where its /T/ was lost: before a run of IdleRun idles, or before the
  // idles (if any) that lead straight up to a /S/ in lane 0 or 4. Any other control character,
  // and a shorter run of idles, stands in place of a data byte and makes the frame a receive
  // error. lost_end[8] is the lost /T/ that ends the frame at the next cycle's lane 0.
  localparam int unsigned IdleRun = 8;
  localparam int unsigned Window = 16;

  logic              start0;
  logic              start4;
  logic              line_idle;
  logic [       3:0] end_lane;
  logic              ends_here;
  logic              ends_bad;
  logic [Window-1:0] idle_lane;
  logic [Window-1:0] start_lane;
  logic [       8:0] lost_end;
  logic              next_terminate;

  // Delimiters
  //
  // After /S/ and five 0x55 octets come two octets: 0x55 and the SFD or SMD, or SMD-C and its
  // fragment count. 0x55 and an octet that is no delimiter is an unknown SMD, and anything else
  // is no start at all, as without preemption.
  typedef struct packed {
    logic found;
    mm_rx_side_t side;
  } delimiter_t;

  function automatic delimiter_t decode(input logic [7:0] octet7, input logic [7:0] octet8);
    delimiter_t result;
    result = '0;
    result.side.kind = MpUnknown;
    if (octet7 == Preamble) begin
      result.found = octet8 != Preamble;
      if (octet8 == SmdExpress) result.side.kind = MpExpress;
      if (octet8 == SmdVerify) result.side.kind = MpVerify;
      if (octet8 == SmdRespond) result.side.kind = MpRespond;
      for (int i = 0; i < 4; i++) begin
        if (octet8 == SmdStart[i]) begin
          result.side.kind = MpStart;
          result.side.frame_count = 2'(i);
        end
      end
    end else begin
      for (int i = 0; i < 4; i++) begin
        if (octet7 == SmdContinue[i]) begin
          result.found = 1'b1;
          result.side.kind = MpContinue;
          result.side.frame_count = 2'(i);
        end
        if (octet8 == FragCount[i]) begin
          result.side.frag_count = 2'(i);
          result.side.frag_count_ok = 1'b1;
        end
      end
    end
    return result;
  endfunction

  delimiter_t delimiter0;
  delimiter_t delimiter4;

  assign delimiter0 = decode(lane(cur_d, 6), lane(cur_d, 7));
  assign delimiter4 = decode(lane(next_d, 2), lane(next_d, 3));

  assign start0 = cur_c == 8'h01 && lane(
      cur_d, 0
  ) == Start && cur_d[47:8] == {5{Preamble}} && delimiter0.found;
  assign start4 = cur_c[7:4] == 4'h1 && lane(
      cur_d, 4
  ) == Start && cur_d[63:40] == {3{Preamble}} && next_c[3:0] == 4'h0 &&
      next_d[15:0] == {2{Preamble}} && delimiter4.found;

  always_comb begin
    for (int i = 0; i < 8; i++) begin
      idle_lane[i]    = cur_c[i] && lane(cur_d, i) == Idle_;
      idle_lane[i+8]  = next_c[i] && lane(next_d, i) == Idle_;
      start_lane[i]   = i % 4 == 0 && cur_c[i] && lane(cur_d, i) == Start;
      start_lane[i+8] = i % 4 == 0 && next_c[i] && lane(next_d, i) == Start;
    end
  end

  always_comb begin : lost_terminate
    logic idles_so_far;
    for (int i = 0; i <= 8; i++) begin
      lost_end[i]  = &idle_lane[i+:IdleRun];
      idles_so_far = 1'b1;
      for (int j = i; j < i + int'(IdleRun); j++) begin
        if (start_lane[j] && idles_so_far) lost_end[i] = 1'b1;
        idles_so_far = idles_so_far && idle_lane[j];
      end
    end
  end

  assign next_terminate = next_c[0] && lane(next_d, 0) == Terminate;

  always_comb begin
    end_lane  = 4'd8;
    ends_bad  = 1'b0;
    line_idle = 1'b0;
    for (int i = 7; i >= 0; i--) begin
      if (cur_c[i] && lane(cur_d, i) == Terminate) begin
        end_lane = 4'(i);
        ends_bad = 1'b0;
      end else if (lost_end[i]) begin
        end_lane = 4'(i);
        ends_bad = 1'b1;
      end
    end
    for (int i = 0; i < 8; i++) begin
      if (cur_c[i] && (lane(cur_d, i) == Terminate || lane(cur_d, i) == Idle_)) line_idle = 1'b1;
    end
  end

  assign ends_here = end_lane != 4'd8;

  // Frame state
  state_e                  state;
  logic                    lane4_first;
  logic         [    63:0] acc;
  logic         [     2:0] acc_count;
  logic         [LenW-1:0] byte_count;
  logic                    first_written;
  logic                    error_seen;
  logic         [    31:0] crc;
  logic                    abort_pending;
  logic                    abort_first;
  logic                    spill_pending;
  mac_rx_word_t            spill_word;
  mm_rx_side_t             side;
  logic                    continuing;
  logic         [    31:0] last_octets;
  logic         [    31:0] pre_crc;

  // Bytes of this cycle, low lanes first
  logic         [    63:0] chunk;
  logic         [     3:0] chunk_count;
  logic                    frame_end;
  logic                    oversize_end;
  logic         [LenW-1:0] total_bytes;

  logic                    lookahead_end;
  logic                    end_bad;
  logic                    error_lane;

  assign lookahead_end = !ends_here && (next_terminate || lost_end[8]);

  always_comb begin
    chunk = lane4_first ? {32'd0, cur_d[63:32]} : cur_d;
    chunk_count = (ends_here ? end_lane : 4'd8) - (lane4_first ? 4'd4 : 4'd0);
    frame_end = ends_here || lookahead_end;
    end_bad = ends_here ? ends_bad : !next_terminate;
    total_bytes = byte_count + LenW'(chunk_count);
    oversize_end = total_bytes > MaxBytes;
    if (oversize_end) begin
      chunk_count = 4'(MaxBytes + 1'b1 - byte_count);
      frame_end   = 1'b1;
    end

    // Only the bytes kept count, so nothing after an oversize cut makes a receive error
    error_lane = 1'b0;
    for (int i = 0; i < 8; i++) begin
      if (cur_c[i] && 4'(i) < (lane4_first ? 4'd4 : 4'd0) + chunk_count) error_lane = 1'b1;
    end
  end

  logic [31:0] crc_next;
  logic        residue_ok;

  mts_crc32 u_crc (
      .crc_in    (crc),
      .start     (byte_count == '0 && !continuing),
      .data      (chunk),
      .count     (chunk_count),
      .crc_out   (crc_next),
      /* verilator lint_off PINCONNECTEMPTY */
      // Receive checks the residue only, so the FCS output stays open.
      .fcs       (),
      /* verilator lint_on PINCONNECTEMPTY */
      .residue_ok(residue_ok)
  );

  // The last four octets up to this cycle, and the CRC register before a good mCRC
  logic [95:0] octet_window;
  logic [31:0] last_octets_next;
  logic        mcrc_end;

  assign octet_window = {chunk, last_octets};

  always_comb begin
    last_octets_next = last_octets;
    for (int n = 1; n <= 8; n++) begin
      if (chunk_count == 4'(n)) last_octets_next = octet_window[8*n+:32];
    end
  end
  assign mcrc_end = frame_end && !oversize_end && crc_next == McrcResidue &&
      total_bytes >= LenW'(McrcBytes);

  logic keep_context;

  assign keep_context = state == Data && mcrc_end &&
      (side.kind == MpStart || side.kind == MpContinue);

  // Packing
  logic                 in_data;
  logic         [127:0] combined;
  logic         [  3:0] combined_count;
  logic                 emit;
  logic                 emit_spill;
  mac_rx_word_t         emit_word;
  mac_rx_word_t         tail_word;
  mac_status_e          status;

  assign in_data = state == Data;
  assign combined = {64'd0, acc} | ({64'd0, chunk} << (8 * acc_count));
  assign combined_count = {1'b0, acc_count} + chunk_count;

  always_comb begin
    if (error_seen || error_lane || (frame_end && !oversize_end && end_bad)) status = MacRxError;
    else if (oversize_end) status = MacOversize;
    else if (total_bytes < MinBytes) status = MacRunt;
    else if (!residue_ok) status = MacFcsError;
    else status = MacOk;
  end

  always_comb begin
    emit = 1'b0;
    emit_spill = 1'b0;
    emit_word = '0;
    emit_word.side = side;
    emit_word.word.first = !first_written;
    emit_word.word.data = combined[63:0];
    emit_word.word.bytes_m1 = 3'd7;
    emit_word.word.status = MacOk;
    tail_word = '0;
    tail_word.side = side;
    tail_word.side.fcs_ok = !oversize_end && residue_ok;
    tail_word.side.mcrc_ok = mcrc_end;
    tail_word.word.last = 1'b1;
    tail_word.word.data = combined[127:64];
    tail_word.word.bytes_m1 = 3'(combined_count - 4'd9);
    tail_word.word.status = status;
    if (in_data) begin
      if (frame_end) begin
        emit = 1'b1;
        if (combined_count > 4'd8) begin
          emit_spill = 1'b1;
        end else begin
          emit_word.side = tail_word.side;
          emit_word.word.last = 1'b1;
          emit_word.word.status = status;
          emit_word.word.empty = combined_count == '0;
          emit_word.word.bytes_m1 = combined_count == '0 ? 3'd0 : 3'(combined_count - 4'd1);
        end
      end else if (combined_count >= 4'd8) begin
        emit = 1'b1;
      end
    end
  end

  // Output queue
  logic overflow;
  logic push_spill;
  logic push_abort;

  mts_rx_queue u_queue (
      .rx_clk       (rx_clk),
      .rx_rst_n     (rx_rst_n),
      .link_up      (link_up),
      .emit         (emit),
      .emit_word    (emit_word),
      .tail_pending (spill_pending),
      .tail_word    (spill_word),
      .abort_pending(abort_pending),
      .abort_first  (abort_first),
      .abort_side   (side),
      .overflow     (overflow),
      .push_tail    (push_spill),
      .push_abort   (push_abort),
      .fifo_valid   (fifo_valid),
      .fifo_ready   (fifo_ready),
      .fifo_word    (fifo_word)
  );

  // New frame
  //
  // A start is refused in the cycle right after a start, which only a frame of at most four bytes
  // without a gap can bring. That keeps the start events two cycles apart for the clock crossing.
  logic        start_taken;
  logic        start_blocked;
  mm_rx_side_t start_side;

  assign start_side = start4 ? delimiter4.side : delimiter0.side;

  assign start_taken = (start0 || start4) && state != WaitIdle && !start_blocked &&
      !abort_pending && !overflow;

  // Frame state machine
  always_ff @(posedge rx_clk or negedge rx_rst_n) begin
    if (!rx_rst_n) begin
      state <= WaitIdle;
      lane4_first <= 1'b0;
      acc <= '0;
      acc_count <= '0;
      byte_count <= '0;
      first_written <= 1'b0;
      error_seen <= 1'b0;
      crc <= '0;
      abort_pending <= 1'b0;
      abort_first <= 1'b0;
      spill_pending <= 1'b0;
      spill_word <= '0;
      start_blocked <= 1'b0;
      sof_event <= 1'b0;
      sof_lane4 <= 1'b0;
      sof_kind <= MpExpress;
      side <= '0;
      continuing <= 1'b0;
      last_octets <= '0;
      pre_crc <= '0;
    end else begin
      sof_event <= 1'b0;
      start_blocked <= 1'b0;

      if (!link_up) begin
        state <= WaitIdle;
        abort_pending <= 1'b0;
        spill_pending <= 1'b0;
        lane4_first <= 1'b0;
      end else begin
        unique case (state)
          WaitIdle: if (line_idle) state <= Idle;
          Idle: ;
          Data: begin
            lane4_first <= 1'b0;
            byte_count <= total_bytes;
            crc <= crc_next;
            last_octets <= last_octets_next;
            if (keep_context) pre_crc <= last_octets_next ^ McrcRestoreMask;
            if (error_lane) error_seen <= 1'b1;
            acc <= combined_count >= 4'd8 ? combined[127:64] : combined[63:0];
            acc_count <= combined_count[2:0];
            if (frame_end) state <= Idle;
          end
          default: state <= WaitIdle;
        endcase

        // Writes, or the abort when the queue is still full
        if (overflow) begin
          if (!abort_pending) begin
            abort_pending <= 1'b1;
            abort_first   <= emit_word.word.first;
          end
          if (!frame_end) state <= Idle;
        end else if (emit) begin
          first_written <= 1'b1;
          if (emit_spill) begin
            spill_pending <= 1'b1;
            spill_word <= tail_word;
          end
        end
        if (push_spill) spill_pending <= 1'b0;
        if (push_abort) abort_pending <= 1'b0;

        // Last so that it wins over the end of the frame before
        if (start_taken) begin
          state <= Data;
          sof_event <= 1'b1;
          sof_lane4 <= start4;
          sof_kind <= start_side.kind;
          side <= start_side;
          continuing <= start_side.kind == MpContinue;
          // A continuation right behind the fragment that ends in this cycle takes its new CRC
          if (start_side.kind == MpContinue) begin
            crc <= keep_context ? last_octets_next ^ McrcRestoreMask : pre_crc;
          end
          lane4_first <= start4;
          acc <= '0;
          acc_count <= '0;
          byte_count <= '0;
          first_written <= 1'b0;
          error_seen <= 1'b0;
          start_blocked <= 1'b1;
        end
      end
    end
  end

`ifndef SYNTHESIS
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

  property p_event_after_start;
    @(posedge rx_clk) disable iff (!rx_rst_n) sof_event |-> $past(
        xgmii_rxc[0] || xgmii_rxc[4], StartToEventCycles
    );
  endproperty

  a_valid_held :
  assert property (p_valid_held);
  a_word_stable :
  assert property (p_word_stable);
  a_status_on_last :
  assert property (p_status_on_last);
  // Start events stay two cycles apart
  property p_events_apart;
    @(posedge rx_clk) disable iff (!rx_rst_n) sof_event |=> !sof_event;
  endproperty

  a_event_after_start :
  assert property (p_event_after_start);
  a_events_apart :
  assert property (p_events_apart);
`endif

endmodule
