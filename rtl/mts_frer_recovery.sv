// Recovery stages of the stream table
//
// The first stage registers an operation with the entry, counters and counter increments that
// forwarding chose, and the order of the frame against the entry with the history it leaves. The
// second decides pass or discard from these flags, chooses the next entry and counters, and forms
// the answer, which leaves in the cycle after.
module mts_frer_recovery
  import mts_pkg::*;
  import mts_csr_pkg::*;
  import mts_frer_pkg::*;
(
    input logic clk,
    /* verilator lint_off SYNCASYNCNET */
    // The assertions' disable iff reads the reset as well, never a flop.
    input logic rst_n,
    /* verilator lint_on SYNCASYNCNET */

    // Operation and its state after forwarding
    input logic      data_valid,
    input op_t       data_op,
    input entry_t    base_entry,
    input counters_t base_counters,
    input counters_t base_counted,
    input logic      base_broken,
    input order_t    base_order,

    // Result to write back and forward
    output logic                    x2_valid,
    output logic      [StreamW-1:0] x2_stream,
    output op_kind_e                x2_kind,
    output logic                    x2_broken,
    output logic                    x2_write,
    output entry_t                  x2_next,
    output counters_t               x2_next_counters,

    // Answers
    output logic        rsp_valid,
    output frer_rsp_t   rsp,
    output logic        cmd_rsp_valid,
    output stream_rsp_t cmd_rsp
);

  // First stage
  op_t x2_op;
  entry_t x2_entry;
  counters_t x2_counters;
  counters_t x2_counted;
  logic [SeqW-1:0] x2_gen_next;
  logic x2_rogue;
  logic x2_older_seq;
  logic x2_duplicate;
  logic x2_in_order;
  logic x2_expired;
  logic x2_seen;
  logic [FrerHistory-1:0] x2_shifted;
  logic [FrerHistory-1:0] x2_marked;
  logic [HistoryLenW-1:0] base_length;
  localparam int unsigned NumCounts = CountersW / CountW;
  localparam int unsigned HalfW = CountHalfW;

  logic [HalfW-1:0] x2_counted_low[NumCounts];
  logic [HalfW-1:0] x2_counted_high[NumCounts];
  logic [NumCounts-1:0] x2_low_full;
  logic [FrerHistory-1:0] base_keep;

  assign base_length = effective_length(base_entry.cfg.history_length);
  assign base_keep   = FrerHistory'((64'(1) << base_length) - 1);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) x2_valid <= 1'b0;
    else x2_valid <= data_valid;
  end

  always_ff @(posedge clk) begin
    if (data_valid) begin
      x2_op <= data_op;
      x2_entry <= base_entry;
      x2_counters <= base_counters;
      x2_gen_next <= base_entry.gen_seq + 1'b1;
      x2_broken <= base_broken;
      for (int count = 0; count < int'(NumCounts); count++) begin
        x2_counted_low[count] <= base_counted[CountW*count+:HalfW];
        x2_counted_high[count] <= base_counted[CountW*count+HalfW+:HalfW];
        x2_low_full[count] <= &base_counters[CountW*count+:HalfW];
      end
      x2_rogue <= base_order.rogue;
      x2_older_seq <= base_order.older_seq;
      x2_duplicate <= base_order.duplicate;
      x2_in_order <= base_order.in_order;
      x2_expired <= base_order.expired;
      x2_seen <= base_order.seen;
      x2_shifted <= base_order.shifted & base_keep;
      x2_marked <= base_order.marked;
    end
  end

  // Second recovery stage

  // Each count comes incremented in 16-bit halves from the data cycle, and the high half is chosen
  // here by the carry out of the low one, because the forwarding mux leaves no time for a 32-bit
  // increment there.
  always_comb begin
    for (int count = 0; count < int'(NumCounts); count++) begin
      x2_counted[CountW*count+:CountW] = {
        x2_low_full[count] ? x2_counted_high[count] : x2_counters[CountW*count+HalfW+:HalfW],
        x2_counted_low[count]
      };
    end
  end

  logic x2_recover;
  logic x2_take_any;
  logic x2_pass;
  frer_rsp_t x2_rsp;

  assign x2_recover  = x2_op.kind == OpFrame && x2_op.rtag_present && x2_entry.cfg.rec_enable;
  assign x2_take_any = x2_entry.take_any || x2_expired;

  always_comb begin
    x2_next = x2_entry;
    x2_next_counters = x2_counters;
    x2_pass = 1'b1;
    x2_rsp.discard = 1'b0;
    x2_rsp.seq = x2_op.seq;
    x2_rsp.rtag_mask = x2_entry.cfg.rtag_mask;
    x2_write = !x2_broken;

    unique case (x2_op.kind)
      OpWrite: begin
        if (x2_broken) begin
          x2_next = entry_after_reset(x2_op.cfg);
          x2_next_counters = '0;
        end
        x2_next.cfg = x2_op.cfg;
        x2_write = 1'b1;
      end
      OpReset: begin
        x2_next = entry_after_reset(x2_entry.cfg);
        x2_next_counters = '0;
      end
      OpRead: x2_write = 1'b0;
      default: begin
        if (x2_broken) begin
          x2_rsp.rtag_mask = x2_op.rtag_present ? '1 : '0;
        end else if (!x2_op.rtag_present) begin
          if (x2_entry.cfg.gen_enable) begin
            x2_rsp.seq = x2_entry.gen_seq;
            x2_next.gen_seq = x2_gen_next;
          end else begin
            x2_rsp.rtag_mask = '0;
          end
        end else if (x2_recover) begin
          if (x2_take_any) begin
            x2_next.take_any  = 1'b0;
            x2_next.recov_seq = x2_op.seq;
            if (!x2_entry.cfg.match) x2_next.history = FrerHistory'(1);
            else if (x2_expired) x2_next.history = '0;
            if (x2_expired) x2_next_counters.resets = x2_counted.resets;
          end else if (x2_duplicate) begin
            // Vector streams too, because a WRITE from match leaves a history without bit 0
            x2_pass = 1'b0;
          end else if (x2_entry.cfg.match) begin
            x2_next.recov_seq = x2_op.seq;
          end else if (x2_rogue) begin
            x2_pass = 1'b0;
            x2_next_counters.rogue = x2_counted.rogue;
          end else if (x2_older_seq) begin
            if (x2_seen) x2_pass = 1'b0;
            else x2_next.history = x2_marked;
          end else begin
            x2_next.history   = x2_shifted;
            x2_next.recov_seq = x2_op.seq;
          end

          if (x2_pass) begin
            x2_next.last_pass = x2_op.now;
            x2_next_counters.passed = x2_counted.passed;
            if (!x2_take_any && !x2_in_order)
              x2_next_counters.out_of_order = x2_counted.out_of_order;
          end else begin
            x2_rsp.discard = 1'b1;
            x2_next_counters.discarded = x2_counted.discarded;
          end
        end
      end
    endcase
  end

  // Answers
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rsp_valid <= 1'b0;
      cmd_rsp_valid <= 1'b0;
    end else begin
      rsp_valid <= x2_valid && x2_op.kind == OpFrame;
      cmd_rsp_valid <= x2_valid && x2_op.kind != OpFrame;
    end
  end

  always_ff @(posedge clk) begin
    if (x2_valid) begin
      rsp <= x2_rsp;
      cmd_rsp.double_error <= x2_broken;
      cmd_rsp.cfg <= x2_entry.cfg;
      cmd_rsp.gen_seq <= x2_entry.gen_seq;
      cmd_rsp.recov_seq <= x2_entry.recov_seq;
      cmd_rsp.take_any <= x2_entry.take_any;
      cmd_rsp.history <= x2_entry.history;
      cmd_rsp.passed <= x2_counters.passed;
      cmd_rsp.discarded <= x2_counters.discarded;
      cmd_rsp.out_of_order <= x2_counters.out_of_order;
      cmd_rsp.rogue <= x2_counters.rogue;
      cmd_rsp.resets <= x2_counters.resets;
    end
  end

  assign x2_stream = x2_op.stream;
  assign x2_kind   = x2_op.kind;

`ifndef SYNTHESIS
  // Distance of the frame behind RecovSeqNum, before and after this stage
  logic [SeqW-1:0] x2_entry_age;
  logic [SeqW-1:0] x2_next_age;
  logic [SeqW-1:0] x2_window;
  logic x2_vector;

  assign x2_entry_age = x2_entry.recov_seq - x2_op.seq;
  assign x2_next_age = x2_next.recov_seq - x2_op.seq;
  assign x2_window = SeqW'(effective_length(x2_entry.cfg.history_length));
  assign x2_vector = x2_valid && !x2_broken && x2_recover && !x2_entry.cfg.match;

  // Order flags found against the same entry that forwarding chose
  assert property (@(posedge clk) disable iff (!rst_n)
      x2_valid |-> x2_duplicate == (x2_entry_age == '0) &&
      x2_in_order == (x2_entry_age == '1));

  // A vector pass marks its own number inside the window
  assert property (@(posedge clk) disable iff (!rst_n)
      x2_vector && !x2_rsp.discard |-> x2_next_age < x2_window &&
      x2_next.history[HistoryIdxW'(x2_next_age)]);

  // A vector frame whose number is marked inside the window is discarded
  assert property (@(posedge clk) disable iff (!rst_n)
      x2_vector && !x2_take_any && x2_entry_age < x2_window &&
      x2_entry.history[HistoryIdxW'(x2_entry_age)] |-> x2_rsp.discard);
`endif

endmodule
