// Register offsets and fields of include/abt_regs.h for the loopback testbench
package integ_regs_pkg;

  // Global
  localparam logic [11:0] RegId = 12'h000;
  localparam logic [11:0] RegStatus = 12'h004;
  localparam logic [11:0] RegCtrl = 12'h008;
  localparam logic [11:0] RegIrqStatus = 12'h010;
  localparam logic [11:0] RegIrqEnable = 12'h014;
  localparam logic [11:0] RegE2rFreeCells = 12'h020;
  localparam logic [11:0] RegR2eFreeCells = 12'h024;

  localparam logic [31:0] IdValue = 32'h4142_0100;
  localparam logic [31:0] StatusInitDone = 32'h1;
  localparam logic [31:0] CtrlCounterClear = 32'h1;

  // Time base
  localparam logic [11:0] RegTbaseLoadFrac = 12'h110;
  localparam logic [11:0] RegTbaseLoadNsLo = 12'h114;
  localparam logic [11:0] RegTbaseLoadNsHi = 12'h118;
  localparam logic [11:0] RegLocalTimeFrac = 12'h140;
  localparam logic [11:0] RegLocalTimeNsLo = 12'h144;
  localparam logic [11:0] RegLocalTimeNsHi = 12'h148;

  // Hold, sequence window and egress
  localparam logic [11:0] RegBridgeDelay = 12'h200;
  localparam logic [11:0] RegMaxHold = 12'h204;
  localparam logic [11:0] RegLateTolerance = 12'h208;
  localparam logic [11:0] RegSlotLimit = 12'h20C;
  localparam logic [11:0] RegSeqForwardLimit = 12'h210;
  localparam logic [11:0] RegSeqResyncRun = 12'h214;
  localparam logic [11:0] RegSeqTimeout = 12'h218;
  localparam logic [11:0] RegEgressLatency = 12'h220;

  // Parse
  localparam logic [11:0] RegE2rMaxLen = 12'h240;
  localparam logic [11:0] RegE2rPcpMap = 12'h244;
  localparam logic [11:0] RegE2rDefaultClass = 12'h248;
  localparam logic [11:0] RegR2eMaxLen = 12'h250;
  localparam logic [11:0] RegR2ePcpMap = 12'h254;
  localparam logic [11:0] RegR2eDefaultClass = 12'h258;

  localparam int unsigned MaxLenReset = 9212;
  localparam logic [31:0] PcpMapReset = 32'h7654_3210;

  // Quotas, class c = 0 to 7
  function automatic logic [11:0] reg_e2r_quota(input int unsigned c);
    return 12'h280 + 12'(4 * c);
  endfunction

  function automatic logic [11:0] reg_r2e_quota(input int unsigned c);
    return 12'h2A0 + 12'(4 * c);
  endfunction

  // Qbv
  localparam logic [11:0] RegQbvCtrl = 12'h300;
  localparam logic [11:0] RegQbvStatus = 12'h304;
  localparam logic [11:0] RegQbvListLength = 12'h308;
  localparam logic [11:0] RegQbvCycleTime = 12'h30C;
  localparam logic [11:0] RegQbvBaseLo = 12'h310;
  localparam logic [11:0] RegQbvBaseHi = 12'h314;
  localparam logic [11:0] RegQbvEntryCtrl = 12'h320;
  localparam logic [11:0] RegQbvEntryGates = 12'h324;
  localparam logic [11:0] RegQbvEntryInterval = 12'h328;

  localparam logic [31:0] QbvCtrlEnable = 32'h1;
  localparam logic [31:0] QbvCtrlChange = 32'h2;
  localparam logic [31:0] QbvStatusOperValid = 32'h4;
  localparam logic [31:0] QbvEntryWrite = 32'h8000_0000;

  // Stream tables
  localparam logic [11:0] RegE2rTable = 12'h380;
  localparam logic [11:0] RegR2eTable = 12'h3A0;
  localparam logic [11:0] TableCtrl = 12'h00;
  localparam logic [11:0] TableDaLo = 12'h04;
  localparam logic [11:0] TableDaHi = 12'h08;
  localparam logic [11:0] TableAttr = 12'h0C;
  localparam logic [11:0] TableReadDaLo = 12'h10;
  localparam logic [11:0] TableReadDaHi = 12'h14;
  localparam logic [11:0] TableReadAttr = 12'h18;

  localparam logic [31:0] TableCtrlWrite = 32'h8000_0000;
  localparam logic [31:0] TableAttrVlan = 32'h0000_1000;
  localparam int unsigned TableAttrTclassShift = 16;
  localparam logic [31:0] TableAttrHold = 32'h0100_0000;
  localparam logic [31:0] TableAttrValid = 32'h8000_0000;

  // Counters
  function automatic logic [11:0] reg_e2r_drop(input int unsigned code);
    return 12'h400 + 12'(4 * code);
  endfunction

  function automatic logic [11:0] reg_r2e_drop(input int unsigned code);
    return 12'h440 + 12'(4 * code);
  endfunction

  localparam logic [11:0] RegSeqGap = 12'h480;
  localparam logic [11:0] RegSeqResync = 12'h484;
  localparam logic [11:0] RegLateRelease = 12'h488;
  localparam logic [11:0] RegE2rSent = 12'h48C;
  localparam logic [11:0] RegR2eSent = 12'h490;

  // Drop reason codes
  localparam int unsigned DropCodeMacError = 0;
  localparam int unsigned DropCodeRunt = 1;
  localparam int unsigned DropCodeEarlyLast = 2;
  localparam int unsigned DropCodeOversize = 3;
  localparam int unsigned DropCodeTrailerCrc = 4;
  localparam int unsigned DropCodeTrailerVersion = 5;
  localparam int unsigned DropCodeUnknownStream = 6;
  localparam int unsigned DropCodeNoBuffer = 7;
  localparam int unsigned DropCodeDuplicate = 8;
  localparam int unsigned DropCodeOutOfWindow = 9;
  localparam int unsigned DropCodeTooEarly = 10;
  localparam int unsigned DropCodeLate = 11;
  localparam int unsigned DropCodeOverflow = 12;
  localparam int unsigned DropCodeGateWindow = 13;
  localparam int unsigned DropCodeStartup = 14;
  localparam int unsigned DropCodes = 15;

  // Ethernet-to-radio reasons that have a counter
  localparam logic [DropCodes-1:0] E2rDropMapped = 15'b100_0000_1000_1111;

endpackage
