// Release pipeline of the cell manager: admits, frees and releases, one per cycle.
// Each operation reads the count word of its head cell, and three cycles later the update stage
// writes it back decremented. A write that the read could not see yet is forwarded from the last
// four writes, newest first. A count that reaches zero, or a dropped
// frame, hands its chain to the splice queue, which waits for the link RAM port.
module mts_cell_release
  import mts_pkg::*;
#(
    parameter  int unsigned NUM_PORTS  = BusNumPorts,
    parameter  int unsigned BUF_LANES  = BusBufLanes,
    parameter  int unsigned CELL_WORDS = BusCellWords,
    parameter  int unsigned REF_W      = 4,
    localparam int unsigned WORD_W     = REF_W + CellW + CellCntW + PortW
) (
    input logic clk,
    /* verilator lint_off SYNCASYNCNET */
    // The assertions' disable iff reads the reset as well, never a flop.
    input logic rst_n,
    /* verilator lint_on SYNCASYNCNET */

    // Admission
    input  logic             admit_valid,
    output logic             admit_ready,
    input  logic [CellW-1:0] admit_head,
    input  logic [ LenW-1:0] admit_length,
    input  logic [CellW-1:0] admit_tail,
    input  logic [PortW-1:0] admit_port,
    input  logic [REF_W-1:0] admit_refcnt,

    // Chain of a dropped frame
    input  logic                free_valid,
    output logic                free_ready,
    input  logic [   CellW-1:0] free_head,
    input  logic [   CellW-1:0] free_tail,
    input  logic [CellCntW-1:0] free_ncells,
    input  logic [   PortW-1:0] free_port,

    // Releases of the egress ports
    input  logic             rel_valid[NUM_PORTS],
    output logic             rel_ready[NUM_PORTS],
    input  logic [CellW-1:0] rel_head [NUM_PORTS],

    input logic             seq_active,
    input logic [CellW-1:0] seq_addr,
    input logic             flush_active,

    // Count RAM
    output logic              count_rd_req,
    output logic [ CellW-1:0] count_rd_addr,
    output logic              count_wr_req,
    output logic [ CellW-1:0] count_wr_addr,
    output logic [WORD_W-1:0] count_wdata,
    output logic              count_wr_inject,
    input  logic              count_rvalid,
    input  logic [WORD_W-1:0] count_rdata,
    input  logic              count_single,
    input  logic              count_double,
    output logic              count_error_single,
    output logic              count_error_double,

    // Chains to the free list
    output logic                splice_valid,
    input  logic                splice_ready,
    output logic [   CellW-1:0] splice_head,
    output logic [   CellW-1:0] splice_tail,
    output logic [CellCntW-1:0] splice_ncells,
    output logic [   PortW-1:0] splice_port,

    output logic             frame_zero,
    output logic [CellW-1:0] zero_head,
    output logic             idle
);

  localparam int unsigned PortIdxW = NUM_PORTS > 1 ? $clog2(NUM_PORTS) : 1;
  localparam int unsigned CellBytesLog2 = $clog2(8 * BUF_LANES * CELL_WORDS);
  localparam int unsigned Stages = 4;
  localparam int unsigned UpdateStage = Stages - 1;
  localparam int unsigned Writes = 4;
  localparam int unsigned SpliceDepth = 16;
  localparam int unsigned SpliceIdxW = $clog2(SpliceDepth);
  localparam int unsigned SpliceCntW = $clog2(SpliceDepth + 1);
  localparam int unsigned StageCntW = $clog2(Stages + 1);

  // Count word: the count with a copy of the chain's tail, size and owner
  typedef struct packed {
    logic [REF_W-1:0] count;
    logic [CellW-1:0] tail;
    logic [CellCntW-1:0] ncells;
    logic [PortW-1:0] port;
  } count_word_t;

  typedef enum logic [1:0] {
    OpAdmit,
    OpFree,
    OpRelease
  } op_kind_e;

  typedef struct packed {
    op_kind_e kind;
    logic [CellW-1:0] head;
    count_word_t word;
  } op_t;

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

  // Pipeline and splice queue state
  logic stage_valid[Stages];
  op_t stage_op[Stages];
  logic [StageCntW-1:0] splicers;
  logic [SpliceCntW-1:0] queue_count;
  logic credit;

  // A release or free is taken only if the splice queue has room for every operation ahead
  always_comb begin
    splicers = '0;
    for (int stage = 0; stage < int'(Stages); stage++)
    splicers = splicers + StageCntW'(stage_valid[stage] && stage_op[stage].kind != OpAdmit);
  end

  assign credit = SpliceCntW'(queue_count + SpliceCntW'(splicers)) < SpliceCntW'(SpliceDepth);

  // Intake: admit, then free, then releases in turn. During a flush every offer is taken in
  // the cycle it comes and dropped, so nothing offered then can reach the list after the rebuild.
  logic [NUM_PORTS-1:0] release_request;
  logic [PortIdxW-1:0] release_last;
  logic [PortIdxW-1:0] release_port;
  logic release_grant;
  logic admit_fire;
  logic free_fire;
  op_t intake;

  always_comb begin
    for (int port = 0; port < int'(NUM_PORTS); port++) release_request[port] = rel_valid[port];
  end

  assign release_port = next_port(release_request, release_last);
  assign admit_ready = !seq_active || flush_active;
  assign admit_fire = admit_valid && admit_ready;
  assign free_ready = flush_active || !seq_active && !admit_valid && credit;
  assign free_fire = free_valid && free_ready;
  assign release_grant = !flush_active && !seq_active && !admit_valid && !free_valid && credit &&
      |release_request;

  always_comb begin
    for (int port = 0; port < int'(NUM_PORTS); port++)
    rel_ready[port] = flush_active ? rel_valid[port] :
        release_grant && release_port == PortIdxW'(port);
  end

  always_comb begin
    intake = '0;
    if (admit_valid) begin
      intake.kind = OpAdmit;
      intake.head = admit_head;
      intake.word.count = admit_refcnt;
      intake.word.tail = admit_tail;
      intake.word.ncells = cells_of_length(admit_length, CellBytesLog2);
      intake.word.port = admit_port;
    end else if (free_valid) begin
      intake.kind = OpFree;
      intake.head = free_head;
      intake.word.tail = free_tail;
      intake.word.ncells = free_ncells;
      intake.word.port = free_port;
    end else begin
      intake.kind = OpRelease;
      intake.head = rel_head[release_port];
    end
  end

  // Stages: read issue, two RAM cycles, update. During a flush everything taken is dropped,
  // because the rebuild frees every cell anyway, and so is the free of a chain with no cells.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      release_last <= '0;
      for (int stage = 0; stage < int'(Stages); stage++) stage_valid[stage] <= 1'b0;
    end else begin
      if (release_grant) release_last <= release_port;
      stage_valid[0] <= (admit_fire || free_fire && free_ncells != '0 || release_grant) &&
          !flush_active;
      for (int stage = 1; stage < int'(Stages); stage++) stage_valid[stage] <= stage_valid[stage-1];
    end
  end

  always_ff @(posedge clk) begin
    stage_op[0] <= intake;
    for (int stage = 1; stage < int'(Stages); stage++) stage_op[stage] <= stage_op[stage-1];
  end

  assign count_rd_req  = stage_valid[0] && stage_op[0].kind == OpRelease;
  assign count_rd_addr = stage_op[0].head;

  // Writes a read can miss: the one landing in the RAM now and the three before it. The count RAM
  // registers each write before its encoder, so a write lands in the cycle after the update.
  logic written_valid[Writes];
  logic [CellW-1:0] written_head[Writes];
  count_word_t written_word[Writes];

  // Forwarding hits are found a cycle ahead, in stage 2, against the entries as they will be
  op_t update;
  logic [Writes-1:0] hit_ahead;
  logic [Writes-1:0] forward_hit;
  logic update_write;

  assign update = stage_op[UpdateStage];

  always_comb begin
    hit_ahead[0] = update_write && update.head == stage_op[UpdateStage-1].head;
    for (int age = 1; age < int'(Writes); age++)
    hit_ahead[age] = written_valid[age-1] && written_head[age-1] == stage_op[UpdateStage-1].head;
  end

  always_ff @(posedge clk) forward_hit <= hit_ahead;

  // Update: the newest write that the read missed wins over the RAM word
  count_word_t current;
  count_word_t resolved;
  count_word_t written;
  logic [REF_W-1:0] count_next;
  logic update_good;
  logic splice_push;

  always_comb begin
    current = count_rdata;
    for (int age = int'(Writes) - 1; age >= 0; age--) begin
      if (forward_hit[age]) current = written_word[age];
    end
  end

  assign resolved = update.kind == OpRelease ? current : update.word;
  assign count_next = resolved.count - 1'b1;

  // A read that forwarding replaces returns a word that the write in flight overwrites, so its
  // ECC result is ignored. A word with a double-bit error is never used, and the flush that it
  // starts frees the chain.
  assign count_error_single = count_single && forward_hit == '0;
  assign count_error_double = count_double && forward_hit == '0;
  assign update_good = stage_valid[UpdateStage] && !flush_active &&
      !(update.kind == OpRelease && count_error_double);
  // A count that reaches zero is not written back, because the next admit of the cell writes a
  // new word and no release of the frame can follow its last one
  assign update_write = update_good && (update.kind == OpAdmit ||
                                        update.kind == OpRelease && count_next != '0);
  assign frame_zero = update_good && update.kind == OpRelease && count_next == '0;
  assign zero_head = update.head;
  assign splice_push = update_good && (update.kind == OpFree || frame_zero);

  always_comb begin
    written = resolved;
    if (update.kind == OpRelease) written.count = count_next;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int age = 0; age < int'(Writes); age++) written_valid[age] <= 1'b0;
    end else begin
      written_valid[0] <= update_write;
      for (int age = 1; age < int'(Writes); age++) written_valid[age] <= written_valid[age-1];
    end
  end

  always_ff @(posedge clk) begin
    written_head[0] <= update.head;
    written_word[0] <= written;
    for (int age = 1; age < int'(Writes); age++) begin
      written_head[age] <= written_head[age-1];
      written_word[age] <= written_word[age-1];
    end
  end

  // The init walk and the rebuild write zero words while the pipeline is empty
  assign count_wr_req = seq_active || update_write;
  assign count_wr_addr = seq_active ? seq_addr : update.head;
  assign count_wdata = seq_active ? '0 : written;

  // An armed error goes into an admit's word, because the first release of the frame reads it
  // from the RAM, while the rebuild's zero words and a word written back may never be read
  assign count_wr_inject = update_write && update.kind == OpAdmit;

  // Splice queue, emptied by a flush
  typedef struct packed {
    logic [CellW-1:0] head;
    logic [CellW-1:0] tail;
    logic [CellCntW-1:0] ncells;
    logic [PortW-1:0] port;
  } splice_t;

  splice_t queue[SpliceDepth];
  logic [SpliceIdxW-1:0] queue_read;
  logic [SpliceIdxW-1:0] queue_write;
  logic splice_pop;

  assign splice_pop = splice_valid && splice_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      queue_read  <= '0;
      queue_write <= '0;
      queue_count <= '0;
    end else if (flush_active) begin
      queue_read  <= '0;
      queue_write <= '0;
      queue_count <= '0;
    end else begin
      if (splice_push) queue_write <= queue_write + 1'b1;
      if (splice_pop) queue_read <= queue_read + 1'b1;
      queue_count <= queue_count + SpliceCntW'(splice_push) - SpliceCntW'(splice_pop);
    end
  end

  always_ff @(posedge clk) begin
    if (splice_push) begin
      queue[queue_write] <= '{
          head: update.head,
          tail: resolved.tail,
          ncells: resolved.ncells,
          port: resolved.port
      };
    end
  end

  assign splice_valid  = queue_count != '0;
  assign splice_head   = queue[queue_read].head;
  assign splice_tail   = queue[queue_read].tail;
  assign splice_ncells = queue[queue_read].ncells;
  assign splice_port   = queue[queue_read].port;

  always_comb begin
    idle = queue_count == '0 && !written_valid[0];
    for (int stage = 0; stage < int'(Stages); stage++) idle = idle && !stage_valid[stage];
  end

`ifndef SYNTHESIS
  assert property (@(posedge clk) disable iff (!rst_n) count_rvalid == (stage_valid[UpdateStage] &&
                   update.kind == OpRelease))
  else $error("count read returned out of step");

  // Reference count never underflows
  assert property (@(posedge clk) disable iff (!rst_n)
                   update_good && update.kind == OpRelease |-> resolved.count != '0)
  else $error("release of cell %0d with a reference count of zero", update.head);

  assert property (@(posedge clk) disable iff (!rst_n) queue_count <= SpliceCntW'(SpliceDepth))
  else $error("splice queue overflow");

  assert property (@(posedge clk) disable iff (!rst_n)
                   splice_push |-> queue_count != SpliceCntW'(SpliceDepth) || splice_pop)
  else $error("splice pushed into a full queue");

  assert property (@(posedge clk) disable iff (!rst_n) !(seq_active && (update_write ||
                   written_valid[0])))
  else $error("sequencer and pipeline share the count RAM");
`endif

endmodule
