// Count RAM of the cell manager: one read and one write per cycle, in banks by address.
// Each bank is a one-read, one-write ECC RAM behind a write register of its own, which holds zero
// unless the bank is written, so no encoder output has to reach the macros of every bank. A write
// lands in the cycle after its request, and a read returns three cycles after its request, as in a
// single wrapper, from the bank that holds the word.
module mts_cell_count_ram #(
    parameter  int DATA_W  = 23,
    parameter  int DEPTH   = 1024,
    parameter  int BANKS   = 4,
    localparam int CHECK_W = DATA_W <= 11 ? 5 : DATA_W <= 26 ? 6 : DATA_W <= 57 ? 7 : 8,
    localparam int ADDR_W  = $clog2(DEPTH),
    localparam int BANK_W  = BANKS > 1 ? $clog2(BANKS) : 1
) (
    input  logic               clk,
    input  logic               rst_n,
    input  logic               rd_req,
    input  logic [ ADDR_W-1:0] rd_addr,
    input  logic               wr_req,
    input  logic [ ADDR_W-1:0] wr_addr,
    input  logic [ DATA_W-1:0] wdata,
    input  logic               wr_inject,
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

  localparam int BankDepth = DEPTH / BANKS;
  localparam int BankAddrW = $clog2(BankDepth);

  logic [BANKS-1:0] bank_rvalid;
  logic [BANKS-1:0] bank_single;
  logic [BANKS-1:0] bank_double;
  logic [BANKS-1:0] bank_inj_done;
  logic [DATA_W-1:0] bank_rdata[BANKS];
  logic [DATA_W-1:0] bank_raw[BANKS];
  logic [CHECK_W-1:0] bank_syndrome[BANKS];
  logic [BANK_W-1:0] rd_bank;
  logic [BANK_W-1:0] wr_bank;
  logic [BankAddrW-1:0] write_addr;

  assign rd_bank = BANKS > 1 ? BANK_W'(rd_addr >> BankAddrW) : '0;
  assign wr_bank = BANKS > 1 ? BANK_W'(wr_addr >> BankAddrW) : '0;

  logic write_inject;

  always_ff @(posedge clk) write_addr <= BankAddrW'(wr_addr);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) write_inject <= 1'b0;
    else write_inject <= wr_req && wr_inject;
  end

`ifndef SYNTHESIS
  // Testbench bit flip, sent to the bank that holds the word
  event flip_event;
  int   flip_addr;
  int   flip_index;

  task automatic flip_bit(input int word, input int bit_index);
    flip_addr  = word;
    flip_index = bit_index;
    ->flip_event;
    #0;
  endtask
`endif

  for (genvar bank = 0; bank < BANKS; bank++) begin : gen_bank
    logic bank_rd_req;
    logic bank_wr_req;
    logic [DATA_W-1:0] bank_wdata;
    logic bank_inj_req;

    assign bank_rd_req = rd_req && rd_bank == BANK_W'(bank);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        bank_wr_req <= 1'b0;
        bank_wdata  <= '0;
      end else begin
        bank_wr_req <= wr_req && wr_bank == BANK_W'(bank);
        bank_wdata  <= wr_req && wr_bank == BANK_W'(bank) ? wdata : '0;
      end
    end

    // An armed error goes only to a write marked by wr_inject, in the bank being written, and
    // never to a second bank in the cycle after the first has taken it
    assign bank_inj_req = inj_req && bank_wr_req && write_inject && !inj_done;

    mts_ecc_ram_1r1w #(
        .DATA_W(DATA_W),
        .DEPTH (BankDepth)
    ) u_ram (
        .clk       (clk),
        .rst_n     (rst_n),
        .rd_req    (bank_rd_req),
        .rd_addr   (BankAddrW'(rd_addr)),
        .wr_req    (bank_wr_req),
        .wr_addr   (write_addr),
        .wdata     (bank_wdata),
        .rvalid    (bank_rvalid[bank]),
        .rdata     (bank_rdata[bank]),
        .ecc_single(bank_single[bank]),
        .ecc_double(bank_double[bank]),
        .raw_data  (bank_raw[bank]),
        .syndrome  (bank_syndrome[bank]),
        .inj_req   (bank_inj_req),
        .inj_double(inj_double),
        .inj_done  (bank_inj_done[bank])
    );

`ifndef SYNTHESIS
    always @(flip_event) begin
      if (flip_addr / BankDepth == bank) u_ram.flip_bit(flip_addr % BankDepth, flip_index);
    end
`endif
  end

  // Answer of the bank that was read
  always_comb begin
    rdata = '0;
    raw_data = '0;
    syndrome = '0;
    for (int bank = 0; bank < BANKS; bank++) begin
      if (bank_rvalid[bank]) begin
        rdata = rdata | bank_rdata[bank];
        raw_data = raw_data | bank_raw[bank];
        syndrome = syndrome | bank_syndrome[bank];
      end
    end
  end

  assign rvalid = |bank_rvalid;
  assign ecc_single = |bank_single;
  assign ecc_double = |bank_double;
  assign inj_done = |bank_inj_done;

`ifndef SYNTHESIS
  initial begin
    assert (DEPTH % BANKS == 0 && BankDepth == 2 ** BankAddrW)
    else $fatal(1, "count RAM of %0d words in %0d banks", DEPTH, BANKS);
  end
`endif

endmodule
