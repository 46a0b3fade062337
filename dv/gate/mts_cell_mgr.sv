// Cell manager netlist behind the RTL port list, for the gate-level run
module mts_cell_mgr
  import mts_pkg::*;
#(
    parameter int unsigned NUM_PORTS  = BusNumPorts,
    parameter int unsigned BUF_LANES  = BusBufLanes,
    parameter int unsigned CELL_WORDS = BusCellWords
) (
    input logic clk,
    input logic rst_n,

    input  logic             alloc_req       [NUM_PORTS],
    input  logic             alloc_first     [NUM_PORTS],
    input  mm_stream_e       alloc_stream    [NUM_PORTS],
    output logic             alloc_ack       [NUM_PORTS],
    output logic             alloc_ok        [NUM_PORTS],
    output logic             alloc_deny_quota[NUM_PORTS],
    output logic [CellW-1:0] alloc_cell      [NUM_PORTS],

    input  logic                    admit_valid,
    output logic                    admit_ready,
    input  logic        [CellW-1:0] admit_head,
    input  frame_info_t             admit_info,
    input  logic        [      3:0] admit_refcnt,

    input  logic                free_valid,
    output logic                free_ready,
    input  logic [   CellW-1:0] free_head,
    input  logic [   CellW-1:0] free_tail,
    input  logic [CellCntW-1:0] free_ncells,
    input  logic [   PortW-1:0] free_port,

    input  logic                    fi_req   [NUM_PORTS],
    input  logic        [CellW-1:0] fi_head  [NUM_PORTS],
    output logic                    fi_ack   [NUM_PORTS],
    output logic                    fi_valid [NUM_PORTS],
    output frame_info_t             fi_data  [NUM_PORTS],
    input  logic                    lk_req   [NUM_PORTS],
    input  logic        [CellW-1:0] lk_cell  [NUM_PORTS],
    output logic                    lk_ack   [NUM_PORTS],
    output logic                    lk_valid [NUM_PORTS],
    output logic        [CellW-1:0] lk_next  [NUM_PORTS],
    input  logic                    rel_valid[NUM_PORTS],
    output logic                    rel_ready[NUM_PORTS],
    input  logic        [CellW-1:0] rel_head [NUM_PORTS],

    input  logic [CellW:0] cfg_quota [NUM_PORTS],
    output logic [CellW:0] cells_used[NUM_PORTS],
    output logic [CellW:0] free_cells,

    input  logic           flush_req_ext,
    input  logic           ingress_idle   [NUM_PORTS],
    input  logic           egress_idle    [NUM_PORTS],
    input  logic           admission_idle,
    output logic           flush_active,
    output logic           flush_clear,
    output logic           evt_flush,
    output logic [CellW:0] evt_frames_lost,

    output logic [2:0] evt_ecc_single,
    output logic [2:0] evt_ecc_double,
    input  logic [2:0] inj_req,
    input  logic [2:0] inj_double,
    output logic [2:0] inj_done,

    output logic init_done
);

  // Flattened arrays
  // The netlist holds an unpacked array as one vector with element 0 in
  // the high bits, which is the order of a left-to-right stream.
  logic [NUM_PORTS-1:0] alloc_req_bits, alloc_first_bits, alloc_ack_bits, alloc_ok_bits;
  logic [NUM_PORTS-1:0] alloc_deny_quota_bits;
  logic [NUM_PORTS-1:0] alloc_stream_bits;
  logic [NUM_PORTS*CellW-1:0] alloc_cell_bits;
  logic [NUM_PORTS-1:0] fi_req_bits, fi_ack_bits, fi_valid_bits;
  logic [NUM_PORTS*CellW-1:0] fi_head_bits;
  logic [NUM_PORTS*$bits(frame_info_t)-1:0] fi_data_bits;
  logic [NUM_PORTS-1:0] lk_req_bits, lk_ack_bits, lk_valid_bits;
  logic [NUM_PORTS*CellW-1:0] lk_cell_bits, lk_next_bits;
  logic [NUM_PORTS-1:0] rel_valid_bits, rel_ready_bits;
  logic [NUM_PORTS*CellW-1:0] rel_head_bits;
  logic [NUM_PORTS*(CellW+1)-1:0] cfg_quota_bits, cells_used_bits;
  logic [NUM_PORTS-1:0] ingress_idle_bits, egress_idle_bits;

  assign alloc_req_bits = {>>{alloc_req}};
  assign alloc_first_bits = {>>{alloc_first}};
  assign alloc_stream_bits = {>>{alloc_stream}};
  assign fi_req_bits = {>>{fi_req}};
  assign fi_head_bits = {>>{fi_head}};
  assign lk_req_bits = {>>{lk_req}};
  assign lk_cell_bits = {>>{lk_cell}};
  assign rel_valid_bits = {>>{rel_valid}};
  assign rel_head_bits = {>>{rel_head}};
  assign cfg_quota_bits = {>>{cfg_quota}};
  assign ingress_idle_bits = {>>{ingress_idle}};
  assign egress_idle_bits = {>>{egress_idle}};

  assign{>>{alloc_ack}} = alloc_ack_bits;
  assign{>>{alloc_ok}} = alloc_ok_bits;
  assign{>>{alloc_deny_quota}} = alloc_deny_quota_bits;
  assign{>>{alloc_cell}} = alloc_cell_bits;
  assign{>>{fi_ack}} = fi_ack_bits;
  assign{>>{fi_valid}} = fi_valid_bits;
  assign{>>{fi_data}} = fi_data_bits;
  assign{>>{lk_ack}} = lk_ack_bits;
  assign{>>{lk_valid}} = lk_valid_bits;
  assign{>>{lk_next}} = lk_next_bits;
  assign{>>{rel_ready}} = rel_ready_bits;
  assign{>>{cells_used}} = cells_used_bits;

  mts_cell_mgr_netlist u_netlist (
      .clk             (clk),
      .rst_n           (rst_n),
      .alloc_req       (alloc_req_bits),
      .alloc_first     (alloc_first_bits),
      .alloc_stream    (alloc_stream_bits),
      .alloc_ack       (alloc_ack_bits),
      .alloc_ok        (alloc_ok_bits),
      .alloc_deny_quota(alloc_deny_quota_bits),
      .alloc_cell      (alloc_cell_bits),
      .admit_valid     (admit_valid),
      .admit_ready     (admit_ready),
      .admit_head      (admit_head),
      .admit_info      (admit_info),
      .admit_refcnt    (admit_refcnt),
      .free_valid      (free_valid),
      .free_ready      (free_ready),
      .free_head       (free_head),
      .free_tail       (free_tail),
      .free_ncells     (free_ncells),
      .free_port       (free_port),
      .fi_req          (fi_req_bits),
      .fi_head         (fi_head_bits),
      .fi_ack          (fi_ack_bits),
      .fi_valid        (fi_valid_bits),
      .fi_data         (fi_data_bits),
      .lk_req          (lk_req_bits),
      .lk_cell         (lk_cell_bits),
      .lk_ack          (lk_ack_bits),
      .lk_valid        (lk_valid_bits),
      .lk_next         (lk_next_bits),
      .rel_valid       (rel_valid_bits),
      .rel_ready       (rel_ready_bits),
      .rel_head        (rel_head_bits),
      .cfg_quota       (cfg_quota_bits),
      .cells_used      (cells_used_bits),
      .free_cells      (free_cells),
      .flush_req_ext   (flush_req_ext),
      .ingress_idle    (ingress_idle_bits),
      .egress_idle     (egress_idle_bits),
      .admission_idle  (admission_idle),
      .flush_active    (flush_active),
      .flush_clear     (flush_clear),
      .evt_flush       (evt_flush),
      .evt_frames_lost (evt_frames_lost),
      .evt_ecc_single  (evt_ecc_single),
      .evt_ecc_double  (evt_ecc_double),
      .inj_req         (inj_req),
      .inj_double      (inj_double),
      .inj_done        (inj_done),
      .init_done       (init_done)
  );

  // Control outputs out of reset
  // Every control output must be known from the first edge after the
  // reset is released, although every register starts unknown.
  logic released;
  int unsigned checked_cycles;
  wire control_unknown = $isunknown(
      {
        alloc_ack_bits,
        alloc_ok_bits,
        alloc_deny_quota_bits,
        fi_ack_bits,
        fi_valid_bits,
        lk_ack_bits,
        lk_valid_bits,
        rel_ready_bits,
        cells_used_bits,
        free_cells,
        evt_frames_lost,
        admit_ready,
        free_ready,
        flush_active,
        flush_clear,
        evt_flush,
        evt_ecc_single,
        evt_ecc_double,
        inj_done,
        init_done
      }
  );

  initial begin
    released = 1'b0;
    checked_cycles = 0;
  end

  always @(posedge clk) begin
    if (rst_n === 1'b1) begin
      released <= 1'b1;
      if (released) begin
        checked_cycles <= checked_cycles + 1;
        if (control_unknown) $error("control output unknown after reset");
      end
    end else begin
      released <= 1'b0;
    end
  end

  final $display("gate check: control outputs known for %0d cycles after reset", checked_cycles);

endmodule
