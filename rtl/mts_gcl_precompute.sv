// One copy of the list store's writer, which runs the open-run precompute and the admin copy-back.
//
// The precompute reads the admin list into the state, scans it forward for the effective durations
// and the end offsets (uncut, since an extended cycle runs past the cut), runs backward once for
// the open runs that wrap into the next cycle and again to write every entry, and refuses a list
// with a short interval before writing anything. The copy-back copies a port's oper bank into its
// admin bank after a swap. Each of the store's three copies takes its next state and its own RAM
// copy's requests from its own vote of the three states, so an upset in one copy never reaches a
// write.
(* keep_hierarchy *)
module mts_gcl_precompute
  import mts_pkg::*;
  import mts_gcl_pkg::*;
#(
    parameter  int NUM_PORTS = BusNumPorts,
    localparam int PortIdxW  = NUM_PORTS > 1 ? $clog2(NUM_PORTS) : 1
) (
    input logic clk,
    /* verilator lint_off SYNCASYNCNET */
    // The assertions' disable iff reads the reset as well, never a flop.
    input logic rst_n,
    /* verilator lint_on SYNCASYNCNET */

    input logic init_active,
    input logic oper_bank  [NUM_PORTS],

    // Precompute jobs
    input  logic                      pc_valid       [NUM_PORTS],
    output logic                      pc_ready       [NUM_PORTS],
    input  logic        [GclLenW-1:0] pc_length      [NUM_PORTS],
    input  logic        [       31:0] pc_cycle       [NUM_PORTS],
    output logic                      pc_done        [NUM_PORTS],
    output logic                      pc_err_interval,
    output gate_entry_t               pc_entry0,

    // Copy-back jobs
    input  logic cb_valid [NUM_PORTS],
    output logic cb_ready [NUM_PORTS],
    output logic cb_done  [NUM_PORTS],
    output logic copy_busy[NUM_PORTS],

    // Port of the running job
    output logic                busy,
    output logic [PortIdxW-1:0] port,

    // Accesses through the store's arbiter
    output logic                    seq_op_valid,
    output logic                    seq_op_we,
    output logic                    seq_op_bank,
    output logic      [GclIdxW-1:0] seq_op_index,
    output gcl_word_t               seq_op_wdata,
    input  logic                    seq_op_grant,
    input  logic                    seq_read_valid,
    input  gcl_word_t               seq_read_word,

    // TMR state
    input  gcl_writer_t [2:0] copies,
    output gcl_writer_t       state,
    output logic              mismatch
);

  gcl_writer_t voted;
  gcl_writer_t next;

  mts_tmr_vote #(
      .WIDTH(GclWriterW)
  ) u_vote (
      .a    (copies[0]),
      .b    (copies[1]),
      .c    (copies[2]),
      .voted(voted)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) state <= '0;
    else state <= next;
  end

  assign mismatch = state != voted;

  // Job pick. The copy-back of a port that also asks for its precompute goes first, because both
  // use that port's admin bank. Then a precompute, so a ConfigChange is never held behind the
  // copy-backs of other ports, then the other copy-backs in round robin from the port after the
  // last one picked that way, so each waits for at most NUM_PORTS - 1 of them.
  function automatic logic [NUM_PORTS-1:0] lowest(input logic [NUM_PORTS-1:0] requests);
    logic [NUM_PORTS-1:0] below;
    below = '0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      lowest[p] = requests[p] && !below[p];
      if (p + 1 < NUM_PORTS) below[p+1] = below[p] || requests[p];
    end
  endfunction

  logic [NUM_PORTS-1:0] urgent_requests;
  logic [NUM_PORTS-1:0] pc_requests;
  logic [NUM_PORTS-1:0] cb_requests;
  logic [NUM_PORTS-1:0] cb_above;
  logic [NUM_PORTS-1:0] urgent_onehot;
  logic [NUM_PORTS-1:0] pc_onehot;
  logic [NUM_PORTS-1:0] cb_onehot;
  logic [NUM_PORTS-1:0] copy_onehot;
  logic seq_take;
  logic urgent_any;
  logic pc_any;
  logic cb_any;
  logic take_copy;
  logic take_precompute;
  logic take_round_robin;

  assign seq_take = voted.step == SeqIdle && !init_active;

  always_comb begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      urgent_requests[p] = cb_valid[p] && pc_valid[p];
      pc_requests[p] = pc_valid[p] && !cb_valid[p];
      cb_requests[p] = cb_valid[p];
      cb_above[p] = PortW'(p) > voted.copy_last;
    end
    urgent_onehot = lowest(urgent_requests);
    pc_onehot = lowest(pc_requests);
    cb_onehot = |(cb_requests & cb_above) ? lowest(cb_requests & cb_above) : lowest(cb_requests);
    urgent_any = |urgent_requests;
    pc_any = |pc_requests;
    cb_any = |cb_requests;
    copy_onehot = urgent_any ? urgent_onehot : cb_onehot;
    take_copy = seq_take && (urgent_any || !pc_any && cb_any);
    take_precompute = seq_take && !urgent_any && pc_any;
    take_round_robin = seq_take && !urgent_any && !pc_any && cb_any;
  end

  always_comb begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      cb_ready[p] = take_copy && copy_onehot[p];
      pc_ready[p] = take_precompute && pc_onehot[p];
    end
  end

  // Port and parameters of each kind of job, selected by its one-hot pick alone, so the loads
  // do not wait for the choice between the kinds
  logic [PortIdxW-1:0] copy_port;
  logic [PortIdxW-1:0] pc_port;
  logic [GclIdxW:0] pick_count;
  logic [31:0] pick_cycle;

  always_comb begin
    copy_port = '0;
    pc_port = '0;
    pick_count = '0;
    pick_cycle = '0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (copy_onehot[p]) copy_port = PortIdxW'(p);
      if (pc_onehot[p]) pc_port = PortIdxW'(p);
      pick_count |= {(GclIdxW + 1) {pc_onehot[p]}} &
          (pc_length[p] > 7'(GclDepth) ? 7'(GclDepth) : pc_length[p]);
      pick_cycle |= {32{pc_onehot[p]}} & pc_cycle[p];
    end
  end

  // Job reports
  always_comb begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      pc_done[p] = voted.pc_done && voted.port == PortW'(p);
      cb_done[p] = voted.cb_done && voted.port == PortW'(p);
    end
  end

  assign pc_err_interval = voted.err_interval;
  assign pc_entry0 = voted.entry0;

  // Word written by the second backward pass. Entries after the last one that runs keep no runs,
  // since only an extended cycle reaches them. An entry ahead of the first that sets or clears the
  // hold takes the hold that the last such entry of the cycle leaves, so every cycle holds alike.
  logic running_entry;
  logic [NumTc-1:0][OpenRunW-1:0] run_step;
  logic [OpenRunW-1:0] hold_step;
  gcl_word_t run_word;

  assign running_entry = voted.index <= voted.last_running;

  always_comb begin
    run_word.hold_run = running_entry ? hold_step : '0;
    run_word.hold = voted.list_hold_known[voted.index] ? voted.list_hold[voted.index] :
        voted.hold_now;
    run_word.run = running_entry ? run_step : '0;
    run_word.end_offset = voted.list_end[voted.index];
    run_word.op = voted.list_op[voted.index];
    run_word.gates = voted.list_gates[voted.index];
    run_word.interval = voted.list_interval[voted.index];
  end

  // Index steps. A copy-back moves its index on in the cycle after its read is granted, while the
  // read is under way, so its write goes to the entry below the index and no grant waits for an
  // add.
  logic [GclIdxW-1:0] index_up;
  logic [GclIdxW-1:0] copy_index;
  logic copy_last_entry;
  logic [GclIdxW:0] load_issued_up;

  assign index_up = voted.index + 1'b1;
  assign copy_index = voted.index - 1'b1;
  assign copy_last_entry = copy_index == GclIdxW'(GclDepth - 1);
  assign load_issued_up = voted.load_issued + 1'b1;

  always_comb begin
    seq_op_valid = 1'b0;
    seq_op_we = 1'b0;
    seq_op_bank = voted.bank;
    seq_op_index = voted.index;
    seq_op_wdata = voted.word;
    unique case (voted.step)
      SeqCopyRead: seq_op_valid = 1'b1;
      SeqCopyWait: begin
        seq_op_valid = seq_read_valid;
        seq_op_we = 1'b1;
        seq_op_bank = !voted.bank;
        seq_op_index = copy_index;
        seq_op_wdata = seq_read_word;
      end
      SeqCopyWrite: begin
        seq_op_valid = 1'b1;
        seq_op_we = 1'b1;
        seq_op_bank = !voted.bank;
        seq_op_index = copy_index;
      end
      SeqLoad: begin
        seq_op_valid = voted.load_issued != voted.count;
        seq_op_index = GclIdxW'(voted.load_issued);
      end
      SeqRunWrite: begin
        seq_op_valid = 1'b1;
        seq_op_we = 1'b1;
        seq_op_wdata = run_word;
      end
      default: ;
    endcase
  end

  // Open run after entry n for every class: the run of the entry that follows, extended by
  // that entry's duration while its gate is open. The following entry's gates and duration
  // are registered, and the entry just done becomes the follower of the next step.
  logic follow_first;
  logic follow_step;

  // In the second pass the entry just written becomes the follower a cycle after its write,
  // so the follower load never waits for the arbitration
  assign follow_first = voted.step == SeqRunStart || voted.step == SeqRunBack && voted.index == '0;
  assign follow_step  = voted.step == SeqRunBack || voted.step == SeqRunNext && running_entry;

  always_comb begin
    for (int c = 0; c < NumTc; c++) begin
      logic [OpenRunW:0] sum;
      sum = {1'b0, voted.follow_duration} + {1'b0, voted.run_next[c]};
      if (!voted.follow_gates[c]) run_step[c] = '0;
      else if (sum[OpenRunW] || (!voted.wrap_pass && voted.all_open[c])) run_step[c] = OpenRunCap;
      else run_step[c] = sum[OpenRunW-1:0];
    end
  end

  // Run to the next Set-And-Hold-MAC boundary, built like an open run of a gate that every
  // entry but a Set-And-Hold-MAC one keeps open
  always_comb begin
    logic [OpenRunW:0] sum;
    sum = {1'b0, voted.follow_duration} + {1'b0, voted.hold_run_next};
    if (!voted.follow_free) hold_step = '0;
    else if (sum[OpenRunW] || (!voted.wrap_pass && voted.all_free)) hold_step = OpenRunCap;
    else hold_step = sum[OpenRunW-1:0];
  end

  // Scan step: the time left in the cycle and the entry's end, in 16-bit halves, then the
  // entry's effective duration, cut at the cycle end, and its end offset, saturated
  logic scan_running;
  logic scan_cut;
  logic [31:0] scan_duration;
  logic [31:0] scan_end;
  logic [31:0] remaining_next;
  logic [GclIdxW-1:0] load_index;

  assign scan_running = voted.scan_live;
  assign scan_cut = voted.scan_borrow || voted.scan_last;
  assign scan_duration = !scan_running ? '0 : scan_cut ? voted.remaining : voted.scan_interval;
  assign scan_end = voted.scan_sum_carry ? '1 : voted.scan_sum;
  assign remaining_next = !scan_running || scan_cut ? '0 : voted.scan_difference;
  assign load_index = GclIdxW'(voted.load_received);

  always_comb begin
    next = voted;
    next.pc_done = 1'b0;
    next.cb_done = 1'b0;

    // Follower of the backward passes
    if (follow_first) begin
      next.follow_gates = voted.list_gates[0];
      next.follow_free = !is_hold(voted.list_op[0]);
      next.follow_duration = voted.list_duration[0];
    end else if (follow_step) begin
      next.follow_gates = voted.list_gates[voted.index];
      next.follow_free = !is_hold(voted.list_op[voted.index]);
      next.follow_duration = voted.list_duration[voted.index];
    end

    // The entry's interval is taken ahead of its scan step, so the step's adds start from a
    // flop rather than from the list read
    if (voted.step == SeqLoad && seq_read_valid && voted.load_received == '0) begin
      next.scan_interval = seq_read_word.interval;
    end
    if (voted.step == SeqScanOffset) next.scan_interval = voted.list_interval[voted.index+1'b1];

    if (voted.step == SeqScanStep) begin
      {next.scan_low_borrow, next.scan_difference[15:0]} = {1'b0, voted.remaining[15:0]} -
          {1'b0, voted.scan_interval[15:0]};
      {next.scan_low_carry, next.scan_sum[15:0]} = {1'b0, voted.elapsed[15:0]} +
          {1'b0, voted.scan_interval[15:0]};
    end
    // Whether the entry still runs and whether it is the last one are taken in the second add
    // step, since both are known by then and the end offset write waits for them.
    if (voted.step == SeqScanHigh) begin
      next.scan_live = voted.remaining != '0;
      next.scan_last = voted.count == 7'(voted.index) + 7'd1;
      {next.scan_borrow, next.scan_difference[31:16]} = {1'b0, voted.remaining[31:16]} -
          {1'b0, voted.scan_interval[31:16]} - 17'(voted.scan_low_borrow);
      {next.scan_sum_carry, next.scan_sum[31:16]} = {1'b0, voted.elapsed[31:16]} +
          {1'b0, voted.scan_interval[31:16]} + 17'(voted.scan_low_carry);
    end

    // List flops
    if (voted.step == SeqLoad && seq_read_valid) begin
      next.list_op[load_index] = seq_read_word.op;
      next.list_gates[load_index] = seq_read_word.gates;
      next.list_interval[load_index] = seq_read_word.interval;
    end
    if (voted.step == SeqScanOffset) begin
      next.list_end[voted.index] = voted.scan_last ? '1 : scan_end;
      next.list_duration[voted.index] = |scan_duration[31:OpenRunW] ? OpenRunCap :
          scan_duration[OpenRunW-1:0];
    end

    unique case (voted.step)
      // The start values of a precompute are loaded in every idle cycle, whichever job is taken,
      // because a copy-back reads none of them. Only the port, bank and step then wait for the
      // job pick, which comes late behind the gate engines' request votes. The copy-back pointer
      // (copy_last) moves only when a copy-back is taken with no precompute requested.
      SeqIdle: begin
        next.index = '0;
        next.count = pick_count;
        next.cycle = pick_cycle;
        next.remaining = pick_cycle;
        next.elapsed = '0;
        next.load_issued = '0;
        next.load_received = '0;
        next.last_running = '0;
        next.all_open = '1;
        next.all_free = 1'b1;
        next.hold_now = 1'b0;
        next.hold_known = 1'b0;
        next.hold_seen = 1'b0;
        next.hold_seen_known = 1'b0;
        next.interval_error = 1'b0;
        if (take_round_robin) next.copy_last = PortW'(copy_port);
        if (take_copy) begin
          next.port = PortW'(copy_port);
          next.bank = oper_bank[copy_port];
          next.step = SeqCopyRead;
        end else if (take_precompute) begin
          next.port = PortW'(pc_port);
          next.bank = !oper_bank[pc_port];
          next.step = SeqLoad;
        end
      end

      // Copy-back, entry by entry. The read word is kept even when its write goes out at once.
      SeqCopyRead: ;
      SeqCopyAdvance: begin
        next.index = index_up;
        next.step  = SeqCopyWait;
      end
      SeqCopyWait, SeqCopyWrite:
      if (voted.step == SeqCopyWait && seq_read_valid) begin
        next.word = seq_read_word;
        next.step = SeqCopyWrite;
      end

      // Reads of the whole list, back to back, with the interval check
      SeqLoad: begin
        if (seq_read_valid) begin
          next.load_received = voted.load_received + 1'b1;
          if (seq_read_word.interval < 32'(MinIntervalNs)) next.interval_error = 1'b1;
          if (voted.load_received + 1'b1 == voted.count) begin
            next.step = voted.interval_error || seq_read_word.interval < 32'(MinIntervalNs) ?
                SeqReport : SeqScanStep;
          end
        end
      end

      // Forward scan. The hold that the cycle end carries into the next cycle counts the entries
      // that run, and the hold of each entry counts every entry up to it, for an extended cycle.
      // Each entry's own hold is found a step before it is written, so the writes of the hold
      // flops do not wait for the read of its operation.
      SeqScanStep: next.step = SeqScanHigh;
      SeqScanHigh: begin
        if (voted.list_op[voted.index] inside {OpSetAndHold, OpSetAndRelease}) begin
          next.hold_seen = is_hold(voted.list_op[voted.index]);
          next.hold_seen_known = 1'b1;
        end
        next.step = SeqScanOffset;
      end
      SeqScanOffset: begin
        if (scan_running) begin
          next.last_running = voted.index;
          next.all_open = voted.all_open & voted.list_gates[voted.index];
          next.all_free = voted.all_free && !is_hold(voted.list_op[voted.index]);
          next.hold_now = voted.hold_seen;
          next.hold_known = voted.hold_seen_known;
        end
        next.list_hold[voted.index] = voted.hold_seen;
        next.list_hold_known[voted.index] = voted.hold_seen_known;
        next.remaining = remaining_next;
        next.elapsed = scan_end;
        next.index = voted.index + 1'b1;
        next.step = SeqScanStep;
        if (voted.scan_last) begin
          next.index = scan_running ? voted.index : voted.last_running;
          next.run_next = '0;
          next.hold_run_next = '0;
          next.wrap_pass = 1'b1;
          next.step = SeqRunStart;
        end
      end
      SeqRunStart: next.step = SeqRunBack;

      // First backward pass finds the open run that wraps into the next cycle
      SeqRunBack: begin
        next.run_next = run_step;
        next.hold_run_next = hold_step;
        next.index = voted.index - 1'b1;
        if (voted.index == '0) begin
          next.index = GclIdxW'(voted.count - 1'b1);
          next.wrap_pass = 1'b0;
          next.step = SeqRunWrite;
        end
      end

      // Second backward pass writes every entry of the list. The runs and the index follow in
      // SeqRunNext, and entry 0 is taken while its write waits, since neither changes before the
      // write goes out.
      SeqRunWrite: if (voted.index == '0) next.entry0 = entry_of(run_word);
      SeqRunNext: begin
        if (running_entry) begin
          next.run_next = run_step;
          next.hold_run_next = hold_step;
        end
        next.index = voted.index - 1'b1;
        next.step  = SeqRunWrite;
      end

      SeqReport: begin
        next.pc_done = 1'b1;
        next.err_interval = voted.interval_error;
        next.step = SeqIdle;
      end

      default: next.step = SeqIdle;
    endcase

    // Granted access. The grant comes late, behind the gate engines' fetch requests, so it only
    // picks between values worked out from the flops, and it is the last select of every field
    // that it moves.
    if (seq_op_grant) begin
      unique case (voted.step)
        SeqCopyRead: next.step = SeqCopyAdvance;
        SeqCopyWait, SeqCopyWrite: begin
          next.cb_done = copy_last_entry;
          next.step = copy_last_entry ? SeqIdle : SeqCopyRead;
        end
        SeqLoad: next.load_issued = load_issued_up;
        SeqRunWrite: next.step = voted.index == '0 ? SeqReport : SeqRunNext;
        default: ;
      endcase
    end
  end

  always_comb begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      copy_busy[p] = cb_valid[p] || voted.step inside {
        SeqCopyRead, SeqCopyAdvance, SeqCopyWait, SeqCopyWrite
      } && voted.port == PortW'(p);
    end
  end

  assign busy = voted.step != SeqIdle;
  assign port = PortIdxW'(voted.port);

`ifndef SYNTHESIS
  // Job requests are held until taken
  // Past values are kept at module level, because the simulator used for coverage takes the
  // past of a signal in a generate loop from its first instance.
  logic [GclLenW-1:0] pc_length_past[NUM_PORTS];
  logic [       31:0] pc_cycle_past [NUM_PORTS];

  always_ff @(posedge clk) begin
    pc_length_past <= pc_length;
    pc_cycle_past  <= pc_cycle;
  end

  for (genvar p = 0; p < NUM_PORTS; p++) begin : gen_check
    assert property (@(posedge clk) disable iff (!rst_n)
        pc_valid[p] && !pc_ready[p] |=> pc_valid[p] && pc_length[p] === pc_length_past[p] && pc_cycle[p] === pc_cycle_past[p]);
    assert property (@(posedge clk) disable iff (!rst_n)
        cb_valid[p] && !cb_ready[p] |=> cb_valid[p]);
    assert property (@(posedge clk) disable iff (!rst_n) pc_valid[p] |-> pc_length[p] != '0);
  end

  // The job's port exists
  assert property (@(posedge clk) disable iff (!rst_n) 32'(voted.port) < NUM_PORTS);

  // A copy-back read returns after its index has moved on
  assert property (@(posedge clk) disable iff (!rst_n)
      voted.step == SeqCopyAdvance |-> !seq_read_valid);
`endif

endmodule
