// Queue manager checks: one tracked descriptor per queue leaves at its position, corrected, used
// plus reserved stays within the queue limit, and every head from the enqueue is read back once
module mts_queue_mgr_sva
  import mts_pkg::*;
#(
    parameter  int unsigned NUM_PORTS   = 8,
    parameter  int unsigned QUEUE_DEPTH = 32,
    localparam int unsigned NUM_QUEUES  = NUM_PORTS * NumTc,
    localparam int unsigned PORT_W      = NUM_PORTS > 1 ? $clog2(NUM_PORTS) : 1
) (
    input logic                         clk,
    input logic                         rst_n,
    input logic                         flush_clear,
    input logic        [NUM_QUEUES-1:0] enq_hit,
    input logic        [NUM_QUEUES-1:0] deq_hit,
    input descriptor_t                  enq_desc,
    input descriptor_t                  head           [NUM_QUEUES],
    input logic        [NUM_QUEUES-1:0] head_double,
    input logic        [ QueueCntW-1:0] used           [NUM_QUEUES],
    input logic        [ QueueCntW-1:0] level          [NUM_QUEUES],
    input logic        [ QueueCntW-1:0] cfg_queue_limit[ NUM_PORTS][NumTc],
    input logic        [ NUM_PORTS-1:0] take_unread,
    input logic                         check_issue,
    input logic        [    PORT_W-1:0] check_port,
    input logic        [ NUM_PORTS-1:0] check_pending
);

  // A take of a head from the enqueue has its read-back issued within NUM_PORTS cycles, and an
  // issue always serves a port that owes one
  for (genvar port = 0; port < NUM_PORTS; port++) begin : gen_port
    logic issued;

    assign issued = check_issue && check_port == PORT_W'(port);

    assert property (@(posedge clk) disable iff (!rst_n)
                     take_unread[port] |=> ##[0:NUM_PORTS-1] issued)
    else $error("port %0d: read-back not issued in time", port);
  end

  assert property (@(posedge clk) disable iff (!rst_n) check_issue |-> check_pending[check_port])
  else $error("read-back issued for port %0d, which owes none", check_port);

  for (genvar queue = 0; queue < NUM_QUEUES; queue++) begin : gen_queue
    logic                        tracking;
    descriptor_t                 tracked;
    logic        [QueueCntW-1:0] ahead;
    logic        [QueueCntW-1:0] limit;
    logic                        limit_moved;

    assign limit = cfg_queue_limit[queue/NumTc][queue%NumTc] > QueueCntW'(QUEUE_DEPTH) ?
        QueueCntW'(QUEUE_DEPTH) : cfg_queue_limit[queue/NumTc][queue%NumTc];

    // A lowered limit may sit below the level until the queue drains
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) limit_moved <= 1'b0;
      else if (flush_clear) limit_moved <= 1'b0;
      else if (limit != $past(limit)) limit_moved <= 1'b1;
    end

    // Track the next descriptor enqueued while none is tracked
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        tracking <= 1'b0;
        tracked  <= '0;
        ahead    <= '0;
      end else if (flush_clear) begin
        tracking <= 1'b0;
      end else if (!tracking) begin
        if (enq_hit[queue]) begin
          tracking <= 1'b1;
          tracked  <= enq_desc;
          ahead    <= used[queue] - QueueCntW'(deq_hit[queue]);
        end
      end else if (deq_hit[queue]) begin
        if (ahead == '0) tracking <= 1'b0;
        else ahead <= ahead - 1'b1;
      end
    end

    // Leaves as the dequeue of its position, unless its head word is found uncorrectable at the
    // take, which then asks for a flush
    assert property (@(posedge clk) disable iff (!rst_n || flush_clear)
                     tracking && deq_hit[queue] && ahead == '0 && !head_double[queue] |->
                     head[queue] == tracked)
    else $error("queue %0d: descriptor %h left out of order as %h", queue, tracked, head[queue]);

    // Still held while tracked
    assert property (@(posedge clk) disable iff (!rst_n || flush_clear)
                     tracking |-> ahead < used[queue])
    else $error("queue %0d: descriptor %h lost", queue, tracked);

    // Used plus reserved within the limit
    assert property (@(posedge clk) disable iff (!rst_n || flush_clear)
                     !limit_moved && limit == $past(
        limit
    ) |-> level[queue] <= limit)
    else $error("queue %0d: used + reserved %0d over the limit %0d", queue, level[queue], limit);
  end

endmodule

bind mts_queue_mgr mts_queue_mgr_sva #(
    .NUM_PORTS  (NUM_PORTS),
    .QUEUE_DEPTH(QUEUE_DEPTH)
) u_queue_mgr_sva (
    .clk            (clk),
    .rst_n          (rst_n),
    .flush_clear    (flush_clear),
    .enq_hit        (enq_hit),
    .deq_hit        (deq_hit),
    .enq_desc       (enq_desc),
    .head           (head_fixed),
    .head_double    (head_double),
    .used           (used),
    .level          (level),
    .cfg_queue_limit(cfg_queue_limit),
    .take_unread    (take_unread),
    .check_issue    (check_issue),
    .check_port     (check_port),
    .check_pending  (check_pending)
);
