// Cell manager proof harness: frames built, dropped, admitted and released back to back by a
// small environment, with one tracked cell and the reference count of every admitted frame
module cell_mgr_props
  import mts_pkg::*;
(
    input logic             clk,
    input logic             rst_n,
    input logic [CellW-1:0] tracked_choice,
    input logic             ask,
    input logic             end_frame,
    input logic             admit,
    input logic [      3:0] refcnt_choice,
    input logic             release_pick,
    input logic             release_go
);

  localparam int unsigned CellBytesLog2 = 6;
  localparam int unsigned Slots = 2;
  localparam int unsigned ZeroBound = 6;

  // Reset once at the start; the tracked cell is fixed during it
  logic reset_seen = 1'b0;
  logic [CellW-1:0] tracked;

  always_ff @(posedge clk) begin
    reset_seen <= 1'b1;
    if (!reset_seen) tracked <= tracked_choice;
  end

  // Unit under proof, one port
  logic                    alloc_req       [1];
  logic                    alloc_first     [1];
  mm_stream_e              alloc_stream    [1];
  logic                    alloc_ack       [1];
  logic                    alloc_ok        [1];
  logic                    alloc_deny_quota[1];
  logic        [CellW-1:0] alloc_cell      [1];
  logic                    admit_valid;
  logic                    admit_ready;
  frame_info_t             admit_info;
  logic                    free_valid;
  logic                    free_ready;
  logic                    fi_ack          [1];
  logic                    fi_valid        [1];
  frame_info_t             fi_data         [1];
  logic                    lk_ack          [1];
  logic                    lk_valid        [1];
  logic        [CellW-1:0] lk_next         [1];
  logic                    rel_valid       [1];
  logic                    rel_ready       [1];
  logic        [CellW-1:0] rel_head        [1];
  logic        [  CellW:0] cfg_quota       [1];
  logic        [  CellW:0] cells_used      [1];
  logic        [  CellW:0] free_cells;
  logic                    flush_active;
  logic                    flush_clear;
  logic                    evt_flush;
  logic        [  CellW:0] evt_frames_lost;
  logic        [      2:0] evt_ecc_single;
  logic        [      2:0] evt_ecc_double;
  logic        [      2:0] inj_done;
  logic                    init_done;
  logic                    idle            [1];

  assign cfg_quota[0] = (CellW + 1)'(NumCells);
  assign idle[0] = 1'b1;

  // Environment state: the open frame, the ended frame and the admitted frames
  logic                           open;
  logic [   CellW-1:0]            open_head;
  logic [   CellW-1:0]            open_tail;
  logic [CellCntW-1:0]            open_count;
  logic                           asking;
  logic                           ended;
  logic [   CellW-1:0]            ended_head;
  logic [   CellW-1:0]            ended_tail;
  logic [CellCntW-1:0]            ended_count;
  logic                           ended_admit;
  logic [         3:0]            ended_refcnt;
  logic [   Slots-1:0]            held;
  logic [   Slots-1:0][CellW-1:0] held_head;
  logic [   Slots-1:0][      3:0] held_left;
  logic [   Slots-1:0][      3:0] held_wait;
  logic                           releasing;
  logic                           release_slot;
  logic                           free_slot;
  logic                           slot_open;
  logic                           granted;
  logic                           admit_fire;
  logic                           free_fire;
  logic                           release_fire;
  logic                           zero;
  logic [   CellW-1:0]            zero_head;
  logic                           frame_end;
  logic [   Slots-1:0][      3:0] left_now;
  logic                           env_empty;

  assign granted = alloc_ack[0] && alloc_ok[0];
  assign frame_end = open && end_frame && !asking && !ended && !granted;
  assign admit_fire = admit_valid && admit_ready;
  assign free_fire = free_valid && free_ready;
  assign release_fire = rel_valid[0] && rel_ready[0];
  assign slot_open = !held[0] || !held[1];
  assign free_slot = held[0];

  // The cell manager's own decision that a frame's last copy has gone
  assign zero = u_dut.frame_zero;
  assign zero_head = u_dut.zero_head;

  assign alloc_req[0] = asking;
  assign alloc_first[0] = !open;
  assign alloc_stream[0] = StreamExpress;

  assign admit_valid = ended && ended_admit && slot_open;
  assign free_valid = ended && !ended_admit;

  always_comb begin
    admit_info = '0;
    admit_info.length = LenW'(ended_count) << CellBytesLog2;
    admit_info.tail = ended_tail;
    admit_info.port = '0;
  end

  assign rel_valid[0] = releasing;
  assign rel_head[0]  = held_head[release_slot];

  mts_cell_mgr #(
      .NUM_PORTS (1),
      .BUF_LANES (1),
      .CELL_WORDS(8)
  ) u_dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .alloc_req       (alloc_req),
      .alloc_first     (alloc_first),
      .alloc_stream    (alloc_stream),
      .alloc_ack       (alloc_ack),
      .alloc_ok        (alloc_ok),
      .alloc_deny_quota(alloc_deny_quota),
      .alloc_cell      (alloc_cell),
      .admit_valid     (admit_valid),
      .admit_ready     (admit_ready),
      .admit_head      (ended_head),
      .admit_info      (admit_info),
      .admit_refcnt    (ended_refcnt),
      .free_valid      (free_valid),
      .free_ready      (free_ready),
      .free_head       (ended_head),
      .free_tail       (ended_tail),
      .free_ncells     (ended_count),
      .free_port       ('0),
      .fi_req          ('{1'b0}),
      .fi_head         ('{'0}),
      .fi_ack          (fi_ack),
      .fi_valid        (fi_valid),
      .fi_data         (fi_data),
      .lk_req          ('{1'b0}),
      .lk_cell         ('{'0}),
      .lk_ack          (lk_ack),
      .lk_valid        (lk_valid),
      .lk_next         (lk_next),
      .rel_valid       (rel_valid),
      .rel_ready       (rel_ready),
      .rel_head        (rel_head),
      .cfg_quota       (cfg_quota),
      .cells_used      (cells_used),
      .free_cells      (free_cells),
      .flush_req_ext   (1'b0),
      .ingress_idle    (idle),
      .egress_idle     (idle),
      .admission_idle  (1'b1),
      .flush_active    (flush_active),
      .flush_clear     (flush_clear),
      .evt_flush       (evt_flush),
      .evt_frames_lost (evt_frames_lost),
      .evt_ecc_single  (evt_ecc_single),
      .evt_ecc_double  (evt_ecc_double),
      .inj_req         (3'b0),
      .inj_double      (3'b0),
      .inj_done        (inj_done),
      .init_done       (init_done)
  );

  // Ingress: request a cell, add it to the open frame, end the frame
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      asking <= 1'b0;
      open <= 1'b0;
      open_head <= '0;
      open_tail <= '0;
      open_count <= '0;
      ended <= 1'b0;
      ended_head <= '0;
      ended_tail <= '0;
      ended_count <= '0;
      ended_admit <= 1'b0;
      ended_refcnt <= '0;
    end else begin
      if (alloc_ack[0]) asking <= 1'b0;
      else if (ask && init_done && !(open && end_frame)) asking <= 1'b1;

      if (granted) begin
        open <= 1'b1;
        open_tail <= alloc_cell[0];
        open_count <= open ? open_count + 1'b1 : CellCntW'(1);
        if (!open) open_head <= alloc_cell[0];
      end else if (frame_end) begin
        open <= 1'b0;
        ended <= 1'b1;
        ended_head <= open_head;
        ended_tail <= open_tail;
        ended_count <= open_count;
        ended_admit <= admit;
        ended_refcnt <= refcnt_choice;
      end

      if (admit_fire || free_fire) ended <= 1'b0;
    end
  end

  // Egress: releases to admitted frames with copies left, a new one in the cycle after each
  // is taken, so copies of one frame can follow each other back to back
  always_comb begin
    for (int slot = 0; slot < int'(Slots); slot++)
    left_now[slot] = held_left[slot] - 4'(release_fire && release_slot == slot);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held <= '0;
      held_head <= '0;
      held_left <= '0;
      held_wait <= '0;
      releasing <= 1'b0;
      release_slot <= 1'b0;
    end else begin
      if (!releasing || release_fire) begin
        releasing <= release_go && held[release_pick] && left_now[release_pick] != '0;
        release_slot <= release_pick;
      end

      for (int slot = 0; slot < int'(Slots); slot++) begin
        if (release_fire && release_slot == slot) held_left[slot] <= held_left[slot] - 1'b1;
        if (held[slot] && held_left[slot] == '0 && held_wait[slot] != '1)
          held_wait[slot] <= held_wait[slot] + 1'b1;
        if (zero && held[slot] && held_head[slot] == zero_head) held[slot] <= 1'b0;
      end

      if (admit_fire) begin
        held[free_slot] <= 1'b1;
        held_head[free_slot] <= ended_head;
        held_left[free_slot] <= ended_refcnt;
        held_wait[free_slot] <= '0;
      end
    end
  end

  always_comb begin
    assume (reset_seen ? rst_n : !rst_n);
    assume (refcnt_choice != '0 && refcnt_choice <= 4'd3);
  end

  // Tracked cell: free, in the open frame, in the ended frame or in an admitted frame
  typedef enum logic [2:0] {
    CellFree,
    CellOpen,
    CellEnded,
    CellHeld0,
    CellHeld1
  } where_e;

  where_e where;
  logic   tracked_granted;
  logic   tracked_frame_zero;

  assign tracked_granted = granted && alloc_cell[0] == tracked;
  assign tracked_frame_zero = zero &&
      (where == CellHeld0 && held_head[0] == zero_head ||
       where == CellHeld1 && held_head[1] == zero_head);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) where <= CellFree;
    else begin
      unique case (where)
        CellFree: if (tracked_granted) where <= CellOpen;
        CellOpen: if (frame_end) where <= CellEnded;
        CellEnded:
        if (free_fire) where <= CellFree;
        else if (admit_fire) where <= free_slot ? CellHeld1 : CellHeld0;
        default: if (tracked_frame_zero) where <= CellFree;
      endcase
    end
  end

  logic checking;

  assign checking  = reset_seen && rst_n;
  assign env_empty = !open && !asking && !ended && held == '0;

  // No cell is lost: with no frame anywhere and the unit idle, every cell is free
  assert property (@(posedge clk) !checking || !init_done || !env_empty || !u_dut.own_idle ||
                   free_cells == (CellW + 1)'(NumCells));

  // A cell is given out only while it is in neither a live frame nor an ended one
  assert property (@(posedge clk) !checking || !tracked_granted || where == CellFree);

  // A frame's count reaches zero only after its last release, exactly once, and soon after
  for (genvar slot = 0; slot < Slots; slot++) begin : gen_slot
    logic frame_zero;

    assign frame_zero = zero && held[slot] && held_head[slot] == zero_head;

    assert property (@(posedge clk) !checking || !frame_zero || held_left[slot] == '0);
    assert property (@(posedge clk) !checking || !held[slot] || held_wait[slot] < 4'(ZeroBound));
  end

  assert property (@(posedge clk) !checking || !zero || held[0] && held_head[0] == zero_head ||
                   held[1] && held_head[1] == zero_head);

  cover property (@(posedge clk) checking && tracked_frame_zero);

  // Two copies of one frame taken in adjacent cycles, the second on a forwarded count
  logic fired_before;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) fired_before <= 1'b0;
    else fired_before <= release_fire;
  end

  cover property (@(posedge clk) checking && release_fire && fired_before);

endmodule
