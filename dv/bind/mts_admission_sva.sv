// Admission checks: a tracked record is settled exactly once, with the drop reason of its step
// or with a reference count equal to the copies it enqueues, and no record is owed once idle
module mts_admission_sva
  import mts_pkg::*;
#(
    parameter int unsigned NUM_PORTS = 8
) (
    input logic                        clk,
    input logic                        rst_n,
    input logic                        rec_valid   [NUM_PORTS],
    input logic                        rec_ready   [NUM_PORTS],
    input frame_rec_t                  rec         [NUM_PORTS],
    input logic                        resv_valid,
    input logic         [     TcW-1:0] resv_tc,
    input logic         [MaxPorts-1:0] resv_mask,
    input logic         [MaxPorts-1:0] resv_grant,
    input logic                        admit_valid,
    input logic                        admit_ready,
    input logic         [   CellW-1:0] admit_head,
    input frame_info_t                 admit_info,
    input logic         [         3:0] admit_refcnt,
    input logic                        free_valid,
    input logic                        free_ready,
    input logic         [   CellW-1:0] free_head,
    input logic         [   CellW-1:0] free_tail,
    input logic         [CellCntW-1:0] free_ncells,
    input logic         [   PortW-1:0] free_port,
    input logic                        enq_valid,
    input logic                        enq_ready,
    input logic         [   PortW-1:0] enq_port,
    input logic         [     TcW-1:0] enq_tc,
    input descriptor_t                 enq_desc,
    input logic                        evt_valid,
    input admit_event_t                evt,
    input logic         [     TcW-1:0] evt_tc,
    input logic         [MaxPorts-1:0] evt_refused,
    input logic                        flush_active,
    input logic                        idle
);

  localparam logic [MaxPorts-1:0] PortsPresent = MaxPorts'((1 << NUM_PORTS) - 1);

  // Records taken and events given
  logic take_any;
  frame_rec_t take_rec;
  int unsigned taken_count;
  int unsigned event_count;

  always_comb begin
    take_any = 1'b0;
    take_rec = '0;
    for (int port = 0; port < int'(NUM_PORTS); port++) begin
      if (rec_valid[port] && rec_ready[port]) begin
        take_any = 1'b1;
        take_rec = rec[port];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      taken_count <= 0;
      event_count <= 0;
    end else begin
      taken_count <= taken_count + 32'(take_any);
      event_count <= event_count + 32'(evt_valid);
    end
  end

  // Tracked record: the next one taken while none is tracked, named by its head cell in the
  // admit, free and enqueue, and by its place in the order of events
  logic tracking;
  frame_rec_t tag;
  logic [1:0] tag_age;
  int unsigned ahead;
  logic flushed;
  logic [MaxPorts-1:0] ask;
  logic [MaxPorts-1:0] grant;
  logic admitted;
  logic freed;
  logic [3:0] refcnt;
  logic [MaxPorts-1:0] enqueued;
  logic tag_event;
  logic tag_admit;
  logic tag_free;
  logic tag_enq;

  assign ask = tag.drop == DropNone ? tag.mask & PortsPresent & ~(MaxPorts'(1) << tag.port) : '0;
  assign tag_event = tracking && evt_valid && ahead == 0;
  assign tag_admit = tracking && admit_valid && admit_ready && admit_head == tag.head;
  assign tag_free = tracking && free_valid && free_ready && free_head == tag.head;
  assign tag_enq = tracking && enq_valid && enq_ready && enq_desc.head == tag.head;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tracking <= 1'b0;
      tag_age  <= '0;
      flushed  <= 1'b0;
    end else if (!tracking || tag_event) begin
      tracking <= take_any;
      tag <= take_rec;
      tag_age <= 2'd1;
      ahead <= taken_count - event_count - 32'(evt_valid);
      flushed <= flush_active;
      grant <= '0;
      admitted <= 1'b0;
      freed <= 1'b0;
      enqueued <= '0;
    end else begin
      if (tag_age != 2'd3) tag_age <= tag_age + 2'd1;
      if (tag_age == 2'd2) grant <= resv_grant & ask;
      if (evt_valid) ahead <= ahead - 1;
      if (flush_active) flushed <= 1'b1;
      if (tag_admit) begin
        admitted <= 1'b1;
        refcnt   <= admit_refcnt;
      end
      if (tag_free) freed <= 1'b1;
      if (tag_enq) enqueued[enq_port] <= 1'b1;
    end
  end

  // Expected drop reason, from the steps of the admission table
  drop_reason_e expected_drop;

  always_comb begin
    if (tag.drop != DropNone) expected_drop = tag.drop;
    else if (grant == '0) expected_drop = DropNoDest;
    else if (evt.drop == DropFrer && tag.stream_valid) expected_drop = DropFrer;
    else expected_drop = DropNone;
  end

  // The reservation asks for every port of the mask but the ingress one, in the next cycle
  assert property (@(posedge clk) disable iff (!rst_n || flush_active)
                   tracking && !flushed && tag_age == 2'd1 |->
                   resv_valid == (tag.drop == DropNone) &&
                   (!resv_valid || (resv_mask == ask && resv_tc == tag.tc)))
  else $error("reservation of the record of head %0d", $sampled(tag.head));

  // The count is written once, equal to the reserved copies, before the first enqueue
  assert property (@(posedge clk) disable iff (!rst_n || flush_active)
                   tag_admit && !flushed |->
                   tag_age == 2'd3 && !admitted && grant != '0 &&
                   admit_refcnt == 4'($countones(
      grant
  )) && admit_info.length == tag.length && admit_info.port == tag.port &&
      admit_info.tail == tag.tail)
  else $error("admit of the record of head %0d", $sampled(tag.head));

  // Each reserved copy once, after the count
  assert property (@(posedge clk) disable iff (!rst_n || flush_active)
                   tag_enq && !flushed |->
                   admitted && grant[enq_port] && !enqueued[enq_port] && enq_tc == tag.tc &&
                   enq_desc.length == tag.length)
  else
    $error("enqueue to port %0d of the record of head %0d", $sampled(enq_port), $sampled(tag.head));

  // A dropped record frees its cells once
  assert property (@(posedge clk) disable iff (!rst_n)
                   tag_free |->
                   !admitted && !freed && tag.has_cells && free_tail == tag.tail &&
                   free_ncells == tag.ncells && free_port == tag.port)
  else $error("free of the record of head %0d", $sampled(tag.head));

  // One event per record, in the order taken, with the drop reason of its step, or admitted
  // with every copy enqueued and the count equal to the copies
  assert property (@(posedge clk) disable iff (!rst_n)
                   tag_event |-> evt.port == tag.port && evt.length == tag.length &&
                   evt_tc == tag.tc)
  else
    $error(
        "event of port %0d out of order, the record of head %0d was due",
        $sampled(
            evt.port
        ),
        $sampled(
            tag.head
        )
    );

  assert property (@(posedge clk) disable iff (!rst_n || flush_active)
                   tag_event && !flushed |->
                   evt.drop == expected_drop && evt_refused == (ask & ~grant) &&
                   (evt.drop == DropNone ?
                   admitted && enqueued == grant && evt.copies == grant &&
                   refcnt == 4'($countones(
      enqueued
  )) : !admitted && enqueued == '0 && evt.copies == '0 && freed == tag.has_cells))
  else
    $error(
        "outcome of the record of head %0d: drop %s", $sampled(tag.head), evt.drop.name()
    );

  // No event without a record, and none owed once the unit says it is idle (the last event
  // leaves in the first idle cycle)
  assert property (@(posedge clk) disable iff (!rst_n) event_count <= taken_count)
  else $error("more events than records");

  assert property (@(posedge clk) disable iff (!rst_n)
                   idle |-> taken_count == event_count + 32'(evt_valid))
  else $error("idle with %0d records not settled", $sampled(taken_count - event_count));

endmodule

bind mts_admission mts_admission_sva #(
    .NUM_PORTS(NUM_PORTS)
) u_admission_sva (
    .clk         (clk),
    .rst_n       (rst_n),
    .rec_valid   (rec_valid),
    .rec_ready   (rec_ready),
    .rec         (rec),
    .resv_valid  (resv_valid),
    .resv_tc     (resv_tc),
    .resv_mask   (resv_mask),
    .resv_grant  (resv_grant),
    .admit_valid (admit_valid),
    .admit_ready (admit_ready),
    .admit_head  (admit_head),
    .admit_info  (admit_info),
    .admit_refcnt(admit_refcnt),
    .free_valid  (free_valid),
    .free_ready  (free_ready),
    .free_head   (free_head),
    .free_tail   (free_tail),
    .free_ncells (free_ncells),
    .free_port   (free_port),
    .enq_valid   (enq_valid),
    .enq_ready   (enq_ready),
    .enq_port    (enq_port),
    .enq_tc      (enq_tc),
    .enq_desc    (enq_desc),
    .evt_valid   (evt_valid),
    .evt         (evt),
    .evt_tc      (evt_tc),
    .evt_refused (evt_refused),
    .flush_active(flush_active),
    .idle        (idle)
);
