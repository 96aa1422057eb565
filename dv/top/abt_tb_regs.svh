// Register map, the same offsets as include/abt_regs.h

localparam bit [11:0] RegId = 12'h000;
localparam bit [11:0] RegStatus = 12'h004;
localparam bit [11:0] RegCtrl = 12'h008;
localparam bit [11:0] RegIrqStatus = 12'h010;
localparam bit [11:0] RegIrqEnable = 12'h014;
localparam bit [11:0] RegE2rFreeThreshold = 12'h018;
localparam bit [11:0] RegR2eFreeThreshold = 12'h01C;
localparam bit [11:0] RegE2rFreeCells = 12'h020;
localparam bit [11:0] RegR2eFreeCells = 12'h024;

localparam bit [31:0] IdValue = 32'h4142_0100;
localparam bit [31:0] StatusInitDone = 32'h1;
localparam bit [31:0] StatusTbaseBusy = 32'h2;
localparam bit [31:0] StatusStepPending = 32'h4;

localparam int IrqE2rDrop = 0;
localparam int IrqR2eDrop = 1;
localparam int IrqStep = 2;
localparam int IrqQbvSwitch = 3;
localparam int IrqE2rFreeLow = 4;
localparam int IrqR2eFreeLow = 5;
localparam int IrqResync = 6;

localparam bit [11:0] RegTbaseIncrFrac = 12'h100;
localparam bit [11:0] RegTbaseIncrInt = 12'h104;
localparam bit [11:0] RegTbaseTrim = 12'h108;
localparam bit [11:0] RegTbaseSlewRate = 12'h10C;
localparam bit [11:0] RegTbaseLoadFrac = 12'h110;
localparam bit [11:0] RegTbaseLoadNsLo = 12'h114;
localparam bit [11:0] RegTbaseLoadNsHi = 12'h118;
localparam bit [11:0] RegTbaseStepFrac = 12'h120;
localparam bit [11:0] RegTbaseStepNsLo = 12'h124;
localparam bit [11:0] RegTbaseStepNsHi = 12'h128;
localparam bit [11:0] RegTbaseSlewFrac = 12'h130;
localparam bit [11:0] RegTbaseSlewNs = 12'h134;
localparam bit [11:0] RegLocalTimeFrac = 12'h140;
localparam bit [11:0] RegSchedTimeFrac = 12'h150;
localparam bit [11:0] RegSchedOffsetFrac = 12'h160;

// Steps and loads in tbase, from the pready cycle of the committing write
localparam longint StepLatencyCycles = 9;
localparam longint LoadLatencyCycles = 12;
localparam longint StepWaitLimitCycles = 13_500;
localparam longint StepWaitPerRequest = 200;
localparam longint StepWaitPerOverflow = 3;
localparam longint StepWaitPerToleranceSlot = 4;
localparam longint StepSlackCycles = 2;
// 0.1 ns, because time_o tells a step from the nominal increment and trim or slew move that
localparam longint StepSlackUnits = 6_554;

localparam bit [11:0] RegBridgeDelay = 12'h200;
localparam bit [11:0] RegMaxHold = 12'h204;
localparam bit [11:0] RegLateTolerance = 12'h208;
localparam bit [11:0] RegSlotLimit = 12'h20C;
localparam bit [11:0] RegSeqForwardLimit = 12'h210;
localparam bit [11:0] RegSeqResyncRun = 12'h214;
localparam bit [11:0] RegSeqTimeout = 12'h218;
localparam bit [11:0] RegEgressLatency = 12'h220;

localparam bit [11:0] RegE2rMaxLen = 12'h240;
localparam bit [11:0] RegE2rPcpMap = 12'h244;
localparam bit [11:0] RegE2rDefaultClass = 12'h248;
localparam bit [11:0] RegR2eMaxLen = 12'h250;
localparam bit [11:0] RegR2ePcpMap = 12'h254;
localparam bit [11:0] RegR2eDefaultClass = 12'h258;

localparam bit [11:0] RegE2rQuota = 12'h280;
localparam bit [11:0] RegR2eQuota = 12'h2A0;
localparam int unsigned ReserveSumMax = 1901;
localparam int InFlightReserve = 147;

// Class 7 reservation at reset in a build of the given cell count. Where the full-size value
// does not fit, the register map makes it half of what the reservations may add up to.
function automatic int unsigned abt_reserve_at_reset(int unsigned cells, bit radio);
  int unsigned full;
  int unsigned reservable;
  full = radio ? 1612 : 1404;
  reservable = cells - InFlightReserve;
  return full <= reservable ? full : reservable / 2;
