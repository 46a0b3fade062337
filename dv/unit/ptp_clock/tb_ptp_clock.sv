// PTP clock against an exact reference: time, steps, captures, TMR upsets and timestamp FIFOs
module tb_ptp_clock;
  import mts_pkg::*;

  localparam int NumPorts = 8;
  localparam int PairDepth = 8;
  localparam int FifoDepth = 4;
  localparam int CountBits = 101;
  localparam int MaxCycles = 120000;

  // Interface figures: INC reset value, lane-4 correction, step and increment delays
  localparam logic [63:0] IncReset = 64'h0000_0001_E041_8937;
  localparam logic [79:0] Lane4 = 80'h3_3333;
  localparam int StepDelay = 5;
  localparam int IncDelay = 4;
  localparam int CaptureDelay = 3;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #5 clk = ~clk;

  // DUT ports
  logic         [     63:0] cfg_increment;
  logic                     set_valid;
  logic         [     63:0] set_ns;
  logic         [     31:0] set_frac;
  logic                     add_valid;
  logic         [     63:0] add_ns;
  logic         [     31:0] add_frac;
  logic         [     63:0] now_ns;
  logic         [     31:0] now_frac;
  logic         [     63:0] res_ns;
  logic         [     31:0] res_frac;
  logic                     time_step;

  logic                     rx_event        [NumPorts];
  logic                     rx_event_lane4  [NumPorts];
  logic         [     31:0] cfg_rx_latency  [NumPorts];
  logic                     rx_ts_valid     [NumPorts];
  ts_capture_t              rx_ts           [NumPorts];
  logic                     pre_rx_event      [NumPorts];
  logic                     pre_rx_event_lane4[NumPorts];
  logic                     pre_rx_ts_valid   [NumPorts];
  ts_capture_t              pre_rx_ts         [NumPorts];
  logic                     tx_link_up      [NumPorts];
  logic                     tx_event        [NumPorts];
  logic         [     31:0] cfg_tx_latency  [NumPorts];
  logic                     tx_ret_valid    [NumPorts];
  logic         [     47:0] tx_ret_stamp    [NumPorts];
  logic                     tx_info_valid   [NumPorts];
  tx_ptp_info_t             tx_info         [NumPorts];
  logic                     pre_tx_event    [NumPorts];
  logic                     pre_tx_ret_valid[NumPorts];
  logic         [     47:0] pre_tx_ret_stamp[NumPorts];
  logic                     pre_tx_info_valid[NumPorts];
  tx_ptp_info_t             pre_tx_info     [NumPorts];
  logic                     rxts_valid      [NumPorts];
  ts_entry_t                rxts            [NumPorts];
  logic         [     47:0] rxts_res        [NumPorts];

  logic                     ts_pop;
  logic                     ts_sel_tx;
  logic         [PortW-1:0] ts_sel_port;
  ts_entry_t                ts_head;
  logic         [     47:0] ts_head_res;
  logic         [      2:0] ts_count;
  logic                     ts_overflow_rx  [NumPorts];
  logic                     ts_overflow_tx  [NumPorts];
  logic                     evt_ts_push;

  logic                     inj_valid;
  logic                     inj_clock;
  logic         [      1:0] inj_copy;
  logic         [      6:0] inj_bit;
  logic         [      1:0] evt_tmr_correct;

  // Preemptible stream idle: every class express
  always_comb begin
    for (int port = 0; port < NumPorts; port++) begin
      pre_tx_event[port] = 1'b0;
      pre_tx_info_valid[port] = 1'b0;
      pre_tx_info[port] = '0;
    end
  end

  mts_ptp_clock #(
      .NUM_PORTS (NumPorts),
      .PAIR_DEPTH(PairDepth)
  ) u_dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .cfg_increment  (cfg_increment),
      .set_valid      (set_valid),
      .set_ns         (set_ns),
      .set_frac       (set_frac),
      .add_valid      (add_valid),
      .add_ns         (add_ns),
      .add_frac       (add_frac),
      .now_ns         (now_ns),
      .now_frac       (now_frac),
      .res_ns         (res_ns),
      .res_frac       (res_frac),
      .time_step      (time_step),
      .rx_event       (rx_event),
      .rx_event_lane4 (rx_event_lane4),
      .cfg_rx_latency (cfg_rx_latency),
      .rx_ts_valid    (rx_ts_valid),
      .rx_ts          (rx_ts),
      .pre_rx_event      (pre_rx_event),
      .pre_rx_event_lane4(pre_rx_event_lane4),
      .pre_rx_ts_valid   (pre_rx_ts_valid),
      .pre_rx_ts         (pre_rx_ts),
      .tx_link_up     (tx_link_up),
      .tx_event       (tx_event),
      .cfg_tx_latency (cfg_tx_latency),
      .tx_ret_valid   (tx_ret_valid),
      .tx_ret_stamp   (tx_ret_stamp),
      .tx_info_valid  (tx_info_valid),
      .tx_info        (tx_info),
      .pre_tx_event     (pre_tx_event),
      .pre_tx_ret_valid (pre_tx_ret_valid),
      .pre_tx_ret_stamp (pre_tx_ret_stamp),
      .pre_tx_info_valid(pre_tx_info_valid),
      .pre_tx_info      (pre_tx_info),
      .rxts_valid     (rxts_valid),
      .rxts           (rxts),
      .rxts_res       (rxts_res),
      .ts_pop         (ts_pop),
      .ts_sel_tx      (ts_sel_tx),
      .ts_sel_port    (ts_sel_port),
      .ts_head        (ts_head),
      .ts_head_res    (ts_head_res),
      .ts_count       (ts_count),
      .ts_overflow_rx (ts_overflow_rx),
      .ts_overflow_tx (ts_overflow_tx),
      .evt_ts_push    (evt_ts_push),
      .inj_valid      (inj_valid),
      .inj_clock      (inj_clock),
      .inj_copy       (inj_copy),
      .inj_bit        (inj_bit),
      .evt_tmr_correct(evt_tmr_correct)
  );

  int errors = 0;

  function automatic void fail(string message);
    errors++;
    $error("%s", message);
    if (errors > 20) $fatal(1, "too many errors");
  endfunction

  // -----------------------------------------------------------------------------------------------
  // Reference model, sampled at every rising edge

  typedef struct {
    logic [63:0] inc;
    logic        set;
    logic        add;
    logic [95:0] set_value;
    logic [95:0] offset;
  } step_rec_t;

  typedef struct {
    int          due;
    int          captured;
    ts_capture_t ts;
  } pending_t;

  typedef struct {
    ts_entry_t   entry;
    logic [47:0] res;
  } record_t;

  int                  cycle;
  logic         [95:0] ref_now;
  logic         [95:0] ref_res;
  step_rec_t           history         [int];
  pending_t            rx_pending      [NumPorts] [       $];
  pending_t            pre_rx_pending  [NumPorts] [       $];
  pending_t            tx_pending      [NumPorts] [       $];
  tx_ptp_info_t        pair_model      [NumPorts] [       $];
  record_t             fifo_model      [       2] [NumPorts] [$];
  logic         [31:0] last_rx_latency [NumPorts];
  logic         [31:0] prev_rx_latency [NumPorts];
  logic         [31:0] prev_tx_latency [NumPorts];
  logic         [31:0] last_tx_latency [NumPorts];
  logic                expect_ovf_rx   [NumPorts];
  logic                expect_ovf_tx   [NumPorts];
  logic                expect_push;
  logic         [ 1:0] expect_tmr      [int];
  logic         [ 1:0] state_upset;

  int                  injections      [       2];
  int                  corrections     [       2];
  int                  rx_checked = 0;
  int                  pre_rx_checked = 0;
  int                  tx_checked = 0;
  int                  fifo_pushes = 0;
  int                  fifo_pops = 0;
  int                  overflows = 0;
  int                  steps = 0;

  function automatic logic [63:0] inc_of(int at);
    return at < 0 ? IncReset : history[at].inc;
  endfunction

  function automatic ts_capture_t stamp(logic [95:0] ptp, logic [95:0] res, logic [31:0] latency,
                                        logic lane4);
    logic [79:0] ptp_stamp;
    logic [47:0] res_stamp;
    ptp_stamp = {ptp[95:32], ptp[31:16]} + {{48{latency[31]}}, latency} + (lane4 ? Lane4 : 80'd0);
    res_stamp = {res[63:32], res[31:16]} + {{16{latency[31]}}, latency} + (lane4 ? Lane4[47:0] : 48'd0);
    stamp.ptp = ptp_stamp;
    stamp.res = res_stamp;
  endfunction

  function automatic void model_reset();
    // Upsets whose count the reset cut off
    foreach (expect_tmr[at]) begin
      for (int clock = 0; clock < 2; clock++) injections[clock] -= int'(expect_tmr[at][clock]);
    end
    cycle   = 0;
    ref_now = '0;
    ref_res = '0;
    history.delete();
    expect_tmr.delete();
    state_upset = 2'b00;
    expect_push = 1'b0;
    for (int port = 0; port < NumPorts; port++) begin
      rx_pending[port].delete();
      pre_rx_pending[port].delete();
      tx_pending[port].delete();
      pair_model[port].delete();
      fifo_model[0][port].delete();
      fifo_model[1][port].delete();
      expect_ovf_rx[port] = 1'b0;
      expect_ovf_tx[port] = 1'b0;
    end
  endfunction

  // Outputs during reset, once the first edge has taken the reset
  int reset_edges = 0;

  always @(posedge clk) begin
    if (rst_n) reset_edges = 0;
    else reset_edges++;
    if (!rst_n && reset_edges > 1) begin
      if (now_ns !== '0 || now_frac !== '0 || res_ns !== '0 || res_frac !== '0 || time_step !== 1'b0)
        fail("time outputs not at reset value");
      for (int port = 0; port < NumPorts; port++) begin
        if (rx_ts_valid[port] !== 1'b0 || tx_ret_valid[port] !== 1'b0)
          fail($sformatf("port %0d stamp valid during reset", port));
      end
    end
    if (!rst_n) begin
      for (int port = 0; port < NumPorts; port++) begin
        last_rx_latency[port] = prev_rx_latency[port];
        prev_rx_latency[port] = cfg_rx_latency[port];
        last_tx_latency[port] = prev_tx_latency[port];
        prev_tx_latency[port] = cfg_tx_latency[port];
      end
    end
  end

  always @(negedge rst_n) model_reset();

  always @(posedge clk) begin
    if (rst_n) check_and_step();
  end

  task automatic check_and_step();
    step_rec_t       rec;
    logic            tx_push    [NumPorts];
    record_t         tx_record  [NumPorts];
    logic            pushed_any;
    logic      [1:0] tmr_now;
    step_rec_t       apply;
    record_t         head;

    // Time
    if ({now_ns, now_frac} !== ref_now)
      fail($sformatf("cycle %0d PTP time %h_%h expected %h", cycle, now_ns, now_frac, ref_now));
    if ({res_ns, res_frac} !== ref_res)
      fail($sformatf("cycle %0d residence %h_%h expected %h", cycle, res_ns, res_frac, ref_res));
    if (time_step !== (cycle >= StepDelay && (history[cycle-StepDelay].set
        || history[cycle-StepDelay].add)))
      fail($sformatf("cycle %0d time_step %b", cycle, time_step));

    // TMR corrections
    tmr_now = expect_tmr.exists(cycle) ? expect_tmr[cycle] : 2'b00;
    if (evt_tmr_correct !== tmr_now)
      fail($sformatf("cycle %0d evt_tmr_correct %b expected %b", cycle, evt_tmr_correct, tmr_now));
    for (int clock = 0; clock < 2; clock++) corrections[clock] += int'(evt_tmr_correct[clock]);

    // State upsets: the flipped bit is sampled at this edge and counted one cycle on
    for (int clock = 0; clock < 2; clock++) begin
      if (state_upset[clock]) begin
        if (!expect_tmr.exists(cycle + 1)) expect_tmr[cycle+1] = 2'b00;
        expect_tmr[cycle+1][clock] = 1'b1;
        injections[clock]++;
      end
    end
    state_upset = 2'b00;

    // Receive stamps
    for (int port = 0; port < NumPorts; port++) begin
      if (rx_pending[port].size() != 0 && rx_pending[port][0].due == cycle) begin
        if (rx_ts_valid[port] !== 1'b1)
          fail($sformatf("cycle %0d port %0d rx stamp missing", cycle, port));
        else if (rx_ts[port] !== rx_pending[port][0].ts)
          fail($sformatf(
               "cycle %0d port %0d rx stamp %h expected %h",
               cycle,
               port,
               rx_ts[port],
               rx_pending[port][0].ts
               ));
        void'(rx_pending[port].pop_front());
        rx_checked++;
      end else if (rx_ts_valid[port] !== 1'b0) begin
        fail($sformatf("cycle %0d port %0d unexpected rx stamp", cycle, port));
      end
    end

    // Receive stamps of the preemptible stream, from the same clocks and latencies
    for (int port = 0; port < NumPorts; port++) begin
      if (pre_rx_pending[port].size() != 0 && pre_rx_pending[port][0].due == cycle) begin
        if (pre_rx_ts_valid[port] !== 1'b1)
          fail($sformatf("cycle %0d port %0d preemptible rx stamp missing", cycle, port));
        else if (pre_rx_ts[port] !== pre_rx_pending[port][0].ts)
          fail($sformatf(
               "cycle %0d port %0d preemptible rx stamp %h expected %h",
               cycle,
               port,
               pre_rx_ts[port],
               pre_rx_pending[port][0].ts
               ));
        void'(pre_rx_pending[port].pop_front());
        pre_rx_checked++;
      end else if (pre_rx_ts_valid[port] !== 1'b0) begin
        fail($sformatf("cycle %0d port %0d unexpected preemptible rx stamp", cycle, port));
      end
    end

    // Transmit stamps: a capture survives only if the link stays up for its next cycle
    for (int port = 0; port < NumPorts; port++) begin
      tx_push[port] = 1'b0;
      if (tx_pending[port].size() != 0 && tx_pending[port][0].due == cycle) begin
        if (tx_ret_valid[port] !== 1'b1)
          fail($sformatf("cycle %0d port %0d tx stamp missing", cycle, port));
        else if (tx_ret_stamp[port] !== tx_pending[port][0].ts.res)
          fail($sformatf(
               "cycle %0d port %0d tx stamp %h expected %h",
               cycle,
               port,
               tx_ret_stamp[port],
               tx_pending[port][0].ts.res
               ));
        if (pair_model[port].size() == 0) begin
          fail($sformatf("cycle %0d port %0d model pairing underflow", cycle, port));
        end else if (pair_model[port][0].is_ptp) begin
          tx_push[port] = 1'b1;
          tx_record[port].entry.msg_type = pair_model[port][0].msg_type;
          tx_record[port].entry.seq_id = pair_model[port][0].seq_id;
          tx_record[port].entry.stamp = tx_pending[port][0].ts.ptp;
          tx_record[port].res = tx_pending[port][0].ts.res;
        end
        if (pair_model[port].size() != 0) void'(pair_model[port].pop_front());
        void'(tx_pending[port].pop_front());
        tx_checked++;
      end else if (tx_ret_valid[port] !== 1'b0) begin
        fail($sformatf("cycle %0d port %0d unexpected tx stamp", cycle, port));
      end
      if (!tx_link_up[port])
        while (tx_pending[port].size() != 0 && tx_pending[port][$].captured >= cycle - 2)
        void'(tx_pending[port].pop_back());
    end

    // Pairing queue updates after the pop of this cycle
    for (int port = 0; port < NumPorts; port++) begin
      if (!tx_link_up[port]) pair_model[port].delete();
      else if (tx_info_valid[port]) pair_model[port].push_back(tx_info[port]);
    end

    // Selected FIFO head, then pops and pushes
    head = '{default: '0};
    if (ts_sel_port < NumPorts && fifo_model[ts_sel_tx][ts_sel_port].size() != 0)
      head = fifo_model[ts_sel_tx][ts_sel_port][0];
    if (ts_head !== head.entry || ts_head_res !== head.res)
      fail($sformatf(
           "cycle %0d FIFO %0d/%0d head %h %h expected %h %h",
           cycle,
           ts_sel_tx,
           ts_sel_port,
           ts_head,
           ts_head_res,
           head.entry,
           head.res
           ));
    if (ts_count !== (ts_sel_port < NumPorts ? fifo_model[ts_sel_tx][ts_sel_port].size() : 0))
      fail($sformatf("cycle %0d FIFO %0d/%0d count %0d", cycle, ts_sel_tx, ts_sel_port, ts_count));
    for (int port = 0; port < NumPorts; port++) begin
      if (ts_overflow_rx[port] !== expect_ovf_rx[port] || ts_overflow_tx[port] !== expect_ovf_tx[port])
        fail($sformatf(
             "cycle %0d port %0d overflow %b%b expected %b%b",
             cycle,
             port,
             ts_overflow_tx[port],
             ts_overflow_rx[port],
             expect_ovf_tx[port],
             expect_ovf_rx[port]
             ));
    end
    if (evt_ts_push !== expect_push)
      fail($sformatf("cycle %0d evt_ts_push %b", cycle, evt_ts_push));

    if (ts_pop && ts_sel_port < NumPorts && fifo_model[ts_sel_tx][ts_sel_port].size() != 0) begin
      void'(fifo_model[ts_sel_tx][ts_sel_port].pop_front());
      fifo_pops++;
    end
    pushed_any = 1'b0;
    for (int port = 0; port < NumPorts; port++) begin
      expect_ovf_rx[port] = 1'b0;
      expect_ovf_tx[port] = 1'b0;
      if (rxts_valid[port]) begin
        if (fifo_model[0][port].size() < FifoDepth) begin
          fifo_model[0][port].push_back('{entry: rxts[port], res: rxts_res[port]});
          pushed_any = 1'b1;
          fifo_pushes++;
        end else begin
          expect_ovf_rx[port] = 1'b1;
          overflows++;
        end
      end
      if (tx_push[port]) begin
        if (fifo_model[1][port].size() < FifoDepth) begin
          fifo_model[1][port].push_back(tx_record[port]);
          pushed_any = 1'b1;
          fifo_pushes++;
        end else begin
          expect_ovf_tx[port] = 1'b1;
          overflows++;
        end
      end
    end
    expect_push = pushed_any;

    // Captures of this cycle's events, with the latencies of two cycles before
    for (int port = 0; port < NumPorts; port++) begin
      if (rx_event[port])
        rx_pending[port].push_back(
            '{due: cycle + CaptureDelay, captured: cycle,
            ts: stamp(ref_now, ref_res, last_rx_latency[port], rx_event_lane4[port])});
      if (pre_rx_event[port])
        pre_rx_pending[port].push_back(
            '{due: cycle + CaptureDelay, captured: cycle,
            ts: stamp(ref_now, ref_res, last_rx_latency[port], pre_rx_event_lane4[port])});
      if (tx_event[port] && tx_link_up[port])
        tx_pending[port].push_back('{due: cycle + CaptureDelay, captured: cycle,
                                   ts: stamp(ref_now, ref_res, last_tx_latency[port], 1'b0)});
      last_rx_latency[port] = prev_rx_latency[port];
      prev_rx_latency[port] = cfg_rx_latency[port];
      last_tx_latency[port] = prev_tx_latency[port];
      prev_tx_latency[port] = cfg_tx_latency[port];
    end

    // Injections: the flip lands at this edge and is counted two cycles on
    if (inj_valid && inj_copy != 2'd3 && inj_bit < CountBits) begin
      if (!expect_tmr.exists(cycle + 2)) expect_tmr[cycle+2] = 2'b00;
      expect_tmr[cycle+2][inj_clock] = 1'b1;
      injections[inj_clock]++;
    end

    // This cycle's requests
    rec.inc = cfg_increment;
    rec.set = set_valid;
    rec.add = add_valid && !set_valid;
    rec.set_value = {set_ns, set_frac};
    rec.offset = {add_ns, add_frac};
    history[cycle] = rec;
    if (rec.set || rec.add) steps++;

    // Next time: the increment of IncDelay cycles ago, and a step requested StepDelay - 1 ago
    if (cycle >= StepDelay - 1) apply = history[cycle-(StepDelay-1)];
    else apply = '{inc: IncReset, set: 1'b0, add: 1'b0, set_value: '0, offset: '0};
    if (apply.set) ref_now = apply.set_value;
    else ref_now = ref_now + {32'd0, inc_of(cycle - IncDelay)} + (apply.add ? apply.offset : 96'd0);
    ref_res = ref_res + {32'd0, inc_of(cycle - IncDelay)};

    if (history.exists(cycle - 8)) history.delete(cycle - 8);
    if (expect_tmr.exists(cycle)) expect_tmr.delete(cycle);
    cycle++;
  endtask

  // -----------------------------------------------------------------------------------------------
  // Stimulus, driven at falling edges

  int p_rx_event = 0;
  int p_tx_event = 0;
  int p_info = 0;
  int p_rxts = 0;
  int p_pop = 0;
  int p_inj = 0;
  int p_step = 0;
  int p_inc = 0;
  int p_latency = 0;
  int p_link = 0;
  int credits[NumPorts];
  int total_cycles = 0;

  function automatic bit chance(int percent);
    return $urandom_range(0, 999) < percent;
  endfunction

  function automatic logic [63:0] random_increment();
    case ($urandom_range(
        0, 5
    ))
      0: return 64'hFFFF_FFFF_FFFF_FFFF;
      1: return {32'd0, $urandom()};
      2: return {$urandom(), $urandom()};
      default: return {32'd0, 32'($urandom_range(0, 9)), $urandom()};
    endcase
  endfunction

  function automatic logic [31:0] random_latency();
    case ($urandom_range(
        0, 3
    ))
      0: return 32'h8000_0000 | $urandom();
      1: return 32'h7FFF_FFFF - $urandom_range(0, 3);
      default:
      return 32'($signed($urandom_range(0, 2000)) - 1000) <<< 16 | 32'($urandom_range(0, 65535));
    endcase
  endfunction

  task automatic idle_inputs();
    set_valid = 1'b0;
    add_valid = 1'b0;
    ts_pop    = 1'b0;
    inj_valid = 1'b0;
    for (int port = 0; port < NumPorts; port++) begin
      rx_event[port] = 1'b0;
      pre_rx_event[port] = 1'b0;
      tx_event[port] = 1'b0;
      tx_info_valid[port] = 1'b0;
      rxts_valid[port] = 1'b0;
    end
  endtask

  function automatic ts_entry_t random_entry();
    ts_entry_t entry;
    entry.msg_type = 4'($urandom_range(0, 3));
    entry.seq_id = 16'($urandom());
    entry.stamp = {$urandom(), $urandom(), 16'($urandom())};
    return entry;
  endfunction

  // One cycle of random traffic under the current probabilities
  task automatic random_cycle();
    @(negedge clk);
    idle_inputs();
    if (chance(p_inc)) cfg_increment = random_increment();
    if (chance(p_step)) begin
      set_valid = chance(500);
      add_valid = chance(600);
      set_ns = {$urandom(), $urandom()};
      set_frac = $urandom();
      add_ns = chance(500) ? {32'hFFFF_FFFF, $urandom()} : {$urandom(), $urandom()};
      add_frac = $urandom();
    end
    if (chance(p_inj)) begin
      inj_valid = 1'b1;
      inj_clock = 1'($urandom_range(0, 1));
      inj_copy  = 2'($urandom_range(0, 3));
      inj_bit   = chance(950) ? 7'($urandom_range(0, CountBits - 1)) : 7'($urandom_range(0, 127));
    end
    for (int port = 0; port < NumPorts; port++) begin
      if (chance(p_latency)) cfg_rx_latency[port] = random_latency();
      if (chance(p_latency)) cfg_tx_latency[port] = random_latency();
      if (chance(p_link)) begin
        tx_link_up[port] = !tx_link_up[port];
        credits[port] = 0;
      end
      rx_event[port] = chance(p_rx_event);
      rx_event_lane4[port] = chance(500);
      pre_rx_event[port] = chance(p_rx_event);
      pre_rx_event_lane4[port] = chance(500);
      if (chance(p_info) && credits[port] < PairDepth - CaptureDelay - 1) begin
        tx_info_valid[port] = 1'b1;
        tx_info[port] = '{
            is_ptp: chance(700),
            msg_type: 4'($urandom_range(0, 3)),
            seq_id: 16'($urandom())
        };
        if (tx_link_up[port]) credits[port]++;
      end
      if (chance(p_tx_event) && credits[port] > 0 && tx_link_up[port]) begin
        tx_event[port] = 1'b1;
        credits[port]--;
      end
      if (chance(p_rxts)) begin
        rxts_valid[port] = 1'b1;
        rxts[port] = random_entry();
        rxts_res[port] = {$urandom(), 16'($urandom())};
      end
    end
    ts_pop = chance(p_pop);
    ts_sel_tx = 1'($urandom_range(0, 1));
    ts_sel_port = chance(900) ? PortW'($urandom_range(0, NumPorts - 1)) : PortW'($urandom());
    total_cycles++;
  endtask

  task automatic run_random(int cycles);
    repeat (cycles) random_cycle();
  endtask

  task automatic quiet();
    p_rx_event = 0;
    p_tx_event = 0;
    p_info = 0;
    p_rxts = 0;
    p_pop = 0;
    p_inj = 0;
    p_step = 0;
    p_inc = 0;
    p_latency = 0;
    p_link = 0;
  endtask

  task automatic wait_cycles(int cycles);
    repeat (cycles) begin
      @(negedge clk);
      idle_inputs();
    end
  endtask

  // Push one receive entry into port's FIFO through the ingress side
  task automatic push_rx(int port);
    @(negedge clk);
    idle_inputs();
    rxts_valid[port] = 1'b1;
    rxts[port] = random_entry();
    rxts_res[port] = {$urandom(), 16'($urandom())};
  endtask

  task automatic pop_fifo(bit tx, int port);
    @(negedge clk);
    idle_inputs();
    ts_pop = 1'b1;
    ts_sel_tx = tx;
    ts_sel_port = PortW'(port);
  endtask

  task automatic apply_reset(int low_cycles);
    #($urandom_range(1, 8));
    rst_n = 1'b0;
    repeat (low_cycles) @(negedge clk);
    idle_inputs();
    for (int port = 0; port < NumPorts; port++) credits[port] = 0;
    @(posedge clk);
    #2 rst_n = 1'b1;
  endtask

  // Watchdog
  initial begin
    repeat (MaxCycles) @(posedge clk);
    $fatal(1, "watchdog: test did not finish in %0d cycles", MaxCycles);
  end

  initial begin
    cfg_increment = IncReset;
    set_ns = '0;
    set_frac = '0;
    add_ns = '0;
    add_frac = '0;
    inj_clock = 1'b0;
    inj_copy = '0;
    inj_bit = '0;
    ts_sel_tx = 1'b0;
    ts_sel_port = '0;
    injections = '{0, 0};
    corrections = '{0, 0};
    model_reset();
    for (int port = 0; port < NumPorts; port++) begin
      cfg_rx_latency[port] = '0;
      cfg_tx_latency[port] = '0;
      tx_link_up[port] = 1'b1;
      rx_event_lane4[port] = 1'b0;
      pre_rx_event_lane4[port] = 1'b0;
      tx_info[port] = '0;
      rxts[port] = '0;
      rxts_res[port] = '0;
      credits[port] = 0;
    end
    idle_inputs();
    repeat (4) @(posedge clk);
    #2 rst_n = 1'b1;

    if ($test$plusargs("upsets_only")) begin
      // The gate-level run takes the state upsets alone, around a step and some stamps
      wait_cycles(50);
      step_request(1'b1, 1'b0, {64'h0000_0000_3B9A_C9F0, 32'h8000_0000});
      all_ports_at_once();
      wait_cycles(10);
      state_upsets();
      wait_cycles(20);
      report_and_finish(1'b0);
    end

    // Free run at the reset increment
    wait_cycles(50);

    // Set, positive and negative offsets, near the wrap
    directed_steps();

    // Every port's receive and transmit events in one cycle, with latencies and lane 4
    all_ports_at_once();

    // FIFO order, overflow, pop with push
    fifo_cases();

    // Transmit link down for one cycle while a capture is in flight
    link_cases();

    // Upsets in every copy of both clocks at low and high bits
    upset_sweep();
    state_upsets();

    // Random traffic with everything at once
    quiet();
    p_rx_event = 150;
    p_tx_event = 150;
    p_info = 200;
    p_rxts = 60;
    p_pop = 300;
    p_inj = 80;
    p_step = 10;
    p_inc = 5;
    p_latency = 5;
    run_random(20000);
    p_link = 3;
    run_random(10000);
    p_link = 0;
    for (int port = 0; port < NumPorts; port++) tx_link_up[port] = 1'b1;

    // Reset in mid-traffic, and an access in the first cycle after it
    for (int round = 0; round < 4; round++) begin
      run_random(500 + $urandom_range(0, 300));
      apply_reset($urandom_range(1, 5));
      first_cycle_access();
      run_random(300);
    end

    quiet();
    wait_cycles(20);
    report_and_finish(1'b1);
  end

  task automatic report_and_finish(bit full_run);
    $display("cycles %0d, rx stamps %0d and %0d preemptible, tx stamps %0d, steps %0d",
             total_cycles, rx_checked, pre_rx_checked, tx_checked, steps);
    $display("FIFO pushes %0d, pops %0d, overflows %0d", fifo_pushes, fifo_pops, overflows);
    $display("injections %0d/%0d, corrections counted %0d/%0d", injections[0], injections[1],
             corrections[0], corrections[1]);
    if (injections[0] != corrections[0] || injections[1] != corrections[1])
      fail("correction count differs from injections");
    if (full_run && (rx_checked < 1000 || pre_rx_checked < 1000 || tx_checked < 1000 ||
                     overflows < 10 || steps < 20))
      fail("random traffic too thin");
    if (errors == 0) $display("TEST PASSED");
    else $fatal(1, "TEST FAILED with %0d errors", errors);
    $finish;
  endtask

  task automatic step_request(bit set, bit add, logic [95:0] value);
    @(negedge clk);
    idle_inputs();
    set_valid = set;
    add_valid = add;
    {set_ns, set_frac} = value;
    {add_ns, add_frac} = value;
  endtask

  task automatic directed_steps();
    step_request(1, 0, {64'hFFFF_FFFF_FFFF_FFF0, 32'h8000_0000});
    wait_cycles(20);
    step_request(0, 1, {64'd1000, 32'h4000_0000});
    wait_cycles(3);
    step_request(0, 1, -96'd5);
    wait_cycles(7);
    step_request(0, 1, -{64'd123456789, 32'h1234_5678});
    wait_cycles(1);
    step_request(1, 1, {64'h0000_0000_FFFF_FFFF, 32'hFFFF_FFFF});
    step_request(0, 1, {64'h0, 32'hFFFF_FFFF});
    step_request(0, 1, {64'hFFFF_FFFF_FFFF_FFFF, 32'hFFFF_FFFF});
    wait_cycles(8);

    // Increments that carry through every word, back to back with steps
    @(negedge clk);
    cfg_increment = 64'hFFFF_FFFF_FFFF_FFFF;
    step_request(0, 1, {64'h1, 32'h1});
    @(negedge clk);
    cfg_increment = 64'h0000_0000_0000_0001;
    step_request(1, 0, {64'h0000_0001_FFFF_FFFF, 32'hFFFF_FFFF});
    wait_cycles(12);
    cfg_increment = 64'hFFFF_FFFF_8000_0000;
    wait_cycles(40);

    // Two carries owed to one word at once, under an all-ones increment
    cfg_increment = 64'hFFFF_FFFF_FFFF_FFFF;
    wait_cycles(4);
    step_request(1, 0, {64'h0000_0005_FFFF_FFFF, 32'h0000_0010});
    wait_cycles(12);
    @(negedge clk);
    cfg_increment = 64'h0000_0000_FFFF_FFFF;
    @(negedge clk);
    cfg_increment = 64'hFFFF_FFFF_FFFF_FFFF;
    wait_cycles(12);
    step_request(0, 1, {64'h0000_0001_0000_0000, 32'h0000_0000});
    wait_cycles(12);
    cfg_increment = IncReset;
    wait_cycles(10);

    // Offset whose fraction carry runs through the whole low ns word
    step_request(0, 1, {64'h0000_0000_FFFF_FFFE, 32'h2000_0000});
    wait_cycles(6);
    step_request(0, 1, {64'hFFFF_FFFF_FFFF_FFFE, 32'h2000_0000});
    wait_cycles(10);
  endtask

  // Latencies around the lane-4 sum's sign change and the extremes
  localparam logic [31:0] EdgeLatency[NumPorts] = '{
      32'hFFFC_CCCD,
      32'hFFFC_CCCC,
      32'hFFFF_0000,
      32'hFFFF_FFFF,
      32'h7FFF_FFFF,
      32'h8000_0000,
      32'h0000_0000,
      32'hFFFC_CCCE
  };

  task automatic all_ports_at_once();
    for (int round = 0; round < 6; round++) begin
      @(negedge clk);
      idle_inputs();
      for (int port = 0; port < NumPorts; port++) begin
        cfg_rx_latency[port] = round < 2 ? EdgeLatency[port] : random_latency();
        cfg_tx_latency[port] = random_latency();
        tx_info_valid[port] = 1'b1;
        tx_info[port] = '{is_ptp: 1'b1, msg_type: 4'(port % 4), seq_id: 16'(round * 16 + port)};
      end
      @(negedge clk);
      idle_inputs();
      for (int port = 0; port < NumPorts; port++) begin
        rx_event[port] = 1'b1;
        rx_event_lane4[port] = 1'((port + round) % 2);
        pre_rx_event[port] = 1'b1;
        pre_rx_event_lane4[port] = 1'((port + round + 1) % 2);
        tx_event[port] = 1'b1;
      end
      wait_cycles(4);
      for (int port = 0; port < NumPorts; port++) begin
        pop_fifo(1, port);
      end
    end
  endtask

  task automatic fifo_cases();
    // Order and overflow: five pushes into four places
    for (int i = 0; i < FifoDepth + 1; i++) push_rx(3);
    wait_cycles(2);
    // Full: a pop with a push in the same cycle takes the freed place
    @(negedge clk);
    idle_inputs();
    rxts_valid[3] = 1'b1;
    rxts[3] = random_entry();
    rxts_res[3] = 48'h1234_5678_9ABC;
    ts_pop = 1'b1;
    ts_sel_tx = 1'b0;
    ts_sel_port = 3;
    for (int i = 0; i < FifoDepth + 1; i++) pop_fifo(0, 3);
    // Empty: a pop with a push keeps the pushed entry
    @(negedge clk);
    idle_inputs();
    rxts_valid[5] = 1'b1;
    rxts[5] = random_entry();
    ts_pop = 1'b1;
    ts_sel_tx = 1'b0;
    ts_sel_port = 5;
    wait_cycles(2);
    pop_fifo(0, 5);
    // Pops of other and absent ports leave port 3 alone
    push_rx(3);
    pop_fifo(1, 3);
    pop_fifo(0, 4);
    @(negedge clk);
    idle_inputs();
    ts_sel_port = PortW'(NumPorts - 1);
    pop_fifo(0, 3);
    wait_cycles(3);
  endtask

  task automatic link_cases();
    for (int drop_at = 0; drop_at < 4; drop_at++) begin
      @(negedge clk);
      idle_inputs();
      tx_info_valid[6] = 1'b1;
      tx_info[6] = '{is_ptp: 1'b1, msg_type: 4'd3, seq_id: 16'(drop_at)};
      tx_event[6] = 1'b1;
      for (int i = 0; i < 4; i++) begin
        @(negedge clk);
        idle_inputs();
        tx_link_up[6] = i != drop_at;
      end
      @(negedge clk);
      idle_inputs();
      tx_link_up[6] = 1'b1;
      wait_cycles(3);
      pop_fifo(1, 6);
    end
  endtask

  task automatic upset_sweep();
    for (int clock = 0; clock < 2; clock++) begin
      for (int copy = 0; copy < 3; copy++) begin
        for (int bit_index = 0; bit_index < CountBits; bit_index += 1 + (bit_index % 5)) begin
          @(negedge clk);
          idle_inputs();
          inj_valid = 1'b1;
          inj_clock = 1'(clock);
          inj_copy  = 2'(copy);
          inj_bit   = 7'(bit_index);
        end
      end
    end
    wait_cycles(4);
  endtask

  // Upset of one count flop, deposited on a falling edge so that exactly one rising edge samples
  // it. It reaches the copy's register directly, not through the injection input. A netlist has no
  // state vector, so its wrapper forces every flop of the bit for that one cycle.
  task automatic state_flip(int clock, int copy, int bit_index);
    @(negedge clk);
    idle_inputs();
    state_upset[clock] = 1'b1;
`ifdef MTS_NETLIST
    u_dut.upset(clock * 3 + copy, bit_index);
`else
    case (clock * 3 + copy)
      0: u_dut.gen_clock[0].gen_copy[0].u_copy.state[bit_index] =
          ~u_dut.gen_clock[0].gen_copy[0].u_copy.state[bit_index];
      1: u_dut.gen_clock[0].gen_copy[1].u_copy.state[bit_index] =
          ~u_dut.gen_clock[0].gen_copy[1].u_copy.state[bit_index];
      2: u_dut.gen_clock[0].gen_copy[2].u_copy.state[bit_index] =
          ~u_dut.gen_clock[0].gen_copy[2].u_copy.state[bit_index];
      3: u_dut.gen_clock[1].gen_copy[0].u_copy.state[bit_index] =
          ~u_dut.gen_clock[1].gen_copy[0].u_copy.state[bit_index];
      4: u_dut.gen_clock[1].gen_copy[1].u_copy.state[bit_index] =
          ~u_dut.gen_clock[1].gen_copy[1].u_copy.state[bit_index];
      default: u_dut.gen_clock[1].gen_copy[2].u_copy.state[bit_index] =
          ~u_dut.gen_clock[1].gen_copy[2].u_copy.state[bit_index];
    endcase
`endif
  endtask

  // State upsets in every copy of both clocks, with time and stamps checked throughout. The RTL
  // run takes a spread of bits, the netlist every bit that its wrapper lists.
  task automatic state_upsets();
`ifdef MTS_NETLIST
    for (int site = 0; site < u_dut.UpsetSites; site++) begin
      state_flip(u_dut.site_copy(site) / 3, u_dut.site_copy(site) % 3, u_dut.site_bit(site));
      wait_cycles($urandom_range(1, 3));
    end
`else
    for (int clock = 0; clock < 2; clock++) begin
      for (int copy = 0; copy < 3; copy++) begin
        for (int bit_index = copy; bit_index < CountBits; bit_index += 3 + (bit_index % 4)) begin
          state_flip(clock, copy, bit_index);
          wait_cycles($urandom_range(1, 3));
        end
      end
    end
`endif
    wait_cycles(4);
  endtask

  task automatic first_cycle_access();
    @(negedge clk);
    idle_inputs();
    set_valid = 1'b1;
    {set_ns, set_frac} = {$urandom(), $urandom(), $urandom()};
    rx_event[0] = 1'b1;
    rx_event[NumPorts-1] = 1'b1;
    rxts_valid[1] = 1'b1;
    rxts[1] = random_entry();
    ts_pop = 1'b1;
    ts_sel_tx = 1'b0;
    ts_sel_port = 1;
    tx_info_valid[2] = 1'b1;
    tx_info[2] = '{is_ptp: 1'b1, msg_type: 4'd1, seq_id: 16'hBEEF};
    tx_event[2] = 1'b1;
    credits[2] = 0;
    inj_valid = 1'b1;
    inj_clock = 1'b1;
    inj_copy = 2'd2;
    inj_bit = 7'd40;
  endtask

endmodule
