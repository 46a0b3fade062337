// Two-word output queue of a receive MAC
//
// A frame's last word can follow a full word by one cycle, so the MAC writes into two words of
// its own ahead of the receive FIFO. A word that finds both taken is an overflow, which the MAC
// turns into an abort. A held tail word (an oversize cut byte or a spilled last word) goes in as
// soon as there is room, and a word of the next frame that comes while it still waits is an
// overflow too, so the frames never interleave. A held abort goes in when the MAC has no word of
// its own to write.
module mts_rx_queue
  import mts_pkg::*;
  import mts_mac_pkg::*;
(
    input logic rx_clk,
    /* verilator lint_off SYNCASYNCNET */
    // The assertions' disable iff reads the reset as well, never a flop.
    input logic rx_rst_n,
    /* verilator lint_on SYNCASYNCNET */

    input logic link_up,

    // Words from the MAC
    input  logic         emit,
    input  mac_rx_word_t emit_word,
    input  logic         tail_pending,
    input  mac_rx_word_t tail_word,
    input  logic         abort_pending,
    input  logic         abort_first,
    input  mm_rx_side_t  abort_side,
    output logic         overflow,
    output logic         push_tail,
    output logic         push_abort,

    output logic         fifo_valid,
    input  logic         fifo_ready,
    output mac_rx_word_t fifo_word
);

  mac_rx_word_t [1:0] queue_word;
  logic         [1:0] queue_count;
  logic               push;
  mac_rx_word_t       push_word;
  logic               out_free;

  assign out_free   = queue_count != 2'd2 || fifo_ready;
  assign overflow   = emit && (!out_free || tail_pending);
  assign push_tail  = tail_pending && out_free;
  assign push_abort = !emit && !tail_pending && abort_pending && out_free;

  always_comb begin
    push = link_up && (push_tail || push_abort || (emit && !overflow));
    push_word = emit_word;
    if (push_tail) begin
      push_word = tail_word;
    end else if (push_abort) begin
      push_word.side = abort_side;
      push_word.word = '{
          first: abort_first,
          last: 1'b1,
          empty: 1'b0,
          status: MacAborted,
          other_ends: '0,
          bytes_m1: 3'd0,
          data: 64'd0
      };
    end
  end

  always_ff @(posedge rx_clk or negedge rx_rst_n) begin
    if (!rx_rst_n) begin
      queue_count <= '0;
    end else if (!link_up) begin
      queue_count <= '0;
    end else begin
      queue_count <= queue_count + 2'(push) - 2'(fifo_valid && fifo_ready);
    end
  end

  always_ff @(posedge rx_clk) begin
    if (fifo_valid && fifo_ready) begin
      queue_word[0] <= queue_count == 2'd2 ? queue_word[1] : push_word;
      if (push) queue_word[1] <= push_word;
    end else if (push) begin
      if (queue_count == 2'd0) queue_word[0] <= push_word;
      else queue_word[1] <= push_word;
    end
  end

  assign fifo_valid = queue_count != 2'd0;
  assign fifo_word  = queue_word[0];

`ifndef SYNTHESIS
  // Every word written finds room
  property p_push_room;
    @(posedge rx_clk) disable iff (!rx_rst_n || !link_up)
      push |-> queue_count != 2'd2 || (fifo_valid && fifo_ready);
  endproperty

  property p_count_bound;
    @(posedge rx_clk) disable iff (!rx_rst_n) queue_count <= 2'd2;
  endproperty

  // Frames never interleave: a first word follows exactly a last word
  logic pushed_in_frame;

  always_ff @(posedge rx_clk or negedge rx_rst_n) begin
    if (!rx_rst_n) pushed_in_frame <= 1'b0;
    else if (!link_up) pushed_in_frame <= 1'b0;
    else if (push) pushed_in_frame <= !push_word.word.last;
  end

  property p_frames_whole;
    @(posedge rx_clk) disable iff (!rx_rst_n || !link_up) push |-> push_word.word.first == !pushed_in_frame;
  endproperty

  a_frames_whole :
  assert property (p_frames_whole);
  a_push_room :
  assert property (p_push_room);
  a_count_bound :
  assert property (p_count_bound);
`endif

endmodule
