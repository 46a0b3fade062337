// Hsiao SECDED around a RAM wrapper: encode and error injection on write, decode on read
//
// Words are stored as {check, data}. The decode of the wrapper's read word goes into an output
// register, in the cycle after the wrapper's own two. A held inj_req flips check bit 0 (bits 0
// and 1 with inj_double) on the next write, and inj_done pulses in the cycle after that write.
module mts_ecc_codec #(
    parameter  int DATA_W  = 64,
    localparam int CHECK_W = DATA_W <= 11 ? 5 : DATA_W <= 26 ? 6 : DATA_W <= 57 ? 7 : 8,
    localparam int CODE_W  = DATA_W + CHECK_W
) (
    input logic clk,
    // The assertions' disable iff counts as a synchronous use of the reset
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_n,
    /* verilator lint_on SYNCASYNCNET */

    // Write side
    input  logic              write,
    input  logic [DATA_W-1:0] wdata,
    output logic [CODE_W-1:0] code,
    input  logic              inj_req,
    input  logic              inj_double,
    output logic              inj_done,

    // Read side
    input  logic               read,
    input  logic [ CODE_W-1:0] stored,
    output logic               rvalid,
    output logic [ DATA_W-1:0] rdata,
    output logic               ecc_single,
    output logic               ecc_double,
    output logic [ DATA_W-1:0] raw_data,
    output logic [CHECK_W-1:0] syndrome
);

  logic [CHECK_W-1:0] check;
  logic [CHECK_W-1:0] flip_mask;
  logic               inject;
  logic [ DATA_W-1:0] corrected;
  logic [CHECK_W-1:0] read_syndrome;
  logic               single;
  logic               double;
  logic [        1:0] read_q;

  // Encode and inject
  mts_hsiao_enc #(
      .DATA_W(DATA_W)
  ) u_enc (
      .data (wdata),
      .check(check)
  );

  assign inject = inj_req && !inj_done && write;
  assign flip_mask = inject ? CHECK_W'(inj_double ? 2'b11 : 2'b01) : '0;
  assign code = {check ^ flip_mask, wdata};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) inj_done <= 1'b0;
    else inj_done <= inject;
  end

  // Decode and register
  mts_hsiao_dec #(
      .DATA_W(DATA_W)
  ) u_dec (
      .data     (stored[DATA_W-1:0]),
      .check    (stored[CODE_W-1:DATA_W]),
      .corrected(corrected),
      .single   (single),
      .double   (double),
      .syndrome (read_syndrome)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_q <= '0;
      rvalid <= 1'b0;
      ecc_single <= 1'b0;
      ecc_double <= 1'b0;
    end else begin
      read_q <= {read_q[0], read};
      rvalid <= read_q[1];
      ecc_single <= read_q[1] && single;
      ecc_double <= read_q[1] && double;
    end
  end

  always_ff @(posedge clk) begin
    if (read_q[1]) begin
      rdata <= corrected;
      raw_data <= stored[DATA_W-1:0];
      syndrome <= read_syndrome;
    end
  end

`ifndef SYNTHESIS
  assert property (@(posedge clk) disable iff (!rst_n) inj_done |-> $past(write && inj_req));
  assert property (@(posedge clk) disable iff (!rst_n) inj_req && !inj_done && !inject |=> inj_req);
`endif

endmodule
