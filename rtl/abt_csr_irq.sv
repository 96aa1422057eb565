// Interrupt status, enable and free-cell thresholds of abt_csr. Causes are
// registered once, so a cause at a port in cycle c sets its status bit and
// irq at the end of cycle c+1. A new cause wins over a write-one-to-clear
// of the same bit in the same cycle.
module abt_csr_irq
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

    // Causes
    input logic           e2r_parse_csr_drop_valid,
    input logic           e2r_bufm_csr_drop_valid,
    input logic           r2e_parse_csr_drop_valid,
    input logic           r2e_bufm_csr_drop_valid,
    input logic           seq_csr_drop_valid,
    input logic           hold_csr_drop_valid,
    input logic           egate_csr_drop_valid,
    input logic           tbase_step_valid,
    input logic           egate_csr_qbv_switched,
    input logic [CellW:0] e2r_bufm_csr_free_cells,
    input logic [CellW:0] r2e_bufm_csr_free_cells,
    input logic           seq_csr_resync,

    output logic irq
);

  localparam int unsigned FreeW = CellW + 1;

  localparam logic [11:0] AddrIrqStatus = 12'h010;
  localparam logic [11:0] AddrIrqEnable = 12'h014;
  localparam logic [11:0] AddrE2rFreeThreshold = 12'h018;
  localparam logic [11:0] AddrR2eFreeThreshold = 12'h01C;
  localparam logic [11:0] AddrE2rFreeCells = 12'h020;
  localparam logic [11:0] AddrR2eFreeCells = 12'h024;

  typedef struct packed {
    logic resync;
    logic r2e_free_low;
    logic e2r_free_low;
    logic qbv_switch;
    logic step;
    logic r2e_drop;
    logic e2r_drop;
  } irq_bits_t;

  localparam int unsigned IrqW = $bits(irq_bits_t);

  // Input stage
  logic             e2r_drop_q;
  logic             r2e_drop_q;
  logic             step_q;
  logic             qbv_switched_q;
  logic             resync_q;
  logic [FreeW-1:0] e2r_free_q;
  logic [FreeW-1:0] r2e_free_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      e2r_drop_q     <= 1'b0;
      r2e_drop_q     <= 1'b0;
      step_q         <= 1'b0;
      qbv_switched_q <= 1'b0;
      resync_q       <= 1'b0;
      e2r_free_q     <= '0;
      r2e_free_q     <= '0;
    end else begin
      e2r_drop_q <= e2r_parse_csr_drop_valid | e2r_bufm_csr_drop_valid;
      r2e_drop_q     <= r2e_parse_csr_drop_valid | r2e_bufm_csr_drop_valid |
                        seq_csr_drop_valid | hold_csr_drop_valid | egate_csr_drop_valid;
      step_q <= tbase_step_valid;
      qbv_switched_q <= egate_csr_qbv_switched;
      resync_q <= seq_csr_resync;
      e2r_free_q <= e2r_bufm_csr_free_cells;
      r2e_free_q <= r2e_bufm_csr_free_cells;
    end
  end

  // Register writes
  logic write_en;
  logic status_write;
  logic enable_write;
  logic e2r_threshold_write;
  logic r2e_threshold_write;

  assign write_en            = bus_valid & bus_write;
  assign status_write        = write_en & (bus_addr == AddrIrqStatus);
  assign enable_write        = write_en & (bus_addr == AddrIrqEnable);
  assign e2r_threshold_write = write_en & (bus_addr == AddrE2rFreeThreshold);
  assign r2e_threshold_write = write_en & (bus_addr == AddrR2eFreeThreshold);

  logic      [FreeW-1:0] e2r_threshold_q;
  logic      [FreeW-1:0] r2e_threshold_q;
  irq_bits_t             enable_q;
  irq_bits_t             enable_d;

  assign enable_d = enable_write ? irq_bits_t'(bus_wdata[IrqW-1:0]) : enable_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      enable_q <= '0;
    end else if (enable_write) begin
      enable_q <= enable_d;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      e2r_threshold_q <= '0;
    end else if (e2r_threshold_write) begin
      e2r_threshold_q <= bus_wdata[FreeW-1:0];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      r2e_threshold_q <= '0;
    end else if (r2e_threshold_write) begin
      r2e_threshold_q <= bus_wdata[FreeW-1:0];
    end
  end

  // Status
  irq_bits_t cause;
  irq_bits_t clear_mask;
  irq_bits_t status_q;
  irq_bits_t status_d;
  logic      irq_q;

  always_comb begin
    cause              = '0;
    cause.e2r_drop     = e2r_drop_q;
    cause.r2e_drop     = r2e_drop_q;
    cause.step         = step_q;
    cause.qbv_switch   = qbv_switched_q;
    cause.e2r_free_low = (e2r_free_q < e2r_threshold_q);
    cause.r2e_free_low = (r2e_free_q < r2e_threshold_q);
    cause.resync       = resync_q;
  end

  assign clear_mask = status_write ? irq_bits_t'(bus_wdata[IrqW-1:0]) : '0;
  assign status_d   = (status_q & ~clear_mask) | cause;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      status_q <= '0;
      irq_q    <= 1'b0;
    end else begin
      status_q <= status_d;
      irq_q    <= |(status_d & enable_d);
    end
  end

  assign irq = irq_q;

  logic unused_wdata;
  assign unused_wdata = ^bus_wdata[31:FreeW];

  // Read
  always_comb begin
    bus_hit   = 1'b1;
    bus_rdata = '0;
    unique case (bus_addr)
      AddrIrqStatus:        bus_rdata = 32'(status_q);
      AddrIrqEnable:        bus_rdata = 32'(enable_q);
      AddrE2rFreeThreshold: bus_rdata = 32'(e2r_threshold_q);
      AddrR2eFreeThreshold: bus_rdata = 32'(r2e_threshold_q);
      AddrE2rFreeCells:     bus_rdata = 32'(e2r_free_q);
      AddrR2eFreeCells:     bus_rdata = 32'(r2e_free_q);
      default:              bus_hit = 1'b0;
    endcase
  end

  // Free-cell levels are read-only
  assign bus_refuse = (bus_addr == AddrE2rFreeCells) | (bus_addr == AddrR2eFreeCells);

endmodule
