// Cover points of the top-level tests, bound to the counter block's event inputs
module mts_tb_cover
  import mts_pkg::*;
  import mts_csr_pkg::*;
#(
    parameter int unsigned NUM_PORTS = BusNumPorts
) (
    input logic                       clk,
    input logic                       rst_n,
    input logic                       adm_evt_valid,
    input admit_event_t               adm_evt,
    input logic         [    TcW-1:0] adm_evt_tc,
    input logic                       evt_tx_link_down    [NUM_PORTS],
    input logic                       evt_tx_uncorrectable[NUM_PORTS],
    input logic                       evt_tx_flush        [NUM_PORTS],
    input logic                       evt_flush,
    input logic         [NumRams-1:0] evt_ecc_single,
    input logic         [NumRams-1:0] evt_ecc_double,
    input logic         [        1:0] evt_tmr_clock,
    input logic                       evt_tmr_gcl,
    input logic                       evt_tmr_gate        [NUM_PORTS]
);

  typedef enum int {
    SiteClock,
    SiteResidence,
    SiteGcl,
    SiteGate
  } tmr_site_e;

  typedef enum int {
    EgressLinkDown,
    EgressUncorrectable,
    EgressFlush
  } egress_drop_e;

  int port;
  int ram;
  bit double_error;
  tmr_site_e site;
  egress_drop_e egress_drop;

  // Admission drops by port and reason
  covergroup cg_admission_drop;
    cp_port: coverpoint adm_evt.port {bins port[] = {[0 : NUM_PORTS - 1]};}
    cp_reason: coverpoint adm_evt.drop {
      bins fcs = {DropFcs};
      bins rx_error = {DropRxError};
      bins runt = {DropRunt};
      bins oversize = {DropOversize};
      bins buffer_full = {DropBufferFull};
      bins quota = {DropQuota};
      bins no_destination = {DropNoDest};
      bins frer = {DropFrer};
      bins flush = {DropFlush};
    }
    port_reason: cross cp_port, cp_reason;
  endgroup

  // Copies dropped at the egress by port and reason
  covergroup cg_egress_drop;
    cp_port: coverpoint port {bins port[] = {[0 : NUM_PORTS - 1]};}
    cp_reason: coverpoint egress_drop {
      bins link_down = {EgressLinkDown};
      bins uncorrectable = {EgressUncorrectable};
      bins flush = {EgressFlush};
    }
    port_reason: cross cp_port, cp_reason;
  endgroup

  // Admitted frames by traffic class
  covergroup cg_admitted_class;
    cp_class: coverpoint adm_evt_tc {bins tc[] = {[0 : NumTc - 1]};}
  endgroup

  // Single and double errors in every protected RAM
  covergroup cg_ecc;
    cp_ram: coverpoint ram {
      bins buffer = {RamBuffer};
      bins link = {RamLink};
      bins frame_info = {RamFrameInfo};
      bins refcount = {RamRefcount};
      bins descriptor = {RamDescriptor};
      bins fdb = {RamFdb};
      bins stream = {RamStream};
    }
    cp_error: coverpoint double_error {bins single_bit = {0}; bins double_bit = {1};}
    ram_error: cross cp_ram, cp_error;
  endgroup

  // TMR corrections at every site
  covergroup cg_tmr;
    cp_site: coverpoint site {
      bins ptp_clock = {SiteClock}; bins residence_clock = {SiteResidence}; bins gcl = {SiteGcl};
    }
  endgroup

  covergroup cg_tmr_gate;
    cp_port: coverpoint port {bins port[] = {[0 : NUM_PORTS - 1]};}
  endgroup

  // Automatic flushes
  covergroup cg_flush;
    cp_flush: coverpoint evt_flush {bins started = {1};}
  endgroup

  cg_admission_drop admission_drops = new();
  cg_egress_drop egress_drops = new();
  cg_admitted_class admitted_classes = new();
  cg_ecc ecc_errors = new();
  cg_tmr tmr_corrections = new();
  cg_tmr_gate tmr_gate_corrections = new();
  cg_flush flushes = new();

  always @(posedge clk) begin
    if (rst_n) begin
      if (adm_evt_valid && adm_evt.drop != DropNone) admission_drops.sample();
      if (adm_evt_valid && adm_evt.drop == DropNone) admitted_classes.sample();
      if (evt_flush) flushes.sample();

      for (int index = 0; index < int'(NUM_PORTS); index++) begin
        port = index;
        if (evt_tx_link_down[index]) begin
          egress_drop = EgressLinkDown;
          egress_drops.sample();
        end
        if (evt_tx_uncorrectable[index]) begin
          egress_drop = EgressUncorrectable;
          egress_drops.sample();
        end
        if (evt_tx_flush[index]) begin
          egress_drop = EgressFlush;
          egress_drops.sample();
        end
        if (evt_tmr_gate[index]) tmr_gate_corrections.sample();
      end

      for (int index = 0; index < int'(NumRams); index++) begin
        ram = index;
        if (evt_ecc_single[index]) begin
          double_error = 1'b0;
          ecc_errors.sample();
        end
        if (evt_ecc_double[index]) begin
          double_error = 1'b1;
          ecc_errors.sample();
        end
      end

      if (evt_tmr_clock[0]) begin
        site = SiteClock;
        tmr_corrections.sample();
      end
      if (evt_tmr_clock[1]) begin
        site = SiteResidence;
        tmr_corrections.sample();
      end
      if (evt_tmr_gcl) begin
        site = SiteGcl;
        tmr_corrections.sample();
      end
    end
  end

endmodule
