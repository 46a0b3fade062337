// Error injection registers of the register block. INJ_ECC arms a flip of one or two check bits on
// the next write of one RAM, and INJ_TMR a flip of one bit in one TMR copy. A request stays armed
// until its target takes it, and one aimed at a copy, port or RAM that does not exist disarms at
// once.
module mts_csr_inject
  import mts_pkg::*;
  import mts_csr_pkg::*;
#(
    parameter int unsigned NUM_PORTS = BusNumPorts
) (
    input logic clk,
    /* verilator lint_off SYNCASYNCNET */
    // The assertions' disable iff reads the reset as well, never a flop.
    input logic rst_n,
    /* verilator lint_on SYNCASYNCNET */

    // Register access
    input  logic        ecc_write,
    input  logic        tmr_write,
    /* verilator lint_off UNUSEDSIGNAL */
    // The reserved bits of INJ_ECC and INJ_TMR are not stored.
    input  logic [31:0] wdata,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic [31:0] ecc_value,
    output logic [31:0] tmr_value,

    // RAM check bits
    output logic [NumRams-1:0] inj_ecc_req,
    output logic               inj_ecc_double,
    output logic [        2:0] inj_ecc_bit,
    output logic [        1:0] inj_ecc_lane,
    input  logic [NumRams-1:0] inj_ecc_done,

    // TMR copies
    output logic       tmr_inj_clock_valid,
    output logic       tmr_inj_clock,
    output logic       tmr_inj_gate_valid [NUM_PORTS],
    output logic       tmr_inj_gcl_req,
    input  logic       tmr_inj_gcl_done,
    output logic [1:0] tmr_inj_copy,
    output logic [6:0] tmr_inj_bit
);

  logic ecc_arm;
  ram_e ecc_ram;
  logic ecc_double;
  logic [2:0] ecc_bit;
  logic [1:0] ecc_lane;
  logic tmr_arm;
  tmr_target_e tmr_target;
  logic [1:0] tmr_copy;
  logic [PortW-1:0] tmr_port;
  logic [6:0] tmr_bit;
  logic ecc_taken;
  logic tmr_taken;

  always_comb begin
    ecc_taken = 1'b1;
    for (int ram = 0; ram < int'(NumRams); ram++) begin
      if (ecc_ram == ram_e'(ram)) ecc_taken = inj_ecc_done[ram];
    end
  end

  // A missing copy, port or RAM takes nothing and disarms at once
  always_comb begin
    unique case (tmr_target)
      TmrTargetGcl: tmr_taken = tmr_copy == 2'd3 || tmr_inj_gcl_done;
      default: tmr_taken = 1'b1;
    endcase
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ecc_arm    <= 1'b0;
      ecc_ram    <= RamBuffer;
      ecc_double <= 1'b0;
      ecc_bit    <= '0;
      ecc_lane   <= '0;
      tmr_arm    <= 1'b0;
      tmr_target <= TmrTargetPtp;
      tmr_copy   <= '0;
      tmr_port   <= '0;
      tmr_bit    <= '0;
    end else begin
      if (ecc_arm && ecc_taken) ecc_arm <= 1'b0;
      if (tmr_arm && tmr_taken) tmr_arm <= 1'b0;
      if (ecc_write) begin
        ecc_arm    <= wdata[31];
        ecc_ram    <= ram_e'(wdata[2:0]);
        ecc_double <= wdata[4];
        ecc_bit    <= wdata[10:8];
        ecc_lane   <= wdata[13:12];
      end
      if (tmr_write) begin
        tmr_arm    <= wdata[31];
        tmr_target <= tmr_target_e'(wdata[1:0]);
        tmr_copy   <= wdata[5:4];
        tmr_port   <= wdata[10:8];
        tmr_bit    <= wdata[22:16];
      end
    end
  end

  always_comb begin
    for (int ram = 0; ram < int'(NumRams); ram++) begin
      inj_ecc_req[ram] = ecc_arm && ecc_ram == ram_e'(ram);
    end
    for (int index = 0; index < int'(NUM_PORTS); index++) begin
      tmr_inj_gate_valid[index] = tmr_arm && tmr_target == TmrTargetGate && tmr_copy != 2'd3
          && tmr_port == PortW'(index);
    end
  end

  assign inj_ecc_double = ecc_double;
  assign inj_ecc_bit = ecc_bit;
  assign inj_ecc_lane = ecc_lane;
  assign tmr_inj_clock_valid = tmr_arm && tmr_target inside {TmrTargetPtp, TmrTargetResidence}
      && tmr_copy != 2'd3;
  assign tmr_inj_clock = tmr_target == TmrTargetResidence;
  assign tmr_inj_gcl_req = tmr_arm && tmr_target == TmrTargetGcl && tmr_copy != 2'd3;
  assign tmr_inj_copy = tmr_copy;
  assign tmr_inj_bit = tmr_bit;


  assign ecc_value = {ecc_arm, 17'b0, ecc_lane, 1'b0, ecc_bit, 3'b0, ecc_double, 1'b0, ecc_ram};
  assign tmr_value = {tmr_arm, 8'b0, tmr_bit, 5'b0, tmr_port, 2'b0, tmr_copy, 2'b0, tmr_target};

`ifndef SYNTHESIS
  a_inj_ecc_one_ram :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(inj_ecc_req))
  else $error("error injection requested from two RAMs");
`endif

endmodule