endfunction

localparam bit [11:0] RegQbvCtrl = 12'h300;
localparam bit [11:0] RegQbvStatus = 12'h304;
localparam bit [11:0] RegQbvListLength = 12'h308;
localparam bit [11:0] RegQbvCycleTime = 12'h30C;
localparam bit [11:0] RegQbvBaseLo = 12'h310;
localparam bit [11:0] RegQbvBaseHi = 12'h314;
localparam bit [11:0] RegQbvEntryCtrl = 12'h320;
localparam bit [11:0] RegQbvEntryGates = 12'h324;
localparam bit [11:0] RegQbvEntryInterval = 12'h328;
localparam bit [11:0] RegQbvReadCtrl = 12'h330;
localparam bit [11:0] RegQbvReadInterval = 12'h334;
localparam bit [11:0] RegQbvReadGates = 12'h338;

localparam bit [11:0] RegE2rTable = 12'h380;
localparam bit [11:0] RegR2eTable = 12'h3A0;
localparam bit [11:0] TableCtrl = 12'h00;
localparam bit [11:0] TableDaLo = 12'h04;
localparam bit [11:0] TableDaHi = 12'h08;
localparam bit [11:0] TableAttr = 12'h0C;
localparam bit [11:0] TableReadDaLo = 12'h10;
localparam bit [11:0] TableReadDaHi = 12'h14;
localparam bit [11:0] TableReadAttr = 12'h18;
localparam bit [31:0] TableWrite = 32'h8000_0000;
localparam bit [11:0] TableBases[2] = '{RegE2rTable, RegR2eTable};

localparam bit [11:0] RegE2rDrop = 12'h400;
localparam bit [11:0] RegR2eDrop = 12'h440;
localparam bit [11:0] RegSeqGap = 12'h480;
localparam bit [11:0] RegSeqResync = 12'h484;
localparam bit [11:0] RegLateRelease = 12'h488;
localparam bit [11:0] RegE2rSent = 12'h48C;
localparam bit [11:0] RegR2eSent = 12'h490;

localparam int unsigned E2rDropCodes[6] = '{0, 1, 2, 3, 7, 14};

function automatic bit [11:0] abt_e2r_drop_reg(abt_drop_e code);
  return RegE2rDrop + 12'(4 * int'(code));
endfunction

function automatic bit [11:0] abt_r2e_drop_reg(abt_drop_e code);
  return RegR2eDrop + 12'(4 * int'(code));
endfunction

typedef enum {
  AccessRo,
  AccessRw,
  AccessW1,
  AccessW1c,
  AccessCounter,
  AccessStaged,
  AccessCommit,
  AccessSnapshot
} abt_access_e;

// One register of the map as software sees it
class abt_reg_info;
  string name;
  bit [11:0] addr;
  abt_access_e access;
  bit [31:0] reset;
  bit [31:0] mask;
  bit reset_known;

  function new(string name, bit [11:0] addr, abt_access_e access, bit [31:0] reset, bit [31:0] mask,
               bit reset_known = 1);
    this.name = name;
    this.addr = addr;
    this.access = access;
    this.reset = reset;
    this.mask = mask;
    this.reset_known = reset_known;
  endfunction
endclass

