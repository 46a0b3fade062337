// Unit testbench of the gate engines with the GCL store and the divider, against a schedule model
module tb_gate_ctrl
  import mts_pkg::*;
  import mts_gcl_pkg::*;
#(
    // 1 runs a step during the acceptance of a change on a port with an oper list instead of the
    // usual run, 2 a step before the change time that shows in the first access cycle, 3 the edge
    // cases of the hold and the next hold time, 4 GATE_ENABLE set in mid-entry, 5 the edge cases
    // of an extended last old cycle, 6 close times and cut times at the edges of the 16-bit parts
    // of the time, 7 the entry after the cut of an extended cycle with the change armed late, 8
    // the same at increments above the reset one with short entries after the cut, and 9 fetches
    // that wait for the store's grant while a cancel, a time step or a swap takes them away
    parameter int SCENARIO = 0
);

  localparam int NumPorts = BusNumPorts;
  localparam int GateLatency = 4;
  localparam int ChangeAcceptMax = 2048;
  localparam int ResyncCycles = 1280;
  localparam int ScrubPassMax = 4096;
  localparam int Watchdog = 3000000;
  localparam longint Forever = 64'h7FFF_FFFF_FFFF_FFFF;
  localparam logic [63:0] ResetIncrement = 64'h1_E041_8937;

  logic clk = 0;
  logic rst_n = 0;

  always #5 clk = ~clk;

  // PTP time, ns and fraction, stepped by the testbench
  logic [63:0] now_ns = 0;
  logic [31:0] now_frac = 0;
  logic [63:0] increment = ResetIncrement;
  logic time_step = 0;
  logic step_request = 0;
  logic [63:0] step_target;

  always @(posedge clk) begin
    if (!rst_n) begin
      now_ns <= 0;
      now_frac <= 0;
      time_step <= 0;
    end else if (step_request) begin
      now_ns <= step_target;
      time_step <= 1;
    end else begin
      {now_ns, now_frac} <= {now_ns, now_frac} + {32'd0, increment};
      time_step <= 0;
    end
  end

  // Store, divider and one gate control per port
  logic cfg_scrub_enable;
  logic init_done;
  logic oper_bank[NumPorts];
  logic pending[NumPorts];
  logic fetch_req[NumPorts];
  logic fetch_bank[NumPorts];
  logic [GclIdxW-1:0] fetch_index[NumPorts];
  logic fetch_grant[NumPorts];
  logic fetch_valid[NumPorts];
  gate_entry_t fetch_entry;
  logic pc_valid[NumPorts];
  logic pc_ready[NumPorts];
  logic [GclLenW-1:0] pc_length[NumPorts];
  logic [31:0] pc_cycle[NumPorts];
  logic pc_done[NumPorts];
  logic pc_err_interval;
  gate_entry_t pc_entry0;
  logic cb_valid[NumPorts];
  logic cb_ready[NumPorts];
  logic cb_done[NumPorts];
  logic copy_busy[NumPorts];
  logic cmd_valid;
  logic cmd_ready;
  gcl_cmd_t cmd;
  logic rsp_valid;
  gcl_rsp_t rsp;
  logic store_inj_valid;
  logic store_inj_done;
  logic store_correct;

  logic div_req[NumPorts];
  logic div_use_now[NumPorts];
  logic [63:0] div_a[NumPorts];
  logic [63:0] div_b[NumPorts];
  logic [31:0] div_d[NumPorts];
  logic div_grant[NumPorts];
  logic div_done[NumPorts];
  logic [31:0] div_remainder;
  logic div_negative;
  logic [63:0] div_sampled;

  logic gate_enable[NumPorts];
  logic change_valid[NumPorts];
  logic change_ready[NumPorts];
  gcl_change_rsp_t change_rsp[NumPorts];
  logic cancel[NumPorts];
  logic [63:0] cfg_base[NumPorts];
  logic [31:0] cfg_cycle[NumPorts];
  logic [31:0] cfg_extension[NumPorts];
  logic [GclLenW-1:0] cfg_length[NumPorts];
  logic status_pending[NumPorts];
  logic status_copy_busy[NumPorts];
  logic status_oper_valid[NumPorts];
  logic status_resync[NumPorts];
  logic [GclIdxW-1:0] status_entry[NumPorts];
  logic [63:0] oper_start[NumPorts];
  logic [31:0] oper_cycle[NumPorts];
  logic [31:0] oper_extension[NumPorts];
  logic [GclLenW-1:0] oper_length[NumPorts];
  logic [63:0] change_time[NumPorts];
  logic [NumTc-1:0] gate_state[NumPorts];
  logic [63:0] close_ns[NumPorts][NumTc];
  logic gate_hold[NumPorts];
  logic [63:0] hold_ns[NumPorts];
  logic inj_valid[NumPorts];
  logic [1:0] inj_copy;
  logic [2:0] inj_bit;
  logic evt_tmr_mismatch[NumPorts];
  logic evt_swapped[NumPorts];

  mts_gcl_store #(
      .NUM_PORTS(NumPorts)
  ) u_store (
      .clk             (clk),
      .rst_n           (rst_n),
      .cfg_scrub_enable(cfg_scrub_enable),
      .init_done       (init_done),
      .oper_bank       (oper_bank),
      .pending         (pending),
      .fetch_req       (fetch_req),
      .fetch_bank      (fetch_bank),
      .fetch_index     (fetch_index),
      .fetch_grant     (fetch_grant),
      .fetch_valid     (fetch_valid),
      .fetch_entry     (fetch_entry),
      .pc_valid        (pc_valid),
      .pc_ready        (pc_ready),
      .pc_length       (pc_length),
      .pc_cycle        (pc_cycle),
      .pc_done         (pc_done),
      .pc_err_interval (pc_err_interval),
      .pc_entry0       (pc_entry0),
      .cb_valid        (cb_valid),
      .cb_ready        (cb_ready),
      .cb_done         (cb_done),
      .copy_busy       (copy_busy),
      .cmd_valid       (cmd_valid),
      .cmd_ready       (cmd_ready),
      .cmd             (cmd),
      .rsp_valid       (rsp_valid),
      .rsp             (rsp),
      .inj_valid       (store_inj_valid),
      .inj_copy        (2'd0),
      .inj_bit         (7'd0),
      .inj_done        (store_inj_done),
      .evt_tmr_correct (store_correct)
  );

  mts_gate_divider #(
      .NUM_PORTS(NumPorts)
  ) u_divider (
      .clk      (clk),
      .rst_n    (rst_n),
      .now_ns   (now_ns),
      .req      (div_req),
      .use_now  (div_use_now),
      .a        (div_a),
      .b        (div_b),
      .d        (div_d),
      .grant    (div_grant),
      .done     (div_done),
      .remainder(div_remainder),
      .negative (div_negative),
      .sampled_a(div_sampled)
  );

  for (genvar p = 0; p < NumPorts; p++) begin : gen_port
    mts_gate_ctrl u_ctrl (
        .clk              (clk),
        .rst_n            (rst_n),
        .cfg_gate_enable  (gate_enable[p]),
        .now_ns           (now_ns),
        .time_step        (time_step),
        .change_valid     (change_valid[p]),
        .change_ready     (change_ready[p]),
        .change_rsp       (change_rsp[p]),
        .cancel           (cancel[p]),
        .cfg_base         (cfg_base[p]),
        .cfg_cycle        (cfg_cycle[p]),
        .cfg_extension    (cfg_extension[p]),
        .cfg_length       (cfg_length[p]),
        .status_pending   (status_pending[p]),
        .status_copy_busy (status_copy_busy[p]),
        .status_oper_valid(status_oper_valid[p]),
        .status_resync    (status_resync[p]),
        .status_entry     (status_entry[p]),
        .oper_start       (oper_start[p]),
        .oper_cycle       (oper_cycle[p]),
        .oper_extension   (oper_extension[p]),
        .oper_length      (oper_length[p]),
        .change_time      (change_time[p]),
        .gate_state       (gate_state[p]),
        .close_ns         (close_ns[p]),
        .gate_hold        (gate_hold[p]),
        .hold_ns          (hold_ns[p]),
        .oper_bank        (oper_bank[p]),
        .pending          (pending[p]),
        .fetch_req        (fetch_req[p]),
        .fetch_bank       (fetch_bank[p]),
        .fetch_index      (fetch_index[p]),
        .fetch_grant      (fetch_grant[p]),
        .fetch_valid      (fetch_valid[p]),
        .fetch_entry      (fetch_entry),
        .pc_valid         (pc_valid[p]),
        .pc_ready         (pc_ready[p]),
        .pc_length        (pc_length[p]),
        .pc_cycle         (pc_cycle[p]),
        .pc_done          (pc_done[p]),
        .pc_err_interval  (pc_err_interval),
        .pc_entry0        (pc_entry0),
        .cb_valid         (cb_valid[p]),
        .cb_ready         (cb_ready[p]),
        .cb_done          (cb_done[p]),
        .div_req          (div_req[p]),
        .div_use_now      (div_use_now[p]),
        .div_a            (div_a[p]),
        .div_b            (div_b[p]),
        .div_d            (div_d[p]),
        .div_grant        (div_grant[p]),
        .div_done         (div_done[p]),
        .div_remainder    (div_remainder),
        .div_negative     (div_negative),
        .div_sampled      (div_sampled),
        .inj_valid        (inj_valid[p]),
        .inj_copy         (inj_copy),
        .inj_bit          (inj_bit),
        .evt_tmr_mismatch (evt_tmr_mismatch[p]),
        .evt_swapped      (evt_swapped[p])
    );

    // Upset of one bit of one copy's state register. We deposit it on a falling edge, so
    // exactly one rising edge samples the flipped bit before the copy's own next state
    // overwrites it.
    task automatic upset(input int copy, input int bit_index);
      @(negedge clk);
      // The coverage build (Verilator 5.052) does not find the instance by its short name from a
      // task of the generate block, so there it gets the full path. A netlist has no state
      // vector, so its wrapper flips every flop of the bit.
`ifdef MTS_NETLIST
      u_ctrl.upset(copy, bit_index);
`elsif VERILATOR
      case (copy)
        0:
        gen_port[p].u_ctrl.gen_copy[0].u_engine.state[bit_index] =
            ~gen_port[p].u_ctrl.gen_copy[0].u_engine.state[bit_index];
        1:
        gen_port[p].u_ctrl.gen_copy[1].u_engine.state[bit_index] =
            ~gen_port[p].u_ctrl.gen_copy[1].u_engine.state[bit_index];
        default:
        gen_port[p].u_ctrl.gen_copy[2].u_engine.state[bit_index] =
            ~gen_port[p].u_ctrl.gen_copy[2].u_engine.state[bit_index];
      endcase
      @(negedge clk);
`else
      case (copy)
        0:
        u_ctrl.gen_copy[0].u_engine.state[bit_index] = ~u_ctrl.gen_copy[0].u_engine.state[bit_index];
        1:
        u_ctrl.gen_copy[1].u_engine.state[bit_index] = ~u_ctrl.gen_copy[1].u_engine.state[bit_index];
        default:
        u_ctrl.gen_copy[2].u_engine.state[bit_index] = ~u_ctrl.gen_copy[2].u_engine.state[bit_index];
      endcase
      @(negedge clk);
`endif
    endtask
  end

  int errors = 0;
  int cycle_count = 0;
  int mismatch_cycles = 0;
  int store_corrections = 0;
  int swaps[NumPorts];
  int resync_seen[NumPorts];
  int longest_accept = 0;

  task automatic fail(input string message);
    $error("%s", message);
    errors++;
    if (errors > 40) $fatal(1, "too many errors");
  endtask

  always @(posedge clk) begin
    cycle_count <= cycle_count + 1;
    if (cycle_count > Watchdog) $fatal(1, "watchdog: test hung");
    if (rst_n) begin
      for (int p = 0; p < NumPorts; p++) begin
        if (evt_tmr_mismatch[p]) mismatch_cycles <= mismatch_cycles + 1;
        if (evt_swapped[p]) swaps[p] <= swaps[p] + 1;
        if (status_resync[p]) resync_seen[p] <= resync_seen[p] + 1;
      end
      if (store_correct) store_corrections <= store_corrections + 1;
    end
  end

  // Schedule model, written from the 802.1Qbv rules of the interface specification
  typedef struct {
    int length;
    logic [7:0] gates[GclDepth];
    logic [1:0] op[GclDepth];
    longint interval[GclDepth];
    longint cycle;
    longint extension;
    longint finish[GclDepth];
    longint full[GclDepth];
    longint duration[GclDepth];
    int last_running;
    longint run[GclDepth][NumTc];
    bit hold[GclDepth];
    longint hold_run[GclDepth];
  } list_t;

  typedef struct {
    bit enable;
    bit oper_valid;
    list_t oper;
    longint oper_start;
    bit pending;
    list_t next;
    longint change_time;
    longint armed_at;
    longint valid_until;
    logic [7:0] gates;
    longint close[NumTc];
    bit hold;
    longint hold_ns;
  } port_model_t;

  port_model_t model[NumPorts];
  list_t admin[NumPorts];
  int stretched_evaluations = 0;

  function automatic longint floor_div(input longint a, input longint b);
    longint q = a / b;
    if (a % b != 0 && a < 0) q--;
    return q;
  endfunction

  function automatic void prepare(ref list_t list);
    longint start = 0;
    list.last_running = 0;
    for (int i = 0; i < list.length; i++) begin
      longint finish = start + list.interval[i];
      // An extended cycle runs past the cut, where the last entry holds to the change time. The
      // engine keeps these ends as 32-bit offsets, saturated.
      list.full[i] = i == list.length - 1 || finish > 64'hFFFF_FFFF ? 64'hFFFF_FFFF : finish;
      if (i == list.length - 1 || finish > list.cycle) finish = list.cycle;
      if (start >= list.cycle) finish = list.cycle;
      list.finish[i]   = finish;
      list.duration[i] = start < list.cycle ? finish - start : 0;
      if (start < list.cycle) list.last_running = i;
      start += list.interval[i];
    end
    for (int i = 0; i <= list.last_running; i++) begin
      for (int c = 0; c < NumTc; c++) begin
        longint open_time = 0;
        int j = i == list.last_running ? 0 : i + 1;
        while (list.gates[j][c] && open_time < 65535) begin
          open_time += list.duration[j];
          j = j == list.last_running ? 0 : j + 1;
        end
        list.run[i][c] = open_time > 65535 ? 65535 : open_time;
      end
    end

    // The hold of an entry is set by the latest Set-And-Hold-MAC entry and cleared by the latest
    // Set-And-Release-MAC entry that runs, looking back into the previous cycle, and clear in a
    // list without either. The hold run goes from the entry's end to the next Set-And-Hold-MAC
    // entry.
    for (int i = 0; i <= list.last_running; i++) begin
      int j = i;
      longint hold_time = 0;
      list.hold[i] = 0;
      for (int k = 0; k <= list.last_running; k++) begin
        if (list.op[j] == 2'd1 || list.op[j] == 2'd2) begin
          list.hold[i] = list.op[j] == 2'd1;
          break;
        end
        j = j == 0 ? list.last_running : j - 1;
      end
      j = i == list.last_running ? 0 : i + 1;
      while (list.op[j] != 2'd1 && hold_time < 65535) begin
        hold_time += list.duration[j];
        j = j == list.last_running ? 0 : j + 1;
      end
      list.hold_run[i] = hold_time > 65535 ? 65535 : hold_time;
    end

    // Entries cut off run only in an extended cycle, after every entry ahead of them
    for (int i = list.last_running + 1; i < list.length; i++) begin
      list.hold[i] = list.hold[list.last_running];
      for (int j = i; j > list.last_running; j--) begin
        if (list.op[j] == 2'd1 || list.op[j] == 2'd2) begin
          list.hold[i] = list.op[j] == 2'd1;
          break;
        end
      end
    end
  endfunction

  // Next hold time cut at a pending change: the change time when the new list holds in its entry
  // 0, else the start of its first Set-And-Hold-MAC entry after the change time
  function automatic longint change_hold(input port_model_t m);
    if (m.next.hold[0]) return m.change_time;
    return m.change_time + m.next.duration[0] + m.next.hold_run[0];
  endfunction

  // Close time of class c cut at a pending change: the change time plus the time the class stays
  // open in the new list from its entry 0
  function automatic longint change_close(input port_model_t m, input int c);
    if (!m.next.gates[0][c]) return m.change_time;
    return m.change_time + m.next.duration[0] + m.next.run[0][c];
  endfunction

  // Gate states and close times that a port shows for PTP time t
  function automatic void evaluate(input int port, input longint t);
    longint start;
    longint entry_end;
    int entry;
    bit extended = 0;
    bit stretched = 0;
    bit before_last = 0;
    longint early_cut;
    port_model_t m = model[port];

    if (m.pending && t >= m.change_time) begin
      m.oper = m.next;
      m.oper_start = m.change_time;
      m.oper_valid = 1;
      m.pending = 0;
    end
    m.valid_until = m.pending ? m.change_time : Forever;
    if (!m.enable || !m.oper_valid) begin
      m.gates = 8'hFF;
      foreach (m.close[c]) m.close[c] = m.enable && m.pending ? change_close(m, c) : -1;
      m.hold = 0;
      m.hold_ns = m.enable && m.pending ? change_hold(m) : -1;
      model[port] = m;
      return;
    end

    start = m.oper_start + floor_div(t - m.oper_start, m.oper.cycle) * m.oper.cycle;

    // The last old cycle runs on to the change time when that is within the extension
    if (m.pending) begin
      longint extended_start;
      longint armed_start;
      extended_start = m.oper_start +
          (floor_div(m.change_time - m.oper.extension - m.oper.cycle - m.oper_start - 1,
                     m.oper.cycle) + 1) * m.oper.cycle;
      armed_start = m.oper_start +
          floor_div(m.armed_at - m.oper_start, m.oper.cycle) * m.oper.cycle;
      if (extended_start < armed_start) extended_start = armed_start;
      if (start < extended_start && m.oper.extension != 0) before_last = 1;
      if (start >= extended_start && m.change_time > extended_start + m.oper.cycle) extended = 1;
      if (start > extended_start) begin
        start = extended_start;
        stretched = 1;
      end
    end

    // Past the end of an extended cycle the entries run on for their whole intervals, and every
    // close time and the next hold time are the end of the running entry. Before it they stop at
    // the cycle end.
    if (stretched) begin
      stretched_evaluations++;
      entry = m.oper.last_running;
      while (entry < m.oper.length - 1 && t - start >= m.oper.full[entry]) entry++;
      entry_end = start + m.oper.full[entry];
    end else begin
      entry = 0;
      while (t - start >= m.oper.finish[entry]) entry++;
      entry_end = start + m.oper.finish[entry];
    end
    if (entry_end < m.valid_until) m.valid_until = entry_end;

    // A saturated run follows the cut list, but in the cycles ahead of the last old cycle the
    // gate may really close in an extended cycle past its cut, which starts no earlier than the
    // change time less the extension
    early_cut = m.change_time - m.oper.extension;
    m.gates = m.oper.gates[entry];
    for (int c = 0; c < NumTc; c++) begin
      m.close[c] = m.gates[c] && !stretched ? entry_end + m.oper.run[entry][c] : entry_end;
      if (extended && !stretched && m.close[c] > start + m.oper.cycle)
        m.close[c] = start + m.oper.cycle;
      else if (before_last && m.gates[c] && m.oper.run[entry][c] == 65535 && m.close[c] > early_cut)
        m.close[c] = early_cut;
      else if (m.pending && m.close[c] > m.change_time) m.close[c] = change_close(m, c);
    end
    m.hold = m.oper.hold[entry];
    m.hold_ns = stretched ? entry_end : entry_end + m.oper.hold_run[entry];
    if (extended && !stretched && m.hold_ns > start + m.oper.cycle)
      m.hold_ns = start + m.oper.cycle;
    else if (before_last && m.oper.hold_run[entry] == 65535 && m.hold_ns > early_cut)
      m.hold_ns = early_cut;
    else if (m.pending && m.hold_ns > m.change_time) m.hold_ns = change_hold(m);
    model[port] = m;
  endfunction

  // First time class c is closed in a list started at time start, for a list that closes every
  // class within its first cycle
  function automatic longint first_close(input list_t list, input longint start, input int c);
    longint t = start;
    for (int i = 0; i < list.length; i++) begin
      if (!list.gates[i][c]) break;
      t += list.interval[i];
    end
    return t;
  endfunction

  // Copies of 64, 512 and 1,518 bytes at 1 Gb/s sent at time t must fit exactly when the gate
  // stays open for their whole wire time, walking the new list from the change time
  task automatic check_fit_before_change(input int port, input longint t);
    longint wire_time[3] = '{672, 4256, 12304};
    int fits = 0;
    int refused = 0;
    for (int c = 0; c < NumTc; c++) begin
      longint open_end = first_close(admin[port], model[port].change_time, c);
      foreach (wire_time[w]) begin
        bit expected = t + wire_time[w] <= open_end;
        bit seen = t + wire_time[w] <= longint'(close_ns[port][c]);
        if (seen != expected) begin
          fail($sformatf(
               "port %0d at %0d ns: class %0d copy of %0d ns fits %0b, expected %0b (close %0d)",
               port,
               t,
               c,
               wire_time[w],
               seen,
               expected,
               close_ns[port][c]
               ));
        end
        if (expected) fits++;
        else refused++;
      end
    end
    $display("%0d ns before the change time: %0d copies fit, %0d refused",
             model[port].change_time - t, fits, refused);
  endtask

  // Change time of a config change written at time t0
  function automatic longint expected_change_time(input longint base, input longint cycle,
                                                  input longint t0);
    longint target = t0 + ChangeMarginNs;
    if (base >= target) return base;
    return base + ((target - base + cycle - 1) / cycle) * cycle;
  endfunction

  // Output checker: the outputs of cycle k show the schedule at the time of cycle k - 4, and the
  // hold that of cycle k - 5
  longint time_history[GateLatency+1];
  bit resync_history[NumPorts][4];
  bit quiet_history[NumPorts];
  int quiet[NumPorts];
  int close_quiet[NumPorts];
  bit checking = 0;
  int boundaries_checked = 0;
  int hold_changes = 0;
  int held_cycles = 0;
  int resync_holds = 0;

  always @(negedge clk) begin
    for (int i = GateLatency; i > 0; i--) time_history[i] = time_history[i-1];
    time_history[0] = now_ns;
    for (int p = 0; p < NumPorts; p++) begin
      resync_history[p][3] = resync_history[p][2];
      resync_history[p][2] = resync_history[p][1];
      resync_history[p][1] = resync_history[p][0];
      resync_history[p][0] = status_resync[p];
      quiet_history[p] = quiet[p] != 0;
      if (quiet[p] > 0) quiet[p]--;
      if (close_quiet[p] > 0) close_quiet[p]--;
    end
    if (checking && rst_n) begin
      for (int p = 0; p < NumPorts; p++) begin
        automatic longint t = time_history[GateLatency];
        automatic logic [7:0] previous = model[p].gates;
        automatic bit previous_hold = model[p].hold;
        automatic bit hold_quiet = quiet_history[p] || quiet[p] != 0;
        if (t >= model[p].valid_until || model[p].valid_until == 0) begin
          evaluate(p, t);
          if (model[p].gates != previous) boundaries_checked++;
          if (model[p].hold != previous_hold) hold_changes++;
        end
        if (!hold_quiet) begin
          if (resync_history[p][3] && model[p].enable) begin
            if (gate_hold[p] !== 1'b1)
              fail($sformatf("port %0d hold clear while finding its place", p));
            else resync_holds++;
          end else if (gate_hold[p] !== previous_hold) begin
            fail($sformatf(
                 "port %0d a cycle before %0d ns: hold %0b, expected %0b",
                 p,
                 t,
                 gate_hold[p],
                 previous_hold
                 ));
          end
        end
        if (quiet[p] != 0) continue;
        if (resync_history[p][2] && model[p].enable) begin
          if (gate_state[p] !== 8'h00)
            fail($sformatf("port %0d gates %h while finding its place", p, gate_state[p]));
          continue;
        end
        if (gate_state[p] !== model[p].gates) begin
          fail($sformatf(
               "port %0d at %0d ns: gates %h, expected %h", p, t, gate_state[p], model[p].gates));
        end
        if (gate_hold[p]) held_cycles++;
        if (close_quiet[p] != 0) continue;
        if (hold_ns[p] !== 64'(model[p].hold_ns)) begin
          fail($sformatf(
               "port %0d at %0d ns: next hold %0d, expected %0d", p, t, hold_ns[p], model[p].hold_ns
               ));
        end
        for (int c = 0; c < NumTc; c++) begin
          if (close_ns[p][c] !== 64'(model[p].close[c])) begin
            fail($sformatf(
                 "port %0d at %0d ns: class %0d close %0d, expected %0d",
                 p,
                 t,
                 c,
                 close_ns[p][c],
                 model[p].close[c]
                 ));
          end
        end
      end
    end
  end

  // Register access to the admin lists, with the cycles that the last one waited for its grant
  semaphore register_lock = new(1);
  int grant_wait;

  task automatic register_access(input logic write, input int port, input int index,
                                 input logic [7:0] gates, input logic [31:0] interval,
                                 output gcl_rsp_t answer, input logic [1:0] op = 2'd0);
    register_lock.get();
    cmd_valid = 1;
    cmd.write = write;
    cmd.port = PortW'(port);
    cmd.index = GclIdxW'(index);
    cmd.op = op;
    cmd.gates = gates;
    cmd.interval = interval;
    grant_wait = -1;
    do begin
      @(negedge clk);
      grant_wait++;
    end while (!cmd_ready);
    @(posedge clk);
    #1 cmd_valid = 0;
    while (!rsp_valid) @(negedge clk);
    answer = rsp;
    @(posedge clk);
    #1 register_lock.put();
  endtask

  task automatic write_list(input int port, input list_t list, input bit expect_refused = 0);
    gcl_rsp_t answer;
    for (int i = 0; i < list.length; i++) begin
      register_access(1, port, i, list.gates[i], 32'(list.interval[i]), answer, list.op[i]);
      if (answer.refused != expect_refused)
        fail($sformatf("port %0d write refused %0b", port, answer.refused));
    end
    if (!expect_refused) admin[port] = list;
  endtask

  task automatic check_admin(input int port);
    gcl_rsp_t answer;
    for (int i = 0; i < admin[port].length; i++) begin
      register_access(0, port, i, 0, 0, answer);
      if (answer.gates !== admin[port].gates[i] || answer.op !== admin[port].op[i] ||
          answer.interval !== 32'(admin[port].interval[i])) begin
        fail($sformatf(
             "port %0d admin entry %0d reads %0d/%h/%0d, expected %0d/%h/%0d",
             port,
             i,
             answer.op,
             answer.gates,
             answer.interval,
             admin[port].op[i],
             admin[port].gates[i],
             admin[port].interval[i]
             ));
      end
    end
  endtask

  // Config change with its checks, as the register block drives it
  task automatic config_change(input int port, input longint base, input bit expect_ok = 1,
                               input bit expect_pending_refusal = 0, input bit stepped = 0);
    longint t0;
    longint expected;
    int waited = 0;
    @(posedge clk);
    #1 cfg_base[port] = base;
    cfg_cycle[port] = 32'(admin[port].cycle);
    cfg_extension[port] = 32'(admin[port].extension);
    cfg_length[port] = GclLenW'(admin[port].length);
    change_valid[port] = 1;
    @(negedge clk);
    t0 = longint'(now_ns);
    while (!change_ready[port]) begin
      @(negedge clk);
      waited++;
    end
    if (waited > ChangeAcceptMax) fail($sformatf("port %0d change took %0d cycles", port, waited));
    if (waited > longest_accept) longest_accept = waited;
    if (expect_pending_refusal) begin
      if (!change_rsp[port].err_pending) fail("change during a pending change not refused");
    end else if (change_rsp[port].refused == expect_ok) begin
      fail($sformatf(
           "port %0d change refused %0b (%b)", port, change_rsp[port].refused, change_rsp[port]));
    end
    @(posedge clk);
    #1 change_valid[port] = 0;
    if (expect_ok && !expect_pending_refusal) begin
      expected = expected_change_time(base, admin[port].cycle, t0);
      if (change_time[port] !== 64'(expected)) begin
        fail($sformatf("port %0d change time %0d, expected %0d", port, change_time[port], expected
             ));
      end
      if (!stepped && longint'(now_ns) >= expected) fail("change time already past when armed");
      model[port].next = admin[port];
      prepare(model[port].next);
      model[port].change_time = expected;
      model[port].armed_at = longint'(now_ns);
      model[port].pending = 1;
      model[port].valid_until = 0;
      close_quiet[port] = 12;
    end
  endtask

  // The checker looks GATE_LATENCY cycles back, so the model drops the change only once the
  // checker has reached the access cycle of the cancel
  task automatic cancel_change(input int port);
    cancel[port] = 1;
    @(posedge clk);
    #1 cancel[port] = 0;
    fork
      begin
        repeat (GateLatency - 1) @(negedge clk);
        #1 model[port].pending = 0;
        model[port].valid_until = 0;
        close_quiet[port] = 12;
      end
    join_none
  endtask

  // Cycles from the present one to the first whose time is at or past t
  function automatic int cycles_until(input longint t);
    logic [95:0] present;
    logic [95:0] target;
    logic [95:0] step;
    present = {now_ns, now_frac};
    target = {64'(t), 32'd0};
    step = {32'd0, increment};
    if (present >= target) return 0;
    return int'((target - present + step - 1) / step);
  endfunction

  // Time shown a given number of cycles from the present one
  function automatic longint time_ahead(input int cycles);
    return longint'(({now_ns, now_frac} + 96'(cycles) * {32'd0, increment}) >> 32);
  endfunction

  // Cycles from a CONFIG_CHANGE call to the first cycle with PENDING set. The change is cancelled
  // long before its change time.
  task automatic pending_latency(input int port, input longint change, output int latency);
    latency = 0;
    fork
      config_change(port, change, 1);
      begin
        do begin
          @(negedge clk);
          latency++;
        end while (!status_pending[port]);
      end
    join
    cancel_change(port);
    repeat (100) @(negedge clk);
  endtask

  // CONFIG_CANCEL with its access cycle at the given offset from the first cycle whose time is
  // at or past the change time. The change time is an old cycle start, so the cancel never meets
  // an old cycle that the change cuts or extends.
  task automatic cancel_near_swap(input int port, input int offset);
    longint change;
    longint previous_start;
    write_list(port, random_list(3, 500, 2000));
    config_change(port, base_in_cycle(port, 0, 20000), 1);
    change = model[port].change_time;
    previous_start = longint'(oper_start[port]);
    do begin
      @(posedge clk);
      #1;
    end while (time_ahead(1) < change);
    if (offset >= 0) begin
      repeat (offset + 1) @(posedge clk);
      #1;
    end
    if (offset < 0) begin
      cancel_change(port);
    end else begin
      cancel[port] = 1;
      @(posedge clk);
      #1 cancel[port] = 0;
    end
    repeat (10) @(negedge clk);
    if (offset < 0) begin
      if (status_pending[port] || oper_start[port] !== 64'(previous_start))
        fail($sformatf("cancel one cycle before the change time lost to the swap"));
    end else if (status_pending[port] || oper_start[port] !== 64'(change)) begin
      fail($sformatf("cancel %0d cycles after the first cycle at the change time took effect",
                     offset));
    end
    wait_swap(port);
    repeat (5000) @(negedge clk);
  endtask

  task automatic wait_swap(input int port);
    while (status_pending[port]) @(negedge clk);
    while (status_copy_busy[port]) @(negedge clk);
  endtask

  function automatic list_t random_list(input int length, input int shortest, input int longest);
    list_t  list;
    longint total = 0;
    list.length = length;
    for (int i = 0; i < length; i++) begin
      list.interval[i] = $urandom_range(shortest, longest);
      list.gates[i] = $urandom_range(0, 3) == 0 ? 8'hFF : 8'($urandom);
      list.op[i] = $urandom_range(0, 1) ? 2'd0 : 2'($urandom);
      total += list.interval[i];
    end
    case ($urandom_range(
        0, 2
    ))
      0: list.cycle = total > 2 * shortest ? $urandom_range(shortest * 2, int'(total)) : total;
      1: list.cycle = total;
      default: list.cycle = total + $urandom_range(1, 5000);
    endcase
    // Keep an entry cut by the cycle end at least one shortest interval long
    total = 0;
    for (int i = 0; i < length; i++) begin
      if (total < list.cycle && list.cycle - total < shortest) list.cycle = total + shortest;
      total += list.interval[i];
    end
    list.extension = $urandom_range(0, 1) ? 0 : $urandom_range(0, int'(list.cycle));
    return list;
  endfunction

  task automatic set_enable(input int port, input bit value);
    gate_enable[port] = value;
    model[port].enable = value;
    model[port].valid_until = 0;
    quiet[port] = GateLatency;
  endtask

  task automatic time_step_to(input longint target);
    int longest = 0;
    step_target  = 64'(target);
    step_request = 1;
    for (int p = 0; p < NumPorts; p++) model[p].armed_at = target;
    @(posedge clk);
    #1 step_request = 0;
    repeat (GateLatency + 1) @(negedge clk);
    for (int p = 0; p < NumPorts; p++) model[p].valid_until = 0;
    for (int cycles = 0; cycles < 2 * ResyncCycles; cycles++) begin
      bit any = 0;
      for (int p = 0; p < NumPorts; p++) any |= status_resync[p];
      if (!any) break;
      longest = cycles + 4;
      @(negedge clk);
    end
    $display("time step to %0d ns: every port in place after %0d cycles", target, longest);
    if (longest > ResyncCycles) fail($sformatf("resync took %0d cycles", longest));
  endtask

  // One time step that does not wait for the resync
  task automatic jump_time(input longint target);
    step_target  = 64'(target);
    step_request = 1;
    for (int p = 0; p < NumPorts; p++) model[p].armed_at = target;
    @(posedge clk);
    #1 step_request = 0;
    fork
      begin
        repeat (GateLatency + 1) @(negedge clk);
        for (int p = 0; p < NumPorts; p++) model[p].valid_until = 0;
      end
    join_none
  endtask

  // A change whose time a step has passed swaps, and the engine then finds its place in the
  // new list with RESYNC set
  task automatic check_late_swap(input int port, input int resync_before);
    if (status_pending[port]) fail($sformatf("port %0d change still pending", port));
    if (oper_start[port] !== 64'(model[port].change_time)) begin
      fail($sformatf(
           "port %0d OPER_START %0d, expected %0d", port, oper_start[port], model[port].change_time
           ));
    end
    if (resync_seen[port] == resync_before)
      fail($sformatf("port %0d swapped past its change time without RESYNC", port));
  endtask

  task automatic reset_inputs();
    cfg_scrub_enable = 1;
    cmd_valid = 0;
    cmd = '0;
    store_inj_valid = 0;
    inj_copy = 0;
    inj_bit = 0;
    step_request = 0;
    for (int p = 0; p < NumPorts; p++) begin
      gate_enable[p] = 1;
      change_valid[p] = 0;
      cancel[p] = 0;
      cfg_base[p] = 0;
      cfg_cycle[p] = 0;
      cfg_extension[p] = 0;
      cfg_length[p] = 0;
      inj_valid[p] = 0;
      model[p] = '{default: 0};
      model[p].enable = 1;
      admin[p] = '{default: 0};
      quiet[p] = 8;
      close_quiet[p] = 0;
      swaps[p] = 0;
      resync_seen[p] = 0;
    end
  endtask

  // A step past the change time while a change of a port with an oper list is being accepted.
  // The swap comes first, so the gates stay closed from the step until the engine has found its
  // place in the new list, and never show the old list at the new time.
  task automatic accepted_step();
    list_t list;
    int step_cycle;
    int open_cycles = 0;
    int first_open = -1;
    int resync_count;
    checking = 0;
    list = random_list(4, 500, 2000);
    write_list(0, list);
    config_change(0, longint'(now_ns) - 1000, 1);
    wait_swap(0);
    repeat (3000) @(negedge clk);
    list = random_list(64, 200, 300);
    write_list(0, list);
    resync_count = resync_seen[0];
    fork
      config_change(0, longint'(now_ns) + 20000, 1, 0, 1);
      begin
        repeat (3) @(negedge clk);
        jump_time(longint'(now_ns) + 1000000);
        step_cycle = cycle_count;
        repeat (GateLatency + 2) @(negedge clk);
        while (status_pending[0] || swaps[0] < 2) begin
          if (gate_state[0] !== 8'h00) begin
            open_cycles++;
            if (first_open < 0) first_open = cycle_count - step_cycle;
          end
          @(negedge clk);
          if (cycle_count - step_cycle > ChangeAcceptMax + ResyncCycles) break;
        end
      end
    join
    if (open_cycles != 0) begin
      fail($sformatf(
           "gates open in %0d cycles between the step and the swap, first %0d cycles after the step",
           open_cycles,
           first_open
           ));
    end
    while (status_resync[0]) @(negedge clk);
    check_late_swap(0, resync_count);
  endtask

  // A step that shows in the first access cycle of a change, to a time well before its change
  // time. The step falls within the acceptance, so the gates stay closed until PENDING is set.
  task automatic first_cycle_step();
    list_t list;
    longint target;
    int open_cycles = 0;
    int first_open = -1;
    int waited = 0;
    checking = 0;
    list = random_list(4, 500, 2000);
    write_list(0, list);
    config_change(0, longint'(now_ns) - 1000, 1);
    wait_swap(0);
    repeat (3000) @(negedge clk);
    list = random_list(64, 200, 300);
    write_list(0, list);
    target = longint'(now_ns) + 1000000;
    fork
      config_change(0, target + 200000, 1, 0, 1);
      jump_time(target);
      begin
        repeat (GateLatency + 2) @(negedge clk);
        while (!status_pending[0] && waited < ChangeAcceptMax) begin
          if (gate_state[0] !== 8'h00) begin
            open_cycles++;
            if (first_open < 0) first_open = waited;
          end
          @(negedge clk);
          waited++;
        end
      end
    join
    if (open_cycles != 0) begin
      fail($sformatf(
           "gates open in %0d cycles of the acceptance after the step, first %0d cycles after it",
           open_cycles,
           first_open
           ));
    end
  endtask

  // List of equal entries, every gate open, every entry SetGateStates
  function automatic list_t even_list(input int length, input longint interval,
                                      input longint cycle);
    list_t list;
    list.length = length;
    list.cycle = cycle;
    list.extension = 0;
    for (int i = 0; i < length; i++) begin
      list.gates[i] = 8'hFF;
      list.op[i] = 2'd0;
      list.interval[i] = interval;
    end
    return list;
  endfunction

  // Base one whole cycle of the running list plus offset past the next cycle start at least
  // lead ns ahead, so the change lands at a chosen place in the old list
  function automatic longint base_in_cycle(input int port, input longint offset,
                                           input longint lead);
    longint cycle = model[port].oper.cycle;
    longint start = model[port].oper_start;
    return start + (floor_div(longint'(now_ns) + lead - start, cycle) + 1) * cycle + offset;
  endfunction

  // The hold shown once the time has passed t, checked against a value from the list
  task automatic expect_hold_at(input int port, input longint t, input bit value,
                                input string what);
    while (longint'(now_ns) < t) @(negedge clk);
    repeat (GateLatency + 1) @(negedge clk);
    if (gate_hold[port] !== value)
      fail($sformatf("%s: hold %0b, expected %0b", what, gate_hold[port], value));
  endtask

  function automatic int state_bit(input bit shown);
    gate_state_t probe;
    probe = '0;
    if (shown) probe.mac_hold_shown = 1'b1;
    else probe.mac_hold = 1'b1;
    for (int i = 0; i < GateStateW; i++) if (probe[i]) return i;
    return -1;
  endfunction

  // Hold and release: lists that hold across the cycle end, a hold entry that is the last entry,
  // saturated hold runs, changes between lists that hold differently, a time step during a hold
  // and upsets of the hold in one engine copy. The output checker compares the hold and the next
  // hold time with the model in every cycle; the checks here make sure each case happened.
  task automatic hold_lists();
    list_t list;
    longint base;
    longint start;
    int changes_before = hold_changes;
    int resync_before = resync_holds;
    int mismatch_before;

    // Port 0: release in entry 0, hold from entry 2 across the cycle end
    list = even_list(5, 2000, 10000);
    list.op[0] = 2'd2;
    list.op[2] = 2'd1;
    write_list(0, list);
    config_change(0, longint'(now_ns) + 20000, 1);
    // Port 1: the hold entry is the last one, so entry 0 starts held; value 3 is SetGateStates
    list = even_list(4, 3000, 12000);
    list.op[1] = 2'd2;
    list.op[2] = 2'd3;
    list.op[3] = 2'd1;
    write_list(1, list);
    config_change(1, longint'(now_ns) + 20000, 1);
    // Port 2: no hold at all, so the next hold time saturates in every entry
    list = even_list(3, 5000, 15000);
    write_list(2, list);
    config_change(2, longint'(now_ns) + 20000, 1);
    wait_swap(0);
    wait_swap(1);
    wait_swap(2);

    start = base_in_cycle(0, 0, 0);
    expect_hold_at(0, start + 1000, 0, "port 0 entry 0");
    expect_hold_at(0, start + 5000, 1, "port 0 entry 2");
    expect_hold_at(0, start + 9000, 1, "port 0 entry 4");
    if (hold_ns[0] !== 64'(start + 10000 + 4000))
      fail($sformatf("port 0 next hold %0d, expected %0d", hold_ns[0], start + 14000));
    expect_hold_at(0, start + 10500, 0, "port 0 entry 0 of the next cycle");
    start = base_in_cycle(1, 0, 0);
    expect_hold_at(1, start + 1000, 1, "port 1 entry 0");
    expect_hold_at(1, start + 4000, 0, "port 1 entry 1");
    expect_hold_at(1, start + 7000, 0, "port 1 entry 2");
    expect_hold_at(1, start + 10000, 1, "port 1 entry 3");
    if (hold_ns[1] !== 64'(start + 12000 + 9000))
      fail($sformatf("port 1 next hold %0d, expected %0d", hold_ns[1], start + 21000));
    start = base_in_cycle(2, 0, 0);
    expect_hold_at(2, start + 1000, 0, "port 2 entry 0");
    if (hold_ns[2] !== 64'(start + 5000 + 65535))
      fail($sformatf("port 2 next hold %0d, expected %0d", hold_ns[2], start + 5000 + 65535));

    // Port 2: a hold 100 us after the entry's end also saturates
    list = even_list(3, 100000, 201000);
    list.interval[0] = 1000;
    list.op[0] = 2'd1;
    write_list(2, list);
    config_change(2, longint'(now_ns) + 20000, 1);
    wait_swap(2);

    // Port 0: change from a holding entry to a list whose entry 0 does not hold, then back
    list = even_list(4, 3000, 12000);
    list.op[1] = 2'd1;
    list.op[3] = 2'd2;
    write_list(0, list);
    base = base_in_cycle(0, 5000, 20000);
    config_change(0, base, 1);
    expect_hold_at(0, base - 300, 1, "port 0 before the change");
    expect_hold_at(0, base + 300, 0, "port 0 after the change");
    wait_swap(0);
    list = even_list(2, 4000, 8000);
    list.op[1] = 2'd1;
    write_list(0, list);
    base = base_in_cycle(0, 1000, 20000);
    config_change(0, base, 1);
    expect_hold_at(0, base - 300, 0, "port 0 before the second change");
    expect_hold_at(0, base + 300, 1, "port 0 after the second change");
    wait_swap(0);
    repeat (5000) @(negedge clk);

    // Time step while port 1 holds: the hold stays set while the engine finds its place
    while (gate_hold[1] !== 1'b1) @(negedge clk);
    time_step_to(longint'(now_ns) + 7777777);
    repeat (10000) @(negedge clk);
    if (resync_holds == resync_before) fail("no hold seen while finding the place");

    // Upsets of the hold and of its output stage in one copy are outvoted
    while (gate_hold[1] !== 1'b1) @(negedge clk);
    mismatch_before = mismatch_cycles;
    gen_port[1].upset(1, state_bit(0));
    gen_port[1].upset(2, state_bit(1));
    repeat (3) @(negedge clk);
    if (gate_hold[1] !== 1'b1) fail("hold upset in one copy reached the output");
    while (gate_hold[1] !== 1'b0) @(negedge clk);
    gen_port[1].upset(0, state_bit(0));
    gen_port[1].upset(0, state_bit(1));
    repeat (3) @(negedge clk);
    if (gate_hold[1] !== 1'b0) fail("hold upset in one copy reached the output");
    if (mismatch_cycles - mismatch_before != 4)
      fail($sformatf("%0d mismatch cycles for 4 hold upsets", mismatch_cycles - mismatch_before));

    // GATE_ENABLE clear clears the hold
    while (gate_hold[1] !== 1'b1) @(negedge clk);
    set_enable(1, 0);
    repeat (GateLatency + 2) @(negedge clk);
    if (gate_hold[1] !== 1'b0) fail("hold set with GATE_ENABLE clear");
    repeat (3000) @(negedge clk);
    set_enable(1, 1);
    repeat (10000) @(negedge clk);

    $display("hold lists: %0d hold changes checked, %0d held cycles, %0d resync cycles held",
             hold_changes - changes_before, held_cycles, resync_holds - resync_before);
  endtask


  // Gates shown once the time has passed t
  task automatic expect_gates_at(input int port, input longint t, input logic [7:0] value,
                                 input string what);
    while (longint'(now_ns) < t) @(negedge clk);
    repeat (GateLatency + 1) @(negedge clk);
    if (gate_state[port] !== value)
      fail($sformatf("%s: gates %h, expected %h", what, gate_state[port], value));
  endtask

  // An extended last old cycle whose entry 0 the cycle time cuts in every cycle: entry 0 of 884 ns
  // runs for its whole interval past the cut at 562 ns, and entry 1 then holds to the change time
  // at 1,735 ns. The output checker follows the close and hold times as well.
  task automatic extended_cut_entry(input int port);
    list_t list;
    longint change;
    longint start;
    list = hold_list(2, 884, 562, '{0, 0}, '{8'h8A, 8'h7C});
    list.interval[1] = 290;
    list.extension = 1542;
    write_list(port, list);
    config_change(port, longint'(now_ns) + 20000, 1);
    wait_swap(port);
    repeat (100) @(negedge clk);
    write_list(port, hold_list(1, 1000, 1000, '{0}, '{8'h01}));
    change = base_in_cycle(port, 1735, 20000);
    start = change - 1735;
    config_change(port, change, 1);
    expect_gates_at(port, start - 100, 8'h8A, "extended cycle, entry 0 of the cycle before");
    expect_gates_at(port, start + 500, 8'h8A, "extended cycle, entry 0 before the cut");
    expect_gates_at(port, start + 800, 8'h8A, "extended cycle, entry 0 past the cut");
    expect_gates_at(port, start + 900, 8'h7C, "extended cycle, entry 1");
    expect_gates_at(port, start + 1700, 8'h7C, "extended cycle, entry 1 held");
    expect_gates_at(port, change + 100, 8'h01, "new list");
    wait_swap(port);
    repeat (2000) @(negedge clk);
  endtask

  // Random lists that the cycle time cuts, each followed by a change whose time lies past the end
  // of an extended cycle, checked by the output checker
  task automatic extended_cycles(input int port, input int count);
    for (int n = 0; n < count; n++) begin
      list_t list;
      longint start = 0;
      longint total = 0;
      list = random_list($urandom_range(2, 6), 200, 1500);
      for (int i = 0; i < list.length; i++) total += list.interval[i];
      list.cycle = $urandom_range(400, int'(total));
      for (int i = 0; i < list.length; i++) begin
        if (start < list.cycle && list.cycle - start < 200) list.cycle = start + 200;
        start += list.interval[i];
      end
      list.extension = $urandom_range(1, 3 * int'(list.cycle));
      write_list(port, list);
      config_change(port, longint'(now_ns) + 20000, 1);
      wait_swap(port);
      repeat (200) @(negedge clk);
      write_list(port, random_list(3, 300, 1500));
      config_change(port, base_in_cycle(port, list.cycle + $urandom_range(1, int'(list.extension)),
                                        20000), 1);
      wait_swap(port);
      repeat (500) @(negedge clk);
    end
  endtask

  // Hold edge cases, each against values worked out from the list by hand. The output checker
  // runs as well wherever the model covers the case.
  localparam logic [63:0] Infinite = '1;

  function automatic int word_address(input int port, input int index);
    return port * GclBanks * GclDepth + int'(oper_bank[port]) * GclDepth + index;
  endfunction

  function automatic list_t hold_list(input int length, input longint interval,
                                      input longint cycle, input int ops[$],
                                      input logic [7:0] gates[$]);
    list_t list;
    list = '{default: 0};
    list.length = length;
    list.cycle = cycle;
    list.extension = 0;
    for (int i = 0; i < length; i++) begin
      list.interval[i] = interval;
      list.op[i] = 2'(ops[i]);
      list.gates[i] = gates[i];
    end
    return list;
  endfunction

  task automatic expect_hold_time_at(input int port, input longint t, input bit hold,
                                     input longint hold_time, input string what);
    expect_hold_at(port, t, hold, what);
    if (hold_ns[port] !== 64'(hold_time))
      fail($sformatf("%s: next hold %0d, expected %0d", what, hold_ns[port], hold_time));
  endtask

  // The cut of the next hold time at a pending change, cycle by cycle from the first cycle in
  // which PENDING is set: the old value for 2 cycles, then the change time for 7, then the cut
  task automatic hold_cut_cycles(input int port, input longint base, input longint cut,
                                 input string what);
    longint seen[14];
    longint change;
    fork
      config_change(port, base, 1);
      begin
        do @(negedge clk); while (!status_pending[port]);
        for (int k = 0; k < 14; k++) begin
          seen[k] = longint'(hold_ns[port]);
          @(negedge clk);
        end
      end
    join
    change = longint'(change_time[port]);
    if (seen[0] <= change) fail($sformatf("%s: next hold %0d not past the change time", what,
                                          seen[0]));
    for (int k = 2; k < 14; k++) begin
      automatic longint expected = k < 9 ? change : cut;
      if (seen[k] != expected)
        fail($sformatf("%s: next hold %0d in cycle %0d of PENDING, expected %0d", what, seen[k],
                       k, expected));
    end
  endtask


  task automatic hold_edges();
    list_t list;
    longint start;
    longint base;
    int corrections_before;
    int mismatch_before;
    int resync_count;

    // Port 0: a 10 us cycle cuts entry 3 to 1 us and cuts off entry 4, a Set-And-Hold-MAC entry
    // that must not count. Entry 0 (value 3) takes the release of entry 3.
    list = hold_list(5, 3000, 10000, '{3, 1, 0, 2, 1}, '{8'h0F, 8'h3C, 8'hF0, 8'h81, 8'h42});
    write_list(0, list);
    config_change(0, longint'(now_ns) + 20000, 1);

    // Port 1: the only Set-And-Hold-MAC entry is cut off, so the hold never sets and the hold run
    // saturates everywhere
    list = hold_list(4, 4000, 9000, '{0, 2, 0, 1}, '{8'h01, 8'h02, 8'h04, 8'h08});
    write_list(1, list);
    config_change(1, longint'(now_ns) + 20000, 1);

    // Port 2: hold runs of exactly the cap and one past it
    list = hold_list(2, 1000, 66535, '{1, 0}, '{8'h11, 8'h22});
    list.interval[1] = 65535;
    write_list(2, list);
    config_change(2, longint'(now_ns) + 20000, 1);
    wait_swap(0);
    wait_swap(1);
    wait_swap(2);

    start = base_in_cycle(0, 0, 0);
    expect_hold_time_at(0, start + 1000, 0, start + 3000, "cut list entry 0");
    expect_hold_time_at(0, start + 4000, 1, start + 6000 + 7000, "cut list entry 1");
    expect_hold_time_at(0, start + 7000, 1, start + 9000 + 4000, "cut list entry 2");
    expect_hold_time_at(0, start + 9300, 0, start + 10000 + 3000, "cut list entry 3");
    expect_hold_time_at(0, start + 10300, 0, start + 13000, "cut list next cycle entry 0");

    start = base_in_cycle(1, 0, 0);
    expect_hold_time_at(1, start + 1000, 0, start + 4000 + 65535, "cut-off hold entry 0");
    expect_hold_time_at(1, start + 8300, 0, start + 9000 + 65535, "cut-off hold entry 2");

    start = base_in_cycle(2, 0, 0);
    expect_hold_time_at(2, start + 500, 1, start + 1000 + 65535, "hold run at the cap");
    expect_hold_time_at(2, start + 2000, 1, start + 66535, "entry after the hold");
    list = hold_list(2, 1000, 66536, '{1, 0}, '{8'h11, 8'h22});
    list.interval[1] = 65536;
    write_list(2, list);
    config_change(2, longint'(now_ns) + 20000, 1);
    wait_swap(2);
    start = base_in_cycle(2, 0, 0);
    expect_hold_time_at(2, start + 500, 1, start + 1000 + 65535, "hold run past the cap");
    repeat (2000) @(negedge clk);

    // Port 3 runs a list without a hold, so its next hold time is past any change time within the
    // cap. A change to a list that releases in entry 0 and holds in entry 1 cuts it to the end of
    // entry 0, and a change to a list that holds in entry 0 cuts it to the change time.
    list = hold_list(2, 3000, 6000, '{0, 0}, '{8'h0F, 8'hF0});
    write_list(3, list);
    config_change(3, longint'(now_ns) + 20000, 1);
    wait_swap(3);
    list = hold_list(3, 2000, 9000, '{2, 1, 0}, '{8'h01, 8'h02, 8'h04});
    write_list(3, list);
    base = longint'(now_ns) + 30000;
    hold_cut_cycles(3, base, base + 2000, "change to a list that releases in entry 0");
    wait_swap(3);
    repeat (2000) @(negedge clk);
    list = hold_list(2, 3000, 6000, '{0, 0}, '{8'h0F, 8'hF0});
    write_list(3, list);
    config_change(3, longint'(now_ns) + 20000, 1);
    wait_swap(3);
    list = hold_list(2, 2000, 4000, '{0, 1}, '{8'h01, 8'h02});
    write_list(3, list);
    base = longint'(now_ns) + 30000;
    hold_cut_cycles(3, base, base, "change to a list that holds in entry 0");
    wait_swap(3);
    repeat (2000) @(negedge clk);

    // Upsets of the operation, the hold and the hold run in one RAM copy of port 0's running
    // list are outvoted and each corrected once
    corrections_before = store_corrections;
    u_store.gen_copy[0].u_ram.flip_bit(word_address(0, 1), 202);
    repeat (200) @(negedge clk);
    u_store.gen_copy[1].u_ram.flip_bit(word_address(0, 2), 203);
    repeat (200) @(negedge clk);
    u_store.gen_copy[2].u_ram.flip_bit(word_address(0, 3), 218);
    repeat (200) @(negedge clk);
    u_store.gen_copy[0].u_ram.flip_bit(word_address(0, 0), 40);
    repeat (200) @(negedge clk);
    u_store.gen_copy[1].u_ram.flip_bit(word_address(0, 4), 41);
    repeat (ScrubPassMax) @(negedge clk);
    if (store_corrections - corrections_before != 5)
      fail($sformatf("%0d list corrections for 5 upsets of the new fields",
                     store_corrections - corrections_before));
    check_admin(0);

    // Upsets of the engine's hold run in one copy are outvoted
    mismatch_before = mismatch_cycles;
    begin
      gate_state_t probe;
      int run_bit;
      probe = '0;
      probe.hold_run[15] = 1'b1;
      for (int i = 0; i < GateStateW; i++) if (probe[i]) run_bit = i;
      gen_port[0].upset(2, run_bit);
      repeat (3) @(negedge clk);
      gen_port[0].upset(1, run_bit - 15);
    end
    repeat (3) @(negedge clk);
    if (mismatch_cycles - mismatch_before != 2)
      fail($sformatf("%0d mismatch cycles for 2 hold run upsets", mismatch_cycles - mismatch_before));

    // A time step during the acceptance of a change on port 4, whose lists never hold and never
    // close every gate: the hold is set in exactly the cycles after those in which the gates show
    // closed
    checking = 0;
    list = hold_list(3, 700, 2100, '{0, 2, 0}, '{8'h01, 8'h02, 8'h04});
    write_list(4, list);
    config_change(4, longint'(now_ns) - 1000, 1);
    wait_swap(4);
    repeat (3000) @(negedge clk);
    list = hold_list(4, 600, 2400, '{2, 0, 3, 0}, '{8'h10, 8'h20, 8'h40, 8'h80});
    write_list(4, list);
    resync_count = resync_seen[4];
    fork
      config_change(4, longint'(now_ns) + 20000, 1, 0, 1);
      begin
        int closed_cycles;
        int mismatched;
        bit closed_before;
        closed_cycles = 0;
        mismatched = 0;
        repeat (3) @(negedge clk);
        jump_time(longint'(now_ns) + 1000000);
        for (int k = 0; k < ChangeAcceptMax + ResyncCycles; k++) begin
          @(negedge clk);
          if (gate_state[4] === 8'h00) closed_cycles++;
          if (k > 0 && gate_hold[4] !== closed_before) mismatched++;
          closed_before = gate_state[4] === 8'h00;
        end
        if (closed_cycles == 0) fail("the step during the acceptance closed no gate");
        if (mismatched != 0)
          fail($sformatf("hold differs from the gates closed a cycle before in %0d cycles",
                         mismatched));
      end
    join
    check_late_swap(4, resync_count);
  endtask

  task automatic wait_first_cycle_at(input longint t);
    do begin
      @(posedge clk);
      #1;
    end while (longint'(now_ns) < t);
  endtask

  // Cycles from the one in which GATE_ENABLE is driven to the first that shows the gates and the
  // hold changed. The register block drives it in the cycle after the write's access cycle.
  task automatic enable_edge_cycles(input int port, input bit value, output int gates_from,
                                    output int hold_from);
    logic [7:0] gates_before;
    logic hold_before;
    gates_before = gate_state[port];
    hold_before = gate_hold[port];
    set_enable(port, value);
    gates_from = -1;
    hold_from = -1;
    for (int k = 0; k < 8; k++) begin
      @(posedge clk);
      #1;
      if (gates_from < 0 && gate_state[port] !== gates_before) gates_from = k + 1;
      if (hold_from < 0 && gate_hold[port] !== hold_before) hold_from = k + 1;
    end
  endtask

  // GATE_ENABLE in mid-entry of a Set-And-Hold-MAC entry, then set in the cycles around the one in
  // which a Set-And-Release-MAC boundary drops the voted hold and cleared around the one in which
  // a Set-And-Hold-MAC boundary raises it. The enable reaches the engine outputs two cycles after
  // it is driven, and a boundary four cycles after its first cycle. The output checker compares
  // the hold with the list in every cycle, a cycle after the gates.
  task automatic enable_meets_hold();
    list_t list;
    longint boundary;
    int gates_from;
    int hold_from;
    list = hold_list(2, 3000, 6000, '{1, 2}, '{8'h0F, 8'hF0});
    write_list(1, list);
    config_change(1, longint'(now_ns) + 20000, 1);
    wait_swap(1);
    repeat (2000) @(negedge clk);

    set_enable(1, 0);
    repeat (100) @(negedge clk);
    wait_first_cycle_at(base_in_cycle(1, 1000, 1000));
    enable_edge_cycles(1, 1, gates_from, hold_from);
    if (gates_from != 2 || hold_from != 3)
      fail($sformatf("GATE_ENABLE set: gates from cycle %0d and hold from cycle %0d, expected 2 and 3",
                     gates_from, hold_from));
    wait_first_cycle_at(base_in_cycle(1, 1000, 1000));
    enable_edge_cycles(1, 0, gates_from, hold_from);
    if (gates_from != 2 || hold_from != 3)
      fail($sformatf("GATE_ENABLE clear: gates from cycle %0d and hold from cycle %0d, expected 2 and 3",
                     gates_from, hold_from));

    for (int delay = 0; delay <= 4; delay++) begin
      boundary = base_in_cycle(1, 3000, 1000);
      wait_first_cycle_at(boundary);
      repeat (delay) @(posedge clk);
      #1 set_enable(1, 1);
      boundary = base_in_cycle(1, 0, 1000);
      wait_first_cycle_at(boundary);
      repeat (delay) @(posedge clk);
      #1 set_enable(1, 0);
      repeat (100) @(negedge clk);
    end
    set_enable(1, 1);
    repeat (1000) @(negedge clk);
  endtask

  // GATE_ENABLE set in mid-entry on a port whose list holds: the next hold time and the close
  // times leave all ones in the cycle in which the gates and the hold start to follow the list
  task automatic enable_alignment();
    list_t list;
    longint start;
    list = hold_list(5, 3000, 10000, '{3, 1, 0, 2, 1}, '{8'h0F, 8'h3C, 8'hF0, 8'h81, 8'h42});
    write_list(0, list);
    config_change(0, longint'(now_ns) + 20000, 1);
    wait_swap(0);
    repeat (2000) @(negedge clk);
    set_enable(0, 0);
    repeat (3000) @(negedge clk);
    begin
      int gates_from;
      int hold_time_from;
      int close_from;
      gates_from = -1;
      hold_time_from = -1;
      close_from = -1;
      start = base_in_cycle(0, 0, 0);
      while (longint'(now_ns) < start + 4500) @(negedge clk);
      set_enable(0, 1);
      for (int k = 0; k < 10; k++) begin
        @(negedge clk);
        if (gates_from < 0 && gate_state[0] !== 8'hFF) gates_from = k;
        if (hold_time_from < 0 && hold_ns[0] !== Infinite) hold_time_from = k;
        if (close_from < 0 && close_ns[0][0] !== Infinite) close_from = k;
      end
      if (gates_from < 0) fail("gates never followed the list after GATE_ENABLE");
      if (hold_time_from != gates_from || close_from != gates_from)
        fail($sformatf(
             "after GATE_ENABLE the gates follow the list from cycle %0d, the next hold time from %0d and the close times from %0d",
             gates_from, hold_time_from, close_from));
    end
    repeat (3000) @(negedge clk);
    // And back: every gate opens and every time goes to all ones in one cycle
    begin
      int gates_from;
      int hold_time_from;
      int close_from;
      gates_from = -1;
      hold_time_from = -1;
      close_from = -1;
      set_enable(0, 0);
      for (int k = 0; k < 10; k++) begin
        @(negedge clk);
        if (gates_from < 0 && gate_state[0] === 8'hFF) gates_from = k;
        if (hold_time_from < 0 && hold_ns[0] === Infinite) hold_time_from = k;
        if (close_from < 0 && close_ns[0][0] === Infinite) close_from = k;
      end
      if (gates_from < 0) fail("gates never opened after GATE_ENABLE was cleared");
      if (hold_time_from != gates_from || close_from != gates_from)
        fail($sformatf(
             "after GATE_ENABLE is cleared all gates open from cycle %0d, the next hold time is all ones from %0d and the close times from %0d",
             gates_from, hold_time_from, close_from));
    end
    repeat (1000) @(negedge clk);
  endtask

  // Gates that the first cycle at or past t shows GATE_LATENCY cycles later, and not before
  task automatic expect_boundary_at(input int port, input longint t, input logic [7:0] value,
                                    input string what);
    wait_first_cycle_at(t);
    repeat (GateLatency - 1) @(posedge clk);
    #1;
    if (gate_state[port] === value) fail($sformatf("%s: gates %h a cycle early", what, value));
    @(posedge clk);
    #1;
    if (gate_state[port] !== value) begin
      fail($sformatf("%s: gates %h %0d cycles after the boundary, expected %h", what,
                     gate_state[port], GateLatency, value));
    end
  endtask

  // Entry 1 ends exactly at the cycle end, so in the extended cycle entry 2, which the cycle time
  // cuts off in every other cycle, starts at the cycle end like any other boundary
  task automatic extended_exact_end(input int port);
    list_t list;
    longint change;
    longint start;
    list = hold_list(3, 2000, 5000, '{0, 0, 0}, '{8'h11, 8'h22, 8'h44});
    list.interval[1] = 3000;
    list.interval[2] = 1000;
    list.extension = 5000;
    write_list(port, list);
    config_change(port, longint'(now_ns) + 20000, 1);
    wait_swap(port);
    repeat (100) @(negedge clk);
    write_list(port, hold_list(1, 1000, 1000, '{0}, '{8'h01}));
    change = base_in_cycle(port, 5800, 20000);
    start = change - 5800;
    config_change(port, change, 1);
    expect_boundary_at(port, start + 2000, 8'h22, "extended cycle, entry 1");
    expect_boundary_at(port, start + 5000, 8'h44, "extended cycle, entry 2 at the cycle end");
    wait_swap(port);
    repeat (1000) @(negedge clk);
  endtask

  // Class 0 is open in entry 0, the only entry that runs in a 10 us cycle, so its open run
  // saturates. Entry 1 closes it and sets the hold, and runs only in the extended cycle, from
  // 11 us after its start. In the cycle before, the close time and the next hold time are checked
  // against the gate and the hold of the extended cycle, which no model output stands in for.
  task automatic close_before_extended(input int port);
    list_t list;
    longint change;
    longint start;
    list = hold_list(2, 11000, 10000, '{0, 1}, '{8'h01, 8'h00});
    list.interval[1] = 5000;
    list.extension = 8000;
    write_list(port, list);
    config_change(port, longint'(now_ns) + 20000, 1);
    wait_swap(port);
    repeat (100) @(negedge clk);
    write_list(port, hold_list(1, 1000, 1000, '{0}, '{8'h02}));
    change = base_in_cycle(port, 13000, 20000);
    start = change - 13000;
    config_change(port, change, 1);
    while (longint'(now_ns) < start - 2000) @(negedge clk);
    if (longint'(close_ns[port][0]) > start + 11000) begin
      fail($sformatf("cycle before the extended one: class 0 close %0d, the gate closes at %0d",
                     close_ns[port][0], start + 11000));
    end
    if (longint'(hold_ns[port]) > start + 11000) begin
      fail($sformatf("cycle before the extended one: next hold %0d, the hold starts at %0d",
                     hold_ns[port], start + 11000));
    end
    expect_gates_at(port, start + 11500, 8'h00, "extended cycle, entry 1");
    if (gate_hold[port] !== 1'b1) fail("extended cycle, entry 1: hold clear");
    wait_swap(port);
    repeat (1000) @(negedge clk);
  endtask

  // A cancel long after the end of an extended cycle: the engine finds its place in the old list's
  // cycles from OPER_START as after a time step, and then the gates show the entry that runs
  task automatic cancel_in_extension(input int port);
    list_t list;
    longint change;
    longint start;
    int wrong = 0;
    int waited = 0;
    list = hold_list(4, 1000, 2500, '{0, 0, 0, 0}, '{8'h01, 8'h02, 8'h04, 8'h08});
    list.extension = 200000;
    write_list(port, list);
    config_change(port, longint'(now_ns) + 20000, 1);
    wait_swap(port);
    repeat (100) @(negedge clk);
    write_list(port, hold_list(1, 1000, 1000, '{0}, '{8'h80}));
    change = base_in_cycle(port, 200000, 20000);
    start = change - 200000;
    config_change(port, change, 1);
    while (longint'(now_ns) < start + 150000) @(negedge clk);
    cancel_change(port);
    quiet[port] = 2 * GateLatency;
    do begin
      @(negedge clk);
      waited++;
    end while (!status_resync[port] && waited < 10);
    if (!status_resync[port]) fail("cancel past the end of an extended cycle: no resync");
    while (status_resync[port] && waited < 2 * ResyncCycles) begin
      @(negedge clk);
      waited++;
    end
    if (waited > ResyncCycles) fail($sformatf("resync after the cancel took %0d cycles", waited));

    // The loop below checks every cycle itself, so the output checker stands aside meanwhile
    quiet[port] = 3000 + 2 * GateLatency;
    repeat (GateLatency) @(negedge clk);
    for (int k = 0; k < 3000; k++) begin
      longint offset;
      logic [7:0] expected;
      @(negedge clk);
      #1 offset = (time_history[GateLatency] - model[port].oper_start) % 2500;
      expected = offset < 1000 ? 8'h01 : offset < 2000 ? 8'h02 : 8'h04;
      if (gate_state[port] !== expected) wrong++;
    end
    if (wrong != 0) begin
      fail($sformatf("cancel past the end of an extended cycle: gates off the schedule in %0d of 3000 cycles",
                     wrong));
    end
    repeat (5000) @(negedge clk);

    // The next change swaps on time
    write_list(port, hold_list(1, 1000, 1000, '{0}, '{8'h80}));
    change = base_in_cycle(port, 0, 20000);
    config_change(port, change, 1);
    expect_boundary_at(port, change, 8'h80, "change after a cancel past an extended cycle end");
    wait_swap(port);
    repeat (1000) @(negedge clk);
  endtask

  // A change armed in the first cycle after an old cycle start S, whose change time falls within
  // that cycle and within the extension: the cycle is cut short at CT = S + 10 us, not extended.
  // Class 0 is open in every entry and the new list closes it, so its close time must not pass
  // CT. The write is timed from a first change so that PENDING is first set in the second cycle
  // whose time is at or past S, give or take a cycle, and each try is cancelled before CT. Both
  // entries show 0x01, so a try that arms a cycle early and extends the cycle before shows the
  // same gates and close times.
  task automatic armed_after_cycle_start(input int port);
    list_t list;
    int latency = 0;
    list = hold_list(2, 15000, 20000, '{0, 0}, '{8'h01, 8'h01});
    list.interval[1] = 5000;
    list.extension = 20000;
    write_list(port, list);
    config_change(port, longint'(now_ns) + 20000, 1);
    wait_swap(port);
    repeat (100) @(negedge clk);
    write_list(port, hold_list(1, 1000, 1000, '{0}, '{8'h02}));

    pending_latency(port, base_in_cycle(port, 10000, 20000), latency);

    for (int early = 3; early >= 1; early--) begin
      longint change;
      longint start;
      change = base_in_cycle(port, 10000, 40000);
      start = change - 10000;
      while (time_ahead(latency - early) < start) @(negedge clk);
      config_change(port, change, 1);
      while (longint'(now_ns) < start + 5000) @(negedge clk);
      if (longint'(close_ns[port][0]) > change) begin
        fail($sformatf("armed just after a cycle start: class 0 close %0d, the gate closes at %0d",
                       close_ns[port][0], change));
      end
      cancel_change(port);
      repeat (100) @(negedge clk);
    end
  endtask

  // A cancel around the cycle end E of an extended cycle. With its access cycle at or before the
  // first cycle at or past E the next old cycle starts at E, and one cycle later the engine finds
  // its place again. The output checker follows the gates in both cases.
  task automatic cancel_at_extended_end(input int port, input int offset);
    list_t list;
    longint change;
    longint start;
    int resync_cycles = 0;
    list = hold_list(3, 1000, 2500, '{0, 0, 0}, '{8'h01, 8'h02, 8'h04});
    list.extension = 5000;
    write_list(port, list);
    config_change(port, longint'(now_ns) + 20000, 1);
    wait_swap(port);
    repeat (100) @(negedge clk);
    write_list(port, hold_list(1, 1000, 1000, '{0}, '{8'h80}));
    change = base_in_cycle(port, 6000, 20000);
    start = change - 6000;
    config_change(port, change, 1);

    // Access cycle at the given offset from the first cycle at or past the cycle end
    do begin
      @(posedge clk);
      #1;
    end while (time_ahead(1) < start + 2500);
    repeat (offset + 1) @(posedge clk);
    #1 cancel_change(port);
    if (offset > 0) quiet[port] = 2 * GateLatency;
    repeat (20) @(negedge clk) if (status_resync[port]) resync_cycles++;
    if (offset <= 0 && resync_cycles != 0) begin
      fail($sformatf("cancel %0d cycles from the extended cycle end: resync", offset));
    end
    if (offset > 0 && resync_cycles == 0) begin
      fail($sformatf("cancel %0d cycles past the extended cycle end: no resync", offset));
    end
    while (status_resync[port]) @(negedge clk);
    repeat (2000) @(negedge clk);
  endtask

  // A cancel in the cut entry of an extended cycle while the fetch of the entry after the cut is
  // out. The cut entry is a little longer than the fetch, so the fetch returns in the last
  // cycles before the cycle end, and entry 0 of the next old cycle must still show at
  // GATE_LATENCY. The output checker follows the gates.
  task automatic cancel_in_cut_entry(input int port);
    for (int length = 12; length <= 20; length += 2) begin
      list_t list;
      longint change;
      longint start;
      list = hold_list(3, 1000, 1000 + length, '{0, 0, 0}, '{8'h01, 8'h02, 8'h04});
      list.extension = 2500;
      write_list(port, list);
      config_change(port, longint'(now_ns) + 20000, 1);
      wait_swap(port);
      repeat (100) @(negedge clk);
      write_list(port, hold_list(1, 1000, 1000, '{0}, '{8'h80}));
      change = base_in_cycle(port, 3000, 20000);
      start = change - 3000;
      config_change(port, change, 1);
      while (longint'(now_ns) < start + 1000) @(negedge clk);
      @(negedge clk);
      cancel_change(port);
      if (status_resync[port]) fail("cancel in the cut entry: resync");
      repeat (2000) @(negedge clk);
    end
  endtask

  // An upset of the settle count of one engine copy just after the start of an extended last old
  // cycle. The copy then reads the compares of the cycle before as settled and marks the cycle as
  // one ahead of the last, against the other two. The vote corrects its state in the next cycle,
  // so TMR_GATE counts at most one for the upset.
  task automatic settle_count_upset();
    list_t list;
    longint change;
    longint start;
    int mismatch_before;
    list = hold_list(1, 10000, 10000, '{0}, '{8'h01});
    list.extension = 8000;
    write_list(7, list);
    config_change(7, longint'(now_ns) + 20000, 1);
    wait_swap(7);
    repeat (100) @(negedge clk);
    write_list(7, hold_list(1, 1000, 1000, '{0}, '{8'h02}));
    change = base_in_cycle(7, 13000, 20000);
    start = change - 13000;
    config_change(7, change, 1);
    while (longint'(now_ns) < start - 100) @(negedge clk);
`ifndef MTS_NETLIST
    while (gen_port[7].u_ctrl.gen_copy[0].u_engine.state.cycle_age != 3'd0) @(negedge clk);
    mismatch_before = mismatch_cycles;
    gen_port[7].u_ctrl.gen_copy[1].u_engine.state.cycle_age[2] =
        ~gen_port[7].u_ctrl.gen_copy[1].u_engine.state.cycle_age[2];
    repeat (20) @(negedge clk);
    if (mismatch_cycles - mismatch_before > 1) begin
      fail($sformatf("%0d mismatch cycles for one upset of the settle count",
                     mismatch_cycles - mismatch_before));
    end
`endif
    wait_swap(7);
    repeat (1000) @(negedge clk);
  endtask

  // A cancel one cycle before the first cycle at the change time wins, and the next change then
  // swaps on time
  task automatic change_after_cancel(input int port);
    longint change;
    write_list(port, hold_list(2, 1500, 3000, '{0, 0}, '{8'h0F, 8'hF0}));
    config_change(port, longint'(now_ns) + 20000, 1);
    wait_swap(port);
    repeat (100) @(negedge clk);
    write_list(port, hold_list(2, 1000, 2000, '{0, 0}, '{8'h33, 8'hCC}));
    change = base_in_cycle(port, 0, 20000);
    config_change(port, change, 1);
    do begin
      @(posedge clk);
      #1;
    end while (time_ahead(1) < change);
    cancel_change(port);
    repeat (10) @(negedge clk);
    if (status_pending[port]) fail("cancel a cycle before the change time lost to the swap");
    change = base_in_cycle(port, 0, 20000);
    config_change(port, change, 1);
    expect_boundary_at(port, change, 8'h33, "change after a cancel a cycle before the change time");
    wait_swap(port);
    repeat (1000) @(negedge clk);
  endtask

  // Reset while the writer runs a precompute, then a config change in the first cycle after it
  task automatic reset_in_precompute();
    list_t list;
    list = random_list(64, 200, 300);
    write_list(5, list);
    fork
      config_change(5, longint'(now_ns) + 30000, 1);
      begin
        do @(negedge clk); while (!pc_ready[5]);
        repeat (200) @(negedge clk);
      end
    join_any
    disable fork;
    checking = 0;
    @(posedge clk);
    #2 rst_n = 0;
    reset_inputs();
    register_lock = new(1);
    repeat (3) @(posedge clk);
    #1 rst_n = 1;
    checking = 1;
    for (int p = 0; p < NumPorts; p++) quiet[p] = 0;
    list = hold_list(3, 3000, 9000, '{2, 1, 0}, '{8'h01, 8'h02, 8'h04});
    admin[5] = list;
    config_change(5, 5000, 0);
    write_list(5, list);
    config_change(5, longint'(now_ns) + 20000, 1);
    wait_swap(5);
    repeat (10000) @(negedge clk);
  endtask

  // Close times at the edges of the 16-bit parts of the time

  // List whose entry 0 ends 200 us into a 400 us cycle. In entry 0 classes 0 to 3 stay open about
  // 40 us past its end, class 7 and the next hold time saturate, and the others close at its end.
  function automatic list_t edge_list(input longint extension);
    list_t list;
    list = hold_list(4, 200000, 400000, '{0, 0, 0, 0}, '{8'hFF, 8'h8F, 8'h85, 8'h80});
    list.interval[1] = 40000;
    list.interval[2] = 64;
    list.interval[3] = 159936;
    list.extension = extension;
    return list;
  endfunction

  // State bit of one field of a copy, given as a one-hot probe
  function automatic int probe_bit(input gate_state_t probe);
    for (int i = 0; i < GateStateW; i++) if (probe[i]) return i;
    return -1;
  endfunction

  // Close times and the next hold time cycle by cycle from the first cycle in which PENDING is
  // set. A time later than the change time is cut to it from the third cycle for 7 cycles, and
  // then to the change time plus the new list's open time. Lanes in early_lanes (bit 8 for the
  // hold) have a saturated run in a cycle ahead of the last old one, and are cut to the change
  // time less the extension from the fourth cycle. An upset of the given state bit in copy 1
  // meets the second cycle.
  task automatic cut_window(input int port, input longint base, input logic [8:0] early_lanes,
                            input int upset_bit, input string what);
    logic [63:0] uncut[NumTc+1];
    logic [63:0] seen[14][NumTc+1];
    logic [63:0] change;
    logic [63:0] early;
    bit enabled;
    int mismatch_before;
    for (int c = 0; c < NumTc; c++) uncut[c] = 64'(model[port].close[c]);
    uncut[NumTc] = 64'(model[port].hold_ns);
    enabled = model[port].enable;
    mismatch_before = mismatch_cycles;
    fork
      config_change(port, base, 1);
      begin
        do @(negedge clk); while (!status_pending[port]);
        for (int k = 0; k < 14; k++) begin
          for (int c = 0; c < NumTc; c++) seen[k][c] = close_ns[port][c];
          seen[k][NumTc] = hold_ns[port];
          @(negedge clk);
        end
      end
      if (upset_bit >= 0) begin
        do @(negedge clk); while (!status_pending[port]);
        gen_port[0].upset(1, upset_bit);
      end
    join
    change = change_time[port];
    if (change !== 64'(base))
      fail($sformatf("%s: change time %0d, expected %0d", what, change, base));
    early = change - 64'(model[port].oper.extension);
    for (int k = 0; k < 14; k++) begin
      for (int c = 0; c <= NumTc; c++) begin
        logic [63:0] expected;
        logic [63:0] changed;
        changed = c == NumTc ? 64'(change_hold(model[port])) : 64'(change_close(model[port], c));
        if (!enabled) expected = '1;
        else if (k >= 3 && early_lanes[c] && uncut[c] > early) expected = early;
        else if (k >= 2 && uncut[c] > change) expected = k < 9 ? change : changed;
        else expected = uncut[c];
        if (seen[k][c] !== expected) begin
          fail($sformatf("%s: %s %0d in cycle %0d of PENDING, expected %0d (uncut %0d)", what,
                         c == NumTc ? "next hold" : $sformatf("class %0d close", c), seen[k][c], k,
                         expected, uncut[c]));
        end
      end
    end
    if (upset_bit >= 0 && mismatch_cycles - mismatch_before != 1)
      fail($sformatf("%s: %0d mismatch cycles for one upset", what,
                     mismatch_cycles - mismatch_before));
  endtask

  // Cut times around the close times of entry 0 of the edge list, each followed by a cancel
  task automatic edge_cuts(input int port, input longint cuts[$], input int upset_bit,
                           input string what);
    foreach (cuts[n]) begin
      cut_window(port, cuts[n], '0, n == 0 ? upset_bit : -1, $sformatf("%s, cut %0d", what, n));
      cancel_change(port);
      repeat (100) @(negedge clk);
    end
  endtask

  // Run the edge list with entry 0 ending at entry_end, from a step to just before its start
  task automatic place_edge_list(input int port, input longint entry_end);
    longint start = entry_end - 200000;
    write_list(port, edge_list(100000));
    time_step_to(start - 40000);
    if (model[port].oper_valid) config_change(port, start, 1);
    else cut_window(port, start, '0, -1, "first change at an edge");
    wait_swap(port);
    write_list(port, hold_list(2, 1000, 2000, '{0, 0}, '{8'h0F, 8'h03}));
    while (longint'(now_ns) < start + 2000) @(negedge clk);
  endtask

  task automatic part_edges();
    gate_state_t probe;
    longint entry_end;
    longint close_open;
    longint close_saturated;
    longint start;
    longint change;
    list_t list;

    // Entry 0 ends 100 ns before a 64 Ki ns edge, so the runs carry into bit 16. The cuts take
    // the close times of classes 0 and 7 and the end of entry 0 with equal upper parts and the
    // low part less, equal and greater, and with the middle part one apart.
    entry_end = 64'h0013_FF9C;
    place_edge_list(0, entry_end);
    close_open = entry_end + 40064;
    close_saturated = entry_end + 65535;
    probe = '0;
    probe.change_time[16] = 1'b1;
    edge_cuts(0, '{close_saturated - 1, close_saturated, close_saturated + 1, close_open - 1,
                   close_open & ~longint'(16'hFFFF), entry_end, entry_end - 1,
                   entry_end | longint'(16'hFFFF)}, probe_bit(probe), "carry into bit 16");

    // The same with GATE_ENABLE clear: every close time stays infinite
    set_enable(0, 0);
    repeat (10) @(negedge clk);
    cut_window(0, close_open - 1, '0, -1, "gate enable clear");
    cancel_change(0);
    repeat (10) @(negedge clk);
    set_enable(0, 1);
    repeat (100) @(negedge clk);

    // Entry 0 ends 100 ns before 2^48, so the runs carry into bits 16, 32 and 48
    entry_end = 64'h0000_FFFF_FFFF_FF9C;
    place_edge_list(0, entry_end);
    close_open = entry_end + 40064;
    close_saturated = entry_end + 65535;
    probe = '0;
    probe.entry_end[48] = 1'b1;
    edge_cuts(0, '{64'h0000_FFFF_FFFF_FFFF, 64'h0001_0000_0000_0000, close_saturated,
                   close_saturated - 1, close_open + 64'h1_0000, entry_end}, probe_bit(probe),
              "carry into bit 48");

    // A change time at a 64 Ki ns edge past 2^48 swaps, and the new list runs across the edges
    change = 64'h0001_0000_0001_0000;
    cut_window(0, change, '0, -1, "swap at an edge");
    wait_swap(0);
    repeat (5000) @(negedge clk);

    // A step back to entry 0 ending 100 ns before 2^32, so the runs carry into bits 16 and 32
    entry_end = 64'h0000_0000_FFFF_FF9C;
    place_edge_list(0, entry_end);
    close_open = entry_end + 40064;
    close_saturated = entry_end + 65535;
    probe = '0;
    probe.pending = 1'b1;
    edge_cuts(0, '{64'h0000_0000_FFFF_FFFF, 64'h0000_0001_0000_0000, close_saturated - 64'h1_0000,
                   close_saturated + 64'h1_0000, close_saturated}, probe_bit(probe),
              "carry into bit 32");

    // In entry 3 of the same cycle, a change time more than a cycle and the extension ahead cuts
    // the saturated class 7 and the next hold time at the change time less the extension, which
    // falls on each side of them
    start = entry_end - 200000;
    while (longint'(now_ns) < start + 241000) @(negedge clk);
    close_saturated = start + 400000 + 65535;
    probe = '0;
    probe.before_last = 1'b1;
    begin
      longint early_cuts[5] = '{close_saturated - 1, close_saturated, close_saturated + 1,
                                close_saturated & ~longint'(16'hFFFF),
                                (close_saturated & ~longint'(16'hFFFF)) - 1};
      foreach (early_cuts[n]) begin
        cut_window(0, early_cuts[n] + 100000, 9'h180, n == 0 ? probe_bit(probe) : -1,
                   $sformatf("early cut %0d", n));
        cancel_change(0);
        repeat (100) @(negedge clk);
      end
    end

    // An extended last old cycle whose entry 2 runs to 2^33, past the cycle end 180 us earlier,
    // and a change time 64 Ki ns past 2^33. Close times later than the cycle end are cut to it
    // until then and at the change time from then on, both checked by the output checker.
    list = hold_list(4, 360000, 400000, '{0, 0, 0, 0}, '{8'h8F, 8'h9B, 8'h99, 8'h00});
    list.interval[1] = 20000;
    list.interval[2] = 200000;
    list.interval[3] = 64;
    list.extension = 300000;
    start = 64'h2_0000_0000 - 580000;
    write_list(0, list);
    time_step_to(start - 840000);
    config_change(0, start - 800000, 1);
    wait_swap(0);
    write_list(0, hold_list(2, 1000, 2000, '{0, 0}, '{8'h0F, 8'h03}));
    while (longint'(now_ns) < start - 380000) @(negedge clk);
    probe = '0;
    probe.extension[16] = 1'b1;
    cut_window(0, 64'h2_0001_0000, '0, probe_bit(probe), "extended cycle");
    wait_swap(0);
    repeat (5000) @(negedge clk);
  endtask

  // Late arming of an extended last old cycle

  // The list {0x8A for 300 ns, 0x7C for 262 + extra ns, 0x33 for 400 ns} runs in a 562 ns cycle,
  // which cuts entry 1 extra ns before its end. For k from -1 to 10 we arm the same list again
  // with its base at a coming cycle end S, so that the change time is S + 8,430 ns, and time the
  // write so that PENDING is first set k cycles before the first cycle at or past S + extra. A
  // PENDING set no later than the cycle after the first one at or past S extends the cycle that
  // ends at S, and then entry 2 must show exactly max(0, 8 - k) cycles later than GATE_LATENCY
  // gives. A later PENDING extends the next cycle instead, whose cut entry ends far more than 8
  // cycles after it, so entry 0 starts at S on time and entry 2 follows a cycle later on time.
  // With at_cycle_end set, S is picked so that the first cycle at or past S is also at or past
  // S + extra, which lets every k down to -1 extend the cycle. The output checker follows every
  // other boundary.
  //
  // With short entries, entry 2 and the ones after it up to that number last 64 ns each, and
  // 0x21 for 400 ns follows them. Above the reset increment these can show late as well, each
  // less late than the one before, and every boundary after the first one on time is on time.
  localparam int CutFetchDelay = 17;

  task automatic late_arm_sweep(input int port, input longint extra, input bit at_cycle_end,
                                input int short_entries = 0);
    logic [7:0] after_cut[4] = '{8'h33, 8'h55, 8'h66, 8'h21};
    list_t list;
    int latency = 0;
    int last = 2 + short_entries;
    int latest_after = 0;
    list = hold_list(last + 1, 300, 562, '{0, 0, 0, 0, 0, 0}, '{8'h8A, 8'h7C, 0, 0, 0, 0});
    list.interval[1] = 262 + extra;
    for (int i = 2; i <= last; i++) begin
      list.gates[i] = i == last && short_entries > 0 ? 8'h21 : after_cut[i-2];
      list.interval[i] = i == last ? 400 : 64;
    end
    list.extension = 9000;
    write_list(port, list);
    config_change(port, longint'(now_ns) + 20000, 1);
    wait_swap(port);
    repeat (100) @(negedge clk);

    pending_latency(port, base_in_cycle(port, 0, 2000), latency);

    for (int k = -1; k <= 10; k++) begin
      longint cycle_end;
      longint cut_end;
      longint after_start;
      longint change;
      int call;
      int first_at_end;
      int first_at_cut;
      int first_at_next;
      int first_at_last;
      int pending_at;
      int boundary_at;
      int expected;
      int window;
      int entry;
      int due[GclDepth];
      int due_next[GclDepth];
      int late[GclDepth];
      bit extended;
      logic [7:0] shown[$];

      shown.delete();
      cycle_end = base_in_cycle(port, 0, 1000);
      while (at_cycle_end && time_ahead(cycles_until(cycle_end)) < cycle_end + extra)
        cycle_end += list.cycle;
      cut_end = cycle_end + extra;
      while (time_ahead(latency + k) < cut_end) @(negedge clk);
      call = cycle_count;
      first_at_end = call + cycles_until(cycle_end);
      first_at_cut = call + cycles_until(cut_end);
      first_at_next = call + cycles_until(cut_end + list.cycle);
      first_at_last = call + cycles_until(cut_end + list.cycle + 64 * short_entries);
      window = first_at_last - call + GateLatency + CutFetchDelay + 20;
      for (int i = 2; i <= last; i++) begin
        due[i] = cycles_until(cut_end + 64 * (i - 2)) + GateLatency;
        due_next[i] = cycles_until(cut_end + list.cycle + 64 * (i - 2)) + GateLatency;
      end
      pending_at = -1;
      extended = 0;
      expected = 0;
      boundary_at = first_at_next;

      fork
        begin
          config_change(port, cycle_end, 1);
          wait (pending_at >= 0);
          change = longint'(change_time[port]);
          extended = pending_at <= first_at_end + 1;
          model[port].armed_at = extended ? cycle_end - 1 : cycle_end;
          if (extended) begin
            boundary_at = first_at_cut;
            expected = 8 - (first_at_cut - pending_at);
            if (expected < 0) expected = 0;
          end
          if (!extended && first_at_next - pending_at < 8)
            fail($sformatf("k %0d: next cycle's cut entry ends too soon after PENDING", k));

          // The output checker stands aside while the entries after the cut are late. Their
          // boundaries are checked below.
          if (cycle_count > boundary_at + GateLatency)
            fail($sformatf("k %0d: too late to stand the checker aside", k));
          while (cycle_count < boundary_at + GateLatency) begin
            @(posedge clk);
            #1;
          end
          if (expected > 0) begin
            after_start = (extended ? cut_end : cut_end + list.cycle) + 64 * short_entries;
            quiet[port] = expected + 1;
            if (short_entries > 0) quiet[port] += cycles_until(after_start) + GateLatency;
          end
        end
        for (int n = 0; n < window; n++) begin
          if (pending_at < 0 && status_pending[port]) pending_at = cycle_count;
          shown.push_back(gate_state[port]);
          @(negedge clk);
        end
      join

      if (first_at_cut - pending_at != k) begin
        fail($sformatf("extra %0d ns: PENDING set %0d cycles before the cut entry ends, not %0d",
                       extra, first_at_cut - pending_at, k));
      end
      if (at_cycle_end && first_at_cut != first_at_end)
        fail($sformatf("k %0d: cycle end and cut entry end in different cycles", k));
      if (change - cycle_end < 8200 || change - cycle_end > 8700)
        fail($sformatf("k %0d: change time %0d ns after the cycle end", k, change - cycle_end));

      // Entry 1 up to the expected cycle, then each entry after the cut in order, none early
      for (int i = 2; i <= last; i++) begin
        due[i] = extended ? due[i] : due_next[i];
        late[i] = -1;
      end
      entry = 1;
      for (int n = due[2] - 1; n < shown.size() && entry < last; n++) begin
        if (shown[n] === list.gates[entry]) continue;
        if (shown[n] === list.gates[entry+1] && n >= due[entry+1]) begin
          entry++;
          late[entry] = n - due[entry];
        end else begin
          fail($sformatf("extra %0d ns, k %0d: gates %h %0d cycles after entry %0d was due", extra,
                         k, shown[n], n - due[entry+1], entry + 1));
          break;
        end
      end
      if (late[2] != expected) begin
        fail($sformatf("extra %0d ns, k %0d: entry 2 %0d cycles late, expected %0d", extra, k,
                       late[2], expected));
      end
      if (late[2] > CutFetchDelay)
        fail($sformatf("k %0d: entry 2 %0d cycles late, past CUT_FETCH_DELAY", k, late[2]));
      for (int i = 3; i <= last; i++) begin
        if (late[i] < 0) fail($sformatf("k %0d: entry %0d never shown", k, i));
        else if (late[i-1] > 0 ? late[i] >= late[i-1] : late[i] != 0) begin
          fail($sformatf("extra %0d ns, k %0d: entry %0d %0d cycles late after entry %0d %0d",
                         extra, k, i, late[i], i - 1, late[i-1]));
        end
        if (late[i] > latest_after) latest_after = late[i];
      end
      if (!extended && (shown[first_at_end-call+GateLatency-1] !== 8'h7C ||
                        shown[first_at_end-call+GateLatency] !== 8'h8A))
        fail($sformatf("k %0d: entry 0 not on time at the cycle end", k));
      $write("extra %0d ns, k %0d: cycle ending at S %s, entries late", extra, k,
             extended ? "extended" : "not extended");
      for (int i = 2; i <= last; i++) $write(" %0d", late[i]);
      $display(", entry 2 expected %0d", expected);

      wait_swap(port);
      repeat (200) @(negedge clk);
    end
    if (short_entries > 0)
      $display("extra %0d ns: latest entry after entry 2 %0d cycles late", extra, latest_after);
  endtask

  // Fetches taken away while they wait for the store's grant

  // Every port runs entries of 70 ns on one grid, and port 0 is 2 ns (about a cycle) behind the
  // others, so its fetch comes while the round robin still serves the other ports' fetches of the
  // same boundary. In the cycles that the fetch waits, a cancel past the end of an extended
  // cycle, a time step or a swap takes it away. The output checker follows the gates, hold and
  // close times, and register reads of port 1 meanwhile check the grant against GCL_GRANT_MAX.
  localparam int GclGrantMax = 83;

  bit probing = 0;
  bit resyncing = 0;
  int longest_probe = 0;

  task automatic grant_probes();
    gcl_rsp_t answer;
    while (probing) begin
      register_access(0, 1, 0, 0, 0, answer);
      if (grant_wait > longest_probe) longest_probe = grant_wait;
      if (grant_wait > (resyncing ? ResyncCycles + GclGrantMax : GclGrantMax))
        fail($sformatf("admin read of port 1 waited %0d cycles for its grant", grant_wait));
      repeat (3) @(negedge clk);
    end
  endtask

  function automatic bit fetch_waits();
    return fetch_req[0] && !fetch_grant[0];
  endfunction

  function automatic list_t grid_list(input int length, input longint cycle,
                                      input logic [7:0] first);
    list_t list;
    list = hold_list(length, 70, cycle, '{0, 0, 0, 0, 0, 0}, '{0, 0, 0, 0, 0, 0});
    for (int i = 0; i < length; i++) list.gates[i] = first << i | first >> (8 - i);
    return list;
  endfunction

  // A cancel in the given wait cycle of a fetch after the end of an extended cycle. The list
  // {70, 140, 70, 70, 70, 70 ns} runs in 140 ns cycles, so the extended cycle cuts nothing at its
  // end S + 140 ns and its entries 2 to 5 start on the grid at S + 210 ns and after.
  task automatic cancel_while_fetching(input int wait_cycle, inout int hits);
    longint change;
    longint cycle_start;
    int waits = 0;
    int resync_cycles = 0;
    bit hit = 0;
    change = base_in_cycle(0, 1130, 9000);
    cycle_start = change - 1130;
    config_change(0, change, 1);
    while (longint'(now_ns) < cycle_start + 200) @(negedge clk);
    while (longint'(now_ns) < change - 300) begin
      if (fetch_waits() && waits++ == wait_cycle) begin
        hit = 1;
        break;
      end
      @(negedge clk);
    end
    hits += hit;
    resyncing = 1;
    cancel_change(0);
    quiet[0] = 2 * GateLatency;
    repeat (GateLatency) @(negedge clk);
    if (gate_state[0] !== 8'h00)
      fail($sformatf("cancel past an extended cycle end: gates %h, not closed", gate_state[0]));
    for (int n = 0; n < 2 * ResyncCycles && (n < 10 || status_resync[0]); n++) begin
      if (status_resync[0]) resync_cycles++;
      @(negedge clk);
    end
    if (resync_cycles == 0 || resync_cycles > ResyncCycles)
      fail($sformatf("cancel past an extended cycle end: RESYNC for %0d cycles", resync_cycles));
    $display("cancel in wait cycle %0d of a fetch: %s, RESYNC for %0d cycles", wait_cycle,
             hit ? "met the wait" : "no wait met", resync_cycles);
    repeat (500) @(negedge clk);
    resyncing = 0;
  endtask

  task automatic step_while_fetching(input int wait_cycle, input longint target, inout int hits);
    int waits = 0;
    bit hit = 0;
    for (int n = 0; n < 2000; n++) begin
      @(negedge clk);
      if (fetch_waits() && waits++ == wait_cycle) break;
    end
    resyncing = 1;
    fork
      time_step_to(target);
      begin
        @(negedge clk);
        hit = time_step && fetch_waits();
      end
    join
    hits += hit;
    $display("time step in wait cycle %0d of a fetch: %s", wait_cycle,
             hit ? "met the wait" : "no wait met");
    repeat (500) @(negedge clk);
    resyncing = 0;
  endtask

  // A swap whose change time cuts the entry that has just fetched, offset ns after its start.
  // The next change puts port 0 back on its grid.
  task automatic swap_while_fetching(input longint offset, inout int hits);
    longint change;
    bit hit;
    write_list(0, grid_list(4, 280, 8'h11));
    change = base_in_cycle(0, offset, 9000);
    config_change(0, change, 1);
    while (longint'(now_ns) < change) @(negedge clk);
    hit = fetch_waits();
    hits += hit;
    wait_swap(0);
    if (oper_start[0] !== 64'(change)) fail($sformatf("swap at %0d ns missed", change));
    $display("swap %0d ns into an entry: %s", offset, hit ? "met the wait" : "no wait met");
    repeat (200) @(negedge clk);
    write_list(0, grid_list(4, 280, 8'h81));
    config_change(0, base_in_cycle(0, 280 - offset, 9000), 1);
    wait_swap(0);
    repeat (200) @(negedge clk);
  endtask

  task automatic withdrawn_fetches();
    list_t list;
    longint base;
    int cancel_hits = 0;
    int step_hits = 0;
    int swap_hits = 0;

    // Lists on one grid, port 0 behind by 2 ns
    base = longint'(now_ns) + 20000;
    base -= base % 280;
    list = grid_list(6, 140, 8'h01);
    list.interval[1] = 140;
    list.extension = 1000;
    write_list(0, list);
    config_change(0, base + 2, 1);
    for (int p = 1; p < NumPorts; p++) begin
      write_list(p, grid_list(4, 280, 8'h03));
      config_change(p, base, 1);
    end
    for (int p = 0; p < NumPorts; p++) wait_swap(p);
    repeat (200) @(negedge clk);
    write_list(0, grid_list(4, 280, 8'h81));

    probing = 1;
    fork
      grant_probes();
    join_none
    for (int n = 0; n < 4; n++) cancel_while_fetching(n, cancel_hits);
    for (int n = 0; n < 4; n++)
      step_while_fetching(n, longint'(now_ns) + 30000 + 37 * n, step_hits);
    write_list(0, grid_list(4, 280, 8'h81));
    config_change(0, base_in_cycle(0, 0, 9000), 1);
    wait_swap(0);
    repeat (200) @(negedge clk);
    for (int offset = 6; offset <= 16; offset += 2) swap_while_fetching(offset, swap_hits);
    probing = 0;
    register_lock.get();
    register_lock.put();

    $display("fetches taken away while waiting: %0d by a cancel, %0d by a step, %0d by a swap",
             cancel_hits, step_hits, swap_hits);
    $display("longest admin read wait for the grant: %0d cycles", longest_probe);
    if (cancel_hits == 0 || step_hits == 0 || swap_hits == 0)
      fail("a case never met a fetch that waits for the grant");
  endtask

  initial begin
    list_t list;
    bit upsets_only;
    int engine_upsets;
    int base_mismatches;
    int base_corrections;
    int resync_count;
    longint base;
    logic [63:0] access_ns;
    logic [31:0] access_frac;

    reset_inputs();
    repeat (4) @(posedge clk);
    #1 rst_n = 1;

    upsets_only = $test$plusargs("upsets_only");
    checking = 1;
    if (SCENARIO == 1) begin
      accepted_step();
    end else if (SCENARIO == 2) begin
      first_cycle_step();
    end else if (SCENARIO == 3) begin
      hold_edges();
      reset_in_precompute();
    end else if (SCENARIO == 4) begin
      enable_alignment();
      enable_meets_hold();
    end else if (SCENARIO == 5) begin
      change_after_cancel(3);
      close_before_extended(1);
      extended_exact_end(0);
      cancel_in_extension(2);
      for (int offset = -1; offset <= 1; offset++) cancel_at_extended_end(5, offset);
      cancel_in_cut_entry(6);
      armed_after_cycle_start(4);
      settle_count_upset();
    end else if (SCENARIO == 6) begin
      part_edges();
    end else if (SCENARIO == 7) begin
      late_arm_sweep(0, 10, 0);
      late_arm_sweep(0, 1, 1);
    end else if (SCENARIO == 8) begin
      // 3.2 ns, the largest increment that CUT_FETCH_DELAY covers, and 2.5 ns
      increment = 64'h3_3333_3333;
      late_arm_sweep(0, 10, 0, 3);
      late_arm_sweep(0, 1, 1, 3);
      increment = 64'h2_8000_0000;
      late_arm_sweep(0, 10, 0, 3);
    end else if (SCENARIO == 9) begin
      withdrawn_fetches();
    end else if (upsets_only) begin
      // The gate-level run takes the engine upsets alone, on short lists that every port arms
      // at once from a past base
      for (int p = 0; p < NumPorts; p++) write_list(p, random_list(4, 200, 400));
      for (int p = 0; p < NumPorts; p++) begin
        automatic int port = p;
        fork
          config_change(port, longint'(now_ns) - 1000, 1);
        join_none
      end
      wait fork;
      for (int p = 0; p < NumPorts; p++) wait_swap(p);
      repeat (200) @(negedge clk);
    end else begin
      // Gates all open with close times all ones before any list, and a config change in the
      // first cycle after reset waits for the store's init sequence. Class 2 is open in entry 0
      // only.
      list.length = 8;
      list.op = '{default: 0};
      for (int i = 0; i < 7; i++) begin
        list.gates[i] = 8'h01;
        list.interval[i] = 5000;
      end
      list.gates[0] = 8'h05;
      list.gates[7] = 8'h00;
      list.interval[7] = 65000;
      list.cycle = 100000;
      list.extension = 0;
      write_list(0, list);
      config_change(0, 20000, 1);
      if (gate_state[0] !== 8'hFF) fail("gates not open before the list");

      // While the first change is pending the gates are open, but a copy sent just before the
      // change time still ends before the new list closes its gate
      while (longint'(now_ns) < model[0].change_time - 200) @(negedge clk);
      if (gate_state[0] !== 8'hFF) fail("gates not open before the change time");
      check_fit_before_change(0, longint'(now_ns));

      // Finding 1: the class 0 close time in entry 0 covers all seven short entries
      wait_swap(0);
      repeat (20) @(negedge clk);
      if (close_ns[0][0] !== 64'(model[0].oper_start + 35000)) begin
        fail($sformatf(
             "class 0 close %0d, expected %0d", close_ns[0][0], model[0].oper_start + 35000));
      end
      $display("class 0 open over seven entries closes at %0d ns", close_ns[0][0]);

      // Random lists on every other port, bases in the future
      for (int p = 1; p < NumPorts; p++) begin
        list = random_list($urandom_range(1, 12), p == 7 ? 64 : 200, 3000);
        write_list(p, list);
        config_change(p, longint'(now_ns) + $urandom_range(9000, 30000), 1);
      end
      for (int p = 1; p < NumPorts; p++) wait_swap(p);
      repeat (60000) @(negedge clk);
      $display("lists running: %0d boundaries checked", boundaries_checked);

      // Finding 14: every port armed in the same cycle with a base time in the past
      for (int p = 0; p < NumPorts; p++) begin
        list = random_list($urandom_range(2, 8), 300, 4000);
        write_list(p, list);
      end
      for (int p = 0; p < NumPorts; p++) begin
        automatic int port = p;
        fork
          config_change(port, longint'(now_ns) - $urandom_range(1, 500000), 1);
        join_none
      end
      wait fork;
      for (int p = 0; p < NumPorts; p++) wait_swap(p);
      repeat (20000) @(negedge clk);

      // A past base armed just below a 65,536 ns boundary, so the margin carries out of the low word
      write_list(1, random_list(3, 300, 4000));
      while (now_ns[15:0] < 16'd57600 || now_ns[15:0] > 16'd60000) @(negedge clk);
      config_change(1, longint'(now_ns) - 100000, 1);
      wait_swap(1);
      repeat (5000) @(negedge clk);

      // Every port swaps in the same cycle, and a 64-entry change follows at once: it waits for
      // its own copy-back and one other at most
      for (int p = 0; p < NumPorts; p++) begin
        list = random_list(p == 7 ? 64 : 4, 300, 1000);
        list.cycle = 50000;
        write_list(p, list);
      end
      base = longint'(now_ns) - 1000;
      for (int p = 0; p < NumPorts; p++) begin
        automatic int port = p;
        fork
          config_change(port, base, 1);
        join_none
      end
      wait fork;
      while (!evt_swapped[7]) @(negedge clk);
      longest_accept = 0;
      config_change(7, longint'(now_ns) + 20000, 1);
      $display("64-entry change behind eight copy-backs: %0d cycles", longest_accept);
      wait_swap(7);
      for (int p = 0; p < NumPorts; p++) wait_swap(p);
      repeat (5000) @(negedge clk);

      // Finding 12: re-arm with a new base only, and the admin list reads back as written
      for (int p = 0; p < NumPorts; p++) check_admin(p);
      config_change(3, longint'(now_ns) + 12345, 1);
      wait_swap(3);
      check_admin(3);
      repeat (5000) @(negedge clk);

      // Admin writes and a second change refused while a change is pending, then a cancel
      list = random_list(4, 500, 2000);
      admin[2] = list;
      config_change(2, longint'(now_ns) + 400000, 1);
      write_list(2, random_list(4, 500, 2000), 1);
      config_change(2, longint'(now_ns) + 400000, 0, 1);
      repeat (100) @(negedge clk);
      cancel_change(2);
      repeat (10) @(negedge clk);
      if (status_pending[2]) fail("cancel left the change pending");
      repeat (3000) @(negedge clk);
      write_list(2, random_list(6, 400, 2000));
      config_change(2, longint'(now_ns) + 20000, 1);
      wait_swap(2);

      // Refused changes: zero length, short cycle, short interval
      admin[4].length = 0;
      config_change(4, 0, 0);
      admin[4] = random_list(3, 500, 1000);
      admin[4].cycle = 63;
      config_change(4, 0, 0);
      list = random_list(3, 500, 1000);
      list.interval[1] = 63;
      write_list(4, list);
      config_change(4, 0, 0);
      repeat (2000) @(negedge clk);

      // Last old cycle extended to the change time, and cut short by it
      list = random_list(3, 2000, 3000);
      list.cycle = 8000;
      list.extension = 4000;
      write_list(5, list);
      config_change(5, longint'(now_ns) + 20000, 1);
      wait_swap(5);
      base = model[5].oper_start + 40 * 8000 + 3000;
      write_list(5, random_list(3, 2000, 3000));
      config_change(5, base, 1);
      wait_swap(5);
      base = model[5].oper_start + 40 * admin[5].cycle - 1500;
      write_list(5, random_list(3, 2000, 3000));
      config_change(5, base, 1);
      wait_swap(5);
      repeat (5000) @(negedge clk);
      extended_cut_entry(5);
      extended_cycles(5, 8);
      $display("extended cycles: %0d checks past the cycle end", stretched_evaluations);

      // Time steps forward and backward, every port finds its place within the bound
      time_step_to(longint'(now_ns) + 123456789);
      repeat (20000) @(negedge clk);
      time_step_to(longint'(now_ns) - 987654);
      repeat (20000) @(negedge clk);

      // A time step past a pending change's time swaps first
      write_list(6, random_list(3, 500, 2000));
      config_change(6, longint'(now_ns) + 50000, 1);
      time_step_to(longint'(now_ns) + 100000);
      if (status_pending[6]) fail("time step past the change time left it pending");
      repeat (10000) @(negedge clk);

      // A change armed while the engines find their place after a step shares the divider
      write_list(3, random_list(5, 400, 2500));
      fork
        time_step_to(longint'(now_ns) + 777777);
        begin
          repeat (3) @(negedge clk);
          config_change(3, longint'(now_ns) + 30000, 1);
        end
      join
      wait_swap(3);
      repeat (5000) @(negedge clk);

      // A step back while a change is pending keeps its change time
      write_list(4, random_list(4, 400, 2500));
      config_change(4, longint'(now_ns) + 300000, 1);
      time_step_to(longint'(now_ns) - 100000);
      if (change_time[4] !== 64'(model[4].change_time)) fail("step moved the change time");
      wait_swap(4);
      repeat (5000) @(negedge clk);

      // Cancel in the first cycle at the change time and in the cycle after it: the swap wins.
      // One cycle earlier the cancel wins.
      cancel_near_swap(2, 0);
      cancel_near_swap(2, 1);
      cancel_near_swap(2, -1);

      // A time step back to before every list's start
      time_step_to(5000);
      repeat (20000) @(negedge clk);

      // Gate enable off and on
      set_enable(1, 0);
      repeat (3000) @(negedge clk);
      set_enable(1, 1);
      repeat (3000) @(negedge clk);

      hold_lists();

      // A past base with a cycle start at the whole ns of the access cycle's time plus the
      // margin, where that time has a fraction. The fraction is dropped, so the change takes
      // that cycle start and not the next one.
      wait_swap(5);
      list = even_list(2, 500, 1000);
      list.gates[0] = 8'h3C;
      list.gates[1] = 8'hC3;
      write_list(5, list);
      do begin
        @(negedge clk);
        {access_ns, access_frac} = {now_ns, now_frac} + {32'd0, increment};
      end while (access_frac == '0);
      config_change(5, longint'(access_ns) + ChangeMarginNs - 5000, 1);
      if (change_time[5] !== access_ns + 64'(ChangeMarginNs)) begin
        fail($sformatf(
             "port 5 change time %0d for an access at %0d.%08x ns",
             change_time[5],
             access_ns,
             access_frac
             ));
      end
      wait_swap(5);
      if (oper_start[5] !== access_ns + 64'(ChangeMarginNs))
        fail($sformatf("port 5 OPER_START %0d after a change at a whole ns", oper_start[5]));
      repeat (3000) @(negedge clk);
    end

    if (SCENARIO == 0) begin
      // Upsets in every copy of every engine are outvoted, one mismatch cycle each
      base_mismatches = mismatch_cycles;
      engine_upsets   = upsets_only ? 48 : 240;
`ifdef MTS_NETLIST
      // A sweep flips every state bit that the netlist wrapper lists, once each
      if ($test$plusargs("upset_sweep")) engine_upsets = gen_port[0].u_ctrl.UpsetSites;
`endif
      for (int n = 0; n < engine_upsets; n++) begin
        automatic int port = n % NumPorts;
        automatic int copy = (n / NumPorts) % 3;
        automatic int bit_index = $urandom_range(0, GateStateW - 1);
`ifdef MTS_NETLIST
        if ($test$plusargs("upset_sweep")) begin
          copy = gen_port[0].u_ctrl.site_copy(n);
          bit_index = gen_port[0].u_ctrl.site_bit(n);
        end
`endif
        case (port)
          0: gen_port[0].upset(copy, bit_index);
          1: gen_port[1].upset(copy, bit_index);
          2: gen_port[2].upset(copy, bit_index);
          3: gen_port[3].upset(copy, bit_index);
          4: gen_port[4].upset(copy, bit_index);
          5: gen_port[5].upset(copy, bit_index);
          6: gen_port[6].upset(copy, bit_index);
          default: gen_port[7].upset(copy, bit_index);
        endcase
        repeat ($urandom_range(1, upsets_only ? 40 : 200)) @(negedge clk);
      end
      for (int n = 0; n < 24; n++) begin
        inj_valid[n%NumPorts] = 1;
        inj_copy = 2'((n / NumPorts) % 3);
        inj_bit = 3'($urandom);
        @(negedge clk);
        inj_valid[n%NumPorts] = 0;
        repeat (upsets_only ? 10 : 50) @(negedge clk);
      end
      @(posedge clk);
      if (mismatch_cycles - base_mismatches != engine_upsets + 24) begin
        fail($sformatf(
             "%0d mismatch cycles for %0d upsets",
             mismatch_cycles - base_mismatches,
             engine_upsets + 24
             ));
      end

      if (!upsets_only) begin
        // Upsets in every copy of the oper lists in use are outvoted and corrected
        base_corrections = store_corrections;
        for (int n = 0; n < 48; n++) begin
          automatic int port = n % NumPorts;
          automatic int copy = n % 3;
          automatic
          int
          address = port * GclBanks * GclDepth + int'(oper_bank[port]) * GclDepth + n / NumPorts;
          automatic int bit_index = $urandom_range(0, GclWordW - 1);
          case (copy)
            0: u_store.gen_copy[0].u_ram.flip_bit(address, bit_index);
            1: u_store.gen_copy[1].u_ram.flip_bit(address, bit_index);
            default: u_store.gen_copy[2].u_ram.flip_bit(address, bit_index);
          endcase
          repeat (100) @(negedge clk);
        end
        repeat (ScrubPassMax) @(negedge clk);
        if (store_corrections - base_corrections != 48) begin
          fail($sformatf("%0d list corrections for 48 upsets", store_corrections - base_corrections
               ));
        end
        repeat (20000) @(negedge clk);

        // Reset in mid-traffic, then a config change in the first cycle after it
        checking = 0;
        @(posedge clk);
        #2 rst_n = 0;
        reset_inputs();
        register_lock = new(1);
        repeat (3) @(posedge clk);
        #1 rst_n = 1;
        checking = 1;
        for (int p = 0; p < NumPorts; p++) quiet[p] = 0;
        list = random_list(4, 300, 2000);
        admin[1] = list;
        config_change(1, 5000, 0);
        write_list(1, list);
        config_change(1, 0, 1);
        wait_swap(1);
        repeat (10000) @(negedge clk);

        // First change pending, and a step past its change time in its first pending cycle
        write_list(2, random_list(4, 400, 2000));
        resync_count = resync_seen[2];
        base = longint'(now_ns) + 3000;
        fork
          config_change(2, base, 1, 0, 1);
          begin
            @(negedge clk iff change_ready[2]);
            quiet[2] = 16;
            jump_time(base + 30000);
          end
        join
        repeat (20) @(negedge clk);
        while (status_resync[1] || status_resync[2]) @(negedge clk);
        repeat (20) @(negedge clk);
        check_late_swap(2, resync_count);
        repeat (10000) @(negedge clk);

        // Steps while a first change is accepted, the first past its change time and the second
        // back but still past it
        write_list(3, random_list(6, 400, 2000));
        resync_count = resync_seen[3];
        base = longint'(now_ns) + 3000;
        fork
          config_change(3, base, 1, 0, 1);
          begin
            repeat (3) @(negedge clk);
            jump_time(longint'(now_ns) + 20000);
            repeat (5) @(negedge clk);
            jump_time(longint'(now_ns) - 1800);
          end
        join
        quiet[3] = 16;
        repeat (20) @(negedge clk);
        while (status_resync[1] || status_resync[3]) @(negedge clk);
        repeat (20) @(negedge clk);
        check_late_swap(3, resync_count);
        repeat (10000) @(negedge clk);
      end

    end

    $display("boundaries checked %0d, mismatch cycles %0d, list corrections %0d in %0d cycles",
             boundaries_checked, mismatch_cycles, store_corrections, cycle_count);
    $display("longest config change: %0d cycles", longest_accept);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

endmodule
