// Statistics counters of the register block. Events are decoded into per-counter increments and
// registered once, then every counter adds its increment in the next cycle, so a read sampled in
// the cycle of a count returns the value before it. Copies left in the queues by a flush clear take
// one more cycle, because their sums are registered per port before the total. Every counter adds
// in 16-bit pieces, each piece taking the carry of the one below a cycle late, and a read adds the
// pending carries back in, so a counter always reads as the sum of every increment it has taken.
module mts_csr_counters
  import mts_pkg::*;
  import mts_csr_pkg::*;
#(
    parameter int unsigned NUM_PORTS = BusNumPorts
) (
    input logic clk,
    /* verilator lint_off SYNCASYNCNET */
    // The assertions' disable iff reads the reset as well, never a flop.
    input logic rst_n,
    /* verilator lint_on SYNCASYNCNET */

    // Admission, one event per ended frame
    input logic                        adm_evt_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    // Copies are counted where they leave or at the clear, so the copy mask is not used here.
    input admit_event_t                adm_evt,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic         [     TcW-1:0] adm_evt_tc,
    input logic         [MaxPorts-1:0] adm_evt_refused,

    // Egress, per port
    input logic evt_tx_frame        [NUM_PORTS],
    input logic evt_tx_link_down    [NUM_PORTS],
    input logic evt_tx_uncorrectable[NUM_PORTS],
    input logic evt_tx_flush        [NUM_PORTS],

    // Copies left in the queues when a flush clears them
    input logic                 flush_clear,
    input logic [QueueCntW-1:0] queue_held [NUM_PORTS][NumTc],
    input logic                 evt_flush,

    // Protection
    input logic [NumRams-1:0] evt_ecc_single,
    input logic [NumRams-1:0] evt_ecc_double,
    input logic [        1:0] evt_tmr_clock,
    input logic               evt_tmr_gcl,
    input logic               evt_tmr_gate  [NUM_PORTS],

    // MAC merge sublayer: counter pulses and the voted gate hold of each port
    input mts_mac_pkg::mm_count_t mm_count [NUM_PORTS],
    input logic                   gate_hold[NUM_PORTS],

    // Read port: group words from registers loaded one cycle after the address, side effect with
    // rd_done
    input  logic        rd_done,
    input  logic [15:0] rd_addr,
    output logic [31:0] port_count_data,
    output logic [31:0] queue_drop_data,
    output logic [31:0] global_count_data
);

  localparam int unsigned FlushPortW = QueueCntW + $clog2(NumTc) + 1;
  localparam int unsigned FlushTotalW = FlushPortW + $clog2(MaxPorts) + 1;

  // ---------------------------------------------------------------------------------------------
  // Event stage

  logic [          LenW-1:0] adm_length;
  logic                      tx_frame         [NUM_PORTS];
  logic                      tx_link_down     [NUM_PORTS];
  logic                      tx_uncorrectable [NUM_PORTS];
  logic                      tmr_gate         [NUM_PORTS];
  logic [       NumRams-1:0] ecc_single;
  logic [       NumRams-1:0] ecc_double;
  logic [               1:0] tmr_clock;
  logic                      tmr_gcl;
  logic                      flush_done;
  logic                      rx_event         [NUM_PORTS];
  logic [NumDropReasons-1:0] drop_event       [NUM_PORTS];
  logic [         NumTc-1:0] queue_event      [NUM_PORTS];
  logic [               1:0] flush_events     [NUM_PORTS];
  logic [           PortW:0] lost_events;
  logic                      clear_valid;
  logic [    FlushPortW-1:0] clear_sum        [NUM_PORTS];
  logic [    FlushPortW-1:0] flushed          [NUM_PORTS];
  logic [   FlushTotalW-1:0] flushed_total;

  // Decoded admission and flush events
  logic [NumDropReasons-1:0] drop_event_next  [NUM_PORTS];
  logic [           PortW:0] lost_events_next;

  always_comb begin
    lost_events_next = (PortW + 1)'(adm_evt_valid && adm_evt.drop == DropFlush);
    for (int port = 0; port < int'(NUM_PORTS); port++) begin
      for (int reason = 0; reason < int'(NumDropReasons); reason++) begin
        drop_event_next[port][reason] = adm_evt_valid && adm_evt.port == PortW'(port)
            && adm_evt.drop == drop_reason_e'(reason) && reason != int'(DropNone);
      end
      lost_events_next = lost_events_next + (PortW + 1)'(evt_tx_flush[port]);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      adm_length  <= '0;
      ecc_single  <= '0;
      ecc_double  <= '0;
      tmr_clock   <= '0;
      tmr_gcl     <= 1'b0;
      flush_done  <= 1'b0;
      lost_events <= '0;
      for (int port = 0; port < int'(NUM_PORTS); port++) begin
        rx_event[port]         <= 1'b0;
        drop_event[port]       <= '0;
        queue_event[port]      <= '0;
        flush_events[port]     <= '0;
        tx_frame[port]         <= 1'b0;
        tx_link_down[port]     <= 1'b0;
        tx_uncorrectable[port] <= 1'b0;
        tmr_gate[port]         <= 1'b0;
      end
    end else begin
      if (adm_evt_valid) adm_length <= adm_evt.length;
      ecc_single <= evt_ecc_single;
      ecc_double <= evt_ecc_double;
      tmr_clock  <= evt_tmr_clock;
      tmr_gcl    <= evt_tmr_gcl;
      flush_done <= evt_flush;
      lost_events <= lost_events_next;
      for (int port = 0; port < int'(NUM_PORTS); port++) begin
        rx_event[port]   <= adm_evt_valid && adm_evt.port == PortW'(port);
        drop_event[port] <= drop_event_next[port];
        for (int tc = 0; tc < int'(NumTc); tc++) begin
          queue_event[port][tc] <= adm_evt_valid && adm_evt_tc == TcW'(tc) && adm_evt_refused[port];
        end
        flush_events[port] <= 2'(drop_event_next[port][int'(DropFlush)]) + 2'(evt_tx_flush[port]);
        tx_frame[port] <= evt_tx_frame[port];
        tx_link_down[port] <= evt_tx_link_down[port];
        tx_uncorrectable[port] <= evt_tx_uncorrectable[port];
        tmr_gate[port] <= evt_tmr_gate[port];
      end
    end
  end

  // Copies left in the queues when they are cleared, per port and in all. The per-port sums are
  // registered before the total, and both are zero outside the cycle after a clear. Places that
  // are only reserved are not copies, so the sums take the descriptors held.
  logic [ FlushPortW-1:0] level_sum[NUM_PORTS];
  logic [FlushTotalW-1:0] port_sum;

  always_comb begin
    for (int port = 0; port < int'(NUM_PORTS); port++) begin
      level_sum[port] = '0;
      for (int tc = 0; tc < int'(NumTc); tc++) begin
        level_sum[port] = level_sum[port] + FlushPortW'(queue_held[port][tc]);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      clear_valid <= 1'b0;
    end else begin
      clear_valid <= flush_clear;
    end
  end

  always_ff @(posedge clk) begin
    if (flush_clear) clear_sum <= level_sum;
  end

  always_comb begin
    port_sum = '0;
    for (int port = 0; port < int'(NUM_PORTS); port++) begin
      port_sum = port_sum + FlushTotalW'(clear_sum[port]);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flushed_total <= '0;
      for (int port = 0; port < int'(NUM_PORTS); port++) flushed[port] <= '0;
    end else begin
      flushed_total <= clear_valid ? port_sum : '0;
      for (int port = 0; port < int'(NUM_PORTS); port++) begin
        flushed[port] <= clear_valid ? clear_sum[port] : '0;
      end
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Counter pieces

  // The low half adds the increment and registers its carry, which the high half adds in the next
  // cycle. The pending carry is at most one, so {high + carry, low} is the exact count and the
  // high half can never carry while it is pending.
  localparam int unsigned HalfW = 16;

  typedef struct packed {
    logic carry;
    logic [HalfW-1:0] high;
    logic [HalfW-1:0] low;
  } count_t;

  function automatic count_t count_step(input count_t count, input logic [HalfW-1:0] increment);
    count_step.high = count.high + HalfW'(count.carry);
    {count_step.carry, count_step.low} = {1'b0, count.low} + {1'b0, increment};
  endfunction

  function automatic logic [31:0] count_value(input count_t count);
    return {count.high + HalfW'(count.carry), count.low};
  endfunction

  // Carry out of the high half, which only the low word of the byte count passes on
  function automatic logic count_overflow(input logic carry, input logic [HalfW-1:0] high);
    return carry && &high;
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Port counters

  // The 64-bit byte count is two counters, and the carry out of the low one is registered once
  // more before the high one takes it.
  count_t                  rx_frames     [NUM_PORTS];
  count_t                  rx_bytes_lo   [NUM_PORTS];
  count_t                  rx_bytes_hi   [NUM_PORTS];
  logic                    rx_bytes_carry[NUM_PORTS];
  logic   [          31:0] rx_bytes_held [NUM_PORTS];
  count_t                  tx_frames     [NUM_PORTS];
  count_t                  drops         [NUM_PORTS] [NumDropReasons];
  count_t                  tmr_gates     [NUM_PORTS];
  count_t                  queue_drops   [NUM_PORTS] [         NumTc];

  logic   [FlushPortW-1:0] drop_inc      [NUM_PORTS] [NumDropReasons];

  always_comb begin
    for (int port = 0; port < int'(NUM_PORTS); port++) begin
      for (int reason = 0; reason < int'(NumDropReasons); reason++) begin
        drop_inc[port][reason] = FlushPortW'(drop_event[port][reason]);
      end
      drop_inc[port][int'(DropFlush)] = FlushPortW'(flush_events[port]) + flushed[port];
      drop_inc[port][int'(DropLinkDown)] = drop_inc[port][int'(DropLinkDown)]
          + FlushPortW'(tx_link_down[port]);
      drop_inc[port][int'(DropUncorrectable)] = drop_inc[port][int'(DropUncorrectable)]
          + FlushPortW'(tx_uncorrectable[port]);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int port = 0; port < int'(NUM_PORTS); port++) begin
        rx_frames[port]      <= '0;
        rx_bytes_lo[port]    <= '0;
        rx_bytes_hi[port]    <= '0;
        rx_bytes_carry[port] <= 1'b0;
        tx_frames[port]      <= '0;
        tmr_gates[port]      <= '0;
        for (int reason = 0; reason < int'(NumDropReasons); reason++) drops[port][reason] <= '0;
        for (int tc = 0; tc < int'(NumTc); tc++) queue_drops[port][tc] <= '0;
      end
    end else begin
      for (int port = 0; port < int'(NUM_PORTS); port++) begin
        rx_frames[port] <= count_step(rx_frames[port], HalfW'(rx_event[port]));
        rx_bytes_lo[port] <= count_step(
            rx_bytes_lo[port], rx_event[port] ? HalfW'(adm_length) : '0
        );
        rx_bytes_carry[port] <= count_overflow(rx_bytes_lo[port].carry, rx_bytes_lo[port].high);
        rx_bytes_hi[port] <= count_step(rx_bytes_hi[port], HalfW'(rx_bytes_carry[port]));
        tx_frames[port] <= count_step(tx_frames[port], HalfW'(tx_frame[port]));
        tmr_gates[port] <= count_step(tmr_gates[port], HalfW'(tmr_gate[port]));
        for (int reason = 1; reason < int'(NumDropReasons); reason++) begin
          drops[port][reason] <= count_step(drops[port][reason], HalfW'(drop_inc[port][reason]));
        end
        for (int tc = 0; tc < int'(NumTc); tc++) begin
          queue_drops[port][tc] <= count_step(queue_drops[port][tc], HalfW'(queue_event[port][tc]));
        end
      end
    end
  end

  // ---------------------------------------------------------------------------------------------
  // MAC merge counters

  // The hold counts its rises, found in the event stage beside the port's pulses
  logic                       hold_prev[NUM_PORTS];
  logic   [NumMmCounters-1:0] mm_event [NUM_PORTS];
  count_t                     mm_counts[NUM_PORTS] [NumMmCounters];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int port = 0; port < int'(NUM_PORTS); port++) begin
        hold_prev[port] <= 1'b0;
        mm_event[port]  <= '0;
      end
    end else begin
      for (int port = 0; port < int'(NUM_PORTS); port++) begin
        hold_prev[port] <= gate_hold[port];
        mm_event[port][MmFragTx] <= mm_count[port].frag_tx;
        mm_event[port][MmFragRx] <= mm_count[port].frag_rx;
        mm_event[port][MmAssemblyOk] <= mm_count[port].assembly_ok;
        mm_event[port][MmAssemblyError] <= mm_count[port].assembly_error;
        mm_event[port][MmSmdError] <= mm_count[port].smd_error;
        mm_event[port][MmHold] <= gate_hold[port] && !hold_prev[port];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int port = 0; port < int'(NUM_PORTS); port++) begin
        for (int index = 0; index < int'(NumMmCounters); index++) mm_counts[port][index] <= '0;
      end
    end else begin
      for (int port = 0; port < int'(NUM_PORTS); port++) begin
        for (int index = 0; index < int'(NumMmCounters); index++) begin
          mm_counts[port][index] <=
              count_step(mm_counts[port][index], HalfW'(mm_event[port][index]));
        end
      end
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Global counters

  count_t                   flush_count;
  count_t                   flush_lost;
  count_t                   tmr_clocks     [      2];
  count_t                   tmr_gcl_count;
  count_t                   ecc_corrected  [NumRams];
  count_t                   ecc_uncorrected[NumRams];
  logic   [FlushTotalW-1:0] lost_inc;

  always_comb begin
    lost_inc = FlushTotalW'(lost_events) + flushed_total;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flush_count   <= '0;
      flush_lost    <= '0;
      tmr_clocks[0] <= '0;
      tmr_clocks[1] <= '0;
      tmr_gcl_count <= '0;
      for (int ram = 0; ram < int'(NumRams); ram++) begin
        ecc_corrected[ram]   <= '0;
        ecc_uncorrected[ram] <= '0;
      end
    end else begin
      flush_count   <= count_step(flush_count, HalfW'(flush_done));
      flush_lost    <= count_step(flush_lost, HalfW'(lost_inc));
      tmr_clocks[0] <= count_step(tmr_clocks[0], HalfW'(tmr_clock[0]));
      tmr_clocks[1] <= count_step(tmr_clocks[1], HalfW'(tmr_clock[1]));
      tmr_gcl_count <= count_step(tmr_gcl_count, HalfW'(tmr_gcl));
      for (int ram = 0; ram < int'(NumRams); ram++) begin
        ecc_corrected[ram]   <= count_step(ecc_corrected[ram], HalfW'(ecc_single[ram]));
        ecc_uncorrected[ram] <= count_step(ecc_uncorrected[ram], HalfW'(ecc_double[ram]));
      end
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Read

  // The addressed counter is registered with its pending carry, which is added behind the group
  // register. Added ahead of it, the carry made the increment follow the wide address select.
  logic   [PortW-1:0] sel_port;
  logic   [      4:0] sel_word;
  logic   [  TcW-1:0] sel_tc;
  logic               hit_port;
  logic               hit_queue;
  logic               hit_global;
  count_t             port_word;
  count_t             queue_word;
  count_t             global_word;
  count_t             sampled_hi_next;
  logic               sampled_carry_next;

  assign sel_port = rd_addr[10:8];
  assign sel_word = rd_addr[6:2];
  assign sel_tc = rd_addr[4:2];
  assign hit_port = rd_addr[15:11] == BaseCounters[15:11] && !rd_addr[7]
      && 32'(sel_word) < PortCounterWords && 32'(sel_port) < NUM_PORTS;
  assign hit_queue = rd_addr[15:8] == BaseQueueDrops[15:8] && 32'(rd_addr[7:5]) < NUM_PORTS;
  assign hit_global = rd_addr[15:8] == BaseGlobal[15:8];

  always_comb begin
    port_word = '0;
    queue_word = '0;
    sampled_hi_next = '0;
    sampled_carry_next = 1'b0;
    for (int port = 0; port < int'(NUM_PORTS); port++) begin
      if (sel_port == PortW'(port)) begin
        sampled_hi_next = rx_bytes_hi[port];
        sampled_carry_next = rx_bytes_carry[port] ||
            count_overflow(rx_bytes_lo[port].carry, rx_bytes_lo[port].high);
        for (int word = 0; word < int'(PortCounterWords); word++) begin
          if (sel_word == 5'(word)) begin
            if (word == int'(CntRxFrames)) port_word = rx_frames[port];
            else if (word == int'(CntRxBytesLo)) port_word = rx_bytes_lo[port];
            else if (word == int'(CntRxBytesHi)) port_word = {1'b0, rx_bytes_held[port]};
            else if (word == int'(CntTxFrames)) port_word = tx_frames[port];
            else if (word == int'(CntTmrGate)) port_word = tmr_gates[port];
            else if (word >= int'(CntMmFirst)) port_word = mm_counts[port][word-int'(CntMmFirst)];
            else port_word = drops[port][word-int'(CntDropFirst)];
          end
        end
      end
      if (rd_addr[7:5] == PortW'(port)) begin
        for (int tc = 0; tc < int'(NumTc); tc++) begin
          if (sel_tc == TcW'(tc)) queue_word = queue_drops[port][tc];
        end
      end
    end
  end

  always_comb begin
    global_word = '0;
    unique case (rd_addr[7:0])
      RegFlushCount: global_word = flush_count;
      RegFlushLost: global_word = flush_lost;
      RegTmrTime: global_word = tmr_clocks[0];
      RegTmrResidence: global_word = tmr_clocks[1];
      RegTmrGcl: global_word = tmr_gcl_count;
      default: begin
        for (int ram = 0; ram < int'(NumRams); ram++) begin
          if (rd_addr[7:0] == RegEccFirst + 8'(8 * ram)) global_word = ecc_corrected[ram];
          if (rd_addr[7:0] == RegEccFirst + 8'(8 * ram + 4)) global_word = ecc_uncorrected[ram];
        end
      end
    endcase
  end

  // High word of the byte count with its pending carries, for the capture at the end of the read.
  // A carry waits either between the two words or out of the low word's high half, never in both.
  count_t        sampled_hi;
  logic          sampled_carry;
  logic   [31:0] capture_hi;
  count_t        port_count;
  count_t        queue_drop;
  count_t        global_count;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      port_count    <= '0;
      queue_drop    <= '0;
      global_count  <= '0;
      sampled_hi    <= '0;
      sampled_carry <= 1'b0;
      capture_hi    <= '0;
    end else begin
      port_count    <= hit_port ? port_word : '0;
      queue_drop    <= hit_queue ? queue_word : '0;
      global_count  <= hit_global ? global_word : '0;
      sampled_hi    <= sampled_hi_next;
      sampled_carry <= sampled_carry_next;
      capture_hi    <= count_value(sampled_hi) + 32'(sampled_carry);
    end
  end

  assign port_count_data   = count_value(port_count);
  assign queue_drop_data   = count_value(queue_drop);
  assign global_count_data = count_value(global_count);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int port = 0; port < int'(NUM_PORTS); port++) rx_bytes_held[port] <= '0;
    end else if (rd_done && hit_port && sel_word == 5'(CntRxBytesLo)) begin
      for (int port = 0; port < int'(NUM_PORTS); port++) begin
        if (sel_port == PortW'(port)) rx_bytes_held[port] <= capture_hi;
      end
    end
  end

`ifndef SYNTHESIS
  // A pending carry leaves the high half room to take it
  for (genvar port = 0; port < NUM_PORTS; port++) begin : gen_carry_check
    assert property (@(posedge clk) disable iff (!rst_n)
        rx_bytes_carry[port] |-> rx_bytes_lo[port].high == '0);
    assert property (@(posedge clk) disable iff (!rst_n)
        rx_frames[port].carry |-> rx_frames[port].low == '0);
    assert property (@(posedge clk) disable iff (!rst_n)
        rx_bytes_hi[port].carry |-> rx_bytes_hi[port].low == '0);
  end
`endif

endmodule
