// PTP clock netlist behind the RTL port list, with upsets of its count flops
module mts_ptp_clock
  import mts_pkg::*;
  import mts_ptp_pkg::*;
#(
    parameter int unsigned NUM_PORTS  = BusNumPorts,
    parameter int unsigned PAIR_DEPTH = 8
) (
    input logic clk,
    input logic rst_n,

    input  logic [IncrementW-1:0] cfg_increment,
    input  logic                  set_valid,
    input  logic [   TimeNsW-1:0] set_ns,
    input  logic [ TimeFracW-1:0] set_frac,
    input  logic                  add_valid,
    input  logic [   TimeNsW-1:0] add_ns,
    input  logic [ TimeFracW-1:0] add_frac,
    output logic [   TimeNsW-1:0] now_ns,
    output logic [ TimeFracW-1:0] now_frac,
    output logic [   TimeNsW-1:0] res_ns,
    output logic [ TimeFracW-1:0] res_frac,
    output logic                  time_step,

    input  logic               rx_event      [NUM_PORTS],
    input  logic               rx_event_lane4[NUM_PORTS],
    input  logic        [31:0] cfg_rx_latency[NUM_PORTS],
    output logic               rx_ts_valid   [NUM_PORTS],
    output ts_capture_t        rx_ts         [NUM_PORTS],

    input  logic                         tx_link_up    [NUM_PORTS],
    input  logic                         tx_event      [NUM_PORTS],
    input  logic         [         31:0] cfg_tx_latency[NUM_PORTS],
    output logic                         tx_ret_valid  [NUM_PORTS],
    output logic         [ResStampW-1:0] tx_ret_stamp  [NUM_PORTS],
    input  logic                         tx_info_valid [NUM_PORTS],
    input  tx_ptp_info_t                 tx_info       [NUM_PORTS],

    input logic                      rxts_valid[NUM_PORTS],
    input ts_entry_t                 rxts      [NUM_PORTS],
    input logic      [ResStampW-1:0] rxts_res  [NUM_PORTS],

    input  logic                      ts_pop,
    input  logic                      ts_sel_tx,
    input  logic      [    PortW-1:0] ts_sel_port,
    output ts_entry_t                 ts_head,
    output logic      [ResStampW-1:0] ts_head_res,
    output logic      [ TsCountW-1:0] ts_count,
    output logic                      ts_overflow_rx[NUM_PORTS],
    output logic                      ts_overflow_tx[NUM_PORTS],
    output logic                      evt_ts_push,

    input  logic       inj_valid,
    input  logic       inj_clock,
    input  logic [1:0] inj_copy,
    input  logic [6:0] inj_bit,
    output logic [1:0] evt_tmr_correct
);

  // Flattened port arrays
  // The netlist holds each unpacked array as one vector with port 0 in the high bits, which is
  // the order of a left-to-right stream.
  logic [NUM_PORTS-1:0]                     rx_event_bits;
  logic [NUM_PORTS-1:0]                     rx_event_lane4_bits;
  logic [NUM_PORTS*32-1:0]                  cfg_rx_latency_bits;
  logic [NUM_PORTS-1:0]                     rx_ts_valid_bits;
  logic [NUM_PORTS*$bits(ts_capture_t)-1:0] rx_ts_bits;
  logic [NUM_PORTS-1:0]                     tx_link_up_bits;
  logic [NUM_PORTS-1:0]                     tx_event_bits;
  logic [NUM_PORTS*32-1:0]                  cfg_tx_latency_bits;
  logic [NUM_PORTS-1:0]                     tx_ret_valid_bits;
  logic [NUM_PORTS*ResStampW-1:0]           tx_ret_stamp_bits;
  logic [NUM_PORTS-1:0]                     tx_info_valid_bits;
  logic [NUM_PORTS*$bits(tx_ptp_info_t)-1:0] tx_info_bits;
  logic [NUM_PORTS-1:0]                     rxts_valid_bits;
  logic [NUM_PORTS*$bits(ts_entry_t)-1:0]   rxts_bits;
  logic [NUM_PORTS*ResStampW-1:0]           rxts_res_bits;
  logic [NUM_PORTS-1:0]                     ts_overflow_rx_bits;
  logic [NUM_PORTS-1:0]                     ts_overflow_tx_bits;

  assign rx_event_bits = {>>{rx_event}};
  assign rx_event_lane4_bits = {>>{rx_event_lane4}};
  assign cfg_rx_latency_bits = {>>{cfg_rx_latency}};
  assign {>>{rx_ts_valid}} = rx_ts_valid_bits;
  assign {>>{rx_ts}} = rx_ts_bits;
  assign tx_link_up_bits = {>>{tx_link_up}};
  assign tx_event_bits = {>>{tx_event}};
  assign cfg_tx_latency_bits = {>>{cfg_tx_latency}};
  assign {>>{tx_ret_valid}} = tx_ret_valid_bits;
  assign {>>{tx_ret_stamp}} = tx_ret_stamp_bits;
  assign tx_info_valid_bits = {>>{tx_info_valid}};
  assign tx_info_bits = {>>{tx_info}};
  assign rxts_valid_bits = {>>{rxts_valid}};
  assign rxts_bits = {>>{rxts}};
  assign rxts_res_bits = {>>{rxts_res}};
  assign {>>{ts_overflow_rx}} = ts_overflow_rx_bits;
  assign {>>{ts_overflow_tx}} = ts_overflow_tx_bits;

  mts_ptp_clock_netlist u_netlist (
      .clk            (clk),
      .rst_n          (rst_n),
      .cfg_increment  (cfg_increment),
      .set_valid      (set_valid),
      .set_ns         (set_ns),
      .set_frac       (set_frac),
      .add_valid      (add_valid),
      .add_ns         (add_ns),
      .add_frac       (add_frac),
      .now_ns         (now_ns),
      .now_frac       (now_frac),
      .res_ns         (res_ns),
      .res_frac       (res_frac),
      .time_step      (time_step),
      .rx_event       (rx_event_bits),
      .rx_event_lane4 (rx_event_lane4_bits),
      .cfg_rx_latency (cfg_rx_latency_bits),
      .rx_ts_valid    (rx_ts_valid_bits),
      .rx_ts          (rx_ts_bits),
      .tx_link_up     (tx_link_up_bits),
      .tx_event       (tx_event_bits),
      .cfg_tx_latency (cfg_tx_latency_bits),
      .tx_ret_valid   (tx_ret_valid_bits),
      .tx_ret_stamp   (tx_ret_stamp_bits),
      .tx_info_valid  (tx_info_valid_bits),
      .tx_info        (tx_info_bits),
      .rxts_valid     (rxts_valid_bits),
      .rxts           (rxts_bits),
      .rxts_res       (rxts_res_bits),
      .ts_pop         (ts_pop),
      .ts_sel_tx      (ts_sel_tx),
      .ts_sel_port    (ts_sel_port),
      .ts_head        (ts_head),
      .ts_head_res    (ts_head_res),
      .ts_count       (ts_count),
      .ts_overflow_rx (ts_overflow_rx_bits),
      .ts_overflow_tx (ts_overflow_tx_bits),
      .evt_ts_push    (evt_ts_push),
      .inj_valid      (inj_valid),
      .inj_clock      (inj_clock),
      .inj_copy       (inj_copy),
      .inj_bit        (inj_bit),
      .evt_tmr_correct(evt_tmr_correct)
  );

  // Count upsets
  // The include is written from the routed netlist by scripts/upset_flops.py, with copies
  // numbered clock * 3 + copy. Its flip_state forces the output net of every flop of one count
  // bit to the inverse of its value, and release_state lets the flops drive again.
  int unsigned upsets_applied;

  `include "mts_ptp_clock_upsets.svh"

  // Called on a falling edge, so exactly one rising edge samples the flipped bit
  task automatic upset(input int copy, input int bit_index);
    if (state_flops(copy, bit_index) == 0) begin
      $error("no flop of copy %0d bit %0d in the netlist", copy, bit_index);
      return;
    end
    flip_state(copy, bit_index);
    $display("gate upset: copy %0d bit %0d", copy, bit_index);
    @(negedge clk);
    release_state(copy, bit_index);
    upsets_applied++;
  endtask

  initial upsets_applied = 0;

  final $display("gate check: %m %0d state upsets applied", upsets_applied);

endmodule
