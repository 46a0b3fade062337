// Shared sizes, encodings and unit-to-unit records of the mts switch
package mts_pkg;

  // Sizes of both variants and shared constants live here; each build uses only its own.
  /* verilator lint_off UNUSEDPARAM */

  // Fixed sizes, common to both variants
  localparam int unsigned MaxPorts = 8;
  localparam int unsigned PortW = 3;
  localparam int unsigned NumTc = 8;
  localparam int unsigned TcW = 3;
  localparam int unsigned NumCells = 1024;
  localparam int unsigned CellW = 10;
  localparam int unsigned LenW = 11;
  localparam int unsigned MaxCellsPerFrame = 32;
  localparam int unsigned CellCntW = 6;
  localparam int unsigned MacW = 48;
  localparam int unsigned VidW = 12;
  localparam int unsigned SeqW = 16;

  localparam int unsigned MinFrameBytes = 64;
  localparam int unsigned MaxRxFrameBytes = 2000;
  localparam int unsigned MaxTxFrameBytes = 2006;
  localparam int unsigned RtagBytes = 6;
  localparam int unsigned WireOverheadBytes = 20;

  localparam logic [15:0] EtherTypeCtag = 16'h8100;
  localparam logic [15:0] EtherTypeRtag = 16'hF1C1;
  localparam logic [15:0] EtherTypePtp = 16'h88F7;
  localparam logic [15:0] EtherTypeIpv4 = 16'h0800;
  localparam logic [15:0] UdpPortPtpEvent = 16'd319;

  // Tables
  localparam int unsigned FdbSets = 128;
  localparam int unsigned FdbSetW = 7;
  localparam int unsigned FdbWays = 4;
  localparam int unsigned NumStreams = 64;
  localparam int unsigned StreamW = 6;
  localparam int unsigned FrerHistory = 32;
  localparam int unsigned GclDepth = 64;
  localparam int unsigned GclIdxW = 6;

  // Queues: sized for the larger of the two variants
  localparam int unsigned MaxQueueDepth = 64;
  localparam int unsigned QueuePtrW = 6;
  localparam int unsigned QueueCntW = 7;
  localparam int unsigned MaxQueues = MaxPorts * NumTc;
  localparam int unsigned QueueW = 6;

  // Time: PTP time is 64 ns bits and 32 fraction bits; stamps keep 16 fraction bits
  localparam int unsigned TimeNsW = 64;
  localparam int unsigned TimeFracW = 32;
  localparam int unsigned StampFracW = 16;
  localparam int unsigned ResStampW = 48;

  // Frame preemption: the two streams of a port and the commit order between them
  localparam int unsigned NumStreamsPerPort = 2;
  localparam int unsigned CommitSeqW = 4;

  // Port rates: one byte on the wire in ns, 16 fraction bits, rounded up
  localparam logic [31:0] ByteTimeGmiiQ16 = 32'h0008_0000;
  localparam logic [31:0] ByteTimeXgmiiQ16 = 32'h0000_CCCD;

  // Variant sizes
  localparam int unsigned BusNumPorts = 8;
  localparam int unsigned BusBufLanes = 1;
  localparam int unsigned BusBufDepth = 8192;
  localparam int unsigned BusCellWords = 8;
  localparam int unsigned BusQueueDepth = 32;

  localparam int unsigned PayloadNumPorts = 4;
  localparam int unsigned PayloadBufLanes = 4;
  localparam int unsigned PayloadBufDepth = 4096;
  localparam int unsigned PayloadCellWords = 4;
  localparam int unsigned PayloadQueueDepth = 64;

  // Status of a received frame, given by the MAC on its last word
  typedef enum logic [2:0] {
    MacOk = 3'd0,
    MacFcsError = 3'd1,
    MacRxError = 3'd2,
    MacRunt = 3'd3,
    MacOversize = 3'd4,
    MacAborted = 3'd5
  } mac_status_e;

  // Drop reasons, also the index of the per-port drop counters
  typedef enum logic [3:0] {
    DropNone = 4'd0,
    DropFcs = 4'd1,
    DropRxError = 4'd2,
    DropRunt = 4'd3,
    DropOversize = 4'd4,
    DropBufferFull = 4'd5,
    DropQuota = 4'd6,
    DropNoDest = 4'd7,
    DropFrer = 4'd8,
    DropFlush = 4'd9,
    DropLinkDown = 4'd10,
    DropUncorrectable = 4'd11
  } drop_reason_e;

  localparam int unsigned NumDropReasons = 12;

  // Stream of a frame on a port with frame preemption
  typedef enum logic {
    StreamExpress = 1'b0,
    StreamPreemptible = 1'b1
  } mm_stream_e;

  // R-TAG handling of one copy at its egress port
  typedef enum logic [1:0] {
    RtagKeep   = 2'd0,
    RtagInsert = 2'd1,
    RtagStrip  = 2'd2
  } rtag_action_e;

  // PTP event message carriage
  typedef enum logic [1:0] {
    PtpNone = 2'd0,
    PtpL2   = 2'd1,
    PtpUdp  = 2'd2
  } ptp_kind_e;

  // Frame ends of the other stream of a port that came before a frame's end, modulo 16. At most
  // nine of them can be on their way to the core (a receive FIFO of eight words and the one held
  // by the MAC merge), so equal counts at both ends never alias.
  localparam int unsigned OtherEndsW = 4;

  // Receive FIFO word, MAC to core. A frame that ends right after its SFD still needs a last
  // word, so empty marks that word as holding no bytes and bytes_m1 is then 0. The MAC merge sets
  // other_ends on every last word and leaves it zero elsewhere.
  typedef struct packed {
    logic first;
    logic last;
    logic empty;
    mac_status_e status;
    logic [OtherEndsW-1:0] other_ends;
    logic [2:0] bytes_m1;
    logic [63:0] data;
  } rx_word_t;

  // Transmit FIFO word, core to editor. One metadata word leads every frame and carries the
  // residence stamp beside the metadata, so a copy never needs more FIFO words than line cycles.
  typedef struct packed {
    logic meta;
    logic last;
    logic bad;
    // Closing word of a copy cut by a flush. It holds no stored byte, and the editor ends the copy
    // with up to eight zero bytes in its place.
    logic cut;
    logic [2:0] bytes_m1;
    logic [63:0] data;
    logic [ResStampW-1:0] res_stamp;
  } tx_word_t;

  // Metadata of a frame in the data field of its metadata word
  typedef struct packed {
    logic spare;
    // Port-wide commit order across the express and preemptible streams, modulo 16
    logic [CommitSeqW-1:0] commit_seq;
    logic [LenW-1:0] length;
    rtag_action_e rtag_action;
    logic [SeqW-1:0] seq;
    logic ctag;
    logic rtag_present;
    ptp_kind_e ptp_kind;
    logic [5:0] corr_offset;
    logic [3:0] ptp_msg_type;
    logic [15:0] ptp_seq_id;
  } tx_meta_t;

  // Timestamps
  typedef struct packed {
    logic [TimeNsW-1:0] ns;
    logic [StampFracW-1:0] frac;
  } ptp_stamp_t;

  typedef struct packed {
    ptp_stamp_t ptp;
    logic [ResStampW-1:0] res;
  } ts_capture_t;

  // Timestamp FIFO entry, seen by software
  typedef struct packed {
    logic [3:0]  msg_type;
    logic [15:0] seq_id;
    ptp_stamp_t  stamp;
  } ts_entry_t;

  // Egress information the time base pairs with each transmit commit event
  typedef struct packed {
    logic is_ptp;
    logic [3:0] msg_type;
    logic [15:0] seq_id;
  } tx_ptp_info_t;

  // Lookup request and result
  typedef struct packed {
    logic [PortW-1:0] port;
    logic [MacW-1:0]  da;
    logic [VidW-1:0]  vid;
  } lookup_req_t;

  typedef struct packed {
    logic [PortW-1:0] port;
    logic hit;
    logic [MaxPorts-1:0] mask;
    logic stream_valid;
    logic [StreamW-1:0] stream;
  } lookup_rsp_t;

  // End-of-frame record, ingress to admission
  typedef struct packed {
    logic [PortW-1:0] port;
    drop_reason_e drop;
    logic has_cells;
    logic [CellW-1:0] head;
    logic [CellW-1:0] tail;
    logic [CellCntW-1:0] ncells;
    logic [LenW-1:0] length;
    logic [MaxPorts-1:0] mask;
    logic stream_valid;
    logic [StreamW-1:0] stream;
    logic [TcW-1:0] tc;
    logic ctag;
    logic rtag_present;
    logic [SeqW-1:0] seq;
    ptp_kind_e ptp_kind;
    logic [5:0] corr_offset;
    logic [3:0] ptp_msg_type;
    logic [15:0] ptp_seq_id;
    logic [ResStampW-1:0] res_stamp;
    ptp_stamp_t ptp_stamp;
  } frame_rec_t;

  // Frame info, stored at the head cell
  typedef struct packed {
    logic [LenW-1:0] length;
    logic [CellW-1:0] tail;
    logic [PortW-1:0] port;
    logic ctag;
    logic rtag_present;
    logic [SeqW-1:0] seq;
    ptp_kind_e ptp_kind;
    logic [5:0] corr_offset;
    logic [3:0] ptp_msg_type;
    logic [15:0] ptp_seq_id;
    logic [ResStampW-1:0] res_stamp;
  } frame_info_t;

  localparam int unsigned FrameInfoW = $bits(frame_info_t);

  // Descriptor of one copy in an egress queue
  typedef struct packed {
    logic [CellW-1:0] head;
    logic [LenW-1:0] length;
    rtag_action_e rtag_action;
  } descriptor_t;

  localparam int unsigned DescriptorW = $bits(descriptor_t);

  // Stream recovery request and decision, admission to FRER
  typedef struct packed {
    logic [StreamW-1:0] stream;
    logic [PortW-1:0] port;
    logic rtag_present;
    logic [SeqW-1:0] seq;
  } frer_req_t;

  typedef struct packed {
    logic discard;
    logic [SeqW-1:0] seq;
    logic [MaxPorts-1:0] rtag_mask;
  } frer_rsp_t;

  // Admission outcome reported once per ended frame
  typedef struct packed {
    logic [PortW-1:0] port;
    drop_reason_e drop;
    logic [LenW-1:0] length;
    logic [MaxPorts-1:0] copies;
  } admit_event_t;

  // Cells in a frame of a given length
  function automatic logic [CellCntW-1:0] cells_of_length(input logic [LenW-1:0] length,
                                                          input int unsigned cell_bytes_log2);
    logic [LenW:0] rounded;
    rounded = {1'b0, length} + ((LenW + 1)'(1) << cell_bytes_log2) - 1'b1;
    return CellCntW'(rounded >> cell_bytes_log2);
  endfunction

  // Bytes of a copy on the wire: preamble, SFD and gap included
  function automatic logic [LenW:0] wire_bytes(input logic [LenW-1:0] length,
                                               input rtag_action_e action);
    localparam logic [LenW:0] TagBytes = (LenW + 1)'(RtagBytes);
    localparam logic [LenW:0] MinBytes = (LenW + 1)'(MinFrameBytes);
    localparam logic [LenW:0] GapBytes = (LenW + 1)'(WireOverheadBytes);
    logic [LenW:0] edited;
    unique case (action)
      RtagInsert: edited = {1'b0, length} + TagBytes;
      RtagStrip: edited = {1'b0, length} - TagBytes;
      default: edited = {1'b0, length};
    endcase
    if (edited < MinBytes) edited = MinBytes;
    return edited + GapBytes;
  endfunction

  /* verilator lint_on UNUSEDPARAM */

endpackage
