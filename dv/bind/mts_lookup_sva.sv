// Lookup checks: every grant is answered six cycles later, in order, and the answer for one
// tracked key is that of its entry before or after the commands running meanwhile, less the ports
// disabled when it was answered
module mts_lookup_sva
  import mts_pkg::*;
  import mts_lookup_pkg::*;
#(
    parameter int unsigned NUM_PORTS = 8
) (
    input logic                       clk,
    input logic                       rst_n,
    input logic                       req_valid       [NUM_PORTS],
    input logic                       req_ready       [NUM_PORTS],
    input lookup_req_t                req             [NUM_PORTS],
    input logic                       rsp_valid,
    input lookup_rsp_t                rsp,
    input logic                       cfg_port_enable [NUM_PORTS],
    input logic        [MaxPorts-1:0] cfg_default_mask[NUM_PORTS],
    input logic                       cmd_valid,
    input logic                       cmd_ready,
    input fdb_cmd_t                   cmd,
    input logic                       rsp_done,
    input fdb_rsp_t                   cmd_rsp,
    input logic                       evt_ecc_double,
    input logic                       inj_req,
    input logic                       inj_double
);

  localparam int unsigned Latency = 6;
  localparam logic [MaxPorts-1:0] PortsPresent = MaxPorts'((1 << NUM_PORTS) - 1);

  // Tracked key: the key of the first insert taken while none is tracked
  typedef struct packed {
    logic valid;
    logic [MaxPorts-1:0] mask;
    logic stream_valid;
    logic [StreamW-1:0] stream;
  } entry_t;

  logic tracking;
  logic [MacW-1:0] key_da;
  logic [VidW-1:0] key_vid;
  logic unsure;
  entry_t ref_entry;
  entry_t ref_done;
  entry_t ref_next;
  logic cmd_busy;
  fdb_cmd_t cmd_running;
  logic cmd_taken;

  assign cmd_taken = cmd_valid && cmd_ready;

  // A command on the tracked key; an insert that found its set full changes nothing
  function automatic entry_t apply(input entry_t entry, input fdb_cmd_t command, input logic full);
    apply = entry;
    if (command.op == FdbClear) begin
      apply = '0;
    end else if (command.da == key_da && command.vid == key_vid) begin
      if (command.op == FdbInsert && !full) begin
        apply.valid = 1'b1;
        apply.mask = command.mask;
        apply.stream_valid = command.stream_valid;
        apply.stream = command.stream;
      end else if (command.op == FdbDelete) begin
        apply = '0;
      end
    end
  endfunction

  // A full set is known only when the insert answers, so until then both outcomes stand
  assign ref_done = cmd_busy ? apply(
      ref_entry, cmd_running, rsp_done && cmd_rsp.status == FdbFull
  ) : ref_entry;
  assign ref_next = cmd_taken ? apply(ref_done, cmd, 1'b0) : ref_done;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tracking <= 1'b0;
      unsure <= 1'b0;
      ref_entry <= '0;
      cmd_busy <= 1'b0;
    end else begin
      if (cmd_busy && rsp_done) ref_entry <= ref_done;
      if (cmd_taken) cmd_running <= cmd;
      cmd_busy <= cmd_taken || (cmd_busy && !rsp_done);
      if (cmd_taken && !tracking && cmd.op == FdbInsert) begin
        tracking <= 1'b1;
        key_da <= cmd.da;
        key_vid <= cmd.vid;
        ref_entry <= '0;
      end

      // An uncorrectable error may hide the entry until a clear rewrites every way
      if (evt_ecc_double || (inj_req && inj_double)) unsure <= 1'b1;
      else if (cmd_busy && rsp_done && cmd_running.op == FdbClear) unsure <= 1'b0;
    end
  end

  // Expected answer of a request of the tracked key
  function automatic lookup_rsp_t expect_rsp(input lookup_req_t request, input entry_t entry,
                                             input logic [MaxPorts-1:0] fallback);
    expect_rsp.port = request.port;
    expect_rsp.hit = entry.valid;
    expect_rsp.mask = (entry.valid ? entry.mask : fallback) & PortsPresent &
        ~(MaxPorts'(1) << request.port);
    expect_rsp.stream_valid = entry.valid && entry.stream_valid;
    expect_rsp.stream = entry.valid ? entry.stream : '0;
  endfunction

  // Granted requests in flight
  logic [NUM_PORTS-1:0] granted;
  logic grant_any;
  lookup_req_t grant_req;
  logic grant_tracked;
  logic [Latency-1:0] flight_valid;
  logic [Latency-1:0] flight_tracked;
  logic [Latency-1:0][PortW-1:0] flight_port;
  lookup_rsp_t [Latency-1:0] flight_old;
  lookup_rsp_t [Latency-1:0] flight_done;
  lookup_rsp_t [Latency-1:0] flight_new;

  always_comb begin
    grant_req = '0;
    for (int port = 0; port < int'(NUM_PORTS); port++) begin
      granted[port] = req_valid[port] && req_ready[port];
      if (granted[port]) grant_req = req[port];
    end
    grant_any = |granted;
    grant_tracked = tracking && !unsure && grant_req.da == key_da && grant_req.vid == key_vid;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flight_valid   <= '0;
      flight_tracked <= '0;
    end else begin
      flight_valid   <= {flight_valid[Latency-2:0], grant_any};
      flight_tracked <= {flight_tracked[Latency-2:0], grant_any && grant_tracked};
    end
  end

  always_ff @(posedge clk) begin
    flight_port <= {flight_port[Latency-2:0], grant_req.port};
    flight_old <= {
      flight_old[Latency-2:0], expect_rsp(grant_req, ref_entry, cfg_default_mask[grant_req.port])
    };
    flight_done <= {
      flight_done[Latency-2:0], expect_rsp(grant_req, ref_done, cfg_default_mask[grant_req.port])
    };
    flight_new <= {
      flight_new[Latency-2:0], expect_rsp(grant_req, ref_next, cfg_default_mask[grant_req.port])
    };
  end

  // The answer register takes the enables of the cycle before the answer shows
  logic [MaxPorts-1:0] enables_seen;
  lookup_rsp_t answer_old;
  lookup_rsp_t answer_done;
  lookup_rsp_t answer_new;

  always_ff @(posedge clk) begin
    enables_seen <= '0;
    for (int port = 0; port < int'(NUM_PORTS); port++) enables_seen[port] <= cfg_port_enable[port];
  end

  always_comb begin
    answer_old  = flight_old[Latency-1];
    answer_done = flight_done[Latency-1];
    answer_new  = flight_new[Latency-1];
    answer_old.mask &= enables_seen;
    answer_done.mask &= enables_seen;
    answer_new.mask &= enables_seen;
  end

  // Six cycles from grant to answer, one answer per grant, in grant order
  assert property (@(posedge clk) disable iff (!rst_n) rsp_valid == flight_valid[Latency-1])
  else
    $error(
        "answer valid %0b where a grant six cycles ago was %0b",
        $sampled(
            rsp_valid
        ),
        $sampled(
            flight_valid[Latency-1]
        )
    );

  assert property (@(posedge clk) disable iff (!rst_n)
                   rsp_valid |-> rsp.port == flight_port[Latency-1])
  else
    $error(
        "answer for port %0d where port %0d was granted",
        $sampled(
            rsp.port
        ),
        $sampled(
            flight_port[Latency-1]
        )
    );

  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(granted))
  else $error("two requests granted in one cycle");

  // The tracked key's answer, from its entry before or after the commands meanwhile
  assert property (@(posedge clk) disable iff (!rst_n)
                   rsp_valid && flight_tracked[Latency-1] |->
                   rsp == answer_old || rsp == answer_done || rsp == answer_new)
  else
    $error(
        "answer %h for the tracked key, expected %h or %h",
        $sampled(
            rsp
        ),
        $sampled(
            answer_old
        ),
        $sampled(
            answer_new
        )
    );

  // Every command completes once
  assert property (@(posedge clk) disable iff (!rst_n) rsp_done |-> cmd_busy)
  else $error("command completion with no command taken");

endmodule

bind mts_lookup mts_lookup_sva #(
    .NUM_PORTS(NUM_PORTS)
) u_lookup_sva (
    .clk             (clk),
    .rst_n           (rst_n),
    .req_valid       (req_valid),
    .req_ready       (req_ready),
    .req             (req),
    .rsp_valid       (rsp_valid),
    .rsp             (rsp),
    .cfg_port_enable (cfg_port_enable),
    .cfg_default_mask(cfg_default_mask),
    .cmd_valid       (cmd_valid),
    .cmd_ready       (cmd_ready),
    .cmd             (cmd),
    .rsp_done        (rsp_done),
    .cmd_rsp         (cmd_rsp),
    .evt_ecc_double  (evt_ecc_double),
    .inj_req         (inj_req),
    .inj_double      (inj_double)
);
