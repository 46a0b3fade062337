// Neighbour stubs of the register block testbench: time base, timestamp FIFOs, FDB, stream
// table, list store and gate engines

// Time base: the counts advance by one every cycle, and steps are only recorded
longint time_count;
longint set_cycle = -1;
longint add_cycle = -1;
logic [TimeNsW-1:0] set_seen_ns;
logic [TimeFracW-1:0] set_seen_frac;
logic [TimeNsW-1:0] add_seen_ns;
logic [TimeFracW-1:0] add_seen_frac;
int set_pulses = 0;
int add_pulses = 0;

always @(posedge clk or negedge rst_n) begin
  if (!rst_n) time_count <= 0;
  else time_count <= time_count + 1;
end

assign now_ns   = 64'(time_count);
assign now_frac = 32'h1234_0000;
assign res_ns   = 64'(time_count) + 64'h10_0000_0000;
assign res_frac = 32'h5678_0000;

always @(posedge clk) begin
  if (rst_n && set_valid) begin
    set_cycle <= cyc;
    set_seen_ns <= set_ns;
    set_seen_frac <= set_frac;
    set_pulses <= set_pulses + 1;
  end
  if (rst_n && add_valid) begin
    add_cycle <= cyc;
    add_seen_ns <= add_ns;
    add_seen_frac <= add_frac;
    add_pulses <= add_pulses + 1;
  end
end

// Timestamp FIFOs, index 2p for receive and 2p+1 for transmit
typedef struct packed {
  ts_entry_t entry;
  logic [ResStampW-1:0] res;
} ts_item_t;

ts_item_t ts_fifo[2*Ports][$];
logic ts_push_req[2*Ports];
ts_item_t ts_push_item[2*Ports];
int ts_pops = 0;
longint ts_pop_cycle = -1;

// Size and oldest entry of every FIFO, kept in plain arrays for the combinational read. They
// change after the clock edge, as flops would, because a pop comes in the cycle whose head the
// register block samples.
int ts_size[2*Ports];
ts_item_t ts_front[2*Ports];

task automatic ts_refresh();
  for (int index = 0; index < 2 * Ports; index++) begin
    ts_size[index]  <= ts_fifo[index].size();
    ts_front[index] <= ts_fifo[index].size() != 0 ? ts_fifo[index][0] : '0;
  end
endtask

always_comb begin
  int index;
  index = 2 * int'(ts_sel_port) + int'(ts_sel_tx);
  ts_count = 3'(ts_size[index]);
  ts_head = ts_front[index].entry;
  ts_head_res = ts_front[index].res;
end

always @(posedge clk or negedge rst_n) begin
  if (!rst_n) begin
    for (int index = 0; index < 2 * Ports; index++) begin
      ts_fifo[index].delete();
      ts_push_req[index] <= 1'b0;
    end
    for (int port = 0; port < Ports; port++) begin
      ts_overflow_rx[port] <= 1'b0;
      ts_overflow_tx[port] <= 1'b0;
    end
    evt_ts_push <= 1'b0;
    ts_refresh();
  end else begin
    automatic bit pushed = 0;
    if (ts_pop) begin
      void'(ts_fifo[2*int'(ts_sel_port)+int'(ts_sel_tx)].pop_front());
      ts_pops++;
      ts_pop_cycle = cyc;
    end
    for (int port = 0; port < Ports; port++) begin
      ts_overflow_rx[port] <= 1'b0;
      ts_overflow_tx[port] <= 1'b0;
    end
    for (int index = 0; index < 2 * Ports; index++) begin
      if (ts_push_req[index]) begin
        if (ts_fifo[index].size() < 4) begin
          ts_fifo[index].push_back(ts_push_item[index]);
          pushed = 1;
        end else if (index % 2 == 0) begin
          ts_overflow_rx[index/2] <= 1'b1;
        end else begin
          ts_overflow_tx[index/2] <= 1'b1;
        end
      end
    end
    evt_ts_push <= pushed;
    ts_refresh();
  end
end

// FDB command engine: random ready, an answer 1 to 8 cycles after the command is taken
int fdb_commands = 0;
bit fdb_stall = 0;
int fdb_delay = 0;
bit fdb_taken = 0;
fdb_cmd_t fdb_last;

