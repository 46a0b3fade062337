// One-read, one-write register-file RAM with Hsiao SECDED on every word.
//
// Words are stored as {check, data}. A read returns the corrected word and its error
// flags three cycles after the request: the RAM wrapper's two cycles, then the decode
// into an output register. A held inj_req flips check bit 0 (bits 0 and 1 with
// inj_double) on the next write, and inj_done pulses in the cycle after that write.
module mts_ecc_ram_1r1w #(
    parameter  int DATA_W  = 64,
    parameter  int DEPTH   = 64,
    localparam int CHECK_W = DATA_W <= 11 ? 5 : DATA_W <= 26 ? 6 : DATA_W <= 57 ? 7 : 8,
    localparam int ADDR_W  = DEPTH > 1 ? $clog2(DEPTH) : 1
) (
    input  logic               clk,
    input  logic               rst_n,
    input  logic               rd_req,
    input  logic [ ADDR_W-1:0] rd_addr,
    input  logic               wr_req,
    input  logic [ ADDR_W-1:0] wr_addr,
    input  logic [ DATA_W-1:0] wdata,
    output logic               rvalid,
    output logic [ DATA_W-1:0] rdata,
    output logic               ecc_single,
    output logic               ecc_double,
    output logic [ DATA_W-1:0] raw_data,
    output logic [CHECK_W-1:0] syndrome,
    input  logic               inj_req,
    input  logic               inj_double,
    output logic               inj_done
);

  localparam int CodeW = DATA_W + CHECK_W;

  logic [CodeW-1:0] code;
  logic [CodeW-1:0] stored;

  // A read of the address being written returns the old word
  mts_ram_1r1w #(
      .WIDTH(CodeW),
      .DEPTH(DEPTH)
  ) u_ram (
      .clk    (clk),
      .rst_n  (rst_n),
      .rd_req (rd_req),
      .rd_addr(rd_addr),
      .rdata  (stored),
      .wr_req (wr_req),
      .wr_addr(wr_addr),
      .wdata  (code)
  );

  mts_ecc_codec #(
      .DATA_W(DATA_W)
  ) u_codec (
      .clk       (clk),
      .rst_n     (rst_n),
      .write     (wr_req),
      .wdata     (wdata),
      .code      (code),
      .inj_req   (inj_req),
      .inj_double(inj_double),
      .inj_done  (inj_done),
      .read      (rd_req),
      .stored    (stored),
      .rvalid    (rvalid),
      .rdata     (rdata),
      .ecc_single(ecc_single),
      .ecc_double(ecc_double),
      .raw_data  (raw_data),
      .syndrome  (syndrome)
  );

`ifndef SYNTHESIS
  // Testbench bit flip in the stored codeword, check bits above the data
  task automatic flip_bit(input int word, input int bit_index);
    u_ram.flip_bit(word, bit_index);
  endtask
`endif

endmodule
