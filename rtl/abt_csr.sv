// APB register block of the translator. We register the request at the end
// of the setup phase, execute it in the first access cycle once init_done
// is high, and answer with pready in the next cycle, so a normal access has
// one wait state. Decode and the read mux sit between the request flops and
// the response flops; the register groups live in their own modules.
module abt_csr
  import abt_pkg::*;
#(
    parameter int unsigned NumCells   = Cells,
    parameter int unsigned NumSlots   = Slots,
    parameter int unsigned NumStreams = Streams
) (
    input logic clk,
    input logic rst_n,

    // APB
    input  logic        psel,
    input  logic        penable,
    input  logic        pwrite,
    input  logic [11:0] paddr,
    input  logic [31:0] pwdata,
    output logic [31:0] prdata,
    output logic        pready,
    output logic        pslverr,

    output logic irq,
    input  logic init_done,

    // Time base
    output abt_tbase_ctl_t csr_tbase_ctl,
    input  abt_time_t      tbase_local_time,
    input  abt_time_t      tbase_sched_time,
    input  abt_offset_t    tbase_sched_offset,
    input  abt_step_t      tbase_step,
    input  logic           tbase_csr_busy,
    input  logic           tbase_csr_step_pending,

    // Unit configuration
    output abt_parse_cfg_t        csr_e2r_parse_cfg,
    output abt_parse_cfg_t        csr_r2e_parse_cfg,
    output abt_quota_cfg_t        csr_e2r_quota_cfg,
    output abt_quota_cfg_t        csr_r2e_quota_cfg,
    output abt_seq_cfg_t          csr_seq_cfg,
    output abt_hold_cfg_t         csr_hold_cfg,
    output logic           [31:0] csr_egate_latency,

    // Gate control
    output abt_qbv_ctl_t                    csr_qbv_ctl,
    output logic                            csr_qbv_read_bank,
    output logic            [QbvIndexW-1:0] csr_qbv_read_index,
    input  abt_gate_entry_t                 egate_csr_qbv_entry,
    input  abt_qbv_status_t                 egate_csr_qbv_status,
    input  logic                            egate_csr_qbv_switched,

    // Stream tables
    output logic                                 csr_e2r_table_write,
    output logic              [StreamIndexW-1:0] csr_e2r_table_index,
    output abt_stream_entry_t                    csr_e2r_table_entry,
    input  abt_stream_entry_t                    e2r_parse_csr_table_entry,
    output logic                                 csr_r2e_table_write,
    output logic              [StreamIndexW-1:0] csr_r2e_table_index,
    output abt_stream_entry_t                    csr_r2e_table_entry,
    input  abt_stream_entry_t                    r2e_parse_csr_table_entry,

    // Events
    input logic                 e2r_parse_csr_drop_valid,
    input abt_drop_e            e2r_parse_csr_drop_reason,
    input logic                 e2r_bufm_csr_drop_valid,
    input logic      [ CellW:0] e2r_bufm_csr_free_cells,
    input logic                 stamp_csr_sent,
    input logic                 r2e_parse_csr_drop_valid,
    input abt_drop_e            r2e_parse_csr_drop_reason,
    input logic                 r2e_bufm_csr_drop_valid,
    input logic      [ CellW:0] r2e_bufm_csr_free_cells,
    input logic                 seq_csr_drop_valid,
    input abt_drop_e            seq_csr_drop_reason,
    input logic                 seq_csr_gap_valid,
    input logic      [SeqW-1:0] seq_csr_gap_count,
    input logic                 seq_csr_resync,
    input logic                 hold_csr_drop_valid,
    input abt_drop_e            hold_csr_drop_reason,
    input logic                 hold_csr_late_release,
    input logic                 egate_csr_drop_valid,
    input abt_drop_e            egate_csr_drop_reason,
    input logic                 egate_csr_sent
);

  localparam logic [31:0] IdValue = 32'h4142_0100;

  localparam logic [11:0] AddrId = 12'h000;
  localparam logic [11:0] AddrStatus = 12'h004;
  localparam logic [11:0] AddrCtrl = 12'h008;
  localparam logic [11:0] AddrE2rTable = 12'h380;
  localparam logic [11:0] AddrR2eTable = 12'h3A0;

  localparam int unsigned InitDoneBit = 0;
  localparam int unsigned TbaseBusyBit = 1;
  localparam int unsigned StepPendingBit = 2;
  localparam int unsigned CounterClearBit = 0;

  typedef enum logic [1:0] {
    ApbIdle,
    ApbExec,
    ApbDone
  } apb_state_e;

  typedef struct packed {
    logic [11:0] addr;
    logic        write;
    logic [31:0] wdata;
  } apb_req_t;

  // Request
  apb_state_e state_q;
  apb_req_t   req_q;
  logic       setup;
  logic       exec;

  // An idle slave also takes a request in its access phase. A setup phase
  // in the first cycle after rst_n rises falls inside the reset synchronizer,
  // and the request is then first seen with penable high.
  assign setup = (state_q == ApbIdle) & psel;
  assign exec  = (state_q == ApbExec) & penable & init_done;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= ApbIdle;
    end else begin
      unique case (state_q)
        ApbIdle: if (setup) state_q <= ApbExec;
        ApbExec: if (exec) state_q <= ApbDone;
        ApbDone: state_q <= ApbIdle;
        default: state_q <= ApbIdle;
      endcase
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      req_q <= '0;
    end else if (setup) begin
      req_q.addr  <= paddr;
      req_q.write <= pwrite;
      req_q.wdata <= pwdata;
    end
  end

  // Register bus toward the groups
  logic bus_valid;
  logic aligned;

  assign aligned   = (req_q.addr[1:0] == 2'b00);
  assign bus_valid = exec & aligned;

  // Global registers
  logic        global_hit;
  logic        global_refuse;
  logic [31:0] global_rdata;
  logic        counter_clear;

  always_comb begin
    global_hit    = 1'b1;
    global_refuse = 1'b0;
    global_rdata  = '0;
    unique case (req_q.addr)
      AddrId: begin
        global_rdata  = IdValue;
        global_refuse = 1'b1;
      end
      AddrStatus: begin
        global_rdata[InitDoneBit]    = init_done;
        global_rdata[TbaseBusyBit]   = tbase_csr_busy;
        global_rdata[StepPendingBit] = tbase_csr_step_pending;
        global_refuse                = 1'b1;
      end
      AddrCtrl: ;
      default:  global_hit = 1'b0;
    endcase
  end

  assign counter_clear = bus_valid & req_q.write & (req_q.addr == AddrCtrl) &
                         req_q.wdata[CounterClearBit];

  // Groups
  logic        irq_hit;
  logic        irq_refuse;
  logic [31:0] irq_rdata;
  logic        time_hit;
  logic        time_refuse;
  logic [31:0] time_rdata;
  logic        config_hit;
  logic        config_refuse;
  logic [31:0] config_rdata;
  logic        qbv_hit;
  logic        qbv_refuse;
  logic [31:0] qbv_rdata;
  logic        e2r_table_hit;
  logic        e2r_table_refuse;
  logic [31:0] e2r_table_rdata;
  logic        r2e_table_hit;
  logic        r2e_table_refuse;
  logic [31:0] r2e_table_rdata;
  logic        counters_hit;
  logic [31:0] counters_rdata;

  abt_csr_irq u_irq (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .bus_valid               (bus_valid),
      .bus_write               (req_q.write),
      .bus_addr                (req_q.addr),
      .bus_wdata               (req_q.wdata),
      .bus_hit                 (irq_hit),
      .bus_refuse              (irq_refuse),
      .bus_rdata               (irq_rdata),
      .e2r_parse_csr_drop_valid(e2r_parse_csr_drop_valid),
      .e2r_bufm_csr_drop_valid (e2r_bufm_csr_drop_valid),
      .r2e_parse_csr_drop_valid(r2e_parse_csr_drop_valid),
      .r2e_bufm_csr_drop_valid (r2e_bufm_csr_drop_valid),
      .seq_csr_drop_valid      (seq_csr_drop_valid),
      .hold_csr_drop_valid     (hold_csr_drop_valid),
      .egate_csr_drop_valid    (egate_csr_drop_valid),
      .tbase_step_valid        (tbase_step.valid),
      .egate_csr_qbv_switched  (egate_csr_qbv_switched),
      .e2r_bufm_csr_free_cells (e2r_bufm_csr_free_cells),
      .r2e_bufm_csr_free_cells (r2e_bufm_csr_free_cells),
      .seq_csr_resync          (seq_csr_resync),
      .irq                     (irq)
  );

  abt_csr_time u_time (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .bus_valid             (bus_valid),
      .bus_write             (req_q.write),
      .bus_addr              (req_q.addr),
      .bus_wdata             (req_q.wdata),
      .bus_hit               (time_hit),
      .bus_refuse            (time_refuse),
      .bus_rdata             (time_rdata),
      .csr_tbase_ctl         (csr_tbase_ctl),
      .tbase_local_time      (tbase_local_time),
      .tbase_sched_time      (tbase_sched_time),
      .tbase_sched_offset    (tbase_sched_offset),
      .tbase_csr_step_pending(tbase_csr_step_pending)
  );

  abt_csr_config #(
      .NumCells(NumCells),
      .NumSlots(NumSlots)
  ) u_config (
      .clk              (clk),
      .rst_n            (rst_n),
      .bus_valid        (bus_valid),
      .bus_write        (req_q.write),
      .bus_addr         (req_q.addr),
      .bus_wdata        (req_q.wdata),
      .bus_hit          (config_hit),
      .bus_refuse       (config_refuse),
      .bus_rdata        (config_rdata),
      .csr_e2r_parse_cfg(csr_e2r_parse_cfg),
      .csr_r2e_parse_cfg(csr_r2e_parse_cfg),
      .csr_e2r_quota_cfg(csr_e2r_quota_cfg),
      .csr_r2e_quota_cfg(csr_r2e_quota_cfg),
      .csr_seq_cfg      (csr_seq_cfg),
      .csr_hold_cfg     (csr_hold_cfg),
      .csr_egate_latency(csr_egate_latency)
  );

  abt_csr_qbv u_qbv (
      .clk                 (clk),
      .rst_n               (rst_n),
      .bus_valid           (bus_valid),
      .bus_write           (req_q.write),
      .bus_addr            (req_q.addr),
      .bus_wdata           (req_q.wdata),
      .bus_hit             (qbv_hit),
      .bus_refuse          (qbv_refuse),
      .bus_rdata           (qbv_rdata),
      .csr_qbv_ctl         (csr_qbv_ctl),
      .csr_qbv_read_bank   (csr_qbv_read_bank),
      .csr_qbv_read_index  (csr_qbv_read_index),
      .egate_csr_qbv_entry (egate_csr_qbv_entry),
      .egate_csr_qbv_status(egate_csr_qbv_status)
  );

  abt_csr_table #(
      .Base      (AddrE2rTable),
      .NumStreams(NumStreams)
  ) u_e2r_table (
      .clk             (clk),
      .rst_n           (rst_n),
      .bus_valid       (bus_valid),
      .bus_write       (req_q.write),
      .bus_addr        (req_q.addr),
      .bus_wdata       (req_q.wdata),
      .bus_hit         (e2r_table_hit),
      .bus_refuse      (e2r_table_refuse),
      .bus_rdata       (e2r_table_rdata),
      .table_write     (csr_e2r_table_write),
      .table_index     (csr_e2r_table_index),
      .table_entry     (csr_e2r_table_entry),
      .table_read_entry(e2r_parse_csr_table_entry)
  );

  abt_csr_table #(
      .Base      (AddrR2eTable),
      .NumStreams(NumStreams)
  ) u_r2e_table (
      .clk             (clk),
      .rst_n           (rst_n),
      .bus_valid       (bus_valid),
      .bus_write       (req_q.write),
      .bus_addr        (req_q.addr),
      .bus_wdata       (req_q.wdata),
      .bus_hit         (r2e_table_hit),
      .bus_refuse      (r2e_table_refuse),
      .bus_rdata       (r2e_table_rdata),
      .table_write     (csr_r2e_table_write),
      .table_index     (csr_r2e_table_index),
      .table_entry     (csr_r2e_table_entry),
      .table_read_entry(r2e_parse_csr_table_entry)
  );

  abt_csr_counters u_counters (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .bus_valid                (bus_valid),
      .bus_write                (req_q.write),
      .bus_addr                 (req_q.addr),
      .clear_all                (counter_clear),
      .bus_hit                  (counters_hit),
      .bus_rdata                (counters_rdata),
      .e2r_parse_csr_drop_valid (e2r_parse_csr_drop_valid),
      .e2r_parse_csr_drop_reason(e2r_parse_csr_drop_reason),
      .e2r_bufm_csr_drop_valid  (e2r_bufm_csr_drop_valid),
      .stamp_csr_sent           (stamp_csr_sent),
      .r2e_parse_csr_drop_valid (r2e_parse_csr_drop_valid),
      .r2e_parse_csr_drop_reason(r2e_parse_csr_drop_reason),
      .r2e_bufm_csr_drop_valid  (r2e_bufm_csr_drop_valid),
      .seq_csr_drop_valid       (seq_csr_drop_valid),
      .seq_csr_drop_reason      (seq_csr_drop_reason),
      .seq_csr_gap_valid        (seq_csr_gap_valid),
      .seq_csr_gap_count        (seq_csr_gap_count),
      .seq_csr_resync           (seq_csr_resync),
      .hold_csr_drop_valid      (hold_csr_drop_valid),
      .hold_csr_drop_reason     (hold_csr_drop_reason),
      .hold_csr_late_release    (hold_csr_late_release),
      .egate_csr_drop_valid     (egate_csr_drop_valid),
      .egate_csr_drop_reason    (egate_csr_drop_reason),
      .egate_csr_sent           (egate_csr_sent)
  );

  // Response
  logic        hit;
  logic        refuse;
  logic [31:0] rdata;
  logic        error;

  assign hit = global_hit | irq_hit | time_hit | config_hit | qbv_hit | e2r_table_hit |
               r2e_table_hit | counters_hit;

  // The groups decode disjoint addresses and drive 0 when not hit
  assign refuse = global_refuse | irq_refuse | time_refuse | config_refuse | qbv_refuse |
                  e2r_table_refuse | r2e_table_refuse;

  assign rdata = global_rdata | irq_rdata | time_rdata | config_rdata | qbv_rdata |
                 e2r_table_rdata | r2e_table_rdata | counters_rdata;

  assign error = ~aligned | ~hit | (req_q.write & refuse);

  logic        pready_q;
  logic        pslverr_q;
  logic [31:0] prdata_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pready_q  <= 1'b0;
      pslverr_q <= 1'b0;
    end else begin
      pready_q  <= exec;
      pslverr_q <= exec & error;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prdata_q <= '0;
    end else if (exec) begin
      prdata_q <= (req_q.write || error) ? '0 : rdata;
    end
  end

  assign pready  = pready_q;
  assign pslverr = pslverr_q;
  assign prdata  = prdata_q;

  // The step size is for hold and egate; only the event raises an interrupt
  logic unused_step_size;
  assign unused_step_size = ^tbase_step.size;

endmodule