function automatic fdb_rsp_t fdb_answer(fdb_cmd_t command);
  fdb_rsp_t answer;
  answer = '0;
  answer.set = fdb_hash(command.da, command.vid);
  answer.way = command.da[2:1];
  unique case (command.op)
    FdbInsert: answer.status = command.da[0] ? FdbFull : FdbOk;
    FdbDelete: answer.status = command.da[0] ? FdbNotFound : FdbOk;
    FdbRead: begin
      answer.status = command.da[0] ? FdbNotFound : FdbOk;
      if (!command.da[0]) begin
        answer.entry = '{
            valid: 1'b1,
            da: command.da,
            vid: command.vid,
            mask: 8'hC3,
            stream_valid: 1'b1,
            stream: 6'h2A
        };
      end
    end
    FdbReadIndex: begin
      answer.set = command.set;
      answer.way = command.way;
      answer.status = command.set[0] ? FdbDouble : FdbOk;
      if (!command.set[0]) begin
        answer.entry = '{
            valid: command.way[0],
            da: 48'h0102_0304_0506 ^ 48'(command.set),
            vid: 12'h345,
            mask: 8'h5A,
            stream_valid: 1'b0,
            stream: 6'h11
        };
      end
    end
    default:   answer.status = FdbOk;
  endcase
  return answer;
endfunction

always @(posedge clk or negedge rst_n) begin
  if (!rst_n) begin
    fdb_cmd_ready <= 1'b0;
    fdb_rsp_done <= 1'b0;
    fdb_rsp <= '0;
    fdb_taken = 0;
  end else begin
    fdb_rsp_done <= 1'b0;
    if (fdb_taken) begin
      if (--fdb_delay == 0) begin
        fdb_rsp_done <= 1'b1;
        fdb_rsp <= fdb_answer(fdb_last);
        fdb_taken = 0;
      end
    end else if (fdb_cmd_valid && fdb_cmd_ready) begin
      fdb_last  = fdb_cmd;
      fdb_taken = 1;
      fdb_delay = $urandom_range(1, 8);
      fdb_commands++;
    end
    fdb_cmd_ready <= !fdb_taken && !(fdb_cmd_valid && fdb_cmd_ready) && !fdb_stall
          && $urandom_range(
        0, 2
    ) != 0;
  end
end

// Stream table: the same, with entries derived from the handle
int stream_commands = 0;
bit stream_stall = 0;
int stream_delay = 0;
bit stream_taken = 0;
stream_cmd_t stream_last;

function automatic stream_rsp_t stream_answer(stream_cmd_t command);
  stream_rsp_t answer;
  answer = '0;
  if (command.op == StreamRead) begin
    answer.double_error = command.stream == 6'd63;
    answer.cfg = '{
        gen_enable: 1'b1,
        rec_enable: 1'b0,
        match: 1'b1,
        history_length: 6'd17,
        rtag_mask: 8'h96,
        timeout: 16'hBEEF
    };
    answer.gen_seq = 16'h1000 + 16'(command.stream);
    answer.recov_seq = 16'h2000 + 16'(command.stream);
    answer.take_any = command.stream[0];
    answer.history = 32'hA5A5_0000 | 32'(command.stream);
    answer.passed = 32'h100 + 32'(command.stream);
    answer.discarded = 32'h200 + 32'(command.stream);
    answer.out_of_order = 32'h300 + 32'(command.stream);
    answer.rogue = 32'h400 + 32'(command.stream);
    answer.resets = 32'h500 + 32'(command.stream);
  end
  return answer;
endfunction

always @(posedge clk or negedge rst_n) begin
  if (!rst_n) begin
    stream_cmd_ready <= 1'b0;
    stream_rsp_valid <= 1'b0;
    stream_rsp <= '0;
    stream_taken = 0;
  end else begin
    stream_rsp_valid <= 1'b0;
    if (stream_taken) begin
      if (--stream_delay == 0) begin
        stream_rsp_valid <= 1'b1;
        stream_rsp <= stream_answer(stream_last);
        stream_taken = 0;
      end
    end else if (stream_cmd_valid && stream_cmd_ready) begin
      stream_last  = stream_cmd;
      stream_taken = 1;
      stream_delay = $urandom_range(1, 8);
      stream_commands++;
    end
    stream_cmd_ready <= !stream_taken && !(stream_cmd_valid && stream_cmd_ready) && !stream_stall
          && $urandom_range(
        0, 2
    ) != 0;
  end
end

