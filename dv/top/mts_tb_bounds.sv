// Probes of the egress latency and chain return bounds

// Fit checks of copies not yet on the line, per egress port
package mts_tb_latency_pkg;
  realtime checked[8][$];
  realtime worst;
  longint copies;
  longint unmatched;
  // Ports with frame preemption on, where an express frame may wait behind a preemptible one and
  // mPackets other than frames start on the line; the preemption tests check these themselves
  bit skip[8];

  function automatic void commit(int port, realtime check_time);
    checked[port].push_back(check_time);
  endfunction

  function automatic void clear(int port);
    checked[port].delete();
  endfunction
endpackage

// The port of a bound instance is the last generate index in its path
function automatic int mts_tb_path_index(string path);
  int index = -1;
  for (int i = 0; i < path.len(); i++) begin
    if (path[i] == "[") begin
      int value = 0;
      int j = i + 1;
      while (j < path.len() && path[j] >= "0" && path[j] <= "9") begin
        value = value * 10 + (path[j] - "0");
        j++;
      end
      if (j < path.len() && path[j] == "]" && j > i + 1) index = value;
    end
  end
  return index;
endfunction

// Bound into every transmission selection. The commit comes SELECT_LATENCY cycles after the
// check, and the check cycle starts one period before the edge that ends it.
module mts_tb_select_probe #(
    parameter int SELECT_LATENCY = 7
) (
    input logic clk,
    input logic rst_n,
    input logic commit,
    input logic commit_discard
);
  int port;
  realtime period;
  realtime last_edge;

  initial port = mts_tb_path_index($sformatf("%m"));

  always @(posedge clk) begin
    if (last_edge > 0) period = $realtime - last_edge;
    last_edge = $realtime;
    if (rst_n === 1'b1 && commit === 1'b1 && commit_discard !== 1'b1 && port >= 0)
      mts_tb_latency_pkg::commit(port, $realtime - (SELECT_LATENCY + 1) * period);
  end
endmodule

// Copies cut by a flush never reach the line, or reach it aborted after their fit check has been
// dropped here, so each flush event of a port forgets its open checks
module mts_tb_latency_flush #(
    parameter int NUM_PORTS = 8
) (
    input logic clk,
    input logic evt_tx_flush[NUM_PORTS],
    input logic evt_flush
);
  always @(posedge clk)
    for (int port = 0; port < NUM_PORTS; port++)
    if (evt_tx_flush[port] === 1'b1 || evt_flush === 1'b1) mts_tb_latency_pkg::clear(port);
endmodule

