// Scheduled traffic: the GCL store, the shared divider and one gate engine per port
module mts_gate_sched
  import mts_pkg::*;
  import mts_gcl_pkg::*;
  import mts_csr_pkg::*;
#(
    parameter int unsigned NUM_PORTS = BusNumPorts
) (
    input logic clk,
    input logic rst_n,

    input  logic [TimeNsW-1:0] now_ns,
    input  logic               time_step,
    input  logic               cfg_scrub_enable,
    output logic               init_done,

    // Register block
    input  logic                            gcl_cmd_valid,
    output logic                            gcl_cmd_ready,
    input  gcl_cmd_t                        gcl_cmd,
    output logic                            gcl_rsp_valid,
    output gcl_rsp_t                        gcl_rsp,
    input  logic                            cfg_gate_enable    [NUM_PORTS],
    input  logic            [  TimeNsW-1:0] cfg_admin_base     [NUM_PORTS],
    input  logic            [IntervalW-1:0] cfg_admin_cycle    [NUM_PORTS],
    input  logic            [IntervalW-1:0] cfg_admin_extension[NUM_PORTS],
    input  logic            [  GclLenW-1:0] cfg_admin_length   [NUM_PORTS],
    input  logic                            gcl_change_valid   [NUM_PORTS],
    output logic                            gcl_change_ready   [NUM_PORTS],
    output gcl_change_rsp_t                 gcl_change_rsp     [NUM_PORTS],
    input  logic                            gcl_cancel         [NUM_PORTS],
    output gcl_status_t                     gcl_status         [NUM_PORTS],
    output logic                            evt_gcl_swap       [NUM_PORTS],

    // Upsets
    input  logic       tmr_inj_gate_valid[NUM_PORTS],
    input  logic       tmr_inj_gcl_req,
    output logic       tmr_inj_gcl_done,
    input  logic [1:0] tmr_inj_copy,
    input  logic [6:0] tmr_inj_bit,
    output logic       evt_tmr_gcl,
    output logic       evt_tmr_gate      [NUM_PORTS],

    // Gates and MAC hold towards the egress, the port side and the pins
    output logic               gate_open [NUM_PORTS][NumTc],
    output logic [TimeNsW-1:0] close_ns  [NUM_PORTS][NumTc],
    output logic [  NumTc-1:0] gate_state[NUM_PORTS],
    output logic               gate_hold [NUM_PORTS],
    output logic [TimeNsW-1:0] hold_ns   [NUM_PORTS]
);

  // Store ports
  logic oper_bank[NUM_PORTS];
  logic pending[NUM_PORTS];
  logic fetch_req[NUM_PORTS];
  logic fetch_bank[NUM_PORTS];
  logic [GclIdxW-1:0] fetch_index[NUM_PORTS];
  logic fetch_grant[NUM_PORTS];
  logic fetch_valid[NUM_PORTS];
  gate_entry_t fetch_entry;
  logic pc_valid[NUM_PORTS];
  logic pc_ready[NUM_PORTS];
  logic [GclLenW-1:0] pc_length[NUM_PORTS];
  logic [IntervalW-1:0] pc_cycle[NUM_PORTS];
  logic pc_done[NUM_PORTS];
  logic pc_err_interval;
  gate_entry_t pc_entry0;
  // The copy-back request and the config change answer leave each engine in one voted vector,
  // and the busy flag reaches the change request through the register block, which Verilator
  // takes for a loop. No path runs from the answer to the copy-back request.
  /* verilator lint_off UNOPTFLAT */
  logic cb_valid[NUM_PORTS];
  /* verilator lint_on UNOPTFLAT */
  logic cb_ready[NUM_PORTS];
  logic cb_done[NUM_PORTS];
  logic copy_busy[NUM_PORTS];

  // Divider ports
  logic div_req[NUM_PORTS];
  logic div_use_now[NUM_PORTS];
  logic [TimeNsW-1:0] div_a[NUM_PORTS];
  logic [TimeNsW-1:0] div_b[NUM_PORTS];
  logic [IntervalW-1:0] div_d[NUM_PORTS];
  logic div_grant[NUM_PORTS];
  logic div_done[NUM_PORTS];
  logic [IntervalW-1:0] div_remainder;
  logic div_negative;
  logic [TimeNsW-1:0] div_sampled;

  mts_gcl_store #(
      .NUM_PORTS(NUM_PORTS)
  ) u_store (
      .clk             (clk),
      .rst_n           (rst_n),
      .cfg_scrub_enable(cfg_scrub_enable),
      .init_done       (init_done),
      .oper_bank       (oper_bank),
      .pending         (pending),
      .fetch_req       (fetch_req),
      .fetch_bank      (fetch_bank),
      .fetch_index     (fetch_index),
      .fetch_grant     (fetch_grant),
      .fetch_valid     (fetch_valid),
      .fetch_entry     (fetch_entry),
      .pc_valid        (pc_valid),
      .pc_ready        (pc_ready),
      .pc_length       (pc_length),
      .pc_cycle        (pc_cycle),
      .pc_done         (pc_done),
      .pc_err_interval (pc_err_interval),
      .pc_entry0       (pc_entry0),
      .cb_valid        (cb_valid),
      .cb_ready        (cb_ready),
      .cb_done         (cb_done),
      .copy_busy       (copy_busy),
      .cmd_valid       (gcl_cmd_valid),
      .cmd_ready       (gcl_cmd_ready),
      .cmd             (gcl_cmd),
      .rsp_valid       (gcl_rsp_valid),
      .rsp             (gcl_rsp),
      .inj_valid       (tmr_inj_gcl_req),
      .inj_copy        (tmr_inj_copy),
      .inj_bit         (tmr_inj_bit),
      .inj_done        (tmr_inj_gcl_done),
      .evt_tmr_correct (evt_tmr_gcl)
  );

  mts_gate_divider #(
      .NUM_PORTS(NUM_PORTS)
  ) u_divider (
      .clk      (clk),
      .rst_n    (rst_n),
      .now_ns   (now_ns),
      .req      (div_req),
      .use_now  (div_use_now),
      .a        (div_a),
      .b        (div_b),
      .d        (div_d),
      .grant    (div_grant),
      .done     (div_done),
      .remainder(div_remainder),
      .negative (div_negative),
      .sampled_a(div_sampled)
  );

  for (genvar p = 0; p < NUM_PORTS; p++) begin : gen_port
    logic                 status_pending;
    logic                 status_copy_busy;
    logic                 status_oper_valid;
    logic                 status_resync;
    logic [  GclIdxW-1:0] status_entry;
    logic [  TimeNsW-1:0] oper_start;
    logic [IntervalW-1:0] oper_cycle;
    logic [IntervalW-1:0] oper_extension;
    logic [  GclLenW-1:0] oper_length;
    logic [  TimeNsW-1:0] change_time;

    mts_gate_ctrl u_gate (
        .clk              (clk),
        .rst_n            (rst_n),
        .cfg_gate_enable  (cfg_gate_enable[p]),
        .now_ns           (now_ns),
        .time_step        (time_step),
        .change_valid     (gcl_change_valid[p]),
        .change_ready     (gcl_change_ready[p]),
        .change_rsp       (gcl_change_rsp[p]),
        .cancel           (gcl_cancel[p]),
        .cfg_base         (cfg_admin_base[p]),
        .cfg_cycle        (cfg_admin_cycle[p]),
        .cfg_extension    (cfg_admin_extension[p]),
        .cfg_length       (cfg_admin_length[p]),
        .status_pending   (status_pending),
        .status_copy_busy (status_copy_busy),
        .status_oper_valid(status_oper_valid),
        .status_resync    (status_resync),
        .status_entry     (status_entry),
        .oper_start       (oper_start),
        .oper_cycle       (oper_cycle),
        .oper_extension   (oper_extension),
        .oper_length      (oper_length),
        .change_time      (change_time),
        .gate_state       (gate_state[p]),
        .close_ns         (close_ns[p]),
        .gate_hold        (gate_hold[p]),
        .hold_ns          (hold_ns[p]),
        .oper_bank        (oper_bank[p]),
        .pending          (pending[p]),
        .fetch_req        (fetch_req[p]),
        .fetch_bank       (fetch_bank[p]),
        .fetch_index      (fetch_index[p]),
        .fetch_grant      (fetch_grant[p]),
        .fetch_valid      (fetch_valid[p]),
        .fetch_entry      (fetch_entry),
        .pc_valid         (pc_valid[p]),
        .pc_ready         (pc_ready[p]),
        .pc_length        (pc_length[p]),
        .pc_cycle         (pc_cycle[p]),
        .pc_done          (pc_done[p]),
        .pc_err_interval  (pc_err_interval),
        .pc_entry0        (pc_entry0),
        .cb_valid         (cb_valid[p]),
        .cb_ready         (cb_ready[p]),
        .cb_done          (cb_done[p]),
        .div_req          (div_req[p]),
        .div_use_now      (div_use_now[p]),
        .div_a            (div_a[p]),
        .div_b            (div_b[p]),
        .div_d            (div_d[p]),
        .div_grant        (div_grant[p]),
        .div_done         (div_done[p]),
        .div_remainder    (div_remainder),
        .div_negative     (div_negative),
        .div_sampled      (div_sampled),
        .inj_valid        (tmr_inj_gate_valid[p]),
        .inj_copy         (tmr_inj_copy),
        .inj_bit          (tmr_inj_bit[2:0]),
        .evt_tmr_mismatch (evt_tmr_gate[p]),
        .evt_swapped      (evt_gcl_swap[p])
    );

    // The copy-back flag of the store covers the admin bank after a swap as well
    assign gcl_status[p] = '{
            pending: status_pending,
            copy_busy: status_copy_busy || copy_busy[p],
            oper_valid: status_oper_valid,
            resync: status_resync,
            gates: gate_state[p],
            entry: status_entry,
            oper_start: oper_start,
            oper_cycle: oper_cycle,
            oper_extension: oper_extension,
            oper_length: oper_length,
            change_time: change_time,
            hold: gate_hold[p]
        };

    for (genvar tc = 0; tc < NumTc; tc++) begin : gen_class
      assign gate_open[p][tc] = gate_state[p][tc];
    end
  end

endmodule
