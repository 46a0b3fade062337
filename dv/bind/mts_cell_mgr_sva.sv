// Cell manager checks: a cell is granted only while no frame holds it, every count written back
// is the one that the admits and releases taken so far give, and the count of every admitted
// frame reaches zero once, after its last release
module mts_cell_mgr_sva
  import mts_pkg::*;
#(
    parameter int unsigned NUM_PORTS = 8
) (
    input logic                   clk,
    input logic                   rst_n,
    input logic                   alloc_first  [NUM_PORTS],
    input mm_stream_e             alloc_stream [NUM_PORTS],
    input logic                   alloc_ack    [NUM_PORTS],
    input logic                   alloc_ok     [NUM_PORTS],
    input logic       [CellW-1:0] alloc_cell   [NUM_PORTS],
    input logic                   admit_fire,
    input logic       [CellW-1:0] admit_head,
    input logic       [      3:0] admit_refcnt,
    input logic                   free_fire,
    input logic       [CellW-1:0] free_head,
    input logic                   rel_valid    [NUM_PORTS],
    input logic                   rel_ready    [NUM_PORTS],
    input logic       [CellW-1:0] rel_head     [NUM_PORTS],
    input logic                   flush_active,
    input logic                   seq_active,
    input logic                   seq_last,
    input logic                   count_wr_req,
    input logic       [CellW-1:0] count_wr_addr,
    input logic       [      3:0] count_written,
    input logic                   count_double,
    input logic                   zero,
    input logic       [CellW-1:0] zero_head
);

  // Cycles from taking an admit or release to its count write
  localparam int unsigned WriteLatency = 4;

  // Frame that holds each cell, named by its head cell
  logic                 owned       [    NumCells];
  logic [    CellW-1:0] owner       [    NumCells];
  logic [    CellW-1:0] port_head   [   NUM_PORTS] [NumStreamsPerPort];
  logic                 admitted    [    NumCells];
  logic [          3:0] copies_left [    NumCells];
  logic [NUM_PORTS-1:0] grant;
  logic [NUM_PORTS-1:0] grant_taken;
  logic                 taken;
  logic [    CellW-1:0] taken_head;
  logic [          3:0] taken_count;
  logic                 expect_valid[WriteLatency];
  logic [    CellW-1:0] expect_head [WriteLatency];
  logic [          3:0] expect_count[WriteLatency];

  // The one admit or release taken in this cycle and the count it leaves
  always_comb begin
    taken = admit_fire && !flush_active;
    taken_head = admit_head;
    taken_count = admit_refcnt;
    for (int port = 0; port < int'(NUM_PORTS); port++) begin
      if (rel_valid[port] && rel_ready[port] && !flush_active) begin
        taken = 1'b1;
        taken_head = rel_head[port];
        taken_count = copies_left[rel_head[port]] - 1'b1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int stage = 0; stage < int'(WriteLatency); stage++) expect_valid[stage] <= 1'b0;
    end else begin
      expect_valid[0] <= taken;
      expect_head[0]  <= taken_head;
      expect_count[0] <= taken_count;
      for (int stage = 1; stage < int'(WriteLatency); stage++) begin
        expect_valid[stage] <= expect_valid[stage-1];
        expect_head[stage]  <= expect_head[stage-1];
        expect_count[stage] <= expect_count[stage-1];
      end
    end
  end

  // Every count written back is the model's, in the order taken
  assert property (@(posedge clk) disable iff (!rst_n || flush_active)
                   expect_valid[WriteLatency-1] && expect_count[WriteLatency-1] != '0 &&
                       !count_double |-> count_wr_req &&
                       count_wr_addr == expect_head[WriteLatency-1] &&
                       count_written == expect_count[WriteLatency-1])
  else
    $error(
        "count of frame %0d written as %0d to %0d, model %0d",
        $sampled(
            expect_head[WriteLatency-1]
        ),
        $sampled(
            count_written
        ),
        $sampled(
            count_wr_addr
        ),
        $sampled(
            expect_count[WriteLatency-1]
        )
    );

  assert property (@(posedge clk) disable iff (!rst_n)
                   count_wr_req && !seq_active |-> expect_valid[WriteLatency-1] &&
                       expect_count[WriteLatency-1] != '0)
  else $error("count written with no admit or release behind it, or written as zero");

  always_comb begin
    for (int port = 0; port < int'(NUM_PORTS); port++) begin
      grant[port] = alloc_ack[port] && alloc_ok[port];
      grant_taken[port] = grant[port] && owned[alloc_cell[port]];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int index = 0; index < int'(NumCells); index++) begin
        owned[index] <= 1'b0;
        admitted[index] <= 1'b0;
      end
    end else if (seq_last) begin
      for (int index = 0; index < int'(NumCells); index++) begin
        owned[index] <= 1'b0;
        admitted[index] <= 1'b0;
      end
    end else begin
      // Chains given back: a dropped frame, or the last copy of an admitted one
      for (int index = 0; index < int'(NumCells); index++) begin
        if (owned[index] && (free_fire && !flush_active && owner[index] == free_head ||
                            zero && owner[index] == zero_head))
          owned[index] <= 1'b0;
      end
      if (zero) admitted[zero_head] <= 1'b0;

      for (int port = 0; port < int'(NUM_PORTS); port++) begin
        if (grant[port]) begin
          owned[alloc_cell[port]] <= 1'b1;
          owner[alloc_cell[port]] <= alloc_first[port] ? alloc_cell[port] :
              port_head[port][alloc_stream[port]];
          if (alloc_first[port]) port_head[port][alloc_stream[port]] <= alloc_cell[port];
        end
        if (rel_valid[port] && rel_ready[port] && !flush_active)
          copies_left[rel_head[port]] <= copies_left[rel_head[port]] - 1'b1;
      end

      if (admit_fire && !flush_active) begin
        admitted[admit_head] <= 1'b1;
        copies_left[admit_head] <= admit_refcnt;
      end
    end
  end

  // Granted only while no frame holds the cell
  assert property (@(posedge clk) disable iff (!rst_n || flush_active) grant_taken == '0)
  else $error("cell granted while a frame holds it (ports %b)", $sampled(grant_taken));

  // Zero once per admitted frame, after its last release
  assert property (@(posedge clk) disable iff (!rst_n || flush_active)
                   zero |-> admitted[zero_head] && copies_left[zero_head] == '0)
  else
    $error(
        "count of frame %0d reached zero with %0d copies left or twice",
        $sampled(
            zero_head
        ),
        $sampled(
            copies_left[zero_head]
        )
    );

endmodule

bind mts_cell_mgr mts_cell_mgr_sva #(
    .NUM_PORTS(NUM_PORTS)
) u_cell_mgr_sva (
    .clk          (clk),
    .rst_n        (rst_n),
    .alloc_first  (alloc_first),
    .alloc_stream (alloc_stream),
    .alloc_ack    (alloc_ack),
    .alloc_ok     (alloc_ok),
    .alloc_cell   (alloc_cell),
    .admit_fire   (admit_fire),
    .admit_head   (admit_head),
    .admit_refcnt (admit_refcnt),
    .free_fire    (free_valid && free_ready),
    .free_head    (free_head),
    .rel_valid    (rel_valid),
    .rel_ready    (rel_ready),
    .rel_head     (rel_head),
    .flush_active (flush_active),
    .seq_active   (seq_active),
    .seq_last     (seq_last),
    .count_wr_req (count_wr_req),
    .count_wr_addr(count_wr_addr),
    .count_written(count_wdata[CountWordW-1-:4]),
    .count_double (count_double),
    .zero         (frame_zero),
    .zero_head    (zero_head)
);
