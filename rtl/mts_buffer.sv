// Shared packet buffer: one single-port RAM time-shared by a fixed slot wheel.
// Slot 2p writes for port p and slot 2p+1 reads for it whatever the other ports do, so the
// latency never depends on load. Each 64-bit lane is Hsiao (72,64) encoded on the way in and
// corrected after the RAM's registered output on the way out. A read answers in br_valid four
// cycles after its br_ack.
module mts_buffer
  import mts_pkg::*;
#(
    parameter  int unsigned NUM_PORTS   = BusNumPorts,
    parameter  int unsigned BUF_LANES   = BusBufLanes,
    parameter  int unsigned BUF_DEPTH   = BusBufDepth,
    parameter  int unsigned CELL_WORDS  = BusCellWords,
    localparam int unsigned BUF_W       = 64 * BUF_LANES,
    localparam int unsigned CELL_WORD_W = $clog2(CELL_WORDS),
    localparam int unsigned BUF_ADDR_W  = CellW + CELL_WORD_W
) (
    input logic clk,
    /* verilator lint_off SYNCASYNCNET */
    // The assertions' disable iff reads the reset as well, never a flop.
    input logic rst_n,
    /* verilator lint_on SYNCASYNCNET */

    input  logic                  bw_req [NUM_PORTS],
    input  logic [BUF_ADDR_W-1:0] bw_addr[NUM_PORTS],
    input  logic [     BUF_W-1:0] bw_data[NUM_PORTS],
    output logic                  bw_ack [NUM_PORTS],

    input  logic                  br_req  [NUM_PORTS],
    input  logic [BUF_ADDR_W-1:0] br_addr [NUM_PORTS],
    output logic                  br_ack  [NUM_PORTS],
    output logic                  br_valid[NUM_PORTS],
    output logic [     BUF_W-1:0] br_data [NUM_PORTS],
    output logic                  br_bad  [NUM_PORTS],

    output logic evt_ecc_single,
    output logic evt_ecc_double,
    input  logic inj_req,
    input  logic inj_double,
    output logic inj_done
);

  localparam int unsigned LaneCheckW = 8;
  localparam int unsigned LaneW = 64 + LaneCheckW;
  localparam int unsigned RamW = LaneW * BUF_LANES;
  localparam int unsigned NumSlots = 2 * NUM_PORTS;
  localparam int unsigned SlotW = $clog2(NumSlots);
  localparam int unsigned PortIdxW = SlotW - 1;
  localparam int unsigned ReadLatency = 3;

  // Slot wheel
  logic [SlotW-1:0] slot;
  logic [PortIdxW-1:0] slot_port;
  logic slot_read;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) slot <= '0;
    else if (slot == SlotW'(NumSlots - 1)) slot <= '0;
    else slot <= slot + 1'b1;
  end

  assign slot_port = slot[SlotW-1:1];
  assign slot_read = slot[0];

  // No slot is granted while the wheel is in reset
  logic running;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) running <= 1'b0;
    else running <= 1'b1;
  end

  // Slot owner
  logic write_now;
  logic read_now;
  logic [BUF_ADDR_W-1:0] write_addr;
  logic [BUF_ADDR_W-1:0] read_addr;
  logic [BUF_W-1:0] write_data;

  always_comb begin
    write_now  = 1'b0;
    read_now   = 1'b0;
    write_addr = '0;
    read_addr  = '0;
    write_data = '0;
    for (int port = 0; port < int'(NUM_PORTS); port++) begin
      bw_ack[port] = running && !slot_read && slot_port == PortIdxW'(port) && bw_req[port];
      br_ack[port] = running && slot_read && slot_port == PortIdxW'(port) && br_req[port];
      if (bw_ack[port]) begin
        write_now  = 1'b1;
        write_addr = bw_addr[port];
        write_data = bw_data[port];
      end
      if (br_ack[port]) begin
        read_now  = 1'b1;
        read_addr = br_addr[port];
      end
    end
  end

  // Encode per lane
  logic [RamW-1:0] encoded;

  for (genvar lane = 0; lane < BUF_LANES; lane++) begin : gen_encode
    logic [LaneCheckW-1:0] check;

    mts_hsiao_enc #(
        .DATA_W(64)
    ) u_encode (
        .data (write_data[lane*64+:64]),
        .check(check)
    );

    assign encoded[lane*LaneW+:LaneW] = {check, write_data[lane*64+:64]};
  end

  // Error injection: a held inj_req flips check bit 0, and bit 1 for a double, of lane 0 on
  // the next write, and inj_done answers in the cycle after it
  logic inject;
  logic [LaneCheckW-1:0] inj_flip;

  assign inject   = inj_req && !inj_done && write_now;
  assign inj_flip = !inject ? '0 : inj_double ? LaneCheckW'(3) : LaneCheckW'(1);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) inj_done <= 1'b0;
    else inj_done <= inject;
  end

  // RAM request stage
  logic ram_req;
  logic ram_we;
  logic [BUF_ADDR_W-1:0] ram_addr;
  logic [RamW-1:0] ram_wdata;
  logic [RamW-1:0] ram_rdata;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ram_req <= 1'b0;
      ram_we  <= 1'b0;
    end else begin
      ram_req <= write_now || read_now;
      ram_we  <= write_now;
    end
  end

  always_ff @(posedge clk) begin
    ram_addr  <= write_now ? write_addr : read_addr;
    ram_wdata <= encoded ^ {{(RamW - LaneCheckW - 64) {1'b0}}, inj_flip, 64'd0};
  end

  mts_ram_sp #(
      .WIDTH(RamW),
      .DEPTH(BUF_DEPTH)
  ) u_ram (
      .clk  (clk),
      .rst_n(rst_n),
      .req  (ram_req),
      .we   (ram_we),
      .addr (ram_addr),
      .wdata(ram_wdata),
      .rdata(ram_rdata)
  );

  // Read tracking: request stage, array read, output register
  logic [ReadLatency-1:0] read_valid;
  logic [PortIdxW-1:0] read_port[ReadLatency];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_valid <= '0;
      for (int stage = 0; stage < int'(ReadLatency); stage++) read_port[stage] <= '0;
    end else begin
      read_valid   <= {read_valid[ReadLatency-2:0], read_now};
      read_port[0] <= slot_port;
      for (int stage = 1; stage < int'(ReadLatency); stage++)
      read_port[stage] <= read_port[stage-1];
    end
  end

  // Decode per lane
  logic [BUF_W-1:0] corrected;
  logic [BUF_LANES-1:0] lane_single;
  logic [BUF_LANES-1:0] lane_double;

  for (genvar lane = 0; lane < BUF_LANES; lane++) begin : gen_decode
    /* verilator lint_off UNUSEDSIGNAL */
    // The syndrome is only of use to the decoder's own test.
    logic [LaneCheckW-1:0] syndrome;
    /* verilator lint_on UNUSEDSIGNAL */

    mts_hsiao_dec #(
        .DATA_W(64)
    ) u_decode (
        .data     (ram_rdata[lane*LaneW+:64]),
        .check    (ram_rdata[lane*LaneW+64+:LaneCheckW]),
        .corrected(corrected[lane*64+:64]),
        .single   (lane_single[lane]),
        .double   (lane_double[lane]),
        .syndrome (syndrome)
    );
  end

  // Read result
  logic result_valid;
  logic [PortIdxW-1:0] result_port;
  logic [BUF_W-1:0] result_data;
  logic result_bad;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      result_valid   <= 1'b0;
      result_port    <= '0;
      result_bad     <= 1'b0;
      evt_ecc_single <= 1'b0;
      evt_ecc_double <= 1'b0;
    end else begin
      result_valid   <= read_valid[ReadLatency-1];
      result_port    <= read_port[ReadLatency-1];
      result_bad     <= read_valid[ReadLatency-1] && |lane_double;
      evt_ecc_single <= read_valid[ReadLatency-1] && |lane_single && !(|lane_double);
      evt_ecc_double <= read_valid[ReadLatency-1] && |lane_double;
    end
  end

  always_ff @(posedge clk) result_data <= corrected;

  always_comb begin
    for (int port = 0; port < int'(NUM_PORTS); port++) begin
      br_valid[port] = result_valid && result_port == PortIdxW'(port);
      br_data[port]  = result_data;
      br_bad[port]   = result_bad;
    end
  end

`ifndef SYNTHESIS
  // Requests held until acknowledged, payload stable
  // Past values are kept at module level, because the simulator used for coverage takes the
  // past of a signal in a generate loop from its first instance.
  logic [BUF_ADDR_W-1:0] bw_addr_past[NUM_PORTS];
  logic [     BUF_W-1:0] bw_data_past[NUM_PORTS];
  logic [BUF_ADDR_W-1:0] br_addr_past[NUM_PORTS];

  always_ff @(posedge clk) begin
    bw_addr_past <= bw_addr;
    bw_data_past <= bw_data;
    br_addr_past <= br_addr;
  end

  for (genvar port = 0; port < NUM_PORTS; port++) begin : gen_check
    assert property (@(posedge clk) disable iff (!rst_n)
                     bw_req[port] && !bw_ack[port] |=> bw_req[port] && bw_addr[port] === bw_addr_past[port] &&
                     bw_data[port] === bw_data_past[port])
    else $error("buffer write request of port %0d dropped or changed before its slot", port);

    assert property (@(posedge clk) disable iff (!rst_n)
                     br_req[port] && !br_ack[port] |=> br_req[port] && br_addr[port] === br_addr_past[port])
    else $error("buffer read request of port %0d dropped or changed before its slot", port);
  end

  assert property (@(posedge clk) disable iff (!rst_n) $onehot0({write_now, read_now}))
  else $error("two buffer accesses in one slot");
`endif

endmodule
