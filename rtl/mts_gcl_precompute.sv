// Open-run precompute and admin copy-back of the gate control lists, one job at a time.
//
// The precompute reads the admin list into flops, scans it forward for the effective durations
// and end offsets, runs backward once to find the open runs that wrap into the next cycle, and
// backward again to write every entry with its runs. A list with a short interval is refused
// before anything is written. The copy-back copies a port's oper bank into its admin bank after
// a swap. Every access goes through the store's arbiter.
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
    input  gcl_word_t               seq_read_word
);

  typedef enum logic [3:0] {
    SeqIdle,
    SeqCopyRead,
    SeqCopyWait,
    SeqCopyWrite,
    SeqLoad,
    SeqScanStep,
    SeqScanHigh,
    SeqScanOffset,
    SeqRunStart,
    SeqRunBack,
    SeqRunWrite,
    SeqRunNext,
    SeqReport
  } seq_state_e;

  seq_state_e seq_state;
  logic [PortIdxW-1:0] seq_port;
  logic seq_bank;
  logic [GclIdxW-1:0] seq_index;
  logic [GclIdxW:0] seq_count;
  logic [GclIdxW:0] load_issued;
  logic [GclIdxW:0] load_received;
  logic [31:0] seq_cycle;
  logic [31:0] remaining;
  logic [31:0] remaining_next;
  logic [GclIdxW-1:0] last_running;
  logic [NumTc-1:0] all_open;
  logic interval_error;
  logic wrap_pass;
  gcl_word_t seq_word;
  logic [NumTc-1:0][OpenRunW-1:0] run_next;
  logic [NumTc-1:0][OpenRunW-1:0] run_step;

  // The list under precompute: gates, intervals, end offsets and effective durations, the
  // last saturated at the cap
  logic [NumTc-1:0] list_gates[GclDepth];
  logic [IntervalW-1:0] list_interval[GclDepth];
  logic [IntervalW-1:0] list_end[GclDepth];
  logic [OpenRunW-1:0] list_duration[GclDepth];

  // Job pick, lowest port first: the copy-back of a port waiting for its precompute, then a
  // precompute, then any other copy-back. A precompute never starts while its own port's
  // copy-back waits, since both use that port's admin bank.
  logic cb_pick_valid;
  logic [PortIdxW-1:0] cb_pick;
  logic pc_pick_valid;
  logic [PortIdxW-1:0] pc_pick;
  logic urgent_pick_valid;
  logic [PortIdxW-1:0] urgent_pick;

  always_comb begin
    cb_pick_valid = 1'b0;
    cb_pick = '0;
    pc_pick_valid = 1'b0;
    pc_pick = '0;
    urgent_pick_valid = 1'b0;
    urgent_pick = '0;
    for (int p = NUM_PORTS - 1; p >= 0; p--) begin
      if (cb_valid[p]) begin
        cb_pick_valid = 1'b1;
        cb_pick = PortIdxW'(p);
      end
      if (cb_valid[p] && pc_valid[p]) begin
        urgent_pick_valid = 1'b1;
        urgent_pick = PortIdxW'(p);
      end
      if (pc_valid[p] && !cb_valid[p]) begin
        pc_pick_valid = 1'b1;
        pc_pick = PortIdxW'(p);
      end
    end
    if (urgent_pick_valid) begin
      cb_pick = urgent_pick;
    end else if (pc_pick_valid) begin
      cb_pick_valid = 1'b0;
    end
  end

  logic seq_take;

  assign seq_take = seq_state == SeqIdle && !init_active;

  always_comb begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      cb_ready[p] = seq_take && cb_pick_valid && cb_pick == PortIdxW'(p);
      pc_ready[p] = seq_take && !cb_pick_valid && pc_pick_valid && pc_pick == PortIdxW'(p);
    end
  end

  // Job reports
  logic [NUM_PORTS-1:0] pc_done_q;
  logic [NUM_PORTS-1:0] cb_done_q;

  always_comb begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      pc_done[p] = pc_done_q[p];
      cb_done[p] = cb_done_q[p];
    end
  end

  // Word written by the second backward pass. Entries after the last one that runs keep no
  // runs and end at the cycle time.
  logic running_entry;
  gcl_word_t run_word;

  assign running_entry = seq_index <= last_running;

  always_comb begin
    run_word.run = running_entry ? run_step : '0;
    run_word.end_offset = list_end[seq_index];
    run_word.gates = list_gates[seq_index];
    run_word.interval = list_interval[seq_index];
  end

  always_comb begin
    seq_op_valid = 1'b0;
    seq_op_we = 1'b0;
    seq_op_bank = seq_bank;
    seq_op_index = seq_index;
    seq_op_wdata = seq_word;
    unique case (seq_state)
      SeqCopyRead: seq_op_valid = 1'b1;
      SeqCopyWait: begin
        seq_op_valid = seq_read_valid;
        seq_op_we = 1'b1;
        seq_op_bank = !seq_bank;
        seq_op_wdata = seq_read_word;
      end
      SeqCopyWrite: begin
        seq_op_valid = 1'b1;
        seq_op_we = 1'b1;
        seq_op_bank = !seq_bank;
      end
      SeqLoad: begin
        seq_op_valid = load_issued != seq_count;
        seq_op_index = GclIdxW'(load_issued);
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
  logic [NumTc-1:0] follow_gates;
  logic [OpenRunW-1:0] follow_duration;
  logic follow_first;
  logic follow_step;
  logic follow_written;
  logic [GclIdxW-1:0] follow_index;

  // In the second pass the entry just written becomes the follower a cycle after its write,
  // so the follower load never waits for the arbitration
  assign follow_index   = seq_state == SeqRunNext ? seq_index + 1'b1 : seq_index;
  assign follow_written = 7'(seq_index) + 7'd1 <= 7'(last_running);

  always_comb begin
    for (int c = 0; c < NumTc; c++) begin
      logic [OpenRunW:0] sum;
      sum = {1'b0, follow_duration} + {1'b0, run_next[c]};
      if (!follow_gates[c]) run_step[c] = '0;
      else if (sum[OpenRunW] || (!wrap_pass && all_open[c])) run_step[c] = OpenRunCap;
      else run_step[c] = sum[OpenRunW-1:0];
    end
  end

  always_ff @(posedge clk) begin
    if (follow_first) begin
      follow_gates <= list_gates[0];
      follow_duration <= list_duration[0];
    end else if (follow_step) begin
      follow_gates <= list_gates[follow_index];
      follow_duration <= list_duration[follow_index];
    end
  end

  // Scan step: the time left in the cycle and the entry's end, in 16-bit halves, then the
  // entry's effective duration and end offset, cut at the cycle end
  logic [31:0] elapsed;
  logic [31:0] scan_difference;
  logic scan_borrow;
  logic [31:0] scan_sum;
  logic scan_low_borrow;
  logic scan_low_carry;
  logic [31:0] scan_interval;
  logic scan_running;
  logic scan_cut;
  logic [31:0] scan_duration;
  logic [31:0] scan_end;

  // The entry's interval is read into a register ahead of its scan step, so the step's adds
  // start from a flop rather than from the list read.
  always_ff @(posedge clk) begin
    if (seq_state == SeqLoad && seq_read_valid && load_received == '0)
      scan_interval <= seq_read_word.interval;
    if (seq_state == SeqScanOffset) scan_interval <= list_interval[seq_index+1'b1];
  end

  always_ff @(posedge clk) begin
    if (seq_state == SeqScanStep) begin
      {scan_low_borrow, scan_difference[15:0]} <= {1'b0, remaining[15:0]} -
          {1'b0, scan_interval[15:0]};
      {scan_low_carry, scan_sum[15:0]} <= {1'b0, elapsed[15:0]} + {1'b0, scan_interval[15:0]};
    end
    if (seq_state == SeqScanHigh) begin
      {scan_borrow, scan_difference[31:16]} <= {1'b0, remaining[31:16]} -
          {1'b0, scan_interval[31:16]} - 17'(scan_low_borrow);
      scan_sum[31:16] <= elapsed[31:16] + scan_interval[31:16] + 16'(scan_low_carry);
    end
  end

  assign scan_running = remaining != '0;
  assign scan_cut = scan_borrow || seq_count == 7'(seq_index) + 7'd1;
  assign scan_duration = !scan_running ? '0 : scan_cut ? remaining : scan_interval;
  assign scan_end = !scan_running || scan_cut ? seq_cycle : scan_sum;
  assign remaining_next = !scan_running || scan_cut ? '0 : scan_difference;

  // List flops
  logic [GclIdxW-1:0] load_index;

  assign load_index = GclIdxW'(load_received);

  always_ff @(posedge clk) begin
    if (seq_state == SeqLoad && seq_read_valid) begin
      list_gates[load_index] <= seq_read_word.gates;
      list_interval[load_index] <= seq_read_word.interval;
    end
    if (seq_state == SeqScanOffset) begin
      list_end[seq_index] <= scan_end;
      list_duration[seq_index] <= |scan_duration[31:OpenRunW] ? OpenRunCap :
          scan_duration[OpenRunW-1:0];
    end
  end

  assign follow_first = seq_state == SeqRunStart || seq_state == SeqRunBack && seq_index == '0;
  assign follow_step  = seq_state == SeqRunBack || seq_state == SeqRunNext && follow_written;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seq_state <= SeqIdle;
      seq_port <= '0;
      seq_bank <= 1'b0;
      seq_index <= '0;
      seq_count <= '0;
      load_issued <= '0;
      load_received <= '0;
      seq_cycle <= '0;
      remaining <= '0;
      elapsed <= '0;
      last_running <= '0;
      all_open <= '0;
      interval_error <= 1'b0;
      wrap_pass <= 1'b0;
      run_next <= '0;
      seq_word <= '0;
      pc_done_q <= '0;
      cb_done_q <= '0;
      pc_err_interval <= 1'b0;
      pc_entry0 <= '0;
    end else begin
      pc_done_q <= '0;
      cb_done_q <= '0;
      unique case (seq_state)
        SeqIdle: begin
          seq_index <= '0;
          if (!init_active && cb_pick_valid) begin
            seq_port  <= cb_pick;
            seq_bank  <= oper_bank[cb_pick];
            seq_state <= SeqCopyRead;
          end else if (!init_active && pc_pick_valid) begin
            seq_port <= pc_pick;
            seq_bank <= !oper_bank[pc_pick];
            seq_count <= pc_length[pc_pick] > 7'(GclDepth) ? 7'(GclDepth) : pc_length[pc_pick];
            seq_cycle <= pc_cycle[pc_pick];
            remaining <= pc_cycle[pc_pick];
            elapsed <= '0;
            load_issued <= '0;
            load_received <= '0;
            last_running <= '0;
            all_open <= '1;
            interval_error <= 1'b0;
            seq_state <= SeqLoad;
          end
        end

        // Copy-back, entry by entry
        SeqCopyRead: if (seq_op_grant) seq_state <= SeqCopyWait;
        SeqCopyWait, SeqCopyWrite:
        if (seq_state == SeqCopyWait && seq_read_valid && !seq_op_grant) begin
          seq_word  <= seq_read_word;
          seq_state <= SeqCopyWrite;
        end else if (seq_op_grant) begin
          seq_index <= seq_index + 1'b1;
          if (seq_index == GclIdxW'(GclDepth - 1)) begin
            cb_done_q[seq_port] <= 1'b1;
            seq_state <= SeqIdle;
          end else begin
            seq_state <= SeqCopyRead;
          end
        end

        // Reads of the whole list, back to back, with the interval check
        SeqLoad: begin
          if (seq_op_grant) load_issued <= load_issued + 1'b1;
          if (seq_read_valid) begin
            load_received <= load_received + 1'b1;
            if (seq_read_word.interval < 32'(MinIntervalNs)) interval_error <= 1'b1;
            if (load_received + 1'b1 == seq_count) begin
              seq_state <= interval_error || seq_read_word.interval < 32'(MinIntervalNs) ? SeqReport :
                  SeqScanStep;
            end
          end
        end

        // Forward scan
        SeqScanStep: seq_state <= SeqScanHigh;
        SeqScanHigh: seq_state <= SeqScanOffset;
        SeqScanOffset: begin
          if (scan_running) begin
            last_running <= seq_index;
            all_open <= all_open & list_gates[seq_index];
          end
          remaining <= remaining_next;
          elapsed   <= scan_end;
          seq_index <= seq_index + 1'b1;
          seq_state <= SeqScanStep;
          if (7'(seq_index) + 7'd1 == seq_count) begin
            seq_index <= scan_running ? seq_index : last_running;
            run_next  <= '0;
            wrap_pass <= 1'b1;
            seq_state <= SeqRunStart;
          end
        end
        SeqRunStart: seq_state <= SeqRunBack;

        // First backward pass finds the open run that wraps into the next cycle
        SeqRunBack: begin
          run_next  <= run_step;
          seq_index <= seq_index - 1'b1;
          if (seq_index == '0) begin
            seq_index <= GclIdxW'(seq_count - 1'b1);
            wrap_pass <= 1'b0;
            seq_state <= SeqRunWrite;
          end
        end

        // Second backward pass writes every entry of the list
        SeqRunWrite:
        if (seq_op_grant) begin
          if (running_entry) run_next <= run_step;
          seq_index <= seq_index - 1'b1;
          if (seq_index == '0) begin
            pc_entry0 <= gate_entry_t'(run_word[GclWordW-1:IntervalW]);
            seq_state <= SeqReport;
          end else begin
            seq_state <= SeqRunNext;
          end
        end
        SeqRunNext: seq_state <= SeqRunWrite;

        SeqReport: begin
          pc_done_q[seq_port] <= 1'b1;
          pc_err_interval <= interval_error;
          seq_state <= SeqIdle;
        end

        default: seq_state <= SeqIdle;
      endcase
    end
  end

  always_comb begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      copy_busy[p] = cb_valid[p] || seq_state inside {SeqCopyRead, SeqCopyWait, SeqCopyWrite} &&
          seq_port == PortIdxW'(p);
    end
  end

  assign busy = seq_state != SeqIdle;
  assign port = seq_port;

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
`endif

endmodule
