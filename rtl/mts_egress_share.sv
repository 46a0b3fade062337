// Sharing of one port's buffer read slot, frame info and link reads and release path between its
// express and preemptible readers. A request goes first to the reader whose copy came earlier in
// commit order and then to the express reader, and it keeps its grant until it is answered, so
// the request seen downstream never changes while it waits. Answers come back in the order of
// the grants, so a small queue of reader numbers per read path sends each one home.
module mts_egress_share
  import mts_pkg::*;
#(
    parameter  int unsigned CELL_WORDS = BusCellWords,
    localparam int unsigned BUF_ADDR_W = CellW + $clog2(CELL_WORDS),
    localparam int unsigned NumReaders = NumStreamsPerPort
) (
    input logic clk,
    /* verilator lint_off SYNCASYNCNET */
    // The assertions' disable iff reads the reset as well, never a flop.
    input logic rst_n,
    /* verilator lint_on SYNCASYNCNET */

    // Stream of the copy that came first in commit order
    input mm_stream_e older,

    // Reader side, indexed by stream
    input  logic                  rd_fi_req   [NumReaders],
    input  logic [     CellW-1:0] rd_fi_head  [NumReaders],
    output logic                  rd_fi_ack   [NumReaders],
    output logic                  rd_fi_valid [NumReaders],
    input  logic                  rd_lk_req   [NumReaders],
    input  logic [     CellW-1:0] rd_lk_cell  [NumReaders],
    output logic                  rd_lk_ack   [NumReaders],
    output logic                  rd_lk_valid [NumReaders],
    input  logic                  rd_rel_valid[NumReaders],
    input  logic [     CellW-1:0] rd_rel_head [NumReaders],
    output logic                  rd_rel_ready[NumReaders],
    input  logic                  rd_br_req   [NumReaders],
    input  logic [BUF_ADDR_W-1:0] rd_br_addr  [NumReaders],
    output logic                  rd_br_ack   [NumReaders],
    output logic                  rd_br_valid [NumReaders],

    // Port side
    output logic                  fi_req,
    output logic [     CellW-1:0] fi_head,
    input  logic                  fi_ack,
    input  logic                  fi_valid,
    output logic                  lk_req,
    output logic [     CellW-1:0] lk_cell,
    input  logic                  lk_ack,
    input  logic                  lk_valid,
    output logic                  rel_valid,
    output logic [     CellW-1:0] rel_head,
    input  logic                  rel_ready,
    output logic                  br_req,
    output logic [BUF_ADDR_W-1:0] br_addr,
    input  logic                  br_ack,
    input  logic                  br_valid
);

  // Reads in flight per path: one frame info and one link read per reader, and two buffer
  // reads per reader behind its staging
  localparam int unsigned FiDepth = 2;
  localparam int unsigned BrDepth = 4;

  typedef enum logic [1:0] {
    PathFi,
    PathLk,
    PathRel,
    PathBr
  } path_e;

  localparam int unsigned NumPaths = 4;

  logic [NumReaders-1:0] request[NumPaths];
  logic locked[NumPaths];
  mm_stream_e locked_to[NumPaths];
  mm_stream_e grant[NumPaths];
  logic port_request[NumPaths];
  logic port_answer[NumPaths];

  always_comb begin
    for (int reader = 0; reader < int'(NumReaders); reader++) begin
      request[PathFi][reader]  = rd_fi_req[reader];
      request[PathLk][reader]  = rd_lk_req[reader];
      request[PathRel][reader] = rd_rel_valid[reader];
      request[PathBr][reader]  = rd_br_req[reader];
    end
    port_answer[PathFi]  = fi_ack;
    port_answer[PathLk]  = lk_ack;
    port_answer[PathRel] = rel_ready;
    port_answer[PathBr]  = br_ack;
  end

  // Grants: held while a request waits, else the older copy, else express
  for (genvar path = 0; path < NumPaths; path++) begin : gen_grant
    always_comb begin
      if (locked[path]) grant[path] = locked_to[path];
      else if (request[path][older]) grant[path] = older;
      else if (request[path][StreamExpress]) grant[path] = StreamExpress;
      else grant[path] = StreamPreemptible;
    end

    assign port_request[path] = request[path][grant[path]];

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        locked[path] <= 1'b0;
        locked_to[path] <= StreamExpress;
      end else begin
        locked[path] <= port_request[path] && !port_answer[path];
        locked_to[path] <= grant[path];
      end
    end
  end

  assign fi_req    = port_request[PathFi];
  assign fi_head   = rd_fi_head[grant[PathFi]];
  assign lk_req    = port_request[PathLk];
  assign lk_cell   = rd_lk_cell[grant[PathLk]];
  assign rel_valid = port_request[PathRel];
  assign rel_head  = rd_rel_head[grant[PathRel]];
  assign br_req    = port_request[PathBr];
  assign br_addr   = rd_br_addr[grant[PathBr]];

  always_comb begin
    for (int reader = 0; reader < int'(NumReaders); reader++) begin
      rd_fi_ack[reader]    = fi_ack && grant[PathFi] == mm_stream_e'(reader);
      rd_lk_ack[reader]    = lk_ack && grant[PathLk] == mm_stream_e'(reader);
      rd_rel_ready[reader] = rel_ready && grant[PathRel] == mm_stream_e'(reader);
      rd_br_ack[reader]    = br_ack && grant[PathBr] == mm_stream_e'(reader);
    end
  end

  // Owners of the reads in flight, oldest first
  mm_stream_e fi_owner[FiDepth];
  mm_stream_e lk_owner[FiDepth];
  mm_stream_e br_owner[BrDepth];
  logic [$clog2(FiDepth):0] fi_count;
  logic [$clog2(FiDepth):0] lk_count;
  logic [$clog2(BrDepth):0] br_count;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fi_count <= '0;
      lk_count <= '0;
      br_count <= '0;
    end else begin
      fi_count <= fi_count + ($clog2(
          FiDepth
      ) + 1)'(fi_req && fi_ack) - ($clog2(
          FiDepth
      ) + 1)'(fi_valid);
      lk_count <= lk_count + ($clog2(
          FiDepth
      ) + 1)'(lk_req && lk_ack) - ($clog2(
          FiDepth
      ) + 1)'(lk_valid);
      br_count <= br_count + ($clog2(
          BrDepth
      ) + 1)'(br_req && br_ack) - ($clog2(
          BrDepth
      ) + 1)'(br_valid);
    end
  end

  always_ff @(posedge clk) begin
    for (int slot = 0; slot < int'(FiDepth); slot++) begin
      if (fi_valid && slot < int'(FiDepth) - 1) fi_owner[slot] <= fi_owner[slot+1];
      if (fi_req && fi_ack && int'(fi_count) - int'(fi_valid) == slot)
        fi_owner[slot] <= grant[PathFi];
      if (lk_valid && slot < int'(FiDepth) - 1) lk_owner[slot] <= lk_owner[slot+1];
      if (lk_req && lk_ack && int'(lk_count) - int'(lk_valid) == slot)
        lk_owner[slot] <= grant[PathLk];
    end
    for (int slot = 0; slot < int'(BrDepth); slot++) begin
      if (br_valid && slot < int'(BrDepth) - 1) br_owner[slot] <= br_owner[slot+1];
      if (br_req && br_ack && int'(br_count) - int'(br_valid) == slot)
        br_owner[slot] <= grant[PathBr];
    end
  end

  always_comb begin
    for (int reader = 0; reader < int'(NumReaders); reader++) begin
      rd_fi_valid[reader] = fi_valid && fi_owner[0] == mm_stream_e'(reader);
      rd_lk_valid[reader] = lk_valid && lk_owner[0] == mm_stream_e'(reader);
      rd_br_valid[reader] = br_valid && br_owner[0] == mm_stream_e'(reader);
    end
  end

`ifndef SYNTHESIS
  // Answers only to reads in flight, and never more in flight than the queues hold
  assert property (@(posedge clk) disable iff (!rst_n) fi_valid |-> fi_count != '0)
  else $error("frame info answer with no read in flight");

  assert property (@(posedge clk) disable iff (!rst_n) lk_valid |-> lk_count != '0)
  else $error("link answer with no read in flight");

  assert property (@(posedge clk) disable iff (!rst_n) br_valid |-> br_count != '0)
  else $error("buffer answer with no read in flight");

  assert property (@(posedge clk) disable iff (!rst_n) fi_count <= ($clog2(
      FiDepth
  ) + 1)'(FiDepth) && lk_count <= ($clog2(
      FiDepth
  ) + 1)'(FiDepth) && br_count <= ($clog2(
      BrDepth
  ) + 1)'(BrDepth))
  else $error("more reads in flight than their owner queues hold");

  // A request waiting downstream keeps its reader and its address
  assert property (@(posedge clk) disable iff (!rst_n) br_req && !br_ack |=> br_req && $stable(
      br_addr
  ))
  else $error("shared buffer read changed before its slot");

  assert property (@(posedge clk) disable iff (!rst_n) fi_req && !fi_ack |=> fi_req && $stable(
      fi_head
  ))
  else $error("shared frame info read changed before its answer");

  assert property (@(posedge clk) disable iff (!rst_n) lk_req && !lk_ack |=> lk_req && $stable(
      lk_cell
  ))
  else $error("shared link read changed before its answer");

  assert property (@(posedge clk) disable iff (!rst_n)
                   rel_valid && !rel_ready |=> rel_valid && $stable(
      rel_head
  ))
  else $error("shared release changed before it was taken");
`endif

endmodule
