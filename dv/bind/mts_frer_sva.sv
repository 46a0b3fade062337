// FRER checks: every operation starts from the state that the operation before it on the same
// stream left, as if the table took one frame at a time
module mts_frer_sva #(
    parameter int NUM_STREAMS = 64,
    parameter int STREAM_W    = 6,
    parameter int ENTRY_W     = 64
) (
    input logic                clk,
    input logic                rst_n,
    input logic                data_valid,
    input logic [STREAM_W-1:0] data_stream,
    input logic [ ENTRY_W-1:0] base_entry,
    input logic                base_broken,
    input logic                x2_valid,
    input logic                x2_write,
    input logic [STREAM_W-1:0] x2_stream,
    input logic [ ENTRY_W-1:0] x2_next
);

  // State after the last operation on each stream, and whether it is known
  logic [ENTRY_W-1:0] state          [NUM_STREAMS];
  logic               known          [NUM_STREAMS];
  logic [ENTRY_W-1:0] expected;
  logic               expected_known;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int stream = 0; stream < NUM_STREAMS; stream++) known[stream] <= 1'b0;
    end else begin
      if (data_valid && base_broken) known[data_stream] <= 1'b0;
      if (x2_valid && x2_write) begin
        state[x2_stream] <= x2_next;
        known[x2_stream] <= 1'b1;
      end
    end
  end

  assign expected = state[data_stream];
  assign expected_known = known[data_stream];

  assert property (@(posedge clk) disable iff (!rst_n)
                   data_valid && !base_broken && expected_known |-> base_entry == expected)
  else
    $error(
        "stream %0d: operation starts from %h, the last result was %h",
        $sampled(
            data_stream
        ),
        $sampled(
            base_entry
        ),
        $sampled(
            expected
        )
    );

endmodule

bind mts_frer mts_frer_sva #(
    .NUM_STREAMS(NumStreams),
    .STREAM_W   (StreamW),
    .ENTRY_W    (EntryW)
) u_frer_sva (
    .clk        (clk),
    .rst_n      (rst_n),
    .data_valid (data_valid),
    .data_stream(data_op.stream),
    .base_entry (base_entry),
    .base_broken(base_broken),
    .x2_valid   (x2_valid),
    .x2_write   (x2_write),
    .x2_stream  (x2_stream),
    .x2_next    (x2_next)
);
