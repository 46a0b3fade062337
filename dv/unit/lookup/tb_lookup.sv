// Unit testbench of the FDB lookup against a table model written from the specification
module tb_lookup;
  import mts_pkg::*;
  import mts_lookup_pkg::*;

  localparam int unsigned NumPorts = BusNumPorts;
  localparam int unsigned Latency = 6;
  localparam int unsigned KeyPool = 48;
  localparam int unsigned WatchdogCycles = 400_000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1 clk = !clk;

  logic req_valid[NumPorts];
  logic req_ready[NumPorts];
  lookup_req_t req[NumPorts];
  logic rsp_valid;
  lookup_rsp_t rsp;
  logic cfg_port_enable[NumPorts];
  logic [MaxPorts-1:0] cfg_default_mask[NumPorts];
  logic cfg_scrub_enable;
  logic cmd_valid;
  logic cmd_ready;
  fdb_cmd_t cmd;
  logic rsp_done;
  fdb_rsp_t cmd_rsp;
  logic evt_ecc_single;
  logic evt_ecc_double;
  logic inj_req;
  logic inj_double;
  logic inj_done;
  logic init_done;

  mts_lookup #(
      .NUM_PORTS(NumPorts)
  ) dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .req_valid       (req_valid),
      .req_ready       (req_ready),
      .req             (req),
      .rsp_valid       (rsp_valid),
      .rsp             (rsp),
      .cfg_port_enable (cfg_port_enable),
      .cfg_default_mask(cfg_default_mask),
      .cfg_scrub_enable(cfg_scrub_enable),
      .cmd_valid       (cmd_valid),
      .cmd_ready       (cmd_ready),
      .cmd             (cmd),
      .rsp_done        (rsp_done),
      .cmd_rsp         (cmd_rsp),
      .evt_ecc_single  (evt_ecc_single),
      .evt_ecc_double  (evt_ecc_double),
      .inj_req         (inj_req),
      .inj_double      (inj_double),
      .inj_done        (inj_done),
      .init_done       (init_done)
  );

  // Table model: ways in the order the specification fills them
  typedef struct {
    bit valid;
    bit broken;
    logic [MacW-1:0] da;
    logic [VidW-1:0] vid;
    logic [MaxPorts-1:0] mask;
    bit stream_valid;
    logic [StreamW-1:0] stream;
  } model_entry_t;

  typedef model_entry_t model_table_t[FdbSets][FdbWays];

  model_table_t table_now;
  model_table_t table_next;
  bit command_in_flight;
  fdb_rsp_t expected_cmd_rsp;

  typedef struct {
    logic [PortW-1:0] port;
    bit either;
    lookup_rsp_t old_rsp;
    lookup_rsp_t new_rsp;
  } expect_t;

  expect_t expected[$];
  int cycle;
  int errors;
  int lookups_checked;
  int commands_checked;
  int singles_seen;
  int doubles_seen;
  int cancels_seen;
  int corrections_seen;
  bit traffic_on;
  int traffic_rate;

  logic [MacW-1:0] pool_da[KeyPool];
  logic [VidW-1:0] pool_vid[KeyPool];

  // Reference lookup
  function automatic lookup_rsp_t model_lookup(
      input model_table_t table_in, input logic [PortW-1:0] port, input logic [MacW-1:0] da,
      input logic [VidW-1:0] vid);
    lookup_rsp_t answer;
    int set = int'(fdb_hash(da, vid));
    answer = '0;
    answer.port = port;
    answer.mask = cfg_default_mask[port];
    for (int way = FdbWays - 1; way >= 0; way--) begin
      model_entry_t entry = table_in[set][way];
      if (entry.valid && !entry.broken && entry.da == da && entry.vid == vid) begin
        answer.hit = 1'b1;
        answer.mask = entry.mask;
        answer.stream_valid = entry.stream_valid;
        answer.stream = entry.stream;
      end
    end
    if (!answer.hit) answer.stream = '0;
    answer.mask &= MaxPorts'((1 << NumPorts) - 1);
    answer.mask &= ~(MaxPorts'(1) << port);
    return answer;
  endfunction

  // A PORT_CTRL write with access cycle n drives the new enables from cycle n + 1, and the
  // answers shown from cycle n + 2 leave out the ports it disabled
  logic [MaxPorts-1:0] enables_last;
  logic [MaxPorts-1:0] enables_at_grant[$];
  int answers_in_window;

  function automatic lookup_rsp_t with_enables(input lookup_rsp_t answer,
                                               input logic [MaxPorts-1:0] enables);
    answer.mask &= enables;
    return answer;
  endfunction

  function automatic logic [MaxPorts-1:0] enables_now();
    logic [MaxPorts-1:0] enables = '0;
    for (int port = 0; port < NumPorts; port++) enables[port] = cfg_port_enable[port];
    return enables;
  endfunction

  // Reference command: the table after it and its answer
  function automatic fdb_rsp_t model_command(ref model_table_t table_io, input fdb_cmd_t command);
    fdb_rsp_t answer;
    int set;
    int match = -1;
    int free = -1;
    answer = '0;
    set = command.op == FdbReadIndex ? int'(command.set) : int'(fdb_hash(command.da, command.vid));
    answer.set = FdbSetW'(set);
    for (int way = FdbWays - 1; way >= 0; way--) begin
      model_entry_t entry = table_io[set][way];
      if (entry.valid && !entry.broken && entry.da == command.da && entry.vid == command.vid)
        match = way;
      if (!entry.valid || entry.broken) free = way;
    end
    case (command.op)
      FdbInsert: begin
        int way = match >= 0 ? match : free;
        answer.entry = '{
            1'b1,
            command.da,
            command.vid,
            command.mask,
            command.stream_valid,
            command.stream
        };
        if (way < 0) begin
          answer.status = FdbFull;
          answer.way = '0;
        end else begin
          answer.way = FdbWayW'(way);
          table_io[set][way] = '{
              1,
              0,
              command.da,
              command.vid,
              command.mask,
              command.stream_valid,
              command.stream
          };
        end
      end
      FdbDelete, FdbRead: begin
        if (match < 0) begin
          answer.status = FdbNotFound;
        end else begin
          model_entry_t entry = table_io[set][match];
          answer.way = FdbWayW'(match);
          answer.entry = '{1'b1, entry.da, entry.vid, entry.mask, entry.stream_valid, entry.stream};
          if (command.op == FdbDelete) table_io[set][match] = '{default: 0};
        end
      end
      FdbReadIndex: begin
        model_entry_t entry = table_io[set][command.way];
        answer.way = command.way;
        if (entry.broken) answer.status = FdbDouble;
        else
          answer.entry = '{
              entry.valid,
              entry.da,
              entry.vid,
              entry.mask,
              entry.stream_valid,
              entry.stream
          };
      end
      FdbClear: begin
        for (int s = 0; s < FdbSets; s++)
        for (int w = 0; w < FdbWays; w++) table_io[s][w] = '{default: 0};
        answer.set = '0;
      end
      default: ;
    endcase
    return answer;
  endfunction

  function automatic void clear_model();
    for (int s = 0; s < FdbSets; s++)
    for (int w = 0; w < FdbWays; w++) table_now[s][w] = '{default: 0};
    table_next = table_now;
    command_in_flight = 0;
    expected.delete();
  endfunction

  // Keys: a third of the pool lands in one set so that sets fill up
  function automatic void make_pool();
    for (int index = 0; index < KeyPool; index++) begin
      logic [MacW-1:0] da = {$urandom(), $urandom()};
      logic [VidW-1:0] vid = VidW'($urandom());
      if (index % 3 == 0) begin
        logic [FdbSetW-1:0] target = 7'h2a;
        vid[FdbSetW-1:0] ^= fdb_hash(da, vid) ^ target;
      end
      pool_da[index]  = da;
      pool_vid[index] = vid;
    end
  endfunction

  // Request drivers
  for (genvar port = 0; port < NumPorts; port++) begin : gen_driver
    always @(posedge clk) begin
      if (req_valid[port] && req_ready[port]) req_valid[port] <= 1'b0;
      if ((!req_valid[port] || req_ready[port]) && traffic_on && $urandom_range(
              99
          ) < traffic_rate) begin
        automatic int key = $urandom_range(KeyPool - 1);
        req_valid[port] <= 1'b1;
        req[port].port <= PortW'(port);
        req[port].da <= $urandom_range(9) == 0 ? {$urandom(), $urandom()} : pool_da[key];
        req[port].vid <= pool_vid[key];
      end
    end
  end

  // Checker
  always @(posedge clk) begin
    if (!rst_n) begin
      expected.delete();
      enables_at_grant.delete();
      enables_last = enables_now();
    end else begin
      cycle++;
      if (evt_ecc_single) singles_seen++;
      if (evt_ecc_double) doubles_seen++;
      // The coverage build (Verilator 5.052) stops with an internal fault on an enum item named
      // through the instance, so there the state is compared by name.
