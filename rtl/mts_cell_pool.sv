// Free list, allocation pool, quotas and the link RAM port of the cell manager.
// Free cells form a LIFO list through the link RAM. A refill engine pops the list head into a
// small pool from which one cell per cycle is granted, and a frame's whole chain goes back in one
// link write (link[tail] = list_head, list_head = head) when the release pipeline hands it over.
module mts_cell_pool
  import mts_pkg::*;
#(
    parameter int unsigned NUM_PORTS = BusNumPorts
) (
    input logic clk,
    /* verilator lint_off SYNCASYNCNET */
    // The assertions' disable iff reads the reset as well, never a flop.
    input logic rst_n,
    /* verilator lint_on SYNCASYNCNET */

    // Allocation per ingress port
    input  logic                   alloc_req       [NUM_PORTS],
    input  logic                   alloc_first     [NUM_PORTS],
    input  mm_stream_e             alloc_stream    [NUM_PORTS],
    output logic                   alloc_ack       [NUM_PORTS],
    output logic                   alloc_ok        [NUM_PORTS],
    output logic                   alloc_deny_quota[NUM_PORTS],
    output logic       [CellW-1:0] alloc_cell      [NUM_PORTS],

    input  logic [CellW:0] cfg_quota [NUM_PORTS],
    output logic [CellW:0] cells_used[NUM_PORTS],
    output logic [CellW:0] free_cells,

    // Chains from the release pipeline
    input  logic                splice_valid,
    output logic                splice_ready,
    input  logic [   CellW-1:0] splice_head,
    input  logic [   CellW-1:0] splice_tail,
    input  logic [CellCntW-1:0] splice_ncells,
    input  logic [   PortW-1:0] splice_port,

    // Egress link reads
    input  logic             lk_req  [NUM_PORTS],
    input  logic [CellW-1:0] lk_cell [NUM_PORTS],
    output logic             lk_ack  [NUM_PORTS],
    output logic             lk_valid[NUM_PORTS],
    output logic [CellW-1:0] lk_next [NUM_PORTS],

    // Sequencer and flush
    input logic             seq_active,
    input logic [CellW-1:0] seq_addr,
    input logic             seq_last,
    input logic             init_done,
    input logic             flush_active,

    // Link RAM
    output logic             link_req,
    output logic             link_we,
    output logic [CellW-1:0] link_addr,
    output logic [CellW-1:0] link_wdata,
    input  logic             link_rvalid,
    input  logic [CellW-1:0] link_rdata,
    input  logic             link_double_raw,
    output logic             link_double,

    output logic idle
);

  localparam int unsigned PortIdxW = NUM_PORTS > 1 ? $clog2(NUM_PORTS) : 1;
  localparam int unsigned PoolSize = 4;
  localparam int unsigned PoolCntW = $clog2(PoolSize + 1);
  localparam int unsigned PoolIdxW = $clog2(PoolSize);
  localparam int unsigned ReadLatency = 4;
  localparam logic [CellW:0] AllCells = (CellW + 1)'(NumCells);

  function automatic logic [PortIdxW-1:0] next_port(input logic [NUM_PORTS-1:0] request,
                                                    input logic [PortIdxW-1:0] last);
    logic [PortIdxW-1:0] choice;
    choice = '0;
    for (int port = int'(NUM_PORTS) - 1; port >= 0; port--) begin
      if (request[port]) choice = PortIdxW'(port);
    end
    for (int port = int'(NUM_PORTS) - 1; port >= 0; port--) begin
      if (request[port] && PortIdxW'(port) > last) choice = PortIdxW'(port);
    end
    return choice;
  endfunction

  // Link RAM read results
  typedef enum logic [1:0] {
    LinkNone,
    LinkRefill,
    LinkEgress
  } link_read_e;

  link_read_e link_pipe_kind[ReadLatency];
  logic [PortIdxW-1:0] link_pipe_port[ReadLatency];

  assign link_double = link_double_raw && link_pipe_kind[ReadLatency-1] != LinkNone;

  // Free list and pool
  logic [CellW-1:0] list_head;
  logic [CellW:0] list_count;
  logic list_busy;
  logic [CellW-1:0] pool[PoolSize];
  logic [PoolCntW-1:0] pool_count;
  logic [PoolIdxW-1:0] pool_top;
  logic [PoolIdxW-1:0] pool_next;
  logic refill_issue;
  logic splice_issue;

  // Allocation
  logic [NUM_PORTS-1:0] alloc_request;
  logic [PortIdxW-1:0] alloc_last;
  logic [PortIdxW-1:0] alloc_port;
  logic [NUM_PORTS-1:0] alloc_above;
  logic [NUM_PORTS-1:0] alloc_pick;
  logic alloc_grant;
  logic alloc_give;
  logic alloc_quota_full;
  logic [NUM_PORTS-1:0] quota_full;
  logic [CellW:0] quota[NUM_PORTS];
  logic [CellW:0] held[NUM_PORTS];
  logic [CellW:0] held_less[NUM_PORTS];
  logic returned;
  logic [PortW-1:0] returned_port;
  logic [CellCntW-1:0] returned_cells;
  // Each stream of a port grows its own chain, since a frame of one stream can be under
  // reception between the cells of a frame of the other
  logic [CellW-1:0] last_cell[NUM_PORTS][NumStreamsPerPort];
  logic link_write_pending;
  logic [CellW-1:0] link_write_addr;
  logic [CellW-1:0] link_write_data;
  logic serving;

  assign serving   = init_done && !flush_active;
  assign pool_top  = PoolIdxW'(pool_count - 1'b1);
  assign pool_next = PoolIdxW'(pool_count);

  always_comb begin
    for (int port = 0; port < int'(NUM_PORTS); port++) alloc_request[port] = alloc_req[port];
  end

  // Quotas are registered, so a new PORT_QUOTA applies a cycle after its write, and compared
  // for every port beside the arbiter, which then picks one bit
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int port = 0; port < int'(NUM_PORTS); port++) quota[port] <= '0;
    end else begin
      quota <= cfg_quota;
    end
  end

  always_comb begin
    for (int port = 0; port < int'(NUM_PORTS); port++) quota_full[port] = held[port] >= quota[port];
  end

  // The grant is found as a one-hot word, because ports wait on the answer in the same cycle.
  // It goes to the lowest requesting port above the last one granted, else to the lowest.
  always_comb begin
    logic [NUM_PORTS-1:0] after_last;
    for (int port = 0; port < int'(NUM_PORTS); port++)
    alloc_above[port] = PortIdxW'(port) > alloc_last;
    after_last = alloc_request & alloc_above;
    if (after_last != '0) alloc_pick = after_last & (~after_last + 1'b1);
    else alloc_pick = alloc_request & (~alloc_request + 1'b1);
  end

  assign alloc_port = next_port(alloc_request, alloc_last);
  assign alloc_quota_full = |(alloc_pick & quota_full);
  assign cells_used = held;

  // Grant from the pool, deny on quota or an empty buffer, wait while the pool refills.
  // Nothing is granted during init or a flush: every request is denied at once.
  always_comb begin
    alloc_grant = 1'b0;
    alloc_give  = 1'b0;
    if (|alloc_request) begin
      if (!serving) alloc_grant = 1'b1;
      else if (alloc_quota_full) alloc_grant = 1'b1;
      else if (pool_count != '0) begin
        alloc_grant = 1'b1;
        alloc_give  = 1'b1;
      end else if (list_count == '0) alloc_grant = 1'b1;
    end
    // The answer of each port holds only with its acknowledge, so it is given per port without
    // waiting for the grant
    for (int port = 0; port < int'(NUM_PORTS); port++) begin
      alloc_ack[port] = alloc_grant && alloc_pick[port];
      alloc_ok[port] = serving && !quota_full[port] && pool_count != '0;
      alloc_deny_quota[port] = serving && quota_full[port];
      alloc_cell[port] = pool[pool_top];
    end
  end

  // Link RAM port: sequencer, allocation link, splice, refill, egress reads
  logic [NUM_PORTS-1:0] lk_request;
  logic [PortIdxW-1:0] lk_last;
  logic [PortIdxW-1:0] lk_port;
  logic lk_grant;

  always_comb begin
    for (int port = 0; port < int'(NUM_PORTS); port++) lk_request[port] = lk_req[port];
  end

  assign lk_port = next_port(lk_request, lk_last);
  // The splice queue is empty while the sequencer runs, because nothing enters the release
  // pipeline during init and a flush empties the queue
  assign splice_issue = splice_valid && !link_write_pending && !list_busy && !flush_active;
  assign splice_ready = splice_issue;
  assign refill_issue = serving && !link_write_pending && !splice_valid &&
      !list_busy && list_count != '0 && pool_count < PoolCntW'(PoolSize);
  assign lk_grant = |lk_request && !seq_active && !link_write_pending && !splice_issue &&
      !refill_issue;

  always_comb begin
    for (int port = 0; port < int'(NUM_PORTS); port++)
    lk_ack[port] = lk_grant && lk_port == PortIdxW'(port);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      link_req <= 1'b0;
      link_we  <= 1'b0;
      lk_last  <= '0;
    end else begin
      link_req <= seq_active || link_write_pending || splice_issue || refill_issue || lk_grant;
      link_we  <= seq_active || link_write_pending || splice_issue;
      if (lk_grant) lk_last <= lk_port;
    end
  end

  always_ff @(posedge clk) begin
    if (seq_active) begin
      link_addr  <= seq_addr;
      link_wdata <= seq_addr + 1'b1;
    end else if (link_write_pending) begin
      link_addr  <= link_write_addr;
      link_wdata <= link_write_data;
    end else if (splice_issue) begin
      link_addr  <= splice_tail;
      link_wdata <= list_head;
    end else if (refill_issue) begin
      link_addr  <= list_head;
      link_wdata <= '0;
    end else begin
      link_addr  <= lk_cell[lk_port];
      link_wdata <= '0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int stage = 0; stage < int'(ReadLatency); stage++) begin
        link_pipe_kind[stage] <= LinkNone;
        link_pipe_port[stage] <= '0;
      end
    end else begin
      link_pipe_kind[0] <= refill_issue ? LinkRefill : lk_grant ? LinkEgress : LinkNone;
      link_pipe_port[0] <= lk_port;
      for (int stage = 1; stage < int'(ReadLatency); stage++) begin
        link_pipe_kind[stage] <= link_pipe_kind[stage-1];
        link_pipe_port[stage] <= link_pipe_port[stage-1];
      end
    end
  end

  always_comb begin
    for (int port = 0; port < int'(NUM_PORTS); port++) begin
      lk_valid[port] = link_pipe_kind[ReadLatency-1] == LinkEgress &&
          link_pipe_port[ReadLatency-1] == PortIdxW'(port);
      lk_next[port] = link_rdata;
    end
  end

  // Free list, pool and allocation state
  logic refill_return;

  assign refill_return = link_pipe_kind[ReadLatency-1] == LinkRefill;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      list_head <= '0;
      list_count <= '0;
      list_busy <= 1'b0;
      pool_count <= '0;
      alloc_last <= '0;
      link_write_pending <= 1'b0;
      link_write_addr <= '0;
      link_write_data <= '0;
      returned <= 1'b0;
      returned_port <= '0;
      returned_cells <= '0;
      for (int port = 0; port < int'(NUM_PORTS); port++) begin
        held[port] <= '0;
        for (int stream = 0; stream < int'(NumStreamsPerPort); stream++) begin
          last_cell[port][stream] <= '0;
        end
      end
    end else if (seq_last) begin
      list_head <= '0;
      list_count <= AllCells;
      list_busy <= 1'b0;
      pool_count <= '0;
      link_write_pending <= 1'b0;
      returned <= 1'b0;
      for (int port = 0; port < int'(NUM_PORTS); port++) held[port] <= '0;
    end else begin
      // The popped head goes to the pool at once; the list waits for its successor
      if (refill_issue) begin
        list_busy  <= 1'b1;
        list_count <= list_count - 1'b1;
      end else if (splice_issue) begin
        list_head  <= splice_head;
        list_count <= list_count + (CellW + 1)'(splice_ncells);
      end
      if (refill_return) begin
        list_busy <= 1'b0;
        list_head <= link_rdata;
      end

      if (refill_issue && !alloc_give) pool_count <= pool_count + 1'b1;
      else if (!refill_issue && alloc_give) pool_count <= pool_count - 1'b1;

      if (alloc_grant) alloc_last <= alloc_port;

      link_write_pending <= alloc_give && !alloc_first[alloc_port];
      link_write_addr <= last_cell[alloc_port][alloc_stream[alloc_port]];
      link_write_data <= pool[pool_top];

      returned <= splice_issue;
      returned_port <= splice_port;
      returned_cells <= splice_ncells;

      for (int port = 0; port < int'(NUM_PORTS); port++) begin
        if (alloc_give && alloc_port == PortIdxW'(port)) held[port] <= held_less[port] + 1'b1;
        else held[port] <= held_less[port];
        if (alloc_give && alloc_port == PortIdxW'(port))
          last_cell[port][alloc_stream[port]] <= pool[pool_top];
      end
    end
  end

  // A spliced chain leaves its port's count in the next cycle, because the splice queue's
  // output mux and the subtract do not fit in one cycle with the grant
  always_comb begin
    for (int port = 0; port < int'(NUM_PORTS); port++) begin
      held_less[port] = held[port];
      if (returned && returned_port == PortW'(port))
        held_less[port] = held[port] - (CellW + 1)'(returned_cells);
    end
  end

  // Pool as a stack: a refill pushes while a grant pops the top
  always_ff @(posedge clk) begin
    if (refill_issue) begin
      if (alloc_give) pool[pool_top] <= list_head;
      else pool[pool_next] <= list_head;
    end
  end

  assign free_cells = list_count + (CellW + 1)'(pool_count);

  always_comb begin
    idle = !link_write_pending && !list_busy && !returned;
    for (int stage = 0; stage < int'(ReadLatency); stage++)
    idle = idle && link_pipe_kind[stage] == LinkNone;
  end

`ifndef SYNTHESIS
  assert property (@(posedge clk) disable iff (!rst_n) seq_active |-> !splice_valid && !serving)
  else $error("splice or refill possible while the sequencer runs");

  for (genvar port = 0; port < NUM_PORTS; port++) begin : gen_answer_check
    assert property (@(posedge clk) disable iff (!rst_n) alloc_ack[port] |-> alloc_ok[port] ==
                     alloc_give && alloc_deny_quota[port] == (serving && alloc_quota_full))
    else $error("allocation answer of port %0d differs from the grant", port);
  end

  assert property (@(posedge clk) disable iff (!rst_n)
                   alloc_pick == (|alloc_request ? NUM_PORTS'(1) << alloc_port : '0))
  else $error("one-hot allocation grant differs from the round-robin choice");

  assert property (@(posedge clk) disable iff (!rst_n) pool_count <= PoolCntW'(PoolSize))
  else $error("allocation pool overflow");

  assert property (@(posedge clk) disable iff (!rst_n) link_rvalid == (link_pipe_kind[ReadLatency-1] != LinkNone))
  else $error("link read returned out of step");

  assert property (@(posedge clk) disable iff (!rst_n) splice_valid && !splice_ready && !flush_active |=> splice_valid && $stable(
      {splice_head, splice_tail, splice_ncells, splice_port}
  ))
  else $error("splice dropped or changed while waiting for the link RAM");

  // Cell ownership shadow: every cell is on the free list, in the pool or in a chain, once
  /* verilator lint_off BLKSEQ */
  // A behavioural shadow, updated in order within the cycle like a model.
  logic [CellW-1:0] shadow_link[NumCells];
  bit shadow_free[NumCells];
  bit shadow_owned[NumCells];
  int shadow_free_count;
  int shadow_owned_count;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int slot = 0; slot < int'(NumCells); slot++) begin
        shadow_free[slot]  = 1'b0;
        shadow_owned[slot] = 1'b0;
      end
      shadow_free_count  = 0;
      shadow_owned_count = 0;
    end else if (seq_last) begin
      for (int slot = 0; slot < int'(NumCells); slot++) begin
        shadow_free[slot]  = 1'b1;
        shadow_owned[slot] = 1'b0;
        shadow_link[slot]  = CellW'(slot + 1);
      end
      shadow_free_count  = int'(NumCells);
      shadow_owned_count = 0;
    end else if (!seq_active) begin
      if (init_done) begin
        assert (shadow_free_count == int'(list_count))
        else $error("free list holds %0d cells, count says %0d", shadow_free_count, list_count);
        assert (shadow_free_count + shadow_owned_count + int'(pool_count) == int'(NumCells))
        else
          $error(
              "cells lost: %0d free, %0d in the pool, %0d held",
              shadow_free_count,
              pool_count,
              shadow_owned_count
          );
      end
      if (link_req && link_we) shadow_link[link_addr] = link_wdata;
      if (refill_issue) begin
        assert (shadow_free[list_head])
        else $error("slot %0d popped from the free list but not free", list_head);
        shadow_free[list_head] = 1'b0;
        shadow_free_count--;
      end
      if (alloc_give) begin
        assert (!shadow_owned[pool[pool_top]] && !shadow_free[pool[pool_top]])
        else $error("slot %0d allocated while held or free", pool[pool_top]);
        shadow_owned[pool[pool_top]] = 1'b1;
        shadow_owned_count++;
      end
      if (splice_issue) begin
        logic [CellW-1:0] slot;
        slot = splice_head;
        for (int index = 0; index < int'(splice_ncells); index++) begin
          assert (shadow_owned[slot] && !shadow_free[slot])
          else $error("slot %0d freed but not held by a frame", slot);
          shadow_owned[slot] = 1'b0;
          shadow_free[slot]  = 1'b1;
          shadow_owned_count--;
          shadow_free_count++;
          if (index + 1 < int'(splice_ncells)) slot = shadow_link[slot];
        end
        assert (slot == splice_tail)
        else
          $error("chain from %0d ends at %0d, not at its tail %0d", splice_head, slot, splice_tail);
      end
    end
  end

  /* verilator lint_on BLKSEQ */
`endif

endmodule
