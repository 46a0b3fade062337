// Stream table of 802.1CB sequence generation and recovery for 64 streams, one frame every two
// cycles. Frames, software commands and scrub reads share the read port of a SECDED register file.
// Each entry is read, recovered in two stages (mts_frer_recovery) and written back, and the last
// two results are forwarded to any operation that read its entry before they reached the RAM. The
// counters sit in a plain RAM beside it, and a scrub correction takes the write port only in a
// cycle without a result.
module mts_frer
  import mts_pkg::*;
  import mts_csr_pkg::*;
  import mts_frer_pkg::*;
(
    input logic clk,
    /* verilator lint_off SYNCASYNCNET */
    // The assertions' disable iff reads the reset as well, never a flop.
    input logic rst_n,
    /* verilator lint_on SYNCASYNCNET */

    // Requests from admission
    input  logic      req_valid,
    output logic      req_ready,
    input  frer_req_t req,
    output logic      rsp_valid,
    output frer_rsp_t rsp,

    /* verilator lint_off UNUSEDSIGNAL */
    // Only bits 63:20 of the residence clock's ns count time the recovery reset.
    input logic [TimeNsW-1:0] now_ns,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic               cfg_scrub_enable,

    // Software commands
    input  logic        cmd_valid,
    output logic        cmd_ready,
    input  stream_cmd_t cmd,
    output logic        cmd_rsp_valid,
    output stream_rsp_t cmd_rsp,

    // Protection
    output logic evt_ecc_single,
    output logic evt_ecc_double,
    input  logic inj_req,
    input  logic inj_double,
    output logic inj_done,
    output logic init_done
);

  localparam int unsigned ReadLatency = 3;
  localparam int unsigned BypassWindow = 3;
  localparam int unsigned AgeW = 3;
  localparam int unsigned NumLanes = 3;

  function automatic int unsigned lane_low(input int unsigned lane);
    case (lane)
      0: return 0;
      1: return StampW;
      default: return StampW + SeqW + 1 + FrerHistory;
    endcase
  endfunction

  function automatic int unsigned lane_width(input int unsigned lane);
    case (lane)
      0: return StampW;
      1: return SeqW + 1 + FrerHistory;
      default: return EntryW - (StampW + SeqW + 1 + FrerHistory);
    endcase
  endfunction

  // Written state of one operation, kept for forwarding
  typedef struct packed {
    logic [StreamW-1:0] stream;
    entry_t entry;
    counters_t counters;
  } result_t;

  // Init walk
  logic init_busy;
  logic [StreamW-1:0] init_index;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      init_busy  <= 1'b1;
      init_index <= '0;
      init_done  <= 1'b0;
    end else if (init_busy) begin
      init_index <= init_index + 1'b1;
      if (init_index == StreamW'(NumStreams - 1)) begin
        init_busy <= 1'b0;
        init_done <= 1'b1;
      end
    end
  end

  // Issue slot: one operation every two cycles, commands first
  logic issued_last;
  logic slot_free;
  logic frame_go;
  logic cmd_go;
  logic op_go;
  logic scrub_go;
  logic [StreamW-1:0] scrub_index;
  op_t issue_op;
  logic rd_req;
  logic [StreamW-1:0] rd_stream;

  assign slot_free = init_done && !issued_last;
  assign cmd_ready = slot_free;
  assign req_ready = slot_free && !cmd_valid;
  assign cmd_go = cmd_valid && cmd_ready;
  assign frame_go = req_valid && req_ready;
  assign op_go = cmd_go || frame_go;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) issued_last <= 1'b0;
    else issued_last <= op_go;
  end

  always_comb begin
    issue_op = '0;
    issue_op.now = now_ns[StampLow+:StampW];
    if (cmd_go) begin
      unique case (cmd.op)
        StreamWrite: issue_op.kind = OpWrite;
        StreamReset: issue_op.kind = OpReset;
        default: issue_op.kind = OpRead;
      endcase
      issue_op.stream = cmd.stream;
      issue_op.cfg = cmd.cfg;
    end else if (frame_go) begin
      issue_op.kind = OpFrame;
      issue_op.stream = req.stream;
      issue_op.rtag_present = req.rtag_present;
      issue_op.seq = req.seq;
    end else begin
      issue_op.kind   = OpScrub;
      issue_op.stream = scrub_index;
    end
  end

  // Read pipeline
  logic pipe_valid[ReadLatency];
  op_t pipe_op[ReadLatency];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int stage = 0; stage < int'(ReadLatency); stage++) pipe_valid[stage] <= 1'b0;
    end else begin
      pipe_valid[0] <= op_go || scrub_go;
      for (int stage = 1; stage < int'(ReadLatency); stage++)
      pipe_valid[stage] <= pipe_valid[stage-1];
    end
  end

  always_ff @(posedge clk) begin
    pipe_op[0] <= issue_op;
    for (int stage = 1; stage < int'(ReadLatency); stage++) pipe_op[stage] <= pipe_op[stage-1];
  end

  // Write port: init, then results, then scrub corrections
  logic wr_req;
  logic [StreamW-1:0] wr_addr;
  entry_t wr_entry;
  logic wr_counters;
  counters_t wr_counters_data;
  logic result_write;
  logic correction_write;
  result_t newest;
  result_t older;
  logic newest_valid;
  logic older_valid;
  logic [AgeW-1:0] newest_age;
  logic [AgeW-1:0] older_age;

  logic correction_pending;
  logic [StreamW-1:0] watch_stream;
  logic watch_active;
  logic watch_dirty;
  entry_t correction_entry;

  assign correction_write = correction_pending && !result_write && !watch_dirty;

  // The three writers never overlap (no operation or scrub runs during init, and a correction
  // waits for a cycle without a result), so the write port takes an AND-OR of them with selects
  // that come straight from registers. The entry to write is registered a cycle ahead (the result
  // of x2, else the scrubbed word), because any select between the registers and the ECC encoder
  // put the encoder's path into the table past the edge of the clock.
  localparam entry_t InitEntry = entry_after_reset('0);
  entry_t write_entry;

  always_comb begin
    wr_req = init_busy || result_write || correction_write;
    wr_counters = init_busy || result_write;
    wr_addr = (init_index & {StreamW{init_busy}}) | (newest.stream & {StreamW{result_write}}) |
        (watch_stream & {StreamW{correction_write}});
    wr_entry = (InitEntry & {EntryW{init_busy}}) | (write_entry & {EntryW{!init_busy}});
    wr_counters_data = newest.counters & {CountersW{result_write}};
  end

  // The table is read in every free slot, used or not, so the late frame request from admission
  // reaches only the last address select and never the read enable. A read that no operation
  // takes is dropped by the pipeline valid bits.
  assign rd_req = slot_free || (cfg_scrub_enable && init_done && !watch_active);
  assign rd_stream = frame_go ? req.stream : cmd_go ? cmd.stream : scrub_index;

  // Stream table
  logic [  EntryW-1:0] rd_entry_bits;
  logic [NumLanes-1:0] lane_single;
  logic [NumLanes-1:0] lane_double;
  /* verilator lint_off UNUSEDSIGNAL */
  // Only lane 0 takes injected errors.
  logic [NumLanes-1:0] lane_inj_done;
  /* verilator lint_on UNUSEDSIGNAL */

  for (genvar lane = 0; lane < NumLanes; lane++) begin : gen_lane
    localparam int unsigned Low = lane_low(lane);
    localparam int unsigned Width = lane_width(lane);

    logic [Width-1:0] lane_wdata;
    logic [Width-1:0] lane_rdata;
    logic [Width-1:0] lane_raw;
    logic lane_rvalid;

    /* verilator lint_off UNUSEDSIGNAL */
    // The raw word and syndrome are for the testbench only.
    logic [(Width <= 57 ? 7 : 8)-1:0] lane_syndrome;
    /* verilator lint_on UNUSEDSIGNAL */

    assign lane_wdata = wr_entry[Low+:Width];
    assign rd_entry_bits[Low+:Width] = lane_rdata;

    mts_ecc_ram_1r1w #(
        .DATA_W(Width),
        .DEPTH (NumStreams)
    ) u_ram (
        .clk       (clk),
        .rst_n     (rst_n),
        .rd_req    (rd_req),
        .rd_addr   (rd_stream),
        .wr_req    (wr_req),
        .wr_addr   (wr_addr),
        .wdata     (lane_wdata),
        .rvalid    (lane_rvalid),
        .rdata     (lane_rdata),
        .ecc_single(lane_single[lane]),
        .ecc_double(lane_double[lane]),
        .raw_data  (lane_raw),
        .syndrome  (lane_syndrome),
        .inj_req   (lane == 0 ? inj_req : 1'b0),
        .inj_double(inj_double),
        .inj_done  (lane_inj_done[lane])
    );

    /* verilator lint_off UNUSEDSIGNAL */
    // Read validity follows the pipeline's own stage bits.
    logic unused_lane;
    assign unused_lane = lane_rvalid ^ ^lane_raw;
    /* verilator lint_on UNUSEDSIGNAL */
  end

  assign inj_done = lane_inj_done[0];

  // Counters, read one cycle later so both RAMs answer together
  counters_t rd_counters;

  mts_ram_1r1w #(
      .WIDTH(CountersW),
      .DEPTH(NumStreams)
  ) u_counters (
      .clk    (clk),
      .rst_n  (rst_n),
      .rd_req (pipe_valid[0] && pipe_op[0].kind != OpScrub),
      .rd_addr(pipe_op[0].stream),
      .rdata  (rd_counters),
      .wr_req (wr_req && wr_counters),
      .wr_addr(wr_addr),
      .wdata  (wr_counters_data)
  );

  // Data cycle: forwarding

  // Sequence delta and its class, the history after each outcome, and the reset timeout, of a
  // frame against an entry. Rogue when the delta reaches the history length either way. For a
  // negative delta, ~delta is -delta - 1, so no negation is needed.
  /* verilator lint_off UNUSEDSIGNAL */
  // Only the sequence number and times of the frame and the entry are read.
  function automatic order_t order_of(input op_t op, input entry_t entry);
    logic [HistoryLenW-1:0] length;
    logic [SeqW-1:0] delta;
    logic [HistoryIdxW-1:0] step;
    logic [HistoryIdxW-1:0] back;
    logic elapsed_borrow;
    logic [StreamTimeoutW-1:0] elapsed_low;
    logic [ElapsedHighW-1:0] now_high;
    logic [ElapsedHighW-1:0] last_high;
    logic [ElapsedHighW-1:0] carry;
    logic high_same;
    logic high_next;
    length = effective_length(entry.cfg.history_length);
    delta = op.seq - entry.recov_seq;
    step = delta[HistoryIdxW-1:0];
    back = HistoryIdxW'(-delta);
    order_of.rogue = delta[SeqW-1] ?
        !(&delta[SeqW-2:HistoryLenW]) || ~delta[HistoryLenW-1:0] >= length - 1'b1 :
        |delta[SeqW-2:HistoryLenW] || delta[HistoryLenW-1:0] >= length;
    order_of.older_seq = delta[SeqW-1] || delta == '0;
    order_of.duplicate = op.seq == entry.recov_seq;
    order_of.in_order = delta == SeqW'(1);

    // History bit of an older frame, and the history after a newer one before the length mask
    order_of.seen = entry.history[back];
    order_of.marked = entry.history | (FrerHistory'(1) << back);
    order_of.shifted = (entry.history << step) | FrerHistory'(1);

    // Reset timeout. The high parts of the times are compared for equal and for one apart without
    // a carry chain: now equals last + 1 when each bit of now is that of last flipped by the carry
    // from the bit below. The upper part of t - t_last is then nonzero exactly when the upper parts
    // are neither equal (no borrow from the lower part) nor one apart (a borrow).
    {elapsed_borrow, elapsed_low} =
        {1'b0, op.now[StreamTimeoutW-1:0]} - {1'b0, entry.last_pass[StreamTimeoutW-1:0]};
    now_high = op.now[StampW-1:StreamTimeoutW];
    last_high = entry.last_pass[StampW-1:StreamTimeoutW];
    carry = {last_high[ElapsedHighW-2:0] & ~now_high[ElapsedHighW-2:0], 1'b1};
    high_same = now_high == last_high;
    high_next = (now_high ^ last_high) == carry;
    order_of.expired = entry.cfg.timeout != '0 && !entry.take_any &&
        ((elapsed_borrow ? !high_next : !high_same) || elapsed_low >= entry.cfg.timeout);
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  op_t data_op;
  logic data_valid;
  logic data_scrub;
  logic hit_newest;
  logic hit_older;
  logic any_single;
  logic any_double;
  entry_t base_entry;
  counters_t base_counters;
  counters_t base_counted;
  logic base_broken;
  order_t base_order;

  assign data_op = pipe_op[ReadLatency-1];
  assign data_valid = pipe_valid[ReadLatency-1] && data_op.kind != OpScrub;
  assign data_scrub = pipe_valid[ReadLatency-1] && data_op.kind == OpScrub;
  assign any_single = |lane_single;
  assign any_double = |lane_double;

  // Every source of the counters is incremented in 16-bit halves before the select, because the
  // select lines fan out to hundreds of bits and leave no time for an adder behind them.
  function automatic counters_t halves_plus_one(input counters_t counters);
    for (int half = 0; half < int'(CountersW / CountHalfW); half++) begin
      halves_plus_one[CountHalfW*half+:CountHalfW] = counters[CountHalfW*half+:CountHalfW] + 1'b1;
    end
  endfunction

  always_comb begin
    base_entry = rd_entry_bits;
    base_counters = rd_counters;
    base_counted = halves_plus_one(rd_counters);
    base_broken = any_double;
    if (hit_newest) begin
      base_entry = newest.entry;
      base_counters = newest.counters;
      base_counted = halves_plus_one(newest.counters);
      base_broken = 1'b0;
    end else if (hit_older) begin
      base_entry = older.entry;
      base_counters = older.counters;
      base_counted = halves_plus_one(older.counters);
      base_broken = 1'b0;
    end
  end

  // The order is found against each source and chosen by an AND-OR after it, because the choice
  // drives hundreds of bits and leaves no time for a subtraction or a shift after it. Written as a
  // mux, the three copies are merged into one behind the mux by synthesis.
  order_t order_newest;
  order_t order_older;
  order_t order_read;

  assign order_newest = order_of(data_op, newest.entry);
  assign order_older = order_of(data_op, older.entry);
  assign order_read = order_of(data_op, rd_entry_bits);
  assign base_order = (order_newest & {$bits(
      order_t
  ) {hit_newest}}) | (order_older & {$bits(
      order_t
  ) {!hit_newest && hit_older}}) | (order_read & {$bits(
      order_t
  ) {!hit_newest && !hit_older}});

  // Recovery stages
  logic x2_valid;
  logic [StreamW-1:0] x2_stream;
  op_kind_e x2_kind;
  logic x2_broken;
  logic x2_write;
  entry_t x2_next;
  counters_t x2_next_counters;

  mts_frer_recovery u_recovery (
      .clk             (clk),
      .rst_n           (rst_n),
      .data_valid      (data_valid),
      .data_op         (data_op),
      .base_entry      (base_entry),
      .base_counters   (base_counters),
      .base_counted    (base_counted),
      .base_broken     (base_broken),
      .base_order      (base_order),
      .x2_valid        (x2_valid),
      .x2_stream       (x2_stream),
      .x2_kind         (x2_kind),
      .x2_broken       (x2_broken),
      .x2_write        (x2_write),
      .x2_next         (x2_next),
      .x2_next_counters(x2_next_counters),
      .rsp_valid       (rsp_valid),
      .rsp             (rsp),
      .cmd_rsp_valid   (cmd_rsp_valid),
      .cmd_rsp         (cmd_rsp)
  );

  // Forwarding registers
  // A result is written while it is newest at age 0, which is the cycle after x2 wrote it. Its own
  // flop gives that bit without the age compare, because the write select fans out to every entry
  // bit ahead of the ECC encoder.
  logic newest_valid_next;
  logic older_valid_next;
  logic [AgeW-1:0] newest_age_next;
  logic [AgeW-1:0] older_age_next;
  logic [StreamW-1:0] newest_stream_next;
  logic [StreamW-1:0] older_stream_next;
  logic [StreamW-1:0] next_data_stream;

  always_comb begin
    if (x2_valid && x2_write) begin
      newest_valid_next = 1'b1;
      newest_age_next = '0;
      newest_stream_next = x2_stream;
      older_valid_next = newest_valid;
      older_age_next = newest_age + (newest_age != '1 ? AgeW'(1) : AgeW'(0));
      older_stream_next = newest.stream;
    end else begin
      newest_valid_next = newest_valid;
      newest_age_next = newest_age + (newest_age != '1 ? AgeW'(1) : AgeW'(0));
      newest_stream_next = newest.stream;
      older_valid_next = older_valid;
      older_age_next = older_age + (older_age != '1 ? AgeW'(1) : AgeW'(0));
      older_stream_next = older.stream;
    end
  end

  // A result is forwarded while its write could have come after this read: from the cycle in
  // which it is written (age 0) until BypassWindow cycles later. The hits are found a cycle ahead,
  // from the next state of the forwarding registers and the operation that enters the data cycle
  // next, so a frame in the slot after one of its stream hits the result that x2 writes now. Found
  // in the data cycle, the stream compare sat ahead of the select of every forwarded bit.
  assign next_data_stream = pipe_op[ReadLatency-2].stream;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      newest_valid <= 1'b0;
      newest_age <= '0;
      older_valid <= 1'b0;
      older_age <= '0;
      result_write <= 1'b0;
      hit_newest <= 1'b0;
      hit_older <= 1'b0;
    end else begin
      result_write <= x2_valid && x2_write;
      newest_valid <= newest_valid_next;
      newest_age <= newest_age_next;
      older_valid <= older_valid_next;
      older_age <= older_age_next;
      hit_newest <= newest_valid_next && newest_age_next <= AgeW'(BypassWindow) &&
          newest_stream_next == next_data_stream;
      hit_older <= older_valid_next && older_age_next <= AgeW'(BypassWindow) &&
          older_stream_next == next_data_stream;
    end
  end

  always_ff @(posedge clk) begin
    if (x2_valid && x2_write) begin
      newest.stream <= x2_stream;
      newest.entry <= x2_next;
      newest.counters <= x2_next_counters;
      older.stream <= newest.stream;
      older.entry <= newest.entry;
      older.counters <= newest.counters;
    end
  end

  // Scrubber: one read in flight, its correction cancelled by any result written to the stream
  // from the read cycle on, since a read in a write cycle returns the old word.
  assign scrub_go = cfg_scrub_enable && init_done && !op_go && !watch_active;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scrub_index <= '0;
      watch_active <= 1'b0;
      watch_dirty <= 1'b0;
      watch_stream <= '0;
      correction_pending <= 1'b0;
    end else begin
      if (scrub_go) begin
        scrub_index  <= scrub_index + 1'b1;
        watch_active <= 1'b1;
        watch_stream <= scrub_index;
        watch_dirty  <= result_write && newest.stream == scrub_index;
      end else if (watch_active) begin
        if (result_write && newest.stream == watch_stream) watch_dirty <= 1'b1;
        if (data_scrub) begin
          if (any_single && !any_double && !watch_dirty &&
              !(result_write && newest.stream == watch_stream))
            correction_pending <= 1'b1;
          else watch_active <= 1'b0;
        end else if (correction_pending && !result_write) begin
          correction_pending <= 1'b0;
          watch_active <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (data_scrub) correction_entry <= rd_entry_bits;
  end

  always_ff @(posedge clk) begin
    if (x2_valid && x2_write) write_entry <= x2_next;
    else if (data_scrub) write_entry <= rd_entry_bits;
    else write_entry <= correction_entry;
  end

  // Error events, one per read that found any
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      evt_ecc_single <= 1'b0;
      evt_ecc_double <= 1'b0;
    end else begin
      evt_ecc_single <= pipe_valid[ReadLatency-1] && any_single;
      evt_ecc_double <= pipe_valid[ReadLatency-1] && any_double;
    end
  end

`ifndef SYNTHESIS
  localparam int unsigned FrameLatency = ReadLatency + 2;

  // Handshakes
  assert property (@(posedge clk) disable iff (!rst_n)
      req_valid && !req_ready |=> req_valid && $stable(
      req
  ));
  assert property (@(posedge clk) disable iff (!rst_n)
      cmd_valid && !cmd_ready |=> cmd_valid && $stable(
      cmd
  ));
  assert property (@(posedge clk) disable iff (!rst_n) op_go |=> !req_ready && !cmd_ready);
  assert property (@(posedge clk) disable iff (!rst_n) !init_done |-> !req_ready && !cmd_ready);

  // One answer per request, in order, at a fixed latency
  assert property (@(posedge clk) disable iff (!rst_n) frame_go |-> ##FrameLatency rsp_valid);
  assert property (@(posedge clk) disable iff (!rst_n) rsp_valid |-> $past(frame_go, FrameLatency));
  assert property (@(posedge clk) disable iff (!rst_n) cmd_go |-> ##FrameLatency cmd_rsp_valid);
  assert property (@(posedge clk) disable iff (!rst_n) cmd_rsp_valid |-> $past(
      cmd_go, FrameLatency
  ));

  // Forwarding hits found a cycle ahead
  assert property (@(posedge clk) disable iff (!rst_n)
      hit_newest == (newest_valid && newest_age <= AgeW'(BypassWindow) &&
      newest.stream == data_op.stream));
  assert property (@(posedge clk) disable iff (!rst_n)
      hit_older == (older_valid && older_age <= AgeW'(BypassWindow) &&
      older.stream == data_op.stream));

  // Write port and read enable
  assert property (@(posedge clk) disable iff (!rst_n) result_write |-> write_entry == newest.entry);
  assert property (@(posedge clk) disable iff (!rst_n)
      correction_write |-> write_entry == correction_entry);
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      {init_busy, result_write, correction_write}
  ));
  assert property (@(posedge clk) disable iff (!rst_n) op_go || scrub_go |-> rd_req);

  // No write-back of a word read with an uncorrectable error
  assert property (@(posedge clk) disable iff (!rst_n)
      x2_valid && x2_broken && x2_kind != OpWrite |=> !result_write);
  assert property (@(posedge clk) disable iff (!rst_n)
      data_scrub && any_double |=> !correction_pending);
  assert property (@(posedge clk) disable iff (!rst_n)
      correction_write |-> watch_active && !watch_dirty);

  // Forwarding coherence: every operation starts from the last state written to its stream,
  // counting a write in the same cycle, as kept by a shadow of the write port.
  entry_t shadow_entry[NumStreams];
  counters_t shadow_counters[NumStreams];
  entry_t shadow_view;
  counters_t shadow_view_counters;

  always_ff @(posedge clk) begin
    if (wr_req) begin
      shadow_entry[wr_addr] <= wr_entry;
      if (wr_counters) shadow_counters[wr_addr] <= wr_counters_data;
    end
  end

  always_comb begin
    shadow_view = shadow_entry[data_op.stream];
    shadow_view_counters = shadow_counters[data_op.stream];
    if (wr_req && wr_addr == data_op.stream) begin
      shadow_view = wr_entry;
      if (wr_counters) shadow_view_counters = wr_counters_data;
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n)
      data_valid && !base_broken |-> base_entry == shadow_view &&
      base_counters == shadow_view_counters);

  // Scrub corrections never change a stream's state
  assert property (@(posedge clk) disable iff (!rst_n)
      correction_write |-> correction_entry == shadow_entry[watch_stream]);
`endif

endmodule
