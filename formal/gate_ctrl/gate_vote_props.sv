// Gate control voting harness: one engine copy's state is cut to a free value every cycle by the
// proof script, and the gate control must still behave as an undisturbed one
module gate_vote_props
  import mts_pkg::*;
  import mts_gcl_pkg::*;
#(
    parameter int unsigned CUT_COPY = 1
) (
    input logic clk,
    input logic rst_n,

    input logic                 cfg_gate_enable,
    input logic [  TimeNsW-1:0] now_ns,
    input logic                 time_step,
    input logic                 change_valid,
    input logic                 cancel,
    input logic [  TimeNsW-1:0] cfg_base,
    input logic [IntervalW-1:0] cfg_cycle,
    input logic [IntervalW-1:0] cfg_extension,
    input logic [  GclLenW-1:0] cfg_length,

    input logic                        fetch_grant,
    input logic                        fetch_valid,
    input gate_entry_t                 fetch_entry,
    input logic                        pc_ready,
    input logic                        pc_done,
    input logic                        pc_err_interval,
    input gate_entry_t                 pc_entry0,
    input logic                        cb_ready,
    input logic                        cb_done,
    input logic                        div_grant,
    input logic                        div_done,
    input logic        [IntervalW-1:0] div_remainder,
    input logic                        div_negative,
    input logic        [  TimeNsW-1:0] div_sampled
);

  localparam int unsigned KeptA = CUT_COPY == 0 ? 1 : 0;
  localparam int unsigned KeptB = CUT_COPY == 2 ? 1 : 2;

  // Every output of one gate control, packed for comparison
  typedef struct packed {
    logic                          change_ready;
    gcl_change_rsp_t               change_rsp;
    logic                          status_pending;
    logic                          status_copy_busy;
    logic                          status_oper_valid;
    logic                          status_resync;
    logic [GclIdxW-1:0]            status_entry;
    logic [TimeNsW-1:0]            oper_start;
    logic [IntervalW-1:0]          oper_cycle;
    logic [IntervalW-1:0]          oper_extension;
    logic [GclLenW-1:0]            oper_length;
    logic [TimeNsW-1:0]            change_time;
    logic [NumTc-1:0]              gate_state;
    logic [NumTc-1:0][TimeNsW-1:0] close_ns;
    logic                          gate_hold;
    logic [TimeNsW-1:0]            hold_ns;
    logic                          oper_bank;
    logic                          pending;
    logic                          fetch_req;
    logic                          fetch_bank;
    logic [GclIdxW-1:0]            fetch_index;
    logic                          pc_valid;
    logic [GclLenW-1:0]            pc_length;
    logic [IntervalW-1:0]          pc_cycle;
    logic                          cb_valid;
    logic                          div_req;
    logic                          div_use_now;
    logic [TimeNsW-1:0]            div_a;
    logic [TimeNsW-1:0]            div_b;
    logic [IntervalW-1:0]          div_d;
    logic                          evt_swapped;
  } outputs_t;

  outputs_t disturbed;
  outputs_t intact;
  logic [TimeNsW-1:0] disturbed_close[NumTc];
  logic [TimeNsW-1:0] intact_close[NumTc];

  for (genvar c = 0; c < NumTc; c++) begin : gen_close
    assign disturbed.close_ns[c] = disturbed_close[c];
    assign intact.close_ns[c] = intact_close[c];
  end

  // The same gate control twice on the same inputs, without upset injection. The proof script
  // frees the state of copy CUT_COPY in u_disturbed, and starts every register that has no reset
  // at zero in both units, as one chip would start with or without the upset.
  /* verilator lint_off PINCONNECTEMPTY */
  mts_gate_ctrl u_disturbed (
      .clk              (clk),
      .rst_n            (rst_n),
      .cfg_gate_enable  (cfg_gate_enable),
      .now_ns           (now_ns),
      .time_step        (time_step),
      .change_valid     (change_valid),
      .change_ready     (disturbed.change_ready),
      .change_rsp       (disturbed.change_rsp),
      .cancel           (cancel),
      .cfg_base         (cfg_base),
      .cfg_cycle        (cfg_cycle),
      .cfg_extension    (cfg_extension),
      .cfg_length       (cfg_length),
      .status_pending   (disturbed.status_pending),
      .status_copy_busy (disturbed.status_copy_busy),
      .status_oper_valid(disturbed.status_oper_valid),
      .status_resync    (disturbed.status_resync),
      .status_entry     (disturbed.status_entry),
      .oper_start       (disturbed.oper_start),
      .oper_cycle       (disturbed.oper_cycle),
      .oper_extension   (disturbed.oper_extension),
      .oper_length      (disturbed.oper_length),
      .change_time      (disturbed.change_time),
      .gate_state       (disturbed.gate_state),
      .close_ns         (disturbed_close),
      .gate_hold        (disturbed.gate_hold),
      .hold_ns          (disturbed.hold_ns),
      .oper_bank        (disturbed.oper_bank),
      .pending          (disturbed.pending),
      .fetch_req        (disturbed.fetch_req),
      .fetch_bank       (disturbed.fetch_bank),
      .fetch_index      (disturbed.fetch_index),
      .fetch_grant      (fetch_grant),
      .fetch_valid      (fetch_valid),
      .fetch_entry      (fetch_entry),
      .pc_valid         (disturbed.pc_valid),
      .pc_ready         (pc_ready),
      .pc_length        (disturbed.pc_length),
      .pc_cycle         (disturbed.pc_cycle),
      .pc_done          (pc_done),
      .pc_err_interval  (pc_err_interval),
      .pc_entry0        (pc_entry0),
      .cb_valid         (disturbed.cb_valid),
      .cb_ready         (cb_ready),
      .cb_done          (cb_done),
      .div_req          (disturbed.div_req),
      .div_use_now      (disturbed.div_use_now),
      .div_a            (disturbed.div_a),
      .div_b            (disturbed.div_b),
      .div_d            (disturbed.div_d),
      .div_grant        (div_grant),
      .div_done         (div_done),
      .div_remainder    (div_remainder),
      .div_negative     (div_negative),
      .div_sampled      (div_sampled),
      .inj_valid        (1'b0),
      .inj_copy         ('0),
      .inj_bit          ('0),
      .evt_tmr_mismatch (),
      .evt_swapped      (disturbed.evt_swapped)
  );

  mts_gate_ctrl u_intact (
      .clk              (clk),
      .rst_n            (rst_n),
      .cfg_gate_enable  (cfg_gate_enable),
      .now_ns           (now_ns),
      .time_step        (time_step),
      .change_valid     (change_valid),
      .change_ready     (intact.change_ready),
      .change_rsp       (intact.change_rsp),
      .cancel           (cancel),
      .cfg_base         (cfg_base),
      .cfg_cycle        (cfg_cycle),
      .cfg_extension    (cfg_extension),
      .cfg_length       (cfg_length),
      .status_pending   (intact.status_pending),
      .status_copy_busy (intact.status_copy_busy),
      .status_oper_valid(intact.status_oper_valid),
      .status_resync    (intact.status_resync),
      .status_entry     (intact.status_entry),
      .oper_start       (intact.oper_start),
      .oper_cycle       (intact.oper_cycle),
      .oper_extension   (intact.oper_extension),
      .oper_length      (intact.oper_length),
      .change_time      (intact.change_time),
      .gate_state       (intact.gate_state),
      .close_ns         (intact_close),
      .gate_hold        (intact.gate_hold),
      .hold_ns          (intact.hold_ns),
      .oper_bank        (intact.oper_bank),
      .pending          (intact.pending),
      .fetch_req        (intact.fetch_req),
      .fetch_bank       (intact.fetch_bank),
      .fetch_index      (intact.fetch_index),
      .fetch_grant      (fetch_grant),
      .fetch_valid      (fetch_valid),
      .fetch_entry      (fetch_entry),
      .pc_valid         (intact.pc_valid),
      .pc_ready         (pc_ready),
      .pc_length        (intact.pc_length),
      .pc_cycle         (intact.pc_cycle),
      .pc_done          (pc_done),
      .pc_err_interval  (pc_err_interval),
      .pc_entry0        (pc_entry0),
      .cb_valid         (intact.cb_valid),
      .cb_ready         (cb_ready),
      .cb_done          (cb_done),
      .div_req          (intact.div_req),
      .div_use_now      (intact.div_use_now),
      .div_a            (intact.div_a),
      .div_b            (intact.div_b),
      .div_d            (intact.div_d),
      .div_grant        (div_grant),
      .div_done         (div_done),
      .div_remainder    (div_remainder),
      .div_negative     (div_negative),
      .div_sampled      (div_sampled),
      .inj_valid        (1'b0),
      .inj_copy         ('0),
      .inj_bit          ('0),
      .evt_tmr_mismatch (),
      .evt_swapped      (intact.evt_swapped)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // Reset in the first cycle only
  logic reset_seen = 1'b0;

  always_ff @(posedge clk) reset_seen <= 1'b1;

  always_comb assume (reset_seen ? rst_n : !rst_n);

  // The two copies left in the disturbed unit match the intact unit's copies, which all agree,
  // the other registers of the two gate controls and of those engines match, and so does every
  // output. The register checks make the output check inductive at a small depth.
  logic copies_ok;
  logic control_ok;
  logic outputs_ok;

  assign copies_ok = u_disturbed.copies[KeptA] == u_intact.copies[0] &&
      u_disturbed.copies[KeptB] == u_intact.copies[0] &&
      u_intact.copies[1] == u_intact.copies[0] && u_intact.copies[2] == u_intact.copies[0];
  assign control_ok = u_disturbed.pending_age == u_intact.pending_age &&
      u_disturbed.enable_early == u_intact.enable_early &&
      u_disturbed.enable == u_intact.enable &&
      u_disturbed.enable_close == u_intact.enable_close &&
      u_disturbed.cut_enable == u_intact.cut_enable &&
      u_disturbed.cut_ready == u_intact.cut_ready &&
      u_disturbed.close_early == u_intact.close_early &&
      u_disturbed.cut_order == u_intact.cut_order &&
      u_disturbed.early_order == u_intact.early_order &&
      u_disturbed.early_lane == u_intact.early_lane &&
      u_disturbed.early_low == u_intact.early_low &&
      u_disturbed.early_low_borrow == u_intact.early_low_borrow &&
      u_disturbed.early_middle == u_intact.early_middle &&
      u_disturbed.early_middle_borrow == u_intact.early_middle_borrow &&
      u_disturbed.early_middle_less == u_intact.early_middle_less &&
      u_disturbed.early_middle_less_borrow == u_intact.early_middle_less_borrow &&
      u_disturbed.early_change_high == u_intact.early_change_high &&
      u_disturbed.early_change_high_less == u_intact.early_change_high_less &&
      u_disturbed.early_next == u_intact.early_next &&
      u_disturbed.early_cut == u_intact.early_cut &&
      u_disturbed.cut_time_q == u_intact.cut_time_q &&
      u_disturbed.new_first_short == u_intact.new_first_short &&
      u_disturbed.new_first_end == u_intact.new_first_end &&
      u_disturbed.open_base == u_intact.open_base &&
      u_disturbed.low_base == u_intact.low_base &&
      u_disturbed.word_base == u_intact.word_base &&
      u_disturbed.new_open == u_intact.new_open &&
      u_disturbed.open_low == u_intact.open_low &&
      u_disturbed.open_low_carry == u_intact.open_low_carry &&
      u_disturbed.open_upper == u_intact.open_upper &&
      u_disturbed.open_word == u_intact.open_word &&
      u_disturbed.open_high_add == u_intact.open_high_add &&
      u_disturbed.change_close == u_intact.change_close;
  assign outputs_ok = disturbed == intact;

  // Engine registers outside the state: fetch return, boundary compares and the adders
  `define GATE_ADDER_SAME(a, b) ( \
      a.low_q == b.low_q && a.low_carry_q == b.low_carry_q && \
      a.middle_base_q == b.middle_base_q && a.middle_offset_q == b.middle_offset_q && \
      a.high_base_q == b.high_base_q && a.word_q == b.word_q && \
      a.word_carry_q == b.word_carry_q && a.high_q == b.high_q && a.sum == b.sum && \
      a.sum_high_next == b.sum_high_next)

  `define GATE_ENGINE_SAME(a, b) ( \
      a.fetch_returned == b.fetch_returned && a.fetch_word == b.fetch_word && \
      a.entry_order == b.entry_order && a.change_order == b.change_order && \
      a.full_order == b.full_order && a.extend_parts == b.extend_parts && \
      a.change_within_parts == b.change_within_parts && \
      a.next_extend_parts == b.next_extend_parts && a.next_within_parts == b.next_within_parts && \
      a.next_cut == b.next_cut && a.first_cut == b.first_cut && \
      a.new_first_cut == b.new_first_cut && a.next_final == b.next_final && \
      a.first_final == b.first_final && a.new_first_final == b.new_first_final && \
      a.cancel_late == b.cancel_late && \
      `GATE_ADDER_SAME(a.u_next_entry, b.u_next_entry) && \
      `GATE_ADDER_SAME(a.u_first_entry, b.u_first_entry) && \
      `GATE_ADDER_SAME(a.u_following_cycle, b.u_following_cycle) && \
      `GATE_ADDER_SAME(a.u_change_entry, b.u_change_entry) && \
      `GATE_ADDER_SAME(a.u_change_cycle, b.u_change_cycle) && \
      `GATE_ADDER_SAME(a.u_extension, b.u_extension) && \
      `GATE_ADDER_SAME(a.u_next_extension, b.u_next_extension))

  logic engines_ok;

  assign engines_ok =
      `GATE_ENGINE_SAME(u_disturbed.gen_copy[KeptA].u_engine, u_intact.gen_copy[0].u_engine)
      &&
      `GATE_ENGINE_SAME(u_disturbed.gen_copy[KeptB].u_engine, u_intact.gen_copy[0].u_engine)
      &&
      `GATE_ENGINE_SAME(u_intact.gen_copy[1].u_engine, u_intact.gen_copy[0].u_engine)
      &&
      `GATE_ENGINE_SAME(u_intact.gen_copy[2].u_engine, u_intact.gen_copy[0].u_engine);

  assert property (@(posedge clk) copies_ok);
  assert property (@(posedge clk) control_ok);
  assert property (@(posedge clk) engines_ok);
  assert property (@(posedge clk) outputs_ok);

endmodule