// EGRESS_LATENCY_MAX from the fit check of every copy sent to its first preamble byte on the line
// (the rising gmii_tx_en, or /S/ in lane 0). A copy can be checked while the copy ahead of it is
// still on the line, because the egress commits once the last word of that copy has left the
// buffer. Such a copy leaves back to back, so its time runs from the later of its check and the
// moment the line is free again, the end of the copy ahead plus the 12 idle bytes (two words on
// XGMII, which covers any /T/ lane). The worst time from the check itself is reported as well.
module mts_tb_egress_latency #(
    parameter int NUM_PORTS = 8,
    parameter bit XGMII = 1'b0,
    parameter realtime LIMIT = 512ns,
    parameter realtime LINE_GAP = 96ns
) (
    input logic clk,
    input logic rst_n,
    input logic [NUM_PORTS-1:0] tx_rst_n,
    input logic [NUM_PORTS-1:0] gmii_tx_en,
    input logic [NUM_PORTS-1:0][63:0] xgmii_txd,
    input logic [NUM_PORTS-1:0][7:0] xgmii_txc
);
  import mts_tb_latency_pkg::*;

  logic [NUM_PORTS-1:0] overdue;
  bit on_line[NUM_PORTS];
  realtime line_free[NUM_PORTS];
  realtime worst_waiting;
  longint waited;

  function automatic realtime later(realtime first, realtime second);
    return first > second ? first : second;
  endfunction

  function automatic void line_start(int port);
    realtime check;
    realtime latency;
    on_line[port] = 1;
    if (skip[port]) begin
      clear(port);
      return;
    end
    if (!checked[port].size()) begin
      unmatched++;
      return;
    end
    check = checked[port].pop_front();
    latency = $realtime - later(check, line_free[port]);
    copies++;
    if (check < line_free[port]) begin
      waited++;
      if ($realtime - check > worst_waiting) worst_waiting = $realtime - check;
    end
    if (latency > worst) worst = latency;
    if (latency > LIMIT)
      $error("port %0d: first preamble byte %0.1f ns after the fit check or the free line, EGRESS_LATENCY_MAX %0.0f ns",
             port, latency / 1ns, LIMIT / 1ns);
  endfunction

  function automatic void line_end(int port);
    on_line[port] = 0;
    line_free[port] = $realtime + LINE_GAP;
  endfunction

  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_port
    always @(posedge gmii_tx_en[port]) if (!XGMII && tx_rst_n[port]) line_start(port);
    always @(negedge gmii_tx_en[port]) if (!XGMII) line_end(port);

    always @(xgmii_txd[port] or xgmii_txc[port])
      if (XGMII && tx_rst_n[port]) begin
        if (xgmii_txc[port][0] === 1'b1 && xgmii_txd[port][7:0] === 8'hFB) line_start(port);
        else if (on_line[port])
          for (int lane = 0; lane < 8; lane++)
          if (xgmii_txc[port][lane] === 1'b1 && xgmii_txd[port][8*lane+:8] inside {8'hFD, 8'hFE, 8'h07})
            line_end(port);
      end

    always @(negedge tx_rst_n[port]) begin
      clear(port);
      on_line[port] = 0;
    end
  end

  always @(negedge rst_n) for (int port = 0; port < NUM_PORTS; port++) clear(port);

  // No copy may wait past the bound on a free line, whether or not it ever starts
  always @(posedge clk)
    for (int port = 0; port < NUM_PORTS; port++)
    overdue[port] <= !skip[port] && checked[port].size() != 0 && !on_line[port] &&
        $realtime - later(checked[port][0], line_free[port]) > LIMIT;

  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) overdue == '0)
  else $error("a copy waits over %0.0f ns on a free line, ports %b", LIMIT / 1ns, overdue);

  final begin
    $display("egress latency: worst %0.1f ns from fit check or free line to first preamble byte over %0d copies, EGRESS_LATENCY_MAX %0.0f ns",
             worst / 1ns, copies, LIMIT / 1ns);
    $display("egress latency: %0d copies checked while the line was busy, worst %0.1f ns from their check",
             waited, worst_waiting / 1ns);
  end
endmodule

// Chain returns of the frames of each ingress port, from the offer of the last release (or of the
// free of a dropped frame) to CELLS_USED of that port showing the cells back. A port is measured
// only while it allocates nothing, so every drop of its CELLS_USED is a return. The locals of the
// sampling block are automatic, because a static local runs its initializer only once.
package mts_tb_return_pkg;
  bit measuring;
  longint returns[8];
  longint worst[8];
  longint crowd[8];
  longint skipped[8];

  function automatic void report(int port);
    $display("chain returns of port %0d: %0d measured, longest %0d cycles with up to %0d admits and frees between, %0d not measured",
             port, returns[port], worst[port], crowd[port], skipped[port]);
  endfunction
endpackage

module mts_tb_return_probe
  import mts_pkg::*;
