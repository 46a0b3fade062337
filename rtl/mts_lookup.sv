// Forwarding database: 128 sets of four ways, looked up once per cycle from the ingress ports.
// A request is hashed to its set, the four ways are read together and compared in parallel, and
// the answer leaves a fixed six cycles after the request was taken. The command engine is the
// only writer of the table: it runs the init and clear walks, the software commands and the
// scrubber's corrections, and takes a RAM cycle only when no lookup was granted the cycle before.
module mts_lookup
  import mts_pkg::*;
  import mts_lookup_pkg::*;
#(
    parameter int unsigned NUM_PORTS = BusNumPorts
) (
    input logic clk,
    /* verilator lint_off SYNCASYNCNET */
    // The assertions' disable iff reads the reset as well, never a flop.
    input logic rst_n,
    /* verilator lint_on SYNCASYNCNET */

    // Lookup requests and the broadcast answer
    input  logic        req_valid[NUM_PORTS],
    output logic        req_ready[NUM_PORTS],
    input  lookup_req_t req      [NUM_PORTS],
    output logic        rsp_valid,
    output lookup_rsp_t rsp,

    input logic                cfg_port_enable [NUM_PORTS],
    input logic [MaxPorts-1:0] cfg_default_mask[NUM_PORTS],
    input logic                cfg_scrub_enable,

    // Software commands
    input  logic     cmd_valid,
    output logic     cmd_ready,
    input  fdb_cmd_t cmd,
    output logic     rsp_done,
    output fdb_rsp_t cmd_rsp,

    // Protection
    output logic evt_ecc_single,
    output logic evt_ecc_double,
    input  logic inj_req,
    input  logic inj_double,
    output logic inj_done,
    output logic init_done
);

  localparam int unsigned Ways = FdbWays;
  localparam int unsigned ReadLatency = 3;
  localparam int unsigned HalfW = (MacW + VidW) / 2;
  localparam int unsigned PortIdxW = NUM_PORTS > 1 ? $clog2(NUM_PORTS) : 1;

  // Each way is two code words: the entry without its VID, then the VID
  typedef struct packed {
    logic valid;
    logic [MacW-1:0] da;
    logic [MaxPorts-1:0] mask;
    logic stream_valid;
    logic [StreamW-1:0] stream;
  } way_main_t;

  localparam int unsigned MainW = $bits(way_main_t);

  typedef enum logic [3:0] {
    EngInit,
    EngIdle,
    EngRead,
    EngWait,
    EngCompare,
    EngDecide,
    EngWrite,
    EngClear,
    EngCorrect,
    EngDone
  } eng_state_e;

  typedef enum logic [1:0] {
    ReadNone,
    ReadLookup,
    ReadEngine,
    ReadScrub
  } read_kind_e;

  // Request arbitration
  logic [PortW-1:0] rr_next;
  logic [NUM_PORTS-1:0] pending;
  logic [NUM_PORTS-1:0] above;
  logic grant_any;
  logic [PortW-1:0] grant_port;
  logic lookup_allow;
  logic eng_want;

  always_comb begin
    for (int port = 0; port < int'(NUM_PORTS); port++) begin
      pending[port] = req_valid[port];
      above[port]   = req_valid[port] && port >= int'(rr_next);
    end
    grant_any  = lookup_allow && |pending;
    grant_port = '0;
    for (int port = int'(NUM_PORTS) - 1; port >= 0; port--) begin
      if (pending[port]) grant_port = PortW'(port);
    end
    if (|above) begin
      for (int port = int'(NUM_PORTS) - 1; port >= 0; port--) begin
        if (above[port]) grant_port = PortW'(port);
      end
    end
    for (int port = 0; port < int'(NUM_PORTS); port++) begin
      req_ready[port] = grant_any && grant_port == PortW'(port);
    end
  end

  assign lookup_allow = init_done && !eng_want;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) rr_next <= '0;
    else if (grant_any) rr_next <= grant_port == PortW'(NUM_PORTS - 1) ? '0 : grant_port + 1'b1;
  end

  // Granted request
  logic s1_valid;
  lookup_req_t s1_req;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) s1_valid <= 1'b0;
    else s1_valid <= grant_any;
  end

  always_ff @(posedge clk) begin
    if (grant_any) s1_req <= req[PortIdxW'(grant_port)];
  end

  // RAM slot: a granted lookup, else the engine, else the scrubber
  eng_state_e state;
  logic walk;
  logic eng_read;
  logic [Ways-1:0] eng_write_ways;
  logic [FdbSetW-1:0] eng_set;
  way_main_t eng_wdata_main[Ways];
  logic [VidW-1:0] eng_wdata_vid[Ways];
  logic scrub_want;
  logic [FdbSetW-1:0] scrub_set;

  logic lookup_go;
  logic eng_go;
  logic scrub_go;
  logic [FdbSetW-1:0] ram_addr;
  logic [Ways-1:0] ram_req;
  logic [Ways-1:0] ram_we;

  assign lookup_go = s1_valid;
  assign eng_go    = !s1_valid && eng_want;
  assign scrub_go  = !s1_valid && !eng_want && scrub_want;

  always_comb begin
    if (lookup_go) ram_addr = fdb_hash(s1_req.da, s1_req.vid);
    else if (eng_go) ram_addr = eng_set;
    else ram_addr = scrub_set;
    for (int way = 0; way < int'(Ways); way++) begin
      ram_we[way]  = eng_go && !eng_read && eng_write_ways[way];
      ram_req[way] = lookup_go || scrub_go || (eng_go && eng_read) || ram_we[way];
    end
  end

  // Injection goes into the lowest way written, once
  logic [Ways-1:0] inj_way;
  logic [Ways-1:0] way_inj_done;
  logic inj_armed;

  assign inj_armed = inj_req && !inj_done;

  always_comb begin
    inj_way = '0;
    for (int way = int'(Ways) - 1; way >= 0; way--) begin
      if (ram_we[way]) inj_way = Ways'(1) << way;
    end
  end

  assign inj_done = |way_inj_done;

  // Table RAMs
  way_main_t rd_main[Ways];
  logic [VidW-1:0] rd_vid[Ways];
  logic [Ways-1:0] rd_single;
  logic [Ways-1:0] rd_double;
  logic rd_valid;

  for (genvar way = 0; way < Ways; way++) begin : gen_way
    logic main_valid;
    logic main_single;
    logic main_double;
    logic vid_valid;
    logic vid_single;
    logic vid_double;
    logic vid_inj_done;
    logic [MainW-1:0] main_word;
    /* verilator lint_off UNUSEDSIGNAL */
    // Raw words and syndromes serve only the RAM's own test.
    logic [MainW-1:0] main_raw;
    logic [7:0] main_syndrome;
    logic [VidW-1:0] vid_raw;
    logic [5:0] vid_syndrome;
    /* verilator lint_on UNUSEDSIGNAL */

    mts_ecc_ram_sp #(
        .DATA_W(MainW),
        .DEPTH (FdbSets)
    ) u_main (
        .clk       (clk),
        .rst_n     (rst_n),
        .req       (ram_req[way]),
        .we        (ram_we[way]),
        .addr      (ram_addr),
        .wdata     (walk ? '0 : eng_wdata_main[way]),
        .rvalid    (main_valid),
        .rdata     (main_word),
        .ecc_single(main_single),
        .ecc_double(main_double),
        .raw_data  (main_raw),
        .syndrome  (main_syndrome),
        .inj_req   (inj_armed && inj_way[way]),
        .inj_double(inj_double),
        .inj_done  (way_inj_done[way])
    );

    mts_ecc_ram_sp #(
        .DATA_W(VidW),
        .DEPTH (FdbSets)
    ) u_vid (
        .clk       (clk),
        .rst_n     (rst_n),
        .req       (ram_req[way]),
        .we        (ram_we[way]),
        .addr      (ram_addr),
        .wdata     (walk ? '0 : eng_wdata_vid[way]),
        .rvalid    (vid_valid),
        .rdata     (rd_vid[way]),
        .ecc_single(vid_single),
        .ecc_double(vid_double),
        .raw_data  (vid_raw),
        .syndrome  (vid_syndrome),
        .inj_req   (1'b0),
        .inj_double(1'b0),
        .inj_done  (vid_inj_done)
    );

    assign rd_main[way]   = way_main_t'(main_word);
    assign rd_single[way] = (main_single || vid_single) && !rd_double[way];
    assign rd_double[way] = main_double || vid_double;

    if (way == 0) begin : gen_valid
      assign rd_valid = main_valid;
    end

`ifndef SYNTHESIS
    assert property (@(posedge clk) disable iff (!rst_n) main_valid == vid_valid);
    assert property (@(posedge clk) disable iff (!rst_n) !vid_inj_done);
`endif
  end

  // Read tracking
  read_kind_e  rd_kind[ReadLatency];
  lookup_req_t rd_req [ReadLatency];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int stage = 0; stage < int'(ReadLatency); stage++) rd_kind[stage] <= ReadNone;
    end else begin
      rd_kind[0] <= lookup_go ? ReadLookup : (eng_go && eng_read) ? ReadEngine :
          scrub_go ? ReadScrub : ReadNone;
      for (int stage = 1; stage < int'(ReadLatency); stage++) rd_kind[stage] <= rd_kind[stage-1];
    end
  end

  always_ff @(posedge clk) begin
    rd_req[0] <= s1_req;
    for (int stage = 1; stage < int'(ReadLatency); stage++) rd_req[stage] <= rd_req[stage-1];
  end

  // Error events, one per read that found any
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      evt_ecc_single <= 1'b0;
      evt_ecc_double <= 1'b0;
    end else begin
      evt_ecc_single <= rd_valid && |rd_single;
      evt_ecc_double <= rd_valid && |rd_double;
    end
  end

  // Lookup compare, split in halves of the key
  logic [MacW+VidW-1:0] rd_key[Ways];
  logic [MacW+VidW-1:0] lookup_key;

  always_comb begin
    lookup_key = {rd_req[ReadLatency-1].da, rd_req[ReadLatency-1].vid};
    for (int way = 0; way < int'(Ways); way++) rd_key[way] = {rd_main[way].da, rd_vid[way]};
  end

  logic cmp_valid;
  logic [PortW-1:0] cmp_port;
  logic [Ways-1:0] cmp_live;
  logic [Ways-1:0] cmp_high;
  logic [Ways-1:0] cmp_low;
  way_main_t cmp_main[Ways];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) cmp_valid <= 1'b0;
    else cmp_valid <= rd_kind[ReadLatency-1] == ReadLookup;
  end

  always_ff @(posedge clk) begin
    cmp_port <= rd_req[ReadLatency-1].port;
    for (int way = 0; way < int'(Ways); way++) begin
      cmp_main[way] <= rd_main[way];
      cmp_live[way] <= rd_main[way].valid && !rd_double[way];
      cmp_high[way] <= rd_key[way][2*HalfW-1:HalfW] == lookup_key[2*HalfW-1:HalfW];
      cmp_low[way]  <= rd_key[way][HalfW-1:0] == lookup_key[HalfW-1:0];
    end
  end

  // Answer, with the ingress port and the disabled ports left out
  logic [Ways-1:0] cmp_hit;
  logic [MaxPorts-1:0] hit_mask;
  logic hit_stream_valid;
  logic [StreamW-1:0] hit_stream;
  logic [MaxPorts-1:0] ports_enabled;

  always_comb begin
    ports_enabled = '0;
    for (int port = 0; port < int'(NUM_PORTS); port++) ports_enabled[port] = cfg_port_enable[port];
  end

  always_comb begin
    cmp_hit = cmp_live & cmp_high & cmp_low;
    hit_mask = cmp_main[0].mask;
    hit_stream_valid = cmp_main[0].stream_valid;
    hit_stream = cmp_main[0].stream;
    for (int way = int'(Ways) - 1; way >= 0; way--) begin
      if (cmp_hit[way]) begin
        hit_mask = cmp_main[way].mask;
        hit_stream_valid = cmp_main[way].stream_valid;
        hit_stream = cmp_main[way].stream;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) rsp_valid <= 1'b0;
    else rsp_valid <= cmp_valid;
  end

  always_ff @(posedge clk) begin
    rsp.port <= cmp_port;
    rsp.hit <= |cmp_hit;
    rsp.mask <= (|cmp_hit ? hit_mask : cfg_default_mask[PortIdxW'(cmp_port)]) & ports_enabled &
        ~(MaxPorts'(1) << cmp_port);
    rsp.stream_valid <= |cmp_hit && hit_stream_valid;
    rsp.stream <= |cmp_hit ? hit_stream : '0;
  end

  // Command engine
  /* verilator lint_off UNUSEDSIGNAL */
  // The set of READ_INDEX goes straight into eng_set.
  fdb_cmd_t eng_cmd;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [FdbSetW-1:0] walk_set;
  way_main_t eng_main[Ways];
  logic [VidW-1:0] eng_vid[Ways];
  logic [Ways-1:0] eng_double;
  logic [Ways-1:0] eng_high;
  logic [Ways-1:0] eng_low;
  logic corr_pending;
  logic corr_dirty;

  assign cmd_ready = state == EngIdle;
  assign eng_read = state == EngRead;
  assign walk = state inside {EngInit, EngClear};

  // Decision over the four ways
  logic [Ways-1:0] eng_match;
  logic [Ways-1:0] eng_free;
  logic [FdbWayW-1:0] match_way;
  logic [FdbWayW-1:0] free_way;

  always_comb begin
    for (int way = 0; way < int'(Ways); way++) begin
      eng_match[way] = eng_main[way].valid && !eng_double[way] && eng_high[way] && eng_low[way];
      eng_free[way]  = !eng_main[way].valid || eng_double[way];
    end
    match_way = '0;
    free_way  = '0;
    for (int way = int'(Ways) - 1; way >= 0; way--) begin
      if (eng_match[way]) match_way = FdbWayW'(way);
      if (eng_free[way]) free_way = FdbWayW'(way);
    end
  end

  function automatic fdb_entry_t entry_of(input way_main_t main, input logic [VidW-1:0] vid);
    entry_of.valid = main.valid;
    entry_of.da = main.da;
    entry_of.vid = vid;
    entry_of.mask = main.mask;
    entry_of.stream_valid = main.stream_valid;
    entry_of.stream = main.stream;
  endfunction

  // Scrubber corrections waiting for the engine
  logic [Ways-1:0] corr_ways;
  way_main_t corr_main[Ways];
  logic [VidW-1:0] corr_vid[Ways];
  logic [FdbSetW-1:0] corr_set;
  logic scrub_busy;

  // Engine state
  // The engine's RAM claim (eng_want) is kept as a register beside the state rather than
  // decoded from it, because it steers the RAM address and write enables in the same cycle.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state <= EngInit;
      eng_want <= 1'b1;
      walk_set <= '0;
      init_done <= 1'b0;
      eng_set <= '0;
      eng_write_ways <= '1;
      rsp_done <= 1'b0;
    end else begin
      rsp_done <= 1'b0;
      unique case (state)
        EngInit, EngClear: begin
          eng_write_ways <= '1;
          eng_set <= walk_set;
          if (eng_go) begin
            walk_set <= walk_set + 1'b1;
            eng_set  <= walk_set + 1'b1;
            if (walk_set == FdbSetW'(FdbSets - 1)) begin
              init_done <= 1'b1;
              state <= state == EngClear ? EngDone : EngIdle;
              eng_want <= 1'b0;
            end
          end
        end
        EngIdle: begin
          if (cmd_valid) begin
            unique case (cmd.op)
              FdbInsert, FdbDelete, FdbRead: begin
                eng_set <= fdb_hash(cmd.da, cmd.vid);
                state <= EngRead;
                eng_want <= 1'b1;
              end
              FdbReadIndex: begin
                eng_set <= cmd.set;
                state <= EngRead;
                eng_want <= 1'b1;
              end
              FdbClear: begin
                walk_set <= '0;
                eng_set <= '0;
                eng_write_ways <= '1;
                state <= EngClear;
                eng_want <= 1'b1;
              end
              default: state <= EngDone;
            endcase
          end else if (corr_pending && !corr_dirty) begin
            eng_set <= corr_set;
            eng_write_ways <= corr_ways;
            state <= EngCorrect;
            eng_want <= 1'b1;
          end
        end
        EngRead: begin
          if (eng_go) begin
            state <= EngWait;
            eng_want <= 1'b0;
          end
        end
        EngWait: if (rd_valid && rd_kind[ReadLatency-1] == ReadEngine) state <= EngCompare;
        EngCompare: state <= EngDecide;
        EngDecide: begin
          state <= EngDone;
          eng_want <= 1'b0;
          unique case (eng_cmd.op)
            FdbInsert: begin
              if (|eng_match) begin
                eng_write_ways <= Ways'(1) << match_way;
                state <= EngWrite;
                eng_want <= 1'b1;
              end else if (|eng_free) begin
                eng_write_ways <= Ways'(1) << free_way;
                state <= EngWrite;
                eng_want <= 1'b1;
              end
            end
            FdbDelete: begin
              if (|eng_match) begin
                eng_write_ways <= Ways'(1) << match_way;
                state <= EngWrite;
                eng_want <= 1'b1;
              end
            end
            default: ;
          endcase
        end
        EngWrite, EngCorrect: begin
          if (eng_go) begin
            state <= state == EngWrite ? EngDone : EngIdle;
            eng_want <= 1'b0;
          end
        end
        EngDone: begin
          rsp_done <= 1'b1;
          state <= EngIdle;
          eng_want <= 1'b0;
        end
        default: begin
          state <= EngIdle;
          eng_want <= 1'b0;
        end
      endcase
    end
  end

  // Command record, read data and answer
  logic [MacW+VidW-1:0] eng_key [Ways];
  logic [MacW+VidW-1:0] cmd_key;

  always_comb begin
    cmd_key = {eng_cmd.da, eng_cmd.vid};
    for (int way = 0; way < int'(Ways); way++) eng_key[way] = {eng_main[way].da, eng_vid[way]};
  end

  always_ff @(posedge clk) begin
    if (state == EngIdle && cmd_valid) eng_cmd <= cmd;

    if (state == EngWait && rd_valid) begin
      for (int way = 0; way < int'(Ways); way++) begin
        eng_main[way]   <= rd_main[way];
        eng_vid[way]    <= rd_vid[way];
        eng_double[way] <= rd_double[way];
      end
    end

    if (state == EngCompare) begin
      for (int way = 0; way < int'(Ways); way++) begin
        eng_high[way] <= eng_key[way][2*HalfW-1:HalfW] == cmd_key[2*HalfW-1:HalfW];
        eng_low[way]  <= eng_key[way][HalfW-1:0] == cmd_key[HalfW-1:0];
      end
    end

    // Write data: a new or cleared entry in every way, or the scrubbed words
    for (int way = 0; way < int'(Ways); way++) begin
      if (state == EngDecide) begin
        eng_wdata_main[way].valid <= eng_cmd.op == FdbInsert;
        eng_wdata_main[way].da <= eng_cmd.op == FdbInsert ? eng_cmd.da : '0;
        eng_wdata_main[way].mask <= eng_cmd.op == FdbInsert ? eng_cmd.mask : '0;
        eng_wdata_main[way].stream_valid <= eng_cmd.op == FdbInsert && eng_cmd.stream_valid;
        eng_wdata_main[way].stream <= eng_cmd.op == FdbInsert ? eng_cmd.stream : '0;
        eng_wdata_vid[way] <= eng_cmd.op == FdbInsert ? eng_cmd.vid : '0;
      end else if (state == EngIdle && !cmd_valid) begin
        eng_wdata_main[way] <= corr_main[way];
        eng_wdata_vid[way]  <= corr_vid[way];
      end
    end

    if (state == EngDecide) begin
      cmd_rsp.set <= eng_set;
      cmd_rsp.status <= FdbOk;
      unique case (eng_cmd.op)
        FdbInsert: begin
          cmd_rsp.status <= |eng_match || |eng_free ? FdbOk : FdbFull;
          cmd_rsp.way <= |eng_match ? match_way : free_way;
          cmd_rsp.entry <= '{
              valid: 1'b1,
              da: eng_cmd.da,
              vid: eng_cmd.vid,
              mask: eng_cmd.mask,
              stream_valid: eng_cmd.stream_valid,
              stream: eng_cmd.stream
          };
        end
        FdbDelete, FdbRead: begin
          cmd_rsp.status <= |eng_match ? FdbOk : FdbNotFound;
          cmd_rsp.way <= match_way;
          cmd_rsp.entry <= entry_of(eng_main[match_way], eng_vid[match_way]);
          if (!(|eng_match)) cmd_rsp.entry <= '0;
        end
        default: begin
          cmd_rsp.status <= eng_double[eng_cmd.way] ? FdbDouble : FdbOk;
          cmd_rsp.way <= eng_cmd.way;
          cmd_rsp.entry <= entry_of(eng_main[eng_cmd.way], eng_vid[eng_cmd.way]);
          if (eng_double[eng_cmd.way]) cmd_rsp.entry <= '0;
        end
      endcase
    end else if (state == EngIdle && cmd_valid) begin
      cmd_rsp <= '0;
      cmd_rsp.status <= FdbOk;
    end
  end

  // Scrubber: one set in flight, its corrections handed to the engine and dropped if the engine
  // wrote that set after the scrub read it
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scrub_set <= '0;
      scrub_busy <= 1'b0;
      corr_pending <= 1'b0;
      corr_dirty <= 1'b0;
      corr_set <= '0;
      corr_ways <= '0;
    end else begin
      if (scrub_go) begin
        scrub_busy <= 1'b1;
        corr_set   <= scrub_set;
        corr_dirty <= 1'b0;
        scrub_set  <= scrub_set + 1'b1;
      end else if (eng_go && !eng_read && state != EngCorrect && eng_set == corr_set) begin
        corr_dirty <= 1'b1;
      end

      if (rd_valid && rd_kind[ReadLatency-1] == ReadScrub) begin
        scrub_busy <= 1'b0;
        corr_ways <= rd_single;
        corr_pending <= |rd_single;
      end else if (state == EngCorrect && eng_go) begin
        corr_pending <= 1'b0;
      end else if (corr_pending && corr_dirty && state == EngIdle && !cmd_valid) begin
        corr_pending <= 1'b0;
      end
    end
  end

  assign scrub_want = cfg_scrub_enable && init_done && !scrub_busy && !corr_pending;

  always_ff @(posedge clk) begin
    if (rd_valid && rd_kind[ReadLatency-1] == ReadScrub) begin
      for (int way = 0; way < int'(Ways); way++) begin
        corr_main[way] <= rd_main[way];
        corr_vid[way]  <= rd_vid[way];
      end
    end
  end

`ifndef SYNTHESIS
  assert property (@(posedge clk) disable iff (!rst_n)
      eng_want == (state inside {EngInit, EngRead, EngWrite, EngClear, EngCorrect}));

  // Handshakes and the slot rules
  logic [NUM_PORTS-1:0] ready_vec;
  always_comb for (int port = 0; port < int'(NUM_PORTS); port++) ready_vec[port] = req_ready[port];

  // Past requests at module level, because the simulator used for coverage takes the past of a
  // signal declared in a generate loop from its first instance
  lookup_req_t req_past[NUM_PORTS];

  always_ff @(posedge clk) req_past <= req;

  for (genvar port = 0; port < NUM_PORTS; port++) begin : gen_req_check
    assert property (@(posedge clk) disable iff (!rst_n)
        req_valid[port] && !req_ready[port] |=> req_valid[port] && req[port] === req_past[port]);
    assert property (@(posedge clk) disable iff (!rst_n) req_ready[port] |-> req_valid[port]);
    assert property (@(posedge clk) disable iff (!rst_n)
        req_valid[port] |-> req[port].port == PortW'(port));
  end

  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(ready_vec));
  assert property (@(posedge clk) disable iff (!rst_n)
      cmd_valid && !cmd_ready |=> cmd_valid && $stable(
      cmd
  ));
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0({lookup_go, eng_go, scrub_go}));
  assert property (@(posedge clk) disable iff (!rst_n) grant_any |=> !eng_go);
  assert property (@(posedge clk) disable iff (!rst_n) (|ram_we) |-> !lookup_go && !scrub_go);

  // Exactly one answer per granted request, a fixed time later
  assert property (@(posedge clk) disable iff (!rst_n) grant_any |-> ##6 rsp_valid);
  assert property (@(posedge clk) disable iff (!rst_n) rsp_valid |-> $past(grant_any, 6));

  // A corrected word is never written over a double-bit error
  assert property (@(posedge clk) disable iff (!rst_n)
      rd_valid && rd_kind[ReadLatency-1] == ReadScrub |-> !(|(rd_single & rd_double)));
`endif

endmodule
