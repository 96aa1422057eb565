// Gated egress toward the Ethernet MAC. Frames from seq and hold wait in
// eight class queues; selection takes the highest class whose gate is open,
// whose frame fits before the gate closes and, for a held frame, whose
// schedule time is near. The frame is staged from the buffer and leaves when
// due, with the correctionField of a gPTP Sync rewritten on the way out.
module abt_egate
  import abt_pkg::*;
  import abt_egate_pkg::*;
#(
    parameter int unsigned NumCells = Cells,
    localparam int unsigned PtrW = $clog2(NumCells)
) (
    input  logic clk,
    input  logic rst_n,
    output logic init_done,

    input  logic            [         31:0] csr_egate_latency,
    input  abt_qbv_ctl_t                    csr_qbv_ctl,
    input  logic                            csr_qbv_read_bank,
    input  logic            [QbvIndexW-1:0] csr_qbv_read_index,
    output abt_gate_entry_t                 egate_csr_qbv_entry,
    output abt_qbv_status_t                 egate_csr_qbv_status,
    output logic                            egate_csr_qbv_switched,

    input  abt_time_t tbase_local_time,
    input  abt_time_t tbase_sched_time,
    input  abt_step_t tbase_step,
    input  logic      tbase_step_busy,
    output logic      egate_tbase_ready,

    input  logic      seq_egate_valid,
    output logic      seq_egate_ready,
    input  abt_desc_t seq_egate_desc,
    input  logic      hold_egate_valid,
    output logic      hold_egate_ready,
    input  abt_desc_t hold_egate_desc,
    input  abt_time_t hold_egate_sched,

    output logic                  egate_bufm_req_valid,
    input  logic                  egate_bufm_req_ready,
    output logic      [CellW-1:0] egate_bufm_req_head,
    output logic                  egate_bufm_req_discard,
    input  logic                  bufm_egate_rdesc_valid,
    output logic                  bufm_egate_rdesc_ready,
    input  abt_desc_t             bufm_egate_rdesc,
    input  logic                  bufm_egate_beat_valid,
    output logic                  bufm_egate_beat_ready,
    input  abt_beat_t             bufm_egate_beat,

    output logic [DataW-1:0] m_eth_tdata,
    output logic [KeepW-1:0] m_eth_tkeep,
    output logic             m_eth_tlast,
    output logic             m_eth_tvalid,
    output logic [      0:0] m_eth_tuser,
    input  logic             m_eth_tready,

    output logic      egate_csr_sent,
    output logic      egate_csr_drop_valid,
    output abt_drop_e egate_csr_drop_reason
);

  // Time a frame may take from its request to its first beat
  localparam int unsigned GuardAllowanceNs = 128;
  // How far ahead of S a held frame may be requested
  localparam int unsigned LeadNs = 160;
  // Evaluation lag at the opening of a window, taken off the longest window
  localparam int unsigned DropSlackNs = 32;

  // Gate list
  logic                            gcl_pause;
  logic                            gcl_settled;
  logic [Classes-1:0]              gcl_gates;
  logic [Classes-1:0][       31:0] gcl_close_rel;
  logic [Classes-1:0]              gcl_close_never;
  logic [Classes-1:0][WindowW-1:0] gcl_longest;
  logic [Classes-1:0]              gcl_longest_never;

  abt_egate_gcl u_gcl (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .init_done             (init_done),
      .csr_qbv_ctl           (csr_qbv_ctl),
      .csr_qbv_read_bank     (csr_qbv_read_bank),
      .csr_qbv_read_index    (csr_qbv_read_index),
      .egate_csr_qbv_entry   (egate_csr_qbv_entry),
      .egate_csr_qbv_status  (egate_csr_qbv_status),
      .egate_csr_qbv_switched(egate_csr_qbv_switched),
      .tbase_local_time      (tbase_local_time),
      .tbase_step            (tbase_step),
      .tbase_step_busy       (tbase_step_busy),
      .egate_tbase_ready     (egate_tbase_ready),
      .gcl_pause             (gcl_pause),
      .gcl_settled           (gcl_settled),
      .gcl_gates             (gcl_gates),
      .gcl_close_rel         (gcl_close_rel),
      .gcl_close_never       (gcl_close_never),
      .gcl_longest           (gcl_longest),
      .gcl_longest_never     (gcl_longest_never)
  );

  // Class queues
  logic                                     deq_valid;
  logic             [ ClassW-1:0]           deq_class;
  logic                                     deq_ready;
  logic             [Classes-1:0]           head_valid;
  logic             [Classes-1:0]           head_new;
  logic             [Classes-1:0][PtrW-1:0] head_cell;
  abt_egate_entry_t [Classes-1:0]           head_entry;

  // No transfer is taken before initialization ends
  logic                                     queue_seq_ready;
  logic                                     queue_hold_ready;

  assign seq_egate_ready  = queue_seq_ready && init_done;
  assign hold_egate_ready = queue_hold_ready && init_done;

  abt_egate_queue #(
      .NumCells        (NumCells),
      .GuardAllowanceNs(GuardAllowanceNs)
  ) u_queue (
      .clk             (clk),
      .rst_n           (rst_n),
      .seq_egate_valid (seq_egate_valid && init_done),
      .seq_egate_ready (queue_seq_ready),
      .seq_egate_desc  (seq_egate_desc),
      .hold_egate_valid(hold_egate_valid && init_done),
      .hold_egate_ready(queue_hold_ready),
      .hold_egate_desc (hold_egate_desc),
      .hold_egate_sched(hold_egate_sched),
      .deq_valid       (deq_valid),
      .deq_class       (deq_class),
      .deq_ready       (deq_ready),
      .head_valid      (head_valid),
      .head_new        (head_new),
      .head_cell       (head_cell),
      .head_entry      (head_entry)
  );

  // Selection
  logic             tx_room;
  logic             frame_valid;
  abt_egate_frame_t frame;

  abt_egate_select #(
      .NumCells   (NumCells),
      .LeadNs     (LeadNs),
      .DropSlackNs(DropSlackNs)
  ) u_select (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .tbase_local_time      (tbase_local_time),
      .tbase_sched_time      (tbase_sched_time),
      .head_valid            (head_valid),
      .head_new              (head_new),
      .head_cell             (head_cell),
      .head_entry            (head_entry),
      .deq_valid             (deq_valid),
      .deq_class             (deq_class),
      .deq_ready             (deq_ready),
      .gcl_gates             (gcl_gates),
      .gcl_pause             (gcl_pause),
      .gcl_settled           (gcl_settled),
      .gcl_close_rel         (gcl_close_rel),
      .gcl_close_never       (gcl_close_never),
      .gcl_longest           (gcl_longest),
      .gcl_longest_never     (gcl_longest_never),
      .tx_room               (tx_room),
      .frame_valid           (frame_valid),
      .frame                 (frame),
      .egate_bufm_req_valid  (egate_bufm_req_valid),
      .egate_bufm_req_ready  (egate_bufm_req_ready),
      .egate_bufm_req_head   (egate_bufm_req_head),
      .egate_bufm_req_discard(egate_bufm_req_discard),
      .egate_csr_drop_valid  (egate_csr_drop_valid),
      .egate_csr_drop_reason (egate_csr_drop_reason)
  );

  // Staging and transmit
  abt_egate_tx u_tx (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .init_done             (init_done),
      .csr_egate_latency     (csr_egate_latency),
      .tbase_local_time      (tbase_local_time),
      .tbase_sched_time      (tbase_sched_time),
      .frame_valid           (frame_valid),
      .frame                 (frame),
      .tx_room               (tx_room),
      .bufm_egate_rdesc_valid(bufm_egate_rdesc_valid),
      .bufm_egate_rdesc_ready(bufm_egate_rdesc_ready),
      .bufm_egate_rdesc      (bufm_egate_rdesc),
      .bufm_egate_beat_valid (bufm_egate_beat_valid),
      .bufm_egate_beat_ready (bufm_egate_beat_ready),
      .bufm_egate_beat       (bufm_egate_beat),
      .m_eth_tdata           (m_eth_tdata),
      .m_eth_tkeep           (m_eth_tkeep),
      .m_eth_tlast           (m_eth_tlast),
      .m_eth_tvalid          (m_eth_tvalid),
      .m_eth_tuser           (m_eth_tuser),
      .m_eth_tready          (m_eth_tready),
      .egate_csr_sent        (egate_csr_sent)
  );

endmodule
