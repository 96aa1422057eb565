// Transmission selection. Each queue head goes through a short pipeline that
// finds its time to close, how far its schedule time lies ahead and whether
// it fits before its gate closes; the highest eligible class is then taken
// and requested from the buffer. A head longer than its class's longest open
// window is requested with discard set instead, and counted as a drop.
module abt_egate_select
  import abt_pkg::*;
  import abt_egate_pkg::*;
#(
    parameter int unsigned NumCells = Cells,
    parameter int unsigned LeadNs = 160,
    parameter int unsigned DropSlackNs = 32,
    localparam int unsigned PtrW = $clog2(NumCells)
) (
    input logic clk,
    input logic rst_n,

    input abt_time_t tbase_local_time,
    input abt_time_t tbase_sched_time,

    input  logic             [Classes-1:0]           head_valid,
    input  logic             [Classes-1:0]           head_new,
    input  logic             [Classes-1:0][PtrW-1:0] head_cell,
    input  abt_egate_entry_t [Classes-1:0]           head_entry,
    output logic                                     deq_valid,
    output logic             [ ClassW-1:0]           deq_class,
    input  logic                                     deq_ready,

    input logic [Classes-1:0]              gcl_gates,
    input logic                            gcl_pause,
    input logic                            gcl_settled,
    input logic [Classes-1:0][       31:0] gcl_close_rel,
    input logic [Classes-1:0]              gcl_close_never,
    input logic [Classes-1:0][WindowW-1:0] gcl_longest,
    input logic [Classes-1:0]              gcl_longest_never,

    input  logic             tx_room,
    output logic             frame_valid,
    output abt_egate_frame_t frame,

    output logic             egate_bufm_req_valid,
    input  logic             egate_bufm_req_ready,
    output logic [CellW-1:0] egate_bufm_req_head,
    output logic             egate_bufm_req_discard,

    output logic      egate_csr_drop_valid,
    output abt_drop_e egate_csr_drop_reason
);

  localparam int unsigned AgeW = 2;
  localparam logic [AgeW-1:0] AgeReady = 2'd3;

  // Times of the previous clock. Close times come relative to local time
  // two clocks before that, and drift is the time passed since.
  logic [31:0] local_q;
  logic [31:0] local_d_q;
  logic [31:0] drift_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      local_q   <= '0;
      local_d_q <= '0;
      drift_q   <= '0;
    end else begin
      local_q   <= tbase_local_time.ns[31:0];
      local_d_q <= local_q;
      drift_q   <= tbase_local_time.ns[31:0] - local_d_q;
    end
  end

  // Per-class pipeline: time left, then the total need, then the verdict
  logic [Classes-1:0]           ahead_near;
  logic [Classes-1:0][AgeW-1:0] age_q;
  logic [Classes-1:0][    31:0] left_q;
  logic [Classes-1:0][    31:0] ahead_q;
  logic [Classes-1:0][    31:0] total_q;
  logic [Classes-1:0]           soon_q;
  logic [Classes-1:0]           long_q;
  logic [Classes-1:0]           pass_q;

  for (genvar c = 0; c < Classes; c++) begin : g_near
    assign ahead_near[c] = ($signed(ahead_q[c]) <= $signed(LeadNs));
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      age_q   <= '0;
      left_q  <= '0;
      ahead_q <= '0;
      total_q <= '0;
      soon_q  <= '0;
      long_q  <= '0;
      pass_q  <= '0;
    end else begin
      for (int c = 0; c < Classes; c++) begin
        if (head_new[c] || !head_valid[c]) begin
          age_q[c]  <= '0;
          soon_q[c] <= 1'b0;
        end else if (age_q[c] != AgeReady) begin
          age_q[c] <= age_q[c] + 1'b1;
        end

        // Time left and time ahead are taken against the same clock, so
        // that S + need may reach the close exactly
        left_q[c]  <= gcl_close_rel[c] - drift_q;
        ahead_q[c] <= head_entry[c].sched_ns - tbase_sched_time.ns[31:0];

        // Once due soon a head stays so, which keeps a long wait wrap-safe
        if (!head_new[c] && head_valid[c] && (age_q[c] != '0) &&
            (!head_entry[c].gated || ahead_near[c])) begin
          soon_q[c] <= 1'b1;
        end
        total_q[c] <= {16'd0, head_entry[c].need} +
                      ((head_entry[c].gated && !ahead_q[c][31]) ? ahead_q[c] : 32'd0);
        long_q[c]  <= !gcl_longest_never[c] &&
                      ({1'b0, head_entry[c].need} + WindowW'(DropSlackNs) > gcl_longest[c]);
        pass_q[c]  <= gcl_gates[c] &&
                      (gcl_close_never[c] ||
                       (gcl_settled && !left_q[c][31] && (left_q[c] >= total_q[c])));
      end
    end
  end

  // Candidates
  logic [Classes-1:0] ready_heads;
  logic [Classes-1:0] send_cand;
  logic [Classes-1:0] drop_cand;
  logic               req_busy_q;
  logic               take;
  logic               take_drop;
  logic [ ClassW-1:0] take_class;

  for (genvar c = 0; c < Classes; c++) begin : g_cand
    assign ready_heads[c] = head_valid[c] && !head_new[c] && (age_q[c] == AgeReady);
    assign send_cand[c]   = ready_heads[c] && pass_q[c] && soon_q[c] && !long_q[c];
    assign drop_cand[c]   = ready_heads[c] && long_q[c];
  end

  // Strict priority, class 7 first, drops ahead of sends
  always_comb begin
    take       = 1'b0;
    take_drop  = 1'b0;
    take_class = '0;
    for (int c = 0; c < Classes; c++) begin
      if (send_cand[c] && tx_room) begin
        take       = 1'b1;
        take_class = ClassW'(c);
      end
    end
    for (int c = 0; c < Classes; c++) begin
      if (drop_cand[c]) begin
        take       = 1'b1;
        take_drop  = 1'b1;
        take_class = ClassW'(c);
      end
    end
    if (req_busy_q || !deq_ready || gcl_pause) begin
      take = 1'b0;
    end
  end

  assign deq_valid = take;
  assign deq_class = take_class;

  // Buffer request and drop report
  logic                         req_discard_q;
  logic             [CellW-1:0] req_head_q;
  logic                         drop_q;
  abt_egate_frame_t             frame_q;
  logic                         frame_valid_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      req_busy_q    <= 1'b0;
      req_discard_q <= 1'b0;
      req_head_q    <= '0;
      drop_q        <= 1'b0;
      frame_q       <= '0;
      frame_valid_q <= 1'b0;
    end else begin
      drop_q        <= req_busy_q && egate_bufm_req_ready && req_discard_q;
      frame_valid_q <= 1'b0;
      if (take) begin
        req_busy_q       <= 1'b1;
        req_discard_q    <= take_drop;
        req_head_q       <= CellW'(head_cell[take_class]);
        frame_valid_q    <= !take_drop;
        frame_q.gated    <= head_entry[take_class].gated;
        frame_q.sched_ns <= head_entry[take_class].sched_ns;
        frame_q.sched_fr <= head_entry[take_class].sched_fr;
        frame_q.sync     <= head_entry[take_class].sync;
        frame_q.vlan     <= head_entry[take_class].vlan;
      end else if (egate_bufm_req_ready) begin
        req_busy_q <= 1'b0;
      end
    end
  end

  assign frame_valid            = frame_valid_q;
  assign frame                  = frame_q;
  assign egate_bufm_req_valid   = req_busy_q;
  assign egate_bufm_req_head    = req_head_q;
  assign egate_bufm_req_discard = req_discard_q;
  assign egate_csr_drop_valid   = drop_q;
  assign egate_csr_drop_reason  = DropGateWindow;

  // Selection works on whole nanoseconds
  logic unused_select;
  assign unused_select = ^{tbase_local_time.frac, tbase_sched_time.frac,
                           tbase_local_time.ns[63:32], tbase_sched_time.ns[63:32]};

endmodule