// Register view: reset values, access types and what software last wrote
class abt_reg_model;
  abt_reg_info regs[$];
  abt_reg_info by_addr[bit [11:0]];

  function void add(string name, bit [11:0] addr, abt_access_e access, bit [31:0] reset, bit [31:0] mask,
                    bit reset_known = 1);
    abt_reg_info info;
    info = new(name, addr, access, reset, mask, reset_known);
    regs.push_back(info);
    by_addr[addr] = info;
  endfunction

  function new(int unsigned cells = Cells);
    add("ID", RegId, AccessRo, IdValue, 32'hFFFF_FFFF);
    add("STATUS", RegStatus, AccessRo, StatusInitDone, 32'h7);
    add("CTRL", RegCtrl, AccessW1, 0, 32'h1);
    add("IRQ_STATUS", RegIrqStatus, AccessW1c, 0, 32'h7F);
    add("IRQ_ENABLE", RegIrqEnable, AccessRw, 0, 32'h7F);
    add("E2R_FREE_THRESHOLD", RegE2rFreeThreshold, AccessRw, 0, 32'hFFF);
    add("R2E_FREE_THRESHOLD", RegR2eFreeThreshold, AccessRw, 0, 32'hFFF);
    add("E2R_FREE_CELLS", RegE2rFreeCells, AccessRo, cells, 32'hFFF);
    add("R2E_FREE_CELLS", RegR2eFreeCells, AccessRo, cells, 32'hFFF);

    add("TBASE_INCR_FRAC", RegTbaseIncrFrac, AccessStaged, 32'hC71C_71C7, 32'hFFFF_FFFF);
    add("TBASE_INCR_INT", RegTbaseIncrInt, AccessCommit, 32'h02, 32'hFF);
    add("TBASE_TRIM", RegTbaseTrim, AccessCommit, 0, 32'hFFFF_FFFF);
    add("TBASE_SLEW_RATE", RegTbaseSlewRate, AccessRw, 4096, 32'hFF_FFFF);
    add("TBASE_LOAD_FRAC", RegTbaseLoadFrac, AccessStaged, 0, 32'hFFFF);
    add("TBASE_LOAD_NS_LO", RegTbaseLoadNsLo, AccessStaged, 0, 32'hFFFF_FFFF);
    add("TBASE_LOAD_NS_HI", RegTbaseLoadNsHi, AccessCommit, 0, 32'hFFFF_FFFF);
    add("TBASE_STEP_FRAC", RegTbaseStepFrac, AccessStaged, 0, 32'hFFFF);
    add("TBASE_STEP_NS_LO", RegTbaseStepNsLo, AccessStaged, 0, 32'hFFFF_FFFF);
    add("TBASE_STEP_NS_HI", RegTbaseStepNsHi, AccessCommit, 0, 32'hFFFF_FFFF);
    add("TBASE_SLEW_FRAC", RegTbaseSlewFrac, AccessStaged, 0, 32'hFFFF);
    add("TBASE_SLEW_NS", RegTbaseSlewNs, AccessCommit, 0, 32'hFFFF_FFFF);
    add("LOCAL_TIME_FRAC", RegLocalTimeFrac, AccessSnapshot, 0, 32'hFFFF, 0);
    add("LOCAL_TIME_NS_LO", RegLocalTimeFrac + 4, AccessRo, 0, 32'hFFFF_FFFF);
    add("LOCAL_TIME_NS_HI", RegLocalTimeFrac + 8, AccessRo, 0, 32'hFFFF_FFFF);
    add("SCHED_TIME_FRAC", RegSchedTimeFrac, AccessSnapshot, 0, 32'hFFFF, 0);
    add("SCHED_TIME_NS_LO", RegSchedTimeFrac + 4, AccessRo, 0, 32'hFFFF_FFFF);
    add("SCHED_TIME_NS_HI", RegSchedTimeFrac + 8, AccessRo, 0, 32'hFFFF_FFFF);
    add("SCHED_OFFSET_FRAC", RegSchedOffsetFrac, AccessSnapshot, 0, 32'hFFFF);
    add("SCHED_OFFSET_NS_LO", RegSchedOffsetFrac + 4, AccessRo, 0, 32'hFFFF_FFFF);
    add("SCHED_OFFSET_NS_HI", RegSchedOffsetFrac + 8, AccessRo, 0, 32'hFFFF_FFFF);

    add("BRIDGE_DELAY", RegBridgeDelay, AccessRw, 300_000, 32'hFFFF_FFFF);
    add("MAX_HOLD", RegMaxHold, AccessRw, 400_000, 32'hFFFF_FFFF);
    add("LATE_TOLERANCE", RegLateTolerance, AccessRw, 10_000, 32'hFFFF_FFFF);
    add("SLOT_LIMIT", RegSlotLimit, AccessRw, 8, 32'hF);
    add("SEQ_FORWARD_LIMIT", RegSeqForwardLimit, AccessRw, 1024, 32'hFFFF);
    add("SEQ_RESYNC_RUN", RegSeqResyncRun, AccessRw, 8, 32'hFF);
    add("SEQ_TIMEOUT", RegSeqTimeout, AccessRw, 16, 32'hFFFF);
    add("EGRESS_LATENCY", RegEgressLatency, AccessRw, 0, 32'hFFFF_FFFF);

    add("E2R_MAX_LEN", RegE2rMaxLen, AccessRw, 9212, 32'h3FFF);
    add("E2R_PCP_MAP", RegE2rPcpMap, AccessRw, 32'h7654_3210, 32'h7777_7777);
    add("E2R_DEFAULT_CLASS", RegE2rDefaultClass, AccessRw, 0, 32'h7);
    add("R2E_MAX_LEN", RegR2eMaxLen, AccessRw, 9212, 32'h3FFF);
    add("R2E_PCP_MAP", RegR2ePcpMap, AccessRw, 32'h7654_3210, 32'h7777_7777);
    add("R2E_DEFAULT_CLASS", RegR2eDefaultClass, AccessRw, 0, 32'h7);

    for (int c = 0; c < 8; c++) begin
      add($sformatf("E2R_QUOTA%0d", c), RegE2rQuota + 12'(4 * c), AccessRw,
          {4'h0, 12'd2047, 4'h0, c == 7 ? 12'(abt_reserve_at_reset(cells, 0)) : 12'd0}, 32'h0FFF_0FFF);
      add($sformatf("R2E_QUOTA%0d", c), RegR2eQuota + 12'(4 * c), AccessRw,
          {4'h0, 12'd2047, 4'h0, c == 7 ? 12'(abt_reserve_at_reset(cells, 1)) : 12'd0}, 32'h0FFF_0FFF);
    end

    add("QBV_CTRL", RegQbvCtrl, AccessRw, 0, 32'h1);
    add("QBV_STATUS", RegQbvStatus, AccessRo, 0, 32'h7);
    add("QBV_LIST_LENGTH", RegQbvListLength, AccessRw, 1, 32'h7F);
    add("QBV_CYCLE_TIME", RegQbvCycleTime, AccessRw, 1_000_000, 32'hFFFF_FFFF);
    add("QBV_BASE_LO", RegQbvBaseLo, AccessStaged, 0, 32'hFFFF_FFFF);
    add("QBV_BASE_HI", RegQbvBaseHi, AccessCommit, 0, 32'hFFFF_FFFF);
    add("QBV_ENTRY_CTRL", RegQbvEntryCtrl, AccessRw, 0, 32'h3F);
    add("QBV_ENTRY_GATES", RegQbvEntryGates, AccessRw, 0, 32'hFF);
    add("QBV_ENTRY_INTERVAL", RegQbvEntryInterval, AccessRw, 0, 32'hFFFF_FFFF);
    add("QBV_READ_CTRL", RegQbvReadCtrl, AccessRw, 0, 32'h13F);
    add("QBV_READ_INTERVAL", RegQbvReadInterval, AccessSnapshot, 0, 32'hFFFF_FFFF, 0);
    add("QBV_READ_GATES", RegQbvReadGates, AccessRo, 0, 32'hFF);

    foreach (TableBases[t]) begin
      string prefix;
      prefix = t == 0 ? "E2R_TABLE" : "R2E_TABLE";
      add({prefix, "_CTRL"}, TableBases[t] + TableCtrl, AccessRw, 0, 32'hFF);
      add({prefix, "_DA_LO"}, TableBases[t] + TableDaLo, AccessRw, 0, 32'hFFFF_FFFF);
      add({prefix, "_DA_HI"}, TableBases[t] + TableDaHi, AccessRw, 0, 32'hFFFF);
      add({prefix, "_ATTR"}, TableBases[t] + TableAttr, AccessRw, 0, 32'h8107_1FFF);
      add({prefix, "_READ_DA_LO"}, TableBases[t] + TableReadDaLo, AccessSnapshot, 0, 32'hFFFF_FFFF, 0);
      add({prefix, "_READ_DA_HI"}, TableBases[t] + TableReadDaHi, AccessRo, 0, 32'hFFFF);
      add({prefix, "_READ_ATTR"}, TableBases[t] + TableReadAttr, AccessRo, 0, 32'h8107_1FFF);
    end

    foreach (E2rDropCodes[i]) add($sformatf("E2R_DROP%0d", E2rDropCodes[i]), RegE2rDrop + 12'(4 * E2rDropCodes[i]),
                                  AccessCounter, 0, 32'hFFFF_FFFF);
    for (int code = 0; code < 15; code++)
      add($sformatf("R2E_DROP%0d", code), RegR2eDrop + 12'(4 * code), AccessCounter, 0, 32'hFFFF_FFFF);
    add("SEQ_GAP", RegSeqGap, AccessCounter, 0, 32'hFFFF_FFFF);
    add("SEQ_RESYNC", RegSeqResync, AccessCounter, 0, 32'hFFFF_FFFF);
    add("LATE_RELEASE", RegLateRelease, AccessCounter, 0, 32'hFFFF_FFFF);
    add("E2R_SENT", RegE2rSent, AccessCounter, 0, 32'hFFFF_FFFF);
    add("R2E_SENT", RegR2eSent, AccessCounter, 0, 32'hFFFF_FFFF);
  endfunction

  function bit mapped(bit [11:0] addr);
    return by_addr.exists(addr);
  endfunction
endclass
