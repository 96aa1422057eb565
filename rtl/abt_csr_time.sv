// Time base registers of abt_csr. Wide commands are collected in staging
// registers and committed by their highest word, which raises the command's
// one-cycle strobe toward abt_tbase. A step or load is refused while an
// earlier one waits in the time base. Reading the low word of a live time
// copies its upper words into a snapshot for the following reads.
module abt_csr_time
  import abt_pkg::*;
(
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

    // Time base
    output abt_tbase_ctl_t csr_tbase_ctl,
    input  abt_time_t      tbase_local_time,
    input  abt_time_t      tbase_sched_time,
    input  abt_offset_t    tbase_sched_offset,
    input  logic           tbase_csr_step_pending
);

  localparam int unsigned IncrW = 40;
  localparam int unsigned IncrFracW = 32;
  localparam int unsigned IncrIntW = IncrW - IncrFracW;
  localparam int unsigned FracW = 16;
  localparam int unsigned NsW = 64;
  localparam int unsigned SlewW = 48;
  localparam int unsigned SlewRateW = 24;

  localparam logic [IncrW-1:0] IncrReset = 40'h02_C71C_71C7;
  localparam logic [SlewRateW-1:0] SlewRateReset = 24'd4096;

  localparam logic [11:0] AddrIncrFrac = 12'h100;
  localparam logic [11:0] AddrIncrInt = 12'h104;
  localparam logic [11:0] AddrTrim = 12'h108;
  localparam logic [11:0] AddrSlewRate = 12'h10C;
  localparam logic [11:0] AddrLoadFrac = 12'h110;
  localparam logic [11:0] AddrLoadNsLo = 12'h114;
  localparam logic [11:0] AddrLoadNsHi = 12'h118;
  localparam logic [11:0] AddrStepFrac = 12'h120;
  localparam logic [11:0] AddrStepNsLo = 12'h124;
  localparam logic [11:0] AddrStepNsHi = 12'h128;
  localparam logic [11:0] AddrSlewFrac = 12'h130;
  localparam logic [11:0] AddrSlewNs = 12'h134;
  localparam logic [11:0] AddrLocalFrac = 12'h140;
  localparam logic [11:0] AddrLocalNsLo = 12'h144;
  localparam logic [11:0] AddrLocalNsHi = 12'h148;
  localparam logic [11:0] AddrSchedFrac = 12'h150;
  localparam logic [11:0] AddrSchedNsLo = 12'h154;
  localparam logic [11:0] AddrSchedNsHi = 12'h158;
  localparam logic [11:0] AddrOffsetFrac = 12'h160;
  localparam logic [11:0] AddrOffsetNsLo = 12'h164;
  localparam logic [11:0] AddrOffsetNsHi = 12'h168;

  // Decode
  logic write_en;
  logic read_en;
  logic readonly_addr;
  logic incr_zero;
  logic step_addr;
  logic step_waiting;

  assign write_en = bus_valid & bus_write & ~bus_refuse;
  assign read_en = bus_valid & ~bus_write;

  assign readonly_addr = (bus_addr[11:4] == AddrLocalFrac[11:4]) |
                         (bus_addr[11:4] == AddrSchedFrac[11:4]) |
                         (bus_addr[11:4] == AddrOffsetFrac[11:4]);

  logic [IncrFracW-1:0] incr_frac_stage_q;

  assign incr_zero = ({bus_wdata[IncrIntW-1:0], incr_frac_stage_q} == '0);

  // The strobe flops cover a step or load that has left csr but does not
  // yet show as pending in the time base
  logic load_write_q;
  logic step_write_q;

  assign step_addr = (bus_addr == AddrLoadNsHi) | (bus_addr == AddrStepNsHi);
  assign step_waiting = tbase_csr_step_pending | load_write_q | step_write_q;

  assign bus_refuse = readonly_addr | ((bus_addr == AddrIncrInt) & incr_zero) |
                      (step_addr & step_waiting);

  // Staging
  logic [FracW-1:0] load_frac_stage_q;
  logic [     31:0] load_ns_lo_stage_q;
  logic [FracW-1:0] step_frac_stage_q;
  logic [     31:0] step_ns_lo_stage_q;
  logic [FracW-1:0] slew_frac_stage_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      incr_frac_stage_q <= IncrReset[IncrFracW-1:0];
    end else if (write_en && (bus_addr == AddrIncrFrac)) begin
      incr_frac_stage_q <= bus_wdata;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      load_frac_stage_q <= '0;
    end else if (write_en && (bus_addr == AddrLoadFrac)) begin
      load_frac_stage_q <= bus_wdata[FracW-1:0];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      load_ns_lo_stage_q <= '0;
    end else if (write_en && (bus_addr == AddrLoadNsLo)) begin
      load_ns_lo_stage_q <= bus_wdata;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      step_frac_stage_q <= '0;
    end else if (write_en && (bus_addr == AddrStepFrac)) begin
      step_frac_stage_q <= bus_wdata[FracW-1:0];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      step_ns_lo_stage_q <= '0;
    end else if (write_en && (bus_addr == AddrStepNsLo)) begin
      step_ns_lo_stage_q <= bus_wdata;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slew_frac_stage_q <= '0;
    end else if (write_en && (bus_addr == AddrSlewFrac)) begin
      slew_frac_stage_q <= bus_wdata[FracW-1:0];
    end
  end

  // Committed values
  logic                        incr_commit;
  logic                        trim_commit;
  logic                        load_commit;
  logic                        step_commit;
  logic                        slew_commit;
  logic        [    IncrW-1:0] incr_q;
  logic        [         31:0] trim_q;
  abt_time_t                   load_time_q;
  abt_offset_t                 step_q;
  logic        [    SlewW-1:0] slew_q;
  logic        [SlewRateW-1:0] slew_rate_q;

  assign incr_commit = write_en & (bus_addr == AddrIncrInt);
  assign trim_commit = write_en & (bus_addr == AddrTrim);
  assign load_commit = write_en & (bus_addr == AddrLoadNsHi);
  assign step_commit = write_en & (bus_addr == AddrStepNsHi);
  assign slew_commit = write_en & (bus_addr == AddrSlewNs);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      incr_q <= IncrReset;
    end else if (incr_commit) begin
      incr_q <= {bus_wdata[IncrIntW-1:0], incr_frac_stage_q};
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      trim_q <= '0;
    end else if (trim_commit) begin
      trim_q <= bus_wdata;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      load_time_q <= '0;
    end else if (load_commit) begin
      load_time_q.ns   <= {bus_wdata, load_ns_lo_stage_q};
      load_time_q.frac <= load_frac_stage_q;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      step_q <= '0;
    end else if (step_commit) begin
      step_q <= {bus_wdata, step_ns_lo_stage_q, step_frac_stage_q};
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slew_q <= '0;
    end else if (slew_commit) begin
      slew_q <= {bus_wdata, slew_frac_stage_q};
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slew_rate_q <= SlewRateReset;
    end else if (write_en && (bus_addr == AddrSlewRate)) begin
      slew_rate_q <= bus_wdata[SlewRateW-1:0];
    end
  end

  // Strobes, high in the cycle after the committing write
  logic incr_write_q;
  logic trim_write_q;
  logic slew_write_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      incr_write_q <= 1'b0;
      trim_write_q <= 1'b0;
      load_write_q <= 1'b0;
      step_write_q <= 1'b0;
      slew_write_q <= 1'b0;
    end else begin
      incr_write_q <= incr_commit;
      trim_write_q <= trim_commit;
      load_write_q <= load_commit;
      step_write_q <= step_commit;
      slew_write_q <= slew_commit;
    end
  end

  always_comb begin
    csr_tbase_ctl            = '0;
    csr_tbase_ctl.incr_write = incr_write_q;
    csr_tbase_ctl.incr       = incr_q;
    csr_tbase_ctl.trim_write = trim_write_q;
    csr_tbase_ctl.trim       = trim_q;
    csr_tbase_ctl.load_write = load_write_q;
    csr_tbase_ctl.load_time  = load_time_q;
    csr_tbase_ctl.step_write = step_write_q;
    csr_tbase_ctl.step       = step_q;
    csr_tbase_ctl.slew_write = slew_write_q;
    csr_tbase_ctl.slew       = slew_q;
    csr_tbase_ctl.slew_rate  = slew_rate_q;
  end

  // Snapshots of the live times
  logic [NsW-1:0] local_snap_q;
  logic [NsW-1:0] sched_snap_q;
  logic [NsW-1:0] offset_snap_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      local_snap_q <= '0;
    end else if (read_en && (bus_addr == AddrLocalFrac)) begin
      local_snap_q <= tbase_local_time.ns;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sched_snap_q <= '0;
    end else if (read_en && (bus_addr == AddrSchedFrac)) begin
      sched_snap_q <= tbase_sched_time.ns;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      offset_snap_q <= '0;
    end else if (read_en && (bus_addr == AddrOffsetFrac)) begin
      offset_snap_q <= tbase_sched_offset[TimeW-1:FracW];
    end
  end

  // Read
  always_comb begin
    bus_hit   = 1'b1;
    bus_rdata = '0;
    unique case (bus_addr)
      AddrIncrFrac:   bus_rdata = incr_q[IncrFracW-1:0];
      AddrIncrInt:    bus_rdata = 32'(incr_q[IncrW-1:IncrFracW]);
      AddrTrim:       bus_rdata = trim_q;
      AddrSlewRate:   bus_rdata = 32'(slew_rate_q);
      AddrLoadFrac:   bus_rdata = 32'(load_time_q.frac);
      AddrLoadNsLo:   bus_rdata = load_time_q.ns[31:0];
      AddrLoadNsHi:   bus_rdata = load_time_q.ns[63:32];
      AddrStepFrac:   bus_rdata = 32'(step_q[FracW-1:0]);
      AddrStepNsLo:   bus_rdata = step_q[47:16];
      AddrStepNsHi:   bus_rdata = step_q[79:48];
      AddrSlewFrac:   bus_rdata = 32'(slew_q[FracW-1:0]);
      AddrSlewNs:     bus_rdata = slew_q[47:16];
      AddrLocalFrac:  bus_rdata = 32'(tbase_local_time.frac);
      AddrLocalNsLo:  bus_rdata = local_snap_q[31:0];
      AddrLocalNsHi:  bus_rdata = local_snap_q[63:32];
      AddrSchedFrac:  bus_rdata = 32'(tbase_sched_time.frac);
      AddrSchedNsLo:  bus_rdata = sched_snap_q[31:0];
      AddrSchedNsHi:  bus_rdata = sched_snap_q[63:32];
      AddrOffsetFrac: bus_rdata = 32'(tbase_sched_offset[FracW-1:0]);
      AddrOffsetNsLo: bus_rdata = offset_snap_q[31:0];
      AddrOffsetNsHi: bus_rdata = offset_snap_q[63:32];
      default:        bus_hit = 1'b0;
    endcase
  end

endmodule
