// Queue manager under the selection of port 0, with two flips in a head between its commit and
// its take
module tb_queue_mgr_select_double;
  import mts_pkg::*;

  localparam int unsigned NumPorts = BusNumPorts;
  localparam int unsigned Class = 3;
  localparam int LengthBit = $bits(rtag_action_e);
  localparam int CellBit = LengthBit + LenW;

  logic clk = 1'b0;
  logic rst_n;

  always #1 clk = !clk;

  logic resv_valid;
  logic [TcW-1:0] resv_tc;
  logic [MaxPorts-1:0] resv_mask;
  /* verilator lint_off UNUSEDSIGNAL */
  logic [MaxPorts-1:0] resv_grant;
  logic [QueueCntW-1:0] queue_level[NumPorts][NumTc];
  logic inj_done;
  descriptor_t commit_desc;
  logic commit_discard;
  /* verilator lint_on UNUSEDSIGNAL */
  logic enq_valid;
  logic enq_ready;
  logic [PortW-1:0] enq_port;
  logic [TcW-1:0] enq_tc;
  descriptor_t enq_desc;
  logic head_valid[NumPorts][NumTc];
  descriptor_t head_desc[NumPorts][NumTc];
  logic deq_valid[NumPorts];
  logic [TcW-1:0] deq_tc[NumPorts];
  logic [QueueCntW-1:0] cfg_queue_limit[NumPorts][NumTc];
  logic flush_req;
  logic init_done;
  logic evt_ecc_single;
  logic evt_ecc_double;

  logic gate_open[NumTc];
  logic [TimeNsW-1:0] close_ns[NumTc];
  logic [TimeNsW-1:0] now_ns;
  logic commit;
  logic [TcW-1:0] commit_tc;

  mts_queue_mgr #(
      .NUM_PORTS  (NumPorts),
      .QUEUE_DEPTH(BusQueueDepth)
  ) dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .resv_valid     (resv_valid),
      .resv_tc        (resv_tc),
      .resv_mask      (resv_mask),
      .resv_grant     (resv_grant),
      .resv_ret_valid (1'b0),
      .resv_ret_tc    ('0),
      .resv_ret_mask  ('0),
      .enq_valid      (enq_valid),
      .enq_ready      (enq_ready),
      .enq_port       (enq_port),
      .enq_tc         (enq_tc),
      .enq_desc       (enq_desc),
      .head_valid     (head_valid),
      .head_desc      (head_desc),
      .deq_valid      (deq_valid),
      .deq_tc         (deq_tc),
      .cfg_queue_limit(cfg_queue_limit),
      .queue_level    (queue_level),
      .flush_active   (1'b0),
      .flush_clear    (1'b0),
      .flush_req      (flush_req),
      .init_done      (init_done),
      .evt_ecc_single (evt_ecc_single),
      .evt_ecc_double (evt_ecc_double),
      .inj_req        (1'b0),
      .inj_double     (1'b0),
      .inj_done       (inj_done)
  );

  mts_egress_select u_select (
      .clk                (clk),
      .rst_n              (rst_n),
      .head_valid         (head_valid[0]),
      .head_desc          (head_desc[0]),
      .gate_open          (gate_open),
      .close_ns           (close_ns),
      .next_hold_ns       ('1),
      .now_ns             (now_ns),
      .cfg_increment      ({16'h0, 32'd122_945, 16'h0}),
      .cfg_guard_ns       (16'd0),
      .cfg_path_latency_ns(16'd0),
      .class_stream       ('0),
      .class_blocked      ('0),
      .preempt_hold       (1'b0),
      .mm_cfg             ('0),
      .mm_status          ('0),
      .enable             (1'b1),
      .pre_enable         (1'b0),
      .hold_off           (1'b0),
      .link_up            (1'b1),
      .commit             (commit),
      .commit_stream      (),
      .commit_tc          (commit_tc),
      .commit_desc        (commit_desc),
      .commit_discard     (commit_discard)
  );

  // Gates always open and never closing
  always_comb begin
    for (int tc = 0; tc < int'(NumTc); tc++) begin
      gate_open[tc] = 1'b1;
      close_ns[tc]  = '1;
    end
    for (int port = 0; port < int'(NumPorts); port++) begin
      deq_valid[port] = port == 0 ? commit : 1'b0;
      deq_tc[port] = port == 0 ? commit_tc : '0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) now_ns <= '0;
    else now_ns <= now_ns + TimeNsW'(2);
  end

  int singles;
  int doubles;
  int flush_requests;
  int takes;

  // Counted after the reset only, since a random start state may hold events
  always @(posedge clk) begin
    if (!rst_n) begin
      singles = 0;
      doubles = 0;
      flush_requests = 0;
      takes = 0;
    end else begin
      if (evt_ecc_single) singles++;
      if (evt_ecc_double) doubles++;
      if (flush_req) flush_requests++;
      if (commit) takes++;
    end
  end

  initial begin
    #20000;
    $fatal(1, "watchdog: test did not finish");
  end

  initial begin
    descriptor_t desc;
    resv_valid = 1'b0;
    enq_valid  = 1'b0;
    for (int port = 0; port < int'(NumPorts); port++)
    for (int tc = 0; tc < int'(NumTc); tc++) cfg_queue_limit[port][tc] = QueueCntW'(BusQueueDepth);
    rst_n = 1'b0;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    wait (init_done);

    // One copy into the empty class 3 queue of port 0
    desc.head = CellW'(77);
    desc.length = LenW'(300);
    desc.rtag_action = rtag_action_e'(0);
    @(negedge clk);
    resv_valid = 1'b1;
    resv_tc = TcW'(Class);
    resv_mask = MaxPorts'(1);
    @(negedge clk);
    resv_valid = 1'b0;
    enq_valid = 1'b1;
    enq_port = '0;
    enq_tc = TcW'(Class);
    enq_desc = desc;
    while (!enq_ready) @(negedge clk);
    @(negedge clk);
    enq_valid = 1'b0;

    // Two flips in the cycle of the commit, before the take at its end
    while (!commit) @(negedge clk);
    dut.u_heads.flip_head_bit(Class, LengthBit);
    dut.u_heads.flip_head_bit(Class, CellBit);
    repeat (40) @(negedge clk);

    // The copy was chosen on a good head and is taken, so its take counts the uncorrectable word
    if (takes != 1 || singles != 0 || doubles != 1 || flush_requests == 0)
      $fatal(
          1,
          "takes %0d, corrected %0d, uncorrected %0d, flush requests %0d",
          takes,
          singles,
          doubles,
          flush_requests
      );
    $display("TEST PASSED");
    $finish;
  end
endmodule
