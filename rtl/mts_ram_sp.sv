// Single-port RAM wrapper with registered read data.
//
// A read request returns its word two cycles later: the array or macro read, then the
// output register, which holds the word until the next read. Arrays of up to 4,096 bits
// are flops. Larger ones are tiled from the ASAP7 fakeram macros in depth and width,
// with the macro chosen at elaboration for the fewest macro bits.
module mts_ram_sp #(
    parameter  int WIDTH  = 32,
    parameter  int DEPTH  = 256,
    localparam int ADDR_W = DEPTH > 1 ? $clog2(DEPTH) : 1
) (
    input  logic              clk,
    input  logic              rst_n,
    input  logic              req,
    input  logic              we,
    input  logic [ADDR_W-1:0] addr,
    input  logic [ WIDTH-1:0] wdata,
    output logic [ WIDTH-1:0] rdata
);

  // Macro list
  localparam int NumMacros = 9;
  localparam mts_ram_pkg::macro_table_t Macros = '{
      0: '{2048, 39},
      1: '{256, 32},
      2: '{256, 34},
      3: '{128, 64},
      4: '{64, 256},
      5: '{256, 256},
      6: '{64, 21},
      7: '{64, 25},
      8: '{64, 28}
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
    else read_q <= req && !we;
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
      if (req && we) mem[addr] <= wdata;
    end

    always_ff @(posedge clk) begin
      if (req && !we) array_q <= mem[addr];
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
    logic [MacroAddrW-1:0] macro_addr;
    logic [RowW-1:0] row;
    logic [RowW-1:0] row_q;

    assign wide_wdata = (Columns * MacroWidth)'(wdata);
    assign macro_addr = MacroAddrW'(addr);
    assign row = Rows > 1 ? RowW'(addr >> MacroAddrW) : '0;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) row_q <= '0;
      else if (req && !we) row_q <= row;
    end

    always_ff @(posedge clk) begin
      if (read_q) rdata <= row_data[row_q][WIDTH-1:0];
    end

    for (genvar r = 0; r < Rows; r++) begin : gen_row
      logic enable;

      assign enable = req && row == RowW'(r);

      for (genvar c = 0; c < Columns; c++) begin : gen_column
        logic [MacroWidth-1:0] macro_wdata;
        logic [MacroWidth-1:0] macro_rdata;

        assign macro_wdata = wide_wdata[c*MacroWidth+:MacroWidth];
        assign row_data[r][c*MacroWidth+:MacroWidth] = macro_rdata;

        case (Kind)
          0: begin : gen_macro
            fakeram7_2048x39 u_macro (
                .clk    (clk),
                .ce_in  (enable),
                .we_in  (we),
                .addr_in(macro_addr),
                .wd_in  (macro_wdata),
                .rd_out (macro_rdata)
            );
          end
          1: begin : gen_macro
            fakeram7_256x32 u_macro (
                .clk    (clk),
                .ce_in  (enable),
                .we_in  (we),
                .addr_in(macro_addr),
                .wd_in  (macro_wdata),
                .rd_out (macro_rdata)
            );
          end
          2: begin : gen_macro
            fakeram7_256x34 u_macro (
                .clk    (clk),
                .ce_in  (enable),
                .we_in  (we),
                .addr_in(macro_addr),
                .wd_in  (macro_wdata),
                .rd_out (macro_rdata)
            );
          end
          3: begin : gen_macro
            fakeram7_128x64 u_macro (
                .clk    (clk),
                .ce_in  (enable),
                .we_in  (we),
                .addr_in(macro_addr),
                .wd_in  (macro_wdata),
                .rd_out (macro_rdata)
            );
          end
          4: begin : gen_macro
            fakeram7_64x256 u_macro (
                .clk    (clk),
                .ce_in  (enable),
                .we_in  (we),
                .addr_in(macro_addr),
                .wd_in  (macro_wdata),
                .rd_out (macro_rdata)
            );
          end
          5: begin : gen_macro
            fakeram7_256x256 u_macro (
                .clk    (clk),
                .ce_in  (enable),
                .we_in  (we),
                .addr_in(macro_addr),
                .wd_in  (macro_wdata),
                .rd_out (macro_rdata)
            );
          end
          6: begin : gen_macro
            fakeram7_64x21 u_macro (
                .clk    (clk),
                .ce_in  (enable),
                .we_in  (we),
                .addr_in(macro_addr),
                .wd_in  (macro_wdata),
                .rd_out (macro_rdata)
            );
          end
          7: begin : gen_macro
            fakeram7_64x25 u_macro (
                .clk    (clk),
                .ce_in  (enable),
                .we_in  (we),
                .addr_in(macro_addr),
                .wd_in  (macro_wdata),
                .rd_out (macro_rdata)
            );
          end
          default:
          begin : gen_macro
            fakeram7_64x28 u_macro (
                .clk    (clk),
                .ce_in  (enable),
                .we_in  (we),
                .addr_in(macro_addr),
                .wd_in  (macro_wdata),
                .rd_out (macro_rdata)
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
  assert property (@(posedge clk) req |-> !$isunknown(we) && !$isunknown(addr));
  assert property (@(posedge clk) req |-> 32'(addr) < DEPTH);
`endif

endmodule
