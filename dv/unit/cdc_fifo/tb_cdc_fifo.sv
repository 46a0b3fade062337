// CDC FIFO unit test: clock ratios, backpressure, resets of either side in traffic, events
`timescale 1ps / 1fs

// One FIFO at one clock pair, with its own stream, events, resets and checks
module cdc_fifo_harness #(
    parameter string NAME = "fifo",
    parameter int DEPTH = 8,
    parameter real WR_PERIOD = 8000.0,
    parameter real RD_PERIOD = 1876.0,
    parameter int unsigned SEED = 1,
    parameter int WR_VALID_PERCENT = 70,
    parameter int RD_READY_PERCENT = 70,
    parameter int EPISODES = 40,
    parameter int SWEEP_SPAN = 0
) (
    output logic done,
    output int   errors
);

  localparam int SessionW = 16;
  localparam int SeqW = 24;
  localparam int WIDTH = SessionW + SeqW;
  localparam int NUM_EVENTS = 2;
  localparam int EVENT_W = 16;
  localparam int LevelW = $clog2(DEPTH) + 1;
  // Words with bit 3 of their number set are marked, eight in a row
  localparam logic [WIDTH-1:0] MarkMask = WIDTH'(8);

  // Handshake time limit after both resets end, in nanoseconds
  localparam real LinkLimit = 16.0 * (WR_PERIOD + RD_PERIOD) / 1000.0;

  // Random numbers
  int unsigned random_state = SEED;

  function automatic int unsigned next_random();
    random_state ^= random_state << 13;
    random_state ^= random_state >> 17;
    random_state ^= random_state << 5;
    return random_state;
  endfunction

  function automatic int unsigned random_below(int unsigned limit);
    return next_random() % limit;
  endfunction

  // Clocks
  logic wr_clk = 1'b0;
  logic rd_clk = 1'b0;

  initial begin
    #(real'(random_below(1000)));
    forever #(WR_PERIOD / 2.0) wr_clk = ~wr_clk;
  end

  initial begin
    #(real'(random_below(1000)) + 333.0);
    forever #(RD_PERIOD / 2.0) rd_clk = ~rd_clk;
  end

  // DUT
  logic                               wr_rst_n = 1'b1;
  logic                               rd_rst_n = 1'b1;
  logic                               wr_valid;
  logic                               wr_ready;
  logic [     WIDTH-1:0]              wr_data;
  logic [    LevelW-1:0]              wr_level;
  logic [NUM_EVENTS-1:0]              wr_event;
  logic [NUM_EVENTS-1:0][EVENT_W-1:0] wr_event_data;
  logic                               wr_link_up;
  logic                               rd_valid;
  logic                               rd_ready;
  logic [     WIDTH-1:0]              rd_data;
  logic [    LevelW-1:0]              rd_level;
  logic [NUM_EVENTS-1:0]              rd_event;
  logic [NUM_EVENTS-1:0][EVENT_W-1:0] rd_event_data;
  logic                               rd_link_up;
  logic                               rd_marked;

  mts_cdc_fifo #(
      .WIDTH     (WIDTH),
      .DEPTH     (DEPTH),
      .NUM_EVENTS(NUM_EVENTS),
      .EVENT_W   (EVENT_W),
      .MARK_MASK (MarkMask)
  ) dut (
      .wr_clk       (wr_clk),
      .wr_rst_n     (wr_rst_n),
      .wr_valid     (wr_valid),
      .wr_ready     (wr_ready),
      .wr_data      (wr_data),
      .wr_level     (wr_level),
      .wr_event     (wr_event),
      .wr_event_data(wr_event_data),
      .wr_link_up   (wr_link_up),
      .rd_clk       (rd_clk),
      .rd_rst_n     (rd_rst_n),
      .rd_valid     (rd_valid),
      .rd_ready     (rd_ready),
      .rd_data      (rd_data),
      .rd_level     (rd_level),
      .rd_marked    (rd_marked),
      .rd_event     (rd_event),
      .rd_event_data(rd_event_data),
      .rd_link_up   (rd_link_up)
  );

  // Shared state of writer, reader and reset driver
  bit stop_writing = 1'b0;
  bit stop_events = 1'b0;
  int wr_session = 1;  // session of the next up period on the write side
  int wr_last_session = 0;  // session of the latest write-side up period
  int wr_sequence = 0;
  int event_sent[NUM_EVENTS];
  int event_sent_total = 0;
  int words_sent_total = 0;

  int minimum_session = 0;
  int rd_session = -1;
  int rd_sequence = 0;
  int event_session[NUM_EVENTS];
  int event_count[NUM_EVENTS];
  int event_received_total = 0;
  int words_received_total = 0;

  longint rd_cycle = 0;
  bit latency_pending = 1'b0;
  logic [WIDTH-1:0] latency_word;
  longint latency_start;
  int latency_min = 1 << 30;
  int latency_max = 0;
  real link_time_max = 0.0;
  int resets_done = 0;
  int short_resets = 0;
  int first_cycle_checks = 0;

  initial errors = 0;
  initial done = 1'b0;

  // Writer
  bit wr_link_before = 1'b0;
  bit wr_rst_before = 1'b0;
  int event_gap[NUM_EVENTS];

  // Event spacing: the destination needs six of its cycles to take a payload
  localparam int EventGap = int'(8.0 * RD_PERIOD / WR_PERIOD) + 3;

  initial begin
    wr_valid = 1'b0;
    wr_data = '0;
    wr_event = '0;
    wr_event_data = '0;
    for (int i = 0; i < NUM_EVENTS; i++) begin
      event_gap[i]  = 0;
      event_sent[i] = 0;
    end
  end

  always @(posedge wr_clk) begin
    // First cycle after a write reset: a waiting word must not be taken
    if (wr_rst_n && !wr_rst_before) begin
      first_cycle_checks++;
      if (wr_ready) begin
        $error("%s: write accepted in the first cycle after the write reset", NAME);
        errors++;
      end
    end
    wr_rst_before = wr_rst_n;

    if (wr_valid && wr_ready) begin
      if (!wr_link_up) begin
        $error("%s: write accepted while the link is down", NAME);
        errors++;
      end
      // Latency only of a word that finds the reader waiting on an empty FIFO
      if (!latency_pending && rd_link_up && wr_sequence > 0 && rd_session == wr_session &&
          rd_sequence == wr_sequence) begin
        latency_pending = 1'b1;
        latency_word = wr_data;
        latency_start = rd_cycle;
      end
      wr_sequence++;
      words_sent_total++;
    end

    for (int i = 0; i < NUM_EVENTS; i++) begin
      if (wr_event[i] && wr_link_up) begin
        event_sent[i]++;
        event_sent_total++;
      end
    end

    // Sessions are numbered by write-side up periods
    if (wr_link_up && !wr_link_before) wr_last_session = wr_session;
    if (!wr_link_up && wr_link_before) begin
      wr_session++;
      wr_sequence = 0;
      for (int i = 0; i < NUM_EVENTS; i++) event_sent[i] = 0;
    end
    wr_link_before = wr_link_up;

    // Next word: held while it waits, and always offered during a reset
    if (!wr_rst_n) begin
      wr_valid <= 1'b1;
    end else if (!wr_valid || wr_ready || !wr_link_up) begin
      wr_valid <= !stop_writing && (random_below(100) < WR_VALID_PERCENT);
    end
    wr_data <= {SessionW'(wr_session), SeqW'(wr_sequence)};

    // Events, spaced for the slower destination
    for (int i = 0; i < NUM_EVENTS; i++) begin
      if (event_gap[i] > 0) event_gap[i]--;
      if (!stop_events && event_gap[i] == 0 && random_below(100) < 20) begin
        wr_event[i] <= 1'b1;
        wr_event_data[i] <= {8'(wr_session), 8'(event_sent[i])};
        event_gap[i] = EventGap + int'(random_below(8));
      end else begin
        wr_event[i] <= 1'b0;
      end
    end
  end

  // Reader
  bit rd_link_before = 1'b0;
  bit rd_rst_before = 1'b0;

  initial rd_ready = 1'b0;

  // The mark flag shows only words not yet read, and shows a marked word from the second cycle
  // it is in hand
  bit mark_due = 1'b0;
  int mark_checks = 0;

  always @(posedge rd_clk) begin
    automatic bit marked_unread = 1'b0;
    automatic bit marked_in_hand = 1'b0;
    automatic int head = int'(dut.rd_pointer) % DEPTH;
    automatic int written = int'(LevelW'(dut.wr_pointer - dut.rd_pointer));
    automatic int in_hand = int'(LevelW'(dut.wr_pointer_seen - dut.rd_pointer));
    if (mark_due && rd_rst_n && rd_link_up) begin
      mark_checks++;
      if (!rd_marked) begin
        $error("%s: a marked word waits without the mark flag", NAME);
        errors++;
      end
    end
    if (rd_rst_n && wr_rst_n && rd_link_up && wr_link_up) begin
      for (int i = 0; i < DEPTH; i++) begin
        automatic int offset = (i + DEPTH - head) % DEPTH;
        if ((dut.storage[i] & MarkMask) != '0) begin
          if (offset < written) marked_unread = 1'b1;
          if (offset < in_hand && !(offset == 0 && rd_valid && rd_ready)) marked_in_hand = 1'b1;
        end
      end
      if (rd_marked && !marked_unread) begin
        $error("%s: mark flag set with no marked word unread", NAME);
        errors++;
      end
    end
    mark_due = marked_in_hand && rd_link_up;
  end

  always @(posedge rd_clk) begin
    rd_cycle++;

    if (rd_rst_n && !rd_rst_before) begin
      first_cycle_checks++;
      if (rd_valid) begin
        $error("%s: read valid in the first cycle after the read reset", NAME);
        errors++;
      end
    end
    rd_rst_before = rd_rst_n;

    // After the read side drops its link, no word or event of an older session may appear
    if (!rd_link_up && rd_link_before) begin
      minimum_session = wr_last_session + 1;
      latency_pending = 1'b0;
    end
    rd_link_before = rd_link_up;

    if (latency_pending && rd_valid && rd_data == latency_word) begin
      automatic int latency = int'(rd_cycle - latency_start);
      if (latency < latency_min) latency_min = latency;
      if (latency > latency_max) latency_max = latency;
      latency_pending = 1'b0;
    end

    if (rd_valid && rd_ready) begin
      automatic int session = int'(rd_data[WIDTH-1-:SessionW]);
      automatic int sequence_number = int'(rd_data[SeqW-1:0]);
      if (latency_pending && rd_data == latency_word) latency_pending = 1'b0;
      if (!rd_link_up) begin
        $error("%s: read while the link is down", NAME);
        errors++;
      end else if (session < minimum_session) begin
        $error("%s: word %0d of session %0d appeared after a reset (oldest allowed session %0d)",
               NAME, sequence_number, session, minimum_session);
        errors++;
      end else if (session == rd_session) begin
        if (sequence_number != rd_sequence) begin
          $error("%s: session %0d word %0d where %0d was expected", NAME, session, sequence_number,
                 rd_sequence);
          errors++;
        end
      end else if (session > rd_session && sequence_number != 0) begin
        $error("%s: session %0d starts at word %0d", NAME, session, sequence_number);
        errors++;
      end else if (session < rd_session) begin
        $error("%s: word of session %0d after session %0d", NAME, session, rd_session);
        errors++;
      end
      rd_session  = session;
      rd_sequence = sequence_number + 1;
      words_received_total++;
    end

    for (int i = 0; i < NUM_EVENTS; i++) begin
      if (rd_event[i]) begin
        automatic int session = int'(rd_event_data[i][15:8]);
        automatic int count = int'(rd_event_data[i][7:0]);
        event_received_total++;
        if (!rd_link_up) begin
          $error("%s: event %0d while the link is down", NAME, i);
          errors++;
        end else if (session < minimum_session) begin
          $error("%s: event %0d of session %0d after a reset", NAME, i, session);
          errors++;
        end else if (session == event_session[i]) begin
          if (count != event_count[i]) begin
            $error("%s: event %0d number %0d where %0d was expected", NAME, i, count,
                   event_count[i]);
            errors++;
          end
        end else if (count != 0) begin
          $error("%s: event %0d of session %0d starts at %0d", NAME, i, session, count);
          errors++;
        end
        event_session[i] = session;
        event_count[i]   = count + 1;
      end
    end

    rd_ready <= !rd_rst_n || (random_below(100) < RD_READY_PERCENT);
  end

  initial begin
    for (int i = 0; i < NUM_EVENTS; i++) begin
      event_session[i] = -1;
      event_count[i]   = 0;
    end
  end

  // Reset driver
  task automatic wait_wr_cycles(int count);
    repeat (count) @(posedge wr_clk);
  endtask

  task automatic wait_rd_cycles(int count);
    repeat (count) @(posedge rd_clk);
  endtask

  // Assert at any instant, release just after a clock edge as a reset synchronizer would
  task automatic pulse_reset(bit write_side, int cycles, bit aligned);
    if (write_side) begin
      if (aligned) @(posedge wr_clk);
      else #(real'(random_below(int'(WR_PERIOD))));
      wr_rst_n = 1'b0;
      wait_wr_cycles(cycles);
      wr_rst_n <= 1'b1;
    end else begin
      if (aligned) @(posedge rd_clk);
      else #(real'(random_below(int'(RD_PERIOD))));
      rd_rst_n = 1'b0;
      wait_rd_cycles(cycles);
      rd_rst_n <= 1'b1;
    end
    resets_done++;
    if (cycles == 1) short_resets++;
  endtask

  task automatic wait_link(string what);
    realtime start = $realtime;
    fork
      begin
        wait (wr_link_up && rd_link_up);
      end
      begin
        #(LinkLimit * 1000.0);
      end
    join_any
    disable fork;
    if (!(wr_link_up && rd_link_up)) begin
      $error("%s: link not up %0.1f ns after %s", NAME, LinkLimit, what);
      errors++;
      wait (wr_link_up && rd_link_up);
    end else if (($realtime - start) / 1000.0 > link_time_max) begin
      link_time_max = ($realtime - start) / 1000.0;
    end
  endtask

  function automatic real slow_period();
    return (WR_PERIOD > RD_PERIOD) ? WR_PERIOD : RD_PERIOD;
  endfunction

  task automatic wait_fast_cycles(int count);
    if (WR_PERIOD < RD_PERIOD) wait_wr_cycles(count);
    else wait_rd_cycles(count);
  endtask

  initial begin
    // Power-up reset of both sides. The resets fall after time zero, so that a random start
    // state is cleared before the first clock edge, as the asynchronous reset does in silicon.
    #1.0;
    wr_rst_n = 1'b0;
    rd_rst_n = 1'b0;
    #(3.0 * slow_period());
    @(posedge wr_clk) wr_rst_n <= 1'b1;
    @(posedge rd_clk) rd_rst_n <= 1'b1;
    wait_link("power-up");

    // Write reset of two cycles swept across the handshake that a reset of either side started.
    // With a slower read clock, the read side can still be answering the request from before
    // the second reset when the write side requests again.
    for (int offset = 0; offset < SWEEP_SPAN; offset++) begin
      pulse_reset(offset % 2 == 0, 2, 1'b0);
      wait_fast_cycles(offset);
      pulse_reset(1'b1, 2, 1'b0);
      wait_link("a write reset in the handshake");
      #(slow_period() * real'(20 + random_below(20)));
    end

    for (int episode = 0; episode < EPISODES; episode++) begin
      automatic int kind = int'(random_below(6));
      automatic bit write_side = random_below(2) == 1;
      #(slow_period() * real'(200 + random_below(800)));
      case (kind)
        // Short pulse of one cycle on one side
        0, 1: pulse_reset(write_side, 1, kind == 0);
        // Long reset on one side
        2: pulse_reset(write_side, 20 + int'(random_below(300)), 1'b0);
        // Both sides, overlapping
        3: begin
          fork
            pulse_reset(1'b1, 5 + int'(random_below(60)), 1'b0);
            pulse_reset(1'b0, 5 + int'(random_below(60)), 1'b0);
          join
        end
        // Second reset while the handshake runs
        default: begin
          pulse_reset(write_side, 1 + int'(random_below(3)), 1'b0);
          #(real'(random_below(int'(10.0 * slow_period()))));
          pulse_reset(random_below(2) == 1, 1 + int'(random_below(3)), 1'b0);
        end
      endcase
      wait_link("a reset");
    end

    // Drain: the final session must arrive complete
    #(slow_period() * 500.0);
    stop_writing = 1'b1;
    stop_events  = 1'b1;
    #(slow_period() * 200.0);
    if (wr_valid) begin
      $error("%s: writer still waiting at the end", NAME);
      errors++;
    end
    if (rd_session != wr_last_session || rd_sequence != wr_sequence) begin
      $error("%s: final session %0d ended at word %0d, reader at session %0d word %0d", NAME,
             wr_last_session, wr_sequence, rd_session, rd_sequence);
      errors++;
    end
    for (int i = 0; i < NUM_EVENTS; i++) begin
      if (event_session[i] != wr_last_session || event_count[i] != event_sent[i]) begin
        $error("%s: event %0d final session %0d sent %0d, received session %0d count %0d", NAME, i,
               wr_last_session, event_sent[i], event_session[i], event_count[i]);
        errors++;
      end
    end
    $display("%s: %0d resets (%0d of one cycle), %0d first-cycle checks, words %0d sent %0d read",
             NAME, resets_done, short_resets, first_cycle_checks, words_sent_total,
             words_received_total);
    $display("%s: events %0d sent while up, %0d received", NAME, event_sent_total,
             event_received_total);
    $display("%s: %0d marked words checked", NAME, mark_checks);
    if (mark_checks == 0) begin
      $error("%s: no marked word waited to be checked", NAME);
      errors++;
    end
    if (latency_max == 0) $display("%s: write to read latency not measured", NAME);
    else
      $display(
          "%s: word popped at read edge %0d to %0d after its write, link up at most %0.1f ns",
          NAME,
          latency_min,
          latency_max,
          link_time_max
      );
    done = 1'b1;
  end

endmodule

module tb_cdc_fifo;

  localparam int Harnesses = 5;
  localparam real Gmii = 8000.0;
  localparam real Xgmii = 6400.0;
  localparam real Core = 1876.17;

  logic [Harnesses-1:0] done;
  int                   errors[Harnesses];

  // 125 MHz against 533 MHz, both ways, 156.25 MHz against 533 MHz, both ways, and 533 MHz
  // against itself with a small offset, each with ppm offsets
  cdc_fifo_harness #(
      .NAME("gmii_to_core"),
      .DEPTH(8),
      .WR_PERIOD(Gmii * (1.0 + 80e-6)),
      .RD_PERIOD(Core * (1.0 - 50e-6)),
      .SEED(1),
      .WR_VALID_PERCENT(90),
      .RD_READY_PERCENT(60),
      .SWEEP_SPAN(48)
  ) u_gmii_to_core (
      .done  (done[0]),
      .errors(errors[0])
  );

  cdc_fifo_harness #(
      .NAME("core_to_gmii"),
      .DEPTH(16),
      .WR_PERIOD(Core * (1.0 + 30e-6)),
      .RD_PERIOD(Gmii * (1.0 - 100e-6)),
      .SEED(2),
      .WR_VALID_PERCENT(15),
      .RD_READY_PERCENT(90),
      .SWEEP_SPAN(96)
  ) u_core_to_gmii (
      .done  (done[1]),
      .errors(errors[1])
  );

  cdc_fifo_harness #(
      .NAME("xgmii_to_core"),
      .DEPTH(16),
      .WR_PERIOD(Xgmii * (1.0 - 100e-6)),
      .RD_PERIOD(Core * (1.0 + 20e-6)),
      .SEED(3),
      .WR_VALID_PERCENT(100),
      .RD_READY_PERCENT(40)
  ) u_xgmii_to_core (
      .done  (done[2]),
      .errors(errors[2])
  );

  cdc_fifo_harness #(
      .NAME("core_to_xgmii"),
      .DEPTH(8),
      .WR_PERIOD(Core * (1.0 - 60e-6)),
      .RD_PERIOD(Xgmii * (1.0 + 100e-6)),
      .SEED(4),
      .WR_VALID_PERCENT(30),
      .RD_READY_PERCENT(100),
      .SWEEP_SPAN(96)
  ) u_core_to_xgmii (
      .done  (done[3]),
      .errors(errors[3])
  );

  cdc_fifo_harness #(
      .NAME("core_to_core"),
      .DEPTH(8),
      .WR_PERIOD(Core * (1.0 + 100e-6)),
      .RD_PERIOD(Core),
      .SEED(5),
      .WR_VALID_PERCENT(75),
      .RD_READY_PERCENT(75)
  ) u_core_to_core (
      .done  (done[4]),
      .errors(errors[4])
  );

  // Watchdog on a free-running count of core-rate cycles
  localparam longint WatchdogCycles = 2_000_000;
  logic   watchdog_clk = 1'b0;
  longint watchdog_count = 0;

  always #(Core / 2.0) watchdog_clk = ~watchdog_clk;

  always @(posedge watchdog_clk) begin
    watchdog_count++;
    if (watchdog_count > WatchdogCycles) $fatal(1, "watchdog: test still running");
  end

  initial begin
    automatic int total = 0;
    wait (&done);
    for (int i = 0; i < Harnesses; i++) total += errors[i];
    if (total != 0) $fatal(1, "%0d errors", total);
    $display("TEST PASSED");
    $finish;
  end

endmodule
