// Register-file RAM wrapper with one read and one write port.
//
// A read request returns its word two cycles later: the array or macro read, then the
// output register, which holds the word until the next read. A read and a write of the
// same address in one cycle return the old word. Arrays of up to 4,096 bits are flops.
// Larger ones are tiled from the ASAP7 fakeregfile macros in depth and width.
module mts_ram_1r1w #(
    parameter  int WIDTH  = 32,
    parameter  int DEPTH  = 64,
    localparam int ADDR_W = DEPTH > 1 ? $clog2(DEPTH) : 1
) (
    input  logic              clk,
    input  logic              rst_n,
    input  logic              rd_req,
    input  logic [ADDR_W-1:0] rd_addr,
    output logic [ WIDTH-1:0] rdata,
    input  logic              wr_req,
    input  logic [ADDR_W-1:0] wr_addr,
    input  logic [ WIDTH-1:0] wdata
);

  // Macro list
  localparam int NumMacros = 3;
  localparam mts_ram_pkg::macro_table_t Macros = '{
      0: '{128, 64},
      1: '{64, 64},
      2: '{32, 46},
      default: '0
  };

  localparam bit UseFlops = WIDTH * DEPTH <= 4096;
  localparam int Kind = mts_ram_pkg::best_macro(DEPTH, WIDTH, NumMacros, Macros);
  localparam int MacroDepth = Macros[Kind].depth;
  localparam int MacroWidth = Macros[Kind].width;
  localparam int MacroAddrW = $clog2(MacroDepth);
  localparam int Rows = (DEPTH + MacroDepth - 1) / MacroDepth;
  localparam int Columns = (WIDTH + MacroWidth - 1) / MacroWidth;
  localparam int RowW = Rows > 1 ? $clog2(Rows) : 1;

  logic read_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) read_q <= 1'b0;
    else read_q <= rd_req;
  end

`ifndef SYNTHESIS
  // Testbench bit flip, dispatched to the array or macro that holds the bit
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

  if (UseFlops) begin : gen_flops
    logic [WIDTH-1:0] mem[DEPTH];
    logic [WIDTH-1:0] array_q;

    // Plain always, so the testbench bit flip may also write the array
    always @(posedge clk) begin
      if (wr_req) mem[wr_addr] <= wdata;
    end

    always_ff @(posedge clk) begin
      if (rd_req) array_q <= mem[rd_addr];
    end

    always_ff @(posedge clk) begin
      if (read_q) rdata <= array_q;
    end

`ifndef SYNTHESIS
    always @(flip_event) begin
      if (flip_addr < DEPTH && flip_index < WIDTH) begin
        mem[flip_addr][flip_index] = ~mem[flip_addr][flip_index];
      end
    end
`endif

  end else begin : gen_macros
    // Rows padded to a power of two, so that the read select stays in range
    logic [2**RowW-1:0][Columns*MacroWidth-1:0] row_data;
    logic [Columns*MacroWidth-1:0] wide_wdata;
    logic [MacroAddrW-1:0] macro_rd_addr;
    logic [MacroAddrW-1:0] macro_wr_addr;
    logic [RowW-1:0] rd_row;
    logic [RowW-1:0] wr_row;
    logic [RowW-1:0] row_q;

    assign wide_wdata = (Columns * MacroWidth)'(wdata);
    assign macro_rd_addr = MacroAddrW'(rd_addr);
    assign macro_wr_addr = MacroAddrW'(wr_addr);
    assign rd_row = Rows > 1 ? RowW'(rd_addr >> MacroAddrW) : '0;
    assign wr_row = Rows > 1 ? RowW'(wr_addr >> MacroAddrW) : '0;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) row_q <= '0;
      else if (rd_req) row_q <= rd_row;
    end

    always_ff @(posedge clk) begin
      if (read_q) rdata <= row_data[row_q][WIDTH-1:0];
    end

    for (genvar r = 0; r < Rows; r++) begin : gen_row
      logic rd_enable;
      logic wr_enable;

      assign rd_enable = rd_req && rd_row == RowW'(r);
      assign wr_enable = wr_req && wr_row == RowW'(r);

      for (genvar c = 0; c < Columns; c++) begin : gen_column
        logic [MacroWidth-1:0] macro_wdata;
        logic [MacroWidth-1:0] macro_rdata;

        assign macro_wdata = wide_wdata[c*MacroWidth+:MacroWidth];
        assign row_data[r][c*MacroWidth+:MacroWidth] = macro_rdata;

        case (Kind)
          0: begin : gen_macro
            fakeregfile_128x64 u_macro (
                .rclk     (clk),
                .wclk     (clk),
                .ren_in   (rd_enable),
                .raddr_in (macro_rd_addr),
                .rdata_out(macro_rdata),
                .wen_in   (wr_enable),
                .waddr_in (macro_wr_addr),
                .wdata_in (macro_wdata),
                .wmask_in ('1)
            );
          end
          1: begin : gen_macro
            fakeregfile_64x64 u_macro (
                .rclk     (clk),
                .wclk     (clk),
                .ren_in   (rd_enable),
                .raddr_in (macro_rd_addr),
                .rdata_out(macro_rdata),
                .wen_in   (wr_enable),
                .waddr_in (macro_wr_addr),
                .wdata_in (macro_wdata),
                .wmask_in ('1)
            );
          end
          default:
          begin : gen_macro
            fakeregfile_32x46 u_macro (
                .rclk     (clk),
                .wclk     (clk),
                .ren_in   (rd_enable),
                .raddr_in (macro_rd_addr),
                .rdata_out(macro_rdata),
                .wen_in   (wr_enable),
                .waddr_in (macro_wr_addr),
                .wdata_in (macro_wdata),
                .wmask_in ('1)
            );
          end
        endcase

`ifndef SYNTHESIS
        always @(flip_event) begin
          if (flip_addr / MacroDepth == r && flip_index / MacroWidth == c) begin
            gen_macro.u_macro.flip_bit(flip_addr % MacroDepth, flip_index % MacroWidth);
          end
        end
`endif
      end
    end

    for (genvar r = Rows; r < 2 ** RowW; r++) begin : gen_pad_row
      assign row_data[r] = '0;
    end
  end

`ifndef SYNTHESIS
  assert property (@(posedge clk) rd_req |-> !$isunknown(rd_addr) && 32'(rd_addr) < DEPTH);
  assert property (@(posedge clk) wr_req |-> !$isunknown(wr_addr) && 32'(wr_addr) < DEPTH);
`endif

endmodule
