// CDC FIFO proof harness: numbered words through two free clocks and resets of either side
module cdc_fifo_props (
    input logic wr_clk,
    input logic rd_clk,
    input logic wr_reset_request_n,
    input logic rd_reset_request_n,
    input logic wr_valid,
    input logic wr_mark,
    input logic rd_ready
);

  // A word holds its mark, whether it opens a session and its number
  localparam int Width = 10;
  localparam int NumberW = Width - 2;
  localparam logic [Width-1:0] MarkMask = Width'(1) << (Width - 1);
  localparam int Depth = 2;
  localparam int AddrW = $clog2(Depth);
  localparam int LevelW = AddrW + 1;

  logic              wr_rst_n;
  logic              rd_rst_n;
  logic              wr_ready;
  logic [ Width-1:0] wr_data;
  logic [LevelW-1:0] wr_level;
  logic              wr_link_up;
  logic              rd_valid;
  logic [ Width-1:0] rd_data;
  logic [LevelW-1:0] rd_level;
  logic              rd_marked;
  logic              rd_event;
  logic              rd_event_data;
  logic              rd_link_up;

  // Resets as the top level makes them
  mts_reset_sync #(
      .STAGES(2)
  ) u_wr_reset (
      .clk        (wr_clk),
      .rst_async_n(wr_reset_request_n),
      .rst_sync_n (wr_rst_n)
  );

  mts_reset_sync #(
      .STAGES(2)
  ) u_rd_reset (
      .clk        (rd_clk),
      .rst_async_n(rd_reset_request_n),
      .rst_sync_n (rd_rst_n)
  );

  mts_cdc_fifo #(
      .WIDTH     (Width),
      .DEPTH     (Depth),
      .NUM_EVENTS(1),
      .EVENT_W   (1),
      .MARK_MASK (MarkMask)
  ) u_dut (
      .wr_clk       (wr_clk),
      .wr_rst_n     (wr_rst_n),
      .wr_valid     (wr_valid),
      .wr_ready     (wr_ready),
      .wr_data      (wr_data),
      .wr_level     (wr_level),
      .wr_event     (1'b0),
      .wr_event_data(1'b0),
      .wr_link_up   (wr_link_up),
      .rd_clk       (rd_clk),
      .rd_rst_n     (rd_rst_n),
      .rd_valid     (rd_valid),
      .rd_ready     (rd_ready),
      .rd_data      (rd_data),
      .rd_level     (rd_level),
      .rd_marked    (rd_marked),
      .rd_event     (rd_event),
      .rd_event_data(rd_event_data),
      .rd_link_up   (rd_link_up)
  );

  // Both sides start in reset
  logic wr_started = 1'b0;
  logic rd_started = 1'b0;

  always_ff @(posedge wr_clk) wr_started <= 1'b1;
  always_ff @(posedge rd_clk) rd_started <= 1'b1;

  always_comb begin
    assume (wr_started || !wr_reset_request_n);
    assume (rd_started || !rd_reset_request_n);
  end

  // Every word written carries its number and whether it opens a session of the write link
  logic [NumberW-1:0] written = '0;
  logic               session_open = 1'b0;

  assign wr_data = {wr_mark, !session_open, written};

  always_ff @(posedge wr_clk) begin
    if (wr_rst_n && wr_valid && wr_ready) written <= written + 1'b1;
    if (!wr_rst_n || !wr_link_up) session_open <= 1'b0;
    else if (wr_valid && wr_ready) session_open <= 1'b1;
  end

  // Last word read
  logic               any_read = 1'b0;
  logic [NumberW-1:0] last_read = '0;
  logic [NumberW-1:0] read_number;
  logic               read_first;

  assign read_first  = rd_data[NumberW];
  assign read_number = rd_data[NumberW-1:0];

  always_ff @(posedge rd_clk) begin
    if (rd_rst_n && rd_valid && rd_ready) begin
      any_read  <= 1'b1;
      last_read <= read_number;
    end
  end

  logic reading;
  logic in_order;
  logic was_written;
  logic none_skipped;

  assign reading = rd_rst_n && rd_valid && rd_ready;
  assign in_order = !any_read || read_number > last_read;
  assign was_written = read_number < written;
  assign none_skipped = read_first || read_number == (any_read ? last_read + 1'b1 : '0);

  // Words leave in write order, each written once, and only a session ended by a reset loses
  // words, so a word read after a gap opens a later session
  assert property (@(posedge rd_clk) !reading || in_order);
  assert property (@(posedge rd_clk) !reading || was_written);
  assert property (@(posedge rd_clk) !reading || none_skipped);

  // Mark flag, against a copy of the marks by FIFO entry. Entries between the read pointer and
  // the write side's own pointer are unread, and those inside the read side's level are in hand.
  logic [Depth-1:0] entry_mark = '0;

  always_ff @(posedge wr_clk) begin
    if (wr_rst_n && wr_valid && wr_ready) entry_mark[u_dut.wr_pointer[AddrW-1:0]] <= wr_mark;
  end

  logic [LevelW-1:0] unread_count;
  logic              mark_unread;
  logic              mark_waiting;

  assign unread_count = u_dut.wr_pointer - u_dut.rd_pointer;

  always_comb begin
    mark_unread  = 1'b0;
    mark_waiting = 1'b0;
    for (int i = 0; i < Depth; i++) begin
      logic [AddrW-1:0] offset_bits;
      logic [LevelW-1:0] offset;
      offset_bits = AddrW'(i) - u_dut.rd_pointer[AddrW-1:0];
      offset = {1'b0, offset_bits};
      if (entry_mark[i] && offset < unread_count) mark_unread = 1'b1;
      if (entry_mark[i] && offset < rd_level && !(offset == '0 && rd_valid && rd_ready))
        mark_waiting = 1'b1;
    end
  end

  // Read cycles that followed a marked word waiting with the link up, a link down, and the
  // write side in reset
  logic       mark_due = 1'b0;
  logic       link_was_down = 1'b0;
  logic [2:0] wr_reset_cycles = '0;

  always_ff @(posedge rd_clk) begin
    mark_due <= rd_rst_n && rd_link_up && mark_waiting;
    link_was_down <= rd_rst_n && !rd_link_up;
    if (wr_rst_n) wr_reset_cycles <= '0;
    else if (wr_reset_cycles != '1) wr_reset_cycles <= wr_reset_cycles + 1'b1;
  end

  // The flag shows only unread marked words, shows a waiting one in the next read cycle, and is
  // clear in a read reset, after the link falls, and four read cycles into a write reset
  assert property (@(posedge rd_clk)
      !(rd_rst_n && wr_rst_n && rd_link_up && wr_link_up && rd_marked) || mark_unread);
  assert property (@(posedge rd_clk) !mark_due || !rd_rst_n || rd_marked);
  assert property (@(posedge rd_clk) rd_rst_n || !rd_marked);
  assert property (@(posedge rd_clk) !link_was_down || !rd_rst_n || !rd_marked);
  assert property (@(posedge rd_clk) wr_reset_cycles < 3'd4 || !rd_marked);

endmodule
