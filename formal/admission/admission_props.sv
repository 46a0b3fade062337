// Admission proof harness: one tracked record is settled exactly once, with the drop reason of
// its step or with a reference count equal to the copies it enqueues, and no record is lost
module admission_props
  import mts_pkg::*;
#(
    parameter int unsigned NUM_PORTS = 3
) (
    input logic                       clk,
    input logic                       rst_n,
    input logic       [NUM_PORTS-1:0] rec_valid_in,
    input frame_rec_t [NUM_PORTS-1:0] rec_in,
    input logic       [ MaxPorts-1:0] resv_grant,
    input logic                       frer_req_ready,
    input logic                       frer_rsp_valid,
    input frer_rsp_t                  frer_rsp,
    input logic                       admit_ready,
    input logic                       free_ready,
    input logic                       enq_ready,
    input logic                       core_ready,
    input frame_rec_t                 tag_choice
);

  localparam logic [MaxPorts-1:0] PortsPresent = MaxPorts'((1 << NUM_PORTS) - 1);
  localparam int unsigned CountW = 5;

  // Reset once at the start; the tracked record is fixed during it
  logic reset_seen = 1'b0;
  frame_rec_t tag;

  always_ff @(posedge clk) begin
    reset_seen <= 1'b1;
    if (!reset_seen) tag <= tag_choice;
  end

  // Unit under proof, no flush
  logic                        rec_valid      [NUM_PORTS];
  logic                        rec_ready      [NUM_PORTS];
  frame_rec_t                  rec            [NUM_PORTS];
  logic                        resv_valid;
  logic         [     TcW-1:0] resv_tc;
  logic         [MaxPorts-1:0] resv_mask;
  logic                        resv_ret_valid;
  logic         [     TcW-1:0] resv_ret_tc;
  logic         [MaxPorts-1:0] resv_ret_mask;
  logic                        frer_req_valid;
  frer_req_t                   frer_req;
  logic                        admit_valid;
  logic         [   CellW-1:0] admit_head;
  frame_info_t                 admit_info;
  logic         [         3:0] admit_refcnt;
  logic                        free_valid;
  logic         [   CellW-1:0] free_head;
  logic         [   CellW-1:0] free_tail;
  logic         [CellCntW-1:0] free_ncells;
  logic         [   PortW-1:0] free_port;
  logic                        enq_valid;
  logic         [   PortW-1:0] enq_port;
  logic         [     TcW-1:0] enq_tc;
  descriptor_t                 enq_desc;
  logic                        evt_valid;
  admit_event_t                evt;
  logic         [     TcW-1:0] evt_tc;
  logic         [MaxPorts-1:0] evt_refused;
  logic                        idle;

  for (genvar port = 0; port < NUM_PORTS; port++) begin : gen_port
    assign rec_valid[port] = rec_valid_in[port];
    assign rec[port] = rec_in[port];
  end

  mts_admission #(
      .NUM_PORTS(NUM_PORTS)
  ) u_dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .rec_valid     (rec_valid),
      .rec_ready     (rec_ready),
      .rec           (rec),
      .resv_valid    (resv_valid),
      .resv_tc       (resv_tc),
      .resv_mask     (resv_mask),
      .resv_grant    (resv_grant),
      .resv_ret_valid(resv_ret_valid),
      .resv_ret_tc   (resv_ret_tc),
      .resv_ret_mask (resv_ret_mask),
      .frer_req_valid(frer_req_valid),
      .frer_req_ready(frer_req_ready),
      .frer_req      (frer_req),
      .frer_rsp_valid(frer_rsp_valid),
      .frer_rsp      (frer_rsp),
      .admit_valid   (admit_valid),
      .admit_ready   (admit_ready),
      .admit_head    (admit_head),
      .admit_info    (admit_info),
      .admit_refcnt  (admit_refcnt),
      .free_valid    (free_valid),
      .free_ready    (free_ready),
      .free_head     (free_head),
      .free_tail     (free_tail),
      .free_ncells   (free_ncells),
      .free_port     (free_port),
      .enq_valid     (enq_valid),
      .enq_ready     (enq_ready),
      .enq_port      (enq_port),
      .enq_tc        (enq_tc),
      .enq_desc      (enq_desc),
      .evt_valid     (evt_valid),
      .evt           (evt),
      .evt_tc        (evt_tc),
      .evt_refused   (evt_refused),
      .core_ready    (core_ready),
      .flush_active  (1'b0),
      .idle          (idle)
  );

  // Handshakes as seen at the ports
  logic [NUM_PORTS-1:0] taken;
  logic [NUM_PORTS-1:0] waiting;
  frame_rec_t [NUM_PORTS-1:0] held;
  logic take_any;
  logic tag_take;
  logic frer_asked;
  logic [CountW-1:0] frer_open;

  always_comb begin
    take_any = 1'b0;
    tag_take = 1'b0;
    for (int port = 0; port < int'(NUM_PORTS); port++) begin
      taken[port] = rec_valid[port] && rec_ready[port];
      take_any = take_any || taken[port];
      tag_take = tag_take || (taken[port] && rec_in[port] == tag);
    end
  end

  assign frer_asked = frer_req_valid && frer_req_ready;

  always_ff @(posedge clk) begin
    for (int port = 0; port < int'(NUM_PORTS); port++) begin
      waiting[port] <= rst_n && rec_valid[port] && !rec_ready[port];
      held[port] <= rec_in[port];
    end
  end

  // Records taken and events given, and FRER requests not yet answered
  logic [CountW-1:0] taken_count;
  logic [CountW-1:0] event_count;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      taken_count <= '0;
      event_count <= '0;
      frer_open   <= '0;
    end else begin
      taken_count <= taken_count + CountW'(take_any);
      event_count <= event_count + CountW'(evt_valid);
      frer_open   <= frer_open + CountW'(frer_asked) - CountW'(frer_rsp_valid);
    end
  end

  // Tracked record: its reservation, outputs and event
  typedef enum logic [1:0] {
    TagIdle,
    TagTaken,
    TagDone
  } tag_state_e;

  tag_state_e tag_state;
  logic [1:0] tag_age;
  logic [CountW-1:0] ahead;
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
  assign tag_event = tag_state == TagTaken && evt_valid && ahead == '0;
  assign tag_admit = admit_valid && admit_ready && admit_head == tag.head;
  assign tag_free = free_valid && free_ready && free_head == tag.head;
  assign tag_enq = enq_valid && enq_ready && enq_desc.head == tag.head;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tag_state <= TagIdle;
      tag_age <= '0;
      ahead <= '0;
      grant <= '0;
      admitted <= 1'b0;
      freed <= 1'b0;
      refcnt <= '0;
      enqueued <= '0;
    end else begin
      if (tag_take) begin
        tag_state <= TagTaken;
        tag_age <= 2'd1;
        ahead <= taken_count - event_count - CountW'(evt_valid);
      end else if (tag_state == TagTaken) begin
        if (tag_age != 2'd3) tag_age <= tag_age + 2'd1;
        if (tag_age == 2'd2) grant <= resv_grant & ask;
        if (evt_valid) begin
          if (ahead == '0) tag_state <= TagDone;
          else ahead <= ahead - 1'b1;
        end
      end
      if (tag_admit) begin
        admitted <= 1'b1;
        refcnt   <= admit_refcnt;
      end
      if (tag_free) freed <= 1'b1;
      if (tag_enq) enqueued[enq_port] <= 1'b1;
    end
  end

  // Environment: reset first, no flush, every record names its own port and is held until
  // taken, the tracked record is taken at most once and no other record holds its head cell
  // or its sequence number, and FRER answers only what it was asked, in order. The fields that the unit only passes on to the
  // frame info are held at zero, because they steer nothing and cost solver time.
  always_comb begin
    assume (reset_seen ? rst_n : !rst_n);
    for (int port = 0; port < int'(NUM_PORTS); port++) begin
      assume (rec_in[port].port == PortW'(port));
      assume (rec_in[port].head == tag.head || rec_in[port].seq != tag.seq);
      assume (rec_in[port].ctag == 1'b0 &&
              rec_in[port].ptp_kind == PtpNone && rec_in[port].corr_offset == '0 &&
              rec_in[port].ptp_msg_type == '0 && rec_in[port].ptp_seq_id == '0 &&
              rec_in[port].res_stamp == '0);
      if (waiting[port]) assume (rec_valid[port] && rec_in[port] == held[port]);
      if (rec_valid[port] && rec_in[port].head == tag.head) assume (rec_in[port] == tag);
    end
    assume (!(tag_take && tag_state != TagIdle));
    assume (!frer_rsp_valid || frer_open != '0);
    assume (frer_open != '1);
    assume (taken_count - event_count != '1);
  end

  // The tracked record's FRER request, named by its sequence number, and its answer, named by
  // its place among the answers
  logic tag_asked;
  logic tag_answered;
  logic tag_discard;
  logic [CountW-1:0] answers_ahead;
  logic tag_ask;
  logic ask_ok;

  assign tag_ask = tag_state == TagTaken && frer_asked && frer_req.seq == tag.seq;
  assign ask_ok = !tag_ask || (!tag_asked && frer_req.stream == tag.stream &&
      frer_req.port == tag.port && frer_req.rtag_present == tag.rtag_present);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tag_asked <= 1'b0;
      tag_answered <= 1'b0;
      tag_discard <= 1'b0;
      answers_ahead <= '0;
    end else begin
      if (tag_ask) begin
        tag_asked <= 1'b1;
        answers_ahead <= frer_open - CountW'(frer_rsp_valid);
      end else if (tag_asked && !tag_answered && frer_rsp_valid) begin
        if (answers_ahead == '0) begin
          tag_answered <= 1'b1;
          tag_discard  <= frer_rsp.discard;
        end else begin
          answers_ahead <= answers_ahead - 1'b1;
        end
      end
    end
  end

  // Expected outcome, from the steps of the admission table
  drop_reason_e expected_drop;
  logic need_frer;

  assign need_frer = tag.stream_valid && grant != '0;

  always_comb begin
    if (tag.drop != DropNone) expected_drop = tag.drop;
    else if (grant == '0) expected_drop = DropNoDest;
    else if (need_frer && tag_discard) expected_drop = DropFrer;
    else expected_drop = DropNone;
  end

  logic checking;
  logic reserve_ok;
  logic admit_ok;
  logic enq_ok;
  logic free_ok;
  logic event_ok;
  logic copies_ok;
  logic count_ok;

  assign checking = reset_seen && rst_n;

  // The reservation asks for every port of the mask but the ingress one, in the next cycle
  assign reserve_ok = !(tag_state == TagTaken && tag_age == 2'd1) ||
      (resv_valid == (tag.drop == DropNone) && (!resv_valid || (resv_mask == ask && resv_tc == tag.tc)));

  // The count is written once, equal to the reserved copies, before the first enqueue
  assign admit_ok = !tag_admit || (tag_state == TagTaken && tag_age == 2'd3 && !admitted &&
      tag.drop == DropNone && grant != '0 && admit_refcnt == 4'($countones(
      grant
  )) && admit_info.length == tag.length && admit_info.port == tag.port &&
      admit_info.tail == tag.tail);

  // Each reserved copy once, after the count
  assign enq_ok = !tag_enq || (admitted && grant[enq_port] && !enqueued[enq_port] &&
      enq_tc == tag.tc && enq_desc.length == tag.length);

  // A dropped record frees its cells once
  assign free_ok = !tag_free || (tag_state == TagTaken && tag_age == 2'd3 && !admitted &&
      !freed && tag.has_cells && free_tail == tag.tail && free_ncells == tag.ncells &&
      free_port == tag.port);

  // One event, with the drop reason of its step, or admitted with every copy enqueued
  assign event_ok = !tag_event || (tag_age == 2'd3 && tag_asked == need_frer &&
      tag_answered == need_frer && evt.port == tag.port &&
      evt.length == tag.length && evt_tc == tag.tc && evt.drop == expected_drop &&
      evt_refused == (ask & ~grant));
  assign copies_ok = !tag_event || (evt.drop == DropNone ?
      admitted && enqueued == grant && evt.copies == grant &&
      refcnt == 4'($countones(
      enqueued
  )) : !admitted && enqueued == '0 && evt.copies == '0 && freed == tag.has_cells);

  // No event without a record, and none owed once the unit says it is idle (the last event
  // leaves in the first idle cycle)
  assign count_ok = taken_count - event_count <= CountW'(16) &&
      (!idle || taken_count == event_count + CountW'(evt_valid));

  assert property (@(posedge clk) !checking || reserve_ok);
  assert property (@(posedge clk) !checking || ask_ok);
  assert property (@(posedge clk) !checking || admit_ok);
  assert property (@(posedge clk) !checking || enq_ok);
  assert property (@(posedge clk) !checking || free_ok);
  assert property (@(posedge clk) !checking || event_ok);
  assert property (@(posedge clk) !checking || copies_ok);
  assert property (@(posedge clk) !checking || count_ok);

  // Reach: the tracked record admitted with two copies behind another record
  cover property (@(posedge clk) checking && tag_event && evt.drop == DropNone && $countones(
      grant
  ) == 2);

endmodule