`ifdef VERILATOR
      if (dut.corr_pending && dut.corr_dirty && dut.state.name() == "EngIdle" && !cmd_valid)
        cancels_seen++;
      if (dut.state.name() == "EngCorrect" && dut.eng_go) corrections_seen++;
`else
      if (dut.corr_pending && dut.corr_dirty && dut.state == dut.EngIdle && !cmd_valid)
        cancels_seen++;
      if (dut.state == dut.EngCorrect && dut.eng_go) corrections_seen++;
`endif

      if (rsp_valid) begin
        expect_t item;
        logic [MaxPorts-1:0] granted_with;
        if (expected.size() == 0) begin
          $error("answer without a request");
          errors++;
        end else begin
          item = expected.pop_front();
          granted_with = enables_at_grant.pop_front();
          if ((item.old_rsp.mask & granted_with) != (item.old_rsp.mask & enables_last))
            answers_in_window++;
          item.old_rsp = with_enables(item.old_rsp, enables_last);
          item.new_rsp = with_enables(item.new_rsp, enables_last);
          if (rsp !== item.old_rsp && !(item.either && rsp === item.new_rsp)) begin
            $error("lookup port %0d: got %p, expected %p%s", item.port, rsp, item.old_rsp,
                   item.either ? " or the new entry" : "");
            errors++;
          end
          lookups_checked++;
        end
      end

      if (rsp_done) begin
        if (!command_in_flight) begin
          $error("command answer without a command");
          errors++;
        end else if (cmd_rsp !== expected_cmd_rsp) begin
          $error("command: got %p, expected %p", cmd_rsp, expected_cmd_rsp);
          errors++;
        end
        commands_checked++;
        table_now = table_next;
        command_in_flight = 0;
      end

      for (int port = 0; port < NumPorts; port++) begin
        if (req_valid[port] && req_ready[port]) begin
          expect_t item;
          item.port = PortW'(port);
          item.either = command_in_flight;
          item.old_rsp = model_lookup(table_now, PortW'(port), req[port].da, req[port].vid);
          item.new_rsp = model_lookup(table_next, PortW'(port), req[port].da, req[port].vid);
          expected.push_back(item);
          enables_at_grant.push_back(enables_now());
        end
      end
      enables_last = enables_now();

      if (cmd_valid && cmd_ready) begin
        table_next = table_now;
        expected_cmd_rsp = model_command(table_next, cmd);
        command_in_flight = 1;
      end
    end
  end

  // Command helpers
  task automatic run_command(input fdb_cmd_t command);
    cmd <= command;
    cmd_valid <= 1'b1;
    @(posedge clk);
    while (!cmd_ready) @(posedge clk);
    cmd_valid <= 1'b0;
    while (!rsp_done) @(posedge clk);
  endtask

  function automatic fdb_cmd_t random_command(input int index);
    fdb_cmd_t command;
    int pick = $urandom_range(99);
    command = '0;
    command.da = pool_da[index];
    command.vid = pool_vid[index];
    command.mask = MaxPorts'($urandom());
    command.stream_valid = $urandom_range(1);
    command.stream = StreamW'($urandom());
    command.set = FdbSetW'($urandom());
    command.way = FdbWayW'($urandom());
    if (pick < 45) command.op = FdbInsert;
    else if (pick < 70) command.op = FdbDelete;
    else if (pick < 85) command.op = FdbRead;
    else if (pick < 99) command.op = FdbReadIndex;
    else command.op = FdbClear;
    if (pick >= 85 && pick < 99 && $urandom_range(1))
      command.set = fdb_hash(command.da, command.vid);
    return command;
  endfunction

  task automatic wait_drained();
    repeat (Latency + 2) @(posedge clk);
  endtask

  // Where the next write takes the injected error
  task automatic inject_on_next_write(input bit two_bits, input fdb_cmd_t command);
    int set;
    int way;
    bit traffic_was;
    traffic_was = traffic_on;
    traffic_on  = 0;
    wait_drained();
    inj_req <= 1'b1;
    inj_double <= two_bits;
    cmd <= command;
    cmd_valid <= 1'b1;
    @(posedge clk);
    while (!cmd_ready) @(posedge clk);
    cmd_valid <= 1'b0;
    while (!(dut.inj_armed && |dut.ram_we)) @(posedge clk);
    set = int'(dut.ram_addr);
    way = 0;
    while (!dut.ram_we[way]) way++;
    @(posedge clk);
    while (!inj_done) @(posedge clk);
    inj_req <= 1'b0;
    while (command_in_flight) @(posedge clk);
    if (two_bits) table_now[set][way].broken = 1;
    table_next = table_now;
    traffic_on = traffic_was;
  endtask

  // The enables change at a clock edge, as the register block's flops do, with lookups in flight
  task automatic set_enables(input logic [NumPorts-1:0] enables);
    @(posedge clk);
    for (int port = 0; port < NumPorts; port++) cfg_port_enable[port] <= enables[port];
  endtask

  // Enables flipped every few cycles under full traffic, so some answers are granted before a
  // change and shown after it
  task automatic enable_flips(input int flips);
    int rate_was;
    rate_was = traffic_rate;
    traffic_rate = 100;
    for (int flip = 0; flip < flips; flip++) begin
      set_enables(NumPorts'($urandom()));
      repeat ($urandom_range(Latency + 2)) @(posedge clk);
    end
    traffic_rate = rate_was;
  endtask

  task automatic reset_cycle(input int low_cycles);
    rst_n <= 1'b0;
    repeat (low_cycles) @(posedge clk);
    clear_model();
    rst_n <= 1'b1;
  endtask

  initial begin
    fdb_cmd_t command;
    int set;
    int singles_before;

    errors = 0;
    cycle = 0;
    lookups_checked = 0;
    commands_checked = 0;
    singles_seen = 0;
    doubles_seen = 0;
    cancels_seen = 0;
    corrections_seen = 0;
    answers_in_window = 0;
    traffic_on = 0;
    traffic_rate = 30;
    cmd_valid = 0;
    cmd = '0;
    inj_req = 0;
    inj_double = 0;
    cfg_scrub_enable = 0;
    for (int port = 0; port < NumPorts; port++) begin
      req_valid[port] = 0;
      req[port] = '0;
      cfg_default_mask[port] = MaxPorts'(8'hff ^ (8'h11 << (port % 4)));
      cfg_port_enable[port] = port != 1;
    end
    make_pool();
    clear_model();

    // Requests and a command wait from the first cycle after reset until init is done
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    traffic_on = 1;
    command = random_command(0);
    command.op = FdbInsert;
    run_command(command);
    if (cycle > FdbSets + 16) begin
      $error("init and first command took %0d cycles", cycle);
      errors++;
    end

    // Directed: fill one set, the fifth insert finds it full
    for (int index = 0; index < 15; index += 3) begin
      command = random_command(index);
      command.op = FdbInsert;
      run_command(command);
    end
    command = random_command(3);
    command.op = FdbRead;
    run_command(command);
    command.op = FdbDelete;
    run_command(command);
    run_command(command);

    // Random commands under lookup traffic, with a reset in the middle
    for (int step = 0; step < 1500; step++) begin
      traffic_rate = step % 500 < 250 ? 30 : 90;
      run_command(random_command($urandom_range(KeyPool - 1)));
      if (step % 300 == 150) set_enables(NumPorts'($urandom()));
      if (step % 300 == 250) enable_flips(40);
      if (step == 1350) set_enables('1);
      if (step == 700) begin
        reset_cycle(2);
        command = random_command(1);
        command.op = FdbInsert;
        run_command(command);
      end
    end

    // Single-bit error: still hits, counted, then the scrubber corrects it
    wait_drained();
    command = random_command(6);
    command.op = FdbClear;
    run_command(command);
    command = random_command(6);
    command.op = FdbInsert;
    singles_before = singles_seen;
    inject_on_next_write(0, command);
    repeat (200) @(posedge clk);
    if (singles_seen == singles_before) begin
      $error("no corrected error counted after a single-bit injection");
      errors++;
    end

    // Scrub corrections are cancelled by writes to the same set and never revive an entry
    cfg_scrub_enable = 1;
    for (int step = 0; step < 600; step++) begin
      command = random_command((step % 4) * 3 + 9);
      command.op = step % 2 ? FdbDelete : FdbInsert;
      run_command(command);
    end
    traffic_on = 0;
    repeat (2000) @(posedge clk);
    singles_before = singles_seen;
    traffic_on = 1;
    repeat (3000) @(posedge clk);
    if (singles_seen != singles_before) begin
      $error("single-bit error still read after scrubbing");
      errors++;
    end
    if (cancels_seen == 0 || corrections_seen == 0) begin
      $error("scrub cancels %0d, corrections %0d", cancels_seen, corrections_seen);
      errors++;
    end

    // Double-bit error: the entry misses and is never written back, until written again
    command = random_command(12);
    command.op = FdbInsert;
    inject_on_next_write(1, command);
    repeat (3000) @(posedge clk);
    if (doubles_seen == 0) begin
      $error("no uncorrectable error counted");
      errors++;
    end
    set = int'(fdb_hash(pool_da[12], pool_vid[12]));
    command.op = FdbReadIndex;
    command.set = FdbSetW'(set);
    for (int way = 0; way < FdbWays; way++) begin
      command.way = FdbWayW'(way);
      run_command(command);
    end
    command = random_command(12);
    command.op = FdbInsert;
    run_command(command);
    command.op = FdbRead;
    run_command(command);

    // Reset in mid-traffic with scrubbing on
    reset_cycle(1);
    for (int step = 0; step < 300; step++) run_command(random_command($urandom_range(KeyPool - 1)));

    traffic_on = 0;
    for (int port = 0; port < NumPorts; port++) while (req_valid[port]) @(posedge clk);
    wait_drained();
    if (expected.size() != 0) begin
      $error("%0d lookups without an answer", expected.size());
      errors++;
    end
    if (answers_in_window < 100) begin
      $error("only %0d answers met an enable change in flight", answers_in_window);
      errors++;
    end
    $display("lookups %0d, commands %0d, singles %0d, doubles %0d, cancels %0d, corrections %0d",
             lookups_checked, commands_checked, singles_seen, doubles_seen, cancels_seen,
             corrections_seen);
    $display("answers with an enable change between grant and answer: %0d", answers_in_window);
    if (errors == 0 && lookups_checked > 10000) $display("TEST PASSED");
    else $fatal(1, "TEST FAILED: %0d errors", errors);
    $finish;
  end

  initial begin
    repeat (WatchdogCycles) @(posedge clk);
    $fatal(1, "watchdog: test hung");
  end

endmodule
