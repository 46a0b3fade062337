// Transmit MAC word, the fixed latencies of the port-side units and the receive stamp depth
package mts_mac_pkg;

  // The port latencies are named here for the time base and the documents; not every build reads them.
  /* verilator lint_off UNUSEDPARAM */

  // Edited frame word, editor to transmit MAC; the MAC appends the FCS
  typedef struct packed {
    logic first;
    logic last;
    logic aborted;
    logic [2:0] bytes_m1;
    logic [63:0] data;
  } mac_word_t;

  // Port clock cycles from the SFD on the receive pins to the start-of-frame event. XGMII counts
  // from the cycle carrying /S/, and a lane-4 start has its SFD 3.2 ns later than a lane-0 start.
  localparam int unsigned GmiiRxSfdToEvent = 2;
  localparam int unsigned XgmiiRxStartToEvent = 3;

  // Receive frames that can have raised their start event before the ingress takes their first
  // word: one for each word of the receive FIFO (RX_FIFO_DEPTH of mts_port, which must equal
  // RxFifoWords) and of the MAC's own two-word queue, one for a held tail or abort word, and the
  // frame the MAC is receiving.
  localparam int unsigned RxFifoWords = 8;
  localparam int unsigned RxStampDepth = RxFifoWords + 4;

  // Port clock cycles from the MAC's pull of a frame's first word to its SFD on the transmit pins
  localparam int unsigned GmiiTxPullToSfd = 8;
  localparam int unsigned XgmiiTxPullToSfd = 1;

  // Transmit editor path: the commit event is high one cycle after the commit, and the MAC pulls
  // the first word EditPathCycles cycles after the commit
  localparam int unsigned EditPathCycles = 16;
  localparam int unsigned StampRoundTripMax = 10;
  localparam int unsigned GmiiTxEventToSfd = EditPathCycles - 1 + GmiiTxPullToSfd;
  localparam int unsigned XgmiiTxEventToSfd = EditPathCycles - 1 + XgmiiTxPullToSfd;

  /* verilator lint_on UNUSEDPARAM */

endpackage
