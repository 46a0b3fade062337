// Receive link cut while the record of the frame before still waits for admission
module tb_ingress_link_cut;
  import mts_pkg::*;

  localparam int unsigned Port = 0;
  localparam int unsigned Slots = 16;
  localparam int unsigned LookupLatency = 6;
  localparam int unsigned FrameBytes = 64;
  localparam int unsigned AddrW = CellW + $clog2(BusCellWords);

  // About as long as the core side of the receive crossing stays down after a short receive reset
  localparam int unsigned LinkDownCycles = 20;

  logic clk = 1'b0;
  always #1 clk = !clk;

  logic rst_n = 1'b1;
  logic rx_valid = 1'b0;
  logic rx_ready;
  rx_word_t rx_word = '0;
  logic rx_link_up = 1'b1;
  logic ts_valid = 1'b0;
  ts_capture_t ts = '0;
  logic [TcW-1:0] cfg_pcp_map[8];
  logic lk_req_valid;
  logic lk_req_ready = 1'b1;
  lookup_req_t lk_req;
  logic lk_rsp_valid = 1'b0;
  lookup_rsp_t lk_rsp = '0;
  logic alloc_req;
  logic alloc_first;
  logic alloc_ack = 1'b0;
  logic [CellW-1:0] alloc_cell = '0;
  logic bw_req;
  logic [AddrW-1:0] bw_addr;
  logic [63:0] bw_data;
  logic bw_ack;
  logic rec_valid;
  logic rec_ready = 1'b0;
  frame_rec_t rec;
  logic idle;

  initial for (int pcp = 0; pcp < 8; pcp++) cfg_pcp_map[pcp] = TcW'(pcp);

  mts_ingress #(
      .PORT      (Port),
      .BUF_LANES (BusBufLanes),
      .CELL_WORDS(BusCellWords)
  ) dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .rx_valid        (rx_valid),
      .rx_ready        (rx_ready),
      .rx_word         (rx_word),
      .rx_link_up      (rx_link_up),
      .ts_valid        (ts_valid),
      .ts              (ts),
      .cfg_enable      (1'b1),
      .cfg_default_tc  (TcW'(0)),
      .cfg_default_vid (VidW'(1)),
      .cfg_pcp_map     (cfg_pcp_map),
      .lk_req_valid    (lk_req_valid),
      .lk_req_ready    (lk_req_ready),
      .lk_req          (lk_req),
      .lk_rsp_valid    (lk_rsp_valid),
      .lk_rsp          (lk_rsp),
      .alloc_req       (alloc_req),
      .alloc_first     (alloc_first),
      .alloc_ack       (alloc_ack),
      .alloc_ok        (1'b1),
      .alloc_deny_quota(1'b0),
      .alloc_cell      (alloc_cell),
      .bw_req          (bw_req),
      .bw_addr         (bw_addr),
      .bw_data         (bw_data),
      .bw_ack          (bw_ack),
      .rec_valid       (rec_valid),
      .rec_ready       (rec_ready),
      .rec             (rec),
      .core_ready      (1'b1),
      .flush_active    (1'b0),
      .idle            (idle)
  );

  // Frame n goes to port n alone, so its record shows whose lookup answer it took
  function automatic logic [MaxPorts-1:0] mask_of(input int number);
    return MaxPorts'(1) << number;
  endfunction

  // Neighbour stubs: lookup after a fixed latency, a cell the cycle after each request, and one
  // buffer write slot in 16
  lookup_req_t lk_pipe[$];
  int lk_due[$];
  int cycle = 0;
  int slot = 0;

  always @(posedge clk) begin
    cycle++;
    if (rst_n && lk_req_valid && lk_req_ready) begin
      lk_pipe.push_back(lk_req);
      lk_due.push_back(cycle + LookupLatency);
    end
    lk_rsp_valid <= 1'b0;
    if (lk_pipe.size() > 0 && lk_due[0] <= cycle) begin
      automatic lookup_req_t request = lk_pipe.pop_front();
      void'(lk_due.pop_front());
      lk_rsp_valid <= 1'b1;
      lk_rsp <= '{port: request.port, hit: 1'b1, mask: request.da[7:0], default: '0};
    end
    alloc_ack <= alloc_req && !alloc_ack;
    if (alloc_req && !alloc_ack) alloc_cell <= alloc_cell + 1'b1;
    slot <= rst_n ? (slot + 1) % Slots : 0;
  end

  assign bw_ack = rst_n && bw_req && slot == 0;

  // Records as admission takes them
  frame_rec_t records[$];

  always @(posedge clk) if (rst_n && rec_valid && rec_ready) records.push_back(rec);

  // Start event of frame n, then its words up to word_end
  task automatic send(input int number, input int word_end);
    byte unsigned bytes[FrameBytes];
    foreach (bytes[index]) bytes[index] = 8'h00;
    bytes[0] = 8'h02;
    bytes[5] = mask_of(number);
    bytes[12] = 8'h08;
    ts_valid <= 1'b1;
    ts <= '{ptp: '0, res: ResStampW'(number)};
    @(posedge clk);
    ts_valid <= 1'b0;
    for (int word = 0; word <= word_end; word++) begin
      rx_word_t item = '0;
      item.first = word == 0;
      item.last = word == FrameBytes / 8 - 1;
      item.status = MacOk;
      item.bytes_m1 = 3'd7;
      for (int lane = 0; lane < 8; lane++) item.data[lane*8+:8] = bytes[8*word+lane];
      rx_valid <= 1'b1;
      rx_word  <= item;
      @(posedge clk);
      while (!rx_ready) @(posedge clk);
    end
    rx_valid <= 1'b0;
  endtask

  int errors = 0;

  task automatic check(input int index, input int number, input drop_reason_e drop,
                       input int length);
    if (index >= records.size()) begin
      $error("frame %0d: no record", number);
      errors++;
    end else if (records[index].drop !== drop || records[index].length !== LenW'(length) ||
                 (drop == DropNone && records[index].mask !== mask_of(number)) ||
                 (drop != DropNone && records[index].has_cells !== 1'b1)) begin
      $error("frame %0d: record drop %s, length %0d, mask %b, cells %0d", number,
             records[index].drop.name(), records[index].length, records[index].mask,
             records[index].ncells);
      errors++;
    end
  endtask

  // The reset falls after time 0, so a random start state is reset too
  initial begin
    #1 rst_n = 1'b0;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    repeat (5) @(posedge clk);

    // Frame 0 ends and its record waits, frame 1 is half received with its cell and lookup
    send(0, FrameBytes / 8 - 1);
    send(1, 3);
    repeat (10) @(posedge clk);

    // A receive reset shorter than the wait of frame 0's record
    rx_link_up <= 1'b0;
    repeat (LinkDownCycles) @(posedge clk);
    rx_link_up <= 1'b1;
    repeat (5) @(posedge clk);
    rec_ready <= 1'b1;

    send(2, FrameBytes / 8 - 1);
    repeat (500) @(posedge clk);

    // Frame 1 is cut as a receive error with no bytes, and frame 2 keeps its own lookup answer
    check(0, 0, DropNone, FrameBytes);
    check(1, 1, DropRxError, 0);
    check(2, 2, DropNone, FrameBytes);
    if (records.size() != 3) begin
      $error("%0d records, expected 3", records.size());
      errors++;
    end
    if (errors == 0) $display("TEST PASSED");
    else $fatal(1, "TEST FAILED: %0d errors", errors);
    $finish;
  end

endmodule