#(
    parameter int NUM_PORTS = 8
) (
    input logic               clk,
    input logic               rst_n,
    input logic               alloc_first [NUM_PORTS],
    input logic               alloc_ack   [NUM_PORTS],
    input logic               alloc_ok    [NUM_PORTS],
    input logic [  CellW-1:0] alloc_cell  [NUM_PORTS],
    input logic               admit_fire,
    input logic [  CellW-1:0] admit_head,
    input logic [        3:0] admit_refcnt,
    input logic               free_fire,
    input logic               free_offer,
    input logic [  CellW-1:0] free_head,
    input logic [CellCntW-1:0] free_ncells,
    input logic [  PortW-1:0] free_port,
    input logic               rel_valid   [NUM_PORTS],
    input logic               rel_ready   [NUM_PORTS],
    input logic [  CellW-1:0] rel_head    [NUM_PORTS],
    input logic [    CellW:0] cells_used  [NUM_PORTS],
    input logic               flush_active
);
  import mts_tb_return_pkg::*;

  typedef struct {
    longint offered;
    int cells;
    longint others;
  } return_t;

  longint cycle;
  int frame_cells[NumCells];
  int frame_port[NumCells];
  int copies_left[NumCells];
  int building_head[NUM_PORTS];
  longint offer_cycle[NUM_PORTS];
  longint free_offer_cycle;
  bit free_offered;
  bit rel_pending[NUM_PORTS];
  return_t pending[NUM_PORTS][$];
  int returned[NUM_PORTS];
  int used_before[NUM_PORTS];
  longint quiet_since[NUM_PORTS];
  longint traffic;

  function automatic void offer_return(int port, longint offered, int cells);
    if (!measuring) return;
    pending[port].push_back('{offered, cells, traffic});
  endfunction

  always @(posedge clk) begin
    cycle++;
    if (rst_n !== 1'b1 || flush_active === 1'b1) begin
      for (int port = 0; port < NUM_PORTS; port++) begin
        skipped[port] += pending[port].size();
        pending[port].delete();
        returned[port] = 0;
        rel_pending[port] = 0;
        if (rst_n === 1'b1) used_before[port] = int'(cells_used[port]);
      end
      free_offered = 0;
    end else begin
      // Chains built by allocation
      for (int port = 0; port < NUM_PORTS; port++)
      if (alloc_ack[port] === 1'b1 && alloc_ok[port] === 1'b1) begin
        automatic int allocated = int'(alloc_cell[port]);
        if (alloc_first[port] === 1'b1) begin
          building_head[port] = allocated;
          frame_cells[allocated] = 0;
          frame_port[allocated] = port;
        end
        frame_cells[building_head[port]]++;
        quiet_since[port] = cycle;
      end

      // Admits, releases and frees, each from the first cycle of its offer
      if (admit_fire === 1'b1) begin
        copies_left[admit_head] = int'(admit_refcnt);
        traffic++;
      end
      for (int port = 0; port < NUM_PORTS; port++) begin
        if (rel_valid[port] === 1'b1 && !rel_pending[port]) begin
          rel_pending[port] = 1;
          offer_cycle[port] = cycle;
        end
        if (rel_valid[port] === 1'b1 && rel_ready[port] === 1'b1) begin
          automatic int head = int'(rel_head[port]);
          rel_pending[port] = 0;
          if (--copies_left[head] == 0)
            offer_return(frame_port[head], offer_cycle[port], frame_cells[head]);
        end
      end
      if (free_offer === 1'b1 && !free_offered) begin
        free_offered = 1;
        free_offer_cycle = cycle;
      end
      if (free_fire === 1'b1) begin
        free_offered = 0;
        traffic++;
        offer_return(int'(free_port), free_offer_cycle, int'(free_ncells));
      end

      // Returns shown in CELLS_USED of ports that allocate nothing
      for (int port = 0; port < NUM_PORTS; port++) begin
        automatic int used = int'(cells_used[port]);
        if (cycle - quiet_since[port] < 8) begin
          skipped[port] += pending[port].size();
          pending[port].delete();
          returned[port] = 0;
        end else if (used < used_before[port]) begin
          returned[port] += used_before[port] - used;
        end
        while (pending[port].size() && returned[port] >= pending[port][0].cells) begin
          automatic longint took = cycle - pending[port][0].offered;
          automatic longint between = traffic - pending[port][0].others;
          returned[port] -= pending[port][0].cells;
          returns[port]++;
          if (took > worst[port]) worst[port] = took;
          if (between > crowd[port]) crowd[port] = between;
          void'(pending[port].pop_front());
        end
        if (!pending[port].size()) returned[port] = 0;
        used_before[port] = used;
      end
    end
  end
endmodule
