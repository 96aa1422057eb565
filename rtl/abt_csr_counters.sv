// Drop, sequence and frame counters of abt_csr. Event pulses are registered
// once and added in the next cycle, so a pulse at a port in cycle c shows
// in the counter from cycle c+2. Every pulse is counted, even two with the
// same reason in one cycle.
module abt_csr_counters
  import abt_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Register bus
    input  logic        bus_valid,
    input  logic        bus_write,
    input  logic [11:0] bus_addr,
    input  logic        clear_all,
    output logic        bus_hit,
    output logic [31:0] bus_rdata,

    // Events
    input logic                 e2r_parse_csr_drop_valid,
    input abt_drop_e            e2r_parse_csr_drop_reason,
    input logic                 e2r_bufm_csr_drop_valid,
    input logic                 stamp_csr_sent,
    input logic                 r2e_parse_csr_drop_valid,
    input abt_drop_e            r2e_parse_csr_drop_reason,
    input logic                 r2e_bufm_csr_drop_valid,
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

  localparam int unsigned CountW = 32;
  localparam int unsigned IncW = 3;
  localparam int unsigned CodeW = 4;

  // Reasons the Ethernet-to-radio path reports
  localparam logic [DropReasons-1:0] E2rReasons = (DropReasons)'(
    (1 << DropMacError) | (1 << DropRunt) | (1 << DropEarlyLast) |
    (1 << DropOversize) | (1 << DropNoBuffer) | (1 << DropStartup));

  localparam logic [11:0] AddrE2rDrop = 12'h400;
  localparam logic [11:0] AddrR2eDrop = 12'h440;
  localparam logic [11:0] AddrSeqGap = 12'h480;
  localparam logic [11:0] AddrSeqResync = 12'h484;
  localparam logic [11:0] AddrLateRelease = 12'h488;
  localparam logic [11:0] AddrE2rSent = 12'h48C;
  localparam logic [11:0] AddrR2eSent = 12'h490;

  typedef struct packed {
    logic      valid;
    abt_drop_e reason;
  } drop_t;

  // Input stage
  drop_t            e2r_parse_drop_q;
  logic             e2r_bufm_drop_q;
  logic             e2r_sent_q;
  drop_t            r2e_parse_drop_q;
  logic             r2e_bufm_drop_q;
  drop_t            seq_drop_q;
  logic             seq_gap_valid_q;
  logic  [SeqW-1:0] seq_gap_count_q;
  logic             seq_resync_q;
  drop_t            hold_drop_q;
  logic             hold_late_release_q;
  drop_t            egate_drop_q;
  logic             r2e_sent_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      e2r_parse_drop_q.valid <= 1'b0;
      e2r_bufm_drop_q        <= 1'b0;
      e2r_sent_q             <= 1'b0;
      r2e_parse_drop_q.valid <= 1'b0;
      r2e_bufm_drop_q        <= 1'b0;
      seq_drop_q.valid       <= 1'b0;
      seq_gap_valid_q        <= 1'b0;
      seq_resync_q           <= 1'b0;
      hold_drop_q.valid      <= 1'b0;
      hold_late_release_q    <= 1'b0;
      egate_drop_q.valid     <= 1'b0;
      r2e_sent_q             <= 1'b0;
    end else begin
      e2r_parse_drop_q.valid <= e2r_parse_csr_drop_valid;
      e2r_bufm_drop_q        <= e2r_bufm_csr_drop_valid;
      e2r_sent_q             <= stamp_csr_sent;
      r2e_parse_drop_q.valid <= r2e_parse_csr_drop_valid;
      r2e_bufm_drop_q        <= r2e_bufm_csr_drop_valid;
      seq_drop_q.valid       <= seq_csr_drop_valid;
      seq_gap_valid_q        <= seq_csr_gap_valid;
      seq_resync_q           <= seq_csr_resync;
      hold_drop_q.valid      <= hold_csr_drop_valid;
      hold_late_release_q    <= hold_csr_late_release;
      egate_drop_q.valid     <= egate_csr_drop_valid;
      r2e_sent_q             <= egate_csr_sent;
    end
  end

  // Reasons and the gap count are data, loaded only with their pulse
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      e2r_parse_drop_q.reason <= DropMacError;
      r2e_parse_drop_q.reason <= DropMacError;
      seq_drop_q.reason       <= DropMacError;
      hold_drop_q.reason      <= DropMacError;
      egate_drop_q.reason     <= DropMacError;
      seq_gap_count_q         <= '0;
    end else begin
      if (e2r_parse_csr_drop_valid) begin
        e2r_parse_drop_q.reason <= e2r_parse_csr_drop_reason;
      end
      if (r2e_parse_csr_drop_valid) begin
        r2e_parse_drop_q.reason <= r2e_parse_csr_drop_reason;
      end
      if (seq_csr_drop_valid) begin
        seq_drop_q.reason <= seq_csr_drop_reason;
      end
      if (hold_csr_drop_valid) begin
        hold_drop_q.reason <= hold_csr_drop_reason;
      end
      if (egate_csr_drop_valid) begin
        egate_drop_q.reason <= egate_csr_drop_reason;
      end
      if (seq_csr_gap_valid) begin
        seq_gap_count_q <= seq_csr_gap_count;
      end
    end
  end

  function automatic logic [IncW-1:0] hits(input drop_t drop, input abt_drop_e reason);
    return IncW'(drop.valid && (drop.reason == reason));
  endfunction

  // Increments per reason
  logic [DropReasons-1:0][IncW-1:0] e2r_inc;
  logic [DropReasons-1:0][IncW-1:0] r2e_inc;

  always_comb begin
    for (int code = 0; code < DropReasons; code++) begin
      e2r_inc[code] = '0;
      if (E2rReasons[code]) begin
        e2r_inc[code] = hits(e2r_parse_drop_q, abt_drop_e'(code));
      end
      r2e_inc[code] = hits(r2e_parse_drop_q, abt_drop_e'(code));
      r2e_inc[code] = r2e_inc[code] + hits(seq_drop_q, abt_drop_e'(code));
      r2e_inc[code] = r2e_inc[code] + hits(hold_drop_q, abt_drop_e'(code));
      r2e_inc[code] = r2e_inc[code] + hits(egate_drop_q, abt_drop_e'(code));
    end
    e2r_inc[DropNoBuffer] = e2r_inc[DropNoBuffer] + IncW'(e2r_bufm_drop_q);
    r2e_inc[DropNoBuffer] = r2e_inc[DropNoBuffer] + IncW'(r2e_bufm_drop_q);
  end

  // Clears
  logic             write_en;
  logic             e2r_block;
  logic             r2e_block;
  logic [CodeW-1:0] code_sel;

  assign write_en  = bus_valid & bus_write;
  assign e2r_block = (bus_addr[11:6] == AddrE2rDrop[11:6]);
  assign r2e_block = (bus_addr[11:6] == AddrR2eDrop[11:6]);
  assign code_sel  = bus_addr[5:2];

  // Drop counters
  logic [DropReasons-1:0][CountW-1:0] e2r_count;
  logic [DropReasons-1:0][CountW-1:0] r2e_count;

  for (genvar code = 0; code < DropReasons; code++) begin : g_drop
    if (E2rReasons[code]) begin : g_e2r
      abt_csr_counter #(
          .Width(CountW),
          .IncW (IncW)
      ) u_e2r (
          .clk  (clk),
          .rst_n(rst_n),
          .clear(clear_all | (write_en & e2r_block & (code_sel == CodeW'(code)))),
          .inc  (e2r_inc[code]),
          .count(e2r_count[code])
      );
    end else begin : g_e2r_none
      // No counter for a reason this path never reports
      logic unused_inc;
      assign unused_inc      = ^e2r_inc[code];
      assign e2r_count[code] = '0;
    end

    abt_csr_counter #(
        .Width(CountW),
        .IncW (IncW)
    ) u_r2e (
        .clk  (clk),
        .rst_n(rst_n),
        .clear(clear_all | (write_en & r2e_block & (code_sel == CodeW'(code)))),
        .inc  (r2e_inc[code]),
        .count(r2e_count[code])
    );
  end

  // Sequence and frame counters
  logic [CountW-1:0] seq_gap_count;
  logic [CountW-1:0] seq_resync_count;
  logic [CountW-1:0] late_release_count;
  logic [CountW-1:0] e2r_sent_count;
  logic [CountW-1:0] r2e_sent_count;

  abt_csr_counter #(
      .Width(CountW),
      .IncW (SeqW)
  ) u_seq_gap (
      .clk  (clk),
      .rst_n(rst_n),
      .clear(clear_all | (write_en & (bus_addr == AddrSeqGap))),
      .inc  (seq_gap_valid_q ? seq_gap_count_q : '0),
      .count(seq_gap_count)
  );

  abt_csr_counter #(
      .Width(CountW),
      .IncW (1)
  ) u_seq_resync (
      .clk  (clk),
      .rst_n(rst_n),
      .clear(clear_all | (write_en & (bus_addr == AddrSeqResync))),
      .inc  (seq_resync_q),
      .count(seq_resync_count)
  );

  abt_csr_counter #(
      .Width(CountW),
      .IncW (1)
  ) u_late_release (
      .clk  (clk),
      .rst_n(rst_n),
      .clear(clear_all | (write_en & (bus_addr == AddrLateRelease))),
      .inc  (hold_late_release_q),
      .count(late_release_count)
  );

  abt_csr_counter #(
      .Width(CountW),
      .IncW (1)
  ) u_e2r_sent (
      .clk  (clk),
      .rst_n(rst_n),
      .clear(clear_all | (write_en & (bus_addr == AddrE2rSent))),
      .inc  (e2r_sent_q),
      .count(e2r_sent_count)
  );

  abt_csr_counter #(
      .Width(CountW),
      .IncW (1)
  ) u_r2e_sent (
      .clk  (clk),
      .rst_n(rst_n),
      .clear(clear_all | (write_en & (bus_addr == AddrR2eSent))),
      .inc  (r2e_sent_q),
      .count(r2e_sent_count)
  );

  // Read
  always_comb begin
    bus_hit   = 1'b0;
    bus_rdata = '0;
    if (e2r_block && (code_sel < CodeW'(DropReasons)) && E2rReasons[code_sel]) begin
      bus_hit   = 1'b1;
      bus_rdata = e2r_count[code_sel];
    end else if (r2e_block && (code_sel < CodeW'(DropReasons))) begin
      bus_hit   = 1'b1;
      bus_rdata = r2e_count[code_sel];
    end else begin
      unique case (bus_addr)
        AddrSeqGap: begin
          bus_hit   = 1'b1;
          bus_rdata = seq_gap_count;
        end
        AddrSeqResync: begin
          bus_hit   = 1'b1;
          bus_rdata = seq_resync_count;
        end
        AddrLateRelease: begin
          bus_hit   = 1'b1;
          bus_rdata = late_release_count;
        end
        AddrE2rSent: begin
          bus_hit   = 1'b1;
          bus_rdata = e2r_sent_count;
        end
        AddrR2eSent: begin
          bus_hit   = 1'b1;
          bus_rdata = r2e_sent_count;
        end
        default: ;
      endcase
    end
  end

endmodule
