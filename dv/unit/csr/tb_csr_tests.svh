// Directed and random tests of the register block testbench

// ---------------------------------------------------------------------------------------------
// Register table, written from the register map of the interface specification

typedef enum {
  AccRW,
  AccRO,
  AccW1C,
  AccWO,
  AccRC,
  AccRange
} access_e;

typedef struct {
  logic [15:0] address;
  access_e access;
  logic [31:0] reset;
  logic [31:0] mask;
} reg_entry_t;

reg_entry_t reg_table[$];
logic [15:0] init_probe[$] = '{
    16'h214,
    16'h200,
    16'h330,
    16'h304,
    16'h2108,
    16'h2110,
    16'h2FC,
    16'h3F0,
    16'h2700,
    16'h2734
};
logic [15:0] init_free[$] = '{16'h100, 16'h510, 16'h1000, 16'h1738, 16'h3000, 16'h4000, 16'h2800};
int irq_sources[$] = '{0, 1, 2, 3, 5, 6, 7, 10};
logic [31:0] fdb_nops[$] = '{32'd0, 32'd6, 32'd7, 32'h8};
logic [15:0] refused_offsets[$] = '{16'h10, 16'h14, 16'h18, 16'h1C, 16'h20, 16'h28, 16'h2C};
logic [31:0] tmr_cases[$] = '{32'h8028_0010, 32'h805F_0001, 32'h8003_0522, 32'h8003_0530};

logic [15:0] ptp_rw[$] = '{16'h110, 16'h114, 16'h118, 16'h120, 16'h124, 16'h128};
logic [15:0] ptp_ro[$] = '{16'h130, 16'h134, 16'h138, 16'h140, 16'h144, 16'h148};
logic [15:0] unlisted[$] = '{
    16'h00C,
    16'h02C,
    16'h044,
    16'h07C,
    16'h0BC,
    16'h0FC,
    16'h10C,
    16'h14C,
    16'h218,
    16'h334,
    16'h400,
    16'h4FC,
    16'h700,
    16'h1078,
    16'h10FC,
    16'h204C,
    16'h20FC,
    16'h3058,
    16'h4100,
    16'h5000,
    16'h8000,
    16'hFFFC
};

// holdAdvance and releaseAdvance in whole ns, from the terms of Hold and release: 5 core cycles
// of 1/533 MHz (the gate latency and the hold register), then transmit cycles (8 ns GMII, 6.4 ns
// XGMII) for the synchronizer (3), the commit event to the SMD (23 GMII, 16 XGMII), the SMD (1)
// and the run behind it (123 + 64a octets active, 2,006 not active, 8 octets a cycle on XGMII),
// or the grant of a waiting frame to its first octet on the line (17)
function automatic logic [31:0] hold_advance_spec(bit xgmii, bit active, int add_frag_size);
  int octets = active ? 123 + 64 * add_frag_size : 2006;
  int cycles = 3 + (xgmii ? 16 : 23) + 1 + (xgmii ? (octets + 7) / 8 : octets);
  return 32'(int'($ceil(5.0 * 1000.0 / 533.0 + cycles * (xgmii ? 6.4 : 8.0))));
endfunction

function automatic logic [31:0] release_advance_spec(bit xgmii);
  return 32'(int'($ceil(5.0 * 1000.0 / 533.0 + 20 * (xgmii ? 6.4 : 8.0))));
endfunction

