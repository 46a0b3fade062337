// Ends of a frame under reception that meet: the receive link falling in the cycle the ingress
// takes the last word of a whole frame (scenario 0) or of a frame cut by a flush (scenario 1), and a
// flush-cut frame that its MAC then aborts for a full receive FIFO (scenario 2)
module tb_ingress_link_last #(
    parameter int SCENARIO = 0
);
  import mts_pkg::*;

  localparam int unsigned Port = 0;
  localparam int unsigned Slots = 16;
  localparam int unsigned LookupLatency = 6;
  localparam int unsigned FrameBytes = 64;
  localparam int unsigned AddrW = CellW + $clog2(BusCellWords);

  // About as long as the core side of the receive crossing stays down after a short receive reset
  localparam int unsigned LinkDownCycles = 20;
  localparam int unsigned StallCycles = 200;
  localparam int unsigned FlushCycles = 8;
  // The MAC's abort word stands in for the sixth word
  localparam int unsigned AbortWord = 5;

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
  logic rec_ready = 1'b1;
  frame_rec_t rec;
  logic idle;
  logic flush_active = 1'b0;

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
      .flush_active    (flush_active),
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

  int errors = 0;

  task automatic check(input int index, input int number, input drop_reason_e drop,
                       input int length);
    if (index >= records.size()) begin
      $error("frame %0d: no record", number);
      errors++;
    end else if (records[index].drop !== drop || records[index].length !== LenW'(length) ||
                 (drop == DropNone && records[index].mask !== mask_of(
            number
        )) || (drop != DropNone && records[index].has_cells !== 1'b1)) begin
      $error("frame %0d: record drop %s, length %0d, mask %b, cells %0d", number,
             records[index].drop.name(), records[index].length, records[index].mask,
             records[index].ncells);
      errors++;
    end
  endtask

  // Start event of frame n, then its words. A flush runs for a few cycles before word
  // flush_at_word is offered. With drop_at_last the link falls in the cycle in which the last word
  // is taken, and it is driven at the falling edge so the take sees it low. Word abort_at_word is
  // replaced by the abort word that the receive queue pushes when a word finds no room.
  task automatic send(input int number, input bit drop_at_last, input int flush_at_word,
                      input int abort_at_word);
    byte unsigned bytes[FrameBytes];
    int waited;
    foreach (bytes[index]) bytes[index] = 8'h00;
    bytes[0]  = 8'h02;
    bytes[5]  = mask_of(number);
    bytes[12] = 8'h08;
    ts_valid <= 1'b1;
    ts <= '{ptp: '0, res: ResStampW'(number)};
    @(posedge clk);
    ts_valid <= 1'b0;
    for (int word = 0; word < FrameBytes / 8; word++) begin
      rx_word_t item = '0;
      item.first = word == 0;
      item.last = word == FrameBytes / 8 - 1;
      item.status = MacOk;
      item.bytes_m1 = 3'd7;
      for (int lane = 0; lane < 8; lane++) item.data[lane*8+:8] = bytes[8*word+lane];
      if (word == abort_at_word)
        item = '{first: 1'b0, last: 1'b1, status: MacAborted, default: '0};
      if (flush_at_word == word) begin
        rx_valid <= 1'b0;
        flush_active <= 1'b1;
        repeat (FlushCycles) @(posedge clk);
        flush_active <= 1'b0;
      end
      rx_valid <= 1'b1;
      rx_word  <= item;
      waited = 0;
      @(negedge clk);
      while (!rx_ready && waited < StallCycles) begin
        @(negedge clk);
        waited++;
      end
      if (waited == StallCycles) begin
        $error("frame %0d word %0d: rx_ready low for %0d cycles", number, word, StallCycles);
        errors++;
        rx_valid <= 1'b0;
        return;
      end
      if (drop_at_last && item.last) rx_link_up = 1'b0;
      @(posedge clk);
      if (item.last) break;
    end
    rx_valid <= 1'b0;
  endtask

  // The reset falls after time 0, so a random start state is reset too
  initial begin
    #1 rst_n = 1'b0;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    repeat (5) @(posedge clk);

    // Frame 0, and frame 1 well after the link is back
    unique case (SCENARIO)
      0: send(0, 1'b1, -1, -1);
      1: send(0, 1'b1, 3, -1);
      default: send(0, 1'b0, 3, AbortWord);
    endcase
    repeat (LinkDownCycles) @(posedge clk);
    rx_link_up <= 1'b1;
    repeat (5) @(posedge clk);
    send(1, 1'b0, -1, -1);
    repeat (500) @(posedge clk);

    // A frame that ended on the line before the receive reset is whole: received (scenario 0), or
    // DROP_FLUSH with its whole length and no cells (scenario 1). A frame aborted for a full receive
    // FIFO adds nothing to RX_BYTES, and its abort word carries no frame byte (scenario 2).
    if (records.size() < 1) begin
      $error("frame 0: no record");
      errors++;
    end else if (SCENARIO == 0) begin
      check(0, 0, DropNone, FrameBytes);
    end else if (records[0].drop !== DropFlush || records[0].has_cells !== 1'b0 ||
                 records[0].length !== LenW'(SCENARIO == 1 ? FrameBytes : 0)) begin
      $error("frame 0: record drop %s, length %0d, cells %b, expected DROP_FLUSH, %0d, no cells",
             records[0].drop.name(), records[0].length, records[0].has_cells,
             SCENARIO == 1 ? FrameBytes : 0);
      errors++;
    end
    check(1, 1, DropNone, FrameBytes);
    if (records.size() != 2) begin
      $error("%0d records, expected 2", records.size());
      errors++;
    end
    if (errors == 0) $display("TEST PASSED");
    else $fatal(1, "TEST FAILED: %0d errors", errors);
    $finish;
  end

endmodule
