// Gate control netlist behind the RTL port list, with upsets of its engine state flops
module mts_gate_ctrl
  import mts_pkg::*;
  import mts_gcl_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic cfg_gate_enable,

    input logic [TimeNsW-1:0] now_ns,
    input logic               time_step,

    input  logic                            change_valid,
    output logic                            change_ready,
    output gcl_change_rsp_t                 change_rsp,
    input  logic                            cancel,
    input  logic            [  TimeNsW-1:0] cfg_base,
    input  logic            [IntervalW-1:0] cfg_cycle,
    input  logic            [IntervalW-1:0] cfg_extension,
    input  logic            [  GclLenW-1:0] cfg_length,

    output logic                 status_pending,
    output logic                 status_copy_busy,
    output logic                 status_oper_valid,
    output logic                 status_resync,
    output logic [  GclIdxW-1:0] status_entry,
    output logic [  TimeNsW-1:0] oper_start,
    output logic [IntervalW-1:0] oper_cycle,
    output logic [IntervalW-1:0] oper_extension,
    output logic [  GclLenW-1:0] oper_length,
    output logic [  TimeNsW-1:0] change_time,

    output logic [  NumTc-1:0] gate_state,
    output logic [TimeNsW-1:0] close_ns  [NumTc],
    output logic               gate_hold,
    output logic [TimeNsW-1:0] hold_ns,

    output logic                        oper_bank,
    output logic                        pending,
    output logic                        fetch_req,
    output logic                        fetch_bank,
    output logic        [  GclIdxW-1:0] fetch_index,
    input  logic                        fetch_grant,
    input  logic                        fetch_valid,
    input  gate_entry_t                 fetch_entry,
    output logic                        pc_valid,
    input  logic                        pc_ready,
    output logic        [  GclLenW-1:0] pc_length,
    output logic        [IntervalW-1:0] pc_cycle,
    input  logic                        pc_done,
    input  logic                        pc_err_interval,
    input  gate_entry_t                 pc_entry0,
    output logic                        cb_valid,
    input  logic                        cb_ready,
    input  logic                        cb_done,

    output logic                 div_req,
    output logic                 div_use_now,
    output logic [  TimeNsW-1:0] div_a,
    output logic [  TimeNsW-1:0] div_b,
    output logic [IntervalW-1:0] div_d,
    input  logic                 div_grant,
    input  logic                 div_done,
    input  logic [IntervalW-1:0] div_remainder,
    input  logic                 div_negative,
    input  logic [  TimeNsW-1:0] div_sampled,

    input logic       inj_valid,
    input logic [1:0] inj_copy,
    input logic [2:0] inj_bit,

    output logic evt_tmr_mismatch,
    output logic evt_swapped
);

  // Flattened close times
  // The netlist holds the unpacked array as one vector with class 0 in the high bits, which is
  // the order of a left-to-right stream.
  logic [NumTc*TimeNsW-1:0] close_ns_bits;

  assign{>>{close_ns}} = close_ns_bits;

  mts_gate_ctrl_netlist u_netlist (
      .clk              (clk),
      .rst_n            (rst_n),
      .cfg_gate_enable  (cfg_gate_enable),
      .now_ns           (now_ns),
      .time_step        (time_step),
      .change_valid     (change_valid),
      .change_ready     (change_ready),
      .change_rsp       (change_rsp),
      .cancel           (cancel),
      .cfg_base         (cfg_base),
      .cfg_cycle        (cfg_cycle),
      .cfg_extension    (cfg_extension),
      .cfg_length       (cfg_length),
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
      .gate_state       (gate_state),
      .close_ns         (close_ns_bits),
      .gate_hold        (gate_hold),
      .hold_ns          (hold_ns),
      .oper_bank        (oper_bank),
      .pending          (pending),
      .fetch_req        (fetch_req),
      .fetch_bank       (fetch_bank),
      .fetch_index      (fetch_index),
      .fetch_grant      (fetch_grant),
      .fetch_valid      (fetch_valid),
      .fetch_entry      (fetch_entry),
      .pc_valid         (pc_valid),
      .pc_ready         (pc_ready),
      .pc_length        (pc_length),
      .pc_cycle         (pc_cycle),
      .pc_done          (pc_done),
      .pc_err_interval  (pc_err_interval),
      .pc_entry0        (pc_entry0),
      .cb_valid         (cb_valid),
      .cb_ready         (cb_ready),
      .cb_done          (cb_done),
      .div_req          (div_req),
      .div_use_now      (div_use_now),
      .div_a            (div_a),
      .div_b            (div_b),
      .div_d            (div_d),
      .div_grant        (div_grant),
      .div_done         (div_done),
      .div_remainder    (div_remainder),
      .div_negative     (div_negative),
      .div_sampled      (div_sampled),
      .inj_valid        (inj_valid),
      .inj_copy         (inj_copy),
      .inj_bit          (inj_bit),
      .evt_tmr_mismatch (evt_tmr_mismatch),
      .evt_swapped      (evt_swapped)
  );

  // Engine state upsets
  // The include is written from the routed netlist by scripts/upset_flops.py. Its flip_state
  // forces the output net of every flop of one state bit, clones included, to the inverse of
  // its value, and release_state lets the flops drive again. It lists only part of the bits
  // (UpsetSites of them, site_copy and site_bit give each one), so a bit that is not listed
  // moves on to the next one that is.
  int unsigned upsets_applied;

  `include "mts_gate_ctrl_upsets.svh"

  // Called on a falling edge, so exactly one rising edge samples the flipped bit
  task automatic upset(input int copy, input int bit_index);
    int site = bit_index % UpsetBitSpan;
    for (int step = 0; step < UpsetBitSpan && state_flops(copy, site) == 0; step++) begin
      site = (site + 1) % UpsetBitSpan;
    end
    if (state_flops(copy, site) == 0) begin
      $error("no state flop in copy %0d", copy);
      return;
    end
    flip_state(copy, site);
    $display("gate upset: copy %0d bit %0d", copy, site);
    @(negedge clk);
    release_state(copy, site);
    upsets_applied++;
  endtask

  // Control outputs out of reset
  // Every control output must be known from the first edge after the reset is released, although
  // every register starts unknown.
  logic released;
  int unsigned checked_cycles;
  wire control_unknown = $isunknown(
      {
        change_ready,
        change_rsp,
        status_pending,
        status_copy_busy,
        status_oper_valid,
        status_resync,
        status_entry,
        gate_state,
        gate_hold,
        oper_bank,
        pending,
        fetch_req,
        fetch_bank,
        pc_valid,
        cb_valid,
        div_req,
        div_use_now,
        evt_tmr_mismatch,
        evt_swapped
      }
  );

  initial begin
    released = 1'b0;
    checked_cycles = 0;
    upsets_applied = 0;
  end

  always @(posedge clk) begin
    if (rst_n === 1'b1) begin
      released <= 1'b1;
      if (released) begin
        checked_cycles <= checked_cycles + 1;
        if (control_unknown) $error("control output unknown after reset");
      end
    end else begin
      released <= 1'b0;
    end
  end

  final begin
    $display(
        "gate check: %m control outputs known for %0d cycles after reset, %0d state upsets applied",
        checked_cycles, upsets_applied);
  end

endmodule
