// Register addresses and fields used by the top-level tests

// Global
localparam logic [15:0] RegId = 16'h0000;
localparam logic [31:0] IdValue = 32'h4D54_5300;
localparam logic [15:0] RegVariant = 16'h0008;
localparam logic [15:0] RegStatus = 16'h0014;
localparam int StatusInitDone = 0;
localparam int StatusFlushBusy = 1;
localparam logic [15:0] RegFreeCells = 16'h001C;
localparam logic [15:0] RegIntStatus = 16'h0020;
localparam logic [15:0] RegIntMask = 16'h0024;
localparam logic [15:0] RegTmrTime = 16'h0038;
localparam logic [15:0] RegTmrResidence = 16'h003C;
localparam logic [15:0] RegTmrGcl = 16'h0040;
localparam logic [15:0] RegInjectEcc = 16'h0048;
localparam logic [15:0] RegInjectTmr = 16'h004C;
localparam int InjectArm = 31;
localparam logic [15:0] RegEccCorrected = 16'h0080;
localparam logic [15:0] RegEccUncorrected = 16'h0084;
localparam logic [15:0] RegEccStride = 16'h0008;

// PTP clock
localparam logic [15:0] RegPtpCommand = 16'h0108;
localparam int PtpSnapshot = 0;
localparam logic [15:0] RegSnapNsHigh = 16'h0130;
localparam logic [15:0] RegSnapNsLow = 16'h0134;

// FDB access
localparam logic [15:0] RegFdbKeyLow = 16'h0200;
localparam logic [15:0] RegFdbKeyHigh = 16'h0204;
localparam logic [15:0] RegFdbData = 16'h0208;
localparam logic [15:0] RegFdbCommand = 16'h0210;
localparam logic [15:0] RegFdbStatus = 16'h0214;
localparam int FdbInsert = 1;
localparam int FdbDelete = 2;
localparam int FdbBusy = 0;
localparam int FdbFull = 1;
localparam int FdbNotFound = 2;

// Stream table access
localparam logic [15:0] RegStreamIndex = 16'h0300;
localparam logic [15:0] RegStreamConfig = 16'h0304;
localparam logic [15:0] RegStreamTimeout = 16'h0308;
localparam logic [15:0] RegStreamCommand = 16'h032C;
localparam logic [15:0] RegStreamStatus = 16'h0330;
localparam int StreamWrite = 1;
localparam int StreamReset = 3;

// Timestamp FIFOs
localparam logic [15:0] RegStampBase = 16'h0500;
localparam logic [15:0] RegStampStride = 16'h0040;
localparam logic [15:0] StampTransmit = 16'h0020;

// Port configuration, 0x100 a port
localparam logic [15:0] RegPortBase = 16'h1000;
localparam logic [15:0] RegPortStride = 16'h0100;
localparam logic [15:0] PortControl = 16'h00;
localparam logic [15:0] PortPcpMap = 16'h04;
localparam logic [15:0] PortDefaultMask = 16'h08;
localparam logic [15:0] PortQuota = 16'h0C;
localparam logic [15:0] PortRxLatency = 16'h10;
localparam logic [15:0] PortTxLatency = 16'h14;
localparam logic [15:0] PortGuard = 16'h18;
localparam logic [15:0] PortStatus = 16'h1C;
localparam logic [15:0] PortQueueLimit = 16'h20;
localparam logic [15:0] PortQueueLevel = 16'h40;
localparam logic [15:0] PortMmControl = 16'h60;
localparam logic [15:0] PortMmVerifyTime = 16'h64;
localparam logic [15:0] PortMmClassPreempt = 16'h68;
localparam logic [15:0] PortMmStatus = 16'h6C;
localparam logic [15:0] PortMmHoldAdvance = 16'h70;
localparam logic [15:0] PortMmReleaseAdvance = 16'h74;
localparam int MmPEnable = 0;
localparam int MmVerifyDisable = 1;
localparam int MmAddFragSize = 4;
localparam int MmVerifyInitial = 1;
localparam int MmVerifyTimeReset = 10;
localparam int MmVerifyTimeMin = 1;
localparam int MmVerifyTimeMax = 128;

// Gate control lists, 0x100 a port
localparam logic [15:0] RegGclBase = 16'h2000;
localparam logic [15:0] RegGclStride = 16'h0100;
localparam logic [15:0] GclControl = 16'h00;
localparam logic [15:0] GclCommand = 16'h04;
localparam logic [15:0] GclStatus = 16'h08;
localparam logic [15:0] GclAdminBaseLow = 16'h10;
localparam logic [15:0] GclAdminBaseHigh = 16'h14;
localparam logic [15:0] GclAdminCycle = 16'h18;
localparam logic [15:0] GclAdminExtension = 16'h1C;
localparam logic [15:0] GclAdminLength = 16'h20;
localparam logic [15:0] GclAdminIndex = 16'h24;
localparam logic [15:0] GclAdminGates = 16'h28;
localparam logic [15:0] GclAdminInterval = 16'h2C;
localparam logic [15:0] GclChangeTimeLow = 16'h44;
localparam logic [15:0] GclChangeTimeHigh = 16'h48;
localparam int GclConfigChange = 0;
localparam int GclPending = 0;

// Port counters, 0x100 a port; drop reason n at 0x0C + 4n
localparam logic [15:0] RegCounterBase = 16'h3000;
localparam logic [15:0] RegCounterStride = 16'h0100;
localparam logic [15:0] CounterRxFrames = 16'h00;
localparam logic [15:0] CounterRxBytesLow = 16'h04;
localparam logic [15:0] CounterRxBytesHigh = 16'h08;
localparam logic [15:0] CounterTxFrames = 16'h0C;
localparam logic [15:0] CounterTmrGate = 16'h3C;
localparam logic [15:0] CounterMmFirst = 16'h40;
localparam logic [15:0] CounterMmLast = 16'h54;

// Queue drop counters
localparam logic [15:0] RegQueueDrops = 16'h4000;

// Registers of the design review tests
localparam int PtpSet = 1;
localparam int PtpAdd = 2;
localparam logic [15:0] RegPtpSetNsHigh = 16'h0110;
localparam logic [15:0] RegPtpSetNsLow = 16'h0114;
localparam logic [15:0] RegPtpSetFraction = 16'h0118;
localparam logic [15:0] RegPtpAddNsHigh = 16'h0120;
localparam logic [15:0] RegPtpAddNsLow = 16'h0124;
localparam logic [15:0] RegPtpAddFraction = 16'h0128;
localparam logic [15:0] RegCommand = 16'h0018;
localparam int CommandFlush = 0;
localparam logic [15:0] RegFlushCount = 16'h0030;
localparam logic [15:0] RegFlushLost = 16'h0034;
localparam int InjectDouble = 4;
localparam int GclConfigCancel = 1;
localparam int GclCopyBusy = 1;
localparam int GclOperValid = 2;
localparam int GclResync = 3;
localparam int GclErrLength = 8;
localparam int GclErrWrite = 11;
localparam logic [15:0] GclOperCycle = 16'h38;
localparam logic [15:0] GclOperLength = 16'h40;

// Bounds of the interface specification
localparam longint ChangeMargin = 8192;
localparam int ChangeAcceptMax = 2048;
