// Unit testbench of the GCL store: register accesses, precompute, copy-back, voting, scrubbing and upsets
module tb_gcl_store
  import mts_pkg::*;
  import mts_gcl_pkg::*;
#(
    // Upset of a single flop of the store instead of the usual run: 1 the init sequence flag, 2
    // the register access flag
    parameter int SINGLE_FLOP = 0
);

  localparam int NumPorts = BusNumPorts;
  localparam int Depth = NumPorts * GclBanks * GclDepth;
  localparam int Watchdog = 2000000;
  localparam int ScrubPassMax = 4096;

  logic clk = 0;
  logic rst_n = 0;

  always #5 clk = ~clk;

  // DUT signals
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
  logic inj_valid;
  logic [1:0] inj_copy;
  logic [6:0] inj_bit;
  logic inj_done;
  logic evt_tmr_correct;

  mts_gcl_store #(
      .NUM_PORTS(NumPorts)
  ) dut (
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
      .inj_valid       (inj_valid),
      .inj_copy        (inj_copy),
      .inj_bit         (inj_bit),
      .inj_done        (inj_done),
      .evt_tmr_correct (evt_tmr_correct)
  );

  int errors = 0;
  int corrections = 0;
  int cycle_count = 0;

  task automatic fail(input string message);
    $error("%s", message);
    errors++;
  endtask

  always @(posedge clk) begin
    cycle_count <= cycle_count + 1;
    if (cycle_count > Watchdog) $fatal(1, "watchdog: test hung");
    if (rst_n && evt_tmr_correct) corrections <= corrections + 1;
  end

  // Admin list as software wrote it, per port and entry
  logic [NumTc-1:0] admin_gates[NumPorts][GclDepth];
  logic [1:0] admin_op[NumPorts][GclDepth];
  logic [31:0] admin_interval[NumPorts][GclDepth];

  // Register access, one at a time
  semaphore register_lock = new(1);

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
    do @(negedge clk); while (!cmd_ready);
    @(posedge clk);
    #1 cmd_valid = 0;
    while (!rsp_valid) @(negedge clk);
    answer = rsp;
    @(posedge clk);
    #1 register_lock.put();
  endtask

  // Every write carries an operation, random unless given, so each check covers its storage
  task automatic admin_write(input int port, input int index, input logic [7:0] gates,
                             input logic [31:0] interval, input logic expect_refused = 0,
                             input int op = -1);
    gcl_rsp_t answer;
    logic [1:0] op_bits;
    op_bits = op < 0 ? 2'($urandom) : 2'(op);
    register_access(1, port, index, gates, interval, answer, op_bits);
    if (answer.refused != expect_refused)
      fail($sformatf("port %0d entry %0d write refused %0b", port, index, answer.refused));
    if (!answer.refused) begin
      admin_op[port][index] = op_bits;
      admin_gates[port][index] = gates;
      admin_interval[port][index] = interval;
    end
  endtask

  task automatic admin_check(input int port, input int index);
    gcl_rsp_t answer;
    register_access(0, port, index, 0, 0, answer);
    if (answer.refused || answer.gates !== admin_gates[port][index] ||
        answer.op !== admin_op[port][index] || answer.interval !== admin_interval[port][index]) begin
      fail($sformatf(
           "port %0d entry %0d read %0d/%h/%0d, expected %0d/%h/%0d",
           port,
           index,
           answer.op,
           answer.gates,
           answer.interval,
           admin_op[port][index],
           admin_gates[port][index],
           admin_interval[port][index]
           ));
    end
  endtask

  // Engine fetch of one entry
  task automatic fetch(input int port, input logic bank, input int index,
                       output gate_entry_t entry);
    fetch_req[port]   = 1;
    fetch_bank[port]  = bank;
    fetch_index[port] = GclIdxW'(index);
    do @(negedge clk); while (!fetch_grant[port]);
    @(posedge clk);
    #1 fetch_req[port] = 0;
    while (!fetch_valid[port]) @(negedge clk);
    entry = fetch_entry;
    @(posedge clk);
    #1;
  endtask

  task automatic precompute(input int port, input int length, input logic [31:0] cycle,
                            output logic err_interval, output gate_entry_t entry0);
    pc_valid[port]  = 1;
    pc_length[port] = GclLenW'(length);
    pc_cycle[port]  = cycle;
    do @(negedge clk); while (!pc_ready[port]);
    @(posedge clk);
    #1 pc_valid[port] = 0;
    while (!pc_done[port]) @(negedge clk);
    err_interval = pc_err_interval;
    entry0 = pc_entry0;
    @(posedge clk);
    #1;
  endtask

  task automatic copy_back(input int port);
    cb_valid[port] = 1;
    do @(negedge clk); while (!cb_ready[port]);
    @(posedge clk);
    #1 cb_valid[port] = 0;
    while (!cb_done[port]) @(negedge clk);
    @(posedge clk);
    #1;
  endtask

  // Expected end offsets, open runs, holds and hold runs, by following the schedule entry after
  // entry
  typedef struct {
    logic [31:0] end_offset[GclDepth];
    logic [15:0] run[GclDepth][NumTc];
    logic hold[GclDepth];
    logic [15:0] hold_run[GclDepth];
    int last_running;
  } expected_t;

  function automatic expected_t expected_list(input int port, input int length,
                                              input logic [31:0] cycle);
    expected_t result;
    longint start[GclDepth];
    longint duration[GclDepth];
    longint time_sum = 0;
    result.last_running = 0;
    for (int i = 0; i < length; i++) begin
      longint finish;
      start[i] = time_sum;
      finish   = time_sum + admin_interval[port][i];
      // The stored end is not cut at the cycle time, saturates, and is all ones for the last entry
      result.end_offset[i] = i == length - 1 || finish > 64'hFFFF_FFFF ? '1 : 32'(finish);
      if (i == length - 1 || finish > cycle) finish = cycle;
      if (start[i] >= cycle) finish = cycle;
      duration[i] = start[i] < cycle ? finish - start[i] : 0;
      if (start[i] < cycle) result.last_running = i;
      time_sum = time_sum + admin_interval[port][i];
    end
    for (int i = 0; i <= result.last_running; i++) begin
      for (int c = 0; c < NumTc; c++) begin
        longint open_time = 0;
        int j = i == result.last_running ? 0 : i + 1;
        while (admin_gates[port][j][c] && open_time < 65535) begin
          open_time += duration[j];
          j = j == result.last_running ? 0 : j + 1;
        end
        result.run[i][c] = open_time > 65535 ? 16'hFFFF : 16'(open_time);
      end
    end

    // Hold in force: set by the latest Set-And-Hold-MAC entry, cleared by the latest
    // Set-And-Release-MAC entry, looking back through the previous cycle, clear without either.
    // An entry that the cycle cuts off runs only after every entry ahead of it.
    for (int i = 0; i <= result.last_running; i++) begin
      int j = i;
      result.hold[i] = 0;
      for (int k = 0; k <= result.last_running; k++) begin
        if (admin_op[port][j] == 2'd1 || admin_op[port][j] == 2'd2) begin
          result.hold[i] = admin_op[port][j] == 2'd1;
          break;
        end
        j = j == 0 ? result.last_running : j - 1;
      end
    end
    for (int i = result.last_running + 1; i < length; i++) begin
      result.hold[i] = result.hold[result.last_running];
      for (int j = i; j > result.last_running; j--) begin
        if (admin_op[port][j] == 2'd1 || admin_op[port][j] == 2'd2) begin
          result.hold[i] = admin_op[port][j] == 2'd1;
          break;
        end
      end
    end

    // Time from the entry's end to the start of the next Set-And-Hold-MAC entry
    for (int i = 0; i <= result.last_running; i++) begin
      longint hold_time = 0;
      int j = i == result.last_running ? 0 : i + 1;
      while (admin_op[port][j] != 2'd1 && hold_time < 65535) begin
        hold_time += duration[j];
        j = j == result.last_running ? 0 : j + 1;
      end
      result.hold_run[i] = hold_time > 65535 ? 16'hFFFF : 16'(hold_time);
    end
    return result;
  endfunction

  // Fill a port's admin list, run the precompute and check every running entry
  task automatic list_test(input int port, input int length, input logic [31:0] cycle,
                           input logic [31:0] intervals[$], input logic [7:0] gates[$],
                           input int ops[$] = {});
    logic err_interval;
    logic expect_error = 0;
    gate_entry_t entry0;
    gate_entry_t entry;
    expected_t expected;
    for (int i = 0; i < length; i++) begin
      admin_write(port, i, gates[i], intervals[i], 0, i < ops.size() ? ops[i] : -1);
      if (intervals[i] < MinIntervalNs) expect_error = 1;
    end
    precompute(port, length, cycle, err_interval, entry0);
    if (err_interval != expect_error) begin
      fail($sformatf("port %0d interval check %0b, expected %0b", port, err_interval, expect_error
           ));
    end
    if (expect_error) return;
    expected = expected_list(port, length, cycle);
    for (int i = 0; i <= expected.last_running; i++) begin
      fetch(port, !oper_bank[port], i, entry);
      if (entry.gates !== admin_gates[port][i] || entry.end_offset !== expected.end_offset[i]) begin
        fail($sformatf(
             "port %0d entry %0d gates %h end %0d, expected %h %0d",
             port,
             i,
             entry.gates,
             entry.end_offset,
             admin_gates[port][i],
             expected.end_offset[i]
             ));
      end
      for (int c = 0; c < NumTc; c++) begin
        if (entry.run[c] !== expected.run[i][c]) begin
          fail($sformatf(
               "port %0d entry %0d class %0d run %0d, expected %0d",
               port,
               i,
               c,
               entry.run[c],
               expected.run[i][c]
               ));
        end
      end
      if (entry.hold !== expected.hold[i] || entry.hold_run !== expected.hold_run[i]) begin
        fail($sformatf(
             "port %0d entry %0d hold %0b run %0d, expected %0b %0d",
             port,
             i,
             entry.hold,
             entry.hold_run,
             expected.hold[i],
             expected.hold_run[i]
             ));
      end
      if (i == 0 && entry0 !== entry) fail($sformatf("port %0d entry 0 report differs", port));
    end
    for (int i = expected.last_running + 1; i < length; i++) begin
      fetch(port, !oper_bank[port], i, entry);
      if (entry.end_offset !== expected.end_offset[i] || entry.hold !== expected.hold[i])
        fail($sformatf(
             "port %0d entry %0d after the cycle end ends at %0d with hold %0b, expected %0d %0b",
             port,
             i,
             entry.end_offset,
             entry.hold,
             expected.end_offset[i],
             expected.hold[i]
             ));
    end
  endtask

  task automatic random_list_test(input int port);
    int length = $urandom_range(1, 64);
    logic [31:0] intervals[$];
    logic [7:0] gates[$];
    longint total = 0;
    logic [31:0] cycle;
    for (int i = 0; i < length; i++) begin
      intervals.push_back($urandom_range(0, 3) == 0 ? $urandom_range(64, 100) : $urandom_range(
                          64, 40000));
      gates.push_back($urandom_range(0, 2) == 0 ? 8'hFF : 8'($urandom));
      total += intervals[i];
    end

    // Cycle shorter than the list, equal to it or longer
    case ($urandom_range(
        0, 2
    ))
      0: cycle = 32'(total > 128 ? $urandom_range(64, int'(total)) : 64);
      1: cycle = 32'(total);
      default: cycle = 32'(total + $urandom_range(1, 100000));
    endcase
    list_test(port, length, cycle, intervals, gates);
  endtask

  int flips = 0;

  task automatic flip(input int copy, input int addr, input int bit_index);
    case (copy)
      0: dut.gen_copy[0].u_ram.flip_bit(addr, bit_index);
      1: dut.gen_copy[1].u_ram.flip_bit(addr, bit_index);
      default: dut.gen_copy[2].u_ram.flip_bit(addr, bit_index);
    endcase
    flips++;
  endtask

  // Returns seen by each port, and register responses
  int fetch_returns [NumPorts];
  int responses = 0;

  always @(posedge clk) begin
    for (int p = 0; p < NumPorts; p++) begin
      if (rst_n && fetch_valid[p]) fetch_returns[p] <= fetch_returns[p] + 1;
    end
    if (rst_n && rsp_valid) responses <= responses + 1;
  end

  // Upset of one bit of one copy of the read pipeline register. We deposit it on a falling edge,
  // so exactly one rising edge samples it before the copy takes its next state. From the top, the
  // register holds the RAM request (req, we and correction flags, address, write data), the tags
  // of stages 0 (at the RAM) to 3, and the slot (disagree flag, held word, correction valid,
  // address and word).
  localparam int AddrW = $clog2(Depth);
  localparam int TagW = 1 + 2 + PortW + AddrW + 2;
  localparam int CorrectionWordBase = 0;
  localparam int CorrectionValidBit = GclWordW + AddrW;
  localparam int WordBase = CorrectionValidBit + 1;
  localparam int TagBase = WordBase + GclWordW + 1;
  localparam int RequestBase = TagBase + 4 * TagW;
  localparam int RequestW = 3 + AddrW + GclWordW;

  task automatic pipe_flip_now(input int copy, input int bit_index);
    case (copy)
      0:
      dut.u_read_pipe.gen_copy[0].u_copy.state[bit_index] =
          ~dut.u_read_pipe.gen_copy[0].u_copy.state[bit_index];
      1:
      dut.u_read_pipe.gen_copy[1].u_copy.state[bit_index] =
          ~dut.u_read_pipe.gen_copy[1].u_copy.state[bit_index];
      default:
      dut.u_read_pipe.gen_copy[2].u_copy.state[bit_index] =
          ~dut.u_read_pipe.gen_copy[2].u_copy.state[bit_index];
    endcase
  endtask

  task automatic pipe_flip(input int copy, input int bit_index);
    @(negedge clk);
    pipe_flip_now(copy, bit_index);
  endtask

  task automatic tag_flip(input int stage, input int copy, input int bit_index);
    pipe_flip(copy, TagBase + (3 - stage) * TagW + bit_index);
  endtask

  // Engine fetch with an upset in one copy of the read pipeline while the read is in the given
  // stage. The return must come on time to the right port alone, with the entry of a clean fetch.
  task automatic fetch_upset(input int port, input int index, input int stage, input int copy,
                             input int bit_index, input gate_entry_t clean);
    int returns_before[NumPorts];
    int wait_cycles;
    string upset;
    upset = $sformatf("stage %0d copy %0d bit %0d", stage, copy, bit_index);
    returns_before = fetch_returns;
    fetch_req[port] = 1;
    fetch_bank[port] = 0;
    fetch_index[port] = GclIdxW'(index);
    do @(negedge clk); while (!fetch_grant[port]);
    @(posedge clk);
    #1 fetch_req[port] = 0;
    fork
      begin
        repeat (stage) @(negedge clk);
        pipe_flip(copy, bit_index);
      end
    join_none
    wait_cycles = 0;
    while (!fetch_valid[port] && wait_cycles < 8) begin
      @(negedge clk);
      wait_cycles++;
    end
    if (!fetch_valid[port]) begin
      fail($sformatf("%s: fetch return lost", upset));
    end else begin
      if (wait_cycles != 3) fail($sformatf("%s: return after %0d cycles", upset, wait_cycles));
      if (fetch_entry !== clean) fail($sformatf("%s: wrong entry", upset));
    end
    wait fork;
    repeat (6) @(posedge clk);
    #1;
    for (int p = 0; p < NumPorts; p++) begin
      automatic int expected = p == port ? 1 : 0;
      if (fetch_returns[p] - returns_before[p] != expected)
        fail($sformatf(
             "%s: port %0d saw %0d returns", upset, p, fetch_returns[p] - returns_before[p]));
    end
  endtask

  // Writer upsets. We flip a window of bits of one copy's state on a falling edge, in a chosen
  // phase of a job, so the other two copies outvote it at the next rising edge.
  typedef enum int {
    PhaseTakePrecompute,
    PhaseLoad,
    PhaseScan,
    PhaseRunBack,
    PhaseRunWrite,
    PhaseReport,
    PhaseTakeCopy,
    PhaseCopy
  } writer_phase_e;

  localparam int WriterPhases = int'(PhaseCopy) + 1;

  task automatic writer_flip_now(input int copy, input int low, input int width);
    for (int b = low; b < low + width && b < GclWriterW; b++) begin
      case (copy)
        0: dut.gen_writer[0].u_writer.state[b] = ~dut.gen_writer[0].u_writer.state[b];
        1: dut.gen_writer[1].u_writer.state[b] = ~dut.gen_writer[1].u_writer.state[b];
        default: dut.gen_writer[2].u_writer.state[b] = ~dut.gen_writer[2].u_writer.state[b];
      endcase
    end
  endtask

  function automatic logic in_phase(input writer_phase_e phase, input int port, input int index);
    seq_state_e step;
    int at;
    step = dut.gen_writer[0].u_writer.voted.step;
    at   = int'(dut.gen_writer[0].u_writer.voted.index);
    case (phase)
      PhaseTakePrecompute: return pc_ready[port];
      PhaseLoad:
      return step == SeqLoad && int'(dut.gen_writer[0].u_writer.voted.load_received) == index;
      PhaseScan: return step inside {SeqScanStep, SeqScanHigh, SeqScanOffset} && at == index;
      PhaseRunBack: return step == SeqRunBack && at == index;
      PhaseRunWrite: return step inside {SeqRunWrite, SeqRunNext} && at == index;
      PhaseReport: return step == SeqReport;
      PhaseTakeCopy: return cb_ready[port];
      default:
      return step == SeqCopyRead && at == index ||
          step inside {SeqCopyAdvance, SeqCopyWait, SeqCopyWrite} && at == (index + 1) % GclDepth;
    endcase
  endfunction

  // Every entry of a port's bank against the list the precompute must write
  task automatic list_check(input int port, input logic bank, input int length,
                            input logic [31:0] cycle, input expected_t expected, input string what);
    gate_entry_t entry;
    for (int i = 0; i < length; i++) begin
      fetch(port, bank, i, entry);
      if (entry.gates !== admin_gates[port][i] || entry.end_offset !== expected.end_offset[i]) begin
        fail($sformatf("%s: entry %0d gates %h end %0d", what, i, entry.gates, entry.end_offset));
      end
      for (int c = 0; c < NumTc; c++) begin
        if (entry.run[c] !== (i <= expected.last_running ? expected.run[i][c] : 16'd0))
          fail($sformatf("%s: entry %0d class %0d run %0d", what, i, c, entry.run[c]));
      end
      if (entry.hold_run !== (i <= expected.last_running ? expected.hold_run[i] : 16'd0) ||
          entry.hold !== expected.hold[i])
        fail($sformatf("%s: entry %0d hold %0b run %0d", what, i, entry.hold, entry.hold_run));
    end
  endtask

  // One job with one writer upset. A precompute writes the admin bank (1), and a copy-back copies
  // it into bank 0 after a swap. Every entry is then checked, which also reads every word of all
  // three copies, so a copy written wrongly would count again.
  task automatic writer_upset_run(input writer_phase_e phase, input int copy, input int low,
                                  input int width, input int port, input logic [31:0] cycle,
                                  input expected_t expected);
    int count_before = corrections;
    int index = $urandom_range(0, GclDepth - 1);
    logic err_interval;
    gate_entry_t entry0;
    string upset;
    upset = $sformatf("%s copy %0d bits %0d+%0d", phase.name(), copy, low, width);
    if (phase == PhaseRunBack) index = $urandom_range(0, expected.last_running);
    fork
      if (phase < PhaseTakeCopy) begin
        precompute(port, GclDepth, cycle, err_interval, entry0);
        if (err_interval) fail($sformatf("%s: list refused", upset));
      end else begin
        oper_bank[port] = 1;
        copy_back(port);
        oper_bank[port] = 0;
      end
      begin
        do @(negedge clk); while (!in_phase(phase, port, index));
        writer_flip_now(copy, low, width);
      end
    join
    repeat (4) @(posedge clk);
    if (corrections - count_before != 1)
      fail($sformatf("%s: %0d events during the job", upset, corrections - count_before));
    list_check(port, phase < PhaseTakeCopy, GclDepth, cycle, expected, upset);
    repeat (6) @(posedge clk);
    if (corrections - count_before != 1)
      fail($sformatf("%s: %0d events with the check reads", upset, corrections - count_before));
  endtask

  // Register reads wait while a copy-back runs and the engines take every cycle they can: a port
  // asks for a fetch whenever the read would be granted, at most once in 20 cycles, as an engine
  // that follows its schedule does at an increment of 3.2 ns.
  localparam int FetchSpacing = 20;
  logic filler_on = 0;
  int filler_last[NumPorts];
  int filler_port = -1;
  int filler_index[NumPorts];

  always @(negedge clk) begin
    if (filler_port >= 0) begin
      fetch_req[filler_port] = 0;
      filler_port = -1;
    end
    #1;
    if (filler_on && cmd_valid && cmd_ready) begin
      for (int p = 0; p < NumPorts; p++) begin
        if (filler_port < 0 && cycle_count - filler_last[p] >= FetchSpacing) begin
          filler_port = p;
          filler_last[p] = cycle_count;
          fetch_bank[p] = 0;
          fetch_index[p] = GclIdxW'(filler_index[p]);
          filler_index[p] = (filler_index[p] + 1) % GclDepth;
          fetch_req[p] = 1;
        end
      end
    end
  end

  task automatic grant_wait(input int port, output int wait_cycles);
    register_lock.get();
    cmd_valid = 1;
    cmd.write = 0;
    cmd.port = PortW'(port);
    cmd.index = 0;
    wait_cycles = 0;
    @(negedge clk);
    #2;
    while (!cmd_ready) begin
      wait_cycles++;
      @(negedge clk);
      #2;
    end
    @(posedge clk);
    #1 cmd_valid = 0;
    while (!rsp_valid) @(negedge clk);
    @(posedge clk);
    #1 register_lock.put();
  endtask

  // Copy-back requests of the COPY_BUSY run, one per port at a time
  logic swap_waiting[NumPorts];

  task automatic swap(input int port);
    if (!swap_waiting[port] && !copy_busy[port]) begin
      swap_waiting[port] = 1;
      copy_back(port);
      swap_waiting[port] = 0;
    end
  endtask

  // COPY_BUSY of every port, as the engine shows it: from its copy-back request to the cycle of
  // its cb_done
  int copy_span[NumPorts];
  int copy_span_longest = 0;
  int copy_changes = 0;
  bit stop_fetches = 0;

  // Fetches of one port, one every FetchSpacing cycles, until stop_fetches
  task automatic fetch_loop(input int port);
    if (port < NumPorts) begin
      while (!stop_fetches) begin
        automatic int started = cycle_count;
        gate_entry_t  scheduled;
        fetch(port, 1, $urandom_range(0, GclDepth - 1), scheduled);
        while (cycle_count - started < FetchSpacing) @(posedge clk);
        #1;
      end
    end
  endtask

  always @(posedge clk) begin
    for (int p = 0; p < NumPorts; p++) begin
      if (rst_n && (copy_busy[p] || cb_done[p])) begin
        copy_span[p] <= copy_span[p] + 1;
        if (copy_span[p] + 1 > copy_span_longest) copy_span_longest <= copy_span[p] + 1;
      end else begin
        copy_span[p] <= 0;
      end
    end
  end

  // Owed TMR events
  int owed_most = 0;

  always @(posedge clk) begin
    if (rst_n && int'(dut.events_owed) > owed_most) owed_most <= int'(dut.events_owed);
  end

  function automatic int address_of(input int port, input logic bank, input int index);
    return port * GclBanks * GclDepth + int'(bank) * GclDepth + index;
  endfunction

  task automatic reset_inputs();
    cfg_scrub_enable = 0;
    cmd_valid = 0;
    cmd = '0;
    inj_valid = 0;
    inj_copy = 0;
    inj_bit = 0;
    for (int p = 0; p < NumPorts; p++) begin
      oper_bank[p] = 0;
      swap_waiting[p] = 0;
      pending[p] = 0;
      fetch_req[p] = 0;
      fetch_bank[p] = 0;
      fetch_index[p] = 0;
      pc_valid[p] = 0;
      pc_length[p] = 0;
      pc_cycle[p] = 0;
      cb_valid[p] = 0;
    end
  endtask

  task automatic clear_model();
    for (int p = 0; p < NumPorts; p++) begin
      for (int i = 0; i < GclDepth; i++) begin
        admin_gates[p][i] = '0;
        admin_op[p][i] = '0;
        admin_interval[p][i] = '0;
      end
    end
  endtask

  // Upsets in the store's own flops outside the read pipeline. The init sequence and the register
  // response are triplicated, so a flip of one copy of the init flag must not clear a list, and a
  // flip of one copy of the response flag or of a read tag must neither answer nor hold off
  // register accesses. Each flip counts once.
  localparam int AccessBound = 64;

  task automatic bounded_admin_check(input int port, input int index, input string upset);
    int waited = 0;
    cmd_valid = 1;
    cmd.write = 0;
    cmd.port  = PortW'(port);
    cmd.index = GclIdxW'(index);
    do begin
      @(negedge clk);
      waited++;
    end while (!cmd_ready && waited < AccessBound);
    // A request left waiting stays held, as the handshake asks
    if (!cmd_ready) begin
      fail($sformatf(
           "%s: read of port %0d entry %0d not granted in %0d cycles",
           upset,
           port,
           index,
           AccessBound
           ));
      return;
    end
    @(posedge clk);
    #1 cmd_valid = 0;
    while (!rsp_valid && waited < AccessBound) begin
      @(negedge clk);
      waited++;
    end
    if (!rsp_valid) fail($sformatf("%s: no answer in %0d cycles", upset, AccessBound));
    else if (rsp.gates !== admin_gates[port][index] || rsp.op !== admin_op[port][index] ||
             rsp.interval !== admin_interval[port][index])
      fail($sformatf(
           "%s: port %0d entry %0d read %h/%0d, expected %h/%0d",
           upset,
           port,
           index,
           rsp.gates,
           rsp.interval,
           admin_gates[port][index],
           admin_interval[port][index]
           ));
    @(posedge clk);
    #1;
  endtask

  localparam int InitActiveBit = AddrW;
  localparam int ResponseValidBit = $bits(gcl_rsp_t);

  task automatic single_flop_upset();
    int count_before;
    int responses_before;
    admin_write(3, 5, 8'hA5, 32'd1234);
    admin_write(6, 40, 8'h3C, 32'd98765);
    admin_check(3, 5);
    count_before = corrections;
    responses_before = responses;
    if (SINGLE_FLOP == 1) begin
      @(negedge clk);
      dut.u_init.gen_copy[0].u_copy.state[InitActiveBit] =
          ~dut.u_init.gen_copy[0].u_copy.state[InitActiveBit];
      repeat (Depth + 16) @(negedge clk);
      if (corrections - count_before != 1)
        fail($sformatf("init flag flip counted %0d times", corrections - count_before));
      bounded_admin_check(3, 5, "init flag flip");
      bounded_admin_check(6, 40, "init flag flip");
    end else begin
      // Flipped with no register read in flight
      repeat (16) @(negedge clk);
      dut.u_response.gen_copy[1].u_copy.state[ResponseValidBit] =
          ~dut.u_response.gen_copy[1].u_copy.state[ResponseValidBit];
      for (int stage = 0; stage < 4; stage++) tag_flip(stage, stage % 3, TagW - 1);
      repeat (8) @(posedge clk);
      #1;
      if (responses != responses_before) fail("register flag flip made a response");
      if (corrections - count_before != 5)
        fail($sformatf("register flag flips counted %0d times", corrections - count_before));
      bounded_admin_check(3, 5, "register flag flip");
    end
  endtask

  initial begin
    gcl_rsp_t answer;
    gate_entry_t entry;
    logic err_interval;
    int count_before;
    int init_cycles;

    reset_inputs();
    clear_model();
    repeat (4) @(posedge clk);

    if (SINGLE_FLOP != 0) begin
      #1 rst_n = 1;
      while (!init_done) @(negedge clk);
      single_flop_upset();
    end else begin

      // Access in the first cycle after reset: it waits for the init sequence
      #1 rst_n = 1;
      cmd_valid = 1;
      cmd = '0;
      init_cycles = 0;
      while (!cmd_ready) begin
        @(negedge clk);
        if (!cmd_ready) init_cycles++;
      end
      @(posedge clk);
      #1 cmd_valid = 0;
      while (!rsp_valid) @(negedge clk);
      if (rsp.gates !== 0 || rsp.interval !== 0) fail("entry not cleared by the init sequence");
      if (init_cycles < Depth - 1) fail($sformatf("access answered after %0d cycles", init_cycles));
      $display("init sequence: %0d cycles", init_cycles);
      @(posedge clk);

      // Finding 1: a class open across seven short entries
      list_test(0, 8, 100000, '{5000, 5000, 5000, 5000, 5000, 5000, 5000, 65000},
                '{8'h01, 8'h01, 8'h01, 8'h01, 8'h01, 8'h01, 8'h01, 8'h00});
      fetch(0, 1, 0, entry);
      if (entry.run[0] !== 16'd30000)
        fail($sformatf("class 0 run %0d, expected 30000", entry.run[0]));

      // Runs wrapping into the next cycle, a cut entry, saturation and a short list
      list_test(1, 4, 20000, '{8000, 8000, 8000, 8000}, '{8'h81, 8'h03, 8'h02, 8'h80});
      list_test(2, 3, 300000, '{100000, 100000, 100000}, '{8'hFF, 8'h0F, 8'hF0});
      list_test(3, 2, 500, '{100, 200}, '{8'h55, 8'hAA});
      list_test(4, 1, 64, '{64}, '{8'h3C});
      list_test(5, 3, 1000, '{64, 63, 100}, '{8'h01, 8'h02, 8'h03});
      list_test(6, 64, 1000000, '{64{32'd200}}, '{64{8'hF0}});

      // Hold and release across the cycle end, a hold entry that is the last one, a hold entry
      // cut off by the cycle time, saturation and a one-entry hold list
      list_test(0, 5, 50000, '{5{32'd10000}}, '{5{8'hFF}}, '{2, 0, 1, 0, 0});
      fetch(0, 1, 2, entry);
      if (!entry.hold || entry.hold_run !== 16'd40000)
        fail($sformatf("entry 2 hold %0b run %0d, expected 1 40000", entry.hold, entry.hold_run));
      fetch(0, 1, 0, entry);
      if (entry.hold || entry.hold_run !== 16'd10000)
        fail($sformatf("entry 0 hold %0b run %0d, expected 0 10000", entry.hold, entry.hold_run));
      list_test(1, 4, 20000, '{4{32'd5000}}, '{8'h01, 8'h02, 8'h04, 8'h08}, '{0, 2, 3, 1});
      fetch(1, 1, 0, entry);
      if (!entry.hold || entry.hold_run !== 16'd10000)
        fail($sformatf("entry 0 hold %0b run %0d, expected 1 10000", entry.hold, entry.hold_run));
      list_test(2, 3, 16000, '{3{32'd8000}}, '{3{8'hFF}}, '{0, 0, 1});
      list_test(3, 3, 300000, '{3{32'd100000}}, '{3{8'hFF}}, '{1, 0, 0});
      list_test(4, 1, 64, '{64}, '{8'h3C}, '{1});
      list_test(5, 2, 1000, '{300, 700}, '{8'h01, 8'h02}, '{0, 3});

      // Random lists on every port
      for (int round = 0; round < 3; round++) begin
        for (int p = 0; p < NumPorts; p++) random_list_test(p);
      end
      $display("precompute checked");

      // Register accesses: every entry of two ports written and read back
      for (int i = 0; i < GclDepth; i++) begin
        admin_write(7, i, 8'($urandom), $urandom);
        admin_write(6, GclDepth - 1 - i, 8'($urandom), $urandom);
      end
      for (int i = 0; i < GclDepth; i++) begin
        admin_check(7, i);
        admin_check(6, i);
      end

      // Writes refused while a change is pending, reads served
      pending[3] = 1;
      admin_write(3, 5, 8'h12, 32'd777, 1);
      admin_check(3, 5);
      admin_write(2, 5, 8'h12, 32'd777, 0);
      pending[3] = 0;
      admin_write(3, 5, 8'h34, 32'd888, 0);
      admin_check(3, 5);

      // Copy-back after a swap: the new oper bank is copied into the new admin bank, and an
      // admin access to that port waits until the copy is done
      oper_bank[5] = 1;
      fork
        copy_back(5);
        begin
          repeat (3) @(negedge clk);
          if (!copy_busy[5]) fail("copy busy not shown");
          register_access(0, 5, 0, 0, 0, answer);
          if (copy_busy[5]) fail("admin access taken during the copy-back");
        end
      join
      if (copy_busy[5]) fail("copy busy after the copy");
      for (int i = 0; i < GclDepth; i++) begin
        gate_entry_t oper_entry;
        fetch(5, 1, i, oper_entry);
        fetch(5, 0, i, entry);
        if (entry !== oper_entry) fail($sformatf("entry %0d not copied back", i));
        admin_check(5, i);
      end

      // Upsets: one bit in one copy of a word is outvoted, counted once and written back
      count_before = corrections;
      for (int n = 0; n < 40; n++) begin
        automatic int port = $urandom_range(0, NumPorts - 1);
        automatic int index = $urandom_range(0, GclDepth - 1);
        automatic int copy = n % 3;
        automatic int bit_index = $urandom_range(0, GclWordW - 1);
        gate_entry_t  clean;
        fetch(port, 0, index, clean);
        flip(copy, address_of(port, 0, index), bit_index);
        fetch(port, 0, index, entry);
        if (entry !== clean)
          fail($sformatf("upset in copy %0d bit %0d not masked", copy, bit_index));
        repeat (4) @(posedge clk);
        flip((copy + 1) % 3, address_of(port, 0, index), bit_index);
        fetch(port, 0, index, entry);
        if (entry !== clean) fail("first upset was not written back");
        repeat (4) @(posedge clk);
        fetch(port, 0, index, entry);
      end
      if (corrections - count_before != 80)
        fail($sformatf("%0d corrections counted, expected 80", corrections - count_before));

      // Read pipeline upsets: a flip in one copy of any tag stage, on the valid, source, port or
      // address field of a fetch in flight, loses no return and counts once. So does a flip of the
      // fetch's RAM request (req, we, correction, an address or a data bit), which must also leave
      // the word as it was. A flip in an idle stage makes no return or response and counts once.
      count_before = corrections;
      for (int stage = 0; stage < 4; stage++) begin
        for (int copy = 0; copy < 3; copy++) begin
          automatic int port = $urandom_range(0, NumPorts - 1);
          automatic int index = $urandom_range(0, GclDepth - 1);
          int field_bits[5];
          gate_entry_t clean;
          field_bits = '{
              TagW - 1,
              TagW - 2,
              TagW - 3,
              TagW - 4 - $urandom_range(0, PortW - 1),
              $urandom_range(0, TagW - 1)
          };
          fetch(port, 0, index, clean);
          foreach (field_bits[n]) begin
            fetch_upset(port, index, stage, copy, TagBase + (3 - stage) * TagW + field_bits[n],
                        clean);
          end
        end
      end
      for (int copy = 0; copy < 3; copy++) begin
        automatic int port = $urandom_range(0, NumPorts - 1);
        automatic int index = $urandom_range(0, GclDepth - 1);
        int request_bits[5];
        gate_entry_t clean;
        request_bits = '{
            RequestW - 1,
            RequestW - 2,
            RequestW - 3,
            GclWordW + $urandom_range(0, AddrW - 1),
            $urandom_range(0, GclWordW - 1)
        };
        fetch(port, 0, index, clean);
        foreach (request_bits[n]) begin
          fetch_upset(port, index, 0, copy, RequestBase + request_bits[n], clean);
          fetch(port, 0, index, entry);
          if (entry !== clean) fail($sformatf("request bit %0d upset changed the word", n));
        end
      end
      for (int stage = 0; stage < 4; stage++) begin
        automatic int responses_before = responses;
        automatic int returns_before[NumPorts] = fetch_returns;
        tag_flip(stage, $urandom_range(0, 2), TagW - 1);
        repeat (8) @(posedge clk);
        #1;
        if (responses != responses_before || fetch_returns != returns_before)
          fail($sformatf("valid flip in idle stage %0d made a return", stage));
      end
      if (corrections - count_before != 4 * 3 * 5 + 3 * 5 + 4)
        fail($sformatf(
             "%0d read pipeline upsets counted, expected %0d",
             corrections - count_before,
             4 * 3 * 5 + 3 * 5 + 4
             ));
      $display("read pipeline upsets: %0d counted", corrections - count_before);

      // Slot upsets: a flip in one copy of the word held for a register read (in its gates or
      // interval) while the read waits for it, or of a pending write-back's word or address, leaves
      // every answer and word right. A flip of the write-back's valid flag while no write-back waits
      // writes nothing. Each counts once beside the RAM flips that made the write-backs.
      count_before = corrections;
      for (int n = 0; n < 6; n++) begin
        automatic int copy = n % 3;
        automatic int bit_index = WordBase + $urandom_range(0, IntervalW + NumTc - 1);
        fork
          admin_check(7, n);
          begin
            do @(negedge clk); while (!(dut.tag_data.valid && dut.tag_data.source == 2'd2));
            pipe_flip(copy, bit_index);
          end
        join
      end
      for (int n = 0; n < 6; n++) begin
        automatic int port = $urandom_range(0, NumPorts - 1);
        automatic int index = $urandom_range(0, GclDepth - 1);
        automatic int copy = n % 3;
        automatic
        int
        bit_index = n < 3 ? CorrectionWordBase + $urandom_range(
            0, GclWordW - 1
        ) : GclWordW + $urandom_range(
            0, AddrW - 1
        );
        gate_entry_t clean;
        fetch(port, 0, index, clean);
        flip((copy + 1) % 3, address_of(port, 0, index), $urandom_range(0, GclWordW - 1));
        fork
          fetch(port, 0, index, entry);
          begin
            do @(negedge clk); while (!dut.correction_valid);
            // The slot is granted at the next rising edge, so flip it now
            pipe_flip_now(copy, bit_index);
          end
        join
        repeat (4) @(posedge clk);
        fetch(port, 0, index, entry);
        if (entry !== clean) fail($sformatf("write-back slot upset %0d wrote a wrong word", n));
      end
      for (int copy = 0; copy < 3; copy++) begin
        pipe_flip(copy, CorrectionValidBit);
        repeat (4) @(posedge clk);
      end
      for (int i = 0; i < GclDepth; i++) admin_check(7, i);
      repeat (4) @(posedge clk);
      if (corrections - count_before != 6 + 6 * 2 + 3)
        fail($sformatf(
             "%0d slot upsets and write-backs counted, expected %0d",
             corrections - count_before,
             6 + 6 * 2 + 3
             ));

      // A pipeline upset in the cycle in which a read that found the copies disagreeing counts is
      // owed and counted in a later cycle
      count_before = corrections;
      for (int n = 0; n < 3; n++) begin
        automatic int port = $urandom_range(0, NumPorts - 1);
        automatic int index = $urandom_range(0, GclDepth - 1);
        gate_entry_t  clean;
        fetch(port, 0, index, clean);
        flip(n, address_of(port, 0, index), $urandom_range(0, GclWordW - 1));
        fork
          fetch(port, 0, index, entry);
          begin
            do @(negedge clk); while (!(dut.tag_out.valid && dut.disagree_q));
            pipe_flip_now(n, TagBase + 3 * TagW + TagW - 1);
          end
        join
        repeat (6) @(posedge clk);
        fetch(port, 0, index, entry);
        if (entry !== clean) fail($sformatf("meeting upset %0d left a wrong word", n));
      end
      if (corrections - count_before != 3 * 2)
        fail($sformatf("%0d meeting upsets counted, expected 6", corrections - count_before));

      // A write after the read cancels the write-back
      count_before = corrections;
      flip(1, address_of(2, 1, 9), 3);
      fork
        fetch(2, 1, 9, entry);
        admin_write(2, 9, 8'hC3, 32'd4242);
      join
      repeat (8) @(posedge clk);
      admin_check(2, 9);
      if (corrections - count_before != 1) fail("write-back race not counted once");

      // Injection flips one copy of the next write
      count_before = corrections;
      inj_valid = 1;
      inj_copy = 2;
      inj_bit = 7'd35;
      fork
        begin
          while (!inj_done) @(negedge clk);
          @(posedge clk);
          #1 inj_valid = 0;
        end
        admin_write(4, 17, 8'h5A, 32'd1234);
      join
      admin_check(4, 17);
      admin_check(4, 17);
      if (corrections - count_before != 1) fail("injected upset not counted once");

      // Background scrubbing finds upsets in idle words
      count_before = corrections;
      for (int n = 0; n < 30; n++) begin
        flip(n % 3, n * 33 + 5, (n * 7) % GclWordW);
      end
      cfg_scrub_enable = 1;
      repeat (ScrubPassMax) @(posedge clk);
      if (corrections - count_before != 30)
        fail($sformatf("scrubber corrected %0d words, expected 30", corrections - count_before));
      count_before = corrections;
      repeat (ScrubPassMax) @(posedge clk);
      if (corrections != count_before) fail("scrubber found upsets twice");

      // Engine fetches from every port at once while the scrubber and register reads run
      fork
        for (int p = 0; p < NumPorts; p++) begin
          automatic int port = p;
          fork
            for (int i = 0; i < 16; i++) fetch(port, 0, i, entry);
          join_none
        end
        for (int i = 0; i < 16; i++) admin_check(7, i);
      join
      wait fork;
      if (corrections != count_before) fail("clean words reported as corrected");

      // Writer job lengths with a free store, which the COPY_BUSY bound counts on
      begin
        int taken;
        automatic int upset_port = 3;
        logic [31:0] intervals[$];
        logic [7:0] gates[$];
        logic [31:0] upset_cycle;
        expected_t expected;
        automatic longint total = 0;
        for (int i = 0; i < GclDepth; i++) begin
          intervals.push_back($urandom_range(64, 3000));
          gates.push_back(i % 5 == 4 ? 8'h00 : 8'($urandom) | 8'h81);
          total += intervals[i];
        end
        upset_cycle = 32'(total - 500);
        for (int i = 0; i < GclDepth; i++) admin_write(upset_port, i, gates[i], intervals[i]);
        expected = expected_list(upset_port, GclDepth, upset_cycle);

        fork
          precompute(upset_port, GclDepth, upset_cycle, err_interval, entry);
          begin
            do @(negedge clk); while (!pc_ready[upset_port]);
            taken = cycle_count;
            do @(negedge clk); while (!pc_done[upset_port]);
            if (cycle_count - taken != 1 + 7 * GclDepth + 5)
              fail($sformatf("precompute took %0d cycles", cycle_count - taken));
          end
        join
        list_check(upset_port, 1, GclDepth, upset_cycle, expected, "clean precompute");
        oper_bank[upset_port] = 1;
        fork
          copy_back(upset_port);
          begin
            do @(negedge clk); while (!cb_ready[upset_port]);
            taken = cycle_count;
            do @(negedge clk); while (!cb_done[upset_port]);
            if (cycle_count - taken != 1 + 5 * GclDepth)
              fail($sformatf("copy-back took %0d cycles", cycle_count - taken));
          end
        join
        oper_bank[upset_port] = 0;
        list_check(upset_port, 0, GclDepth, upset_cycle, expected, "clean copy-back");

        // Writer upsets: windows of one copy's state in every phase of a precompute and a copy-back,
        // and the whole state of one copy at once
        count_before = corrections;
        for (int phase = 0; phase < WriterPhases; phase++) begin
          automatic int runs = 0;
          for (int low = 0; low < GclWriterW; low += 128) begin
            writer_upset_run(writer_phase_e'(phase), runs % 3, low, 128, upset_port, upset_cycle,
                             expected);
            runs++;
          end
          writer_upset_run(writer_phase_e'(phase), phase % 3, 0, GclWriterW, upset_port,
                           upset_cycle, expected);
        end
        $display("writer upsets: %0d counted", corrections - count_before);
      end

      // A pile-up of owed events: counting scrub reads of 24 upset words while one writer copy or
      // one read pipeline copy is upset in each of 40 cycles in a row
      cfg_scrub_enable = 0;
      repeat (8) @(posedge clk);
      count_before = corrections;
      owed_most = 0;
      for (int n = 0; n < 24; n++) flip(0, address_of(6, 0, n), n % GclWordW);
      cfg_scrub_enable = 1;
      do @(negedge clk); while (!dut.read_upset);
      for (int n = 0; n < 40; n++) begin
        if (n % 2 == 0) writer_flip_now(n % 3, (n * 97) % GclWriterW, 1);
        else pipe_flip_now(n % 3, WordBase + n);
        @(negedge clk);
      end
      repeat (ScrubPassMax) @(posedge clk);
      if (corrections - count_before != 24 + 40)
        fail($sformatf(
             "pile-up counted %0d events, expected %0d", corrections - count_before, 24 + 40));
      if (owed_most <= 3) fail($sformatf("pile-up owed at most %0d events", owed_most));
      $display("pile-up: %0d events, %0d owed at most", corrections - count_before, owed_most);
      cfg_scrub_enable = 0;

      // Register reads against a copy-back and engine fetches that take every free cycle, with one
      // write-back, from several phases of the copy-back
      begin
        automatic int longest = 0;
        for (int p = 0; p < NumPorts; p++) filler_last[p] = -FetchSpacing;
        for (int offset = 0; offset < 10; offset++) begin
          int wait_cycles;
          oper_bank[0] = 1;
          flip(1, address_of(1, 0, filler_index[1]), offset);
          fork
            copy_back(0);
            begin
              repeat (20 + offset) @(posedge clk);
              for (int round = 0; round < 4; round++) begin
                filler_on = 1;
                grant_wait(7, wait_cycles);
                filler_on = 0;
                if (wait_cycles > longest) longest = wait_cycles;
                if (wait_cycles > 43)
                  fail($sformatf("register read waited %0d cycles", wait_cycles));
                repeat (FetchSpacing + 3 + round) @(posedge clk);
              end
            end
          join
          oper_bank[0] = 0;
          repeat (FetchSpacing) @(posedge clk);
        end
        $display("longest register wait for the store's grant: %0d cycles", longest);
      end

      // COPY_BUSY against precomputes and the copy-backs of every port, one ConfigChange at a
      // time, each port swapping again a change margin (4,367 cycles) after its ConfigChange, while
      // every engine fetches once in 20 cycles
      begin
        stop_fetches = 0;
        for (int p = 0; p < NumPorts; p++) begin
          for (int i = 0; i < GclDepth; i++)
          admin_write(p, i, 8'($urandom), 32'($urandom_range(64, 5000)));
        end
        copy_span_longest = 0;
        copy_changes = 0;
        fork
          // One fetch loop per port, forked by name, because Verilator can hand a process forked
          // in a loop the loop's last port
          fork
            fetch_loop(0);
            fetch_loop(1);
            fetch_loop(2);
            fetch_loop(3);
            fetch_loop(4);
            fetch_loop(5);
            fetch_loop(6);
            fetch_loop(7);
          join_none
          begin
            logic err;
            gate_entry_t first;
            for (int p = 0; p < NumPorts; p++) oper_bank[p] = 1;
            fork
              precompute(1, GclDepth, 32'd1000000, err, first);
              begin
                do @(negedge clk); while (!pc_ready[1]);
                @(posedge clk);
                #1;
                for (int p = 0; p < NumPorts; p++) begin
                  automatic int port = p;
                  fork
                    swap(port);
                  join_none
                end
              end
            join
            for (int n = 0; n < 3 * NumPorts; n++) begin
              automatic int port = (n * 3 + 2) % NumPorts;
              for (int p = 0; p < NumPorts; p++) begin
                if (cb_valid[(n+p)%NumPorts]) port = (n + p) % NumPorts;
              end
              repeat (6) @(posedge clk);
              #1;
              fork
                begin
                  automatic int swapped = port;
                  repeat (4367) @(posedge clk);
                  #1;
                  swap(swapped);
                end
              join_none
              precompute(port, GclDepth, 32'd1000000, err, first);
              copy_changes++;
            end
            wait fork;
          end
        join_any
        stop_fetches = 1;
        wait fork;
        for (int p = 0; p < NumPorts; p++) oper_bank[p] = 0;
        $display("longest COPY_BUSY: %0d cycles over %0d changes", copy_span_longest, copy_changes);
      end

      // Reset in mid-traffic, then an access in the first cycle after it
      fork
        for (int i = 0; i < 20; i++) fetch(1, 0, i, entry);
        begin
          repeat (25) @(posedge clk);
          #2 rst_n = 0;
        end
      join_any
      disable fork;
      reset_inputs();
      clear_model();
      register_lock = new(1);
      repeat (3) @(posedge clk);
      #1 rst_n = 1;
      admin_check(7, 3);
      admin_write(7, 3, 8'h77, 32'd7777);
      admin_check(7, 3);
      precompute(7, 4, 1000, err_interval, entry);
      if (!err_interval) fail("zeroed entries passed the interval check");
    end

    repeat (10) @(posedge clk);
    $display("flips %0d, corrections %0d", flips, corrections);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

endmodule