// List store: the admin bank of every port, and a refusal the testbench can turn on. A read
// answers as the three-copy store does, in the fifth cycle after its grant.
logic [NumTc-1:0] admin_gates_model[Ports][GclDepth];
logic [1:0] admin_op_model[Ports][GclDepth];
logic [31:0] admin_interval_model[Ports][GclDepth];
bit store_refuse = 0;
longint gcl_grant_cycle = -1;
int gcl_commands = 0;
int gcl_delay = 0;
bit gcl_taken = 0;
gcl_cmd_t gcl_last;

always @(posedge clk or negedge rst_n) begin
  if (!rst_n) begin
    gcl_cmd_ready <= 1'b0;
    gcl_rsp_valid <= 1'b0;
    gcl_rsp <= '0;
    gcl_taken = 0;
  end else begin
    gcl_rsp_valid <= 1'b0;
    if (gcl_taken) begin
      if (--gcl_delay == 0) begin
        gcl_rsp_valid <= 1'b1;
        gcl_rsp.refused <= gcl_last.write && store_refuse;
        gcl_rsp.gates <= admin_gates_model[gcl_last.port][gcl_last.index];
        gcl_rsp.op <= admin_op_model[gcl_last.port][gcl_last.index];
        gcl_rsp.interval <= admin_interval_model[gcl_last.port][gcl_last.index];
        if (gcl_last.write && !store_refuse) begin
          admin_gates_model[gcl_last.port][gcl_last.index] = gcl_last.gates;
          admin_op_model[gcl_last.port][gcl_last.index] = gcl_last.op;
          admin_interval_model[gcl_last.port][gcl_last.index] = gcl_last.interval;
        end
        gcl_taken = 0;
      end
    end else if (gcl_cmd_valid && gcl_cmd_ready) begin
      gcl_last = gcl_cmd;
      gcl_taken = 1;
      gcl_delay = gcl_cmd.write ? $urandom_range(1, 6) : 4;
      gcl_grant_cycle = cyc;
      gcl_commands++;
    end
    gcl_cmd_ready <= !gcl_taken && !(gcl_cmd_valid && gcl_cmd_ready) && $urandom_range(0, 1) != 0;
  end
end

// Gate engines: a ConfigChange is answered after a few cycles with the refusal the testbench
// set, and an accepted one leaves the change pending
gcl_change_rsp_t next_refusal[Ports];
bit engine_pending[Ports];
bit engine_copy_busy[Ports];
int change_requests[Ports];
int change_wait[Ports];
longint change_first[Ports];
int cancels[Ports];
bit status_pattern = 0;

always_comb begin
  for (int port = 0; port < Ports; port++) begin
    gcl_status[port] = '0;
    gcl_status[port].pending = engine_pending[port];
    gcl_status[port].copy_busy = engine_copy_busy[port];
    gcl_status[port].gates = 8'hFF;
    if (status_pattern) begin
      gcl_status[port].oper_valid = 1'b1;
      gcl_status[port].entry = 6'(port + 40);
      gcl_status[port].oper_start = 64'h0000_0003_0000_0010 + 64'(port);
      gcl_status[port].oper_cycle = 32'h100 * 32'(port + 1);
      gcl_status[port].oper_extension = 32'h77 + 32'(port);
      gcl_status[port].oper_length = 7'(port + 3);
      gcl_status[port].change_time = 64'h0000_0007_0000_0000 + 64'(port);
      gcl_status[port].hold = 1'(port % 2);
    end
  end
end

always @(posedge clk or negedge rst_n) begin
  if (!rst_n) begin
    for (int port = 0; port < Ports; port++) begin
      gcl_change_ready[port] <= 1'b0;
      gcl_change_rsp[port]   <= '0;
      engine_pending[port] = 0;
      change_wait[port] = 0;
    end
  end else begin
    for (int port = 0; port < Ports; port++) begin
      gcl_change_ready[port] <= 1'b0;
      if (gcl_cancel[port]) begin
        cancels[port]++;
        engine_pending[port] = 0;
      end
      if (gcl_change_valid[port] && !gcl_change_ready[port]) begin
        if (change_wait[port] == 0) begin
          change_wait[port]  = $urandom_range(3, 12);
          change_first[port] = cyc;
          change_requests[port]++;
        end else if (--change_wait[port] == 0) begin
          gcl_change_ready[port] <= 1'b1;
          gcl_change_rsp[port]   <= next_refusal[port];
          if (!next_refusal[port].refused) engine_pending[port] = 1;
        end
      end
    end
  end
end
