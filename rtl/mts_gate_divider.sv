// Shared sequential divider of the gate engines: floor modulo of a 64-bit difference.
//
// A port's request is granted round robin, and the divider then computes (a - b) floor mod d
// one quotient bit per cycle. The operand a is either the port's own or the PTP time of the
// grant cycle, which comes back with the result. Every add is cut into 16-bit pieces with a
// registered carry, and the result follows the grant after exactly DIVIDE_CYCLES cycles.
module mts_gate_divider
  import mts_pkg::*;
#(
    parameter int NUM_PORTS = BusNumPorts
) (
    input logic clk,
    /* verilator lint_off SYNCASYNCNET */
    // The assertions' disable iff reads the reset as well, never a flop.
    input logic rst_n,
    /* verilator lint_on SYNCASYNCNET */

    input  logic [TimeNsW-1:0] now_ns,
    input  logic               req      [NUM_PORTS],
    input  logic               use_now  [NUM_PORTS],
    input  logic [TimeNsW-1:0] a        [NUM_PORTS],
    input  logic [TimeNsW-1:0] b        [NUM_PORTS],
    input  logic [       31:0] d        [NUM_PORTS],
    output logic               grant    [NUM_PORTS],
    output logic               done     [NUM_PORTS],
    output logic [       31:0] remainder,
    output logic               negative,
    output logic [TimeNsW-1:0] sampled_a
);


  localparam int PortIdxW = NUM_PORTS > 1 ? $clog2(NUM_PORTS) : 1;
  localparam int DivideSteps = TimeNsW;
  localparam int PieceW = 16;
  localparam int Pieces = TimeNsW / PieceW;

  typedef enum logic [2:0] {
    DivIdle,
    DivGrant,
    DivSub,
    DivPrep,
    DivStep,
    DivFixLoad,
    DivFixLow,
    DivFixHigh
  } div_state_e;

  div_state_e state;
  logic [PortIdxW-1:0] port;
  logic [PortIdxW-1:0] last_port;
  logic [TimeNsW-1:0] operand_a;
  logic [TimeNsW-1:0] operand_b;
  logic [TimeNsW-1:0] magnitude;
  logic [TimeNsW-1:0] reverse;
  logic borrow;
  logic reverse_borrow;
  logic [31:0] divisor;
  logic [31:0] partial;
  logic [PieceW-1:0] low_difference;
  logic [PieceW:0] divisor_negated;
  logic low_borrow;
  logic [PieceW-1:0] fix_low;
  logic fix_borrow;
  logic [31:0] fix_divisor;
  logic [31:0] fix_partial;
  logic partial_nonzero;
  logic [5:0] step;

  // Round-robin pick
  logic pick_valid;
  logic [PortIdxW-1:0] pick;

  // The next request above the last port wins, else the lowest one
  logic [NUM_PORTS-1:0] request;
  logic [NUM_PORTS-1:0] above;

  always_comb begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      request[p] = req[p];
      above[p]   = req[p] && PortIdxW'(p) > last_port;
    end
    pick_valid = |request;
    pick = '0;
    for (int p = NUM_PORTS - 1; p >= 0; p--) if (request[p]) pick = PortIdxW'(p);
    if (|above) for (int p = NUM_PORTS - 1; p >= 0; p--) if (above[p]) pick = PortIdxW'(p);
  end

  always_comb begin
    for (int p = 0; p < NUM_PORTS; p++) grant[p] = state == DivGrant && port == PortIdxW'(p);
  end

  logic [NUM_PORTS-1:0] done_q;

  always_comb begin
    for (int p = 0; p < NUM_PORTS; p++) done[p] = done_q[p];
  end

  // Difference pieces, both ways
  logic [PieceW-1:0] piece_forward;
  logic [PieceW-1:0] piece_reverse;
  logic piece_borrow;
  logic piece_reverse_borrow;

  assign {piece_borrow, piece_forward} = {1'b0, operand_a[PieceW-1:0]} -
      {1'b0, operand_b[PieceW-1:0]} - (PieceW + 1)'(borrow);
  assign {piece_reverse_borrow, piece_reverse} = {1'b0, operand_b[PieceW-1:0]} -
      {1'b0, operand_a[PieceW-1:0]} - (PieceW + 1)'(reverse_borrow);

  // Magnitude of the difference
  logic negative_next;
  logic [TimeNsW-1:0] magnitude_next;

  assign negative_next  = magnitude[TimeNsW-1];
  assign magnitude_next = negative_next ? reverse : magnitude;

  // One quotient bit per step
  // The shifted remainder {partial, bit} is below twice the divisor. Its low piece was
  // subtracted a cycle ahead, so only the high piece and the choice remain in the step, and
  // the next low piece is subtracted for both outcomes at once.
  // The top bit of a taken difference is always zero, the remainder being below the divisor.
  /* verilator lint_off UNUSEDSIGNAL */
  logic [PieceW:0] high_difference;
  /* verilator lint_on UNUSEDSIGNAL */
  logic high_borrow;
  logic taken;
  logic [31:0] partial_next;
  logic [PieceW-1:0] taken_low;
  logic [PieceW-1:0] kept_low;
  logic taken_low_borrow;
  logic kept_low_borrow;

  assign {high_borrow, high_difference} = {1'b0, partial[31:PieceW-1]} -
      {2'b0, divisor[31:PieceW]} - (PieceW + 2)'(low_borrow);
  assign taken = !high_borrow;
  assign partial_next = taken ? {high_difference[PieceW-1:0], low_difference} :
      {partial[30:0], magnitude[TimeNsW-1]};

  assign {taken_low_borrow, taken_low} = {1'b0, low_difference[PieceW-2:0],
      magnitude[TimeNsW-2]} - {1'b0, divisor[PieceW-1:0]};
  // The kept outcome adds the negated divisor, so that synthesis finds no second subtract to
  // share with the taken outcome, which would put the choice ahead of the low piece.
  logic [PieceW+1:0] kept_sum;
  assign kept_sum = {2'b0, partial[PieceW-3:0], magnitude[TimeNsW-1:TimeNsW-2]} +
      {1'b0, divisor_negated};
  assign kept_low = kept_sum[PieceW-1:0];
  assign kept_low_borrow = !kept_sum[PieceW];

  // Floor modulo of a negative difference
  logic [PieceW-1:0] fix_low_next;
  logic fix_borrow_next;
  logic [PieceW-1:0] fix_high;

  assign {fix_borrow_next, fix_low_next} = {1'b0, fix_divisor[PieceW-1:0]} -
      {1'b0, fix_partial[PieceW-1:0]};
  assign fix_high = fix_divisor[31:PieceW] - fix_partial[31:PieceW] - PieceW'(fix_borrow);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state <= DivIdle;
      port <= '0;
      last_port <= PortIdxW'(NUM_PORTS - 1);
      operand_a <= '0;
      operand_b <= '0;
      magnitude <= '0;
      reverse <= '0;
      borrow <= 1'b0;
      reverse_borrow <= 1'b0;
      divisor <= '0;
      partial <= '0;
      low_difference <= '0;
      divisor_negated <= '0;
      low_borrow <= 1'b0;
      fix_low <= '0;
      fix_borrow <= 1'b0;
      fix_divisor <= '0;
      fix_partial <= '0;
      partial_nonzero <= 1'b0;
      negative <= 1'b0;
      step <= '0;
      done_q <= '0;
      remainder <= '0;
      sampled_a <= '0;
    end else begin
      done_q <= '0;
      unique case (state)
        DivIdle: begin
          if (pick_valid) begin
            port <= pick;
            last_port <= pick;
            state <= DivGrant;
          end
        end

        DivGrant: begin
          operand_a <= use_now[port] ? now_ns : a[port];
          operand_b <= b[port];
          divisor <= d[port];
          borrow <= 1'b0;
          reverse_borrow <= 1'b0;
          step <= '0;
          state <= DivSub;
        end

        // Both differences, low piece first
        DivSub: begin
          if (step == '0) sampled_a <= operand_a;
          operand_a <= operand_a >> PieceW;
          operand_b <= operand_b >> PieceW;
          magnitude <= {piece_forward, magnitude[TimeNsW-1:PieceW]};
          reverse <= {piece_reverse, reverse[TimeNsW-1:PieceW]};
          borrow <= piece_borrow;
          reverse_borrow <= piece_reverse_borrow;
          step <= step + 6'd1;
          if (step == 6'(Pieces - 1)) state <= DivPrep;
        end

        DivPrep: begin
          negative <= negative_next;
          magnitude <= magnitude_next;
          partial <= '0;
          // The first step never takes the divisor, which is at least MIN_INTERVAL, so a forced
          // borrow stands in for its low piece.
          low_difference <= '0;
          low_borrow <= 1'b1;
          divisor_negated <= (PieceW + 1)'(1 << PieceW) - {1'b0, divisor[PieceW-1:0]};
          step <= '0;
          state <= DivStep;
        end

        DivStep: begin
          partial <= partial_next;
          low_difference <= taken ? taken_low : kept_low;
          low_borrow <= taken ? taken_low_borrow : kept_low_borrow;
          magnitude <= {magnitude[TimeNsW-2:0], 1'b0};
          step <= step + 6'd1;
          if (step == 6'(DivideSteps - 1)) state <= DivFixLoad;
        end

        // The correction works on copies, so that synthesis does not share the step's
        // subtractors with it and put a state-driven operand select into the step.
        DivFixLoad: begin
          fix_divisor <= divisor;
          fix_partial <= partial;
          state <= DivFixLow;
        end
        DivFixLow: begin
          fix_low <= fix_low_next;
          fix_borrow <= fix_borrow_next;
          partial_nonzero <= fix_partial != '0;
          state <= DivFixHigh;
        end
        DivFixHigh: begin
          remainder <= negative && partial_nonzero ? {fix_high, fix_low} : fix_partial;
          done_q[port] <= 1'b1;
          state <= DivIdle;
        end

        default: state <= DivIdle;
      endcase
    end
  end

`ifndef SYNTHESIS
  // A port holds its request and operands until granted
  // Past values are kept at module level, because the simulator used for coverage takes the
  // past of a signal in a generate loop from its first instance.
  logic               use_now_past[NUM_PORTS];
  logic [TimeNsW-1:0] b_past      [NUM_PORTS];
  logic [       31:0] d_past      [NUM_PORTS];

  always_ff @(posedge clk) begin
    use_now_past <= use_now;
    b_past <= b;
    d_past <= d;
  end

  for (genvar p = 0; p < NUM_PORTS; p++) begin : gen_check
    assert property (@(posedge clk) disable iff (!rst_n) req[p] && !grant[p] |=> req[p]);
    assert property (@(posedge clk) disable iff (!rst_n) req[p] && !grant[p] |=> use_now[p] === use_now_past[p] && b[p] === b_past[p] && d[p] === d_past[p]);
    assert property (@(posedge clk) disable iff (!rst_n)
        grant[p] |-> d[p] >= 32'(mts_gcl_pkg::MinIntervalNs));
  end
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(done_q));
  assert property (@(posedge clk) disable iff (!rst_n) state == DivGrant |-> req[port]);
`endif

endmodule
