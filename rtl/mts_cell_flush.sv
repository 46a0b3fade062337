// Init walk and flush sequence of the cell manager.
// After reset, and again in the rebuild step of a flush, a sequencer walks every cell address so
// the link, frame info and count RAMs are written with good check bits. A flush stops service,
// waits until every pipeline reports idle, and only then starts the rebuild.
module mts_cell_flush
  import mts_pkg::*;
#(
    parameter int unsigned NUM_PORTS = BusNumPorts
) (
    input logic clk,
    /* verilator lint_off SYNCASYNCNET */
    // The assertions' disable iff reads the reset as well, never a flop.
    input logic rst_n,
    /* verilator lint_on SYNCASYNCNET */

    // Triggers
    input logic flush_req_ext,
    input logic link_double,
    input logic info_double,
    input logic count_double,

    // Idle reports
    input logic ingress_idle  [NUM_PORTS],
    input logic egress_idle   [NUM_PORTS],
    input logic admission_idle,
    input logic own_idle,

    // Frames held
    input logic admit_fire,
    input logic frame_zero,

    // Sequencer
    output logic             seq_active,
    output logic [CellW-1:0] seq_addr,
    output logic             seq_last,
    output logic             init_done,

    output logic           flush_active,
    output logic           flush_clear,
    output logic           evt_flush,
    output logic [CellW:0] evt_frames_lost
);

  localparam int unsigned DrainWait = 4;
  localparam int unsigned DrainW = $clog2(DrainWait + 1);

  typedef enum logic [1:0] {
    FlushIdle,
    FlushDrain,
    FlushRebuild,
    FlushClear
  } flush_state_e;

  // Sequence state, held in three copies. A flipped init_done would hold every table access and
  // cell request off for good, and a flipped state or seq_active could jam the sequence or start
  // a walk that rewrites live cells. flush_active and flush_clear are decoded from the vote.
  typedef struct packed {
    logic         init_done;
    logic         seq_active;
    flush_state_e state;
  } control_t;

  localparam control_t ControlReset = '{init_done: 1'b0, seq_active: 1'b1, state: FlushIdle};

  control_t [2:0] control_next;
  control_t [2:0] control_voted;
  control_t control;
  /* verilator lint_off UNUSEDSIGNAL */
  logic control_mismatch;
  /* verilator lint_on UNUSEDSIGNAL */

  flush_state_e flush_state;
  logic [DrainW-1:0] drain_count;
  logic drain_done;
  logic all_idle;
  logic flush_trigger;
  logic [CellW:0] frames_live;

  assign control = control_voted[0];
  assign flush_state = control.state;
  assign init_done = control.init_done;
  assign seq_active = control.seq_active;
  assign flush_active = flush_state != FlushIdle;
  assign flush_clear = flush_state == FlushClear;

  assign seq_last = seq_active && seq_addr == CellW'(NumCells - 1);
  assign flush_trigger = init_done && flush_state == FlushIdle &&
      (flush_req_ext || link_double || info_double || count_double);
  assign drain_done = drain_count == DrainW'(DrainWait) && all_idle;

  always_comb begin
    all_idle = admission_idle && own_idle;
    for (int port = 0; port < int'(NUM_PORTS); port++)
    all_idle = all_idle && ingress_idle[port] && egress_idle[port];
  end

  // Next state of each copy from its own vote
  always_comb begin
    for (int copy = 0; copy < 3; copy++) begin
      control_next[copy] = control_voted[copy];
      if (seq_last) control_next[copy].seq_active = 1'b0;
      if (seq_last && control_voted[copy].state == FlushIdle) control_next[copy].init_done = 1'b1;

      unique case (control_voted[copy].state)
        FlushIdle: if (flush_trigger) control_next[copy].state = FlushDrain;
        FlushDrain: begin
          if (drain_done) begin
            control_next[copy].state = FlushRebuild;
            control_next[copy].seq_active = 1'b1;
          end
        end
        FlushRebuild: if (seq_last) control_next[copy].state = FlushClear;
        FlushClear: control_next[copy].state = FlushIdle;
        default: control_next[copy].state = FlushIdle;
      endcase
    end
  end

  mts_tmr_reg #(
      .WIDTH      ($bits(control_t)),
      .RESET_VALUE(ControlReset)
  ) u_control (
      .clk       (clk),
      .rst_n     (rst_n),
      .next_state(control_next),
      .voted     (control_voted),
      .inj_valid (1'b0),
      .inj_copy  (2'd0),
      .inj_mask  ('0),
      .mismatch  (control_mismatch)
  );

  // Walk address, drain wait and flush events
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seq_addr <= '0;
      drain_count <= '0;
      evt_flush <= 1'b0;
      evt_frames_lost <= '0;
    end else begin
      evt_flush <= flush_trigger;
      if (flush_trigger) evt_frames_lost <= frames_live;

      if (flush_state == FlushDrain && drain_done) seq_addr <= '0;
      else if (seq_active) seq_addr <= seq_addr + 1'b1;

      // Units see flush_active a cycle late, so idle counts only after a few cycles
      if (flush_trigger) drain_count <= '0;
      else if (flush_state == FlushDrain && drain_count != DrainW'(DrainWait))
        drain_count <= drain_count + 1'b1;
    end
  end

  // Frames admitted and not yet released by their last copy. Both next values are ready before
  // the late zero of the release pipeline picks one.
  logic [CellW:0] live_up;
  logic [CellW:0] live_down;

  assign live_up   = frames_live + 1'b1;
  assign live_down = frames_live - 1'b1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) frames_live <= '0;
    else if (seq_last) frames_live <= '0;
    else if (admit_fire && !frame_zero) frames_live <= live_up;
    else if (frame_zero && !admit_fire) frames_live <= live_down;
  end

`ifndef SYNTHESIS
  assert property (@(posedge clk) disable iff (!rst_n) flush_state == FlushRebuild |-> seq_active)
  else $error("rebuild step without the sequencer");

  assert property (@(posedge clk) disable iff (!rst_n) seq_active && init_done |-> flush_active)
  else $error("sequencer running outside a flush after init");
`endif

endmodule
