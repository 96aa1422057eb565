// Assertions of abt_seq, bound to every instance
module abt_seq_checker
  import abt_pkg::*;
#(
    parameter int unsigned NumStreams = Streams,
    parameter int unsigned IndexW = 8
) (
    input logic                       clk,
    input logic                       rst_n,
    input logic                       init_done,
    input logic                       bufm_seq_commit_valid,
    input logic                       bufm_seq_commit_ready,
    input abt_desc_t                  bufm_seq_commit_desc,
    input logic                       seq_hold_valid,
    input logic                       seq_hold_ready,
    input abt_desc_t                  seq_hold_desc,
    input logic                       seq_egate_valid,
    input logic                       seq_egate_ready,
    input abt_desc_t                  seq_egate_desc,
    input logic                       seq_bufm_free_valid,
    input logic                       seq_bufm_free_ready,
    input abt_free_t                  seq_bufm_free,
    input logic                       seq_csr_drop_valid,
    input abt_drop_e                  seq_csr_drop_reason,
    input logic                       seq_csr_gap_valid,
    input logic                       seq_csr_resync,
    input logic                       valid_q1,
    input logic                       hazard_q1,
    input logic                       forward_q1,
    input logic                       write_q4,
    input logic                       ram_en,
    input logic                       commit_fire,
    input logic                       commit_bypass,
    input logic                       hold_push,
    input logic                       hold_push_ready,
    input logic                       egate_push,
    input logic                       egate_push_ready,
    input logic                       free_push,
    input logic                       free_push_ready,
    input logic                       accept_q6,
    input logic                       drop_q6,
    input logic      [    IndexW-1:0] index_q1,
    input logic      [    IndexW-1:0] index_q4,
    input logic                       accept_q4,
    input logic                       jumped_q4,
    input logic                       scrub_read,
    input logic                       scrub_urgent,
    input logic      [NumStreams-1:0] stale
);

  // Longest run of cycles without a scrub read: the wait before commits
  // are refused plus four write-backs still in the pipeline
  localparam int unsigned ScrubGapMax = 16;

  default clocking cb @(posedge clk);
  endclocking
  // The asynchronous reset also switches the assertions off
  /* verilator lint_off SYNCASYNCNET */
  default disable iff (!rst_n);
  /* verilator lint_on SYNCASYNCNET */

  // Start-up
  assert property (!init_done |-> !bufm_seq_commit_ready);
  assert property (init_done |=> init_done);

  // Input protocol and stream range
  assert property (bufm_seq_commit_valid && !bufm_seq_commit_ready |=>
                   bufm_seq_commit_valid && $stable(
      bufm_seq_commit_desc
  ));
  assert property (bufm_seq_commit_valid |->
                   (bufm_seq_commit_desc.stream == StreamNone) ||
                   (32'(bufm_seq_commit_desc.stream) < NumStreams));

  // Output handshakes hold until taken
  assert property (seq_hold_valid && !seq_hold_ready |=> seq_hold_valid && $stable(seq_hold_desc));
  assert property (seq_egate_valid && !seq_egate_ready |=> seq_egate_valid && $stable(
      seq_egate_desc
  ));
  assert property (seq_bufm_free_valid && !seq_bufm_free_ready |=> seq_bufm_free_valid && $stable(
      seq_bufm_free
  ));
  assert property (seq_hold_valid |-> seq_hold_desc.flags.hold);
  assert property (seq_egate_valid |-> !seq_egate_desc.flags.hold);

  // One RAM access a cycle: no read of a commit in a write cycle
  assert property (write_q4 |-> !(commit_fire && !commit_bypass));
  assert property (commit_fire && !commit_bypass |-> ram_en);

  // The scrub reads only in a free cycle, and always within the gap
  logic [7:0] scrub_gap_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scrub_gap_q <= '0;
    end else if (scrub_read) begin
      scrub_gap_q <= '0;
    end else if (scrub_gap_q != '1) begin
      scrub_gap_q <= scrub_gap_q + 1'b1;
    end
  end

  assert property (scrub_read |-> !write_q4 && !(commit_fire && !commit_bypass));
  assert property (scrub_gap_q <= 8'(ScrubGapMax));
  assert property (scrub_urgent |-> !bufm_seq_commit_ready);

  // Only the write-back of an accepted frame clears a stale bit, and only
  // if no jump came after its acceptance time
  assert property ((($past(
      stale
  ) & ~stale) != '0) |-> $past(
      accept_q4
  ) && !$past(
      jumped_q4
  ) && (($past(
      stale
  ) & ~stale) == (NumStreams'(1) << $past(
      index_q4
  ))));

  // A frame that waited in s1 resumes only on forwarded state, because
  // its RAM data is stale and may have been overwritten by a write
  assert property (valid_q1 && $past(
      hazard_q1
  ) && $past(
      valid_q1
  ) && !hazard_q1 |-> forward_q1 && (index_q4 == index_q1));
  assert property (hazard_q1 && $past(hazard_q1) |-> !$past(hazard_q1, 2));

  // Credit keeps the queues ready at every push
  assert property (hold_push |-> hold_push_ready);
  assert property (egate_push |-> egate_push_ready);
  assert property (free_push |-> free_push_ready);
  assert property (!(hold_push && egate_push));

  // One outcome per frame, one pulse per drop
  assert property (!(accept_q6 && drop_q6));
  assert property (seq_csr_drop_valid == free_push);
  assert property (seq_csr_drop_valid |->
                   (seq_csr_drop_reason == DropDuplicate) ||
                   (seq_csr_drop_reason == DropOutOfWindow));
  assert property (seq_csr_drop_valid |-> !seq_csr_gap_valid && !seq_csr_resync);
  assert property (seq_csr_gap_valid |-> accept_q6 && !seq_csr_resync);
  assert property (seq_csr_resync |-> accept_q6);

endmodule

bind abt_seq abt_seq_checker #(
    .NumStreams(NumStreams),
    .IndexW    (IndexW)
) u_abt_seq_checker (
    .clk                  (clk),
    .rst_n                (rst_n),
    .init_done            (init_done),
    .bufm_seq_commit_valid(bufm_seq_commit_valid),
    .bufm_seq_commit_ready(bufm_seq_commit_ready),
    .bufm_seq_commit_desc (bufm_seq_commit_desc),
    .seq_hold_valid       (seq_hold_valid),
    .seq_hold_ready       (seq_hold_ready),
    .seq_hold_desc        (seq_hold_desc),
    .seq_egate_valid      (seq_egate_valid),
    .seq_egate_ready      (seq_egate_ready),
    .seq_egate_desc       (seq_egate_desc),
    .seq_bufm_free_valid  (seq_bufm_free_valid),
    .seq_bufm_free_ready  (seq_bufm_free_ready),
    .seq_bufm_free        (seq_bufm_free),
    .seq_csr_drop_valid   (seq_csr_drop_valid),
    .seq_csr_drop_reason  (seq_csr_drop_reason),
    .seq_csr_gap_valid    (seq_csr_gap_valid),
    .seq_csr_resync       (seq_csr_resync),
    .valid_q1             (valid_q1),
    .hazard_q1            (hazard_q1),
    .forward_q1           (forward_q1),
    .write_q4             (write_q4),
    .ram_en               (ram_en),
    .commit_fire          (commit_fire),
    .commit_bypass        (commit_bypass),
    .hold_push            (hold_push),
    .hold_push_ready      (hold_push_ready),
    .egate_push           (egate_push),
    .egate_push_ready     (egate_push_ready),
    .free_push            (free_push),
    .free_push_ready      (free_push_ready),
    .accept_q6            (accept_q6),
    .drop_q6              (drop_q6),
    .index_q1             (index_q1),
    .index_q4             (index_q4),
    .accept_q4            (accept_q4),
    .jumped_q4            (jumped_q4),
    .scrub_read           (scrub_read),
    .scrub_urgent         (scrub_urgent),
    .stale                (stale)
);
