// Admission of ended frames: the one place where a frame is settled and its copies queued.
// A record is taken from the lowest ready port, its queue slots are reserved in the queue manager,
// and it waits in an ordered queue for its FRER decision if it names a stream. The head of that
// queue is settled in order: drops free their cells, an admitted frame writes its frame info and
// reference count once and then enqueues one copy per cycle, and every frame reports one event.
// A flush drops a frame only before its FRER issue point, so the stream table never records a
// frame that the flush drops, and a frame past that point is queued whole during the flush.
// An admitted PTP event message pushes its receive timestamp along with that event.
module mts_admission
  import mts_pkg::*;
#(
    parameter int unsigned NUM_PORTS = BusNumPorts
) (
    input logic clk,
    /* verilator lint_off SYNCASYNCNET */
    // The assertions' disable iff reads the reset as well, never a flop.
    input logic rst_n,
    /* verilator lint_on SYNCASYNCNET */

    // Ended frames
    input  logic       rec_valid[NUM_PORTS],
    output logic       rec_ready[NUM_PORTS],
    input  frame_rec_t rec      [NUM_PORTS],

    // Queue slot reservation
    output logic                resv_valid,
    output logic [     TcW-1:0] resv_tc,
    output logic [MaxPorts-1:0] resv_mask,
    input  logic [MaxPorts-1:0] resv_grant,
    output logic                resv_ret_valid,
    output logic [     TcW-1:0] resv_ret_tc,
    output logic [MaxPorts-1:0] resv_ret_mask,

    // Stream recovery
    output logic      frer_req_valid,
    input  logic      frer_req_ready,
    output frer_req_t frer_req,
    input  logic      frer_rsp_valid,
    input  frer_rsp_t frer_rsp,

    // Frame info and reference count
    output logic                    admit_valid,
    input  logic                    admit_ready,
    output logic        [CellW-1:0] admit_head,
    output frame_info_t             admit_info,
    output logic        [      3:0] admit_refcnt,

    // Chain free of a dropped frame
    output logic                free_valid,
    input  logic                free_ready,
    output logic [   CellW-1:0] free_head,
    output logic [   CellW-1:0] free_tail,
    output logic [CellCntW-1:0] free_ncells,
    output logic [   PortW-1:0] free_port,

    // Enqueue
    output logic                    enq_valid,
    input  logic                    enq_ready,
    output logic        [PortW-1:0] enq_port,
    output logic        [  TcW-1:0] enq_tc,
    output descriptor_t             enq_desc,

    // Counter events; the class and the refused ports feed the queue drop counters
    output logic                        evt_valid,
    output admit_event_t                evt,
    output logic         [     TcW-1:0] evt_tc,
    output logic         [MaxPorts-1:0] evt_refused,

    // Receive timestamp FIFO push, one port at a time
    output logic                      rxts_valid[NUM_PORTS],
    output ts_entry_t                 rxts,
    output logic      [ResStampW-1:0] rxts_res,

    input  logic core_ready,
    input  logic flush_active,
    output logic idle
);

  localparam int unsigned PendDepth = 8;
  localparam int unsigned PendPtrW = $clog2(PendDepth);
  localparam int unsigned SettledDepth = 4;
  localparam int unsigned SettledPtrW = $clog2(SettledDepth);
  localparam int unsigned PortIdxW = NUM_PORTS > 1 ? $clog2(NUM_PORTS) : 1;
  localparam logic [MaxPorts-1:0] PortsPresent = MaxPorts'((1 << NUM_PORTS) - 1);

  // A frame waiting for its FRER decision
  typedef struct packed {
    frame_rec_t rec;
    logic [MaxPorts-1:0] grant;
    logic [MaxPorts-1:0] refused;
    logic need_frer;
  } pending_t;

  // A settled frame waiting for its free or its enqueues
  typedef struct packed {
    drop_reason_e drop;
    logic free;
    logic [PortW-1:0] port;
    logic [CellW-1:0] head;
    logic [CellW-1:0] tail;
    logic [CellCntW-1:0] ncells;
    logic [LenW-1:0] length;
    logic [TcW-1:0] tc;
    logic [MaxPorts-1:0] copies;
    logic [MaxPorts-1:0] refused;
    logic [MaxPorts-1:0][1:0] actions;
    logic ptp;
    ts_entry_t ts;
    logic [ResStampW-1:0] res_stamp;
  } settled_t;

  // Record intake, lowest port first
  logic s1_valid;
  frame_rec_t s1_rec;
  logic s2_valid;
  logic s2_resv;
  frame_rec_t s2_rec;
  logic [PendPtrW:0] pend_count;
  logic intake_room;
  logic take_any;
  logic [PortW-1:0] take_port;

  assign intake_room = 32'(s1_valid) + 32'(s2_valid) + 32'(pend_count) < PendDepth;

  always_comb begin
    take_any  = 1'b0;
    take_port = '0;
    for (int port = int'(NUM_PORTS) - 1; port >= 0; port--) begin
      if (rec_valid[port]) begin
        take_any  = 1'b1;
        take_port = PortW'(port);
      end
    end
    take_any = take_any && intake_room && core_ready;
    for (int port = 0; port < int'(NUM_PORTS); port++) begin
      rec_ready[port] = take_any && take_port == PortW'(port);
    end
  end

  // Reservation: a clean frame asks for every port of its mask
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s1_valid <= 1'b0;
      s2_valid <= 1'b0;
      s2_resv  <= 1'b0;
    end else begin
      s1_valid <= take_any;
      s2_valid <= s1_valid;
      s2_resv  <= resv_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (take_any) s1_rec <= rec[PortIdxW'(take_port)];
    s2_rec <= s1_rec;
  end

  assign resv_valid = s1_valid && s1_rec.drop == DropNone && !flush_active;
  assign resv_tc = s1_rec.tc;
  assign resv_mask = s1_rec.mask & PortsPresent & ~(MaxPorts'(1) << s1_rec.port);

  // Ordered queue of frames after reservation
  pending_t pend[PendDepth];
  logic [PendPtrW:0] pend_wr;
  logic [PendPtrW:0] pend_rd;
  logic [PendPtrW:0] pend_issue;
  logic frer_done[PendDepth];
  logic flush_stop[PendDepth];
  frer_rsp_t frer_result[PendDepth];
  logic pend_pop;
  logic issue_step;
  logic [MaxPorts-1:0] s2_grant;
  logic [MaxPorts-1:0] s2_asked;

  assign pend_count = pend_wr - pend_rd;
  assign s2_grant   = s2_resv ? resv_grant & s2_asked : '0;

  always_ff @(posedge clk) begin
    if (resv_valid) s2_asked <= resv_mask;
    else if (s1_valid) s2_asked <= '0;
  end

  always_ff @(posedge clk) begin
    if (s2_valid) begin
      pend[pend_wr[PendPtrW-1:0]].rec <= s2_rec;
      pend[pend_wr[PendPtrW-1:0]].grant <= s2_grant;
      pend[pend_wr[PendPtrW-1:0]].refused <= s2_asked & ~s2_grant;
      pend[pend_wr[PendPtrW-1:0]].need_frer <= s2_rec.stream_valid && |s2_grant;
    end
  end

  // FRER requests in queue order, answers matched through a list of the asking entries
  logic [PendPtrW-1:0] asked[PendDepth];
  logic [PendPtrW:0] asked_wr;
  logic [PendPtrW:0] asked_rd;
  /* verilator lint_off UNUSEDSIGNAL */
  // Only the stream, port and R-TAG fields of the record go to FRER.
  frame_rec_t issue_rec;
  /* verilator lint_on UNUSEDSIGNAL */
  logic issue_need;
  logic issue_held;
  logic issue_stop;

  // The issue point decides the flush. A frame that reaches it during a flush is dropped and
  // asks nothing, but a request already offered stays up until taken, as the handshake requires.
  assign issue_rec = pend[pend_issue[PendPtrW-1:0]].rec;
  assign issue_need = pend[pend_issue[PendPtrW-1:0]].need_frer;
  assign issue_stop = flush_active && !issue_held;
  assign frer_req_valid = pend_issue != pend_wr && issue_need && !issue_stop;
  assign frer_req.stream = issue_rec.stream;
  assign frer_req.port = issue_rec.port;
  assign frer_req.rtag_present = issue_rec.rtag_present;
  assign frer_req.seq = issue_rec.seq;
  assign issue_step = pend_issue != pend_wr && (!issue_need || issue_stop || frer_req_ready);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pend_wr <= '0;
      pend_rd <= '0;
      pend_issue <= '0;
      asked_wr <= '0;
      asked_rd <= '0;
      issue_held <= 1'b0;
      for (int entry = 0; entry < int'(PendDepth); entry++) begin
        frer_done[entry]  <= 1'b0;
        flush_stop[entry] <= 1'b0;
      end
    end else begin
      if (s2_valid) begin
        pend_wr <= pend_wr + 1'b1;
        frer_done[pend_wr[PendPtrW-1:0]] <= 1'b0;
      end
      if (issue_step) begin
        pend_issue <= pend_issue + 1'b1;
        flush_stop[pend_issue[PendPtrW-1:0]] <= issue_stop;
      end
      issue_held <= frer_req_valid && !frer_req_ready;
      if (frer_req_valid && frer_req_ready) begin
        asked_wr <= asked_wr + 1'b1;
      end
      if (frer_rsp_valid) begin
        asked_rd <= asked_rd + 1'b1;
        frer_done[asked[asked_rd[PendPtrW-1:0]]] <= 1'b1;
      end
      if (pend_pop) pend_rd <= pend_rd + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (frer_req_valid && frer_req_ready) asked[asked_wr[PendPtrW-1:0]] <= pend_issue[PendPtrW-1:0];
    if (frer_rsp_valid) frer_result[asked[asked_rd[PendPtrW-1:0]]] <= frer_rsp;
  end

  // Settle the head: drop reasons in their fixed order, then admit
  pending_t head;
  frer_rsp_t head_frer;
  logic head_stop;
  logic head_ready;
  logic settled_room;
  settled_t settle;
  logic settle_admit;
  logic settle_return;

  assign head = pend[pend_rd[PendPtrW-1:0]];
  assign head_frer = frer_result[pend_rd[PendPtrW-1:0]];
  assign head_stop = flush_stop[pend_rd[PendPtrW-1:0]];
  assign head_ready = pend_rd != pend_wr && pend_issue != pend_rd &&
      (!head.need_frer || head_stop || frer_done[pend_rd[PendPtrW-1:0]]);

  always_comb begin
    settle = '0;
    settle_admit = 1'b0;
    settle_return = 1'b0;
    settle.port = head.rec.port;
    settle.head = head.rec.head;
    settle.tail = head.rec.tail;
    settle.ncells = head.rec.ncells;
    settle.length = head.rec.length;
    settle.tc = head.rec.tc;
    settle.refused = head.refused;
    settle.ptp = head.rec.ptp_kind != PtpNone;
    settle.ts.msg_type = head.rec.ptp_msg_type;
    settle.ts.seq_id = head.rec.ptp_seq_id;
    settle.ts.stamp = head.rec.ptp_stamp;
    settle.res_stamp = head.rec.res_stamp;
    settle.free = head.rec.has_cells && !flush_active;
    if (head.rec.drop != DropNone) begin
      settle.drop = head.rec.drop;
    end else if (head_stop) begin
      settle.drop = DropFlush;
    end else if (head.grant == '0) begin
      settle.drop = DropNoDest;
    end else if (head.need_frer && head_frer.discard) begin
      settle.drop   = DropFrer;
      settle_return = 1'b1;
    end else begin
      settle.drop   = DropNone;
      settle.free   = 1'b0;
      settle.copies = head.grant;
      settle_admit  = 1'b1;
    end
    for (int port = 0; port < int'(MaxPorts); port++) begin
      settle.actions[port] = RtagKeep;
      if (head.need_frer && head_frer.rtag_mask[port] && !head.rec.rtag_present)
        settle.actions[port] = RtagInsert;
      if (head.need_frer && !head_frer.rtag_mask[port] && head.rec.rtag_present)
        settle.actions[port] = RtagStrip;
    end
  end

  // Frame info write, held until taken. A flush abandons the write but not the frame, because
  // the rebuild resets the frame info and count, and the clear removes every copy before a read.
  logic admit_hold;
  logic admit_complete;
  settled_t admit_entry;

  assign admit_complete = admit_hold && (admit_ready || flush_active);
  assign pend_pop = head_ready && settled_room && (!admit_hold || (admit_complete && settle_admit));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      admit_hold <= 1'b0;
      resv_ret_valid <= 1'b0;
    end else begin
      resv_ret_valid <= pend_pop && settle_return;
      if (pend_pop && settle_admit) admit_hold <= 1'b1;
      else if (admit_complete) admit_hold <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (pend_pop && settle_return) begin
      resv_ret_tc   <= head.rec.tc;
      resv_ret_mask <= head.grant;
    end
    if (pend_pop && settle_admit) begin
      admit_entry <= settle;
      admit_head <= head.rec.head;
      admit_refcnt <= 4'($countones(head.grant));
      admit_info.length <= head.rec.length;
      admit_info.tail <= head.rec.tail;
      admit_info.port <= head.rec.port;
      admit_info.ctag <= head.rec.ctag;
      admit_info.rtag_present <= head.rec.rtag_present;
      admit_info.seq <= head.need_frer ? head_frer.seq : head.rec.seq;
      admit_info.ptp_kind <= head.rec.ptp_kind;
      admit_info.corr_offset <= head.rec.corr_offset;
      admit_info.ptp_msg_type <= head.rec.ptp_msg_type;
      admit_info.ptp_seq_id <= head.rec.ptp_seq_id;
      admit_info.res_stamp <= head.rec.res_stamp;
    end
  end

  assign admit_valid = admit_hold && !flush_active;

  // Settled frames in order: drops go straight in, an admitted frame once its info is written
  settled_t settled[SettledDepth];
  logic [SettledPtrW:0] settled_wr;
  logic [SettledPtrW:0] settled_rd;
  logic settled_push;
  settled_t settled_in;
  logic settled_pop;

  always_comb begin
    settled_push = 1'b0;
    settled_in   = settle;
    if (admit_complete) begin
      settled_push = 1'b1;
      settled_in   = admit_entry;
    end else if (pend_pop && !settle_admit) begin
      settled_push = 1'b1;
    end
  end

  assign settled_room = settled_wr - settled_rd < (SettledPtrW + 1)'(SettledDepth - 1);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      settled_wr <= '0;
      settled_rd <= '0;
    end else begin
      if (settled_push) settled_wr <= settled_wr + 1'b1;
      if (settled_pop) settled_rd <= settled_rd + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (settled_push) settled[settled_wr[SettledPtrW-1:0]] <= settled_in;
  end

  // Free, enqueue and event of the oldest settled frame
  settled_t out;
  logic out_valid;
  logic out_started;
  logic [MaxPorts-1:0] remaining;
  logic [MaxPorts-1:0] enqueued;
  logic [MaxPorts-1:0] out_left;
  logic [MaxPorts-1:0] out_sent;
  logic [PortW-1:0] next_port;
  logic out_done;

  assign out = settled[settled_rd[SettledPtrW-1:0]];
  assign out_valid = settled_wr != settled_rd;
  assign out_left = out_started ? remaining : out.copies;
  assign out_sent = out_started ? enqueued : '0;

  always_comb begin
    next_port = '0;
    for (int port = int'(MaxPorts) - 1; port >= 0; port--) begin
      if (out_left[port]) next_port = PortW'(port);
    end
  end

  // An admitted frame enqueues during a flush as well. Its early copies can already be taken or
  // discarded, and the clear could not tell them from the copies still in their queues.
  assign free_valid = out_valid && out.drop != DropNone && out.free && !flush_active;
  assign enq_valid  = out_valid && out.drop == DropNone;

  always_comb begin
    out_done = 1'b0;
    if (out_valid) begin
      if (out.drop != DropNone) out_done = !free_valid || free_ready;
      else out_done = enq_ready && out_left == (MaxPorts'(1) << next_port);
    end
  end

  assign settled_pop = out_done;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_started <= 1'b0;
      remaining <= '0;
      enqueued <= '0;
    end else if (out_done) begin
      out_started <= 1'b0;
    end else if (enq_valid && enq_ready) begin
      out_started <= 1'b1;
      remaining <= out_left & ~(MaxPorts'(1) << next_port);
      enqueued <= out_sent | (MaxPorts'(1) << next_port);
    end
  end

  assign free_head = out.head;
  assign free_tail = out.tail;
  assign free_ncells = out.ncells;
  assign free_port = out.port;
  assign enq_port = next_port;
  assign enq_tc = out.tc;
  assign enq_desc.head = out.head;
  assign enq_desc.length = out.length;
  assign enq_desc.rtag_action = rtag_action_e'(out.actions[next_port]);

  // One event per frame as it leaves
  logic [MaxPorts-1:0] final_copies;

  always_comb begin
    final_copies = out_sent;
    if (enq_valid && enq_ready) final_copies[next_port] = 1'b1;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) evt_valid <= 1'b0;
    else evt_valid <= out_done;
  end

  always_ff @(posedge clk) begin
    if (out_done) begin
      evt.port <= out.port;
      evt.length <= out.length;
      evt.drop <= out.drop;
      evt.copies <= out.drop == DropNone ? final_copies : '0;
      evt_tc <= out.tc;
      evt_refused <= out.refused;
    end
  end

  // Receive timestamp of an admitted frame, also one whose enqueues end during a flush
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int port = 0; port < int'(NUM_PORTS); port++) rxts_valid[port] <= 1'b0;
    end else begin
      for (int port = 0; port < int'(NUM_PORTS); port++) begin
        rxts_valid[port] <= out_done && out.drop == DropNone && out.ptp &&
            out.port == PortW'(port);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (out_done) begin
      rxts <= out.ts;
      rxts_res <= out.res_stamp;
    end
  end

  assign idle = !s1_valid && !s2_valid && pend_rd == pend_wr && asked_rd == asked_wr &&
      !admit_hold && !out_valid;

`ifndef SYNTHESIS
  // Handshakes. The past records are kept at module level, because the simulator used for
  // coverage takes the past of a signal declared in a generate loop from its first instance.
  frame_rec_t rec_past[NUM_PORTS];

  always_ff @(posedge clk) rec_past <= rec;

  for (genvar port = 0; port < NUM_PORTS; port++) begin : gen_rec_check
    assert property (@(posedge clk) disable iff (!rst_n)
        rec_valid[port] && !rec_ready[port] |=> rec_valid[port] && rec[port] === rec_past[port]);
    assert property (@(posedge clk) disable iff (!rst_n)
        rec_valid[port] |-> rec[port].port == PortW'(port));
  end

  assert property (@(posedge clk) disable iff (!rst_n || flush_active)
      admit_valid && !admit_ready |=> admit_valid && $stable(
      {admit_head, admit_info, admit_refcnt}
  ));
  assert property (@(posedge clk) disable iff (!rst_n || flush_active)
      free_valid && !free_ready |=> free_valid && $stable(
      {free_head, free_tail, free_ncells, free_port}
  ));
  assert property (@(posedge clk) disable iff (!rst_n)
      enq_valid && !enq_ready |=> enq_valid && $stable(
      {enq_port, enq_tc, enq_desc}
  ));
  assert property (@(posedge clk) disable iff (!rst_n)
      frer_req_valid && !frer_req_ready |=> frer_req_valid && $stable(
      frer_req
  ));

  // No FRER request is first offered during a flush
  assert property (@(posedge clk) disable iff (!rst_n)
      frer_req_valid && flush_active |-> issue_held);

  // Queues never overflow, answers never come unasked
  assert property (@(posedge clk) disable iff (!rst_n) pend_count <= (PendPtrW + 1)'(PendDepth));
  assert property (@(posedge clk) disable iff (!rst_n) frer_rsp_valid |-> asked_rd != asked_wr);
  assert property (@(posedge clk) disable iff (!rst_n)
      settled_push |-> settled_wr - settled_rd < (SettledPtrW + 1)'(SettledDepth));

  // Reference count equals the copies enqueued, every copy in the granted set and none twice
  assert property (@(posedge clk) disable iff (!rst_n)
      admit_valid |-> admit_refcnt >= 4'd1 && admit_refcnt <= 4'(NUM_PORTS - 1));
  assert property (@(posedge clk) disable iff (!rst_n)
      out_done && out.drop == DropNone |-> final_copies == out.copies);
  assert property (@(posedge clk) disable iff (!rst_n)
      enq_valid |-> !out_sent[next_port] && out.copies[next_port]);
  assert property (@(posedge clk) disable iff (!rst_n)
      out_valid && out.drop == DropNone |-> out.copies != '0);

  // A receive timestamp goes with the event of an admitted frame
  for (genvar port = 0; port < NUM_PORTS; port++) begin : gen_rxts_check
    assert property (@(posedge clk) disable iff (!rst_n)
        rxts_valid[port] |-> evt_valid && evt.drop == DropNone && evt.port == PortW'(port));
  end
`endif

endmodule
