// Time base: PTP time and residence clock in TMR, timestamp capture and timestamp FIFOs.
//
// Both clocks are counts in carry-save form, each held in three mts_time_copy instances. One
// registered stage after a fourth voter resolves the pending carries, so the time outputs always
// show a single count of a single cycle. A set or offset add is registered, summed by words and
// resolved in three stages, then reaches every copy in the same cycle, and the increment is
// delayed to match. Each port and direction has its own capture pipeline, and transmit stamps are
// paired in order with the egress information to fill the transmit timestamp FIFOs. Each transmit
// stream of a port has its own capture and pairing, and their stamps share the port's FIFO. The
// receive event of each stream has its own capture as well.
module mts_ptp_clock
  import mts_pkg::*;
  import mts_ptp_pkg::*;
#(
    parameter int unsigned NUM_PORTS  = BusNumPorts,
    // Frames between the egress write and the transmit commit event
    parameter int unsigned PAIR_DEPTH = 8
) (
    input logic clk,
    /* verilator lint_off SYNCASYNCNET */
    // The assertions' disable iff reads the reset as well, never a flop.
    input logic rst_n,
    /* verilator lint_on SYNCASYNCNET */

    // Time from the register block
    input  logic [IncrementW-1:0] cfg_increment,
    input  logic                  set_valid,
    input  logic [   TimeNsW-1:0] set_ns,
    input  logic [ TimeFracW-1:0] set_frac,
    input  logic                  add_valid,
    input  logic [   TimeNsW-1:0] add_ns,
    input  logic [ TimeFracW-1:0] add_frac,
    output logic [   TimeNsW-1:0] now_ns,
    output logic [ TimeFracW-1:0] now_frac,
    output logic [   TimeNsW-1:0] res_ns,
    output logic [ TimeFracW-1:0] res_frac,
    output logic                  time_step,

    // Receive events
    input  logic               rx_event      [NUM_PORTS],
    input  logic               rx_event_lane4[NUM_PORTS],
    input  logic        [31:0] cfg_rx_latency[NUM_PORTS],
    output logic               rx_ts_valid   [NUM_PORTS],
    output ts_capture_t        rx_ts         [NUM_PORTS],

    // Receive events of the preemptible stream of each port
    input  logic        pre_rx_event      [NUM_PORTS],
    input  logic        pre_rx_event_lane4[NUM_PORTS],
    output logic        pre_rx_ts_valid   [NUM_PORTS],
    output ts_capture_t pre_rx_ts         [NUM_PORTS],

    // Transmit events and egress information
    input  logic                         tx_link_up    [NUM_PORTS],
    input  logic                         tx_event      [NUM_PORTS],
    input  logic         [         31:0] cfg_tx_latency[NUM_PORTS],
    output logic                         tx_ret_valid  [NUM_PORTS],
    output logic         [ResStampW-1:0] tx_ret_stamp  [NUM_PORTS],
    input  logic                         tx_info_valid [NUM_PORTS],
    input  tx_ptp_info_t                 tx_info       [NUM_PORTS],

    // The same for the preemptible stream of each port
    input  logic                         pre_tx_event     [NUM_PORTS],
    output logic                         pre_tx_ret_valid [NUM_PORTS],
    output logic         [ResStampW-1:0] pre_tx_ret_stamp [NUM_PORTS],
    input  logic                         pre_tx_info_valid[NUM_PORTS],
    input  tx_ptp_info_t                 pre_tx_info      [NUM_PORTS],

    // Receive timestamp FIFO pushes from the ingress ports
    input logic                      rxts_valid[NUM_PORTS],
    input ts_entry_t                 rxts      [NUM_PORTS],
    input logic      [ResStampW-1:0] rxts_res  [NUM_PORTS],

    // Timestamp FIFO access; head and count are those of the selected FIFO in the same cycle
    input  logic                      ts_pop,
    input  logic                      ts_sel_tx,
    input  logic      [    PortW-1:0] ts_sel_port,
    output ts_entry_t                 ts_head,
    output logic      [ResStampW-1:0] ts_head_res,
    output logic      [ TsCountW-1:0] ts_count,
    output logic                      ts_overflow_rx[NUM_PORTS],
    output logic                      ts_overflow_tx[NUM_PORTS],
    output logic                      evt_ts_push,

    // TMR error injection: clock 0 the PTP time, 1 the residence clock
    input  logic       inj_valid,
    input  logic       inj_clock,
    input  logic [1:0] inj_copy,
    input  logic [6:0] inj_bit,
    output logic [1:0] evt_tmr_correct
);

  localparam int unsigned NumClocks = 2;
  localparam int unsigned ClockPtp = 0;
  localparam int unsigned ClockResidence = 1;
  localparam int unsigned PairCountW = $clog2(PAIR_DEPTH + 1);

  // ---------------------------------------------------------------------------------------------
  // Increment and steps

  // The increment reaches the counts three cycles late, in step with the offset sum
  logic [           2:0][IncrementW-1:0] increment_delay;
  logic [IncrementW-1:0]                 increment;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) increment_delay <= {3{IncrementReset}};
    else increment_delay <= {increment_delay[1:0], cfg_increment};
  end

  assign increment = increment_delay[2];

  // Step strobes, one per copy, so an upset of a strobe reaches one copy only
  logic [2:0] set_request;
  logic [2:0] add_request;
  logic [2:0] set_early;
  logic [2:0] add_early;
  logic [2:0] step_set;
  logic [2:0] step_add;
  logic       step_applied;
  logic       step_voted;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      set_request  <= '0;
      add_request  <= '0;
      set_early    <= '0;
      add_early    <= '0;
      step_set     <= '0;
      step_add     <= '0;
      step_applied <= 1'b0;
      time_step    <= 1'b0;
    end else begin
      set_request  <= {3{set_valid}};
      add_request  <= {3{add_valid}};
      set_early    <= set_request;
      add_early    <= add_request;
      step_set     <= set_early;
      step_add     <= add_early;
      step_applied <= step_voted;
      time_step    <= step_applied;
    end
  end

  assign step_voted = (step_set[0] || step_add[0]) && (step_set[1] || step_add[1])
      || (step_set[0] || step_add[0]) && (step_set[2] || step_add[2])
      || (step_set[1] || step_add[1]) && (step_set[2] || step_add[2]);

  // Step value: the set time, or the offset plus the increment of the apply cycle. The request is
  // registered as it arrives, summed word by word, and its carries are resolved a stage later.
  logic       [TimeW-1:0] request_value;
  word_sums_t             early_sums;
  logic       [TimeW-1:0] step_value;

  always_ff @(posedge clk) begin
    if (set_valid) request_value <= {set_ns, set_frac};
    else if (add_valid) request_value <= {add_ns, add_frac};
  end

  always_ff @(posedge clk) begin
    if (set_request[0]) early_sums <= '{carry: '0, value: request_value};
    else if (add_request[0]) early_sums <= add_words(request_value, TimeW'(increment_delay[0]));
  end

  always_ff @(posedge clk) begin
    if (set_early[0] || add_early[0]) begin
      step_value <= resolve_words(early_sums.value, {early_sums.carry[TimeWords-2:0], 1'b0});
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Triplicated counts

  logic        [NumClocks-1:0][2:0][TimeCountW-1:0] flip;
  logic        [NumClocks-1:0][2:0][TimeCountW-1:0] copies;
  logic        [NumClocks-1:0][2:0]                 mismatch;
  time_count_t [NumClocks-1:0]                      voted;

  for (genvar clock = 0; clock < NumClocks; clock++) begin : gen_clock
    for (genvar copy = 0; copy < 3; copy++) begin : gen_copy
      assign flip[clock][copy] = inj_valid && inj_clock == 1'(clock) && inj_copy == 2'(copy)
          && inj_bit < 7'(TimeCountW) ? TimeCountW'(1) << inj_bit : '0;

      mts_time_copy #(
          .STEP       (clock == ClockPtp),
          .RESET_VALUE(TimeCountW'(IncrementReset))
      ) u_copy (
          .clk       (clk),
          .rst_n     (rst_n),
          .increment (increment),
          .step_set  (clock == ClockPtp && step_set[copy]),
          .step_add  (clock == ClockPtp && step_add[copy]),
          .step_value(step_value),
          .flip      (flip[clock][copy]),
          .copies    (copies[clock]),
          .state     (copies[clock][copy]),
          .mismatch  (mismatch[clock][copy])
      );
    end

    // Output voter
    mts_tmr_vote #(
        .WIDTH(TimeCountW)
    ) u_out_vote (
        .a    (copies[clock][0]),
        .b    (copies[clock][1]),
        .c    (copies[clock][2]),
        .voted(voted[clock])
    );
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) evt_tmr_correct <= '0;
    else evt_tmr_correct <= {|mismatch[ClockResidence], |mismatch[ClockPtp]};
  end

  // ---------------------------------------------------------------------------------------------
  // Resolved time

  // The counts reset to one increment, so the resolved time reads 0 in the first cycle after
  // reset and then steps by the increment.
  function automatic logic [TimeW-1:0] resolve(input time_count_t count);
    return resolve_words(count.value, {count.carry, 1'b0});
  endfunction

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      {now_ns, now_frac} <= '0;
      {res_ns, res_frac} <= '0;
    end else begin
      {now_ns, now_frac} <= resolve(voted[ClockPtp]);
      {res_ns, res_frac} <= resolve(voted[ClockResidence]);
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Captures

  ptp_stamp_t                 ptp_now;
  logic       [ResStampW-1:0] res_now;

  // Events are registered before their first add, so they take the time of the cycle before
  always_ff @(posedge clk) begin
    ptp_now <= {now_ns, now_frac[TimeFracW-1-:StampFracW]};
    res_now <= {res_ns[31:0], res_frac[TimeFracW-1-:StampFracW]};
  end

  logic                        tx_ts_valid     [NUM_PORTS];
  logic                        pair_overflow   [NUM_PORTS];
  ts_record_t                  tx_record_in    [NUM_PORTS];
  logic                        push_meet       [NUM_PORTS];
  logic                        pre_ts_valid    [NUM_PORTS];
  logic       [PairCountW-1:0] pre_pair_count  [NUM_PORTS];
  logic       [PairCountW-1:0] pair_count      [NUM_PORTS];
  logic                        rx_push_overflow[NUM_PORTS];
  logic                        tx_push_overflow[NUM_PORTS];
  logic                        tx_push         [NUM_PORTS];
  ts_record_t                  rx_head         [NUM_PORTS];
  ts_record_t                  tx_head         [NUM_PORTS];
  logic       [  TsCountW-1:0] rx_count        [NUM_PORTS];
  logic       [  TsCountW-1:0] tx_count        [NUM_PORTS];
  logic       [ NUM_PORTS-1:0] pushed;

  for (genvar port = 0; port < NUM_PORTS; port++) begin : gen_port
    // Latencies of two cycles before the event, so the lane-4 sum has a stage for its carries
    logic       [        31:0] rx_latency_input;
    logic       [        31:0] tx_latency_input;
    logic       [        31:0] rx_latency_early;
    logic       [        31:0] tx_latency_early;
    word_sums_t                lane4_sums;
    /* verilator lint_off UNUSEDSIGNAL */
    // Only the low 33 bits of the lane-4 sum are used
    logic       [   TimeW-1:0] lane4_sum;
    /* verilator lint_on UNUSEDSIGNAL */
    logic       [LatencyW-1:0] rx_latency;
    logic       [LatencyW-1:0] rx_latency_lane4;
    logic       [LatencyW-1:0] tx_latency;

    assign lane4_sum = resolve_words(lane4_sums.value, {lane4_sums.carry[TimeWords-2:0], 1'b0});

    // The sign of the 33-bit sum is the input's sign flipped by the carry out of bit 31
    always_ff @(posedge clk) begin
      rx_latency_input <= cfg_rx_latency[port];
      tx_latency_input <= cfg_tx_latency[port];
      rx_latency_early <= rx_latency_input;
      tx_latency_early <= tx_latency_input;
      lane4_sums       <= add_words(TimeW'(rx_latency_input), TimeW'(Lane4Correction));
      rx_latency       <= {rx_latency_early[31], rx_latency_early};
      rx_latency_lane4 <= {rx_latency_early[31] ^ lane4_sum[32], lane4_sum[31:0]};
      tx_latency       <= {tx_latency_early[31], tx_latency_early};
    end

    // Receive stamp
    mts_ts_capture u_rx_capture (
        .clk          (clk),
        .rst_n        (rst_n),
        .enable       (1'b1),
        .event_valid  (rx_event[port]),
        .event_lane4  (rx_event_lane4[port]),
        .latency      (rx_latency),
        .latency_lane4(rx_latency_lane4),
        .ptp_now      (ptp_now),
        .res_now      (res_now),
        .ts_valid     (rx_ts_valid[port]),
        .ts           (rx_ts[port])
    );

    // Receive stamp of the preemptible stream, with the same latencies
    mts_ts_capture u_pre_rx_capture (
        .clk          (clk),
        .rst_n        (rst_n),
        .enable       (1'b1),
        .event_valid  (pre_rx_event[port]),
        .event_lane4  (pre_rx_event_lane4[port]),
        .latency      (rx_latency),
        .latency_lane4(rx_latency_lane4),
        .ptp_now      (ptp_now),
        .res_now      (res_now),
        .ts_valid     (pre_rx_ts_valid[port]),
        .ts           (pre_rx_ts[port])
    );

    // Transmit stamps of both streams, each paired in order with its own egress information and
    // dropped with its frame when the link goes down
    logic                          stream_event     [NumStreamsPerPort];
    logic                          stream_info_valid[NumStreamsPerPort];
    tx_ptp_info_t                  stream_info      [NumStreamsPerPort];
    logic                          stream_ts_valid  [NumStreamsPerPort];
    ts_capture_t                   stream_ts        [NumStreamsPerPort];
    logic                          stream_overflow  [NumStreamsPerPort];
    tx_ptp_info_t                  stream_head      [NumStreamsPerPort];
    logic         [PairCountW-1:0] stream_count     [NumStreamsPerPort];
    logic                          stream_push      [NumStreamsPerPort];

    assign stream_event[StreamExpress] = tx_event[port];
    assign stream_event[StreamPreemptible] = pre_tx_event[port];
    assign stream_info_valid[StreamExpress] = tx_info_valid[port];
    assign stream_info_valid[StreamPreemptible] = pre_tx_info_valid[port];
    assign stream_info[StreamExpress] = tx_info[port];
    assign stream_info[StreamPreemptible] = pre_tx_info[port];

    for (genvar stream = 0; stream < NumStreamsPerPort; stream++) begin : gen_stream
      mts_ts_capture u_tx_capture (
          .clk          (clk),
          .rst_n        (rst_n),
          .enable       (tx_link_up[port]),
          .event_valid  (stream_event[stream]),
          .event_lane4  (1'b0),
          .latency      (tx_latency),
          .latency_lane4(tx_latency),
          .ptp_now      (ptp_now),
          .res_now      (res_now),
          .ts_valid     (stream_ts_valid[stream]),
          .ts           (stream_ts[stream])
      );

      // Egress information waits here for its commit event
      mts_ts_fifo #(
          .WIDTH($bits(tx_ptp_info_t)),
          .DEPTH(PAIR_DEPTH)
      ) u_pair (
          .clk      (clk),
          .rst_n    (rst_n),
          .clear    (!tx_link_up[port]),
          .push     (stream_info_valid[stream]),
          .push_data(stream_info[stream]),
          .overflow (stream_overflow[stream]),
          .pop      (stream_ts_valid[stream]),
          .head     (stream_head[stream]),
          .count    (stream_count[stream])
      );

      assign stream_push[stream] = stream_ts_valid[stream] && stream_count[stream] != '0 &&
          stream_head[stream].is_ptp;
    end

    assign tx_ts_valid[port] = stream_ts_valid[StreamExpress];
    assign tx_ret_valid[port] = stream_ts_valid[StreamExpress];
    assign tx_ret_stamp[port] = stream_ts[StreamExpress].res;
    assign pre_tx_ret_valid[port] = stream_ts_valid[StreamPreemptible];
    assign pre_tx_ret_stamp[port] = stream_ts[StreamPreemptible].res;
    assign pair_overflow[port] = stream_overflow[StreamExpress] ||
        stream_overflow[StreamPreemptible];
    assign pair_count[port] = stream_count[StreamExpress];
    assign pre_ts_valid[port] = stream_ts_valid[StreamPreemptible];
    assign pre_pair_count[port] = stream_count[StreamPreemptible];

    // Both streams' entries enter the FIFO in capture order, express first in a tie. A
    // preemptible entry that meets an express one waits a cycle, and commit events of one stream
    // are far more than a cycle apart, so it never meets a second one.
    ts_record_t express_record;
    ts_record_t pre_record;
    ts_record_t held_record;
    logic       held_valid;

    assign express_record.entry.msg_type = stream_head[StreamExpress].msg_type;
    assign express_record.entry.seq_id = stream_head[StreamExpress].seq_id;
    assign express_record.entry.stamp = stream_ts[StreamExpress].ptp;
    assign express_record.res = stream_ts[StreamExpress].res;
    assign pre_record.entry.msg_type = stream_head[StreamPreemptible].msg_type;
    assign pre_record.entry.seq_id = stream_head[StreamPreemptible].seq_id;
    assign pre_record.entry.stamp = stream_ts[StreamPreemptible].ptp;
    assign pre_record.res = stream_ts[StreamPreemptible].res;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) held_valid <= 1'b0;
      else
        held_valid <= stream_push[StreamPreemptible] && (stream_push[StreamExpress] || held_valid);
    end

    always_ff @(posedge clk) begin
      if (stream_push[StreamPreemptible]) held_record <= pre_record;
    end

    assign tx_push[port] = held_valid || stream_push[StreamExpress] ||
        stream_push[StreamPreemptible];
    assign tx_record_in[port] = held_valid ? held_record :
        stream_push[StreamExpress] ? express_record : pre_record;
    assign push_meet[port] = held_valid && (stream_push[StreamExpress] ||
        stream_push[StreamPreemptible]);

    // Timestamp FIFOs
    ts_record_t rx_record;
    ts_record_t tx_record;
    logic       rx_pop;
    logic       tx_pop;

    assign rx_record.entry = rxts[port];
    assign rx_record.res = rxts_res[port];
    assign tx_record = tx_record_in[port];

    assign rx_pop = ts_pop && !ts_sel_tx && ts_sel_port == PortW'(port);
    assign tx_pop = ts_pop && ts_sel_tx && ts_sel_port == PortW'(port);

    mts_ts_fifo #(
        .WIDTH($bits(ts_record_t)),
        .DEPTH(TsFifoDepth)
    ) u_rx_fifo (
        .clk      (clk),
        .rst_n    (rst_n),
        .clear    (1'b0),
        .push     (rxts_valid[port]),
        .push_data(rx_record),
        .overflow (rx_push_overflow[port]),
        .pop      (rx_pop),
        .head     (rx_head[port]),
        .count    (rx_count[port])
    );

    mts_ts_fifo #(
        .WIDTH($bits(ts_record_t)),
        .DEPTH(TsFifoDepth)
    ) u_tx_fifo (
        .clk      (clk),
        .rst_n    (rst_n),
        .clear    (1'b0),
        .push     (tx_push[port]),
        .push_data(tx_record),
        .overflow (tx_push_overflow[port]),
        .pop      (tx_pop),
        .head     (tx_head[port]),
        .count    (tx_count[port])
    );

    assign pushed[port] = rxts_valid[port] && !rx_push_overflow[port]
        || tx_push[port] && !tx_push_overflow[port];

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        ts_overflow_rx[port] <= 1'b0;
        ts_overflow_tx[port] <= 1'b0;
      end else begin
        ts_overflow_rx[port] <= rx_push_overflow[port];
        ts_overflow_tx[port] <= tx_push_overflow[port];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) evt_ts_push <= 1'b0;
    else evt_ts_push <= |pushed;
  end

  // Selected FIFO
  ts_record_t selected;

  always_comb begin
    selected = '0;
    ts_count = '0;
    for (int port = 0; port < NUM_PORTS; port++) begin
      if (ts_sel_port == PortW'(port)) begin
        selected = ts_sel_tx ? tx_head[port] : rx_head[port];
        ts_count = ts_sel_tx ? tx_count[port] : rx_count[port];
      end
    end
  end

  assign ts_head     = selected.entry;
  assign ts_head_res = selected.res;

`ifndef SYNTHESIS
  // Voters: a disagreement is gone one cycle later unless a new upset was injected
  for (genvar clock = 0; clock < NumClocks; clock++) begin : gen_vote_check
    property p_disagreement_corrected;
      @(posedge clk) disable iff (!rst_n)
          |mismatch[clock] && !(inj_valid && inj_clock == 1'(clock)) |=> !(|mismatch[clock]);
    endproperty

    a_disagreement_corrected :
    assert property (p_disagreement_corrected)
    else $error("clock %0d copies still disagree a cycle after an upset", clock);
  end

  // Pairing queues: every commit event finds its information, and the queue never overflows
  for (genvar port = 0; port < NUM_PORTS; port++) begin : gen_pair_check
    property p_pair_no_underflow;
      @(posedge clk) disable iff (!rst_n) tx_ts_valid[port] |-> pair_count[port] != '0;
    endproperty

    property p_pre_pair_no_underflow;
      @(posedge clk) disable iff (!rst_n) pre_ts_valid[port] |-> pre_pair_count[port] != '0;
    endproperty

    property p_push_no_meet;
      @(posedge clk) disable iff (!rst_n) !push_meet[port];
    endproperty

    property p_pair_no_overflow;
      @(posedge clk) disable iff (!rst_n) tx_link_up[port] |-> !pair_overflow[port];
    endproperty

    a_pair_no_underflow :
    assert property (p_pair_no_underflow)
    else $error("port %0d transmit event without egress information", port);
    a_pre_pair_no_underflow :
    assert property (p_pre_pair_no_underflow)
    else $error("port %0d preemptible transmit event without egress information", port);
    a_push_no_meet :
    assert property (p_push_no_meet)
    else $error("port %0d held preemptible stamp met a further one", port);
    a_pair_no_overflow :
    assert property (p_pair_no_overflow)
    else $error("port %0d transmit pairing queue overflow", port);
  end
`endif

endmodule
