// Receive side of the MAC merge sublayer
//
// We take the receive MAC's mPackets in order and steer each one at its first word: express
// frames go straight to the express FIFO, fragments of the preemptible frame go through a byte
// repacker into the preemptible FIFO, and verify and respond mPackets go to a check. The repacker
// holds back the last four octets of every fragment until its end tells whether they are an mCRC
// (dropped, the frame goes on) or the FCS (kept, the frame ends). Each mPacket is judged with the
// pEnable that was in force at its start event, so an event is raised exactly for the starts
// that are written into a FIFO.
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

  typedef enum logic [1:0] {
    PreIdle,
    PreOpen,
    PreCloseFragment,
    PreCloseFrame
  } pre_state_e;

  // Start events by stream
  assign express_event = mac_event && mac_event_kind == MpExpress;
  assign pre_event = mac_event && mac_event_kind == MpStart && p_enable;

  // pEnable at each start event, oldest first
  logic [DecisionDepth-1:0] decision;
  logic [    DecisionW-1:0] decision_count;
  logic                     head_enabled;
  logic                     head_take;

  assign head_enabled = decision[0];

  always_ff @(posedge rx_clk or negedge rx_rst_n) begin
    if (!rx_rst_n) begin
      decision <= '0;
      decision_count <= '0;
    end else if (!link_up) begin
      decision <= '0;
      decision_count <= '0;
    end else begin
      logic [DecisionDepth-1:0] next;
      logic [    DecisionW-1:0] count;
      next  = decision;
      count = decision_count;
      if (head_take) begin
        next  = next >> 1;
        count = count - 1'b1;
      end
      if (mac_event) begin
        next[count[DecisionW-2:0]] = p_enable;
        count = count + 1'b1;
      end
      decision <= next;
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
  logic        [      LenW-1:0] written;
  logic                         frame_first;
  mac_status_e                  close_status;

  logic        [8*BufBytes-1:0] buffer;
  logic        [     FillW-1:0] fill;

  // Reassembly rules at the first word of an mPacket
  logic                         in_mpacket;
  action_e                      action;
  logic                         head_valid;
  logic                         head_wait;
  logic                         head_kill;
  logic                         head_smd_error;
  logic                         head_counts_ok;
  action_e                      head_action;
  logic                         idle_kill;
  logic                         count_pulse;

  assign count_pulse = frag_rx || assembly_ok || assembly_error || smd_error;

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
        end else if (assembling) begin
          head_wait = 1'b1;
          head_kill = 1'b1;
        end else begin
          head_action = ActPreStart;
        end
      end
      MpContinue: begin
        if (!head_enabled || !assembling) head_smd_error = 1'b1;
        else if (head_counts_ok) head_action = ActPreContinue;
        else head_kill = 1'b1;
      end
      MpVerify, MpRespond: begin
        if (head_enabled) head_action = ActCheck;
        else head_smd_error = 1'b1;
      end
      default:   head_smd_error = 1'b1;
    endcase

    // Every mPacket other than an express frame waits for the repacker to be between fragments.
    // It also waits a cycle after a counter event, because each counter crosses to the core as a
    // toggle that must not move again within two receive cycles.
    if (head_action != ActExpress && (pre_state != PreIdle || idle_kill || count_pulse)) begin
      head_wait = 1'b1;
      head_kill = 1'b0;
      head_smd_error = 1'b0;
    end
  end

  // Clearing pEnable ends the frame under assembly between fragments
  assign idle_kill = link_up && pre_state == PreIdle && assembling && !p_enable && !count_pulse;

  // Word routing
  action_e route;
  logic    word_valid;
  logic    word_take;
  logic    pre_take;
  logic    pre_room;
  logic    pre_emit;

  assign route = in_mpacket ? action : head_action;
  assign word_valid = link_up && mac_valid && (in_mpacket || !head_wait);
  assign head_take = head_valid && !head_wait && mac_ready;

  always_comb begin
    unique case (route)
      ActExpress: mac_ready = express_ready;
      ActPreStart, ActPreContinue: mac_ready = cut || pre_room;
      default: mac_ready = 1'b1;
    endcase
    if (!word_valid) mac_ready = 1'b0;
  end

  assign word_take = word_valid && mac_ready;
  assign pre_take = word_take && (route == ActPreStart || route == ActPreContinue);

  assign express_valid = word_valid && route == ActExpress;
  assign express_word = mac_word.word;

  // Repacker output
  logic [ LenW-1:0] cut_room;
  logic             emit_full;
  logic             emit_last;
  logic [FillW-1:0] last_fill;

  assign cut_room  = CutBytes - written;
  assign last_fill = fill > WordBytes ? WordBytes : fill;

  always_comb begin
    emit_full = 1'b0;
    emit_last = 1'b0;
    if (!cut) begin
      unique case (pre_state)
        PreOpen: emit_full = fill >= OpenEmitFill;
        PreCloseFragment: emit_full = fill >= WordBytes;
        PreCloseFrame: begin
          emit_full = fill > WordBytes;
          emit_last = fill <= WordBytes;
        end
        default: ;
      endcase
    end
  end

  // A frame that reaches 2,001 octets ends there as oversize, as the MACs cut a long frame
  logic                   cut_now;
  logic        [LenW-1:0] last_bytes;
  mac_status_e            last_status;

  assign cut_now = emit_full && LenW'(WordBytes) >= cut_room;
  assign last_bytes = cut_now || LenW'(last_fill) > cut_room ? cut_room : LenW'(last_fill);

  always_comb begin
    if (close_status == MacRxError || close_status == MacAborted) last_status = close_status;
    else if (cut_now || written + LenW'(last_fill) > CutBytes - 1'b1) last_status = MacOversize;
    else if (written + LenW'(last_fill) < MinBytes) last_status = MacRunt;
    else last_status = close_status;
  end

  always_comb begin
    pre_word = '0;
    pre_word.first = frame_first;
    pre_word.data = buffer[63:0];
    pre_word.bytes_m1 = 3'd7;
    pre_word.status = MacOk;
    if (emit_last || cut_now) begin
      pre_word.last = 1'b1;
      pre_word.status = last_status;
      pre_word.empty = last_bytes == '0;
      pre_word.bytes_m1 = last_bytes == '0 ? 3'd0 : 3'(last_bytes - 1'b1);
    end
  end

  assign pre_valid = link_up && (emit_full || emit_last);
  assign pre_emit  = pre_valid && pre_ready;

  // Repacker input
  logic [     FillW-1:0] base_fill;
  logic [     FillW-1:0] word_bytes;
  logic [     FillW-1:0] new_fill;
  logic [8*BufBytes-1:0] base;
  logic [8*BufBytes-1:0] inserted;
  logic                  word_last;
  logic                  fragment_end;

  assign base_fill = pre_emit && emit_full ? fill - WordBytes : fill;
  assign base = pre_emit && emit_full ? buffer >> 64 : buffer;
  assign pre_room = pre_state == PreOpen || pre_state == PreIdle ? base_fill <= InsertLimit : 1'b0;
  assign word_last = mac_word.word.last;
  assign fragment_end = mac_word.side.mcrc_ok && mac_word.word.status != MacRxError &&
      mac_word.word.status != MacAborted;

  always_comb begin
    word_bytes = WordBytes;
    if (word_last) begin
      if (mac_word.word.empty || mac_word.word.status == MacAborted) word_bytes = '0;
      else word_bytes = FillW'(mac_word.word.bytes_m1) + 1'b1;
    end
    new_fill = base_fill + word_bytes;
    if (word_last && fragment_end) new_fill = new_fill - HeldBytes;
  end

  always_comb begin
    logic [8*BufBytes-1:0] word_data;
    word_data = '0;
    for (int i = 0; i < 8; i++) begin
      if (FillW'(i) < word_bytes) word_data[8*i+:8] = mac_word.word.data[8*i+:8];
    end
    inserted = base | (word_data << (8 * base_fill));
    for (int i = 0; i < BufBytes; i++) begin
      if (FillW'(i) >= new_fill) inserted[8*i+:8] = 8'h00;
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
      written <= '0;
      frame_first <= 1'b0;
      close_status <= MacOk;
      buffer <= '0;
      fill <= '0;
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
      end else begin
        // First word of an mPacket
        if (head_valid && head_kill) begin
          pre_state <= PreCloseFrame;
          close_status <= MacRxError;
          assembly_error <= 1'b1;
        end
        if (head_take) begin
          action <= head_action;
          in_mpacket <= !word_last;
          smd_error <= head_smd_error;
          if (head_action == ActPreStart) begin
            assembling <= 1'b1;
            frame_count <= mac_word.side.frame_count;
            frag_next <= '0;
            continued <= 1'b0;
            cut <= 1'b0;
            written <= '0;
            frame_first <= 1'b1;
          end
          if (head_action == ActPreContinue) begin
            frag_next <= frag_next + 1'b1;
            continued <= 1'b1;
            frag_rx   <= 1'b1;
          end
        end else if (word_take && word_last) begin
          in_mpacket <= 1'b0;
        end

        if (idle_kill) begin
          pre_state <= PreCloseFrame;
          close_status <= MacRxError;
          assembly_error <= 1'b1;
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

        // Repacker
        if (pre_emit) begin
          frame_first <= 1'b0;
          written <= written + (emit_last || cut_now ? last_bytes : LenW'(WordBytes));
          if (cut_now) cut <= 1'b1;
        end

        if (pre_take) begin
          if (!cut) begin
            buffer <= inserted;
            fill   <= new_fill;
          end
          pre_state <= PreOpen;
          if (word_last) begin
            if (fragment_end) begin
              pre_state <= PreCloseFragment;
            end else begin
              pre_state <= PreCloseFrame;
              if (mac_word.word.status == MacRxError || mac_word.word.status == MacAborted ||
                  mac_word.word.status == MacOversize) begin
                close_status <= mac_word.word.status;
              end else begin
                close_status <= mac_word.side.fcs_ok ? MacOk : MacFcsError;
              end
              assembly_ok <= mac_word.side.fcs_ok && continued && !cut;
              assembly_error <= !mac_word.side.fcs_ok;
            end
          end
        end else if (pre_emit) begin
          buffer <= base;
          fill   <= base_fill;
        end

        unique case (pre_state)
          PreCloseFragment: if (!pre_valid) pre_state <= PreIdle;
          PreCloseFrame: begin
            if ((pre_emit && emit_last) || cut) begin
              pre_state <= PreIdle;
              assembling <= 1'b0;
              cut <= 1'b0;
              fill <= '0;
              buffer <= '0;
            end
          end
          default: ;
        endcase

        // An oversize cut drops what is held, and the frame's further octets with it
        if (pre_emit && cut_now) begin
          fill   <= '0;
          buffer <= '0;
          if (pre_state == PreCloseFrame) begin
            pre_state <= PreIdle;
            assembling <= 1'b0;
            cut <= 1'b0;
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

  property p_written_bound;
    @(posedge rx_clk) disable iff (!rx_rst_n) written <= CutBytes;
  endproperty

  property p_frames_whole;
    @(posedge rx_clk) disable iff (!rx_rst_n || !link_up)
      pre_emit |-> pre_word.first == (written == '0 && frame_first);
  endproperty

  property p_one_stream;
    @(posedge rx_clk) disable iff (!rx_rst_n) !(express_event && pre_event);
  endproperty

  // Counter events at least two cycles apart for their toggles
  property p_counts_apart;
    @(posedge rx_clk) disable iff (!rx_rst_n) count_pulse |=> !(frag_rx && $past(
        frag_rx
    )) && !(assembly_ok && $past(
        assembly_ok
    )) && !(assembly_error && $past(
        assembly_error
    )) && !(smd_error && $past(
        smd_error
    ));
  endproperty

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
  a_written_bound :
  assert property (p_written_bound);
  a_frames_whole :
  assert property (p_frames_whole);
  a_one_stream :
  assert property (p_one_stream);
`endif

endmodule
