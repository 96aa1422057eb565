// Assertions of abt_tbase
module abt_tbase_checker
  import abt_pkg::*;
(
    input logic           clk,
    input logic           rst_n,
    input abt_tbase_ctl_t csr_tbase_ctl,
    input logic           hold_tbase_ready,
    input logic           egate_tbase_ready,
    input abt_time_t      tbase_local_time,
    input abt_time_t      tbase_sched_time,
    input abt_offset_t    tbase_sched_offset,
    input abt_step_t      tbase_step,
    input logic           tbase_csr_busy,
    input logic           tbase_step_busy,
    input logic           tbase_csr_step_pending
);

  localparam logic [TimeW-1:0] LargestAdvance = TimeW'(1) << 25;
  localparam int unsigned CommitLatency = 7;

  logic [TimeW-1:0] local_advance;
  logic [TimeW-1:0] sched_advance;
  logic [TimeW-1:0] offset_expected;
  logic [TimeW-1:0] local_past;
  logic [TimeW-1:0] sched_past;
  logic [TimeW-1:0] offset_past;
  logic             past_valid_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      past_valid_q <= 1'b0;
      local_past   <= '0;
      sched_past   <= '0;
      offset_past  <= '0;
    end else begin
      past_valid_q <= 1'b1;
      local_past   <= tbase_local_time;
      sched_past   <= tbase_sched_time;
      offset_past  <= tbase_sched_offset;
    end
  end

  assign local_advance   = tbase_local_time - local_past;
  assign sched_advance   = tbase_sched_time - sched_past;
  assign offset_expected = offset_past - tbase_step.size;

  // Coherent exports
  a_offset_coherent :
  assert property (@(posedge clk) disable iff (!rst_n)
    (tbase_sched_time - tbase_local_time) == tbase_sched_offset);

  a_offset_not_negative :
  assert property (@(posedge clk) disable iff (!rst_n) !tbase_sched_offset[TimeW-1]);

  // Schedule time never runs backward
  a_sched_forward :
  assert property (@(posedge clk) disable iff (!rst_n) past_valid_q |-> !sched_advance[TimeW-1]);

  // Between steps local time advances by one increment
  a_local_advance :
  assert property (@(posedge clk) disable iff (!rst_n)
    past_valid_q && !tbase_step.valid |-> local_advance < LargestAdvance);

  a_offset_steady :
  assert property (@(posedge clk) disable iff (!rst_n)
    past_valid_q && !tbase_step.valid |-> tbase_sched_offset == offset_past);

  a_offset_backward :
  assert property (@(posedge clk) disable iff (!rst_n)
    past_valid_q && tbase_step.valid && tbase_step.size[TimeW-1] |->
      tbase_sched_offset == offset_expected);

  a_offset_forward :
  assert property (@(posedge clk) disable iff (!rst_n)
    past_valid_q && tbase_step.valid && !tbase_step.size[TimeW-1] |->
      tbase_sched_offset == offset_past);

  a_outputs_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {tbase_local_time, tbase_sched_time, tbase_sched_offset, tbase_step.valid, tbase_csr_busy}
  ));

  // Handshake. Pending falls only at a commit (or a reset), so a fall seen
  // in cycle c+1 stands for a commit in cycle c.
  logic                     pending_past_q;
  logic                     busy_past_q;
  logic                     ready_past_q;
  logic                     event_past_q;
  logic                     commit_seen;
  logic [CommitLatency-2:0] commit_history_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending_past_q   <= 1'b0;
      busy_past_q      <= 1'b0;
      ready_past_q     <= 1'b0;
      event_past_q     <= 1'b0;
      commit_history_q <= '0;
    end else begin
      pending_past_q   <= tbase_csr_step_pending;
      busy_past_q      <= tbase_step_busy;
      ready_past_q     <= hold_tbase_ready && egate_tbase_ready;
      event_past_q     <= tbase_step.valid;
      commit_history_q <= {commit_history_q[CommitLatency-3:0], commit_seen};
    end
  end

  assign commit_seen = pending_past_q && !tbase_csr_step_pending;

  a_commit_ready :
  assert property (@(posedge clk) disable iff (!rst_n) commit_seen |-> ready_past_q);

  a_commit_not_busy :
  assert property (@(posedge clk) disable iff (!rst_n) commit_seen |-> !busy_past_q);

  a_pending_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    pending_past_q && (!ready_past_q || busy_past_q) |-> tbase_csr_step_pending);

  a_busy_from_commit :
  assert property (@(posedge clk) disable iff (!rst_n)
    (tbase_step_busy && !busy_past_q) == commit_seen);

  a_event_after_commit :
  assert property (@(posedge clk) disable iff (!rst_n)
    tbase_step.valid == commit_history_q[CommitLatency-2]);

  a_event_while_busy :
  assert property (@(posedge clk) disable iff (!rst_n) tbase_step.valid |-> tbase_step_busy);

  a_busy_until_event :
  assert property (@(posedge clk) disable iff (!rst_n)
    busy_past_q && !tbase_step_busy |-> event_past_q);

  a_handshake_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {tbase_step_busy, tbase_csr_step_pending}
  ));

  // Commands are the csr's to check
  logic unused_ctl;

  assign unused_ctl = ^csr_tbase_ctl;

endmodule

bind abt_tbase abt_tbase_checker u_abt_tbase_checker (.*);
