// RAM wrappers: tiling, random traffic against a reference, collisions and bit flips
module tb_ram;

  localparam int NumSp = 12;
  localparam int SpWidth[NumSp] = '{72, 288, 29, 15, 144, 352, 16, 5, 67, 72, 200, 200};
  localparam int SpDepth[NumSp] = '{8192, 4096, 2048, 1024, 1024, 128, 64, 3, 1024, 128, 1024, 512};
  localparam int NumRf = 6;
  localparam int RfWidth[NumRf] = '{128, 64, 136, 16, 29, 160};
  localparam int RfDepth[NumRf] = '{64, 200, 64, 16, 256, 64};
  localparam int Cycles = 3000;

  logic clk = 0;
  logic rst_n = 0;
  int   errors = 0;
  int   finished = 0;
  int   reads = 0;

  always #5 clk = ~clk;

  initial begin
    repeat (3) @(posedge clk);
    #1 rst_n = 1;
  end

  // Address in a small working set, so reads find written words
  function automatic int pick_address(input int depth, input int base);
    if (depth <= 64 || $urandom_range(0, 7) == 0) return $urandom_range(0, depth - 1);
    return (base + $urandom_range(0, 63) * 37) % depth;
  endfunction

  for (genvar k = 0; k < NumSp; k++) begin : gen_sp
    localparam int Width = SpWidth[k];
    localparam int Depth = SpDepth[k];
    localparam int AddrW = Depth > 1 ? $clog2(Depth) : 1;

    // Fill a wider word and cut it, because Verilator keeps the bits of a
    // part-select that runs past the top of the word
    function automatic logic [Width-1:0] random_data();
      logic [Width+30:0] bits;
      for (int i = 0; i < Width; i += 32) bits[i+:32] = $urandom;
      return bits[Width-1:0];
    endfunction

    logic             req = 0;
    logic             we = 0;
    logic [AddrW-1:0] addr = 0;
    logic [Width-1:0] wdata = 0;
    logic [Width-1:0] rdata;

    mts_ram_sp #(
        .WIDTH(Width),
        .DEPTH(Depth)
    ) u_dut (
        .clk  (clk),
        .rst_n(rst_n),
        .req  (req),
        .we   (we),
        .addr (addr),
        .wdata(wdata),
        .rdata(rdata)
    );

    initial begin
      logic [Width-1:0] model[int];
      logic [Width-1:0] expected[2];
      automatic bit known[2] = '{0, 0};
      automatic int base = $urandom_range(0, Depth - 1);

      wait (rst_n);
      if (u_dut.UseFlops) $display("sp %0dx%0d: flops", Depth, Width);
      else
        $display(
            "sp %0dx%0d: %0d x %0d macros of %0dx%0d",
            Depth,
            Width,
            u_dut.Rows,
            u_dut.Columns,
            u_dut.MacroDepth,
            u_dut.MacroWidth
        );

      for (int cycle = 0; cycle < Cycles; cycle++) begin
        @(negedge clk);
        if (known[1] && rdata !== expected[1]) begin
          $error("sp %0dx%0d: read %h, expected %h", Depth, Width, rdata, expected[1]);
          errors++;
        end
        expected[1] = expected[0];
        known[1] = known[0];
        known[0] = 0;

        req = 0;
        we = 0;
        case ($urandom_range(
            0, 9
        ))
          0, 1, 2, 3: begin
            req  = 1;
            we   = 1;
            addr = AddrW'(pick_address(Depth, base));
            wdata = random_data();
            model[int'(addr)] = wdata;
          end
          4, 5, 6, 7: begin
            req = 1;
            addr = AddrW'(pick_address(Depth, base));
            wdata = 'x;
            known[0] = model.exists(int'(addr));
            if (known[0]) expected[0] = model[int'(addr)];
            reads++;
          end
          8: begin
            // Flip one stored bit behind the wrapper
            if (model.size() > 0) begin
              automatic int word = pick_address(Depth, base);
              automatic int index = $urandom_range(0, Width - 1);
              if (model.exists(word)) begin
                u_dut.flip_bit(word, index);
                model[word][index] = ~model[word][index];
              end
            end
          end
          default: ;
        endcase
      end
      @(negedge clk);
      req = 0;
      repeat (3) @(negedge clk);
      finished++;
    end
  end

  for (genvar k = 0; k < NumRf; k++) begin : gen_rf
    localparam int Width = RfWidth[k];
    localparam int Depth = RfDepth[k];
    localparam int AddrW = Depth > 1 ? $clog2(Depth) : 1;

    // Fill a wider word and cut it, because Verilator keeps the bits of a
    // part-select that runs past the top of the word
    function automatic logic [Width-1:0] random_data();
      logic [Width+30:0] bits;
      for (int i = 0; i < Width; i += 32) bits[i+:32] = $urandom;
      return bits[Width-1:0];
    endfunction

    logic             rd_req = 0;
    logic [AddrW-1:0] rd_addr = 0;
    logic [Width-1:0] rdata;
    logic             wr_req = 0;
    logic [AddrW-1:0] wr_addr = 0;
    logic [Width-1:0] wdata = 0;

    mts_ram_1r1w #(
        .WIDTH(Width),
        .DEPTH(Depth)
    ) u_dut (
        .clk    (clk),
        .rst_n  (rst_n),
        .rd_req (rd_req),
        .rd_addr(rd_addr),
        .rdata  (rdata),
        .wr_req (wr_req),
        .wr_addr(wr_addr),
        .wdata  (wdata)
    );

    initial begin
      logic [Width-1:0] model[int];
      logic [Width-1:0] expected[2];
      automatic bit known[2] = '{0, 0};
      automatic int collisions = 0;

      wait (rst_n);
      if (u_dut.UseFlops) $display("1r1w %0dx%0d: flops", Depth, Width);
      else
        $display(
            "1r1w %0dx%0d: %0d x %0d macros of %0dx%0d",
            Depth,
            Width,
            u_dut.Rows,
            u_dut.Columns,
            u_dut.MacroDepth,
            u_dut.MacroWidth
        );

      for (int cycle = 0; cycle < Cycles; cycle++) begin
        @(negedge clk);
        if (known[1] && rdata !== expected[1]) begin
          $error("1r1w %0dx%0d: read %h, expected %h", Depth, Width, rdata, expected[1]);
          errors++;
        end
        expected[1] = expected[0];
        known[1] = known[0];
        known[0] = 0;

        // Read first, so a read of the word being written expects the old word
        rd_req = $urandom_range(0, 1);
        rd_addr = AddrW'($urandom_range(0, Depth - 1));
        if (rd_req) begin
          known[0] = model.exists(int'(rd_addr));
          if (known[0]) expected[0] = model[int'(rd_addr)];
          reads++;
        end

        wr_req = $urandom_range(0, 1);
        wr_addr = rd_req && $urandom_range(0, 3) == 0 ? rd_addr :
            AddrW'($urandom_range(0, Depth - 1));
        if (wr_req) begin
          wdata = random_data();
          model[int'(wr_addr)] = wdata;
          if (rd_req && rd_addr == wr_addr && known[0]) collisions++;
        end

        if ($urandom_range(0, 15) == 0) begin
          automatic int word = $urandom_range(0, Depth - 1);
          automatic int index = $urandom_range(0, Width - 1);
          if (model.exists(word)) begin
            @(posedge clk);
            #1;
            u_dut.flip_bit(word, index);
            model[word][index] = ~model[word][index];
            rd_req = 0;
            wr_req = 0;
            @(negedge clk);
            if (known[1] && rdata !== expected[1]) begin
              $error("1r1w %0dx%0d: read %h, expected %h", Depth, Width, rdata, expected[1]);
              errors++;
            end
            expected[1] = expected[0];
            known[1] = known[0];
            known[0] = 0;
          end
        end
      end
      @(negedge clk);
      rd_req = 0;
      wr_req = 0;
      if (collisions == 0) begin
        $error("1r1w %0dx%0d: no read-write collision exercised", Depth, Width);
        errors++;
      end
      repeat (3) @(negedge clk);
      finished++;
    end
  end

  // Expected tiling of the shared buffer
  initial begin
    wait (rst_n);
    if (gen_sp[0].u_dut.MacroDepth != 2048 || gen_sp[0].u_dut.Rows != 4
        || gen_sp[0].u_dut.Columns != 2) begin
      $error("8192x72 buffer is not tiled from 2048x39 macros");
      errors++;
    end
    if (gen_sp[2].u_dut.MacroDepth != 2048 || gen_sp[2].u_dut.Rows != 1) begin
      $error("2048x29 descriptors are not one 2048x39 macro");
      errors++;
    end
  end

  initial begin
    wait (finished == NumSp + NumRf);
    $display("%0d reads checked, %0d errors", reads, errors);
    if (errors == 0) $display("TEST PASSED");
    else $fatal(1, "TEST FAILED");
    $finish;
  end

  // Watchdog
  initial begin
    #10_000_000;
    $fatal(1, "watchdog expired");
  end

endmodule
