// Transmit MAC word, MAC merge types, the fixed latencies of the port-side units and the receive stamp depth
package mts_mac_pkg;

  // The port latencies are named here for the time base and the documents; not every build reads them.
  /* verilator lint_off UNUSEDPARAM */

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

  // MAC merge sublayer, IEEE 802.3 clause 99: start mPacket delimiters (SMD) and fragment counts
  typedef enum logic [2:0] {
    MpExpress = 3'd0,
    MpStart = 3'd1,
    MpContinue = 3'd2,
    MpVerify = 3'd3,
    MpRespond = 3'd4,
    MpUnknown = 3'd7
  } mpacket_e;

  // Edited frame word, merge sublayer to transmit MAC; the MAC appends the FCS or the mCRC. The
  // mPacket kind and the counts are read from the first word, mcrc from the last.
  typedef struct packed {
    logic first;
    logic last;
    logic aborted;
    logic [2:0] bytes_m1;
    logic [63:0] data;
    mpacket_e kind;
    logic [1:0] frame_count;
    logic [1:0] frag_count;
    logic mcrc;
  } mac_word_t;

  localparam logic [7:0] PreambleOctet = 8'h55;
  localparam logic [7:0] SmdExpress = 8'hD5;
  localparam logic [7:0] SmdVerify = 8'h07;
  localparam logic [7:0] SmdRespond = 8'h19;
  // Indexed by the frame count modulo 4; the fragment count octets use the same four values
  localparam logic [3:0][7:0] SmdStart = {8'hB3, 8'h7F, 8'h4C, 8'hE6};
  localparam logic [3:0][7:0] SmdContinue = {8'h2A, 8'h9E, 8'h52, 8'h61};
  localparam logic [3:0][7:0] FragCount = {8'hB3, 8'h7F, 8'h4C, 8'hE6};

  // The mCRC is the FCS of the octets so far with its last two octets on the line inverted
  localparam logic [31:0] McrcMask = 32'hFFFF_0000;

  // Seventh and eighth octets of an mPacket's preamble, low byte first: a preamble octet and the
  // SMD, or SMD-C and the fragment count for a continuation
  function automatic logic [15:0] smd_octets(input mpacket_e kind, input logic [1:0] frame_count,
                                             input logic [1:0] frag_count);
    unique case (kind)
      MpStart: return {SmdStart[frame_count], PreambleOctet};
      MpContinue: return {FragCount[frag_count], SmdContinue[frame_count]};
      MpVerify: return {SmdVerify, PreambleOctet};
      MpRespond: return {SmdRespond, PreambleOctet};
      default: return {SmdExpress, PreambleOctet};
    endcase
  endfunction

  // Frame octets in a non-final fragment are at least 64 (1 + addFragSize) - 4, and a cut leaves
  // at least 60 frame octets and the FCS behind it. Verify and respond mPackets carry 60 zeros.
  localparam int unsigned FragUnitBytes = 64;
  localparam int unsigned McrcBytes = 4;
  localparam int unsigned MinRemainderBytes = 60;
  localparam int unsigned VerifyDataBytes = 60;

  // Verify attempts before FAILED, and the verify time register's range in ms
  localparam int unsigned VerifyLimit = 3;
  localparam int unsigned VerifyTimeMinMs = 1;
  localparam int unsigned VerifyTimeMaxMs = 128;
  localparam int unsigned VerifyTimeResetMs = 10;
  localparam int unsigned VerifyTimeW = 8;

  // Verify state, as aMACMergeStatusVerify reports it
  typedef enum logic [2:0] {
    VerifyDisabled = 3'd0,
    VerifyInitial = 3'd1,
    VerifyVerifying = 3'd2,
    VerifySucceeded = 3'd3,
    VerifyFailed = 3'd4
  } verify_state_e;

  // MAC merge configuration of a port, core to port side
  typedef struct packed {
    logic p_enable;
    logic verify_disable;
    logic [VerifyTimeW-1:0] verify_time_ms;
    logic [1:0] add_frag_size;
  } mm_cfg_t;

  // MAC merge status of a port, port side to core. The active state and the addFragSize in force
  // change only between preemptible frames.
  typedef struct packed {
    verify_state_e verify_state;
    logic active;
    logic [1:0] frag_size;
  } mm_status_t;

  // Counter events of a port's MAC merge sublayer, one pulse each in the core domain
  typedef struct packed {
    logic frag_tx;
    logic frag_rx;
    logic assembly_ok;
    logic assembly_error;
    logic smd_error;
  } mm_count_t;

  /* verilator lint_on UNUSEDPARAM */

  // Receive MAC to MAC merge sublayer. Every word of an mPacket carries its delimiter and counts,
  // and the last word tells whether the CRC register ended on the FCS or on the mCRC residue.
  typedef struct packed {
    mpacket_e kind;
    logic [1:0] frame_count;
    logic [1:0] frag_count;
    logic frag_count_ok;
    logic fcs_ok;
    logic mcrc_ok;
  } mm_rx_side_t;

  typedef struct packed {
    mm_rx_side_t side;
    mts_pkg::rx_word_t word;
  } mac_rx_word_t;

  // CRC register after the frame octets so far and their mCRC, and the mask that turns the mCRC
  // octets (least significant first) back into the register before them
  localparam logic [31:0] McrcResidue = 32'h609D_321C;
  localparam logic [31:0] McrcRestoreMask = 32'h0000_FFFF;

endpackage