function automatic void add_reg(logic [15:0] address, access_e access, logic [31:0] reset = 0,
                                logic [31:0] mask = 0);
  reg_table.push_back('{address, access, reset, mask});
endfunction

function automatic void build_table(int ports, logic [31:0] variant, logic [31:0] all_ports,
                                    logic [31:0] depth);
  reg_table.delete();
  add_reg(16'h000, AccRO, 32'h4D54_5300);
  add_reg(16'h004, AccRO, 32'h0001_0000);
  add_reg(16'h008, AccRO, variant);
  add_reg(16'h010, AccRW, 32'h1, 32'h1);
  add_reg(16'h018, AccWO);
  add_reg(16'h01C, AccRO);
  add_reg(16'h020, AccW1C, 0, 32'h7FF);
  add_reg(16'h024, AccRW, 0, 32'h7FF);
  add_reg(16'h028, AccW1C, 0, 32'hFFFF);
  for (int offset = 'h30; offset <= 'h40; offset += 4) add_reg(16'(offset), AccRO);
  // ARM is left out here and checked with the injection
  add_reg(16'h048, AccRW, 0, 32'h0000_3717);
  add_reg(16'h04C, AccRW, 0, 32'h007F_0733);
  for (int ram = 0; ram < 7; ram++) begin
    add_reg(16'(16'h080 + 8 * ram), AccRO);
    add_reg(16'(16'h084 + 8 * ram), AccRO);
  end
  add_reg(16'h100, AccRW, 32'h1, 32'hFFFF_FFFF);
  add_reg(16'h104, AccRW, 32'hE041_8937, 32'hFFFF_FFFF);
  add_reg(16'h108, AccWO);
  foreach (ptp_rw[index]) add_reg(ptp_rw[index], AccRW, 0, 32'hFFFF_FFFF);
  foreach (ptp_ro[index]) add_reg(ptp_ro[index], AccRO);
  add_reg(16'h200, AccRW, 0, 32'hFFFF_FFFF);
  add_reg(16'h204, AccRW, 0, 32'h0FFF_FFFF);
  add_reg(16'h208, AccRW, 0, 32'h0000_BFFF);
  add_reg(16'h20C, AccRW, 0, 32'h0000_01FF);
  add_reg(16'h210, AccWO);
  add_reg(16'h214, AccRO);
  add_reg(16'h300, AccRW, 0, 32'h3F);
  add_reg(16'h304, AccRW, 0, 32'h00FF_3F07);
  add_reg(16'h308, AccRW, 0, 32'hFFFF);
  for (int offset = 'h30C; offset <= 'h328; offset += 4) add_reg(16'(offset), AccRO);
  add_reg(16'h32C, AccWO);
  add_reg(16'h330, AccRO);
  for (int port = 0; port < ports; port++) begin
    for (int direction = 0; direction < 2; direction++) begin
      logic [15:0] base = 16'(16'h500 + 16'h40 * port + 16'h20 * direction);
      for (int offset = 0; offset < 'h10; offset += 4) add_reg(base + 16'(offset), AccRO);
      add_reg(base + 16'h10, AccRC);
    end
    begin
      logic [15:0] base = 16'(16'h1000 + 16'h100 * port);
      add_reg(base + 16'h00, AccRW, 0, 32'h0FFF_0071);
      add_reg(base + 16'h04, AccRW, 32'h00FA_C688, 32'h00FF_FFFF);
      add_reg(base + 16'h08, AccRW, all_ports, 32'hFF);
      add_reg(base + 16'h0C, AccRW, 32'd1024, 32'h7FF);
      add_reg(base + 16'h10, AccRW, 0, 32'hFFFF_FFFF);
      add_reg(base + 16'h14, AccRW, 0, 32'hFFFF_FFFF);
      add_reg(base + 16'h18, AccRW, 0, 32'hFFF);
      add_reg(base + 16'h1C, AccRO);
      for (int tc = 0; tc < 8; tc++) begin
        add_reg(base + 16'(16'h20 + 4 * tc), AccRW, depth, 32'h7F);
        add_reg(base + 16'(16'h40 + 4 * tc), AccRO);
      end
      add_reg(base + 16'h60, AccRW, 0, 32'h33);
      add_reg(base + 16'h64, AccRange, 32'd10);
      add_reg(base + 16'h68, AccRW, 0, 32'hFF);
      add_reg(base + 16'h6C, AccRO, 32'h1);
      add_reg(base + 16'h70, AccRO, hold_advance_spec(variant[31:28] != 0, 0, 0));
      add_reg(base + 16'h74, AccRO, release_advance_spec(variant[31:28] != 0));
    end
    begin
      logic [15:0] base = 16'(16'h2000 + 16'h100 * port);
      add_reg(base + 16'h00, AccRW, 0, 32'h1);
      add_reg(base + 16'h04, AccWO);
      add_reg(base + 16'h08, AccW1C, 0, 32'hF00);
      add_reg(base + 16'h0C, AccRO, 32'hFF);
      for (int offset = 'h10; offset <= 'h1C; offset += 4) begin
        add_reg(base + 16'(offset), AccRW, 0, 32'hFFFF_FFFF);
      end
      add_reg(base + 16'h20, AccRW, 0, 32'h7F);
      add_reg(base + 16'h24, AccRW, 0, 32'h3F);
      for (int offset = 'h30; offset <= 'h4C; offset += 4) add_reg(base + 16'(offset), AccRO);
    end
    for (int offset = 0; offset < 'h58; offset += 4) begin
      add_reg(16'(16'h3000 + 16'h100 * port + offset), AccRO);
    end
    for (int tc = 0; tc < 8; tc++) add_reg(16'(16'h4000 + 16'h20 * port + 4 * tc), AccRO);
  end
endfunction

task automatic sweep(csr_apb_driver driver);
  foreach (reg_table[index]) begin
    reg_entry_t entry = reg_table[index];
    // ARM is written as 0, since it starts an injection
    logic [31:0] pattern = $urandom() & ~(entry.address inside {16'h048, 16'h04C} ? 32'h8000_0000 : 0);
    driver.expect_read(entry.address, entry.reset, "reset value");
    unique case (entry.access)
      AccRW: begin
        driver.write(entry.address, pattern);
        driver.expect_read(entry.address, pattern & entry.mask, "RW read back");
        driver.write(entry.address, entry.reset);
      end
      AccRO: begin
        driver.write(entry.address, ~entry.reset);
        driver.expect_read(entry.address, entry.reset, "RO after a write");
      end
      AccW1C: begin
        driver.write(entry.address, 32'hFFFF_FFFF);
        driver.expect_read(entry.address, entry.reset, "W1C after a clear");
      end
      // MM_VERIFY_TIME takes 1 to 128 and refuses every other written word
      AccRange: begin
        logic [31:0] value = 32'($urandom_range(1, 128));
        driver.write(entry.address, value);
        driver.expect_read(entry.address, value, "range read back");
        driver.write(entry.address, 32'd0, 1);
        driver.write(entry.address, 32'd129, 1);
        driver.write(entry.address, pattern | 32'h100, 1);
        driver.expect_read(entry.address, value, "range after refused writes");
        driver.write(entry.address, entry.reset);
      end
      default: ;
    endcase
  end
  foreach (unlisted[index]) begin
    driver.expect_read(unlisted[index], 0, "unlisted");
    driver.write(unlisted[index], 32'hFFFF_FFFF);
    driver.expect_read(unlisted[index], 0, "unlisted after a write");
  end
endtask

// ---------------------------------------------------------------------------------------------
// Counter model: events enter one cycle late, so the value in cycle n holds every event up to
// cycle n - 2, which is what a read whose first access cycle is n must return. Copies left by a
// flush clear enter one cycle later still.

longint model_count[int];
longint model_bytes[Ports];
longint snap_count[int];
longint snap_bytes[Ports];
longint snap_time;
longint bytes_held[Ports];
int pending_events[$];
int pending_amounts[$];
int stage_events[$];
int stage_amounts[$];
int flushed_events[$];
int flushed_amounts[$];
int flushed_lost;
longint stage_bytes[Ports];
logic model_hold[Ports];
bit count_enable = 1;

function automatic int port_counter(int port, int word);
  return 32'h3000 + 32'h100 * port + 4 * word;
endfunction

function automatic void take_snapshot();
  snap_count = model_count;
  snap_bytes = model_bytes;
  snap_time  = time_count;
endfunction

// MAC merge counter events in register order: fragments sent and received, assembly OK and error,
// SMD errors, and rises of the hold
function automatic bit mm_pulse(int port, int index);
  unique case (index)
    0: return mm_count[port].frag_tx;
    1: return mm_count[port].frag_rx;
    2: return mm_count[port].assembly_ok;
    3: return mm_count[port].assembly_error;
    4: return mm_count[port].smd_error;
    default: return gate_hold[port] && !model_hold[port];
  endcase
endfunction

function automatic longint model_value(int address);
  return model_count.exists(address) ? model_count[address] : 0;
endfunction

always @(posedge clk) begin
  if (!rst_n) begin
    model_count.delete();
    stage_events.delete();
    stage_amounts.delete();
    flushed_events.delete();
    flushed_amounts.delete();
    flushed_lost = 0;
    for (int port = 0; port < Ports; port++) begin
      model_bytes[port] = 0;
      stage_bytes[port] = 0;
      bytes_held[port]  = 0;
      model_hold[port]  = 1'b0;
    end
  end else if (count_enable) begin
    automatic int events[$];
    automatic int amounts[$];
    automatic longint bytes[Ports];
    automatic int lost = flushed_lost;
    automatic int cleared[$];
    automatic int cleared_amounts[$];
    automatic int cleared_lost = 0;

    // Apply the events of the previous cycle
    foreach (stage_events[index]) begin
      if (!model_count.exists(stage_events[index])) model_count[stage_events[index]] = 0;
      model_count[stage_events[index]] += stage_amounts[index];
    end
    for (int port = 0; port < Ports; port++) model_bytes[port] += stage_bytes[port];

    // Collect the events of the cycle that just ended, and the copies of the clear before it
    events  = flushed_events;
    amounts = flushed_amounts;
    for (int port = 0; port < Ports; port++) bytes[port] = 0;
    if (adm_evt_valid) begin
      events.push_back(port_counter(adm_evt.port, 0));
      amounts.push_back(1);
      bytes[adm_evt.port] = adm_evt.length;
      if (adm_evt.drop != DropNone) begin
        events.push_back(port_counter(adm_evt.port, 3 + int'(adm_evt.drop)));
        amounts.push_back(1);
      end
      if (adm_evt.drop == DropFlush) lost++;
      for (int port = 0; port < Ports; port++) begin
        if (adm_evt_refused[port]) begin
          events.push_back(32'h4000 + 32'h20 * port + 4 * int'(adm_evt_tc));
          amounts.push_back(1);
        end
      end
    end
    for (int port = 0; port < Ports; port++) begin
      if (evt_tx_frame[port]) begin
        events.push_back(port_counter(port, 3));
        amounts.push_back(1);
      end
      if (evt_tx_link_down[port]) begin
        events.push_back(port_counter(port, 3 + 10));
        amounts.push_back(1);
      end
      if (evt_tx_uncorrectable[port]) begin
        events.push_back(port_counter(port, 3 + 11));
        amounts.push_back(1);
      end
      if (evt_tx_flush[port]) begin
        events.push_back(port_counter(port, 3 + 9));
        amounts.push_back(1);
        lost++;
      end
      // The clear counts every descriptor held, and no place that is only reserved
      if (flush_clear) begin
        automatic int copies = 0;
        for (int tc = 0; tc < NumTc; tc++) copies += queue_held[port][tc];
        cleared.push_back(port_counter(port, 3 + 9));
        cleared_amounts.push_back(copies);
        cleared_lost += copies;
      end
      if (evt_tmr_gate[port]) begin
        events.push_back(port_counter(port, 15));
        amounts.push_back(1);
      end
      // MAC merge counters at +0x40 to +0x54, the hold by its rises
      for (int index = 0; index < 6; index++) begin
        if (mm_pulse(port, index)) begin
          events.push_back(port_counter(port, 16 + index));
          amounts.push_back(1);
        end
      end
      model_hold[port] = gate_hold[port];
    end
    for (int ram = 0; ram < NumRams; ram++) begin
      if (evt_ecc_single[ram]) begin
        events.push_back(32'h80 + 8 * ram);
        amounts.push_back(1);
      end
      if (evt_ecc_double[ram]) begin
        events.push_back(32'h84 + 8 * ram);
        amounts.push_back(1);
      end
    end
    if (evt_flush) begin
      events.push_back(32'h30);
      amounts.push_back(1);
    end
    events.push_back(32'h34);
    amounts.push_back(lost);
    if (evt_tmr_clock[0]) begin
      events.push_back(32'h38);
      amounts.push_back(1);
    end
    if (evt_tmr_clock[1]) begin
      events.push_back(32'h3C);
      amounts.push_back(1);
    end
    if (evt_tmr_gcl) begin
      events.push_back(32'h40);
      amounts.push_back(1);
    end
    stage_events  = events;
    stage_amounts = amounts;
    stage_bytes   = bytes;
    flushed_events  = cleared;
    flushed_amounts = cleared_amounts;
    flushed_lost    = cleared_lost;
  end
end

// Expected value of a counter read whose first access cycle had the snapshot taken
function automatic logic [31:0] expected_counter(int address);
  int port = (address - 32'h3000) / 32'h100;
  int word = (address % 32'h100) / 4;
  if (address >= 32'h3000 && address < 32'h3800 && word == 1) return snap_bytes[port][31:0];
  if (address >= 32'h3000 && address < 32'h3800 && word == 2) return bytes_held[port][63:32];
  return snap_count.exists(address) ? 32'(snap_count[address]) : 32'h0;
endfunction

task automatic read_counter(int address);
  logic [31:0] data;
  apb.read(16'(address), data);
  check(data === expected_counter(address), $sformatf(
        "counter %04x read %08x, expected %08x", address, data, expected_counter(address)));
  if (address >= 32'h3000 && address < 32'h3800 && (address % 32'h100) / 4 == 1) begin
    bytes_held[(address-32'h3000)/32'h100] = snap_bytes[(address-32'h3000)/32'h100];
  end
endtask

// ---------------------------------------------------------------------------------------------
// Input defaults

task automatic clear_events();
  adm_evt_valid <= 1'b0;
  adm_evt <= '0;
  adm_evt_tc <= '0;
  adm_evt_refused <= '0;
  flush_clear <= 1'b0;
  evt_flush <= 1'b0;
  evt_ecc_single <= '0;
  evt_ecc_double <= '0;
  evt_tmr_clock <= '0;
  evt_tmr_gcl <= 1'b0;
  for (int port = 0; port < Ports; port++) begin
    evt_tx_frame[port] <= 1'b0;
    evt_tx_link_down[port] <= 1'b0;
    evt_tx_uncorrectable[port] <= 1'b0;
    evt_tx_flush[port] <= 1'b0;
    evt_tmr_gate[port] <= 1'b0;
    evt_gcl_swap[port] <= 1'b0;
    mm_count[port] <= '0;
    gate_hold[port] <= 1'b0;
  end
endtask

task automatic init_inputs();
  core_ready = 1'b0;
  flush_active = 1'b0;
  free_cells = '0;
  inj_ecc_done = '0;
  tmr_inj_gcl_done = 1'b0;
  for (int port = 0; port < Ports; port++) begin
    rx_ready[port]   = 1'b0;
    tx_ready[port]   = 1'b0;
    cells_used[port] = '0;
    for (int tc = 0; tc < NumTc; tc++) begin
      queue_level[port][tc] = '0;
      queue_held[port][tc]  = '0;
    end
    next_refusal[port] = '0;
    engine_copy_busy[port] = 0;
  end
  for (int index = 0; index < 2 * Ports; index++) ts_push_req[index] = 1'b0;
  apb_bus.psel = 1'b0;
  apb_bus.penable = 1'b0;
  apb_small.psel = 1'b0;
  apb_small.penable = 1'b0;
  adm_evt_valid = 1'b0;
  adm_evt = '0;
  adm_evt_tc = '0;
  adm_evt_refused = '0;
  flush_clear = 1'b0;
  evt_flush = 1'b0;
  evt_ecc_single = '0;
  evt_ecc_double = '0;
  evt_tmr_clock = '0;
  evt_tmr_gcl = 1'b0;
  for (int port = 0; port < Ports; port++) begin
    evt_tx_frame[port] = 1'b0;
    evt_tx_link_down[port] = 1'b0;
    evt_tx_uncorrectable[port] = 1'b0;
    evt_tx_flush[port] = 1'b0;
    evt_tmr_gate[port] = 1'b0;
    evt_gcl_swap[port] = 1'b0;
    mm_count[port] = '0;
    gate_hold[port] = 1'b0;
    mm_status[port] = '{verify_state: mts_mac_pkg::VerifyInitial, active: 1'b0, frag_size: 2'd0};
  end
endtask

task automatic check_reset_outputs(string when);
  check(
      apb_bus.pready === 1'b0 && apb_bus.prdata === '0 && apb_bus.pslverr === 1'b0 && irq === 1'b0,
      {"APB outputs not zero ", when});
  check(fdb_cmd_valid === 1'b0 && stream_cmd_valid === 1'b0 && gcl_cmd_valid === 1'b0, {
        "table command valid ", when});
  check(inj_ecc_req === '0 && tmr_inj_clock_valid === 1'b0 && tmr_inj_gcl_req === 1'b0, {
        "injection request ", when});
endtask

// ---------------------------------------------------------------------------------------------
// Tests

// Registers answer during the init sequence, table accesses wait for it
task automatic test_init();
  logic [31:0] data;
  apb.expect_read(16'h000, 32'h4D54_5300, "first access after reset");
  check(apb.waits == 2, $sformatf("register read took %0d wait states", apb.waits));
  apb.expect_read(16'h014, 32'h0, "STATUS during init");
  apb.write(16'h024, 32'h1);
  check(apb.waits == 0, "register write waited during init");
  apb.write(16'h024, 32'h0);
  foreach (init_free[index]) begin
    apb.read(init_free[index], data);
    check(apb.waits == 2, $sformatf(
          "read of %04x took %0d wait states during init", init_free[index], apb.waits));
  end
  foreach (init_probe[index]) begin
    fork
      begin
        repeat (40) @(posedge clk);
        core_ready <= 1'b1;
      end
      begin
        if (index % 2 == 0) apb.read(init_probe[index], data);
        else apb.write(init_probe[index], 32'h0);
      end
    join
    check(apb.waits >= 38, $sformatf(
          "table access %04x waited %0d cycles during init", init_probe[index], apb.waits));
    core_ready <= 1'b0;
    @(posedge clk);
  end

  // A read that waits returns the values of the cycle in which its wait ends, not those of an
  // earlier or a later cycle (OPER_CYCLE of port 1 is 0x200 in the status pattern)
  for (int shown = 0; shown < 2; shown++) begin
    status_pattern <= !shown;
    fork
      begin
        repeat (40) @(posedge clk);
        core_ready <= 1'b1;
        status_pattern <= 1'(shown);
        @(posedge clk);
        status_pattern <= !shown;
      end
      apb.read(16'h2138, data);
    join
    check(data === (shown ? 32'h200 : 32'h0), $sformatf(
          "read waiting for init returned %08x, pattern in its start cycle %0d", data, shown));
    core_ready <= 1'b0;
    status_pattern <= 1'b0;
    @(posedge clk);
  end

  core_ready <= 1'b1;
  @(posedge clk);
  apb.expect_read(16'h014, 32'h1, "STATUS after init");
endtask


task automatic test_payload();
  build_table(SmallPorts, 32'h1040_0444, 32'h0F, 32'd64);
  sweep(apb_payload);
  for (int port = SmallPorts; port < 8; port++) begin
    logic [15:0] probes[$];
    probes = '{
        16'(16'h1000 + 16'h100 * port),
        16'(16'h1008 + 16'h100 * port),
        16'(16'h1020 + 16'h100 * port),
        16'(16'h1060 + 16'h100 * port),
        16'(16'h1064 + 16'h100 * port),
        16'(16'h2000 + 16'h100 * port),
        16'(16'h2024 + 16'h100 * port),
        16'(16'h3000 + 16'h100 * port),
        16'(16'h3054 + 16'h100 * port),
        16'(16'h4000 + 16'h20 * port),
        16'(16'h500 + 16'h40 * port)
    };
    foreach (probes[index]) begin
      apb_payload.expect_read(probes[index], 0, "absent port");
      apb_payload.write(probes[index], 32'hFFFF_FFFF);
      apb_payload.expect_read(probes[index], 0, "absent port after a write");
    end
  end
endtask

task automatic test_port_config();
  logic [31:0] data;
  apb.write(16'h1300, 32'h0ABC_0051);
  apb.write(16'h1304, 32'h0012_3456);
  apb.write(16'h1308, 32'h0000_005A);
  apb.write(16'h130C, 32'h0000_0123);
  apb.write(16'h1310, 32'hFFFE_8000);
  apb.write(16'h1314, 32'h0001_4000);
  apb.write(16'h1318, 32'h0000_0ABC);
  apb.write(16'h1324, 32'd100);
  apb.write(16'h1328, 32'd7);
  @(negedge clk);
  check(cfg_port_enable[3] === 1'b1 && cfg_default_tc[3] === 3'd5 && cfg_default_vid[3] === 12'hABC,
        "PORT_CTRL outputs");
  check(cfg_pcp_map[3] === 24'h12_3456 && cfg_default_mask[3] === 8'h5A, "PCP map or mask");
  check(cfg_quota[3] === 11'h123, "quota output");
  check(cfg_rx_latency[3] === 32'hFFFE_8000 && cfg_tx_latency[3] === 32'h0001_4000, "latencies");
  check(cfg_guard_ns[3] === 16'h0ABC, "guard output");
  check(cfg_queue_limit[3][1] === 7'd32, "queue limit above the depth acts as the depth");
  check(cfg_queue_limit[3][2] === 7'd7 && cfg_queue_limit[3][0] === 7'd32, "queue limit");
  apb.expect_read(16'h1324, 32'd100, "queue limit reads back as written");
  check(cfg_port_enable[2] === 1'b0 && cfg_quota[2] === 11'd1024, "other port changed");

  // Status inputs
  rx_ready[6] = 1'b1;
  cells_used[6] = 11'd1000;
  queue_level[6][5] = 7'd17;
  free_cells = 11'd999;
  flush_active = 1'b1;
  apb.expect_read(16'h161C, {5'b0, 11'd1000, 14'b0, 2'b01}, "PORT_STATUS");
  apb.expect_read(16'h1654, 32'd17, "PORT_QUEUE_LEVEL");
  apb.expect_read(16'h001C, 32'd999, "FREE_CELLS");
  apb.expect_read(16'h0014, 32'h3, "STATUS with a flush");
  rx_ready[6] = 1'b0;
  cells_used[6] = '0;
  queue_level[6][5] = '0;
  free_cells = '0;
  flush_active = 1'b0;
  for (int offset = 0; offset < 'h40; offset += 4) begin
    logic [31:0] reset_value;
    reset_value = offset == 4 ? 32'h00FA_C688 : offset == 8 ? 32'hFF : offset == 'hC ? 1024
          : offset >= 'h20 ? 32 : 0;
    if (offset != 'h1C) apb.write(16'(16'h1300 + offset), reset_value);
  end

  // Scrub enable and flush command
  check(cfg_scrub_enable === 1'b1, "scrub enable at reset");
  apb.write(16'h010, 32'h0);
  @(negedge clk);
  check(cfg_scrub_enable === 1'b0, "scrub enable not cleared");
  apb.write(16'h010, 32'h1);
  fork
    apb.write(16'h018, 32'h1);
    begin
      int pulses = 0;
      repeat (8) begin
        @(negedge clk);
        if (flush_cmd) pulses++;
      end
      check(pulses == 1, $sformatf("CMD.FLUSH gave %0d pulses", pulses));
    end
  join
  apb.write(16'h018, 32'h0);
  repeat (3) @(negedge clk) check(!flush_cmd, "flush without FLUSH bit");

  // FLUSH_BUSY from the cycle after the CMD.FLUSH write, with the cell manager raising the flush
  // a cycle after the command pulse
  fork
    begin
      @(negedge clk iff flush_cmd === 1'b1);
      @(posedge clk);
      flush_active <= 1'b1;
    end
  join_none
  apb.write(16'h018, 32'h1);
  @(negedge clk);
  check(flush_cmd === 1'b1, "CMD.FLUSH pulse not in the cycle after the write");
  apb.expect_read(16'h0014, 32'h3, "STATUS right after CMD.FLUSH");
  flush_active <= 1'b0;
  @(posedge clk);

  // A CMD.FLUSH before INIT_DONE does nothing
  core_ready <= 1'b0;
  fork
    apb.write(16'h018, 32'h1);
    begin
      int pulses = 0;
      repeat (8) begin
        @(negedge clk);
        if (flush_cmd) pulses++;
      end
      check(pulses == 0, "CMD.FLUSH acted during the init sequence");
    end
  join
  apb.expect_read(16'h0014, 32'h0, "STATUS after CMD.FLUSH during init");
  core_ready <= 1'b1;
  @(posedge clk);
  @(posedge clk);
  apb.read(16'h018, data);
  check(data === 0, "CMD reads zero");
endtask

// MAC merge registers: outputs to the port, refused verify times, status and counters
task automatic test_mm();
  logic [31:0] refused[$] = '{32'd0, 32'd129, 32'd255, 32'h100, 32'h8000_0005, 32'hFFFF_FFFF};

  // Reset values on the outputs
  for (int port = 0; port < Ports; port++) begin
    check(
        mm_cfg[port].p_enable === 1'b0 && mm_cfg[port].verify_disable === 1'b0
          && mm_cfg[port].add_frag_size === 2'd0 && mm_cfg[port].verify_time_ms === 8'd10,
        $sformatf("port %0d MAC merge configuration at reset", port));
  end

  // MM_CTRL
  apb.write(16'h1260, 32'hFFFF_FFCD);
  @(negedge clk);
  check(
      mm_cfg[2].p_enable === 1'b1 && mm_cfg[2].verify_disable === 1'b0
        && mm_cfg[2].add_frag_size === 2'd0,
      "MM_CTRL 0xFFFFFFCD outputs");
  apb.expect_read(16'h1260, 32'h0000_0001, "MM_CTRL fields only");
  apb.write(16'h1260, 32'h0000_0032);
  @(negedge clk);
  check(
      mm_cfg[2].p_enable === 1'b0 && mm_cfg[2].verify_disable === 1'b1
        && mm_cfg[2].add_frag_size === 2'd3,
      "MM_CTRL 0x32 outputs");
  apb.expect_read(16'h1260, 32'h0000_0032, "MM_CTRL read back");
  check(mm_cfg[1].verify_disable === 1'b0 && mm_cfg[3].add_frag_size === 2'd0,
        "MM_CTRL reached another port");
  apb.write(16'h1260, 32'h0);

  // MM_VERIFY_TIME takes 1 to 128 and keeps its value through a refused write
  apb.write(16'h1764, 32'd1);
  @(negedge clk);
  check(mm_cfg[7].verify_time_ms === 8'd1, "verify time 1 not taken");
  apb.write(16'h1764, 32'd128);
  @(negedge clk);
  check(mm_cfg[7].verify_time_ms === 8'd128, "verify time 128 not taken");
  foreach (refused[index]) begin
    apb.write(16'h1764, refused[index], 1);
    @(negedge clk);
    check(mm_cfg[7].verify_time_ms === 8'd128, $sformatf(
          "refused verify time %08x changed the output", refused[index]));
    apb.expect_read(16'h1764, 32'd128, "verify time after a refused write");
  end
  check(mm_cfg[6].verify_time_ms === 8'd10, "verify time reached another port");
  apb.write(16'h1764, 32'd10);

  // MM_CLASS_PREEMPT is stored and read back
  apb.write(16'h1068, 32'hFFFF_FF5A);
  apb.expect_read(16'h1068, 32'h5A, "MM_CLASS_PREEMPT read back");
  apb.expect_read(16'h1168, 32'h0, "MM_CLASS_PREEMPT of another port");
  apb.write(16'h1068, 32'h0);

  // MM_STATUS shows the port's report
  mm_status[5] = '{verify_state: mts_mac_pkg::VerifySucceeded, active: 1'b1, frag_size: 2'd2};
  apb.expect_read(16'h156C, 32'h0000_0213, "MM_STATUS SUCCEEDED, active, a = 2");
  mm_status[5] = '{verify_state: mts_mac_pkg::VerifyFailed, active: 1'b0, frag_size: 2'd3};
  apb.expect_read(16'h156C, 32'h0000_0304, "MM_STATUS FAILED, a = 3");
  mm_status[5] = '{verify_state: mts_mac_pkg::VerifyVerifying, active: 1'b0, frag_size: 2'd0};
  apb.expect_read(16'h156C, 32'h0000_0002, "MM_STATUS VERIFYING");
  mm_status[5] = '{verify_state: mts_mac_pkg::VerifyDisabled, active: 1'b1, frag_size: 2'd1};
  apb.expect_read(16'h156C, 32'h0000_0110, "MM_STATUS DISABLED, active, a = 1");
  apb.expect_read(16'h146C, 32'h0000_0001, "MM_STATUS of another port");
  mm_status[5] = '{verify_state: mts_mac_pkg::VerifyInitial, active: 1'b0, frag_size: 2'd0};

  // MM_HOLD_ADVANCE and MM_RELEASE_ADVANCE follow the active state and addFragSize in MM_STATUS
  for (int active = 0; active < 2; active++) begin
    for (int size = 0; size < 4; size++) begin
      mm_status[5] = '{
          verify_state: mts_mac_pkg::VerifySucceeded,
          active: 1'(active),
          frag_size: 2'(size)
      };
      small_report = mm_status[5];
      apb.expect_read(16'h1570, hold_advance_spec(0, 1'(active), size), $sformatf(
                      "MM_HOLD_ADVANCE bus, active %0d, a = %0d", active, size));
      apb.expect_read(16'h1574, release_advance_spec(0), $sformatf(
                      "MM_RELEASE_ADVANCE bus, active %0d, a = %0d", active, size));
      apb.expect_read(16'h1470, hold_advance_spec(0, 0, 0), "MM_HOLD_ADVANCE of another port");
      apb_payload.expect_read(16'h1270, hold_advance_spec(1, 1'(active), size), $sformatf(
                              "MM_HOLD_ADVANCE payload, active %0d, a = %0d", active, size));
      apb_payload.expect_read(16'h1274, release_advance_spec(1), $sformatf(
                              "MM_RELEASE_ADVANCE payload, active %0d, a = %0d", active, size));
    end
  end
  mm_status[5] = '{verify_state: mts_mac_pkg::VerifyInitial, active: 1'b0, frag_size: 2'd0};
  small_report = mm_status[5];

  // One pulse of every event counts one, in its own counter only
  for (int port = 0; port < Ports; port++) begin
    for (int index = 0; index < 5; index++) begin
      longint previous[6];
      for (int word = 0; word < 6; word++) begin
        previous[word] = model_value(port_counter(port, 16 + word));
      end
      @(posedge clk);
      unique case (index)
        0: mm_count[port].frag_tx <= 1'b1;
        1: mm_count[port].frag_rx <= 1'b1;
        2: mm_count[port].assembly_ok <= 1'b1;
        3: mm_count[port].assembly_error <= 1'b1;
        default: mm_count[port].smd_error <= 1'b1;
      endcase
      @(posedge clk);
      mm_count[port] <= '0;
      repeat (3) @(posedge clk);
      for (int word = 0; word < 6; word++) begin
        apb.expect_read(
            16'(port_counter(port, 16 + word)), 32'(previous[word] + (word == index ? 1 : 0)),
            $sformatf("port %0d MAC merge counter %0d after a pulse of event %0d", port, word, index
            ));
      end
    end
  end

  // MM_HOLD counts the rises of the hold, not the cycles it is set
  for (int port = 0; port < Ports; port += 3) begin
    longint previous = model_value(port_counter(port, 21));
    @(posedge clk);
    gate_hold[port] <= 1'b1;
    repeat (6) @(posedge clk);
    gate_hold[port] <= 1'b0;
    @(posedge clk);
    gate_hold[port] <= 1'b1;
    @(posedge clk);
    gate_hold[port] <= 1'b0;
    repeat (3) @(posedge clk);
    apb.expect_read(16'(port_counter(port, 21)), 32'(previous + 2), $sformatf(
                    "port %0d MM_HOLD after two rises", port));
    read_counter(port_counter(port, 21));
  end
endtask

// Random events on every counter with reads in between
task automatic test_counters(int cycles);
  bit done = 0;
  int reads = 0;
  fork
    begin
      repeat (cycles) begin
        @(posedge clk);
        adm_evt_valid <= $urandom_range(0, 1);
        adm_evt.port <= 3'($urandom_range(0, Ports - 1));
        adm_evt.drop <= drop_reason_e'($urandom_range(0, 9));
        adm_evt.length <= 11'($urandom_range(1, 2047));
        adm_evt.copies <= 8'($urandom());
        adm_evt_tc <= 3'($urandom());
        adm_evt_refused <= $urandom_range(0, 3) == 0 ? 8'($urandom()) : 8'h0;
        for (int port = 0; port < Ports; port++) begin
          evt_tx_frame[port] <= $urandom_range(0, 3) == 0;
          evt_tx_link_down[port] <= $urandom_range(0, 9) == 0;
          evt_tx_uncorrectable[port] <= $urandom_range(0, 9) == 0;
          evt_tx_flush[port] <= $urandom_range(0, 19) == 0;
          evt_tmr_gate[port] <= $urandom_range(0, 9) == 0;
          mm_count[port] <= 5'($urandom()) & 5'($urandom()) & 5'($urandom());
          if ($urandom_range(0, 7) == 0) gate_hold[port] <= !gate_hold[port];
          for (int tc = 0; tc < NumTc; tc++) begin
            queue_level[port][tc] <= 7'($urandom_range(0, 64));
            queue_held[port][tc]  <= 7'($urandom_range(0, 64));
          end
        end
        flush_clear <= $urandom_range(0, 49) == 0;
        evt_flush <= $urandom_range(0, 49) == 0;
        evt_ecc_single <= 7'($urandom()) & 7'($urandom());
        evt_ecc_double <= 7'($urandom()) & 7'($urandom()) & 7'($urandom());
        evt_tmr_clock <= 2'($urandom());
        evt_tmr_gcl <= $urandom_range(0, 3) == 0;
      end
      @(posedge clk);
      clear_events();
      for (int port = 0; port < Ports; port++) begin
        for (int tc = 0; tc < NumTc; tc++) begin
          queue_level[port][tc] <= '0;
          queue_held[port][tc]  <= '0;
        end
      end
      done = 1;
    end
    begin
      while (!done) begin
        int choice = $urandom_range(0, 9);
        int address;
        if (choice < 6) address = port_counter($urandom_range(0, Ports - 1), $urandom_range(0, 21));
        else if (choice < 8)
          address = 32'h4000 + 32'h20 * $urandom_range(0, 7) + 4 * $urandom_range(0, 7);
        else
          address = $urandom_range(
              0, 1
          ) ? 32'h30 + 4 * $urandom_range(
              0, 4
          ) : 32'h80 + 4 * $urandom_range(
              0, 13
          );
        read_counter(address);
        reads++;
        if ($urandom_range(0, 2) == 0) begin
          int port = $urandom_range(0, Ports - 1);
          read_counter(port_counter(port, 1));
          read_counter(port_counter(port, 2));
        end
      end
    end
  join
  repeat (4) @(posedge clk);

  // Every counter once more, now quiet
  for (int port = 0; port < Ports; port++) begin
    for (int word = 0; word < 22; word++) read_counter(port_counter(port, word));
    for (int tc = 0; tc < 8; tc++) read_counter(32'h4000 + 32'h20 * port + 4 * tc);
  end
  for (int offset = 'h30; offset <= 'h40; offset += 4) read_counter(offset);
  for (int offset = 'h80; offset <= 'hB4; offset += 4) read_counter(offset);
  check(reads > 50, "too few counter reads");
endtask

// An event two cycles previous a read's first access cycle counts in it, a later one does not
task automatic test_counter_race();
  int address = port_counter(4, 0);
  // Explicit same-cycle case
  for (int offset = -3; offset <= 1; offset++) begin
    longint previous;
    logic [31:0] data;
    @(posedge clk);
    previous = model_value(address);
    fork
      begin
        repeat (2) @(posedge clk);
        apb.read(16'(address), data);
      end
      begin
        // The read's first access cycle is three cycles after this edge
        repeat (3 + offset) @(posedge clk);
        adm_evt.port   <= 3'd4;
        adm_evt.drop   <= DropNone;
        adm_evt.length <= 11'd64;
        adm_evt_valid  <= 1'b1;
        @(posedge clk);
        adm_evt_valid <= 1'b0;
      end
    join
    check(data === 32'(previous + (offset <= -2 ? 1 : 0)), $sformatf(
          "event at read cycle %0d: read %0d, previous %0d", offset, data, previous));
    repeat (3) @(posedge clk);
    apb.expect_read(16'(address), 32'(previous + 1), "count kept after a same-cycle read");
  end
endtask

task automatic test_flush_counts();
  longint lost_before = model_value(32'h34);
  longint drops_before[Ports];

  for (int port = 0; port < Ports; port++) drops_before[port] = model_value(port_counter(port, 12));

  // A frame from port 2 that the flush dropped counts at port 2 only. Its event names copies here
  // to show that the clear ignores the mask.
  @(posedge clk);
  adm_evt_valid <= 1'b1;
  adm_evt.port <= 3'd2;
  adm_evt.drop <= DropFlush;
  adm_evt.length <= 11'd200;
  adm_evt.copies <= 8'hA0;
  @(posedge clk);
  adm_evt_valid <= 1'b0;
  adm_evt.copies <= '0;
  repeat (3) @(posedge clk);

  // Each queue holds port + class descriptors and three places reserved by frames that admission
  // dropped, which count nowhere
  for (int port = 0; port < Ports; port++) begin
    for (int tc = 0; tc < NumTc; tc++) begin
      queue_held[port][tc]  <= 7'(port + tc);
      queue_level[port][tc] <= 7'(port + tc + 3);
    end
  end
  flush_clear <= 1'b1;
  evt_tx_flush[2] <= 1'b1;
  adm_evt_valid <= 1'b1;
  adm_evt.port <= 3'd2;
  adm_evt.drop <= DropFlush;
  adm_evt.length <= 11'd100;
  @(posedge clk);
  clear_events();
  evt_flush <= 1'b1;
  @(posedge clk);
  evt_flush <= 1'b0;
  for (int port = 0; port < Ports; port++) begin
    for (int tc = 0; tc < NumTc; tc++) begin
      queue_held[port][tc]  <= '0;
      queue_level[port][tc] <= '0;
    end
  end
  repeat (4) @(posedge clk);

  // Each port keeps 8p + 28 copies, and port 2 counts three more
  for (int port = 0; port < Ports; port++) begin
    automatic longint expected = 8 * port + 28 + 3 * (port == 2);
    check(model_value(port_counter(port, 12)) - drops_before[port] == expected, $sformatf(
          "flush model of port %0d", port));
    read_counter(port_counter(port, 12));
  end
  read_counter(32'h34);
  read_counter(32'h30);
  check(model_value(32'h34) - lost_before == 3 + 8 * 28 + 8 * 28, "flush lost model");
endtask

// The 64-bit byte count across its low word wrap, read around the carry
task automatic test_byte_carry();
  longint target;
  target = 64'h1_0000_0000 - model_bytes[6];
  @(posedge clk);
  adm_evt.port   <= 3'd6;
  adm_evt.drop   <= DropNone;
  adm_evt.length <= 11'd2047;
  adm_evt_valid  <= 1'b1;
  repeat (int'(target / 2047) - 3) @(posedge clk);
  adm_evt_valid <= 1'b0;
  repeat (3) @(posedge clk);
  // Each step's event lands two cycles before its read's first access cycle, so the read that
  // follows the wrap samples the carry still pending into the high word
  for (int step = 0; step < 12; step++) begin
    fork
      begin
        repeat (2) @(posedge clk);
        read_counter(port_counter(6, 1));
      end
      begin
        @(posedge clk);
        adm_evt.length <= 11'd1024;
        adm_evt_valid  <= 1'b1;
        @(posedge clk);
        adm_evt_valid <= 1'b0;
      end
    join
    read_counter(port_counter(6, 2));
  end
  check(model_bytes[6] > 64'h1_0000_0000, "byte count did not pass the wrap");
endtask

// Interrupt status, mask, irq timing and the W1C race
task automatic pulse_source(int source);
  @(posedge clk);
  unique case (source)
    0: evt_ecc_single <= 7'h10;
    1: evt_ecc_double <= 7'h02;
    2: evt_flush <= 1'b1;
    3: evt_tmr_gate[5] <= 1'b1;
    5: evt_gcl_swap[1] <= 1'b1;
    6, 7: begin
      for (int index = 0; index < 5; index++) begin
        ts_push_req[6]  <= 1'b1;
        ts_push_item[6] <= '0;
        @(posedge clk);
      end
      ts_push_req[6] <= 1'b0;
    end
    10: rx_ready[3] <= 1'b1;
    default: ;
  endcase
  @(posedge clk);
  clear_events();
endtask

task automatic test_interrupts();
  logic [31:0] data;
  apb.write(16'h020, 32'h7FF);
  apb.expect_read(16'h020, 32'h0, "INT_STATUS clear");
  foreach (irq_sources[index]) begin
    int source = irq_sources[index];
    pulse_source(source);
    repeat (3) @(posedge clk);
    apb.read(16'h020, data);
    check(data[source] === 1'b1, $sformatf("source %0d did not set INT_STATUS (%03x)", source, data
          ));
    check(irq === 1'b0, "irq with a zero mask");

    // Mask on: irq follows the mask one cycle after the write
    apb.write(16'h024, 32'(1) << source);
    @(negedge clk);
    check(irq === 1'b0, "irq previous the registered cycle");
    @(negedge clk);
    check(irq === 1'b1, $sformatf("irq for source %0d", source));
    @(posedge clk);
    apb.write(16'h020, 32'h7FF);
    @(negedge clk);
    @(negedge clk);
    check(irq === 1'b0, "irq after the clear");
    apb.write(16'h024, 32'h0);
    @(posedge clk);
  end
  // Clear the timestamp FIFO used above
  ts_fifo[6].delete();
  ts_refresh();
  apb.write(16'h028, 32'hFFFF);
  apb.write(16'h020, 32'h7FF);

  // A source in the cycle of the clear leaves the bit set, one a cycle earlier is cleared
  for (int lead = 0; lead < 2; lead++) begin
    @(posedge clk);
    if (lead == 1) begin
      evt_ecc_single <= 7'h01;
      @(posedge clk);
      evt_ecc_single <= '0;
    end
    fork
      apb.write(16'h020, 32'h1);
      begin
        if (lead == 0) begin
          evt_ecc_single <= 7'h01;
          @(posedge clk);
          evt_ecc_single <= '0;
        end
      end
    join
    apb.read(16'h020, data);
    if (lead == 0) check(data[0] === 1'b1, "a source in the clear cycle was lost");
    else check(data[0] === 1'b0, "the clear left a source of the cycle previous set");
    apb.write(16'h020, 32'h1);
  end
  apb.expect_read(16'h020, 32'h0, "INT_STATUS at the end");
  rx_ready[3] <= 1'b0;
  repeat (3) @(posedge clk);
  apb.write(16'h020, 32'h7FF);
endtask


// Timestamp FIFOs: fields, pop on TS_RES_NS only, overflow, a push between sample and pop
task automatic push_ts(int index, ts_item_t item);
  @(posedge clk);
  ts_push_req[index]  <= 1'b1;
  ts_push_item[index] <= item;
  @(posedge clk);
  ts_push_req[index] <= 1'b0;
  @(posedge clk);
endtask

task automatic test_ts_fifo();
  ts_item_t items[3];
  logic [31:0] data;
  int pops;
  for (int index = 0; index < 3; index++) begin
    items[index].entry.msg_type = 4'(index + 1);
    items[index].entry.seq_id = 16'hA000 + 16'(index);
    items[index].entry.stamp.ns = 64'h1122_3344_5566_7700 + 64'(index);
    items[index].entry.stamp.frac = 16'hBEE0 + 16'(index);
    items[index].res = 48'h9988_7766_5544 + 48'(index);
  end

  // Port 5 transmit FIFO
  pops = ts_pops;
  apb.expect_read(16'h0670, 32'h0, "empty FIFO RES_NS");
  check(ts_pops == pops, "pop of an empty FIFO");
  push_ts(11, items[0]);
  push_ts(11, items[1]);
  for (int index = 0; index < 2; index++) begin
    apb.expect_read(16'h0660, {1'b1, 11'b0, items[index].entry.msg_type, items[index].entry.seq_id},
                    "TS_INFO");
    apb.expect_read(16'h0664, items[index].entry.stamp.ns[63:32], "TS_NS_HI");
    apb.expect_read(16'h0668, items[index].entry.stamp.ns[31:0], "TS_NS_LO");
    apb.expect_read(16'h066C, {items[index].entry.stamp.frac, items[index].res[15:0]}, "TS_FRAC");
    apb.expect_read(16'h0660, {1'b1, 11'b0, items[index].entry.msg_type, items[index].entry.seq_id},
                    "TS_INFO read twice");
    apb.expect_read(16'h0670, items[index].res[47:16], "TS_RES_NS");
  end
  apb.expect_read(16'h0660, 32'h0, "TS_INFO once empty");
  check(ts_pops == pops + 2, "pops of two entries");

  // A push that lands after the sample of an empty FIFO stays for the next read
  @(posedge clk);
  fork
    apb.read(16'h0670, data);
    begin
      repeat (2) @(posedge clk);
      ts_push_req[11]  <= 1'b1;
      ts_push_item[11] <= items[2];
      @(posedge clk);
      ts_push_req[11] <= 1'b0;
    end
  join
  check(data === 32'h0, "read of an empty FIFO returned the late entry");
  check(ts_pops == pops + 2, "late entry popped");
  apb.expect_read(16'h0670, items[2].res[47:16], "late entry kept");

  // A push in the start cycle of a TS_RES_NS read, one cycle later or in its pready cycle. The
  // read pops in its start cycle, so an empty FIFO keeps the new entry and a full one takes it
  // into the freed place without an overflow.
  for (int full = 0; full < 2; full++) begin
    for (int delay = 0; delay < 3; delay++) begin
      int expected_size;
      pops = ts_pops;
      if (full) for (int index = 0; index < 4; index++) push_ts(11, items[index%2]);
      fork
        apb.read(16'h0670, data);
        begin
          repeat (delay + 1) @(posedge clk);
          ts_push_req[11]  <= 1'b1;
          ts_push_item[11] <= items[2];
          @(posedge clk);
          ts_push_req[11] <= 1'b0;
        end
      join
      // The FIFO model takes the push on the same rising edge, so it is read after that edge
      @(negedge clk);
      expected_size = full ? 4 : 1;
      check(data === (full ? items[0].res[47:16] : 32'h0), $sformatf(
            "read of a %s FIFO with a push %0d cycles after its start returned %08x",
            full ? "full" : "empty",
            delay,
            data
            ));
      check(ts_pops == pops + full, $sformatf(
            "%0d pops of a %s FIFO", ts_pops - pops, full ? "full" : "empty"));
      if (full) begin
        check(ts_pop_cycle == apb.first_access, $sformatf(
              "pop in cycle %0d, read started in %0d", ts_pop_cycle, apb.first_access));
      end
      check(ts_fifo[11].size() == expected_size, $sformatf(
            "%s FIFO holds %0d entries after a push %0d cycles into a read",
            full ? "full" : "empty",
            ts_fifo[11].size(),
            delay
            ));
      apb.read(16'h028, data);
      check(data[13] === 1'b0, $sformatf(
            "push %0d cycles into a read of a %s FIFO overflowed", delay, full ? "full" : "empty"));
      for (int index = 1; index < expected_size; index++) begin
        apb.expect_read(16'h0670, items[index%2].res[47:16], "older entry after the push");
      end
      apb.expect_read(16'h0670, items[2].res[47:16], "pushed entry kept");
      apb.expect_read(16'h0660, 32'h0, "FIFO drained");
    end
  end

  // Two pushes during one read of a full FIFO: the first takes the freed place, the second
  // finds the FIFO full again
  for (int index = 0; index < 4; index++) push_ts(11, items[index%2]);
  fork
    apb.read(16'h0670, data);
    begin
      @(posedge clk);
      ts_push_req[11]  <= 1'b1;
      ts_push_item[11] <= items[2];
      repeat (2) @(posedge clk);
      ts_push_req[11] <= 1'b0;
    end
  join
  check(data === items[0].res[47:16], "read of a full FIFO with two pushes");
  repeat (2) @(posedge clk);
  apb.read(16'h028, data);
  check(data[13] === 1'b1, "second push into a refilled FIFO did not overflow");
  apb.write(16'h028, 32'h2000);
  ts_fifo[11].delete();
  ts_refresh();

  // Receive FIFO of port 0 is separate
  push_ts(0, items[1]);
  apb.expect_read(16'h0670, 32'h0, "transmit FIFO of port 5 empty");
  apb.expect_read(16'h0510, items[1].res[47:16], "receive FIFO of port 0");

  // Overflow bits
  for (int index = 0; index < 5; index++) push_ts(2 * 7, items[0]);
  for (int index = 0; index < 5; index++) push_ts(2 * 4 + 1, items[0]);
  repeat (3) @(posedge clk);
  apb.expect_read(16'h028, 32'h1080, "TS_OVERFLOW");
  apb.write(16'h028, 32'h0080);
  apb.expect_read(16'h028, 32'h1000, "TS_OVERFLOW after clearing the receive bit");
  apb.write(16'h028, 32'hFFFF);
  ts_fifo[14].delete();
  ts_fifo[9].delete();
  ts_refresh();
  apb.write(16'h020, 32'h7FF);
endtask

// FDB commands against the stub
task automatic fdb_run(logic [2:0] op, output logic [31:0] status);
  apb.write(16'h210, 32'(op));
  do apb.read(16'h214, status); while (status[0]);
endtask

task automatic test_fdb();
  logic [31:0] status;
  logic [47:0] da;
  logic [11:0] vid;
  int commands;

  da  = 48'h001B_2100_0000;
  vid = 12'd100;
  apb.write(16'h200, da[31:0]);
  apb.write(16'h204, {4'b0, vid, da[47:32]});
  apb.write(16'h208, 32'h0000_8A3C);
  apb.write(16'h20C, 32'h0000_0000);
  fdb_stall = 1;
  apb.write(16'h210, 32'd1);
  apb.read(16'h214, status);
  check(status[0] === 1'b1, "FDB BUSY after the command write");
  check(apb.waits == 2, "FDB read waited for the command");

  // A write of the group waits while busy, a read answers at once
  fork
    apb.write(16'h200, da[31:0]);
    begin
      repeat (20) @(posedge clk);
      fdb_stall = 0;
    end
  join
  check(apb.waits >= 18, "FDB write did not wait for the command");
  check(
      fdb_last.op == FdbInsert && fdb_last.da == da && fdb_last.vid == vid
          && fdb_last.mask == 8'h3C && fdb_last.stream == 6'h0A && fdb_last.stream_valid,
      "FDB command fields");
  apb.expect_read(16'h214, 32'h0, "FDB STATUS after INSERT");
  apb.expect_read(16'h20C, {23'b0, fdb_hash(da, vid), da[2:1]}, "FDB_INDEX after INSERT");

  // INSERT into a full set
  apb.write(16'h20C, 32'h0000_0155);
  apb.write(16'h200, da[31:0] | 32'h1);
  fdb_run(3'd1, status);
  check(status === 32'h2, "FULL after INSERT");
  apb.expect_read(16'h20C, 32'h155, "FDB_INDEX unchanged after a full INSERT");

  // DELETE
  fdb_run(3'd2, status);
  check(status === 32'h4, "NOT_FOUND after DELETE");
  apb.write(16'h200, da[31:0]);
  fdb_run(3'd2, status);
  check(status === 32'h0, "DELETE status");

  // READ
  fdb_run(3'd3, status);
  check(status === 32'h0, "READ status");
  apb.expect_read(16'h208, 32'h0000_AAC3, "FDB_DATA after READ");
  apb.expect_read(16'h20C, {23'b0, fdb_hash(da, vid), da[2:1]}, "FDB_INDEX after READ");
  apb.write(16'h200, da[31:0] | 32'h1);
  apb.write(16'h208, 32'h0000_0011);
  fdb_run(3'd3, status);
  check(status === 32'h4, "NOT_FOUND after READ");
  apb.expect_read(16'h208, 32'h0000_0011, "FDB_DATA unchanged after a missed READ");

  // READ_INDEX
  apb.write(16'h20C, {23'b0, 7'd20, 2'd1});
  fdb_run(3'd4, status);
  check(status === 32'h10, "VALID after READ_INDEX");
  apb.expect_read(16'h200, 32'h0304_0506 ^ 32'd20, "FDB_KEY_LO after READ_INDEX");
  apb.expect_read(16'h204, {4'b0, 12'h345, 16'h0102}, "FDB_KEY_HI after READ_INDEX");
  apb.expect_read(16'h208, 32'h0000_115A, "FDB_DATA after READ_INDEX");
  apb.write(16'h20C, {23'b0, 7'd21, 2'd2});
  fdb_run(3'd4, status);
  check(status === 32'h8, "DOUBLE after READ_INDEX");

  // CLEAR, and operation codes that do nothing
  fdb_run(3'd5, status);
  check(status === 32'h0, "CLEAR status");
  commands = fdb_commands;
  foreach (fdb_nops[index]) begin
    apb.write(16'h210, fdb_nops[index]);
    apb.expect_read(16'h214, 32'h0, "no command for an unused code");
  end
  repeat (10) @(posedge clk);
  check(fdb_commands == commands, "unused FDB code started a command");
  apb.read(16'h020, status);
  check(status[IntFdbDone] === 1'b1, "FDB_DONE interrupt");
  apb.write(16'h020, 32'h7FF);
endtask


task automatic stream_run(logic [1:0] op, output logic [31:0] status);
  apb.write(16'h32C, 32'(op));
  do apb.read(16'h330, status); while (status[0]);
endtask

task automatic test_stream();
  logic [31:0] status;
  int commands;
  apb.write(16'h300, 32'd9);
  apb.write(16'h304, 32'h00A5_1503);
  apb.write(16'h308, 32'h0000_1234);
  stream_stall = 1;
  apb.write(16'h32C, 32'd1);
  apb.read(16'h330, status);
  check(status[0] === 1'b1, "stream BUSY after the command write");
  fork
    apb.write(16'h300, 32'd9);
    begin
      repeat (20) @(posedge clk);
      stream_stall = 0;
    end
  join
  check(apb.waits >= 18, "stream write did not wait for the command");
  check(
      stream_last.op == StreamWrite && stream_last.stream == 6'd9
          && stream_last.cfg.gen_enable && stream_last.cfg.rec_enable && !stream_last.cfg.match
          && stream_last.cfg.history_length == 6'h15 && stream_last.cfg.rtag_mask == 8'hA5
          && stream_last.cfg.timeout == 16'h1234,
      "stream WRITE fields");
  apb.expect_read(16'h330, 32'h0, "stream STATUS after WRITE");

  stream_run(2'd3, status);
  check(stream_last.op == StreamReset && status === 32'h0, "stream RESET");
  apb.expect_read(16'h304, 32'h00A5_1503, "STREAM_CFG kept after RESET");

  stream_run(2'd2, status);
  check(status === 32'h0, "stream READ status");
  apb.expect_read(16'h304, 32'h0096_1105, "STREAM_CFG after READ");
  apb.expect_read(16'h308, 32'h0000_BEEF, "STREAM_TIMEOUT after READ");
  apb.expect_read(16'h30C, 32'h2009_1009, "STREAM_SEQ after READ");
  apb.expect_read(16'h310, 32'h1, "STREAM_STATE after READ");
  apb.expect_read(16'h314, 32'hA5A5_0009, "STREAM_HISTORY after READ");
  for (int count = 0; count < 5; count++) begin
    apb.expect_read(16'(16'h318 + 4 * count), 32'(32'h100 * (count + 1) + 9), "stream counter");
  end
  apb.write(16'h300, 32'd63);
  stream_run(2'd2, status);
  check(status === 32'h2, "stream DOUBLE after READ");

  commands = stream_commands;
  apb.write(16'h32C, 32'd0);
  apb.expect_read(16'h330, 32'h2, "no stream command for code 0, DOUBLE kept");
  repeat (10) @(posedge clk);
  check(stream_commands == commands, "stream code 0 started a command");
  apb.read(16'h020, status);
  check(status[IntStreamDone] === 1'b1, "STREAM_DONE interrupt");
  apb.write(16'h020, 32'h7FF);
endtask

// Gate control lists: admin bank through the store, refusals while pending, ConfigChange
task automatic test_gcl();
  logic [31:0] data;
  int commands;
  logic [15:0] base = 16'h2200;

  apb.write(base + 16'h24, 32'd5);
  apb.write(base + 16'h28, 32'h3C);
  apb.write(base + 16'h2C, 32'd1000);
  apb.write(base + 16'h28, 32'hFFFF_F281);
  apb.write(base + 16'h2C, 32'd2000);
  check(admin_gates_model[2][5] == 8'h3C && admin_interval_model[2][5] == 1000, "admin entry 5");
  check(admin_gates_model[2][6] == 8'h81 && admin_interval_model[2][6] == 2000, "admin entry 6");
  check(admin_op_model[2][5] == 2'd0 && admin_op_model[2][6] == 2'd2, "admin operations");
  apb.expect_read(base + 16'h24, 32'd7, "ADMIN_INDEX steps on writes");
  apb.write(base + 16'h24, 32'd5);
  apb.expect_read(base + 16'h28, 32'h3C, "ADMIN_GATES of entry 5");
  apb.expect_read(base + 16'h24, 32'd5, "ADMIN_GATES read keeps the index");
  apb.expect_read(base + 16'h2C, 32'd1000, "ADMIN_INTERVAL of entry 5");
  apb.expect_read(base + 16'h28, 32'h281, "ADMIN_GATES with OP of entry 6");
  apb.expect_read(base + 16'h2C, 32'd2000, "ADMIN_INTERVAL of entry 6");
  apb.expect_read(base + 16'h24, 32'd7, "ADMIN_INDEX steps on interval reads");
  apb.write(base + 16'h24, 32'd63);
  apb.write(base + 16'h2C, 32'd3000);
  apb.expect_read(base + 16'h24, 32'd0, "ADMIN_INDEX wraps");
  check(admin_interval_model[2][63] == 3000, "admin entry 63");

  // An admin read completes 8 cycles after its grant, whatever the wait for the grant
  for (int trial = 0; trial < 8; trial++) begin
    longint done;
    apb.write(base + 16'h24, 32'd5 + 32'(trial % 2));
    apb.read(base + (trial % 2 == 0 ? 16'h28 : 16'h2C), data);
    done = apb.first_access + apb.waits;
    check(data === (trial % 2 == 0 ? 32'h3C : 32'd2000), $sformatf("timed admin read %0d", trial));
    check(done == gcl_grant_cycle + 8, $sformatf(
          "admin read granted in cycle %0d completed in %0d", gcl_grant_cycle, done));
  end

  // Parameters
  apb.write(base + 16'h10, 32'h1111_2222);
  apb.write(base + 16'h14, 32'h0000_0033);
  apb.write(base + 16'h18, 32'd100000);
  apb.write(base + 16'h1C, 32'd500);
  apb.write(base + 16'h20, 32'd2);
  apb.write(base + 16'h00, 32'd1);
  @(negedge clk);
  check(
      cfg_admin_base[2] == 64'h33_1111_2222 && cfg_admin_cycle[2] == 100000
          && cfg_admin_extension[2] == 500 && cfg_admin_length[2] == 2 && cfg_gate_enable[2],
      "admin parameter outputs");

  // ConfigChange waits for the engine, T0 is its first access cycle
  next_refusal[2] = '0;
  apb.write(base + 16'h04, 32'h1);
  check(change_requests[2] == 1 && change_first[2] == apb.first_access, $sformatf(
        "change request started in cycle %0d, access in %0d", change_first[2], apb.first_access));
  check(apb.waits >= 3, "ConfigChange did not wait for its answer");
  apb.expect_read(base + 16'h08, 32'h1, "PENDING");

  // While pending: parameter and list writes refused, reads, index and control served
  commands = gcl_commands;
  foreach (refused_offsets[index]) begin
    apb.write(base + refused_offsets[index], 32'h5A5A_5A5A, 1'b1);
  end
  apb.write(base + 16'h04, 32'h1, 1'b1);
  check(change_requests[2] == 1, "ConfigChange while pending reached the engine");
  check(
      cfg_admin_base[2] == 64'h33_1111_2222 && cfg_admin_cycle[2] == 100000
          && cfg_admin_extension[2] == 500 && cfg_admin_length[2] == 2,
      "refused write took effect");
  apb.write(base + 16'h24, 32'd5);
  apb.expect_read(base + 16'h28, 32'h3C, "admin read while pending");
  apb.write(base + 16'h00, 32'd0);
  @(negedge clk);
  check(!cfg_gate_enable[2], "GCL_CTRL while pending");
  apb.write(base + 16'h00, 32'd1);
  check(gcl_commands == commands + 1, "refused list write reached the store");
  apb.expect_read(base + 16'h08, 32'h801, "ERR_WRITE set");
  apb.write(base + 16'h08, 32'h800);
  apb.expect_read(base + 16'h08, 32'h1, "ERR_WRITE cleared");

  // Cancel, and both bits cancel alone
  apb.write(base + 16'h04, 32'h2);
  @(negedge clk);
  check(cancels[2] == 1, "cancel pulse");
  apb.expect_read(base + 16'h08, 32'h0, "PENDING after cancel");
  apb.write(base + 16'h04, 32'h3);
  @(negedge clk);
  check(cancels[2] == 2 && change_requests[2] == 1, "both bits did more than cancel");

  // A refused ConfigChange: error bits and the interrupt, no pslverr
  apb.write(16'h020, 32'h7FF);
  next_refusal[2] = '{
      refused: 1'b1,
      err_pending: 1'b0,
      err_length: 1'b1,
      err_cycle: 1'b0,
      err_interval: 1'b1
  };
  apb.write(base + 16'h04, 32'h1);
  apb.expect_read(base + 16'h08, 32'h500, "ERR_LENGTH and ERR_INTERVAL");
  apb.read(16'h020, data);
  check(data[IntGclRefused] === 1'b1, "GCL_REFUSED interrupt");
  apb.write(base + 16'h08, 32'hF00);
  apb.write(16'h020, 32'h7FF);

  // The engine finds a change pending after all: refused as a write
  next_refusal[2] = '{
      refused: 1'b1,
      err_pending: 1'b1,
      err_length: 1'b0,
      err_cycle: 1'b0,
      err_interval: 1'b0
  };
  apb.write(base + 16'h04, 32'h1, 1'b1);
  apb.expect_read(base + 16'h08, 32'h800, "ERR_WRITE from the engine");
  apb.read(16'h020, data);
  check(data[IntGclRefused] === 1'b0, "GCL_REFUSED for a pending refusal");
  apb.write(base + 16'h08, 32'h800);
  next_refusal[2] = '0;

  // Admin list accesses wait for the copy-back
  engine_copy_busy[2] = 1;
  fork
    apb.read(base + 16'h28, data);
    begin
      repeat (30) @(posedge clk);
      engine_copy_busy[2] = 0;
    end
  join
  check(apb.waits >= 28, "admin read did not wait for the copy-back");

  // The store refuses a list write
  store_refuse = 1;
  apb.write(base + 16'h24, 32'd10);
  apb.write(base + 16'h2C, 32'd4444, 1'b1);
  apb.expect_read(base + 16'h24, 32'd10, "index stepped on a refused write");
  apb.expect_read(base + 16'h08, 32'h800, "ERR_WRITE from the store");
  apb.write(base + 16'h08, 32'h800);
  store_refuse   = 0;

  // Engine status
  status_pattern = 1;
  apb.expect_read(16'h250C, {10'b0, 6'd45, 8'b0, 8'hFF}, "GCL_OPER_STATE");
  apb.expect_read(16'h2508, 32'h4, "OPER_VALID");
  apb.expect_read(16'h2530, 32'h0000_0015, "OPER_START_LO");
  apb.expect_read(16'h2534, 32'h0000_0003, "OPER_START_HI");
  apb.expect_read(16'h2538, 32'h600, "OPER_CYCLE");
  apb.expect_read(16'h253C, 32'h7C, "OPER_EXTENSION");
  apb.expect_read(16'h2540, 32'd8, "OPER_LENGTH");
  apb.expect_read(16'h2544, 32'h5, "CHANGE_TIME_LO");
  apb.expect_read(16'h2548, 32'h7, "CHANGE_TIME_HI");
  apb.expect_read(16'h254C, 32'h1, "HOLD_STATE of port 5");
  apb.expect_read(16'h264C, 32'h0, "HOLD_STATE of port 6");
  status_pattern = 0;
  for (int offset = 0; offset <= 'h24; offset += 4) begin
    if (offset != 4 && offset != 8 && offset != 'hC) apb.write(base + 16'(offset), 32'h0);
  end
endtask


// PTP commands: strobes in the first access cycle, completion four cycles later
task automatic test_ptp();
  logic [31:0] data;
  longint acted;
  apb.write(16'h100, 32'h0000_0002);
  apb.write(16'h104, 32'h8000_0000);
  @(negedge clk);
  check(cfg_increment == 64'h2_8000_0000, "increment output");
  apb.write(16'h110, 32'hAAAA_0001);
  apb.write(16'h114, 32'hBBBB_0002);
  apb.write(16'h118, 32'hCCCC_0003);
  apb.write(16'h120, 32'hFFFF_FFFF);
  apb.write(16'h124, 32'hFFFF_FF00);
  apb.write(16'h128, 32'h1000_0000);

  // Snapshot alone acts four cycles after the first access cycle
  apb.write(16'h108, 32'h1);
  acted = snap_time + 4;
  check(apb.waits == 4, $sformatf("PTP_CMD took %0d wait states", apb.waits));
  apb.expect_read(16'h134, 32'(acted), "SNAP_NS_LO");
  apb.expect_read(16'h130, 32'(acted >> 32), "SNAP_NS_HI");
  apb.expect_read(16'h138, 32'h1234_0000, "SNAP_FRAC");
  apb.expect_read(16'h144, 32'(acted), "RES_NS_LO");
  apb.expect_read(16'h140, 32'h10, "RES_NS_HI");
  apb.expect_read(16'h148, 32'h5678_0000, "RES_FRAC");

  // A snapshot with a set or an add takes the same cycle as one alone, the last before the step
  apb.write(16'h108, 32'h3);
  acted = snap_time + 4;
  check(
      set_cycle == apb.first_access && set_seen_ns == 64'hAAAA_0001_BBBB_0002
          && set_seen_frac == 32'hCCCC_0003,
      "set strobe or values");
  check(apb.waits == 4, "PTP_CMD set wait states");
  apb.expect_read(16'h134, 32'(acted), "snapshot with a set");
  apb.expect_read(16'h144, 32'(acted), "residence snapshot with a set");
  apb.write(16'h108, 32'h5);
  acted = snap_time + 4;
  check(add_cycle == apb.first_access, "add strobe with a snapshot");
  check(apb.waits == 4, "PTP_CMD add wait states");
  apb.expect_read(16'h134, 32'(acted), "snapshot with an add");
  apb.expect_read(16'h144, 32'(acted), "residence snapshot with an add");

  // Set and add together do the set alone
  begin
    int adds = add_pulses;
    int sets = set_pulses;
    apb.write(16'h108, 32'h6);
    @(posedge clk);
    check(set_pulses == sets + 1 && add_pulses == adds, "set and add together");
    apb.write(16'h108, 32'h4);
    @(posedge clk);
    check(
        add_pulses == adds + 1 && add_cycle == apb.first_access
            && add_seen_ns == 64'hFFFF_FFFF_FFFF_FF00 && add_seen_frac == 32'h1000_0000,
        "add strobe or values");
    apb.write(16'h108, 32'h0);
    @(posedge clk);
    check(set_pulses == sets + 1 && add_pulses == adds + 1, "empty PTP_CMD stepped");
  end
  apb.read(16'h108, data);
  check(data === 0, "PTP_CMD reads zero");
  apb.write(16'h100, 32'h1);
  apb.write(16'h104, 32'hE041_8937);
endtask

// Error injection
task automatic test_injection();
  logic [31:0] data;
  apb.write(16'h048, 32'h8000_1512);
  @(negedge clk);
  check(inj_ecc_req == 7'b000_0100 && inj_ecc_double && inj_ecc_bit == 3'd5 && inj_ecc_lane == 2'd1,
        "ECC injection outputs");
  repeat (5) @(posedge clk);
  apb.expect_read(16'h048, 32'h8000_1512, "ARM held until done");
  @(posedge clk);
  inj_ecc_done[2] <= 1'b1;
  @(posedge clk);
  inj_ecc_done[2] <= 1'b0;
  @(posedge clk);
  check(inj_ecc_req == '0, "ECC request after done");
  apb.expect_read(16'h048, 32'h0000_1512, "ARM after done");
  apb.write(16'h048, 32'h8000_0007);
  apb.expect_read(16'h048, 32'h0000_0007, "ARM on a missing RAM");

  // Clock and gate engine flips: one strobe in the cycle after the write
  foreach (tmr_cases[index]) begin
    int clock_pulses = 0;
    int gate_pulses = 0;
    longint pulse_cycle = -1;
    fork
      apb.write(16'h04C, tmr_cases[index]);
      repeat (8) begin
        @(negedge clk);
        if (tmr_inj_clock_valid) begin
          clock_pulses++;
          pulse_cycle = now_cycle() - 1;
          check(
              tmr_inj_clock == tmr_cases[index][0] && tmr_inj_copy == tmr_cases[index][5:4]
                  && tmr_inj_bit == tmr_cases[index][22:16],
              "clock flip fields");
        end
        if (tmr_inj_gate_valid[5]) gate_pulses++;
      end
    join
    if (tmr_cases[index][5:4] == 2'd3) begin
      check(clock_pulses == 0 && gate_pulses == 0, "flip of copy 3");
    end else if (tmr_cases[index][1]) begin
      check(gate_pulses == 1 && clock_pulses == 0, "gate engine flip");
    end else begin
      check(clock_pulses == 1 && gate_pulses == 0 && pulse_cycle == apb.first_access + 1, $sformatf(
            "clock flip count %0d in cycle %0d after access %0d",
            clock_pulses,
            pulse_cycle,
            apb.first_access
            ));
    end
    apb.read(16'h04C, data);
    check(data[31] === 1'b0, "INJ_TMR ARM after the flip");
  end

  // List store flip: held until done
  apb.write(16'h04C, 32'h8027_0013);
  repeat (4) @(posedge clk);
  check(tmr_inj_gcl_req && tmr_inj_copy == 2'd1 && tmr_inj_bit == 7'd39, "GCL flip request");
  apb.expect_read(16'h04C, 32'h8027_0013, "INJ_TMR ARM while waiting");
  tmr_inj_gcl_done <= 1'b1;
  @(posedge clk);
  tmr_inj_gcl_done <= 1'b0;
  @(posedge clk);
  check(!tmr_inj_gcl_req, "GCL flip request after done");
  apb.write(16'h048, 32'h0);
  apb.write(16'h04C, 32'h0);
endtask


// Reset in the middle of a read, a table command and counter traffic
task automatic test_reset_mid_traffic();
  logic [31:0] data;
  apb.write(16'h024, 32'h7FF);
  apb.write(16'h1000, 32'h1);
  apb.write(16'h1060, 32'h33);
  apb.write(16'h1064, 32'd77);
  apb.write(16'h210, 32'd1);
  fork
    begin : traffic
      forever begin
        @(posedge clk);
        adm_evt_valid  <= 1'b1;
        adm_evt.port   <= 3'd1;
        adm_evt.drop   <= DropFcs;
        evt_ecc_single <= 7'h1;
      end
    end
    begin : reader
      apb.read(16'h3100, data);
    end
    begin
      repeat (2) @(posedge clk);
      @(negedge clk);
      rst_n = 1'b0;
    end
  join_any
  disable fork;
  core_ready = 1'b0;
  apb_bus.psel = 1'b0;
  apb_bus.penable = 1'b0;
  init_inputs();
  repeat (3) begin
    @(negedge clk);
    check_reset_outputs("during reset");
  end
  @(posedge clk);
  rst_n <= 1'b1;
  // The setup phase is the first cycle after the release
  apb.expect_read(16'h3100, 32'h0, "counter after reset");
  check(apb.waits == 2, "first read after reset");
  apb.expect_read(16'h024, 32'h0, "INT_MASK after reset");
  apb.expect_read(16'h1000, 32'h0, "PORT_CTRL after reset");
  apb.expect_read(16'h1060, 32'h0, "MM_CTRL after reset");
  apb.expect_read(16'h1064, 32'd10, "MM_VERIFY_TIME after reset");
  apb.expect_read(16'h080, 32'h0, "ECC counter after reset");
  check(!fdb_cmd_valid, "FDB command survived the reset");
  core_ready <= 1'b1;
  apb.expect_read(16'h214, 32'h0, "FDB_STATUS after reset");
endtask

// Transfers cut by a core reset. The master holds each access phase across the release, and the
// block refuses it with pslverr in the second cycle after the release, without its effect.
task automatic hold_across_release(string what);
  @(posedge clk);
  rst_n <= 1'b1;
  apb_bus.penable <= 1'b1;
  @(negedge clk);
  check(apb_bus.pready === 1'b0, {what, ": pready in the first cycle after the release"});
  @(negedge clk);
  check(apb_bus.pready === 1'b1 && apb_bus.pslverr === 1'b1 && apb_bus.prdata === '0, {
        what, ": not refused in the second cycle after the release"});
  @(posedge clk);
  apb_bus.psel <= 1'b0;
  apb_bus.penable <= 1'b0;
endtask

task automatic reset_cycles(int count, string what);
  repeat (count) begin
    @(negedge clk);
    check_reset_outputs(what);
  end
endtask

task automatic test_reset_straddle();
  // A read of ID cut in its wait states. The core holds INIT_DONE low from the reset on.
  @(posedge clk);
  apb_bus.psel <= 1'b1;
  apb_bus.penable <= 1'b0;
  apb_bus.pwrite <= 1'b0;
  apb_bus.paddr <= 16'h000;
  @(posedge clk);
  apb_bus.penable <= 1'b1;
  @(posedge clk);
  @(negedge clk);
  rst_n = 1'b0;
  core_ready = 1'b0;
  reset_cycles(3, "read cut by the reset");
  hold_across_release("read cut by the reset");
  apb.expect_read(16'h000, 32'h4D54_5300, "ID after a refused read");

  // A write of INT_MASK whose setup phase is the last cycle of the reset
  @(negedge clk);
  rst_n = 1'b0;
  reset_cycles(2, "write set up in the reset");
  @(posedge clk);
  apb_bus.psel <= 1'b1;
  apb_bus.penable <= 1'b0;
  apb_bus.pwrite <= 1'b1;
  apb_bus.paddr <= 16'h024;
  apb_bus.pwdata <= 32'h7FF;
  @(negedge clk);
  check_reset_outputs("setup phase in the reset");
  hold_across_release("write set up in the reset");
  apb.expect_read(16'h024, 32'h0, "INT_MASK after a refused write");

  // An FDB INSERT waiting for INIT_DONE when the reset comes, refused without the wait
  @(posedge clk);
  apb_bus.psel <= 1'b1;
  apb_bus.penable <= 1'b0;
  apb_bus.pwrite <= 1'b1;
  apb_bus.paddr <= 16'h210;
  apb_bus.pwdata <= 32'd1;
  @(posedge clk);
  apb_bus.penable <= 1'b1;
  repeat (5) begin
    @(negedge clk);
    check(apb_bus.pready === 1'b0, "FDB_CMD did not wait for INIT_DONE");
  end
  rst_n = 1'b0;
  reset_cycles(3, "FDB command cut by the reset");
  hold_across_release("FDB command cut by the reset");

  // A write whose setup phase is the first cycle after the release takes effect at once
  @(negedge clk);
  rst_n = 1'b0;
  reset_cycles(2, "idle reset");
  @(posedge clk);
  rst_n <= 1'b1;
  apb.write(16'h024, 32'h7FF);
  check(apb.waits == 0, "write in the first cycle after the release waited");
  apb.expect_read(16'h024, 32'h7FF, "INT_MASK written in the first cycle after the release");
  apb.write(16'h024, 32'h0);

  // The refused INSERT left no command behind
  core_ready <= 1'b1;
  repeat (20) begin
    @(negedge clk);
    check(!fdb_cmd_valid, "FDB command after a refused FDB_CMD write");
  end
  apb.expect_read(16'h214, 32'h0, "FDB_STATUS after a refused FDB_CMD write");
endtask

// One event at a cycle offset from the first access cycle of a counter read, then the read again.
// The event counts in the read when it comes two or more cycles earlier, and at offset -2 the carry
// into the counter's high half is still pending in the cycle that the read samples.
typedef enum int {
  RaceTxFrame,
  RaceRxByte,
  RaceTxFlush
} race_event_e;

task automatic race_pulse(race_event_e source, int port, logic level);
  unique case (source)
    RaceTxFrame: evt_tx_frame[port] <= level;
    RaceTxFlush: evt_tx_flush[port] <= level;
    default: begin
      adm_evt.port   <= 3'(port);
      adm_evt.drop   <= DropNone;
      adm_evt.length <= 11'd1;
      adm_evt_valid  <= level;
    end
  endcase
endtask

task automatic race_read(int address, int offset, race_event_e source, int port);
  fork
    begin
      repeat (2) @(posedge clk);
      read_counter(address);
    end
    begin
      repeat (3 + offset) @(posedge clk);
      race_pulse(source, port, 1'b1);
      @(posedge clk);
      race_pulse(source, port, 1'b0);
    end
  join
  repeat (3) @(posedge clk);
  read_counter(address);
endtask

// Counters read in the cycles around the carry from 0xFFFF to 0x10000 and the wrap at 2^32
task automatic test_counter_carry();
  int tx_left[Ports];
  int most = 0;
  longint wrap_left;

  // TX_FRAMES of every port up to 0xFFFF, then one carry per port at offsets -3 to 2
  repeat (4) @(posedge clk);
  for (int port = 0; port < Ports; port++) begin
    tx_left[port] = 32'hFFFF - int'(model_value(port_counter(port, 3)) % 64'h10000);
    if (tx_left[port] > most) most = tx_left[port];
  end
  for (int cycle = 0; cycle < most; cycle++) begin
    @(posedge clk);
    for (int port = 0; port < Ports; port++) evt_tx_frame[port] <= cycle < tx_left[port];
  end
  @(posedge clk);
  clear_events();
  repeat (4) @(posedge clk);
  for (int port = 0; port < Ports; port++) begin
    check(model_value(port_counter(port, 3)) % 64'h10000 == 64'hFFFF, "TX_FRAMES ramp");
    read_counter(port_counter(port, 3));
    race_read(port_counter(port, 3), port % 6 - 3, RaceTxFrame, port);
    check(model_value(port_counter(port, 3)) % 64'h10000 == 0, "TX_FRAMES carry");
  end

  // RX_BYTES_LO of port 3 up to a multiple of 0x10000 less one, then one byte at offsets -3 to 2
  for (int offset = -3; offset <= 2; offset++) begin
    longint left = 64'hFFFF - model_bytes[3] % 64'h10000;
    while (left > 0) begin
      @(posedge clk);
      adm_evt_valid  <= 1'b1;
      adm_evt.port   <= 3'd3;
      adm_evt.drop   <= DropNone;
      adm_evt.length <= 11'(left > 2047 ? 2047 : left);
      left -= left > 2047 ? 2047 : left;
    end
    @(posedge clk);
    clear_events();
    repeat (4) @(posedge clk);
    race_read(port_counter(3, 1), offset, RaceRxByte, 3);
    read_counter(port_counter(3, 2));
    check(model_bytes[3] % 64'h10000 == 0, "RX_BYTES_LO carry");
  end

  // FLUSH_LOST up to 0xFFFF_FFFF by queue clears, then the wrap to zero at offsets -3 and -2
  for (int offset = -3; offset <= -2; offset++) begin
    repeat (4) @(posedge clk);
    wrap_left = 64'hFFFF_FFFF - model_value(32'h34) % 64'h1_0000_0000;
    while (wrap_left > 0) begin
      @(posedge clk);
      flush_clear <= 1'b1;
      for (int port = 0; port < Ports; port++) begin
        for (int tc = 0; tc < NumTc; tc++) begin
          queue_held[port][tc] <= 7'(wrap_left > 127 ? 127 : wrap_left);
          wrap_left -= wrap_left > 127 ? 127 : wrap_left;
        end
      end
    end
    @(posedge clk);
    flush_clear <= 1'b0;
    for (int port = 0; port < Ports; port++) begin
      for (int tc = 0; tc < NumTc; tc++) queue_held[port][tc] <= '0;
    end
    repeat (5) @(posedge clk);
    check(model_value(32'h34) % 64'h1_0000_0000 == 64'hFFFF_FFFF, "FLUSH_LOST ramp");
    read_counter(32'h34);
    race_read(32'h34, offset, RaceTxFlush, 5);
    check(model_value(32'h34) % 64'h1_0000_0000 == 0, "FLUSH_LOST wrap");
    read_counter(port_counter(5, 12));
  end
endtask

// ---------------------------------------------------------------------------------------------
// Sequence

initial begin
  apb = new(apb_bus);
  apb_payload = new(apb_small);
  init_inputs();
  rst_n = 1'b0;
  repeat (4) @(negedge clk);
  check_reset_outputs("in reset");
  @(posedge clk);
  rst_n <= 1'b1;

  test_init();
  build_table(Ports, 32'h0020_0818, 32'hFF, 32'd32);
  sweep(apb);
  test_payload();
  test_port_config();
  test_mm();
  test_counters(3000);
  test_counter_race();
  test_flush_counts();
  test_byte_carry();
  test_counter_carry();
  test_interrupts();
  test_ts_fifo();
  test_fdb();
  test_stream();
  test_gcl();
  test_ptp();
  test_injection();
  test_reset_mid_traffic();
  test_reset_straddle();

  repeat (5) @(posedge clk);
  if (errors != 0) $fatal(1, "%0d checks failed", errors);
  $display("cycles run: %0d", cyc);
  $display("TEST PASSED");
  $finish;
end
