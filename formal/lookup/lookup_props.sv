// Lookup proof harness: fixed latency and order of the answers, and the answer for one tracked
// key against a reference entry kept from the FDB commands
module lookup_props
  import mts_pkg::*;
  import mts_lookup_pkg::*;
#(
    parameter int unsigned NUM_PORTS = 3
) (
    input logic                                      clk,
    input logic                                      rst_n,
    input logic        [NUM_PORTS-1:0]               req_valid_in,
    input lookup_req_t [NUM_PORTS-1:0]               req_in,
    input logic        [NUM_PORTS-1:0][MaxPorts-1:0] default_mask_choice,
    input logic        [NUM_PORTS-1:0]               port_enable_choice,
    input logic                                      scrub_enable,
    input logic                                      cmd_valid,
    input fdb_cmd_t                                  cmd,
    input logic        [     MacW-1:0]               key_da_choice,
    input logic        [     VidW-1:0]               key_vid_choice
);

  localparam int unsigned Latency = 6;
  localparam logic [MaxPorts-1:0] PortsPresent = MaxPorts'((1 << NUM_PORTS) - 1);

  // Reset once at the start; the tracked key, the default masks and the port enables are fixed
  // during it
  logic reset_seen = 1'b0;
  logic [MacW-1:0] key_da;
  logic [VidW-1:0] key_vid;
  logic [NUM_PORTS-1:0][MaxPorts-1:0] default_mask;
  logic [NUM_PORTS-1:0] port_enable;

  always_ff @(posedge clk) begin
    reset_seen <= 1'b1;
    if (!reset_seen) begin
      key_da <= key_da_choice;
      key_vid <= key_vid_choice;
      default_mask <= default_mask_choice;
      port_enable <= port_enable_choice;
    end
  end

  // Unit under proof
  logic                       req_valid       [NUM_PORTS];
  logic                       req_ready       [NUM_PORTS];
  lookup_req_t                req             [NUM_PORTS];
  logic                       cfg_port_enable [NUM_PORTS];
  logic        [MaxPorts-1:0] cfg_default_mask[NUM_PORTS];
  logic                       rsp_valid;
  lookup_rsp_t                rsp;
  logic                       cmd_ready;
  logic                       rsp_done;
  fdb_rsp_t                   cmd_rsp;
  logic                       evt_ecc_single;
  logic                       evt_ecc_double;
  logic                       inj_done;
  logic                       init_done;

  for (genvar port = 0; port < NUM_PORTS; port++) begin : gen_port
    assign req_valid[port] = req_valid_in[port];
    assign req[port] = req_in[port];
    assign cfg_port_enable[port] = port_enable[port];
    assign cfg_default_mask[port] = default_mask[port];
  end

  mts_lookup #(
      .NUM_PORTS(NUM_PORTS)
  ) u_dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .req_valid       (req_valid),
      .req_ready       (req_ready),
      .req             (req),
      .rsp_valid       (rsp_valid),
      .rsp             (rsp),
      .cfg_port_enable (cfg_port_enable),
      .cfg_default_mask(cfg_default_mask),
      .cfg_scrub_enable(scrub_enable),
      .cmd_valid       (cmd_valid),
      .cmd_ready       (cmd_ready),
      .cmd             (cmd),
      .rsp_done        (rsp_done),
      .cmd_rsp         (cmd_rsp),
      .evt_ecc_single  (evt_ecc_single),
      .evt_ecc_double  (evt_ecc_double),
      .inj_req         (1'b0),
      .inj_double      (1'b0),
      .inj_done        (inj_done),
      .init_done       (init_done)
  );

  // Handshakes as seen at the ports
  logic [NUM_PORTS-1:0] granted;
  logic [NUM_PORTS-1:0] waiting;
  lookup_req_t [NUM_PORTS-1:0] held;
  logic cmd_waiting;
  fdb_cmd_t cmd_held;
  logic cmd_taken;

  always_comb begin
    for (int port = 0; port < int'(NUM_PORTS); port++) begin
      granted[port] = req_valid[port] && req_ready[port];
    end
  end

  assign cmd_taken = cmd_valid && cmd_ready;

  always_ff @(posedge clk) begin
    for (int port = 0; port < int'(NUM_PORTS); port++) begin
      waiting[port] <= rst_n && req_valid[port] && !req_ready[port];
      held[port] <= req_in[port];
    end
    cmd_waiting <= rst_n && cmd_valid && !cmd_ready;
    cmd_held <= cmd;
  end

  // Reference entry of the tracked key, changed when its command completes
  typedef struct packed {
    logic valid;
    logic [MaxPorts-1:0] mask;
    logic stream_valid;
    logic [StreamW-1:0] stream;
  } entry_t;

  entry_t ref_entry;
  entry_t ref_done;
  entry_t ref_next;
  logic cmd_busy;
  fdb_cmd_t cmd_running;

  function automatic entry_t apply(input entry_t entry, input fdb_cmd_t command);
    apply = entry;
    if (command.op == FdbInsert) begin
      apply.valid = 1'b1;
      apply.mask = command.mask;
      apply.stream_valid = command.stream_valid;
      apply.stream = command.stream;
    end else if (command.op == FdbDelete || command.op == FdbClear) begin
      apply = '0;
    end
  endfunction

  // The entry once the running command is done, and once a command taken now is done too
  assign ref_done = cmd_busy ? apply(ref_entry, cmd_running) : ref_entry;
  assign ref_next = cmd_taken ? apply(ref_done, cmd) : ref_done;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ref_entry <= '0;
      cmd_busy  <= 1'b0;
    end else begin
      if (cmd_busy && rsp_done) ref_entry <= ref_done;
      if (cmd_taken) cmd_running <= cmd;
      cmd_busy <= cmd_taken || (cmd_busy && !rsp_done);
    end
  end

  // Expected answer of a request for an entry of the tracked key
  function automatic lookup_rsp_t expect_rsp(input lookup_req_t request, input entry_t entry,
                                             input logic [MaxPorts-1:0] fallback);
    logic hit;
    hit = entry.valid && request.da == key_da && request.vid == key_vid;
    expect_rsp.port = request.port;
    expect_rsp.hit = hit;
    expect_rsp.mask = (hit ? entry.mask : fallback) & PortsPresent &
        MaxPorts'(port_enable) & ~(MaxPorts'(1) << request.port);
    expect_rsp.stream_valid = hit && entry.stream_valid;
    expect_rsp.stream = hit ? entry.stream : '0;
  endfunction

  // Granted requests in flight, with the answers before and after the commands in progress
  logic grant_any;
  lookup_req_t grant_req;
  logic [Latency-1:0] flight_valid;
  lookup_rsp_t [Latency-1:0] flight_old;
  lookup_rsp_t [Latency-1:0] flight_done;
  lookup_rsp_t [Latency-1:0] flight_new;

  always_comb begin
    grant_any = |granted;
    grant_req = '0;
    for (int port = 0; port < int'(NUM_PORTS); port++) begin
      if (granted[port]) grant_req = req_in[port];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) flight_valid <= '0;
    else flight_valid <= {flight_valid[Latency-2:0], grant_any};
  end

  always_ff @(posedge clk) begin
    flight_old[0]  <= expect_rsp(grant_req, ref_entry, default_mask[grant_req.port]);
    flight_done[0] <= expect_rsp(grant_req, ref_done, default_mask[grant_req.port]);
    flight_new[0]  <= expect_rsp(grant_req, ref_next, default_mask[grant_req.port]);
    for (int stage = 1; stage < int'(Latency); stage++) begin
      flight_old[stage]  <= flight_old[stage-1];
      flight_done[stage] <= flight_done[stage-1];
      flight_new[stage]  <= flight_new[stage-1];
    end
  end

  // Environment: reset first, no upsets, every request names its own port and is held until
  // granted, a command is held until taken, and the key commands name only the tracked key
  always_comb begin
    assume (reset_seen ? rst_n : !rst_n);
    for (int port = 0; port < int'(NUM_PORTS); port++) begin
      assume (req_in[port].port == PortW'(port));
      if (waiting[port]) assume (req_valid[port] && req_in[port] == held[port]);
    end
    if (cmd_waiting) assume (cmd_valid && cmd == cmd_held);
    if (cmd.op inside {FdbInsert, FdbDelete, FdbRead}) begin
      assume (cmd.da == key_da && cmd.vid == key_vid);
    end
  end

  // Every grant is answered six cycles later and nothing else is, with the answer of the
  // table before or after the commands that were running meanwhile
  logic checking;
  logic answer_matches;
  logic answer_ok;

  assign checking = reset_seen && rst_n;
  assign answer_matches = rsp == flight_old[Latency-1] || rsp == flight_done[Latency-1] ||
      rsp == flight_new[Latency-1];
  assign answer_ok = !rsp_valid || answer_matches;

  assert property (@(posedge clk) !checking || rsp_valid == flight_valid[Latency-1]);
  assert property (@(posedge clk) !checking || !rsp_valid || rsp.port == flight_old[Latency-1].port);
  assert property (@(posedge clk) !checking || $countones(granted) <= 1);

  // The latency alone is proved by induction, which the answers and commands are not
`ifndef LATENCY_ONLY
  assert property (@(posedge clk) !checking || answer_ok);

  // Every command completes once
  assert property (@(posedge clk) !checking || !rsp_done || cmd_busy);

  // Reach: a hit of the tracked key after its insert completed
  cover property (@(posedge clk) checking && rsp_valid && rsp.hit &&
                  flight_old[Latency-1] == flight_new[Latency-1]);
`endif

endmodule
