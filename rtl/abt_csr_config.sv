// Hold, sequence, egress, parse and quota registers of abt_csr. A write of
// a value the units cannot honour is refused and changes nothing.
module abt_csr_config
  import abt_pkg::*;
#(
    parameter int unsigned NumCells = Cells,
    parameter int unsigned NumSlots = Slots
) (
    input logic clk,
    input logic rst_n,

    // Register bus
    input  logic        bus_valid,
    input  logic        bus_write,
    input  logic [11:0] bus_addr,
    input  logic [31:0] bus_wdata,
    output logic        bus_hit,
    output logic        bus_refuse,
    output logic [31:0] bus_rdata,

    // Configuration
    output abt_parse_cfg_t csr_e2r_parse_cfg,
    output abt_parse_cfg_t csr_r2e_parse_cfg,
    output abt_quota_cfg_t csr_e2r_quota_cfg,
    output abt_quota_cfg_t csr_r2e_quota_cfg,
    output abt_seq_cfg_t   csr_seq_cfg,
    output abt_hold_cfg_t  csr_hold_cfg,
    output logic [31:0]    csr_egate_latency
);

  localparam int unsigned QuotaW = CellW + 1;
  localparam int unsigned SumW = QuotaW + $clog2(Classes);
  localparam int unsigned SlotLimitW = 4;
  localparam int unsigned ClassFieldW = 4;
  localparam int unsigned SharedShift = 16;

  // Limits
  localparam logic [32:0] HoldRangeMax = 33'(NumSlots * SlotNs - 2 * SlotNs);
  localparam logic [SlotLimitW-1:0] SlotLimitMax = SlotLimitW'(SorterEntries / 2);
  localparam logic [15:0] ForwardLimitMax = 16'd16384;
  localparam int unsigned ReservableCells = NumCells - InFlightReserve;
  localparam logic [SumW-1:0] ReserveSumMax = SumW'(ReservableCells);

  // Reset values
  localparam logic [31:0] BridgeDelayReset = 32'd300_000;
  localparam logic [31:0] MaxHoldReset = 32'd400_000;
  localparam logic [31:0] LateToleranceReset = 32'd10_000;
  localparam logic [15:0] ForwardLimitReset = 16'd1024;
  localparam logic [7:0] ResyncRunReset = 8'd8;
  localparam logic [15:0] TimeoutReset = 16'd16;
  localparam logic [QuotaW-1:0] SharedLimitReset = QuotaW'(2047);
  // A build too small for the scheduled reservation resets it to half of
  // what can be reserved, so best effort keeps a shared pool
  localparam int unsigned ReserveFallback = ReservableCells / 2;
  localparam logic [QuotaW-1:0] E2rScheduledReserve =
      QuotaW'((ReservableCells < 1404) ? ReserveFallback : 1404);
  localparam logic [QuotaW-1:0] R2eScheduledReserve =
      QuotaW'((ReservableCells < 1612) ? ReserveFallback : 1612);
  localparam int unsigned ScheduledClass = Classes - 1;

  localparam logic [11:0] AddrBridgeDelay = 12'h200;
  localparam logic [11:0] AddrMaxHold = 12'h204;
  localparam logic [11:0] AddrLateTolerance = 12'h208;
  localparam logic [11:0] AddrSlotLimit = 12'h20C;
  localparam logic [11:0] AddrForwardLimit = 12'h210;
  localparam logic [11:0] AddrResyncRun = 12'h214;
  localparam logic [11:0] AddrTimeout = 12'h218;
  localparam logic [11:0] AddrEgressLatency = 12'h220;
  localparam logic [11:0] AddrE2rMaxLen = 12'h240;
  localparam logic [11:0] AddrE2rPcpMap = 12'h244;
  localparam logic [11:0] AddrE2rDefaultClass = 12'h248;
  localparam logic [11:0] AddrR2eMaxLen = 12'h250;
  localparam logic [11:0] AddrR2ePcpMap = 12'h254;
  localparam logic [11:0] AddrR2eDefaultClass = 12'h258;
  localparam logic [11:0] AddrE2rQuota = 12'h280;
  localparam logic [11:0] AddrR2eQuota = 12'h2A0;

  // Parse defaults
  function automatic abt_parse_cfg_t parse_reset();
    abt_parse_cfg_t cfg;
    cfg.max_len = LenW'(MaxLenReset);
    for (int pcp = 0; pcp < 8; pcp++) begin
      cfg.pcp_class[pcp] = ClassW'(pcp);
    end
    cfg.default_class = '0;
    return cfg;
  endfunction

  localparam abt_parse_cfg_t ParseReset = parse_reset();

  function automatic abt_quota_cfg_t quota_reset(input logic [QuotaW-1:0] scheduled);
    abt_quota_cfg_t cfg;
    for (int tclass = 0; tclass < Classes; tclass++) begin
      cfg.reserve[tclass]      = (tclass == ScheduledClass) ? scheduled : '0;
      cfg.shared_limit[tclass] = SharedLimitReset;
    end
    return cfg;
  endfunction

  function automatic logic [31:0] pcp_word(input logic [7:0][ClassW-1:0] map);
    logic [31:0] word;
    word = '0;
    for (int pcp = 0; pcp < 8; pcp++) begin
      word[ClassFieldW*pcp+:ClassW] = map[pcp];
    end
    return word;
  endfunction

  function automatic logic [7:0][ClassW-1:0] pcp_field(input logic [31:0] word);
    logic [7:0][ClassW-1:0] map;
    for (int pcp = 0; pcp < 8; pcp++) begin
      map[pcp] = word[ClassFieldW*pcp+:ClassW];
    end
    return map;
  endfunction

  function automatic logic max_len_ok(input logic [LenW-1:0] len);
    return (len >= LenW'(MinLen)) && (len <= LenW'(MaxLenLimit));
  endfunction

  // Decode
  logic                       write_en;
  logic                       e2r_quota_addr;
  logic                       r2e_quota_addr;
  logic [$clog2(Classes)-1:0] quota_class;
  logic [           LenW-1:0] wdata_len;
  logic [         QuotaW-1:0] wdata_reserve;
  logic [         QuotaW-1:0] wdata_shared;

  assign write_en       = bus_valid & bus_write & ~bus_refuse;
  assign e2r_quota_addr = (bus_addr[11:5] == AddrE2rQuota[11:5]);
  assign r2e_quota_addr = (bus_addr[11:5] == AddrR2eQuota[11:5]);
  assign quota_class    = bus_addr[4:2];
  assign wdata_len      = bus_wdata[LenW-1:0];
  assign wdata_reserve  = bus_wdata[QuotaW-1:0];
  assign wdata_shared   = bus_wdata[SharedShift+:QuotaW];

  // Hold range check, both operands from flops
  abt_hold_cfg_t hold_cfg_q;
  logic [32:0] range_with_max_hold;
  logic [32:0] range_with_late_tolerance;

  assign range_with_max_hold       = {1'b0, bus_wdata} + {1'b0, hold_cfg_q.late_tolerance};
  assign range_with_late_tolerance = {1'b0, hold_cfg_q.max_hold} + {1'b0, bus_wdata};

  // Reservation sums, kept beside the reservations
  abt_quota_cfg_t            e2r_quota_q;
  abt_quota_cfg_t            r2e_quota_q;
  logic           [SumW-1:0] e2r_reserve_sum_q;
  logic           [SumW-1:0] r2e_reserve_sum_q;
  logic           [SumW-1:0] e2r_reserve_sum_d;
  logic           [SumW-1:0] r2e_reserve_sum_d;

  assign e2r_reserve_sum_d = e2r_reserve_sum_q - SumW'(e2r_quota_q.reserve[quota_class]) +
                             SumW'(wdata_reserve);
  assign r2e_reserve_sum_d = r2e_reserve_sum_q - SumW'(r2e_quota_q.reserve[quota_class]) +
                             SumW'(wdata_reserve);

  always_comb begin
    bus_refuse = 1'b0;
    unique case (bus_addr)
      AddrMaxHold:       bus_refuse = (range_with_max_hold > HoldRangeMax);
      AddrLateTolerance: bus_refuse = (range_with_late_tolerance > HoldRangeMax);
      AddrSlotLimit:     bus_refuse = (bus_wdata[SlotLimitW-1:0] > SlotLimitMax);
      AddrForwardLimit: begin
        bus_refuse = (bus_wdata[15:0] == '0) || (bus_wdata[15:0] > ForwardLimitMax);
      end
      AddrResyncRun:     bus_refuse = (bus_wdata[7:0] == '0);
      AddrE2rMaxLen:     bus_refuse = !max_len_ok(wdata_len);
      AddrR2eMaxLen:     bus_refuse = !max_len_ok(wdata_len);
      default: begin
        if (e2r_quota_addr) begin
          bus_refuse = (e2r_reserve_sum_d > ReserveSumMax);
        end else if (r2e_quota_addr) begin
          bus_refuse = (r2e_reserve_sum_d > ReserveSumMax);
        end
      end
    endcase
  end

  // Hold
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hold_cfg_q.bridge_delay <= BridgeDelayReset;
    end else if (write_en && (bus_addr == AddrBridgeDelay)) begin
      hold_cfg_q.bridge_delay <= bus_wdata;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hold_cfg_q.max_hold <= MaxHoldReset;
    end else if (write_en && (bus_addr == AddrMaxHold)) begin
      hold_cfg_q.max_hold <= bus_wdata;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hold_cfg_q.late_tolerance <= LateToleranceReset;
    end else if (write_en && (bus_addr == AddrLateTolerance)) begin
      hold_cfg_q.late_tolerance <= bus_wdata;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hold_cfg_q.slot_limit <= SlotLimitMax;
    end else if (write_en && (bus_addr == AddrSlotLimit)) begin
      hold_cfg_q.slot_limit <= bus_wdata[SlotLimitW-1:0];
    end
  end

  // Sequence window
  abt_seq_cfg_t seq_cfg_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seq_cfg_q.forward_limit <= ForwardLimitReset;
    end else if (write_en && (bus_addr == AddrForwardLimit)) begin
      seq_cfg_q.forward_limit <= bus_wdata[15:0];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seq_cfg_q.resync_run <= ResyncRunReset;
    end else if (write_en && (bus_addr == AddrResyncRun)) begin
      seq_cfg_q.resync_run <= bus_wdata[7:0];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seq_cfg_q.timeout <= TimeoutReset;
    end else if (write_en && (bus_addr == AddrTimeout)) begin
      seq_cfg_q.timeout <= bus_wdata[15:0];
    end
  end

  // Egress latency
  logic [31:0] egress_latency_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      egress_latency_q <= '0;
    end else if (write_en && (bus_addr == AddrEgressLatency)) begin
      egress_latency_q <= bus_wdata;
    end
  end

  // Parse, one register set per direction
  abt_parse_cfg_t e2r_parse_q;
  abt_parse_cfg_t r2e_parse_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      e2r_parse_q.max_len <= LenW'(MaxLenReset);
    end else if (write_en && (bus_addr == AddrE2rMaxLen)) begin
      e2r_parse_q.max_len <= wdata_len;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      e2r_parse_q.pcp_class <= ParseReset.pcp_class;
    end else if (write_en && (bus_addr == AddrE2rPcpMap)) begin
      e2r_parse_q.pcp_class <= pcp_field(bus_wdata);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      e2r_parse_q.default_class <= '0;
    end else if (write_en && (bus_addr == AddrE2rDefaultClass)) begin
      e2r_parse_q.default_class <= bus_wdata[ClassW-1:0];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      r2e_parse_q.max_len <= LenW'(MaxLenReset);
    end else if (write_en && (bus_addr == AddrR2eMaxLen)) begin
      r2e_parse_q.max_len <= wdata_len;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      r2e_parse_q.pcp_class <= ParseReset.pcp_class;
    end else if (write_en && (bus_addr == AddrR2ePcpMap)) begin
      r2e_parse_q.pcp_class <= pcp_field(bus_wdata);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      r2e_parse_q.default_class <= '0;
    end else if (write_en && (bus_addr == AddrR2eDefaultClass)) begin
      r2e_parse_q.default_class <= bus_wdata[ClassW-1:0];
    end
  end

  // Quotas
  logic e2r_quota_write;
  logic r2e_quota_write;

  assign e2r_quota_write = write_en & e2r_quota_addr;
  assign r2e_quota_write = write_en & r2e_quota_addr;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      e2r_quota_q       <= quota_reset(E2rScheduledReserve);
      e2r_reserve_sum_q <= SumW'(E2rScheduledReserve);
    end else if (e2r_quota_write) begin
      e2r_quota_q.reserve[quota_class]      <= wdata_reserve;
      e2r_quota_q.shared_limit[quota_class] <= wdata_shared;
      e2r_reserve_sum_q                     <= e2r_reserve_sum_d;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      r2e_quota_q       <= quota_reset(R2eScheduledReserve);
      r2e_reserve_sum_q <= SumW'(R2eScheduledReserve);
    end else if (r2e_quota_write) begin
      r2e_quota_q.reserve[quota_class]      <= wdata_reserve;
      r2e_quota_q.shared_limit[quota_class] <= wdata_shared;
      r2e_reserve_sum_q                     <= r2e_reserve_sum_d;
    end
  end

  assign csr_hold_cfg      = hold_cfg_q;
  assign csr_seq_cfg       = seq_cfg_q;
  assign csr_egate_latency = egress_latency_q;
  assign csr_e2r_parse_cfg = e2r_parse_q;
  assign csr_r2e_parse_cfg = r2e_parse_q;
  assign csr_e2r_quota_cfg = e2r_quota_q;
  assign csr_r2e_quota_cfg = r2e_quota_q;

  // Read
  always_comb begin
    bus_hit   = 1'b1;
    bus_rdata = '0;
    unique case (bus_addr)
      AddrBridgeDelay:     bus_rdata = hold_cfg_q.bridge_delay;
      AddrMaxHold:         bus_rdata = hold_cfg_q.max_hold;
      AddrLateTolerance:   bus_rdata = hold_cfg_q.late_tolerance;
      AddrSlotLimit:       bus_rdata = 32'(hold_cfg_q.slot_limit);
      AddrForwardLimit:    bus_rdata = 32'(seq_cfg_q.forward_limit);
      AddrResyncRun:       bus_rdata = 32'(seq_cfg_q.resync_run);
      AddrTimeout:         bus_rdata = 32'(seq_cfg_q.timeout);
      AddrEgressLatency:   bus_rdata = egress_latency_q;
      AddrE2rMaxLen:       bus_rdata = 32'(e2r_parse_q.max_len);
      AddrE2rPcpMap:       bus_rdata = pcp_word(e2r_parse_q.pcp_class);
      AddrE2rDefaultClass: bus_rdata = 32'(e2r_parse_q.default_class);
      AddrR2eMaxLen:       bus_rdata = 32'(r2e_parse_q.max_len);
      AddrR2ePcpMap:       bus_rdata = pcp_word(r2e_parse_q.pcp_class);
      AddrR2eDefaultClass: bus_rdata = 32'(r2e_parse_q.default_class);
      default: begin
        if (e2r_quota_addr) begin
          bus_rdata[QuotaW-1:0]          = e2r_quota_q.reserve[quota_class];
          bus_rdata[SharedShift+:QuotaW] = e2r_quota_q.shared_limit[quota_class];
        end else if (r2e_quota_addr) begin
          bus_rdata[QuotaW-1:0]          = r2e_quota_q.reserve[quota_class];
          bus_rdata[SharedShift+:QuotaW] = r2e_quota_q.shared_limit[quota_class];
        end else begin
          bus_hit = 1'b0;
        end
      end
    endcase
  end

endmodule
