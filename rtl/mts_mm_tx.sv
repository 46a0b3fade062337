// Transmit half of the MAC merge sublayer, one per port
//
// We own the line: both editors ask to start a frame, and we grant in the port's commit order so
// that the frame's first word reaches the MAC exactly PATH_CYCLES after the grant, when the line is
// free. A model of the line (free_count) says when the MAC can take the next first word. While
// preemption is active, an express request cuts the preemptible fragment on the line at the
// latest octet that keeps the express grant on time, within the size rules, and the rest of the
// frame resumes as a continuation once no express frame waits. A preemptible frame can be granted
// while the one before is still on the line, so waiting frames leave back to back. Verify and
// respond mPackets are made here and go out only between frames.
module mts_mm_tx
  import mts_pkg::*;
  import mts_mac_pkg::*;
#(
    parameter bit          XGMII       = 1'b0,
    parameter int unsigned PATH_CYCLES = EditPathCycles
) (
    input logic tx_clk,
    /* verilator lint_off SYNCASYNCNET */
    // The assertions' disable iff reads the reset as well, never a flop.
    input logic tx_rst_n,
    /* verilator lint_on SYNCASYNCNET */

    input logic link_up,

    // Configuration held in this domain, synchronized hold, mPackets seen by the receive half
    // and the link of their crossing, which is down while the receive domain is in reset
    input mm_cfg_t cfg,
    input logic    hold,
    input logic    verify_seen,
    input logic    respond_seen,
    input logic    rx_link_up,

    // Express editor: start request and the fixed-latency word path
    input  logic                       exp_request,
    input  logic      [CommitSeqW-1:0] exp_request_seq,
    input  logic      [      LenW-1:0] exp_request_wire,
    input  logic                       exp_idle,
    output logic                       exp_grant,
    input  logic                       exp_valid,
    input  mac_word_t                  exp_word,

    // Preemptible editor: start request and the word path, pulled by us
    input  logic                       pre_request,
    input  logic      [CommitSeqW-1:0] pre_request_seq,
    input  logic      [      LenW-1:0] pre_request_wire,
    input  logic      [      LenW-1:0] pre_request_bytes,
    input  logic                       pre_idle,
    output logic                       pre_grant,
    input  logic                       pre_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    // The editor's mPacket fields are replaced by ours, and its first flag is only checked
    input  mac_word_t                  pre_word,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                       pre_pull,

    // MAC
    output logic      mac_valid,
    input  logic      mac_ready,
    output mac_word_t mac_word,

    // To the core
    output mm_status_t                         status,
    output logic       [NumStreamsPerPort-1:0] frame_end,
    output logic                               frag_tx
);

  localparam int unsigned TimeW = LenW + 3;
  localparam int unsigned CyclesPerMs = XGMII ? 156_250 : 125_000;
  localparam int unsigned PrescaleW = $clog2(CyclesPerMs);
  localparam int unsigned VerifyWords = (VerifyDataBytes + 7) / 8;
  localparam int unsigned ExpressStream = 0;
  localparam int unsigned PreemptStream = 1;
  // Frames granted behind the preemptible frame on the line. Two cover the shortest frames on
  // XGMII, whose wire time is less than the path.
  localparam int unsigned NextDepth = 2;
  localparam int unsigned NextCountW = $clog2(NextDepth + 1);

  typedef logic signed [TimeW-1:0] time_t;

  // MAC pull to the next possible first-word pull, for an mPacket of n frame octets
  function automatic time_t wire_of(input time_t octets);
    if (XGMII) return ((octets + time_t'(McrcBytes + 12 + 7)) >>> 3) + time_t'(1);
    return octets + time_t'(8 + McrcBytes + 12);
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Settings in force, changed only between preemptible frames

  typedef enum logic [2:0] {
    PreIdle,
    PreStarting,
    PreLive,
    PrePaused
  } pre_state_e;

  pre_state_e pre_state;
  logic pre_busy;
  logic active;
  logic [1:0] frag_size;
  verify_state_e verify_state;
  logic active_target;

  assign pre_busy = pre_state != PreIdle;
  assign active_target = cfg.p_enable && (cfg.verify_disable || verify_state == VerifySucceeded);

  always_ff @(posedge tx_clk or negedge tx_rst_n) begin
    if (!tx_rst_n) begin
      active <= 1'b0;
      frag_size <= '0;
    end else if (!link_up) begin
      active <= 1'b0;
      frag_size <= '0;
    end else if (!pre_busy && !pre_grant) begin
      active <= active_target;
      frag_size <= cfg.add_frag_size;
    end
  end

  assign status = '{verify_state: verify_state, active: active, frag_size: frag_size};

  logic holding;
  assign holding = hold && active;

  // ---------------------------------------------------------------------------------------------
  // Line model and commit order

  time_t free_count;
  time_t free_load;
  logic free_set;
  logic [CommitSeqW-1:0] next_seq;
  logic exp_in_order;
  logic pre_in_order;
  logic line_soon;
  logic line_now;
  logic mpkt_start;
  logic mpkt_pending;
  logic mpkt_busy;
  logic resume;
  logic pre_start_now;
  logic [NextDepth-1:0] next_granted;
  logic pre_direct;
  logic next_push;
  logic next_pop;
  logic [NextCountW-1:0] next_free;
  logic pre_early;
  logic settings_pending;
  logic pre_ending;
  logic cut_set;

  // A request is next when it carries the next sequence number, or when the other stream holds
  // no frame at all, which keeps a source that does not number its frames going.
  assign exp_in_order = exp_request && (exp_request_seq == next_seq || pre_idle);
  assign pre_in_order = pre_request && (pre_request_seq == next_seq || exp_idle);
  assign line_soon = free_count <= time_t'(PATH_CYCLES);
  assign line_now = free_count == '0;

  // Early grant: the next preemptible frame is granted for the projected end of the one on the
  // line once only the hold could still cut that one. While a grant is held we cut nothing, because
  // the granted frame's SMD-S time is fixed and it must not start while a frame is paused. A
  // waiting mPacket or setting change still gets its gap.
  assign pre_early = (pre_state == PreStarting || pre_state == PreLive) && !cut_set
      && !next_granted[NextDepth-1] && !mpkt_pending && !settings_pending;

  assign exp_grant = link_up && exp_in_order && line_soon && !mpkt_start && !resume;
  // A waiting mPacket or setting change goes ahead of the next preemptible frame, so neither waits
  // for a run of preemptible frames to end
  assign settings_pending = active != active_target || frag_size != cfg.add_frag_size;
  assign pre_grant = link_up && pre_in_order && !exp_grant && line_soon
      && ((!pre_busy && !mpkt_pending && !settings_pending) || pre_early)
      && !holding && !mpkt_start && !resume;

  always_ff @(posedge tx_clk or negedge tx_rst_n) begin
    if (!tx_rst_n) begin
      free_count <= '0;
      next_seq   <= '0;
    end else if (!link_up) begin
      free_count <= '0;
      next_seq   <= '0;
    end else begin
      if (free_set) free_count <= free_load;
      else if (free_count != '0) free_count <= free_count - time_t'(1);
      if (exp_grant) next_seq <= exp_request_seq + 1'b1;
      else if (pre_grant) next_seq <= pre_request_seq + 1'b1;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Preemptible frame: fragments, cut and realignment

  time_t pre_wait;
  time_t frag_time;
  time_t frag_base;
  time_t frag_words;
  time_t frame_left;
  logic [1:0] frame_count;
  logic [1:0] frag_count;
  logic pre_smd_start;
  time_t cut_word;
  logic [3:0] cut_bytes;
  time_t next_wait[NextDepth];
  time_t next_bytes[NextDepth];

  // Realigner: bytes taken from the editor and not yet handed to the MAC
  logic [127:0] acc;
  logic [4:0] acc_count;
  logic acc_done;
  logic acc_abort;

  logic need_input;
  logic [127:0] comb;
  logic [4:0] comb_count;
  logic comb_last;
  logic comb_abort;
  logic [4:0] out_bytes;
  logic out_last;
  logic cut_here;
  logic cut_abort;
  logic out_cut;
  logic pre_available;
  mac_word_t pre_out;

  assign need_input = !acc_done && acc_count < 5'd8;
  assign pre_available = !need_input || pre_valid;

  always_comb begin
    logic [4:0] in_bytes;
    in_bytes = pre_word.last ? {2'd0, pre_word.bytes_m1} + 5'd1 : 5'd8;
    comb = acc;
    comb_count = acc_count;
    comb_last = acc_done;
    comb_abort = acc_abort;
    // Bytes past the count are masked, since a cut or a short last word leaves stale ones
    comb = acc & ~({128{1'b1}} << (8 * acc_count));
    if (need_input) begin
      comb = comb | (({64'd0, pre_word.data} & ~({128{1'b1}} << (8 * in_bytes))) << (8 * acc_count));
      comb_count = acc_count + in_bytes;
      comb_last = pre_word.last;
      comb_abort = pre_word.aborted;
    end
    // A flush-cut copy whose end falls in its cut word ends there, aborted, at its end or the cut,
    // whichever comes first. Cutting it would leave a runt continuation, and sending the whole
    // word could end it later than the line model has promised to the express grant.
    cut_here  = cut_set && frag_words == cut_word;
    // After an earlier cut the realigner can hold more than a word, so the end lies in the cut
    // word only when the combined count fits in it
    cut_abort = cut_here && comb_last && comb_abort && comb_count <= 5'd8;
    out_cut   = cut_here && !cut_abort;
    out_last  = cut_here || (comb_last && comb_count <= 5'd8);
    if (out_cut || (cut_abort && {1'b0, cut_bytes} < comb_count)) out_bytes = {1'b0, cut_bytes};
    else if (out_last) out_bytes = comb_count;
    else out_bytes = 5'd8;

    pre_out = '0;
    pre_out.first = pre_state != PreLive;
    pre_out.last = out_last;
    pre_out.bytes_m1 = 3'(out_bytes - 5'd1);
    pre_out.data = comb[63:0];
    pre_out.aborted = out_last && !out_cut && comb_abort;
    pre_out.mcrc = out_cut;
    pre_out.kind = pre_state == PrePaused ? MpContinue : pre_smd_start ? MpStart : MpExpress;
    pre_out.frame_count = frame_count;
    pre_out.frag_count = frag_count;
  end

  // Cut: the latest octet whose fragment end frees the line for an express grant next cycle, or
  // the first allowed octet under a hold, and none if the size rules leave no octet.
  time_t min_fragment;
  time_t words_after;
  time_t cut_min;
  time_t cut_max;
  time_t cut_late;
  time_t cut_at;
  time_t cut_at_word;
  time_t cut_free;
  logic  cut_wanted;
  logic  cut_allowed;
  logic  pre_take;

  assign pre_take = mac_valid && mac_ready && !exp_valid && !mpkt_start && !mpkt_busy
      && (pre_state == PreLive || pre_start_now || resume);
  assign min_fragment = time_t'(FragUnitBytes) * (time_t'(frag_size) + time_t'(1))
      - time_t'(McrcBytes);
  assign words_after = frag_words + time_t'(pre_take);
  assign cut_min = min_fragment > (words_after <<< 3) ? min_fragment
      : (words_after <<< 3) + time_t'(1);
  assign cut_max = frag_base - time_t'(MinRemainderBytes);
  assign cut_wanted = active && !cut_set && !exp_grant && !pre_grant && next_granted == '0
      && (pre_state == PreStarting || pre_state == PreLive) && (exp_in_order || hold);
  assign cut_allowed = cut_min <= cut_max;

  always_comb begin
    time_t late;
    if (XGMII) late = (frag_time - time_t'(2)) <<< 3;
    else late = frag_time - time_t'(23);
    if (hold) late = '0;
    cut_late = late;
    cut_at   = cut_late > cut_min ? cut_late : cut_min;
    if (XGMII && !hold) cut_at = (cut_at + time_t'(7)) & ~time_t'(7);
    if (cut_at > cut_max) cut_at = cut_max;
    cut_at_word = (cut_at - time_t'(1)) >>> 3;
    if (XGMII) cut_free = time_t'(PATH_CYCLES) - frag_time + cut_at_word + time_t'(4);
    else cut_free = time_t'(PATH_CYCLES) - frag_time + cut_at + time_t'(8 + 16);
  end

  // Resume once the line is free and no express frame is next. A waiting verify or respond
  // mPacket goes only after the whole frame.
  assign resume = link_up && pre_state == PrePaused && line_now && !exp_in_order && !holding
      && pre_available && !mpkt_busy;

  assign pre_start_now = pre_state == PreStarting && pre_wait == '0;

  assign pre_pull = pre_take && need_input;
  assign pre_ending = pre_take && out_last && !out_cut;
  assign next_pop = pre_ending && next_granted[0];
  assign pre_direct = pre_grant && (!pre_busy || (pre_ending && !next_granted[0]));
  assign next_push = pre_grant && !pre_direct;

  // Entry that a pushed grant takes, after the shift of a pop
  always_comb begin
    next_free = '0;
    for (int i = 0; i < NextDepth; i++) if (next_granted[i]) next_free = NextCountW'(i + 1);
    if (next_pop) next_free = next_free - 1'b1;
  end

  always_ff @(posedge tx_clk or negedge tx_rst_n) begin
    if (!tx_rst_n) begin
      pre_state <= PreIdle;
      pre_wait <= '0;
      frag_time <= '0;
      frag_base <= '0;
      frag_words <= '0;
      frame_left <= '0;
      frame_count <= '0;
      frag_count <= '0;
      pre_smd_start <= 1'b0;
      cut_set <= 1'b0;
      cut_word <= '0;
      cut_bytes <= '0;
      next_granted <= '0;
      next_wait <= '{default: '0};
      next_bytes <= '{default: '0};
      acc <= '0;
      acc_count <= '0;
      acc_done <= 1'b0;
      acc_abort <= 1'b0;
    end else if (!link_up) begin
      // A core reset drops the frame under way exactly as a transmit reset does, so nothing of
      // it (held octets, cut, pause or counts) can reach the line inside a later frame.
      pre_state <= PreIdle;
      pre_wait <= '0;
      frag_time <= '0;
      frag_base <= '0;
      frag_words <= '0;
      frame_left <= '0;
      frame_count <= '0;
      frag_count <= '0;
      pre_smd_start <= 1'b0;
      cut_set <= 1'b0;
      cut_word <= '0;
      cut_bytes <= '0;
      next_granted <= '0;
      next_wait <= '{default: '0};
      next_bytes <= '{default: '0};
      acc <= '0;
      acc_count <= '0;
      acc_done <= 1'b0;
      acc_abort <= 1'b0;
    end else begin
      if (pre_wait != '0) pre_wait <= pre_wait - time_t'(1);
      for (int i = 0; i < NextDepth; i++) begin
        if (next_wait[i] != '0) next_wait[i] <= next_wait[i] - time_t'(1);
      end
      if (frag_time < time_t'(2 ** (TimeW - 2))) frag_time <= frag_time + time_t'(1);

      // Held grants, oldest in entry 0. A push never finds the last entry taken.
      if (next_pop) begin
        for (int i = 0; i < NextDepth - 1; i++) begin
          next_granted[i] <= next_granted[i+1];
          next_wait[i] <= next_wait[i+1] - time_t'(next_wait[i+1] != '0);
          next_bytes[i] <= next_bytes[i+1];
        end
        next_granted[NextDepth-1] <= 1'b0;
      end
      for (int i = 0; i < NextDepth; i++) begin
        if (next_push && next_free == NextCountW'(i)) begin
          next_granted[i] <= 1'b1;
          next_wait[i] <= time_t'(PATH_CYCLES - 1);
          next_bytes[i] <= time_t'(pre_request_bytes);
        end
      end

      if (cut_wanted && cut_allowed) begin
        cut_set   <= 1'b1;
        cut_word  <= cut_at_word;
        cut_bytes <= 4'(cut_at - (cut_at_word <<< 3));
      end

      if (pre_take) begin
        acc <= comb >> (8 * out_bytes);
        acc_count <= comb_count - out_bytes;
        acc_done <= comb_last;
        acc_abort <= comb_abort;
        frame_left <= frame_left - time_t'(out_bytes);
        frag_words <= frag_words + time_t'(1);
        if (pre_state != PreLive) pre_state <= PreLive;
        if (resume) frag_time <= time_t'(PATH_CYCLES + 1);
        if (out_cut) begin
          pre_state <= PrePaused;
          cut_set <= 1'b0;
          frag_words <= '0;
          frag_base <= frame_left - time_t'(out_bytes);
        end else if (out_last) begin
          pre_state <= PreIdle;
          cut_set   <= 1'b0;
          if (pre_smd_start) frame_count <= frame_count + 2'd1;
        end
        if (resume) frag_count <= frag_count + 2'd1;
      end

      // New frame, from a grant now or from one held for the end of the frame before. The held
      // grant keeps its timing, so frag_time still counts from the grant.
      if (pre_direct) begin
        pre_state  <= PreStarting;
        pre_wait   <= time_t'(PATH_CYCLES - 1);
        frag_time  <= time_t'(1);
        frag_base  <= time_t'(pre_request_bytes);
        frame_left <= time_t'(pre_request_bytes);
      end else if (next_pop) begin
        pre_state  <= PreStarting;
        pre_wait   <= next_wait[0] - time_t'(1);
        frag_time  <= time_t'(PATH_CYCLES) - next_wait[0] + time_t'(1);
        frag_base  <= next_bytes[0];
        frame_left <= next_bytes[0];
      end
      if (pre_direct || next_pop) begin
        frag_words <= '0;
        frag_count <= '0;
        pre_smd_start <= active;
        cut_set <= 1'b0;
        acc <= '0;
        acc_count <= '0;
        acc_done <= 1'b0;
        acc_abort <= 1'b0;
      end
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Verify and respond

  logic [1:0] attempts;
  logic [PrescaleW-1:0] prescale;
  logic [VerifyTimeW-1:0] elapsed_ms;
  logic timing;
  logic timer_done;
  logic verify_pending;
  logic [1:0] respond_pending;
  logic mpkt_respond;
  logic [3:0] mpkt_index;
  logic last_p_enable;
  logic last_verify_disable;
  logic restart;

  assign timer_done = timing && elapsed_ms >= cfg.verify_time_ms;
  assign mpkt_pending = verify_pending || respond_pending != '0;
  assign mpkt_start = link_up && mpkt_pending && !mpkt_busy && line_now && !pre_busy;
  assign restart = last_p_enable && !cfg.p_enable || last_verify_disable != cfg.verify_disable;

  logic respond_add;
  logic respond_take;

  assign respond_add  = verify_seen && cfg.p_enable;
  assign respond_take = mpkt_start && respond_pending != '0;

  always_ff @(posedge tx_clk or negedge tx_rst_n) begin
    if (!tx_rst_n) begin
      verify_state <= VerifyInitial;
      attempts <= '0;
      prescale <= '0;
      elapsed_ms <= '0;
      timing <= 1'b0;
      verify_pending <= 1'b0;
      respond_pending <= '0;
      mpkt_busy <= 1'b0;
      mpkt_respond <= 1'b0;
      mpkt_index <= '0;
      last_p_enable <= 1'b0;
      last_verify_disable <= 1'b0;
    end else if (!link_up) begin
      verify_state <= VerifyInitial;
      attempts <= '0;
      prescale <= '0;
      elapsed_ms <= '0;
      timing <= 1'b0;
      verify_pending <= 1'b0;
      respond_pending <= '0;
      mpkt_busy <= 1'b0;
      mpkt_respond <= 1'b0;
      mpkt_index <= '0;
      last_p_enable <= 1'b0;
      last_verify_disable <= 1'b0;
    end else begin
      last_p_enable <= cfg.p_enable;
      last_verify_disable <= cfg.verify_disable;

      // Verify time in ms of transmit cycles
      if (timing) begin
        if (prescale == PrescaleW'(CyclesPerMs - 1)) begin
          prescale   <= '0;
          elapsed_ms <= elapsed_ms + 1'b1;
        end else begin
          prescale <= prescale + 1'b1;
        end
      end

      // A receive reset restarts verification too. We wait in INITIAL until the receive side is
      // back, because a respond could not reach us before.
      if (cfg.verify_disable) begin
        verify_state <= VerifyDisabled;
        verify_pending <= 1'b0;
        timing <= 1'b0;
      end else if (restart || !rx_link_up) begin
        verify_state <= VerifyInitial;
        verify_pending <= 1'b0;
        timing <= 1'b0;
      end else begin
        unique case (verify_state)
          VerifyDisabled: verify_state <= VerifyInitial;
          VerifyInitial: begin
            if (cfg.p_enable) begin
              verify_state <= VerifyVerifying;
              verify_pending <= 1'b1;
              attempts <= '0;
            end
          end
          VerifyVerifying: begin
            if (respond_seen) begin
              verify_state <= VerifySucceeded;
              verify_pending <= 1'b0;
              timing <= 1'b0;
            end else if (timer_done) begin
              timing <= 1'b0;
              if (attempts == 2'(VerifyLimit)) verify_state <= VerifyFailed;
              else verify_pending <= 1'b1;
            end
          end
          default: ;
        endcase
      end

      if (respond_add && !respond_take && respond_pending != '1) begin
        respond_pending <= respond_pending + 1'b1;
      end else if (respond_take && !respond_add) begin
        respond_pending <= respond_pending - 1'b1;
      end

      // Respond first, then verify; the verify timer runs from the mPacket's start
      if (mpkt_start) begin
        mpkt_busy <= 1'b1;
        mpkt_index <= 4'd1;
        mpkt_respond <= respond_pending != '0;
        if (respond_pending == '0) begin
          verify_pending <= 1'b0;
          attempts <= attempts + 1'b1;
          timing <= 1'b1;
          prescale <= '0;
          elapsed_ms <= '0;
        end
      end else if (mpkt_busy && mac_ready && !exp_valid) begin
        mpkt_index <= mpkt_index + 1'b1;
        if (mpkt_index == 4'(VerifyWords - 1)) mpkt_busy <= 1'b0;
      end
    end
  end

  mac_word_t mpkt_word;

  always_comb begin
    mpkt_word = '0;
    mpkt_word.first = mpkt_start;
    mpkt_word.last = !mpkt_start && mpkt_index == 4'(VerifyWords - 1);
    mpkt_word.bytes_m1 = mpkt_word.last ? 3'((VerifyDataBytes - 1) % 8) : 3'd7;
    mpkt_word.mcrc = mpkt_word.last;
    mpkt_word.kind = (mpkt_start ? respond_pending != '0 : mpkt_respond) ? MpRespond : MpVerify;
  end

  // ---------------------------------------------------------------------------------------------
  // Line

  always_comb begin
    free_set  = 1'b0;
    free_load = '0;
    if (exp_grant) begin
      free_set  = 1'b1;
      free_load = time_t'(PATH_CYCLES) + time_t'(exp_request_wire) - time_t'(1);
    end else if (pre_grant) begin
      free_set  = 1'b1;
      free_load = time_t'(PATH_CYCLES) + time_t'(pre_request_wire) - time_t'(1);
    end else if (mpkt_start) begin
      free_set  = 1'b1;
      free_load = wire_of(time_t'(VerifyDataBytes)) - time_t'(1);
    end else if (resume) begin
      free_set  = 1'b1;
      free_load = wire_of(frame_left) - time_t'(1);
    end else if (cut_wanted && cut_allowed) begin
      free_set  = 1'b1;
      free_load = cut_free - time_t'(1);
    end
  end

  always_comb begin
    mac_valid = 1'b0;
    mac_word  = '0;
    if (exp_valid) begin
      mac_valid = 1'b1;
      mac_word  = exp_word;
    end else if (mpkt_start || mpkt_busy) begin
      mac_valid = 1'b1;
      mac_word  = mpkt_word;
    end else if (pre_start_now || resume || (pre_state == PreLive && pre_available)) begin
      mac_valid = 1'b1;
      mac_word  = pre_out;
    end
  end

  assign frame_end[ExpressStream] = link_up && exp_valid && mac_ready && exp_word.last;
  assign frame_end[PreemptStream] = pre_ending;
  assign frag_tx = pre_take && resume;

`ifndef SYNTHESIS
  // Frames start in commit order
  property p_grant_in_order;
    @(posedge tx_clk) disable iff (!tx_rst_n || !link_up)
      exp_grant |-> exp_request_seq == next_seq || pre_idle;
  endproperty

  property p_pre_grant_in_order;
    @(posedge tx_clk) disable iff (!tx_rst_n || !link_up)
      pre_grant |-> pre_request_seq == next_seq || exp_idle;
  endproperty

  // Every first word finds the MAC idle, and only one source drives it
  property p_first_taken;
    @(posedge tx_clk) disable iff (!tx_rst_n || !link_up) mac_valid && mac_word.first |-> mac_ready;
  endproperty

  property p_one_source;
    @(posedge tx_clk) disable iff (!tx_rst_n || !link_up)
      exp_valid |-> !mpkt_start && !mpkt_busy && !pre_start_now && !resume
          && !(pre_state == PreLive && pre_available);
  endproperty

  // A cut leaves a full fragment and a full remainder
  property p_cut_sizes;
    @(posedge tx_clk) disable iff (!tx_rst_n || !link_up)
      pre_take && out_cut |-> (frag_words <<< 3) + time_t'(cut_bytes) >= min_fragment
          && frame_left - time_t'(out_bytes) >= time_t'(MinRemainderBytes);
  endproperty

  // A chosen cut lies ahead in the frame on the line, and never in the last word of a good frame
  property p_cut_in_frame;
    @(posedge tx_clk) disable iff (!tx_rst_n || !link_up)
      cut_set |-> (pre_state == PreStarting || pre_state == PreLive) && cut_word >= frag_words;
  endproperty

  property p_cut_before_end;
    @(posedge tx_clk) disable iff (!tx_rst_n || !link_up)
      pre_take && cut_here && comb_last |-> comb_abort;
  endproperty

  // No preemptible start or continuation while held and active
  property p_hold_respected;
    @(posedge tx_clk) disable iff (!tx_rst_n || !link_up) holding |-> !pre_grant && !resume;
  endproperty

  // Verification waits in INITIAL while the receive domain is down
  property p_verify_waits_for_receive;
    @(posedge tx_clk) disable iff (!tx_rst_n || !link_up)
      !rx_link_up |=> verify_state == VerifyInitial || verify_state == VerifyDisabled;
  endproperty

  // The editor's word is there whenever the MAC takes one
  property p_pre_no_underrun;
    @(posedge tx_clk) disable iff (!tx_rst_n || !link_up) pre_take |-> pre_available;
  endproperty

  // A frame's first word on the MAC side is the first word that its editor offered after the
  // grant, with no octet held over from an earlier frame, and it leaves exactly PATH_CYCLES after
  // the grant, also when the grant came while the frame before was on the line
  function automatic logic [63:0] byte_mask(input logic [2:0] bytes_m1);
    logic [63:0] mask;
    for (int i = 0; i < 8; i++) mask[8*i+:8] = 3'(i) <= bytes_m1 ? 8'hFF : 8'h00;
    return mask;
  endfunction

  logic [2:0] first_bytes_m1;
  logic [63:0] first_mask;
  logic first_data_same;
  assign first_bytes_m1 = pre_word.last ? pre_word.bytes_m1 : 3'd7;
  assign first_mask = byte_mask(first_bytes_m1);
  assign first_data_same = ((mac_word.data ^ pre_word.data) & first_mask) == '0;

  property p_exp_first_word;
    @(posedge tx_clk) disable iff (!tx_rst_n || !link_up)
      exp_grant |-> ##PATH_CYCLES exp_valid && exp_word.first && mac_word == exp_word;
  endproperty

  property p_pre_first_word;
    @(posedge tx_clk) disable iff (!tx_rst_n || !link_up)
      pre_grant |-> ##PATH_CYCLES pre_take && pre_pull && pre_word.first && acc_count == '0
          && !acc_done && mac_word.first && mac_word.bytes_m1 == first_bytes_m1
          && first_data_same;
  endproperty

  // Grants of the last PATH_CYCLES cycles, newest in bit 0
  logic [PATH_CYCLES-1:0] grant_history;

  always_ff @(posedge tx_clk or negedge tx_rst_n) begin
    if (!tx_rst_n) grant_history <= '0;
    else if (!link_up) grant_history <= '0;
    else grant_history <= {grant_history[PATH_CYCLES-2:0], pre_grant};
  end

  property p_pre_first_only_at_start;
    @(posedge tx_clk) disable iff (!tx_rst_n || !link_up)
      pre_pull && pre_word.first |-> grant_history[PATH_CYCLES-1];
  endproperty

  // A frame granted ahead of the end of the one before finds that one ended, never cut, by its
  // start, so no start overtakes a paused frame
  property p_next_in_time;
    @(posedge tx_clk) disable iff (!tx_rst_n || !link_up) next_granted[0] |-> next_wait[0] != '0;
  endproperty

  property p_next_uncut;
    @(posedge tx_clk) disable iff (!tx_rst_n || !link_up)
      next_granted != '0 |-> !cut_set && (pre_state == PreStarting || pre_state == PreLive);
  endproperty

  property p_next_room;
    @(posedge tx_clk) disable iff (!tx_rst_n || !link_up) next_push |-> !next_granted[NextDepth-1];
  endproperty

  a_exp_first_word :
  assert property (p_exp_first_word);
  a_pre_first_word :
  assert property (p_pre_first_word);
  a_pre_first_only_at_start :
  assert property (p_pre_first_only_at_start);
  a_next_in_time :
  assert property (p_next_in_time);
  a_next_uncut :
  assert property (p_next_uncut);
  a_next_room :
  assert property (p_next_room);
  a_grant_in_order :
  assert property (p_grant_in_order);
  a_pre_grant_in_order :
  assert property (p_pre_grant_in_order);
  a_first_taken :
  assert property (p_first_taken);
  a_one_source :
  assert property (p_one_source);
  a_cut_sizes :
  assert property (p_cut_sizes);
  a_cut_in_frame :
  assert property (p_cut_in_frame);
  a_cut_before_end :
  assert property (p_cut_before_end);
  a_hold_respected :
  assert property (p_hold_respected);
  a_pre_no_underrun :
  assert property (p_pre_no_underrun);
  a_verify_waits_for_receive :
  assert property (p_verify_waits_for_receive);
`endif

endmodule
