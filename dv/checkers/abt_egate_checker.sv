// Handshake and invariant assertions for abt_egate
// The assertions use the asynchronous reset in disable iff, which Verilator
// reports as a reset that is also used synchronously.
// verilator lint_off SYNCASYNCNET
module abt_egate_checker
  import abt_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic init_done,

    input logic [DataW-1:0] m_eth_tdata,
    input logic [KeepW-1:0] m_eth_tkeep,
    input logic             m_eth_tlast,
    input logic             m_eth_tvalid,
    input logic [      0:0] m_eth_tuser,
    input logic             m_eth_tready,

    input logic             egate_bufm_req_valid,
    input logic             egate_bufm_req_ready,
    input logic [CellW-1:0] egate_bufm_req_head,
    input logic             egate_bufm_req_discard,

    input logic seq_egate_valid,
    input logic seq_egate_ready,
    input logic hold_egate_valid,
    input logic hold_egate_ready,

    input logic      egate_csr_sent,
    input logic      egate_csr_drop_valid,
    input abt_drop_e egate_csr_drop_reason,

    // Internal state
    input logic       closing,
    input logic       in_frame,
    input logic       first_beat,
    input logic       first_gated,
    input logic       first_due,
    input logic [1:0] frames_out,
    input logic       frame_push,
    input logic       frame_push_ready,
    input logic       ready_push,
    input logic       ready_push_ready,
    input logic [7:0] head_valid,
    input logic [7:0] queue_empty,

    // Gate list lookup
    input logic        lookup_query,
    input logic        lookup_flush,
    input logic        lookup_found,
    input logic        lookup_miss,
    input logic [31:0] lookup_pos,
    input logic [31:0] lookup_cycle,
    input logic        engine_read,
    input logic [31:0] slot_start,
    input logic [31:0] slot_end,

    // Staged beats and the frame length
    input logic        beat_fire,
    input logic        beat_last,
    input logic [ 7:0] beat_keep,
    input logic [11:0] beat_index,
    input logic [11:0] frame_beats,
    input logic [ 2:0] frame_tail,
    input logic        table_read,
    input logic        ends_read,

    // Events after which the verdicts are stale for five clocks
    input logic list_change,
    input logic list_rewrite,
    input logic time_step,
    input logic enable_set,

    // Step handshake
    input logic tbase_step_busy,
    input logic remainder_start,
    input logic remainder_idle
);

  logic handshake;
  logic req_fire;

  assign handshake = m_eth_tvalid && m_eth_tready;
  assign req_fire  = egate_bufm_req_valid && egate_bufm_req_ready;

  // Ethernet egress holds a beat until it is taken
  property p_eth_hold;
    @(posedge clk) disable iff (!rst_n) m_eth_tvalid && !m_eth_tready |=> m_eth_tvalid && $stable(
        m_eth_tdata
    ) && $stable(
        m_eth_tkeep
    ) && $stable(
        m_eth_tlast
    ) && $stable(
        m_eth_tuser
    );
  endproperty
  a_eth_hold :
  assert property (p_eth_hold);

  // No gap inside a frame
  a_eth_no_gap :
  assert property (@(posedge clk) disable iff (!rst_n) in_frame |-> m_eth_tvalid);

  // Keep is contiguous, and short only on a last beat
  a_eth_keep :
  assert property (@(posedge clk) disable iff (!rst_n)
    m_eth_tvalid |-> ((m_eth_tkeep & (m_eth_tkeep + 1'b1)) == '0) && (m_eth_tkeep != '0) &&
                     (m_eth_tlast || (m_eth_tkeep == '1)));

  // Nothing leaves before initialization, and the closing beat comes first
  a_eth_init :
  assert property (@(posedge clk) disable iff (!rst_n) !init_done |-> !m_eth_tvalid);
  a_eth_closing :
  assert property (@(posedge clk) disable iff (!rst_n)
    closing && m_eth_tvalid |-> m_eth_tlast && m_eth_tuser[0] && (m_eth_tkeep == 8'h01) &&
                                (m_eth_tdata == '0));
  a_eth_abort_only_closing :
  assert property (@(posedge clk) disable iff (!rst_n)
    m_eth_tvalid && !closing |-> !m_eth_tuser[0]);

  // Sent once per frame, not for the closing beat
  a_sent :
  assert property (@(posedge clk) disable iff (!rst_n)
    egate_csr_sent == (handshake && m_eth_tlast && !closing));

  // A held frame starts only when due
  a_release_due :
  assert property (@(posedge clk) disable iff (!rst_n) first_beat && first_gated |-> first_due);

  // Buffer requests hold until taken
  a_req_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    egate_bufm_req_valid && !egate_bufm_req_ready |=> egate_bufm_req_valid &&
    $stable(
      egate_bufm_req_head
  ) && $stable(
      egate_bufm_req_discard
  ));

  // One drop pulse per discard request, always for the gate window
  a_drop_after_discard :
  assert property (@(posedge clk) disable iff (!rst_n)
    req_fire && egate_bufm_req_discard |=> egate_csr_drop_valid);
  a_drop_only_after_discard :
  assert property (@(posedge clk) disable iff (!rst_n) egate_csr_drop_valid |-> $past(
      req_fire && egate_bufm_req_discard
  ));
  a_drop_reason :
  assert property (@(posedge clk) disable iff (!rst_n)
    egate_csr_drop_valid |-> egate_csr_drop_reason == DropGateWindow);

  // Frame records never overflow
  a_frames_bound :
  assert property (@(posedge clk) disable iff (!rst_n) frames_out <= 2'd2);
  a_frame_push :
  assert property (@(posedge clk) disable iff (!rst_n) frame_push |-> frame_push_ready);
  a_ready_push_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    ready_push && !ready_push_ready |=> ready_push);

  // A valid head belongs to a non-empty queue
  a_head_nonempty :
  assert property (@(posedge clk) disable iff (!rst_n) (head_valid & queue_empty) == '0);

  // A lookup answers three clocks after its query
  a_lookup_latency :
  assert property (@(posedge clk) disable iff (!rst_n)
    lookup_found |-> $past(lookup_query, 3));
  a_lookup_answer :
  assert property (@(posedge clk) disable iff (!rst_n)
    lookup_query && !lookup_flush ##1 !lookup_flush ##1 !lookup_flush |=> lookup_found);

  // The entry found contains the position, and a miss lies past the cycle
  a_lookup_entry :
  assert property (@(posedge clk) disable iff (!rst_n)
    engine_read |=> (slot_start <= $past(lookup_pos)) && ($past(lookup_pos) < slot_end));
  a_lookup_miss :
  assert property (@(posedge clk) disable iff (!rst_n)
    lookup_found && lookup_miss |-> lookup_pos >= lookup_cycle);

  // Egate stages only beat data and rebuilds tlast and tkeep from the
  // length, so every beat from the buffer must match its frame's length
  a_beat_shape :
  assert property (@(posedge clk) disable iff (!rst_n)
    beat_fire |-> (beat_last == (beat_index == frame_beats - 1'b1)) &&
                  (!beat_last || beat_keep == ((frame_tail == '0) ? 8'hFF :
                                               (8'h01 << frame_tail) - 1'b1)));

  // The engine and the lookup never want the table RAM in the same clock
  a_table_port :
  assert property (@(posedge clk) disable iff (!rst_n) !(table_read && ends_read));

  // No frame is chosen while the verdicts are stale
  a_stale_pause :
  assert property (@(posedge clk) disable iff (!rst_n)
    (list_change || list_rewrite || time_step || enable_set) |=>
        !(egate_bufm_req_valid && !$past(egate_bufm_req_valid)) [*5]);

  // A step lands on an idle remainder engine, which starts nothing while
  // tbase has a step in flight
  a_busy_no_start :
  assert property (@(posedge clk) disable iff (!rst_n) tbase_step_busy |-> !remainder_start);
  a_step_idle :
  assert property (@(posedge clk) disable iff (!rst_n) time_step |-> remainder_idle);

  // Inputs are not held off for long
  a_seq_stall :
  assert property (@(posedge clk) disable iff (!rst_n || !init_done)
    seq_egate_valid && !seq_egate_ready [*8] |-> hold_egate_valid);
  a_hold_stall :
  assert property (@(posedge clk) disable iff (!rst_n || !init_done)
    hold_egate_valid |-> ##[0:3] hold_egate_ready);

endmodule

bind abt_egate abt_egate_checker u_abt_egate_checker (
    .clk                   (clk),
    .rst_n                 (rst_n),
    .init_done             (init_done),
    .m_eth_tdata           (m_eth_tdata),
    .m_eth_tkeep           (m_eth_tkeep),
    .m_eth_tlast           (m_eth_tlast),
    .m_eth_tvalid          (m_eth_tvalid),
    .m_eth_tuser           (m_eth_tuser),
    .m_eth_tready          (m_eth_tready),
    .egate_bufm_req_valid  (egate_bufm_req_valid),
    .egate_bufm_req_ready  (egate_bufm_req_ready),
    .egate_bufm_req_head   (egate_bufm_req_head),
    .egate_bufm_req_discard(egate_bufm_req_discard),
    .seq_egate_valid       (seq_egate_valid),
    .seq_egate_ready       (seq_egate_ready),
    .hold_egate_valid      (hold_egate_valid),
    .hold_egate_ready      (hold_egate_ready),
    .egate_csr_sent        (egate_csr_sent),
    .egate_csr_drop_valid  (egate_csr_drop_valid),
    .egate_csr_drop_reason (egate_csr_drop_reason),
    .closing               (u_tx.closing_q),
    .in_frame              (u_tx.in_frame_q),
    .first_beat            (u_tx.first_beat),
    .first_gated           (u_tx.ready_out.gated),
    .first_due             (u_tx.due_q),
    .frames_out            (u_tx.frames_q),
    .frame_push            (u_tx.frame_valid),
    .frame_push_ready      (u_tx.req_in_ready),
    .ready_push            (u_tx.ready_in_valid),
    .ready_push_ready      (u_tx.ready_in_ready),
    .head_valid            (u_queue.head_valid_q),
    .queue_empty           (u_queue.empty_q),
    .lookup_query          (u_gcl.u_engine.query_valid),
    .lookup_flush          (u_gcl.u_engine.query_flush),
    .lookup_found          (u_gcl.u_engine.found_valid),
    .lookup_miss           (u_gcl.u_engine.found_miss),
    .lookup_pos            (u_gcl.u_engine.u_lookup.query_pos_q),
    .lookup_cycle          (u_gcl.u_engine.oper_cycle_q),
    .engine_read           (u_gcl.u_engine.engine_read),
    .slot_start            (u_gcl.u_engine.list_slot.start_ns),
    .slot_end              (u_gcl.u_engine.list_slot.end_ns),
    .beat_fire             (u_tx.beat_fire),
    .beat_last             (bufm_egate_beat.last),
    .beat_keep             (bufm_egate_beat.keep),
    .beat_index            (u_tx.wr_beat_q),
    .frame_beats           (u_tx.wr_frame_q.beats),
    .frame_tail            (u_tx.wr_frame_q.tail),
    .table_read            (u_gcl.table_read),
    .ends_read             (u_gcl.ends_read),
    .list_change           (u_gcl.change),
    .list_rewrite          (u_gcl.rewrite),
    .time_step             (tbase_step.valid),
    .enable_set            (csr_qbv_ctl.enable && !u_gcl.enable),
    .tbase_step_busy       (tbase_step_busy),
    .remainder_start       (u_gcl.u_switch.rem_start),
    .remainder_idle        ((u_gcl.u_switch.rem_user_q == 2'd0) && (u_gcl.u_switch.fin_q == 2'd0))
);
// verilator lint_on SYNCASYNCNET
