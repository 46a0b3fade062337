// Register map, table commands and event records of the register block
package mts_csr_pkg;

  // The register map is listed whole, including bounds that only the testbench reads.
  /* verilator lint_off UNUSEDPARAM */

  import mts_pkg::*;

  // Identification
  localparam logic [31:0] IdValue = 32'h4D54_5300;
  localparam logic [15:0] VersionMajor = 16'd1;
  localparam logic [15:0] VersionMinor = 16'd0;

  // Read wait states of every register read
  localparam int unsigned ApbReadWait = 2;

  // Cycles from the first access cycle of a PTP_CMD write to the cycle it acts on
  localparam int unsigned PtpCmdLatency = 4;

  // From the list store's grant of an admin read to its pready
  localparam int unsigned GclAccessLatency = 8;

  // Blocks, by address
  localparam logic [15:0] BaseGlobal = 16'h0000;
  localparam logic [15:0] BasePtp = 16'h0100;
  localparam logic [15:0] BaseFdb = 16'h0200;
  localparam logic [15:0] BaseStream = 16'h0300;
  localparam logic [15:0] BaseTs = 16'h0500;
  localparam logic [15:0] BasePort = 16'h1000;
  localparam logic [15:0] BaseGcl = 16'h2000;
  localparam logic [15:0] BaseCounters = 16'h3000;
  localparam logic [15:0] BaseQueueDrops = 16'h4000;

  // Global registers
  localparam logic [7:0] RegId = 8'h00;
  localparam logic [7:0] RegVersion = 8'h04;
  localparam logic [7:0] RegVariant = 8'h08;
  localparam logic [7:0] RegCtrl = 8'h10;
  localparam logic [7:0] RegStatus = 8'h14;
  localparam logic [7:0] RegCmd = 8'h18;
  localparam logic [7:0] RegFreeCells = 8'h1C;
  localparam logic [7:0] RegIntStatus = 8'h20;
  localparam logic [7:0] RegIntMask = 8'h24;
  localparam logic [7:0] RegTsOverflow = 8'h28;
  localparam logic [7:0] RegFlushCount = 8'h30;
  localparam logic [7:0] RegFlushLost = 8'h34;
  localparam logic [7:0] RegTmrTime = 8'h38;
  localparam logic [7:0] RegTmrResidence = 8'h3C;
  localparam logic [7:0] RegTmrGcl = 8'h40;
  localparam logic [7:0] RegInjEcc = 8'h48;
  localparam logic [7:0] RegInjTmr = 8'h4C;
  localparam logic [7:0] RegEccFirst = 8'h80;
  localparam logic [7:0] RegEccLast = 8'hB4;

  // PTP clock registers
  localparam logic [7:0] RegIncNs = 8'h00;
  localparam logic [7:0] RegIncFrac = 8'h04;
  localparam logic [7:0] RegPtpCmd = 8'h08;
  localparam logic [7:0] RegSetNsHi = 8'h10;
  localparam logic [7:0] RegSetNsLo = 8'h14;
  localparam logic [7:0] RegSetFrac = 8'h18;
  localparam logic [7:0] RegAddNsHi = 8'h20;
  localparam logic [7:0] RegAddNsLo = 8'h24;
  localparam logic [7:0] RegAddFrac = 8'h28;
  localparam logic [7:0] RegSnapNsHi = 8'h30;
  localparam logic [7:0] RegSnapNsLo = 8'h34;
  localparam logic [7:0] RegSnapFrac = 8'h38;
  localparam logic [7:0] RegResNsHi = 8'h40;
  localparam logic [7:0] RegResNsLo = 8'h44;
  localparam logic [7:0] RegResFrac = 8'h48;

  // FDB access registers
  localparam logic [7:0] RegFdbKeyLo = 8'h00;
  localparam logic [7:0] RegFdbKeyHi = 8'h04;
  localparam logic [7:0] RegFdbData = 8'h08;
  localparam logic [7:0] RegFdbIndex = 8'h0C;
  localparam logic [7:0] RegFdbCmd = 8'h10;
  localparam logic [7:0] RegFdbStatus = 8'h14;

  // Stream table access registers
  localparam logic [7:0] RegStreamIndex = 8'h00;
  localparam logic [7:0] RegStreamCfg = 8'h04;
  localparam logic [7:0] RegStreamTimeout = 8'h08;
  localparam logic [7:0] RegStreamSeq = 8'h0C;
  localparam logic [7:0] RegStreamState = 8'h10;
  localparam logic [7:0] RegStreamHistory = 8'h14;
  localparam logic [7:0] RegStreamPassed = 8'h18;
  localparam logic [7:0] RegStreamDiscarded = 8'h1C;
  localparam logic [7:0] RegStreamOutOfOrder = 8'h20;
  localparam logic [7:0] RegStreamRogue = 8'h24;
  localparam logic [7:0] RegStreamResets = 8'h28;
  localparam logic [7:0] RegStreamCmd = 8'h2C;
  localparam logic [7:0] RegStreamStatus = 8'h30;

  // Timestamp FIFO registers, offsets within a FIFO's 0x20
  localparam logic [4:0] RegTsInfo = 5'h00;
  localparam logic [4:0] RegTsNsHi = 5'h04;
  localparam logic [4:0] RegTsNsLo = 5'h08;
  localparam logic [4:0] RegTsFrac = 5'h0C;
  localparam logic [4:0] RegTsResNs = 5'h10;

  // Port configuration registers, offsets within a port's 0x100
  localparam logic [7:0] RegPortCtrl = 8'h00;
  localparam logic [7:0] RegPortPcpMap = 8'h04;
  localparam logic [7:0] RegPortDefaultMask = 8'h08;
  localparam logic [7:0] RegPortQuota = 8'h0C;
  localparam logic [7:0] RegPortRxLatency = 8'h10;
  localparam logic [7:0] RegPortTxLatency = 8'h14;
  localparam logic [7:0] RegPortGuard = 8'h18;
  localparam logic [7:0] RegPortStatus = 8'h1C;
  localparam logic [7:0] RegPortQueueLimit = 8'h20;
  localparam logic [7:0] RegPortQueueLevel = 8'h40;
  localparam logic [7:0] RegMmCtrl = 8'h60;
  localparam logic [7:0] RegMmVerifyTime = 8'h64;
  localparam logic [7:0] RegMmClassPreempt = 8'h68;
  localparam logic [7:0] RegMmStatus = 8'h6C;
  localparam logic [7:0] RegMmHoldAdvance = 8'h70;
  localparam logic [7:0] RegMmReleaseAdvance = 8'h74;

  // Gate control list registers, offsets within a port's 0x100
  localparam logic [7:0] RegGclCtrl = 8'h00;
  localparam logic [7:0] RegGclCmd = 8'h04;
  localparam logic [7:0] RegGclStatus = 8'h08;
  localparam logic [7:0] RegGclOperState = 8'h0C;
  localparam logic [7:0] RegAdminBaseLo = 8'h10;
  localparam logic [7:0] RegAdminBaseHi = 8'h14;
  localparam logic [7:0] RegAdminCycle = 8'h18;
  localparam logic [7:0] RegAdminExtension = 8'h1C;
  localparam logic [7:0] RegAdminLength = 8'h20;
  localparam logic [7:0] RegAdminIndex = 8'h24;
  localparam logic [7:0] RegAdminGates = 8'h28;
  localparam logic [7:0] RegAdminInterval = 8'h2C;
  localparam logic [7:0] RegOperStartLo = 8'h30;
  localparam logic [7:0] RegOperStartHi = 8'h34;
  localparam logic [7:0] RegOperCycle = 8'h38;
  localparam logic [7:0] RegOperExtension = 8'h3C;
  localparam logic [7:0] RegOperLength = 8'h40;
  localparam logic [7:0] RegChangeTimeLo = 8'h44;
  localparam logic [7:0] RegChangeTimeHi = 8'h48;
  localparam logic [7:0] RegHoldState = 8'h4C;

  // Port counters: word index within a port's 0x100
  localparam int unsigned PortCounterWords = 22;
  localparam int unsigned CntRxFrames = 0;
  localparam int unsigned CntRxBytesLo = 1;
  localparam int unsigned CntRxBytesHi = 2;
  localparam int unsigned CntTxFrames = 3;
  localparam int unsigned CntDropFirst = 3;
  localparam int unsigned CntTmrGate = 15;

  // MAC merge counters of a port, from word CntMmFirst on in this order
  typedef enum int unsigned {
    MmFragTx = 0,
    MmFragRx = 1,
    MmAssemblyOk = 2,
    MmAssemblyError = 3,
    MmSmdError = 4,
    MmHold = 5
  } mm_counter_e;

  localparam int unsigned CntMmFirst = 16;
  localparam int unsigned NumMmCounters = 6;

  // Protected RAMs, in the order of the ECC counters and INJ_ECC.RAM
  typedef enum logic [2:0] {
    RamBuffer = 3'd0,
    RamLink = 3'd1,
    RamFrameInfo = 3'd2,
    RamRefcount = 3'd3,
    RamDescriptor = 3'd4,
    RamFdb = 3'd5,
    RamStream = 3'd6
  } ram_e;

  localparam int unsigned NumRams = 7;

  // Interrupt sources, bit positions in INT_STATUS
  typedef enum int unsigned {
    IntEccCorrected = 0,
    IntEccUncorrected = 1,
    IntFlushDone = 2,
    IntTmrCorrected = 3,
    IntGclRefused = 4,
    IntGclSwapped = 5,
    IntTsPushed = 6,
    IntTsOverflow = 7,
    IntFdbDone = 8,
    IntStreamDone = 9,
    IntPortChange = 10
  } int_source_e;

  localparam int unsigned NumIntSources = 11;

  // INJ_TMR targets
  typedef enum logic [1:0] {
    TmrTargetPtp = 2'd0,
    TmrTargetResidence = 2'd1,
    TmrTargetGate = 2'd2,
    TmrTargetGcl = 2'd3
  } tmr_target_e;

  // Stream table commands, as written to STREAM_CMD.OP
  typedef enum logic [1:0] {
    StreamNop   = 2'd0,
    StreamWrite = 2'd1,
    StreamRead  = 2'd2,
    StreamReset = 2'd3
  } stream_op_e;

  localparam int unsigned HistoryLenW = 6;
  localparam int unsigned StreamTimeoutW = 16;

  // Stream configuration, as in STREAM_CFG and STREAM_TIMEOUT
  typedef struct packed {
    logic gen_enable;
    logic rec_enable;
    logic match;
    logic [HistoryLenW-1:0] history_length;
    logic [MaxPorts-1:0] rtag_mask;
    logic [StreamTimeoutW-1:0] timeout;
  } stream_cfg_t;

  typedef struct packed {
    stream_op_e op;
    logic [StreamW-1:0] stream;
    stream_cfg_t cfg;
  } stream_cmd_t;

  // Answer to a command; READ fills every field, WRITE and RESET only finish
  typedef struct packed {
    logic double_error;
    stream_cfg_t cfg;
    logic [SeqW-1:0] gen_seq;
    logic [SeqW-1:0] recov_seq;
    logic take_any;
    logic [FrerHistory-1:0] history;
    logic [31:0] passed;
    logic [31:0] discarded;
    logic [31:0] out_of_order;
    logic [31:0] rogue;
    logic [31:0] resets;
  } stream_rsp_t;

  // Status of one port's gate engine, shown in its GCL registers
  typedef struct packed {
    logic pending;
    logic copy_busy;
    logic oper_valid;
    logic resync;
    logic [NumTc-1:0] gates;
    logic [GclIdxW-1:0] entry;
    logic [TimeNsW-1:0] oper_start;
    logic [31:0] oper_cycle;
    logic [31:0] oper_extension;
    logic [GclIdxW:0] oper_length;
    logic [TimeNsW-1:0] change_time;
    logic hold;
  } gcl_status_t;

  // Hold and release advance
  //
  // Each figure counts from the first core cycle that reaches the boundary: the gate latency and
  // the hold register in core cycles, then transmit cycles. We take the core period as 1,877 ps,
  // just above 1/533 MHz, so the rounding up to whole ns never comes out short.
  localparam int unsigned GateLatencyCycles = 4;
  localparam int unsigned HoldRegisterCycles = 1;
  localparam int unsigned CorePeriodPs = 1877;
  localparam int unsigned GmiiPeriodPs = 8000;
  localparam int unsigned XgmiiPeriodPs = 6400;
  localparam int unsigned HoldSyncCycles = 3;
  localparam int unsigned UncutBaseBytes = 123;

  function automatic logic [31:0] advance_ns(input int unsigned port_cycles,
                                             input int unsigned period_ps);
    return 32'(((GateLatencyCycles + HoldRegisterCycles) * CorePeriodPs + port_cycles * period_ps +
                999) / 1000);
  endfunction

  // Transmit cycles on the line for a run of frame octets, FCS included, behind its SMD
  function automatic int unsigned run_cycles(input bit xgmii, input int unsigned octets);
    return xgmii ? (octets + 7) / 8 : octets;
  endfunction

  // A preemptible frame granted in the cycle before the hold is seen runs to its SMD and then
  // for the longest run that cannot be cut, or whole while preemption is not active.
  function automatic logic [31:0] hold_advance_ns(input bit xgmii, input bit active,
                                                  input int unsigned add_frag_size);
    int unsigned to_smd;
    int unsigned octets;
    to_smd = xgmii ? mts_mac_pkg::XgmiiTxEventToSfd : mts_mac_pkg::GmiiTxEventToSfd;
    octets = active ? UncutBaseBytes + mts_mac_pkg::FragUnitBytes * add_frag_size
        : MaxTxFrameBytes;
    return advance_ns(HoldSyncCycles + to_smd + 1 + run_cycles(xgmii, octets),
                      xgmii ? XgmiiPeriodPs : GmiiPeriodPs);
  endfunction

  // A grant reaches the MAC after the editor path, and its first octet is on the line a cycle
  // later. A paused fragment restarts sooner, from the MAC's pull in the first released cycle.
  function automatic logic [31:0] release_advance_ns(input bit xgmii);
    return advance_ns(HoldSyncCycles + mts_mac_pkg::EditPathCycles + 1,
                      xgmii ? XgmiiPeriodPs : GmiiPeriodPs);
  endfunction

  /* verilator lint_on UNUSEDPARAM */

endpackage
