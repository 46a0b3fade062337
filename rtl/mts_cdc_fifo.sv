// Asynchronous FIFO with a reset handshake and event toggles
//
// Words go through a flop array with gray-coded pointers synchronized to the other side. Each
// side's reset is already synchronized to its own clock, and the two sides run a four-phase link
// handshake so that a reset of any length on either side empties both pointer sets before either
// side accepts a word again. The write side raises wr_request once it sees the read side alive and
// not acknowledging, and the read side acknowledges a request only after it has seen the request
// low. A drop of either flag is caught asynchronously on the other side, so a pulse of one cycle is
// never missed, and rd_ack is held low while the request is low, so an acknowledge never predates
// the request it answers. Event toggles travel under the same link.
module mts_cdc_fifo #(
    parameter int WIDTH = 64,
    parameter int DEPTH = 16,
    parameter int NUM_EVENTS = 1,
    parameter int EVENT_W = 1,
    // Word bits that rd_marked looks for, none by default
    parameter logic [WIDTH-1:0] MARK_MASK = '0
) (
    input logic wr_clk,
    /* verilator lint_off SYNCASYNCNET */
    // The assertions' disable iff reads the reset as well, never a flop.
    input logic wr_rst_n,
    /* verilator lint_on SYNCASYNCNET */
    input logic wr_valid,
    output logic wr_ready,
    input logic [WIDTH-1:0] wr_data,
    output logic [$clog2(DEPTH):0] wr_level,
    input logic [NUM_EVENTS-1:0] wr_event,
    input logic [NUM_EVENTS-1:0][EVENT_W-1:0] wr_event_data,
    output logic wr_link_up,

    input logic rd_clk,
    /* verilator lint_off SYNCASYNCNET */
    // The assertions' disable iff reads the reset as well, never a flop.
    input logic rd_rst_n,
    /* verilator lint_on SYNCASYNCNET */
    output logic rd_valid,
    input logic rd_ready,
    output logic [WIDTH-1:0] rd_data,
    output logic [$clog2(DEPTH):0] rd_level,
    output logic rd_marked,
    output logic [NUM_EVENTS-1:0] rd_event,
    output logic [NUM_EVENTS-1:0][EVENT_W-1:0] rd_event_data,
    output logic rd_link_up
);

  localparam int AddrW = $clog2(DEPTH);
  localparam int PtrW = AddrW + 1;
  localparam logic [PtrW-1:0] Full = PtrW'(DEPTH);

  // A pointer takes one stage more than the link flags. A reset clears a pointer and its side's
  // flag in the same instant, so the other side always drops its link before a torn pointer
  // value can reach its logic.
  localparam int FlagStages = 2;
  localparam int PointerStages = FlagStages + 1;

  typedef enum logic [1:0] {
    WrDown,
    WrRequest,
    WrUp
  } wr_state_e;

  typedef enum logic [1:0] {
    RdReset,
    RdArmed,
    RdUp
  } rd_state_e;

  function automatic logic [PtrW-1:0] to_gray(input logic [PtrW-1:0] binary);
    return binary ^ (binary >> 1);
  endfunction

  function automatic logic [PtrW-1:0] from_gray(input logic [PtrW-1:0] gray);
    logic [PtrW-1:0] binary;
    binary[PtrW-1] = gray[PtrW-1];
    for (int i = PtrW - 2; i >= 0; i--) binary[i] = binary[i+1] ^ gray[i];
    return binary;
  endfunction

  // Link flags and their synchronized views
  /* verilator lint_off SYNCASYNCNET */
  // The acknowledge check reads the request as well, never a flop.
  logic wr_request;
  /* verilator lint_on SYNCASYNCNET */
  logic rd_alive;
  logic rd_ack;

  logic wr_request_caught;
  logic wr_request_seen;
  logic rd_ack_rst_n;
  logic rd_alive_caught;
  logic rd_alive_seen;
  logic rd_ack_seen;

  // A request low for one write cycle may fall between two read edges. The reset synchronizer
  // catches it asynchronously and holds it for two read cycles after the request rises again.
  // Those two cycles also let the pointer and toggles, cleared before the request rose, settle
  // through their longer synchronizers before the read side can come up.
  mts_reset_sync #(
      .STAGES(2)
  ) u_wr_request_catch (
      .clk        (rd_clk),
      .rst_async_n(wr_request),
      .rst_sync_n (wr_request_caught)
  );

  // The view of the request resets to 1, so a read side fresh out of reset waits for the write
  // side to go idle before it arms.
  mts_sync #(
      .STAGES     (FlagStages),
      .WIDTH      (1),
      .RESET_VALUE(1'b1)
  ) u_wr_request_sync (
      .clk  (rd_clk),
      .rst_n(rd_rst_n),
      .d    (wr_request_caught),
      .q    (wr_request_seen)
  );

  // A read reset of one cycle drops rd_alive for one read cycle only. The reset synchronizer
  // catches it asynchronously and holds it for two write cycles, so the write side never misses it.
  mts_reset_sync #(
      .STAGES(2)
  ) u_rd_alive_catch (
      .clk        (wr_clk),
      .rst_async_n(rd_alive),
      .rst_sync_n (rd_alive_caught)
  );

  mts_sync #(
      .STAGES(FlagStages),
      .WIDTH (1)
  ) u_rd_alive_sync (
      .clk  (wr_clk),
      .rst_n(wr_rst_n),
      .d    (rd_alive_caught),
      .q    (rd_alive_seen)
  );

  // Both write-side views have the same stage count, so after a write reset the view of rd_ack
  // reads real values no later than the view of rd_alive does.
  mts_sync #(
      .STAGES(FlagStages),
      .WIDTH (1)
  ) u_rd_ack_sync (
      .clk  (wr_clk),
      .rst_n(wr_rst_n),
      .d    (rd_ack),
      .q    (rd_ack_seen)
  );

  // Write link
  wr_state_e wr_state;

  always_ff @(posedge wr_clk or negedge wr_rst_n) begin
    if (!wr_rst_n) begin
      wr_state   <= WrDown;
      wr_request <= 1'b0;
    end else begin
      unique case (wr_state)
        WrDown: begin
          if (rd_alive_seen && !rd_ack_seen) begin
            wr_state   <= WrRequest;
            wr_request <= 1'b1;
          end
        end
        WrRequest: begin
          if (!rd_alive_seen) begin
            wr_state   <= WrDown;
            wr_request <= 1'b0;
          end else if (rd_ack_seen) begin
            wr_state <= WrUp;
          end
        end
        // Under a read reset the ack may be seen to fall before rd_alive. The request can then
        // rise again for a cycle, and WrRequest takes the fall of rd_alive, which the reset
        // synchronizer holds until the read side has armed again.
        WrUp: begin
          if (!rd_alive_seen || !rd_ack_seen) begin
            wr_state   <= WrDown;
            wr_request <= 1'b0;
          end
        end
        default: begin
          wr_state   <= WrDown;
          wr_request <= 1'b0;
        end
      endcase
    end
  end

  assign wr_link_up = (wr_state == WrUp) && rd_alive_seen && rd_ack_seen;

  // Read link
  rd_state_e rd_state;

  always_ff @(posedge rd_clk or negedge rd_rst_n) begin
    if (!rd_rst_n) begin
      rd_state <= RdReset;
      rd_alive <= 1'b0;
    end else begin
      unique case (rd_state)
        RdReset: begin
          if (!wr_request_seen) begin
            rd_state <= RdArmed;
            rd_alive <= 1'b1;
          end
        end
        RdArmed: begin
          if (wr_request_seen) rd_state <= RdUp;
        end
        RdUp: begin
          if (!wr_request_seen) rd_state <= RdArmed;
        end
        default: begin
          rd_state <= RdReset;
          rd_alive <= 1'b0;
        end
      endcase
    end
  end

  assign rd_link_up   = (rd_state == RdUp) && wr_request_seen;

  // Acknowledge
  //
  // rd_ack is cleared at once when the request drops and stays low until two read cycles after
  // it rises again. By then the read state has taken the drop, so an answer that the read side
  // was about to give an earlier request never reaches the write side. Both reset inputs are
  // released on rd_clk.
  assign rd_ack_rst_n = rd_rst_n && wr_request_caught;

  always_ff @(posedge rd_clk or negedge rd_ack_rst_n) begin
    if (!rd_ack_rst_n) rd_ack <= 1'b0;
    else rd_ack <= wr_request_seen && (rd_state == RdArmed || rd_state == RdUp);
  end

  // Pointers
  logic [ PtrW-1:0] wr_pointer;
  logic [ PtrW-1:0] wr_pointer_gray;
  logic [ PtrW-1:0] wr_pointer_next;
  logic [ PtrW-1:0] rd_pointer_gray_seen;
  logic [ PtrW-1:0] rd_pointer_seen;
  logic             wr_push;

  logic [ PtrW-1:0] rd_pointer;
  logic [ PtrW-1:0] rd_pointer_gray;
  logic [ PtrW-1:0] rd_pointer_next;
  logic [ PtrW-1:0] wr_pointer_gray_seen;
  logic [ PtrW-1:0] wr_pointer_seen;
  logic             rd_pop;
  logic [DEPTH-1:0] rd_select;

  // Write pointer

  mts_sync #(
      .STAGES(PointerStages),
      .WIDTH (PtrW)
  ) u_rd_pointer_sync (
      .clk  (wr_clk),
      .rst_n(wr_rst_n),
      .d    (rd_pointer_gray),
      .q    (rd_pointer_gray_seen)
  );

  assign rd_pointer_seen = from_gray(rd_pointer_gray_seen);
  assign wr_level = wr_link_up ? wr_pointer - rd_pointer_seen : '0;
  assign wr_ready = wr_link_up && (wr_level != Full);
  assign wr_push = wr_valid && wr_ready;
  assign wr_pointer_next = wr_link_up ? wr_pointer + PtrW'(wr_push) : '0;

  always_ff @(posedge wr_clk or negedge wr_rst_n) begin
    if (!wr_rst_n) begin
      wr_pointer      <= '0;
      wr_pointer_gray <= '0;
    end else begin
      wr_pointer      <= wr_pointer_next;
      wr_pointer_gray <= to_gray(wr_pointer_next);
    end
  end

  // Storage
  logic [WIDTH-1:0] storage[DEPTH];

  always_ff @(posedge wr_clk) begin
    if (wr_push) storage[wr_pointer[AddrW-1:0]] <= wr_data;
  end

  // Read pointer

  mts_sync #(
      .STAGES(PointerStages),
      .WIDTH (PtrW)
  ) u_wr_pointer_sync (
      .clk  (rd_clk),
      .rst_n(rd_rst_n),
      .d    (wr_pointer_gray),
      .q    (wr_pointer_gray_seen)
  );

  assign wr_pointer_seen = from_gray(wr_pointer_gray_seen);
  assign rd_level = rd_link_up ? wr_pointer_seen - rd_pointer : '0;
  assign rd_valid = rd_level != '0;
  assign rd_pop = rd_valid && rd_ready;
  assign rd_pointer_next = rd_link_up ? rd_pointer + PtrW'(rd_pop) : '0;

  // The read word is picked by a one-hot copy of the read address. A binary select fanned out to
  // every storage bit and put the receive word late into the ingress.
  always_comb begin
    rd_data = '0;
    for (int i = 0; i < DEPTH; i++) begin
      if (rd_select[i]) rd_data = rd_data | storage[i];
    end
  end

  always_ff @(posedge rd_clk or negedge rd_rst_n) begin
    if (!rd_rst_n) begin
      rd_pointer      <= '0;
      rd_pointer_gray <= '0;
      rd_select       <= DEPTH'(1);
    end else begin
      rd_pointer      <= rd_pointer_next;
      rd_pointer_gray <= to_gray(rd_pointer_next);
      if (!rd_link_up) rd_select <= DEPTH'(1);
      else if (rd_pop) rd_select <= {rd_select[DEPTH-2:0], rd_select[DEPTH-1]};
    end
  end

  // Marked words in hand. The flag is registered from this cycle's words less the one taken now,
  // so it never shows a word that has left, and it shows a new word one cycle late.
  if (MARK_MASK == '0) begin : gen_no_mark
    assign rd_marked = 1'b0;
  end else begin : gen_mark
    logic [DEPTH-1:0] rd_in_hand;
    logic [DEPTH-1:0] rd_mark_bits;
    logic             rd_marked_next;

    always_comb begin
      for (int i = 0; i < DEPTH; i++) begin
        logic [AddrW-1:0] offset;
        offset = AddrW'(i) - rd_pointer[AddrW-1:0];
        rd_in_hand[i] = {1'b0, offset} < rd_level;
        rd_mark_bits[i] = |(storage[i] & MARK_MASK);
      end
    end

    assign rd_marked_next = |(rd_in_hand & rd_mark_bits & ~(rd_select &{DEPTH{rd_pop}}));

    always_ff @(posedge rd_clk or negedge rd_rst_n) begin
      if (!rd_rst_n) rd_marked <= 1'b0;
      else rd_marked <= rd_link_up && rd_marked_next;
    end

`ifndef SYNTHESIS
    // Words written and not yet read, against the write side's own pointer, which only a
    // simulation can read from the read clock
    logic [DEPTH-1:0] rd_unread;

    always_comb begin
      for (int i = 0; i < DEPTH; i++) begin
        logic [AddrW-1:0] offset;
        offset = AddrW'(i) - rd_pointer[AddrW-1:0];
        rd_unread[i] = {1'b0, offset} < PtrW'(wr_pointer - rd_pointer);
      end
    end

    // The flag shows only marked words still unread
    property p_mark_unread;
      @(posedge rd_clk) disable iff (!rd_rst_n || !wr_rst_n)
          rd_marked && rd_link_up && wr_link_up |-> |(rd_unread & rd_mark_bits);
    endproperty

    // A marked word in hand shows in the next cycle unless it is read now
    property p_mark_head_shown;
      @(posedge rd_clk) disable iff (!rd_rst_n)
          rd_valid && !rd_ready && |(rd_data & MARK_MASK) |=> rd_marked;
    endproperty

    property p_mark_behind_shown;
      @(posedge rd_clk) disable iff (!rd_rst_n)
          rd_link_up && |(rd_in_hand & rd_mark_bits & ~rd_select) |=> rd_marked;
    endproperty

    // Clear in a read reset, and from the cycle after the link falls, which a write reset causes
    property p_mark_clear_in_reset;
      @(posedge rd_clk) !rd_rst_n |-> !rd_marked;
    endproperty

    property p_mark_clear_while_down;
      @(posedge rd_clk) disable iff (!rd_rst_n) !rd_link_up |=> !rd_marked;
    endproperty

    a_mark_unread :
    assert property (p_mark_unread);
    a_mark_head_shown :
    assert property (p_mark_head_shown);
    a_mark_behind_shown :
    assert property (p_mark_behind_shown);
    a_mark_clear_in_reset :
    assert property (p_mark_clear_in_reset);
    a_mark_clear_while_down :
    assert property (p_mark_clear_while_down);
`endif
  end

  // Event toggles
  for (genvar i = 0; i < NUM_EVENTS; i++) begin : gen_event
    mts_cdc_event #(
        .WIDTH(EVENT_W)
    ) u_event (
        .src_clk    (wr_clk),
        .src_rst_n  (wr_rst_n),
        .src_link_up(wr_link_up),
        .src_event  (wr_event[i]),
        .src_data   (wr_event_data[i]),
        .dst_clk    (rd_clk),
        .dst_rst_n  (rd_rst_n),
        .dst_link_up(rd_link_up),
        .dst_event  (rd_event[i]),
        .dst_data   (rd_event_data[i])
    );
  end

`ifndef SYNTHESIS
  // Parameters
  if (DEPTH < 2 || (DEPTH & (DEPTH - 1)) != 0) begin : gen_depth_check
    $error("mts_cdc_fifo DEPTH must be a power of two");
  end

  // Handshakes on both ports
  property p_write_held;
    @(posedge wr_clk) disable iff (!wr_rst_n)
        wr_valid && !wr_ready && wr_link_up |=> !wr_link_up || (wr_valid && $stable(
        wr_data
    ));
  endproperty

  property p_read_held;
    @(posedge rd_clk) disable iff (!rd_rst_n)
        rd_valid && !rd_ready |=> !rd_link_up || (rd_valid && $stable(
        rd_data
    ));
  endproperty

  // No overflow or underflow, as each side sees it and against the other side's own pointer
  property p_no_overflow;
    @(posedge wr_clk) disable iff (!wr_rst_n) wr_push |-> wr_level < Full;
  endproperty

  property p_true_level;
    @(posedge wr_clk) disable iff (!wr_rst_n || !rd_rst_n)
        wr_link_up && rd_link_up |-> PtrW'(wr_pointer - rd_pointer) <= Full;
  endproperty

  property p_no_underflow;
    @(posedge rd_clk) disable iff (!rd_rst_n || !wr_rst_n)
        rd_pop && wr_link_up |-> rd_pointer != wr_pointer;
  endproperty

  // The acknowledge never outlives the request it answers. Like the event check, this reads a
  // write-side flop from the read clock, which only a simulation can do.
  property p_ack_needs_request;
    @(posedge rd_clk) disable iff (!rd_rst_n) rd_ack |-> wr_request;
  endproperty

  // Pointers empty while the link is down
  property p_write_empty_while_down;
    @(posedge wr_clk) disable iff (!wr_rst_n)
        wr_state != WrUp |-> wr_pointer == '0 && wr_pointer_gray == '0;
  endproperty

  property p_read_select;
    @(posedge rd_clk) disable iff (!rd_rst_n) rd_select == DEPTH'(1) << rd_pointer[AddrW-1:0];
  endproperty

  property p_read_empty_while_down;
    @(posedge rd_clk) disable iff (!rd_rst_n)
        rd_state != RdUp |-> rd_pointer == '0 && rd_pointer_gray == '0;
  endproperty

  property p_write_closed_while_down;
    @(posedge wr_clk) disable iff (!wr_rst_n) !wr_link_up |-> !wr_ready && wr_level == '0;
  endproperty

  property p_read_closed_while_down;
    @(posedge rd_clk) disable iff (!rd_rst_n) !rd_link_up |-> !rd_valid && rd_level == '0;
  endproperty

  // Each side comes up only on an empty view of the other side's pointer
  property p_read_up_empty;
    @(posedge rd_clk) disable iff (!rd_rst_n) $rose(
        rd_link_up
    ) |-> wr_pointer_seen == '0;
  endproperty

  property p_write_up_empty;
    @(posedge wr_clk) disable iff (!wr_rst_n) $rose(
        wr_link_up
    ) |-> rd_pointer_seen == '0;
  endproperty

  // Gray pointers move by one bit at most while the link is up
  property p_write_gray_step;
    @(posedge wr_clk) disable iff (!wr_rst_n) wr_link_up |=> $countones(
        wr_pointer_gray ^ $past(wr_pointer_gray)
    ) <= 1;
  endproperty

  property p_read_gray_step;
    @(posedge rd_clk) disable iff (!rd_rst_n) rd_link_up |=> $countones(
        rd_pointer_gray ^ $past(rd_pointer_gray)
    ) <= 1;
  endproperty

  a_write_held :
  assert property (p_write_held);
  a_read_held :
  assert property (p_read_held);
  a_no_overflow :
  assert property (p_no_overflow);
  a_true_level :
  assert property (p_true_level);
  a_no_underflow :
  assert property (p_no_underflow);
  a_ack_needs_request :
  assert property (p_ack_needs_request);
  a_write_empty_while_down :
  assert property (p_write_empty_while_down);
  a_read_select :
  assert property (p_read_select);
  a_read_empty_while_down :
  assert property (p_read_empty_while_down);
  a_write_closed_while_down :
  assert property (p_write_closed_while_down);
  a_read_closed_while_down :
  assert property (p_read_closed_while_down);
  a_read_up_empty :
  assert property (p_read_up_empty);
  a_write_up_empty :
  assert property (p_write_up_empty);
  a_write_gray_step :
  assert property (p_write_gray_step);
  a_read_gray_step :
  assert property (p_read_gray_step);
`endif

endmodule
