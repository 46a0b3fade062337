// Control outputs of the switch checked known at every edge after their domain leaves reset
module mts_tb_known #(
    parameter int NUM_PORTS = 8,
    parameter bit XGMII = 1'b0
) (
    input logic clk,
    input logic rst_n,
    input logic [NUM_PORTS-1:0] tx_clk,
    input logic [NUM_PORTS-1:0] tx_rst_n,
    input logic pready,
    input logic pslverr,
    input logic irq,
    input logic [NUM_PORTS-1:0][7:0] gate_state,
    input logic [NUM_PORTS-1:0] gmii_tx_en,
    input logic [NUM_PORTS-1:0] gmii_tx_er,
    input logic [NUM_PORTS-1:0][7:0] xgmii_txc
);

  longint checked_core;
  longint checked_port[NUM_PORTS];
  logic core_out_of_reset = 1'b0;

  // A domain counts from the first edge after its reset is released. Its asynchronous reset
  // sets the outputs again whenever it is asserted, so the check holds through later resets.
  always @(posedge clk) begin
    if (rst_n) core_out_of_reset <= 1'b1;
    if (core_out_of_reset) begin
      checked_core++;
      if ($isunknown({pready, pslverr, irq, gate_state}))
        $error("unknown core output: pready %b pslverr %b irq %b gate_state %h", pready, pslverr,
               irq, gate_state);
    end
  end

  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_port
    logic out_of_reset = 1'b0;
    always @(posedge tx_clk[port]) begin
      if (tx_rst_n[port]) out_of_reset <= 1'b1;
      if (out_of_reset) begin
        checked_port[port]++;
        if (XGMII ? $isunknown(xgmii_txc[port]) : $isunknown({gmii_tx_en[port], gmii_tx_er[port]}))
          $error("unknown transmit control on port %0d: tx_en %b tx_er %b txc %h", port,
                 gmii_tx_en[port], gmii_tx_er[port], xgmii_txc[port]);
      end
    end
  end

  function automatic void report();
    longint port_edges = 0;
    foreach (checked_port[port]) port_edges += checked_port[port];
    $display("control outputs known for %0d core edges and %0d port edges", checked_core,
             port_edges);
  endfunction

endmodule
