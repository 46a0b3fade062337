// Receive side of the MAC merge sublayer
//
// We take the receive MAC's mPackets in order and steer each one at its first word: express
// frames go straight to the express FIFO, fragments of the preemptible frame go through a byte
// repacker into the preemptible FIFO, and verify and respond mPackets go to a check. The repacker
// holds back the last four octets of every fragment until its end tells whether they are an mCRC
// (dropped, the frame goes on) or the FCS (kept, the frame ends). An ended frame moves to a
// closing buffer that drains ahead of the next frame, so the next mPacket never waits for it.
// Each mPacket is judged with the pEnable that was in force at its start event. Every last word
// carries the number of frame ends of the other stream before it, so the core takes the ends of
// both streams in the order in which they ended here.
module mts_mm_rx
  import mts_pkg::*;
  import mts_mac_pkg::*;
(
    input logic rx_clk,
    /* verilator lint_off SYNCASYNCNET */
    // The assertions' disable iff reads the reset as well, never a flop.
    input logic rx_rst_n,
    /* verilator lint_on SYNCASYNCNET */

    input logic link_up,
    input logic p_enable,

    // Receive MAC
    input  logic         mac_valid,
    output logic         mac_ready,
    input  mac_rx_word_t mac_word,
    input  logic         mac_event,
    input  mpacket_e     mac_event_kind,

    // Express and preemptible receive FIFOs
    output logic     express_valid,
    input  logic     express_ready,
    output rx_word_t express_word,
    output logic     express_event,

    output logic     pre_valid,
    input  logic     pre_ready,
    output rx_word_t pre_word,
    output logic     pre_event,

    // Valid verify and respond mPackets
    output logic verify_seen,
    output logic respond_seen,

    // Counter events
    output logic frag_rx,
    output logic assembly_ok,
    output logic assembly_error,
    output logic smd_error
);

  // mPackets whose start event has come and whose first word has not: the MAC's two-word queue,
  // its held tail or abort word, and the mPacket on the line
  localparam int unsigned DecisionDepth = 4;
  localparam int unsigned DecisionW = $clog2(DecisionDepth) + 1;

  // Repacker: three words of octets, and the four octets held back for a possible mCRC
  localparam int unsigned BufBytes = 24;
  localparam int unsigned FillW = 5;
  localparam logic [FillW-1:0] WordBytes = FillW'(8);
  localparam logic [FillW-1:0] OpenEmitFill = FillW'(12);
  localparam logic [FillW-1:0] InsertLimit = FillW'(16);
  localparam logic [FillW-1:0] HeldBytes = FillW'(McrcBytes);
  localparam logic [LenW-1:0] CutBytes = LenW'(MaxRxFrameBytes + 1);
  localparam logic [LenW-1:0] MaxBytes = LenW'(MaxRxFrameBytes);
  localparam logic [LenW-1:0] MinBytes = LenW'(MinFrameBytes);

  // Verify and respond: 60 zero octets and the mCRC fill exactly eight words
  localparam int unsigned CheckWords = (VerifyDataBytes + McrcBytes) / 8;
  localparam int unsigned CheckW = 4;

  typedef enum logic [2:0] {
    ActExpress,
    ActPreStart,
    ActPreContinue,
    ActCheck,
    ActDrop
  } action_e;

  typedef enum logic {
    PreIdle,
    PreOpen
  } pre_state_e;

  // Start events by stream
  assign express_event = mac_event && mac_event_kind == MpExpress;
  assign pre_event = mac_event && mac_event_kind == MpStart && p_enable;

  // pEnable at each start event, oldest first, and which of them are fragments of the frame
  logic [DecisionDepth-1:0] decision;
  logic [DecisionDepth-1:0] decision_fragment;
  logic [    DecisionW-1:0] decision_count;
  logic                     head_enabled;
  logic                     head_take;
  logic                     fragment_pending;

  assign head_enabled = decision[0];
  assign fragment_pending = |decision_fragment;

  always_ff @(posedge rx_clk or negedge rx_rst_n) begin
    if (!rx_rst_n) begin
      decision <= '0;
      decision_fragment <= '0;
      decision_count <= '0;
    end else if (!link_up) begin
      decision <= '0;
      decision_fragment <= '0;
      decision_count <= '0;
    end else begin
      logic [DecisionDepth-1:0] next;
      logic [DecisionDepth-1:0] next_fragment;
      logic [    DecisionW-1:0] count;
      next = decision;
      next_fragment = decision_fragment;
      count = decision_count;
      if (head_take) begin
        next = next >> 1;
        next_fragment = next_fragment >> 1;
        count = count - 1'b1;
      end
      if (mac_event) begin
        next[count[DecisionW-2:0]] = p_enable;
        next_fragment[count[DecisionW-2:0]] = p_enable && mac_event_kind == MpContinue;
        count = count + 1'b1;
      end
      decision <= next;
      decision_fragment <= next_fragment;
      decision_count <= count;
    end
  end

  // Frame under assembly
  pre_state_e                   pre_state;
  logic                         assembling;
  logic        [           1:0] frame_count;
  logic        [           1:0] frag_next;
  logic                         continued;
  logic                         cut;
  logic        [8*BufBytes-1:0] buffer;
  logic        [     FillW-1:0] fill;

  // Frame that has ended and still leaves the repacker, ahead of the frame under assembly
  logic                         close_busy;
  logic        [8*BufBytes-1:0] close_buffer;
  logic        [     FillW-1:0] close_fill;
  mac_status_e                  close_status;

  // Output side, counted over the frame whose words leave
  logic        [      LenW-1:0] written;
  logic                         frame_first;

  // Frame ends in order, counted per stream
  logic        [OtherEndsW-1:0] express_ends;
  logic        [OtherEndsW-1:0] pre_ends;
  logic        [OtherEndsW-1:0] ends_for_pre;
  logic                         express_end_now;
  logic                         express_end_held;
  logic        [OtherEndsW-1:0] express_held_ends;
  logic                         close_load;
  logic        [OtherEndsW-1:0] close_ends;
  logic                         pre_cut_offer;
  logic                         pre_cut_now;
  logic                         pre_cut_held;
  logic        [OtherEndsW-1:0] pre_cut_ends;

  // Reassembly rules at the first word of an mPacket
  logic                         in_mpacket;
  action_e                      action;
  logic                         head_valid;
  logic                         head_wait;
  logic                         head_kill;
  logic                         head_smd_error;
  logic                         head_counts_ok;
  action_e                      head_action;
  logic                         kill_now;
  logic                         idle_kill;
  logic                         kill;

  // Word routing
  action_e                      route;
  logic                         starting;
  logic                         word_valid;
  logic                         word_take;
  logic                         pre_take;
  logic                         pre_room;
  logic                         pre_emit;
  logic                         word_last;
  logic                         fragment_end;
  logic                         frame_end;
  logic                         end_errors;
  logic                         end_ready;
  logic                         close_done;
  logic                         close_free;
  logic                         frame_cut;
  logic                         main_emit;
  logic                         main_cut_now;

  assign word_last = mac_word.word.last;
  assign fragment_end = mac_word.side.mcrc_ok && mac_word.word.status != MacRxError &&
      mac_word.word.status != MacAborted;
  assign frame_end = word_last && !fragment_end;

  // A fragment that ends with neither a good mCRC nor a good FCS is an assembly error. The MAC
  // checks no octet after an oversize cut, so such an mPacket is judged by its first octets only.
  assign end_errors = !mac_word.side.fcs_ok && !mac_word.side.mcrc_ok &&
      mac_word.word.status != MacOversize;

  // A frame end can turn the word that the repacker offers into the frame's last word, so it also
  // waits while the FIFO holds that offer back, to keep the offered word stable.
  logic offer_held;

  assign offer_held = !close_busy && pre_valid && !pre_ready;

  // Every frame end hands the frame to the closing buffer and raises a counter event, so it waits
  // until the closing buffer is free and the counters are two cycles apart.
  assign close_free = !close_busy || close_done;
  assign end_ready = close_free && !assembly_error && !assembly_ok && !offer_held;

  assign head_valid = link_up && mac_valid && !in_mpacket;
  assign head_counts_ok = mac_word.side.frame_count == frame_count && mac_word.side.frag_count_ok &&
      mac_word.side.frag_count == frag_next;

  always_comb begin
    head_action = ActDrop;
    head_wait = 1'b0;
    head_kill = 1'b0;
    head_smd_error = 1'b0;
    unique case (mac_word.side.kind)
      MpExpress: head_action = ActExpress;
      MpStart: begin
        if (!head_enabled) begin
          head_smd_error = 1'b1;
        end else begin
          head_action = ActPreStart;
          // The old frame goes to the closing buffer as the new one takes its first word, except
          // behind a one-word frame, which needs the closing buffer itself and so waits a turn
          if (assembling) begin
            head_kill = 1'b1;
            head_wait = !end_ready || frame_end;
          end
        end
      end
      MpContinue: begin
        if (!head_enabled || !assembling) begin
          head_smd_error = 1'b1;
        end else if (head_counts_ok) begin
          head_action = ActPreContinue;
          head_wait   = frag_rx;
        end else begin
          head_kill = 1'b1;
          head_wait = !end_ready;
        end
      end
      MpVerify, MpRespond: begin
        if (head_enabled) head_action = ActCheck;
        else head_smd_error = 1'b1;
      end
      default:   head_smd_error = 1'b1;
    endcase

    if (head_smd_error && smd_error) head_wait = 1'b1;
  end

  assign kill_now = head_valid && head_kill && end_ready;

  // Clearing pEnable ends the frame under assembly once none of its fragments is on its way,
  // which is the case between fragments with no continuation taken with pEnable pending
  assign idle_kill = link_up && assembling && !p_enable && pre_state == PreIdle &&
      !fragment_pending && !head_valid && end_ready;

  assign kill = kill_now || idle_kill;

  assign route = in_mpacket ? action : head_action;
  assign starting = !in_mpacket && head_action == ActPreStart;
  assign word_valid = link_up && mac_valid && (in_mpacket || !head_wait);
  assign head_take = head_valid && !head_wait && mac_ready;
  assign frame_cut = (cut || main_cut_now) && !starting;

  always_comb begin
    unique case (route)
      ActExpress: mac_ready = express_ready;
      ActPreStart, ActPreContinue: mac_ready = (frame_cut || pre_room) && (!frame_end || end_ready);
      default: mac_ready = 1'b1;
    endcase
    if (!word_valid) mac_ready = 1'b0;
  end

  assign word_take = word_valid && mac_ready;
  assign pre_take = word_take && (route == ActPreStart || route == ActPreContinue);

  assign express_valid = word_valid && route == ActExpress;

  always_comb begin
    express_word = mac_word.word;
    express_word.other_ends = '0;
    if (mac_word.word.last) begin
      express_word.other_ends = express_end_held ? express_held_ends : pre_ends;
    end
  end

  // Repacker output, the closing buffer first
  logic [ LenW-1:0] cut_room;
  logic             emit_full;
  logic             emit_last;
  logic [FillW-1:0] last_fill;

  assign cut_room  = CutBytes - written;
  assign last_fill = close_fill > WordBytes ? WordBytes : close_fill;

  always_comb begin
    emit_full = 1'b0;
    emit_last = 1'b0;
    if (close_busy) begin
      emit_full = close_fill > WordBytes;
      emit_last = close_fill <= WordBytes;
    end else if (!cut) begin
      emit_full = pre_state == PreOpen ? fill >= OpenEmitFill : fill >= WordBytes;
    end
  end

  // A frame that reaches 2,001 octets ends there as oversize, as the MACs cut a long frame
  logic                   cut_now;
  logic        [LenW-1:0] last_bytes;
  mac_status_e            last_status;

  assign cut_now = emit_full && LenW'(WordBytes) >= cut_room;
  assign last_bytes = cut_now || LenW'(last_fill) > cut_room ? cut_room : LenW'(last_fill);

  always_comb begin
    if (!close_busy) last_status = MacOversize;
    else if (close_status == MacRxError || close_status == MacAborted) last_status = close_status;
    else if (cut_now || written + LenW'(last_fill) > MaxBytes) last_status = MacOversize;
    else if (written + LenW'(last_fill) < MinBytes) last_status = MacRunt;
    else last_status = close_status;
  end

  always_comb begin
    pre_word = '0;
    pre_word.first = frame_first;
    pre_word.data = close_busy ? close_buffer[63:0] : buffer[63:0];
    pre_word.bytes_m1 = 3'd7;
    pre_word.status = MacOk;
    if (emit_last || cut_now) begin
      pre_word.last = 1'b1;
      pre_word.status = last_status;
      pre_word.other_ends = close_busy ? close_ends : pre_cut_held ? pre_cut_ends : ends_for_pre;
      pre_word.empty = last_bytes == '0;
      pre_word.bytes_m1 = last_bytes == '0 ? 3'd0 : 3'(last_bytes - 1'b1);
    end
  end

  assign pre_valid = link_up && (emit_full || emit_last);
  assign pre_emit = pre_valid && pre_ready;
  assign close_done = close_busy && pre_emit && (emit_last || cut_now);
  assign main_emit = !close_busy && pre_emit;
  assign main_cut_now = main_emit && cut_now;

  // Repacker input
  logic [     FillW-1:0] base_fill;
  logic [     FillW-1:0] insert_fill;
  logic [     FillW-1:0] word_bytes;
  logic [     FillW-1:0] new_fill;
  logic [8*BufBytes-1:0] base;
  logic [8*BufBytes-1:0] inserted;
  logic [      LenW-1:0] frame_bytes;

  assign base_fill = main_emit ? fill - WordBytes : fill;
  assign base = main_emit ? buffer >> 64 : buffer;
  assign insert_fill = starting ? '0 : base_fill;
  assign pre_room = starting || base_fill <= InsertLimit;

  always_comb begin
    word_bytes = WordBytes;
    if (word_last) begin
      if (mac_word.word.empty || mac_word.word.status == MacAborted) word_bytes = '0;
      else word_bytes = FillW'(mac_word.word.bytes_m1) + 1'b1;
    end
    new_fill = insert_fill + word_bytes;
    if (word_last && fragment_end) new_fill = new_fill - HeldBytes;
  end

  always_comb begin
    logic [8*BufBytes-1:0] word_data;
    word_data = '0;
    for (int i = 0; i < 8; i++) begin
      if (FillW'(i) < word_bytes) word_data[8*i+:8] = mac_word.word.data[8*i+:8];
    end
    inserted = (starting ? '0 : base) | (word_data << (8 * insert_fill));
    for (int i = 0; i < BufBytes; i++) begin
      if (FillW'(i) >= new_fill) inserted[8*i+:8] = 8'h00;
    end
  end

  // Octets of the frame under assembly at its end. Its words only leave while the closing
  // buffer is empty, so none have left if it is busy.
  always_comb begin
    frame_bytes = LenW'(new_fill);
    if (!close_busy && !starting) begin
      frame_bytes = frame_bytes + written + (main_emit ? LenW'(WordBytes) : '0);
    end
  end

  // Verify and respond check
  logic [CheckW-1:0] check_words;
  logic              check_nonzero;
  logic [CheckW-1:0] check_index;
  logic              check_flag;
  logic              check_zero_word;
  logic              check_good;

  assign check_index = head_take ? '0 : check_words;
  assign check_flag = head_take ? 1'b0 : check_nonzero;
  assign check_zero_word = int'(check_index) == CheckWords - 1 ?
      mac_word.word.data[31:0] == '0 : mac_word.word.data == '0;
  assign check_good = !check_flag && check_zero_word && int'(check_index) == CheckWords - 1 &&
      mac_word.side.mcrc_ok && !mac_word.word.empty && mac_word.word.bytes_m1 == 3'd7 &&
      mac_word.word.status != MacRxError && mac_word.word.status != MacAborted;

  // Order of frame ends
  //
  // An express frame ends when its last word is first offered to its FIFO. A preemptible frame
  // ends when it moves to the closing buffer, or when its oversize cut is first offered, because
  // such a frame has no closing buffer. In a cycle with both, the express end comes first. Each
  // count is held with a last word that waits, so the word stays stable for the FIFO.
  assign express_end_now = express_valid && mac_word.word.last && !express_end_held;
  assign close_load = (pre_take && frame_end && !frame_cut) || (kill && !cut && !main_cut_now);
  assign pre_cut_offer = !close_busy && pre_valid && cut_now;
  assign pre_cut_now = pre_cut_offer && !pre_cut_held;
  assign ends_for_pre = express_ends + OtherEndsW'(express_end_now);

  always_ff @(posedge rx_clk or negedge rx_rst_n) begin
    if (!rx_rst_n) begin
      express_ends <= '0;
      pre_ends <= '0;
      express_end_held <= 1'b0;
      pre_cut_held <= 1'b0;
    end else if (!link_up) begin
      express_ends <= '0;
      pre_ends <= '0;
      express_end_held <= 1'b0;
      pre_cut_held <= 1'b0;
    end else begin
      express_ends <= ends_for_pre;
      pre_ends <= pre_ends + OtherEndsW'(close_load || pre_cut_now);
      express_end_held <= express_valid && mac_word.word.last && !express_ready;
      pre_cut_held <= pre_cut_offer && !pre_ready;
    end
  end

  always_ff @(posedge rx_clk) begin
    if (express_end_now) express_held_ends <= pre_ends;
    if (close_load) close_ends <= ends_for_pre;
    if (pre_cut_now) pre_cut_ends <= ends_for_pre;
  end

  // Sequencing
  always_ff @(posedge rx_clk or negedge rx_rst_n) begin
    if (!rx_rst_n) begin
      in_mpacket <= 1'b0;
      action <= ActDrop;
      pre_state <= PreIdle;
      assembling <= 1'b0;
      frame_count <= '0;
      frag_next <= '0;
      continued <= 1'b0;
      cut <= 1'b0;
      buffer <= '0;
      fill <= '0;
      close_busy <= 1'b0;
      close_buffer <= '0;
      close_fill <= '0;
      close_status <= MacOk;
      written <= '0;
      frame_first <= 1'b1;
      check_words <= '0;
      check_nonzero <= 1'b0;
      verify_seen <= 1'b0;
      respond_seen <= 1'b0;
      frag_rx <= 1'b0;
      assembly_ok <= 1'b0;
      assembly_error <= 1'b0;
      smd_error <= 1'b0;
    end else begin
      verify_seen <= 1'b0;
      respond_seen <= 1'b0;
      frag_rx <= 1'b0;
      assembly_ok <= 1'b0;
      assembly_error <= 1'b0;
      smd_error <= 1'b0;

      if (!link_up) begin
        in_mpacket <= 1'b0;
        pre_state <= PreIdle;
        assembling <= 1'b0;
        cut <= 1'b0;
        fill <= '0;
        buffer <= '0;
        close_busy <= 1'b0;
        close_fill <= '0;
        close_buffer <= '0;
        written <= '0;
        frame_first <= 1'b1;
      end else begin
        // Words leaving
        if (pre_emit) begin
          if (emit_last || cut_now) begin
            written <= '0;
            frame_first <= 1'b1;
          end else begin
            written <= written + LenW'(WordBytes);
            frame_first <= 1'b0;
          end
        end
        if (close_done) begin
          close_busy <= 1'b0;
        end else if (close_busy && pre_emit) begin
          close_buffer <= close_buffer >> 64;
          close_fill   <= close_fill - WordBytes;
        end
        if (main_emit) begin
          buffer <= base;
          fill   <= base_fill;
        end

        // An oversize cut drops what is held, and the frame's further octets with it
        if (main_cut_now) begin
          buffer <= '0;
          fill <= '0;
          cut <= 1'b1;
        end

        // Frame ended by a new start, a wrong continuation or the clear of pEnable
        if (kill) begin
          if (!cut && !main_cut_now) begin
            close_busy   <= 1'b1;
            close_buffer <= base;
            close_fill   <= base_fill;
            close_status <= MacRxError;
          end
          assembly_error <= 1'b1;
          assembling <= 1'b0;
          pre_state <= PreIdle;
          cut <= 1'b0;
          buffer <= '0;
          fill <= '0;
        end

        // First word of an mPacket
        if (head_take) begin
          action <= head_action;
          in_mpacket <= !word_last;
          smd_error <= head_smd_error;
          if (head_action == ActPreStart) begin
            assembling  <= 1'b1;
            frame_count <= mac_word.side.frame_count;
            frag_next   <= '0;
            continued   <= 1'b0;
          end
          if (head_action == ActPreContinue) begin
            frag_next <= frag_next + 1'b1;
            continued <= 1'b1;
            frag_rx   <= 1'b1;
          end
        end else if (word_take && word_last) begin
          in_mpacket <= 1'b0;
        end

        // Verify and respond
        if (word_take && route == ActCheck) begin
          if (check_index != '1) check_words <= check_index + 1'b1;
          check_nonzero <= check_flag || !check_zero_word || int'(check_index) >= CheckWords;
          if (word_last && check_good) begin
            verify_seen  <= mac_word.side.kind == MpVerify;
            respond_seen <= mac_word.side.kind == MpRespond;
          end
        end

        // Repacker input
        if (pre_take) begin
          if (!frame_cut) begin
            buffer <= inserted;
            fill   <= new_fill;
          end
          pre_state <= word_last ? PreIdle : PreOpen;
          if (frame_end) begin
            if (!frame_cut) begin
              close_busy   <= 1'b1;
              close_buffer <= inserted;
              close_fill   <= new_fill;
              if (mac_word.word.status == MacRxError || mac_word.word.status == MacAborted ||
                  mac_word.word.status == MacOversize) begin
                close_status <= mac_word.word.status;
              end else begin
                close_status <= mac_word.side.fcs_ok ? MacOk : MacFcsError;
              end
            end
            assembly_ok <= mac_word.side.fcs_ok && continued && !starting && !frame_cut &&
                frame_bytes <= MaxBytes;
            assembly_error <= end_errors;
            assembling <= 1'b0;
            cut <= 1'b0;
            buffer <= '0;
            fill <= '0;
          end
        end
      end
    end
  end

`ifndef SYNTHESIS
  // Every start written into a FIFO had its event, and every event gets its start
  int express_owed;
  int pre_owed;

  always_ff @(posedge rx_clk or negedge rx_rst_n) begin
    if (!rx_rst_n) begin
      express_owed <= 0;
      pre_owed <= 0;
    end else if (!link_up) begin
      express_owed <= 0;
      pre_owed <= 0;
    end else begin
      express_owed <= express_owed + int'(express_event) -
          int'(express_valid && express_ready && express_word.first);
      pre_owed <= pre_owed + int'(pre_event) - int'(pre_emit && pre_word.first);
    end
  end

  property p_express_start_owed;
    @(posedge rx_clk) disable iff (!rx_rst_n || !link_up)
      express_valid && express_ready && express_word.first |-> express_owed > 0;
  endproperty

  property p_pre_start_owed;
    @(posedge rx_clk) disable iff (!rx_rst_n || !link_up)
      pre_emit && pre_word.first |-> pre_owed > 0;
  endproperty

  property p_owed_bound;
    @(posedge rx_clk) disable iff (!rx_rst_n || !link_up)
      express_owed + pre_owed <= int'(DecisionDepth);
  endproperty

  // Start decisions: never more than the queue holds, and never a first word without one
  property p_decision_room;
    @(posedge rx_clk) disable iff (!rx_rst_n || !link_up)
      mac_event |-> int'(decision_count) - int'(head_take) < int'(DecisionDepth);
  endproperty

  property p_decision_held;
    @(posedge rx_clk) disable iff (!rx_rst_n || !link_up) head_take |-> decision_count != '0;
  endproperty

  // FIFO handshakes and repacker bounds
  property p_pre_held;
    @(posedge rx_clk) disable iff (!rx_rst_n || !link_up)
      pre_valid && !pre_ready |=> pre_valid && $stable(
        pre_word
    );
  endproperty

  property p_fill_bound;
    @(posedge rx_clk) disable iff (!rx_rst_n) fill <= FillW'(BufBytes);
  endproperty

  property p_close_fill_bound;
    @(posedge rx_clk) disable iff (!rx_rst_n) close_fill <= FillW'(BufBytes);
  endproperty

  // One frame end a cycle, and a new frame always starts into an empty repacker
  property p_one_end;
    @(posedge rx_clk) disable iff (!rx_rst_n || !link_up) !(kill && pre_take && frame_end);
  endproperty

  property p_start_empty;
    @(posedge rx_clk) disable iff (!rx_rst_n || !link_up)
      head_take && head_action == ActPreStart && !kill |-> !assembling && fill == '0 && !cut;
  endproperty

  property p_written_bound;
    @(posedge rx_clk) disable iff (!rx_rst_n) written <= CutBytes;
  endproperty

  property p_frames_whole;
    @(posedge rx_clk) disable iff (!rx_rst_n || !link_up)
      pre_emit |-> pre_word.first == (written == '0);
  endproperty

  property p_one_stream;
    @(posedge rx_clk) disable iff (!rx_rst_n) !(express_event && pre_event);
  endproperty

  // Counter events at least two cycles apart for their toggles
  property p_counts_apart;
    @(posedge rx_clk) disable iff (!rx_rst_n) !(frag_rx && $past(
        frag_rx
    )) && !(assembly_ok && $past(
        assembly_ok
    )) && !(assembly_error && $past(
        assembly_error
    )) && !(smd_error && $past(
        smd_error
    ));
  endproperty

  // One preemptible end a cycle, and the closing buffer's frame ends before a cut is offered
  property p_one_pre_end;
    @(posedge rx_clk) disable iff (!rx_rst_n || !link_up) !(close_load && pre_cut_now);
  endproperty

  property p_close_ends_once;
    @(posedge rx_clk) disable iff (!rx_rst_n || !link_up) close_load |-> !close_busy || close_done;
  endproperty

  a_one_pre_end :
  assert property (p_one_pre_end);
  a_close_ends_once :
  assert property (p_close_ends_once);
  a_counts_apart :
  assert property (p_counts_apart);
  a_express_start_owed :
  assert property (p_express_start_owed);
  a_pre_start_owed :
  assert property (p_pre_start_owed);
  a_owed_bound :
  assert property (p_owed_bound);
  a_decision_room :
  assert property (p_decision_room);
  a_decision_held :
  assert property (p_decision_held);
  a_pre_held :
  assert property (p_pre_held);
  a_fill_bound :
  assert property (p_fill_bound);
  a_close_fill_bound :
  assert property (p_close_fill_bound);
  a_one_end :
  assert property (p_one_end);
  a_start_empty :
  assert property (p_start_empty);
  a_written_bound :
  assert property (p_written_bound);
  a_frames_whole :
  assert property (p_frames_whole);
  a_one_stream :
  assert property (p_one_stream);
`endif

endmodule
