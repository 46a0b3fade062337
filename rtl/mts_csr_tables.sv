// Indirect table access of the register block: the FDB and stream table command registers, and
// every port's gate control list registers with the admin bank reached through the list store.
// Each group holds its access (pready low) while the core's init sequence runs and while its own
// command is in flight, and a gate control list access that needs the store or the gate engine
// runs one command at a time and completes when the answer is back.
module mts_csr_tables
  import mts_pkg::*;
  import mts_lookup_pkg::*;
  import mts_gcl_pkg::*;
  import mts_csr_pkg::*;
#(
    parameter int unsigned NUM_PORTS = BusNumPorts
) (
    input logic clk,
    /* verilator lint_off SYNCASYNCNET */
    // The assertions' disable iff reads the reset as well, never a flop.
    input logic rst_n,
    /* verilator lint_on SYNCASYNCNET */

    // Register access from the APB front
    input  logic        access,
    input  logic        write,
    input  logic        wr_en,
    input  logic [15:0] addr,
    input  logic [31:0] wdata,
    input  logic        rd_done,
    output logic [31:0] fdb_data,
    output logic [31:0] stream_data,
    output logic [31:0] gcl_data,
    output logic        hold,
    output logic        refuse,
    input  logic        core_ready,

    // FDB commands
    output logic     fdb_cmd_valid,
    input  logic     fdb_cmd_ready,
    output fdb_cmd_t fdb_cmd,
    input  logic     fdb_rsp_done,
    input  fdb_rsp_t fdb_rsp,

    // Stream table commands
    output logic        stream_cmd_valid,
    input  logic        stream_cmd_ready,
    output stream_cmd_t stream_cmd,
    input  logic        stream_rsp_valid,
    input  stream_rsp_t stream_rsp,

    // Gate control list admin bank
    output logic     gcl_cmd_valid,
    input  logic     gcl_cmd_ready,
    output gcl_cmd_t gcl_cmd,
    input  logic     gcl_rsp_valid,
    input  gcl_rsp_t gcl_rsp,

    // Gate engines
    output logic                          cfg_gate_enable    [NUM_PORTS],
    output logic            [TimeNsW-1:0] cfg_admin_base     [NUM_PORTS],
    output logic            [       31:0] cfg_admin_cycle    [NUM_PORTS],
    output logic            [       31:0] cfg_admin_extension[NUM_PORTS],
    output logic            [  GclIdxW:0] cfg_admin_length   [NUM_PORTS],
    output logic                          gcl_change_valid   [NUM_PORTS],
    input  logic                          gcl_change_ready   [NUM_PORTS],
    input  gcl_change_rsp_t               gcl_change_rsp     [NUM_PORTS],
    output logic                          gcl_cancel         [NUM_PORTS],
    input  gcl_status_t                   gcl_status         [NUM_PORTS],

    // Interrupt events
    output logic evt_fdb_done,
    output logic evt_stream_done,
    output logic evt_gcl_refused
);

  // ---------------------------------------------------------------------------------------------
  // Decode

  logic [7:0] offset;
  logic [PortW-1:0] port;
  logic port_present;
  logic fdb_hit;
  logic stream_hit;
  logic gcl_hit;

  assign offset = addr[7:0];
  assign port = addr[10:8];
  assign port_present = 32'(port) < NUM_PORTS;
  assign fdb_hit = addr[15:8] == BaseFdb[15:8];
  assign stream_hit = addr[15:8] == BaseStream[15:8];
  assign gcl_hit = addr[15:11] == BaseGcl[15:11] && port_present;

  // ---------------------------------------------------------------------------------------------
  // FDB

  logic [31:0] fdb_key_lo;
  logic [15:0] fdb_da_hi;
  logic [VidW-1:0] fdb_vid;
  logic [MaxPorts-1:0] fdb_mask;
  logic [StreamW-1:0] fdb_stream;
  logic fdb_stream_valid;
  logic [FdbWayW-1:0] fdb_way;
  logic [FdbSetW-1:0] fdb_set;
  logic fdb_busy;
  logic fdb_full;
  logic fdb_not_found;
  logic fdb_double;
  logic fdb_valid;
  fdb_op_e fdb_op;
  logic fdb_start;

  assign fdb_start = wr_en && fdb_hit && offset == RegFdbCmd
      && wdata[2:0] inside {FdbInsert, FdbDelete, FdbRead, FdbReadIndex, FdbClear};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fdb_key_lo       <= '0;
      fdb_da_hi        <= '0;
      fdb_vid          <= '0;
      fdb_mask         <= '0;
      fdb_stream       <= '0;
      fdb_stream_valid <= 1'b0;
      fdb_way          <= '0;
      fdb_set          <= '0;
      fdb_busy         <= 1'b0;
      fdb_full         <= 1'b0;
      fdb_not_found    <= 1'b0;
      fdb_double       <= 1'b0;
      fdb_valid        <= 1'b0;
      fdb_op           <= FdbNop;
      fdb_cmd_valid    <= 1'b0;
      evt_fdb_done     <= 1'b0;
    end else begin
      evt_fdb_done <= 1'b0;
      if (wr_en && fdb_hit) begin
        unique case (offset)
          RegFdbKeyLo: fdb_key_lo <= wdata;
          RegFdbKeyHi: begin
            fdb_da_hi <= wdata[15:0];
            fdb_vid   <= wdata[27:16];
          end
          RegFdbData: begin
            fdb_mask         <= wdata[7:0];
            fdb_stream       <= wdata[13:8];
            fdb_stream_valid <= wdata[15];
          end
          RegFdbIndex: begin
            fdb_way <= wdata[1:0];
            fdb_set <= wdata[8:2];
          end
          default:     ;
        endcase
      end

      if (fdb_start) begin
        fdb_op        <= fdb_op_e'(wdata[2:0]);
        fdb_busy      <= 1'b1;
        fdb_cmd_valid <= 1'b1;
        fdb_full      <= 1'b0;
        fdb_not_found <= 1'b0;
        fdb_double    <= 1'b0;
        fdb_valid     <= 1'b0;
      end
      if (fdb_cmd_valid && fdb_cmd_ready) fdb_cmd_valid <= 1'b0;

      if (fdb_busy && fdb_rsp_done) begin
        fdb_busy     <= 1'b0;
        evt_fdb_done <= 1'b1;
        unique case (fdb_op)
          FdbInsert: begin
            fdb_full <= fdb_rsp.status == FdbFull;
            if (fdb_rsp.status != FdbFull) begin
              fdb_way <= fdb_rsp.way;
              fdb_set <= fdb_rsp.set;
            end
          end
          FdbDelete: fdb_not_found <= fdb_rsp.status == FdbNotFound;
          FdbRead: begin
            fdb_not_found <= fdb_rsp.status == FdbNotFound;
            if (fdb_rsp.status != FdbNotFound) begin
              fdb_mask         <= fdb_rsp.entry.mask;
              fdb_stream       <= fdb_rsp.entry.stream;
              fdb_stream_valid <= fdb_rsp.entry.stream_valid;
              fdb_way          <= fdb_rsp.way;
              fdb_set          <= fdb_rsp.set;
            end
          end
          FdbReadIndex: begin
            fdb_double       <= fdb_rsp.status == FdbDouble;
            fdb_valid        <= fdb_rsp.status != FdbDouble && fdb_rsp.entry.valid;
            fdb_key_lo       <= fdb_rsp.entry.da[31:0];
            fdb_da_hi        <= fdb_rsp.entry.da[47:32];
            fdb_vid          <= fdb_rsp.entry.vid;
            fdb_mask         <= fdb_rsp.entry.mask;
            fdb_stream       <= fdb_rsp.entry.stream;
            fdb_stream_valid <= fdb_rsp.entry.stream_valid;
          end
          default:   ;
        endcase
      end
    end
  end

  always_comb begin
    fdb_cmd.op = fdb_op;
    fdb_cmd.da = {fdb_da_hi, fdb_key_lo};
    fdb_cmd.vid = fdb_vid;
    fdb_cmd.mask = fdb_mask;
    fdb_cmd.stream_valid = fdb_stream_valid;
    fdb_cmd.stream = fdb_stream;
    fdb_cmd.set = fdb_set;
    fdb_cmd.way = fdb_way;
  end

  // ---------------------------------------------------------------------------------------------
  // Stream table

  logic [StreamW-1:0] stream_index;
  stream_cfg_t stream_cfg;
  logic [SeqW-1:0] stream_gen_seq;
  logic [SeqW-1:0] stream_recov_seq;
  logic stream_take_any;
  logic [FrerHistory-1:0] stream_history;
  logic [31:0] stream_counts[5];
  logic stream_busy;
  logic stream_double;
  stream_op_e stream_op;
  logic stream_start;

  assign stream_start = wr_en && stream_hit && offset == RegStreamCmd && wdata[1:0] != StreamNop;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stream_index     <= '0;
      stream_cfg       <= '0;
      stream_gen_seq   <= '0;
      stream_recov_seq <= '0;
      stream_take_any  <= 1'b0;
      stream_history   <= '0;
      for (int count = 0; count < 5; count++) stream_counts[count] <= '0;
      stream_busy      <= 1'b0;
      stream_double    <= 1'b0;
      stream_op        <= StreamNop;
      stream_cmd_valid <= 1'b0;
      evt_stream_done  <= 1'b0;
    end else begin
      evt_stream_done <= 1'b0;
      if (wr_en && stream_hit) begin
        unique case (offset)
          RegStreamIndex:   stream_index <= wdata[5:0];
          RegStreamCfg: begin
            stream_cfg.gen_enable     <= wdata[0];
            stream_cfg.rec_enable     <= wdata[1];
            stream_cfg.match          <= wdata[2];
            stream_cfg.history_length <= wdata[13:8];
            stream_cfg.rtag_mask      <= wdata[23:16];
          end
          RegStreamTimeout: stream_cfg.timeout <= wdata[15:0];
          default:          ;
        endcase
      end

      if (stream_start) begin
        stream_op        <= stream_op_e'(wdata[1:0]);
        stream_busy      <= 1'b1;
        stream_cmd_valid <= 1'b1;
        stream_double    <= 1'b0;
      end
      if (stream_cmd_valid && stream_cmd_ready) stream_cmd_valid <= 1'b0;

      if (stream_busy && stream_rsp_valid) begin
        stream_busy     <= 1'b0;
        evt_stream_done <= 1'b1;
        stream_double   <= stream_rsp.double_error;
        if (stream_op == StreamRead) begin
          stream_cfg       <= stream_rsp.cfg;
          stream_gen_seq   <= stream_rsp.gen_seq;
          stream_recov_seq <= stream_rsp.recov_seq;
          stream_take_any  <= stream_rsp.take_any;
          stream_history   <= stream_rsp.history;
          stream_counts[0] <= stream_rsp.passed;
          stream_counts[1] <= stream_rsp.discarded;
          stream_counts[2] <= stream_rsp.out_of_order;
          stream_counts[3] <= stream_rsp.rogue;
          stream_counts[4] <= stream_rsp.resets;
        end
      end
    end
  end

  always_comb begin
    stream_cmd.op = stream_op;
    stream_cmd.stream = stream_index;
    stream_cmd.cfg = stream_cfg;
  end

  // ---------------------------------------------------------------------------------------------
  // Gate control lists: registers

  logic [TimeNsW-1:0] admin_base[NUM_PORTS];
  logic [31:0] admin_cycle[NUM_PORTS];
  logic [31:0] admin_extension[NUM_PORTS];
  logic [GclIdxW:0] admin_length[NUM_PORTS];
  logic [GclIdxW-1:0] admin_index[NUM_PORTS];
  logic [NumTc-1:0] admin_gates[NUM_PORTS];
  logic [1:0] admin_op[NUM_PORTS];
  logic gate_enable[NUM_PORTS];
  logic [3:0] gcl_errors[NUM_PORTS];

  // State of the addressed port
  gcl_status_t status;
  logic pending;
  logic copy_busy;
  logic change_done;
  logic change_pending;
  logic [GclIdxW-1:0] index_now;
  logic [NumTc-1:0] gates_now;
  logic [1:0] op_now;

  always_comb begin
    status = '0;
    change_done = 1'b0;
    change_pending = 1'b0;
    index_now = '0;
    gates_now = '0;
    op_now = '0;
    for (int index = 0; index < int'(NUM_PORTS); index++) begin
      if (port == PortW'(index)) begin
        status = gcl_status[index];
        change_done = gcl_change_ready[index];
        change_pending = gcl_change_rsp[index].err_pending;
        index_now = admin_index[index];
        gates_now = admin_gates[index];
        op_now = admin_op[index];
      end
    end
  end

  assign pending   = status.pending;
  assign copy_busy = status.copy_busy;

  // Access kinds
  logic admin_entry;
  logic store_access;
  logic admin_param_write;
  logic change_write;
  logic cancel_write;
  logic guarded_write;

  assign admin_entry = gcl_hit && (offset == RegAdminGates || offset == RegAdminInterval);
  assign store_access = admin_entry && (!write || offset == RegAdminInterval);
  assign admin_param_write = gcl_hit && write && offset inside {RegAdminBaseLo, RegAdminBaseHi,
      RegAdminCycle, RegAdminExtension, RegAdminLength};
  assign cancel_write = gcl_hit && write && offset == RegGclCmd && wdata[1];
  assign change_write = gcl_hit && write && offset == RegGclCmd && wdata[0] && !wdata[1];
  assign guarded_write = admin_param_write || admin_entry && write || change_write;

  // ---------------------------------------------------------------------------------------------
  // Gate control lists: one command at a time towards the store or the gate engine

  typedef enum logic [2:0] {
    GclIdle,
    GclCommand,
    GclAnswer,
    GclChange,
    GclDone
  } gcl_state_e;

  gcl_state_e gcl_state;
  gcl_rsp_t gcl_result;
  logic gcl_begin;
  logic gcl_needed;

  // An access that goes to the store or the engine, once it no longer waits for the init
  // sequence or the copy-back, and unless it is refused outright
  assign gcl_needed = access && core_ready && (store_access && !copy_busy
      && !(write && pending) || change_write && !pending);
  assign gcl_begin = gcl_state == GclIdle && gcl_needed;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gcl_state     <= GclIdle;
      gcl_cmd_valid <= 1'b0;
      gcl_cmd       <= '0;
      gcl_result    <= '0;
    end else begin
      unique case (gcl_state)
        GclIdle: begin
          if (gcl_begin && change_write) begin
            gcl_state <= GclChange;
          end else if (gcl_begin) begin
            gcl_state        <= GclCommand;
            gcl_cmd_valid    <= 1'b1;
            gcl_cmd.write    <= write;
            gcl_cmd.port     <= port;
            gcl_cmd.index    <= index_now;
            gcl_cmd.op       <= op_now;
            gcl_cmd.gates    <= gates_now;
            gcl_cmd.interval <= wdata;
          end
        end
        GclCommand: begin
          if (gcl_cmd_ready) begin
            gcl_cmd_valid <= 1'b0;
            gcl_state     <= GclAnswer;
          end
        end
        GclAnswer: begin
          if (gcl_rsp_valid) begin
            gcl_result <= gcl_rsp;
            gcl_state  <= GclDone;
          end
        end
        GclChange: begin
          if (change_done) begin
            gcl_state <= GclDone;
            gcl_result.refused <= change_pending;
          end
        end
        GclDone: begin
          if (wr_en || rd_done) gcl_state <= GclIdle;
        end
        default: gcl_state <= GclIdle;
      endcase
    end
  end

  always_comb begin
    for (int index = 0; index < int'(NUM_PORTS); index++) begin
      gcl_change_valid[index] = (gcl_begin && change_write || gcl_state == GclChange)
          && port == PortW'(index);
      gcl_cancel[index] = wr_en && cancel_write && port == PortW'(index);
    end
  end

  // Hold and refusal of the current access
  logic table_hit;
  logic store_refused;

  assign table_hit = fdb_hit || stream_hit || gcl_hit;
  // The store refuses a list write, or the engine a change it found pending after all
  assign store_refused = gcl_state == GclDone && gcl_result.refused
      && (store_access && write || change_write);

  always_comb begin
    hold = 1'b0;
    if (table_hit && !core_ready) hold = 1'b1;
    if (fdb_hit && write && fdb_busy) hold = 1'b1;
    if (stream_hit && write && stream_busy) hold = 1'b1;
    if (admin_entry && copy_busy && gcl_state == GclIdle) hold = 1'b1;
    if ((gcl_needed || gcl_state != GclIdle) && gcl_state != GclDone) hold = 1'b1;
  end

  assign refuse = guarded_write && pending && gcl_state != GclDone || store_refused;

  // Register updates
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      evt_gcl_refused <= 1'b0;
      for (int index = 0; index < int'(NUM_PORTS); index++) begin
        admin_base[index]      <= '0;
        admin_cycle[index]     <= '0;
        admin_extension[index] <= '0;
        admin_length[index]    <= '0;
        admin_index[index]     <= '0;
        admin_gates[index]     <= '0;
        admin_op[index]        <= '0;
        gate_enable[index]     <= 1'b0;
        gcl_errors[index]      <= '0;
      end
    end else begin
      evt_gcl_refused <= 1'b0;
      for (int index = 0; index < int'(NUM_PORTS); index++) begin
        if (port == PortW'(index) && gcl_hit) begin
          if (wr_en && !refuse) begin
            unique case (offset)
              RegGclCtrl: gate_enable[index] <= wdata[0];
              RegGclStatus: gcl_errors[index] <= gcl_errors[index] & ~wdata[11:8];
              RegAdminBaseLo: admin_base[index][31:0] <= wdata;
              RegAdminBaseHi: admin_base[index][63:32] <= wdata;
              RegAdminCycle: admin_cycle[index] <= wdata;
              RegAdminExtension: admin_extension[index] <= wdata;
              RegAdminLength: admin_length[index] <= wdata[6:0];
              RegAdminIndex: admin_index[index] <= wdata[5:0];
              RegAdminGates: begin
                admin_gates[index] <= wdata[7:0];
                admin_op[index] <= wdata[9:8];
              end
              RegAdminInterval: admin_index[index] <= admin_index[index] + 1'b1;
              default: ;
            endcase
          end
          if (rd_done && offset == RegAdminInterval) begin
            admin_index[index] <= admin_index[index] + 1'b1;
          end
          if (wr_en && refuse) gcl_errors[index][3] <= 1'b1;
        end

        // A refusal of the engine sets its bits even in the cycle of a clear
        if (gcl_state == GclChange && port == PortW'(index) && gcl_change_ready[index]) begin
          gcl_errors[index][2:0] <= gcl_errors[index][2:0] | {gcl_change_rsp[index].err_interval,
              gcl_change_rsp[index].err_cycle, gcl_change_rsp[index].err_length};
          if (gcl_change_rsp[index].err_interval || gcl_change_rsp[index].err_cycle
              || gcl_change_rsp[index].err_length) begin
            evt_gcl_refused <= 1'b1;
          end
        end
      end
    end
  end

  always_comb begin
    for (int index = 0; index < int'(NUM_PORTS); index++) begin
      cfg_gate_enable[index]     = gate_enable[index];
      cfg_admin_base[index]      = admin_base[index];
      cfg_admin_cycle[index]     = admin_cycle[index];
      cfg_admin_extension[index] = admin_extension[index];
      cfg_admin_length[index]    = admin_length[index];
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Read

  logic [31:0] fdb_word;
  logic [31:0] stream_word;
  logic [31:0] gcl_word;

  always_comb begin
    fdb_word = '0;
    unique case (offset)
      RegFdbKeyLo: fdb_word = fdb_key_lo;
      RegFdbKeyHi: fdb_word = {4'b0, fdb_vid, fdb_da_hi};
      RegFdbData: fdb_word = {16'b0, fdb_stream_valid, 1'b0, fdb_stream, fdb_mask};
      RegFdbIndex: fdb_word = {23'b0, fdb_set, fdb_way};
      RegFdbStatus: fdb_word = {27'b0, fdb_valid, fdb_double, fdb_not_found, fdb_full, fdb_busy};
      default: ;
    endcase
  end

  always_comb begin
    stream_word = '0;
    unique case (offset)
      RegStreamIndex: stream_word = {26'b0, stream_index};
      RegStreamCfg: begin
        stream_word = {
          8'b0,
          stream_cfg.rtag_mask,
          2'b0,
          stream_cfg.history_length,
          5'b0,
          stream_cfg.match,
          stream_cfg.rec_enable,
          stream_cfg.gen_enable
        };
      end
      RegStreamTimeout: stream_word = {16'b0, stream_cfg.timeout};
      RegStreamSeq: stream_word = {stream_recov_seq, stream_gen_seq};
      RegStreamState: stream_word = {31'b0, stream_take_any};
      RegStreamHistory: stream_word = stream_history;
      RegStreamPassed: stream_word = stream_counts[0];
      RegStreamDiscarded: stream_word = stream_counts[1];
      RegStreamOutOfOrder: stream_word = stream_counts[2];
      RegStreamRogue: stream_word = stream_counts[3];
      RegStreamResets: stream_word = stream_counts[4];
      RegStreamStatus: stream_word = {30'b0, stream_double, stream_busy};
      default: ;
    endcase
  end

  always_comb begin
    gcl_word = '0;
    for (int index = 0; index < int'(NUM_PORTS); index++) begin
      if (port == PortW'(index)) begin
        unique case (offset)
          RegGclCtrl: gcl_word = {31'b0, gate_enable[index]};
          RegGclStatus: begin
            gcl_word = {
              20'b0,
              gcl_errors[index],
              4'b0,
              status.resync,
              status.oper_valid,
              status.copy_busy,
              status.pending
            };
          end
          RegGclOperState: gcl_word = {10'b0, status.entry, 8'b0, status.gates};
          RegAdminBaseLo: gcl_word = admin_base[index][31:0];
          RegAdminBaseHi: gcl_word = admin_base[index][63:32];
          RegAdminCycle: gcl_word = admin_cycle[index];
          RegAdminExtension: gcl_word = admin_extension[index];
          RegAdminLength: gcl_word = {25'b0, admin_length[index]};
          RegAdminIndex: gcl_word = {26'b0, admin_index[index]};
          RegAdminGates: gcl_word = {22'b0, gcl_result.op, gcl_result.gates};
          RegAdminInterval: gcl_word = gcl_result.interval;
          RegOperStartLo: gcl_word = status.oper_start[31:0];
          RegOperStartHi: gcl_word = status.oper_start[63:32];
          RegOperCycle: gcl_word = status.oper_cycle;
          RegOperExtension: gcl_word = status.oper_extension;
          RegOperLength: gcl_word = {25'b0, status.oper_length};
          RegChangeTimeLo: gcl_word = status.change_time[31:0];
          RegChangeTimeHi: gcl_word = status.change_time[63:32];
          RegHoldState: gcl_word = {31'b0, status.hold};
          default: ;
        endcase
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fdb_data    <= '0;
      stream_data <= '0;
      gcl_data    <= '0;
    end else begin
      fdb_data    <= fdb_hit ? fdb_word : '0;
      stream_data <= stream_hit ? stream_word : '0;
      gcl_data    <= gcl_hit ? gcl_word : '0;
    end
  end

`ifndef SYNTHESIS
  // Commands: valid held and payload stable until taken, one in flight per table
  a_fdb_cmd_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      fdb_cmd_valid && !fdb_cmd_ready |=> fdb_cmd_valid && $stable(
      fdb_cmd
  ))
  else $error("FDB command dropped or changed while waiting");

  a_stream_cmd_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      stream_cmd_valid && !stream_cmd_ready |=> stream_cmd_valid && $stable(
      stream_cmd
  ))
  else $error("stream command dropped or changed while waiting");

  a_gcl_cmd_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      gcl_cmd_valid && !gcl_cmd_ready |=> gcl_cmd_valid && $stable(
      gcl_cmd
  ))
  else $error("GCL command dropped or changed while waiting");

  a_fdb_one_in_flight :
  assert property (@(posedge clk) disable iff (!rst_n) fdb_start |-> !fdb_busy)
  else $error("FDB command issued while the previous one waits");

  a_stream_one_in_flight :
  assert property (@(posedge clk) disable iff (!rst_n) stream_start |-> !stream_busy)
  else $error("stream command issued while the previous one waits");

  a_gcl_one_in_flight :
  assert property (@(posedge clk) disable iff (!rst_n) gcl_begin |-> !gcl_cmd_valid)
  else $error("GCL command issued while the previous one waits");

  a_fdb_no_stray_answer :
  assert property (@(posedge clk) disable iff (!rst_n) fdb_rsp_done |-> fdb_busy && !fdb_cmd_valid)
  else $error("FDB answer without a command");

  a_stream_no_stray_answer :
  assert property (@(posedge clk) disable iff (!rst_n)
      stream_rsp_valid |-> stream_busy && !stream_cmd_valid)
  else $error("stream answer without a command");

  a_gcl_no_stray_answer :
  assert property (@(posedge clk) disable iff (!rst_n) gcl_rsp_valid |-> gcl_state == GclAnswer)
  else $error("GCL answer without a command");

  // The store answers a read a fixed time after its grant, and the read starts at the answer
  a_gcl_read_latency :
  assert property (@(posedge clk) disable iff (!rst_n)
      gcl_cmd_valid && gcl_cmd_ready && !gcl_cmd.write |-> ##GclAccessLatency rd_done)
  else $error("admin list read did not complete a fixed time after its grant");

  a_commands_wait_init :
  assert property (@(posedge clk) disable iff (!rst_n)
      !core_ready |-> !(fdb_start || stream_start || gcl_begin))
  else $error("table command started during the init sequence");
`endif

endmodule
