// Statistics counters of the register block. Events are decoded into per-counter increments and
// registered once, then every counter adds its increment in the next cycle, so a read sampled in
// the cycle of a count returns the value before it. Copies left in the queues by a flush clear take
// one more cycle, because their sums are registered per port before the total. The 64-bit receive
// byte count carries from its low word into its high word one cycle late, and a read adds the
// pending carry back in, so the pair always reads as one value.
module mts_csr_counters
  import mts_pkg::*;
  import mts_csr_pkg::*;
#(
    parameter int unsigned NUM_PORTS = BusNumPorts
) (
    input logic clk,
    input logic rst_n,

    // Admission, one event per ended frame
    input logic                        adm_evt_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    // Copies are counted where they leave, so the copy mask is not used here.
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
    input logic [QueueCntW-1:0] queue_level[NUM_PORTS][NumTc],
    input logic                 evt_flush,

    // Protection
    input logic [NumRams-1:0] evt_ecc_single,
    input logic [NumRams-1:0] evt_ecc_double,
    input logic [        1:0] evt_tmr_clock,
    input logic               evt_tmr_gcl,
    input logic               evt_tmr_gate  [NUM_PORTS],

    // Read port: group words one cycle after the address, side effect with rd_done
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
  // registered before the total, and both are zero outside the cycle after a clear.
  logic [ FlushPortW-1:0] level_sum[NUM_PORTS];
  logic [FlushTotalW-1:0] port_sum;

  always_comb begin
    for (int port = 0; port < int'(NUM_PORTS); port++) begin
      level_sum[port] = '0;
      for (int tc = 0; tc < int'(NumTc); tc++) begin
        level_sum[port] = level_sum[port] + FlushPortW'(queue_level[port][tc]);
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
  // Port counters

  logic [          31:0] rx_frames     [NUM_PORTS];
  logic [          31:0] rx_bytes_lo   [NUM_PORTS];
  logic [          31:0] rx_bytes_hi   [NUM_PORTS];
  logic                  rx_bytes_carry[NUM_PORTS];
  logic [          31:0] rx_bytes_held [NUM_PORTS];
  logic [          31:0] tx_frames     [NUM_PORTS];
  logic [          31:0] drops         [NUM_PORTS] [NumDropReasons];
  logic [          31:0] tmr_gates     [NUM_PORTS];
  logic [          31:0] queue_drops   [NUM_PORTS] [         NumTc];

  logic [FlushPortW-1:0] drop_inc      [NUM_PORTS] [NumDropReasons];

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
        rx_frames[port] <= rx_frames[port] + 32'(rx_event[port]);
        if (rx_event[port]) begin
          {rx_bytes_carry[port], rx_bytes_lo[port]} <= {1'b0, rx_bytes_lo[port]} + 33'(adm_length);
        end else begin
          rx_bytes_carry[port] <= 1'b0;
        end
        rx_bytes_hi[port] <= rx_bytes_hi[port] + 32'(rx_bytes_carry[port]);
        tx_frames[port]   <= tx_frames[port] + 32'(tx_frame[port]);
        tmr_gates[port]   <= tmr_gates[port] + 32'(tmr_gate[port]);
        for (int reason = 1; reason < int'(NumDropReasons); reason++) begin
          drops[port][reason] <= drops[port][reason] + 32'(drop_inc[port][reason]);
        end
        for (int tc = 0; tc < int'(NumTc); tc++) begin
          queue_drops[port][tc] <= queue_drops[port][tc] + 32'(queue_event[port][tc]);
        end
      end
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Global counters

  logic [31:0] flush_count;
  logic [31:0] flush_lost;
  logic [31:0] tmr_clocks   [2];
  logic [31:0] tmr_gcl_count;
  logic [31:0] ecc_corrected[NumRams];
  logic [31:0] ecc_uncorrected[NumRams];
  logic [FlushTotalW-1:0] lost_inc;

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
      flush_count   <= flush_count + 32'(flush_done);
      flush_lost    <= flush_lost + 32'(lost_inc);
      tmr_clocks[0] <= tmr_clocks[0] + 32'(tmr_clock[0]);
      tmr_clocks[1] <= tmr_clocks[1] + 32'(tmr_clock[1]);
      tmr_gcl_count <= tmr_gcl_count + 32'(tmr_gcl);
      for (int ram = 0; ram < int'(NumRams); ram++) begin
        ecc_corrected[ram]   <= ecc_corrected[ram] + 32'(ecc_single[ram]);
        ecc_uncorrected[ram] <= ecc_uncorrected[ram] + 32'(ecc_double[ram]);
      end
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Read

  logic [PortW-1:0] sel_port;
  logic [3:0] sel_word;
  logic [TcW-1:0] sel_tc;
  logic hit_port;
  logic hit_queue;
  logic hit_global;
  logic [31:0] port_word;
  logic [31:0] queue_word;
  logic [31:0] global_word;
  logic [31:0] sampled_hi_next;
  logic sampled_carry_next;

  assign sel_port = rd_addr[10:8];
  assign sel_word = rd_addr[5:2];
  assign sel_tc = rd_addr[4:2];
  assign hit_port = rd_addr[15:11] == BaseCounters[15:11] && rd_addr[7:6] == 2'b00
      && 32'(sel_port) < NUM_PORTS;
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
        sampled_carry_next = rx_bytes_carry[port];
        for (int word = 0; word < int'(PortCounterWords); word++) begin
          if (sel_word == 4'(word)) begin
            if (word == int'(CntRxFrames)) port_word = rx_frames[port];
            else if (word == int'(CntRxBytesLo)) port_word = rx_bytes_lo[port];
            else if (word == int'(CntRxBytesHi)) port_word = rx_bytes_held[port];
            else if (word == int'(CntTxFrames)) port_word = tx_frames[port];
            else if (word == int'(CntTmrGate)) port_word = tmr_gates[port];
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

  // High word of the byte count with the pending carry, for the capture at the end of the read
  logic [31:0] sampled_hi;
  logic sampled_carry;
  logic [31:0] capture_hi;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      port_count_data   <= '0;
      queue_drop_data   <= '0;
      global_count_data <= '0;
      sampled_hi        <= '0;
      sampled_carry     <= 1'b0;
      capture_hi        <= '0;
    end else begin
      port_count_data   <= hit_port ? port_word : '0;
      queue_drop_data   <= hit_queue ? queue_word : '0;
      global_count_data <= hit_global ? global_word : '0;
      sampled_hi        <= sampled_hi_next;
      sampled_carry     <= sampled_carry_next;
      capture_hi        <= sampled_hi + 32'(sampled_carry);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int port = 0; port < int'(NUM_PORTS); port++) rx_bytes_held[port] <= '0;
    end else if (rd_done && hit_port && sel_word == 4'(CntRxBytesLo)) begin
      for (int port = 0; port < int'(NUM_PORTS); port++) begin
        if (sel_port == PortW'(port)) rx_bytes_held[port] <= capture_hi;
      end
    end
  end

endmodule
