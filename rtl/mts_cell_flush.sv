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

  flush_state_e flush_state;
  logic [DrainW-1:0] drain_count;
  logic all_idle;
  logic flush_trigger;
  logic [CellW:0] frames_live;

  assign seq_last = seq_active && seq_addr == CellW'(NumCells - 1);
  assign flush_trigger = init_done && flush_state == FlushIdle &&
      (flush_req_ext || link_double || info_double || count_double);

  always_comb begin
    all_idle = admission_idle && own_idle;
    for (int port = 0; port < int'(NUM_PORTS); port++)
    all_idle = all_idle && ingress_idle[port] && egress_idle[port];
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flush_state <= FlushIdle;
      seq_active <= 1'b1;
      seq_addr <= '0;
      init_done <= 1'b0;
      drain_count <= '0;
      flush_active <= 1'b0;
      flush_clear <= 1'b0;
      evt_flush <= 1'b0;
      evt_frames_lost <= '0;
    end else begin
      flush_clear <= 1'b0;
      evt_flush   <= 1'b0;
      if (seq_active) seq_addr <= seq_addr + 1'b1;
      if (seq_last) seq_active <= 1'b0;
      if (seq_last && flush_state == FlushIdle) init_done <= 1'b1;

      unique case (flush_state)
        FlushIdle: begin
          if (flush_trigger) begin
            flush_state <= FlushDrain;
            flush_active <= 1'b1;
            evt_flush <= 1'b1;
            evt_frames_lost <= frames_live;
            drain_count <= '0;
          end
        end
        FlushDrain: begin
          // Units see flush_active a cycle late, so idle counts only after a few cycles
          if (drain_count != DrainW'(DrainWait)) drain_count <= drain_count + 1'b1;
          else if (all_idle) begin
            flush_state <= FlushRebuild;
            seq_active <= 1'b1;
            seq_addr <= '0;
          end
        end
        FlushRebuild: begin
          if (seq_last) begin
            flush_state <= FlushClear;
            flush_clear <= 1'b1;
          end
        end
        FlushClear: begin
          flush_state  <= FlushIdle;
          flush_active <= 1'b0;
        end
        default: flush_state <= FlushIdle;
      endcase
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
