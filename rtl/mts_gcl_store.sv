// Gate control lists of every port, held in three RAM copies addressed in lockstep.
//
// One arbiter owns the single port of the copies and serves, in this order: the init sequence,
// a pending TMR correction, the gate engines' fetches (round robin), the writer (open-run
// precompute and copy-back), register accesses and the background scrubber. Every read
// returns the bitwise majority four cycles after its grant (a fetch gets it unregistered a cycle
// earlier), and a read that finds the copies disagreeing is counted and written back, unless the
// word is written in the meantime. The RAM request, the tag that carries each read to its reader,
// the word held for that reader, the pending write-back, the writer, the init sequence and the
// register response are triplicated, and each RAM copy is driven from its own copy of them, so a
// single upset there neither loses a fetch return nor writes a wrong word into more than one copy.
// Such an upset is counted like a read that found the copies disagreeing.
module mts_gcl_store
  import mts_pkg::*;
  import mts_gcl_pkg::*;
#(
    parameter int NUM_PORTS = BusNumPorts
) (
    input logic clk,
    /* verilator lint_off SYNCASYNCNET */
    // The assertions' disable iff reads the reset as well, never a flop.
    input logic rst_n,
    /* verilator lint_on SYNCASYNCNET */

    input  logic cfg_scrub_enable,
    output logic init_done,

    // Bank in use by each gate engine, and its pending change
    input logic oper_bank[NUM_PORTS],
    input logic pending  [NUM_PORTS],

    // Gate engine fetches
    input  logic                      fetch_req  [NUM_PORTS],
    input  logic                      fetch_bank [NUM_PORTS],
    input  logic        [GclIdxW-1:0] fetch_index[NUM_PORTS],
    output logic                      fetch_grant[NUM_PORTS],
    output logic                      fetch_valid[NUM_PORTS],
    output gate_entry_t               fetch_entry,

    // Open-run precompute of the admin bank
    input  logic                      pc_valid       [NUM_PORTS],
    output logic                      pc_ready       [NUM_PORTS],
    input  logic        [GclLenW-1:0] pc_length      [NUM_PORTS],
    input  logic        [       31:0] pc_cycle       [NUM_PORTS],
    output logic                      pc_done        [NUM_PORTS],
    output logic                      pc_err_interval,
    output gate_entry_t               pc_entry0,

    // Copy-back of the oper bank into the admin bank
    input  logic cb_valid [NUM_PORTS],
    output logic cb_ready [NUM_PORTS],
    output logic cb_done  [NUM_PORTS],
    output logic copy_busy[NUM_PORTS],

    // Admin list accesses from the register block
    input  logic     cmd_valid,
    output logic     cmd_ready,
    input  gcl_cmd_t cmd,
    output logic     rsp_valid,
    output gcl_rsp_t rsp,

    // Upset injection into one copy of the next write
    input  logic       inj_valid,
    input  logic [1:0] inj_copy,
    input  logic [6:0] inj_bit,
    output logic       inj_done,

    output logic evt_tmr_correct
);


  localparam int PortIdxW = NUM_PORTS > 1 ? $clog2(NUM_PORTS) : 1;
  localparam int Depth = NUM_PORTS * GclBanks * GclDepth;
  localparam int AddrW = $clog2(Depth);

  typedef logic [AddrW-1:0] addr_t;

  function automatic addr_t word_addr(input logic [PortIdxW-1:0] port, input logic bank,
                                      input logic [GclIdxW-1:0] index);
    return addr_t'({port, bank, index});
  endfunction

  typedef enum logic [1:0] {
    SrcFetch,
    SrcSequencer,
    SrcRegister,
    SrcScrub
  } source_e;

  typedef struct packed {
    logic valid;
    source_e source;
    logic [PortIdxW-1:0] port;
    addr_t addr;
    logic clobbered;
    logic corrected;
  } read_tag_t;

  typedef struct packed {
    logic req;
    logic we;
    logic correction;
    addr_t addr;
    gcl_word_t wdata;
  } ram_request_t;

  typedef struct packed {
    ram_request_t request;
    read_tag_t tag_ram;
    read_tag_t tag_array;
    read_tag_t tag_data;
    read_tag_t tag_out;
    logic disagree;
    gcl_word_t word;
    logic correction_valid;
    addr_t correction_addr;
    gcl_word_t correction_word;
  } read_pipe_t;

  // RAM port of each copy, driven by that copy's vote of the request register
  read_pipe_t [2:0] pipe_voted;
  logic [2:0][GclWordW-1:0] copy_wdata;
  logic [2:0][GclWordW-1:0] copy_rdata;

  for (genvar i = 0; i < 3; i++) begin : gen_copy
    mts_ram_sp #(
        .WIDTH(GclWordW),
        .DEPTH(Depth)
    ) u_ram (
        .clk  (clk),
        .rst_n(rst_n),
        .req  (pipe_voted[i].request.req),
        .we   (pipe_voted[i].request.we),
        .addr (pipe_voted[i].request.addr),
        .wdata(copy_wdata[i]),
        .rdata(copy_rdata[i])
    );
  end

  // Init sequence. Its flag and address are triplicated like the read pipeline, because one
  // upset of a single flag would start the walk again and clear every list in all three copies.
  typedef struct packed {
    logic  active;
    addr_t addr;
  } init_state_t;

  localparam init_state_t InitReset = '{active: 1'b1, addr: '0};

  init_state_t [2:0] init_next;
  init_state_t [2:0] init_voted;
  logic init_mismatch;
  logic init_active;

  always_comb begin
    for (int i = 0; i < 3; i++) begin
      init_next[i] = init_voted[i];
      if (init_voted[i].active) begin
        init_next[i].addr = init_voted[i].addr + 1'b1;
        if (init_voted[i].addr == addr_t'(Depth - 1)) init_next[i].active = 1'b0;
      end
    end
  end

  mts_tmr_reg #(
      .WIDTH      ($bits(init_state_t)),
      .RESET_VALUE(InitReset)
  ) u_init (
      .clk       (clk),
      .rst_n     (rst_n),
      .next_state(init_next),
      .voted     (init_voted),
      .inj_valid (1'b0),
      .inj_copy  (2'd0),
      .inj_mask  ('0),
      .mismatch  (init_mismatch)
  );

  assign init_active = init_voted[0].active;
  assign init_done   = !init_active;

  // Correction slot, held in the read pipeline register
  logic correction_valid;
  addr_t correction_addr;
  logic correction_cancel;
  logic correction_load;

  // Writer requests, one per copy
  logic [2:0] seq_op_valid;
  logic [2:0] seq_op_we;
  logic [2:0] seq_op_bank;
  logic [2:0][GclIdxW-1:0] seq_op_index;
  gcl_word_t [2:0] seq_op_wdata;
  logic [2:0][PortIdxW-1:0] seq_port_copy;
  logic seq_busy;
  logic [PortIdxW-1:0] seq_port;

  // Register access request
  logic register_busy;
  logic response_mismatch;
  logic register_refuse;
  logic register_op_valid;

  // Scrubber
  addr_t scrub_addr;

  // Port of a register access
  logic [PortIdxW-1:0] cmd_port;

  assign cmd_port = PortIdxW'(cmd.port);

  // Addresses of the writers
  addr_t [2:0] seq_addr;
  addr_t register_addr;

  for (genvar i = 0; i < 3; i++) begin : gen_seq_addr
    assign seq_addr[i] = word_addr(seq_port_copy[i], seq_op_bank[i], seq_op_index[i]);
  end

  assign register_addr = word_addr(cmd_port, !oper_bank[cmd_port], cmd.index);

  // Fetch pick, round robin: the lowest requesting port above the last one granted, else the
  // lowest requesting port
  logic [NUM_PORTS-1:0] fetch_requests;
  logic [NUM_PORTS-1:0] fetch_above;
  logic [NUM_PORTS-1:0] fetch_onehot;
  logic fetch_pick_valid;
  logic [PortIdxW-1:0] fetch_pick;

  function automatic logic [NUM_PORTS-1:0] lowest(input logic [NUM_PORTS-1:0] requests);
    logic [NUM_PORTS-1:0] below;
    below = '0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      lowest[p] = requests[p] && !below[p];
      if (p + 1 < NUM_PORTS) below[p+1] = below[p] || requests[p];
    end
  endfunction

  always_comb begin
    for (int p = 0; p < NUM_PORTS; p++) fetch_requests[p] = fetch_req[p];
    fetch_onehot = |(fetch_requests & fetch_above) ? lowest(fetch_requests & fetch_above) :
        lowest(fetch_requests);
    fetch_pick_valid = |fetch_requests;
    fetch_pick = '0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (fetch_onehot[p]) fetch_pick = PortIdxW'(p);
    end
  end

  // Arbiter
  logic grant_correction;
  logic grant_fetch;
  logic grant_sequencer;
  logic grant_register;
  logic grant_scrub;

  always_comb begin
    grant_correction = 1'b0;
    grant_fetch = 1'b0;
    grant_sequencer = 1'b0;
    grant_register = 1'b0;
    grant_scrub = 1'b0;
    if (!init_active) begin
      if (correction_valid) grant_correction = 1'b1;
      else if (fetch_pick_valid) grant_fetch = 1'b1;
      else if (seq_op_valid[0]) grant_sequencer = 1'b1;
      else if (register_op_valid) grant_register = 1'b1;
      else if (cfg_scrub_enable) grant_scrub = 1'b1;
    end
  end

  always_comb begin
    for (int p = 0; p < NUM_PORTS; p++) fetch_grant[p] = grant_fetch && fetch_onehot[p];
  end

  // Request of the granted source, registered on its way to the RAMs. Each RAM copy gets the
  // write, address and data of its own writer copy and its own write-back slot. The sources
  // below the fetches are picked by their own requests, so the late fetch pick is the last
  // select. The writer's grant only reaches the request flag, not the write, address or data.
  logic issue_req;
  logic [2:0] issue_we;
  addr_t [2:0] issue_addr;
  gcl_word_t [2:0] issue_wdata;

  always_comb begin
    issue_req = init_active || grant_correction && !correction_cancel || grant_fetch ||
        grant_sequencer || grant_register || grant_scrub;
    for (int i = 0; i < 3; i++) begin
      issue_we[i]   = 1'b0;
      issue_addr[i] = '0;
      if (init_active) begin
        issue_we[i]   = 1'b1;
        issue_addr[i] = init_voted[i].addr;
      end else if (correction_valid) begin
        issue_we[i]   = !correction_cancel;
        issue_addr[i] = pipe_voted[i].correction_addr;
      end else if (fetch_pick_valid) begin
        issue_addr[i] = word_addr(fetch_pick, fetch_bank[fetch_pick], fetch_index[fetch_pick]);
      end else if (seq_op_valid[0]) begin
        issue_we[i]   = seq_op_we[i];
        issue_addr[i] = seq_addr[i];
      end else if (register_op_valid) begin
        issue_we[i]   = cmd.write;
        issue_addr[i] = register_addr;
      end else if (cfg_scrub_enable) begin
        issue_addr[i] = scrub_addr;
      end
    end
  end

  // Write data by the priority of the writers alone: fetches and scrub reads never write, so
  // the data select does not wait for the fetch arbitration.
  always_comb begin
    for (int i = 0; i < 3; i++) begin
      issue_wdata[i] = '0;
      if (init_active) begin
        issue_wdata[i] = '0;
      end else if (pipe_voted[i].correction_valid) begin
        issue_wdata[i] = pipe_voted[i].correction_word;
      end else if (seq_op_valid[i] && seq_op_we[i]) begin
        issue_wdata[i] = seq_op_wdata[i];
      end else begin
        issue_wdata[i].op = cmd.op;
        issue_wdata[i].gates = cmd.gates;
        issue_wdata[i].interval = cmd.interval;
      end
    end
  end

  // Upset injection on the next write, applied behind the request register so the flip does
  // not wait for the arbitration
  logic inject_now;
  logic [2:0] inject_copy;
  logic [6:0] inject_bit;
  ram_request_t [2:0] issue_request;

  assign inject_now = inj_valid && issue_req && issue_we[0] && !init_active;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) inject_copy <= '0;
    else for (int i = 0; i < 3; i++) inject_copy[i] <= inject_now && inj_copy == 2'(i);
  end

  always_ff @(posedge clk) begin
    inject_bit <= inj_bit;
  end

  always_comb begin
    for (int i = 0; i < 3; i++) begin
      issue_request[i].req = issue_req;
      issue_request[i].we = issue_we[i];
      issue_request[i].correction = grant_correction;
      issue_request[i].addr = issue_addr[i];
      issue_request[i].wdata = issue_wdata[i];
    end
  end

  always_comb begin
    for (int i = 0; i < 3; i++) begin
      copy_wdata[i] = inject_copy[i] ? pipe_voted[i].request.wdata ^
          (GclWordW'(1) << inject_bit) : pipe_voted[i].request.wdata;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) inj_done <= 1'b0;
    else inj_done <= inject_now;
  end

  // Read pipeline. The RAM request, the tag of every read stage, the voted word held for its
  // reader and the correction slot form one TMR register, and each copy takes its next state from
  // its own vote over the three copies. One upset is then outvoted at the RAM pins and in the next
  // stage, so the read still reaches its reader and no copy takes a wrong write. The shared logic
  // below reads copy 0's vote.
  logic ram_write;
  logic ram_correction;
  addr_t ram_addr;
  read_tag_t tag_issue;
  /* verilator lint_off UNUSEDSIGNAL */
  // Only the valid, source and port of the data stage are read here, since each copy of the last
  // stage takes its own vote. Fetches leave at the data stage, so the port of the last stage is
  // never read.
  read_tag_t tag_data;
  read_tag_t tag_out;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [2:0] copy_write;
  read_pipe_t [2:0] pipe_next;
  logic pipe_mismatch;
  gcl_word_t voted;
  logic disagree;
  logic disagree_q;

  assign ram_write = copy_write[0];
  assign ram_correction = pipe_voted[0].request.correction;
  assign ram_addr = pipe_voted[0].request.addr;

  always_comb begin
    tag_issue = '0;
    tag_issue.valid = issue_req && !issue_we[0];
    tag_issue.addr = issue_addr[0];
    if (grant_fetch) begin
      tag_issue.source = SrcFetch;
      tag_issue.port   = fetch_pick;
    end else if (grant_sequencer) begin
      tag_issue.source = SrcSequencer;
    end else if (grant_register) begin
      tag_issue.source = SrcRegister;
    end else begin
      tag_issue.source = SrcScrub;
    end
  end

  // A write to the word after its read makes the read stale, and a correction write tells that
  // its upset was already found
  function automatic read_tag_t track(input read_tag_t tag, input logic write,
                                      input logic correction, input addr_t addr);
    read_tag_t result;
    result = tag;
    if (write && tag.addr == addr) begin
      result.clobbered = 1'b1;
      if (correction) result.corrected = 1'b1;
    end
    return result;
  endfunction

  always_comb begin
    for (int i = 0; i < 3; i++) begin
      copy_write[i] = pipe_voted[i].request.req && pipe_voted[i].request.we;
      pipe_next[i].request = issue_request[i];
      pipe_next[i].tag_ram = tag_issue;
      pipe_next[i].tag_ram.addr = issue_addr[i];
      pipe_next[i].tag_array = pipe_voted[i].tag_ram;
      pipe_next[i].tag_data = track(
        pipe_voted[i].tag_array,
        copy_write[i],
        pipe_voted[i].request.correction,
        pipe_voted[i].request.addr
      );
      pipe_next[i].tag_out = track(
        pipe_voted[i].tag_data,
        copy_write[i],
        pipe_voted[i].request.correction,
        pipe_voted[i].request.addr
      );
      pipe_next[i].disagree = pipe_voted[i].tag_data.valid && disagree;
      pipe_next[i].word = pipe_voted[i].tag_data.valid ? voted : pipe_voted[i].word;
      pipe_next[i].correction_valid = correction_load ||
          pipe_voted[i].correction_valid && !grant_correction;
      pipe_next[i].correction_addr = correction_load ? tag_out.addr : pipe_voted[i].correction_addr;
      pipe_next[i].correction_word = correction_load ? pipe_voted[i].word :
          pipe_voted[i].correction_word;
    end
  end

  mts_tmr_reg #(
      .WIDTH($bits(read_pipe_t))
  ) u_read_pipe (
      .clk       (clk),
      .rst_n     (rst_n),
      .next_state(pipe_next),
      .voted     (pipe_voted),
      .inj_valid (1'b0),
      .inj_copy  (2'd0),
      .inj_mask  ('0),
      .mismatch  (pipe_mismatch)
  );

  assign tag_data = pipe_voted[0].tag_data;
  assign tag_out = pipe_voted[0].tag_out;
  assign disagree_q = pipe_voted[0].disagree;
  assign correction_valid = pipe_voted[0].correction_valid;
  assign correction_addr = pipe_voted[0].correction_addr;

  mts_tmr_vote #(
      .WIDTH(GclWordW)
  ) u_vote (
      .a    (copy_rdata[0]),
      .b    (copy_rdata[1]),
      .c    (copy_rdata[2]),
      .voted(voted)
  );

  assign disagree = copy_rdata[0] != voted || copy_rdata[1] != voted || copy_rdata[2] != voted;

  // Fetches take the voted word a cycle ahead of the other readers, because every gate engine
  // copy registers it on its own. The copies then see it in the same cycle as the held word.
  assign fetch_entry = entry_of(voted);

  always_comb begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      fetch_valid[p] = tag_data.valid && tag_data.source == SrcFetch &&
          tag_data.port == PortIdxW'(p);
    end
  end

  // Writer, in three copies. Each copy reads its own vote of the read pipeline and drives its own
  // RAM copy's request. The ports to the gate engines and the arbiter take copy 0, like the rest
  // of the shared logic.
  gcl_writer_t [2:0] writer_state;
  logic [2:0] writer_copy_mismatch;
  logic writer_mismatch;
  /* verilator lint_off UNUSEDSIGNAL */
  logic [2:0] seq_busy_copy;
  // Copies 1 and 2 answer the gate engines as well, and only copy 0's answer is used.
  logic pc_ready_copy[3][NUM_PORTS];
  logic pc_done_copy[3][NUM_PORTS];
  logic pc_err_interval_copy[3];
  gate_entry_t pc_entry0_copy[3];
  logic cb_ready_copy[3][NUM_PORTS];
  logic cb_done_copy[3][NUM_PORTS];
  logic copy_busy_copy[3][NUM_PORTS];
  /* verilator lint_on UNUSEDSIGNAL */

  for (genvar i = 0; i < 3; i++) begin : gen_writer
    logic read_valid;

    assign read_valid = pipe_voted[i].tag_out.valid && pipe_voted[i].tag_out.source == SrcSequencer;

    mts_gcl_precompute #(
        .NUM_PORTS(NUM_PORTS)
    ) u_writer (
        .clk            (clk),
        .rst_n          (rst_n),
        .init_active    (init_voted[i].active),
        .oper_bank      (oper_bank),
        .pc_valid       (pc_valid),
        .pc_ready       (pc_ready_copy[i]),
        .pc_length      (pc_length),
        .pc_cycle       (pc_cycle),
        .pc_done        (pc_done_copy[i]),
        .pc_err_interval(pc_err_interval_copy[i]),
        .pc_entry0      (pc_entry0_copy[i]),
        .cb_valid       (cb_valid),
        .cb_ready       (cb_ready_copy[i]),
        .cb_done        (cb_done_copy[i]),
        .copy_busy      (copy_busy_copy[i]),
        .busy           (seq_busy_copy[i]),
        .port           (seq_port_copy[i]),
        .seq_op_valid   (seq_op_valid[i]),
        .seq_op_we      (seq_op_we[i]),
        .seq_op_bank    (seq_op_bank[i]),
        .seq_op_index   (seq_op_index[i]),
        .seq_op_wdata   (seq_op_wdata[i]),
        .seq_op_grant   (grant_sequencer),
        .seq_read_valid (read_valid),
        .seq_read_word  (pipe_voted[i].word),
        .copies         (writer_state),
        .state          (writer_state[i]),
        .mismatch       (writer_copy_mismatch[i])
    );
  end

  assign pc_ready = pc_ready_copy[0];
  assign pc_done = pc_done_copy[0];
  assign pc_err_interval = pc_err_interval_copy[0];
  assign pc_entry0 = pc_entry0_copy[0];
  assign cb_ready = cb_ready_copy[0];
  assign cb_done = cb_done_copy[0];
  assign copy_busy = copy_busy_copy[0];
  assign seq_busy = seq_busy_copy[0];
  assign seq_port = seq_port_copy[0];
  assign writer_mismatch = |writer_copy_mismatch;

  // Correction write-back. A write to the word after its read cancels the correction, so an
  // older voted word never overwrites a newer one. A loaded correction is granted in the next
  // cycle, which also frees the slot for the next one, so the writes to check are those already
  // done and the one issued in the loading cycle. A read of a word whose correction is waiting
  // or was written after the read is not counted again.
  //
  // The write issued in the loading cycle reaches the RAMs in the correction's grant cycle, so we
  // check it there and drop the write-back (correction_cancel). Checking it in the loading cycle
  // waited for the fetch arbitration, which misses the clock behind the gate engines.
  logic disagree_out;
  logic written_now;
  logic clobbered_out;
  logic corrected_out;

  assign disagree_out = tag_out.valid && disagree_q;
  assign written_now = ram_write && ram_addr == tag_out.addr;
  assign clobbered_out = tag_out.clobbered || written_now;
  assign correction_cancel = ram_write && ram_addr == correction_addr;
  assign corrected_out = tag_out.corrected || written_now && ram_correction ||
      correction_valid && correction_addr == tag_out.addr;
  assign correction_load = disagree_out && (!correction_valid || grant_correction) &&
      !clobbered_out;

  // TMR event. A mismatch of the copies of the read pipeline, the writer, the init sequence or
  // the register response counts on the same event as a read that found the RAM copies
  // disagreeing. Events that meet in one cycle are owed and go out one per cycle after it.
  //
  // The owed count is sized for one upset per cycle in the store. Take a run of cycles in which
  // an event goes out in every cycle, with nothing owed before it. Each upset in the run gives at
  // most one event (a register upset one cycle of mismatch, a RAM upset one counting read), so
  // the events exceed the cycles of the run by at most the RAM words that held an uncounted
  // upset when it began. The count therefore never passes Depth.
  localparam int OwedW = $clog2(Depth + 1);

  logic read_upset;
  logic [OwedW:0] events_pending;
  logic [OwedW-1:0] events_owed;

  assign read_upset = disagree_out && !corrected_out;
  assign events_pending = (OwedW + 1)'(events_owed) + (OwedW + 1)'(read_upset) +
      (OwedW + 1)'(pipe_mismatch) + (OwedW + 1)'(writer_mismatch) +
      (OwedW + 1)'(init_mismatch) + (OwedW + 1)'(response_mismatch);
  assign evt_tmr_correct = events_pending != '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) events_owed <= '0;
    else if (events_pending != '0) events_owed <= OwedW'(events_pending - 1'b1);
  end

  // Scrubber walks every address of both banks
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) scrub_addr <= '0;
    else if (grant_scrub) scrub_addr <= scrub_addr == addr_t'(Depth - 1) ? '0 : scrub_addr + 1'b1;
  end

  // Register accesses: one at a time, waiting while the port's copy-back runs. A read is in
  // progress while its tag is in the read pipeline, so the busy flag needs no flop of its own and
  // shares the pipeline's protection.
  logic cmd_port_free;

  function automatic logic register_read(input logic valid, input source_e source);
    return valid && source == SrcRegister;
  endfunction

  assign register_busy = register_read(
      pipe_voted[0].tag_ram.valid, pipe_voted[0].tag_ram.source
  ) || register_read(
      pipe_voted[0].tag_array.valid, pipe_voted[0].tag_array.source
  ) || register_read(
      pipe_voted[0].tag_data.valid, pipe_voted[0].tag_data.source
  ) || register_read(
      pipe_voted[0].tag_out.valid, pipe_voted[0].tag_out.source
  );

  assign cmd_port_free = !copy_busy[cmd_port] && !(seq_busy && seq_port == cmd_port);
  assign register_refuse = cmd_valid && cmd.write && pending[cmd_port];
  assign register_op_valid = cmd_valid && !register_busy && cmd_port_free && !register_refuse &&
      !init_active;
  assign cmd_ready = (register_refuse && !register_busy && !init_active) || grant_register;

  // Register response, triplicated so that one upset neither sends a second answer nor changes
  // the one in flight
  typedef struct packed {
    logic valid;
    gcl_rsp_t rsp;
  } response_t;

  response_t [2:0] response_next;
  response_t [2:0] response_voted;
  logic write_answer;

  assign write_answer = cmd_valid && cmd_ready && (cmd.write || register_refuse);

  always_comb begin
    for (int i = 0; i < 3; i++) begin
      response_next[i] = response_voted[i];
      response_next[i].valid = 1'b0;
      if (write_answer) begin
        response_next[i].valid = 1'b1;
        response_next[i].rsp = '0;
        response_next[i].rsp.refused = register_refuse;
      end
      if (register_read(pipe_voted[i].tag_out.valid, pipe_voted[i].tag_out.source)) begin
        response_next[i].valid = 1'b1;
        response_next[i].rsp.refused = 1'b0;
        response_next[i].rsp.op = pipe_voted[i].word.op;
        response_next[i].rsp.gates = pipe_voted[i].word.gates;
        response_next[i].rsp.interval = pipe_voted[i].word.interval;
      end
    end
  end

  mts_tmr_reg #(
      .WIDTH($bits(response_t))
  ) u_response (
      .clk       (clk),
      .rst_n     (rst_n),
      .next_state(response_next),
      .voted     (response_voted),
      .inj_valid (1'b0),
      .inj_copy  (2'd0),
      .inj_mask  ('0),
      .mismatch  (response_mismatch)
  );

  assign rsp_valid = response_voted[0].valid;
  assign rsp = response_voted[0].rsp;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fetch_above <= '1;
    end else if (grant_fetch) begin
      for (int p = 0; p < NUM_PORTS; p++) fetch_above[p] <= PortIdxW'(p) > fetch_pick;
    end
  end

`ifndef SYNTHESIS
  // Register commands are held until taken. Fetch requests are checked in each gate engine
  // instead, because a time step, a cancel or a swap can drop or move a waiting one there, which
  // is safe as the arbiter keeps no state of a request it has not granted.
  assert property (@(posedge clk) disable iff (!rst_n)
      cmd_valid && !cmd_ready |=> cmd_valid && $stable(
      cmd
  ));

  // Injection armed until done
  assert property (@(posedge clk) disable iff (!rst_n) inj_valid && !inj_done |=> inj_valid);

  // One source per cycle, and a write-back only of a word not written since its read
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      {grant_correction, grant_fetch, grant_sequencer, grant_register, grant_scrub}
  ));
  assert property (@(posedge clk) disable iff (!rst_n) correction_load |=> grant_correction);

  // At most one register read in flight
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      {
        register_read(pipe_voted[0].tag_ram.valid, pipe_voted[0].tag_ram.source),
        register_read(pipe_voted[0].tag_array.valid, pipe_voted[0].tag_array.source),
        register_read(pipe_voted[0].tag_data.valid, pipe_voted[0].tag_data.source),
        register_read(pipe_voted[0].tag_out.valid, pipe_voted[0].tag_out.source)
      }
  ));
  assert property (@(posedge clk) disable iff (!rst_n) cmd_valid |-> 32'(cmd.port) < NUM_PORTS);

  // Owed TMR events stay within the bound of the count
  assert property (@(posedge clk) disable iff (!rst_n) 32'(events_owed) <= Depth);

  // Writer job lengths with a free store, from its take cycle to the next take cycle: a copy-back
  // reads and writes every entry in five cycles, and a precompute of the longest list loads it in
  // GclDepth + 4 cycles, scans it in three cycles an entry, runs the first backward pass in
  // GclDepth cycles and the second in 2 x GclDepth - 1, with one cycle each to start the passes
  // and to report.
  localparam int CopyJobCycles = 1 + 5 * GclDepth;
  localparam int PrecomputeJobCycles = 1 + (GclDepth + 4) + 3 * GclDepth + 1 + GclDepth +
      (2 * GclDepth - 1) + 1;

  // COPY_BUSY of a port, from the request to the cycle after its cb_done, counting only the
  // cycles in which the writer was not held by a fetch or a write-back. While it waits, at most
  // NUM_PORTS - 1 other copy-backs are taken in round robin, and before each of those and its own
  // at most one precompute, with the copy-back of the precompute's own port, since ConfigChange
  // writes come one at a time and each waits for its precompute. The job already running counts
  // as one precompute.
  localparam int CopyBusyFree = (NUM_PORTS + 1) * PrecomputeJobCycles +
      2 * NUM_PORTS * CopyJobCycles + 1;

  int unsigned copy_progress[NUM_PORTS];
  logic writer_held;

  assign writer_held = seq_op_valid[0] && !grant_sequencer;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      copy_progress <= '{default: 0};
    end else begin
      for (int p = 0; p < NUM_PORTS; p++) begin
        if (copy_busy[p] || cb_done[p]) copy_progress[p] <= copy_progress[p] + 32'(!writer_held);
        else copy_progress[p] <= 0;
      end
    end
  end

  for (genvar p = 0; p < NUM_PORTS; p++) begin : gen_copy_bound
    assert property (@(posedge clk) disable iff (!rst_n) copy_progress[p] <= CopyBusyFree);
  end
`endif

endmodule
