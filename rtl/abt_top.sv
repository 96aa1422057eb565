// Albaldah-TSN top level. The Ethernet-to-radio path stamps and queues
// frames toward the modem; the radio-to-Ethernet path strips the trailer,
// checks the sequence window, holds scheduled frames until their release
// time and sends them through the gated egress. abt_csr configures both
// paths and abt_tbase keeps the time.
module abt_top
  import abt_pkg::*;
#(
    parameter int unsigned NumCells   = Cells,
    parameter int unsigned NumSlots   = Slots,
    parameter int unsigned NumStreams = Streams
) (
    input logic clk,
    input logic rst_n,

    // Ethernet ingress (tuser = {timestamp[79:0], mac_error})
    input  logic [DataW-1:0] s_eth_tdata,
    input  logic [KeepW-1:0] s_eth_tkeep,
    input  logic             s_eth_tlast,
    input  logic             s_eth_tvalid,
    input  logic [  TimeW:0] s_eth_tuser,
    output logic             s_eth_tready,

    // Radio egress
    output logic [DataW-1:0] m_radio_tdata,
    output logic [KeepW-1:0] m_radio_tkeep,
    output logic             m_radio_tlast,
    output logic             m_radio_tvalid,
    input  logic             m_radio_tready,

    // Radio ingress (tuser = modem error)
    input  logic [DataW-1:0] s_radio_tdata,
    input  logic [KeepW-1:0] s_radio_tkeep,
    input  logic             s_radio_tlast,
    input  logic             s_radio_tvalid,
    input  logic [      0:0] s_radio_tuser,
    output logic             s_radio_tready,

    // Ethernet egress (tuser = abort the frame)
    output logic [DataW-1:0] m_eth_tdata,
    output logic [KeepW-1:0] m_eth_tkeep,
    output logic             m_eth_tlast,
    output logic             m_eth_tvalid,
    output logic [      0:0] m_eth_tuser,
    input  logic             m_eth_tready,

    // APB configuration
    input  logic        psel,
    input  logic        penable,
    input  logic        pwrite,
    input  logic [11:0] paddr,
    input  logic [31:0] pwdata,
    output logic [31:0] prdata,
    output logic        pready,
    output logic        pslverr,

    output logic             irq,
    output logic [TimeW-1:0] time_o
);

  // Reset
  logic rst_sync_n;

  abt_reset_sync u_reset_sync (
      .clk       (clk),
      .rst_n     (rst_n),
      .rst_sync_n(rst_sync_n)
  );

  // Initialization
  logic e2r_bufm_init_done;
  logic r2e_bufm_init_done;
  logic stamp_init_done;
  logic seq_init_done;
  logic hold_init_done;
  logic egate_init_done;
  logic init_done;

  assign init_done = e2r_bufm_init_done & r2e_bufm_init_done & stamp_init_done &
                     seq_init_done & hold_init_done & egate_init_done;

  // Configuration
  abt_tbase_ctl_t                       csr_tbase_ctl;
  abt_parse_cfg_t                       csr_e2r_parse_cfg;
  abt_parse_cfg_t                       csr_r2e_parse_cfg;
  abt_quota_cfg_t                       csr_e2r_quota_cfg;
  abt_quota_cfg_t                       csr_r2e_quota_cfg;
  abt_seq_cfg_t                         csr_seq_cfg;
  abt_hold_cfg_t                        csr_hold_cfg;
  logic              [            31:0] csr_egate_latency;
  abt_qbv_ctl_t                         csr_qbv_ctl;
  logic                                 csr_qbv_read_bank;
  logic              [   QbvIndexW-1:0] csr_qbv_read_index;
  abt_gate_entry_t                      egate_csr_qbv_entry;
  abt_qbv_status_t                      egate_csr_qbv_status;
  logic                                 egate_csr_qbv_switched;

  logic                                 csr_e2r_table_write;
  logic              [StreamIndexW-1:0] csr_e2r_table_index;
  abt_stream_entry_t                    csr_e2r_table_entry;
  abt_stream_entry_t                    e2r_parse_csr_table_entry;
  logic                                 csr_r2e_table_write;
  logic              [StreamIndexW-1:0] csr_r2e_table_index;
  abt_stream_entry_t                    csr_r2e_table_entry;
  abt_stream_entry_t                    r2e_parse_csr_table_entry;

  // Time
  abt_time_t                            tbase_local_time;
  abt_time_t                            tbase_sched_time;
  abt_offset_t                          tbase_sched_offset;
  abt_step_t                            tbase_step;
  logic                                 tbase_step_busy;
  logic                                 tbase_csr_busy;
  logic                                 tbase_csr_step_pending;
  logic                                 hold_tbase_ready;
  logic                                 egate_tbase_ready;

  assign time_o = tbase_local_time;

  abt_tbase u_tbase (
      .clk               (clk),
      .rst_n             (rst_sync_n),
      .csr_tbase_ctl         (csr_tbase_ctl),
      .hold_tbase_ready      (hold_tbase_ready),
      .egate_tbase_ready     (egate_tbase_ready),
      .tbase_local_time      (tbase_local_time),
      .tbase_sched_time      (tbase_sched_time),
      .tbase_sched_offset    (tbase_sched_offset),
      .tbase_step            (tbase_step),
      .tbase_step_busy       (tbase_step_busy),
      .tbase_csr_busy        (tbase_csr_busy),
      .tbase_csr_step_pending(tbase_csr_step_pending)
  );

  // Ethernet-to-radio path
  logic      e2r_parse_bufm_valid;
  abt_beat_t e2r_parse_bufm_beat;
  logic      e2r_parse_bufm_commit;
  abt_desc_t e2r_parse_bufm_desc;
  logic      e2r_parse_csr_drop_valid;
  abt_drop_e e2r_parse_csr_drop_reason;

  abt_parse #(
      .Radio     (1'b0),
      .UserW     (TimeW + 1),
      .NumStreams(NumStreams)
  ) u_e2r_parse (
      .clk                  (clk),
      .rst_n                (rst_sync_n),
      .init_done            (init_done),
      .s_tdata              (s_eth_tdata),
      .s_tkeep              (s_eth_tkeep),
      .s_tlast              (s_eth_tlast),
      .s_tvalid             (s_eth_tvalid),
      .s_tuser              (s_eth_tuser),
      .s_tready             (s_eth_tready),
      .cfg                  (csr_e2r_parse_cfg),
      .table_write          (csr_e2r_table_write),
      .table_index          (csr_e2r_table_index),
      .table_entry          (csr_e2r_table_entry),
      .table_read_entry     (e2r_parse_csr_table_entry),
      .parse_bufm_valid     (e2r_parse_bufm_valid),
      .parse_bufm_beat      (e2r_parse_bufm_beat),
      .parse_bufm_commit    (e2r_parse_bufm_commit),
      .parse_bufm_desc      (e2r_parse_bufm_desc),
      .parse_csr_drop_valid (e2r_parse_csr_drop_valid),
      .parse_csr_drop_reason(e2r_parse_csr_drop_reason)
  );

  logic                  e2r_bufm_stamp_commit_valid;
  logic                  e2r_bufm_stamp_commit_ready;
  abt_desc_t             e2r_bufm_stamp_commit_desc;
  logic                  stamp_bufm_req_valid;
  logic                  stamp_bufm_req_ready;
  logic      [CellW-1:0] stamp_bufm_req_head;
  logic                  stamp_bufm_req_discard;
  logic                  e2r_bufm_stamp_rdesc_valid;
  logic                  e2r_bufm_stamp_rdesc_ready;
  abt_desc_t             e2r_bufm_stamp_rdesc;
  logic                  e2r_bufm_stamp_beat_valid;
  logic                  e2r_bufm_stamp_beat_ready;
  abt_beat_t             e2r_bufm_stamp_beat;
  logic                  e2r_bufm_csr_drop_valid;
  logic      [  CellW:0] e2r_bufm_csr_free_cells;
  logic      [      1:0] e2r_free_ready_unused;

  abt_bufm #(
      .NumCells(NumCells)
  ) u_e2r_bufm (
      .clk                (clk),
      .rst_n              (rst_sync_n),
      .init_done          (e2r_bufm_init_done),
      .quota_cfg          (csr_e2r_quota_cfg),
      .parse_bufm_valid   (e2r_parse_bufm_valid),
      .parse_bufm_beat    (e2r_parse_bufm_beat),
      .parse_bufm_commit  (e2r_parse_bufm_commit),
      .parse_bufm_desc    (e2r_parse_bufm_desc),
      .bufm_commit_valid  (e2r_bufm_stamp_commit_valid),
      .bufm_commit_ready  (e2r_bufm_stamp_commit_ready),
      .bufm_commit_desc   (e2r_bufm_stamp_commit_desc),
      .reader_req_valid   (stamp_bufm_req_valid),
      .reader_req_ready   (stamp_bufm_req_ready),
      .reader_req_head    (stamp_bufm_req_head),
      .reader_req_discard (stamp_bufm_req_discard),
      .bufm_rdesc_valid   (e2r_bufm_stamp_rdesc_valid),
      .bufm_rdesc_ready   (e2r_bufm_stamp_rdesc_ready),
      .bufm_rdesc         (e2r_bufm_stamp_rdesc),
      .bufm_beat_valid    (e2r_bufm_stamp_beat_valid),
      .bufm_beat_ready    (e2r_bufm_stamp_beat_ready),
      .bufm_beat          (e2r_bufm_stamp_beat),
      // Nothing drops a committed frame on this path
      .free_valid         (2'b00),
      .free_ready         (e2r_free_ready_unused),
      .free_req           ('0),
      .bufm_csr_drop_valid(e2r_bufm_csr_drop_valid),
      .bufm_csr_free_cells(e2r_bufm_csr_free_cells)
  );

  logic stamp_csr_sent;

  abt_stamp #(
      .NumCells  (NumCells),
      .NumStreams(NumStreams)
  ) u_stamp (
      .clk                    (clk),
      .rst_n                  (rst_sync_n),
      .init_done              (stamp_init_done),
      .bufm_stamp_commit_valid(e2r_bufm_stamp_commit_valid),
      .bufm_stamp_commit_ready(e2r_bufm_stamp_commit_ready),
      .bufm_stamp_commit_desc (e2r_bufm_stamp_commit_desc),
      .stamp_bufm_req_valid   (stamp_bufm_req_valid),
      .stamp_bufm_req_ready   (stamp_bufm_req_ready),
      .stamp_bufm_req_head    (stamp_bufm_req_head),
      .stamp_bufm_req_discard (stamp_bufm_req_discard),
      .bufm_stamp_rdesc_valid (e2r_bufm_stamp_rdesc_valid),
      .bufm_stamp_rdesc_ready (e2r_bufm_stamp_rdesc_ready),
      .bufm_stamp_rdesc       (e2r_bufm_stamp_rdesc),
      .bufm_stamp_beat_valid  (e2r_bufm_stamp_beat_valid),
      .bufm_stamp_beat_ready  (e2r_bufm_stamp_beat_ready),
      .bufm_stamp_beat        (e2r_bufm_stamp_beat),
      .m_radio_tdata          (m_radio_tdata),
      .m_radio_tkeep          (m_radio_tkeep),
      .m_radio_tlast          (m_radio_tlast),
      .m_radio_tvalid         (m_radio_tvalid),
      .m_radio_tready         (m_radio_tready),
      .stamp_csr_sent         (stamp_csr_sent)
  );

  // Radio-to-Ethernet path
  logic      r2e_parse_bufm_valid;
  abt_beat_t r2e_parse_bufm_beat;
  logic      r2e_parse_bufm_commit;
  abt_desc_t r2e_parse_bufm_desc;
  logic      r2e_parse_csr_drop_valid;
  abt_drop_e r2e_parse_csr_drop_reason;

  abt_parse #(
      .Radio     (1'b1),
      .UserW     (1),
      .NumStreams(NumStreams)
  ) u_r2e_parse (
      .clk                  (clk),
      .rst_n                (rst_sync_n),
      .init_done            (init_done),
      .s_tdata              (s_radio_tdata),
      .s_tkeep              (s_radio_tkeep),
      .s_tlast              (s_radio_tlast),
      .s_tvalid             (s_radio_tvalid),
      .s_tuser              (s_radio_tuser),
      .s_tready             (s_radio_tready),
      .cfg                  (csr_r2e_parse_cfg),
      .table_write          (csr_r2e_table_write),
      .table_index          (csr_r2e_table_index),
      .table_entry          (csr_r2e_table_entry),
      .table_read_entry     (r2e_parse_csr_table_entry),
      .parse_bufm_valid     (r2e_parse_bufm_valid),
      .parse_bufm_beat      (r2e_parse_bufm_beat),
      .parse_bufm_commit    (r2e_parse_bufm_commit),
      .parse_bufm_desc      (r2e_parse_bufm_desc),
      .parse_csr_drop_valid (r2e_parse_csr_drop_valid),
      .parse_csr_drop_reason(r2e_parse_csr_drop_reason)
  );

  logic                  r2e_bufm_seq_commit_valid;
  logic                  r2e_bufm_seq_commit_ready;
  abt_desc_t             r2e_bufm_seq_commit_desc;
  logic                  egate_bufm_req_valid;
  logic                  egate_bufm_req_ready;
  logic      [CellW-1:0] egate_bufm_req_head;
  logic                  egate_bufm_req_discard;
  logic                  r2e_bufm_egate_rdesc_valid;
  logic                  r2e_bufm_egate_rdesc_ready;
  abt_desc_t             r2e_bufm_egate_rdesc;
  logic                  r2e_bufm_egate_beat_valid;
  logic                  r2e_bufm_egate_beat_ready;
  abt_beat_t             r2e_bufm_egate_beat;
  logic                  seq_bufm_free_valid;
  logic                  seq_bufm_free_ready;
  abt_free_t             seq_bufm_free;
  logic                  hold_bufm_free_valid;
  logic                  hold_bufm_free_ready;
  abt_free_t             hold_bufm_free;
  logic                  r2e_bufm_csr_drop_valid;
  logic      [  CellW:0] r2e_bufm_csr_free_cells;

  abt_bufm #(
      .NumCells(NumCells)
  ) u_r2e_bufm (
      .clk                (clk),
      .rst_n              (rst_sync_n),
      .init_done          (r2e_bufm_init_done),
      .quota_cfg          (csr_r2e_quota_cfg),
      .parse_bufm_valid   (r2e_parse_bufm_valid),
      .parse_bufm_beat    (r2e_parse_bufm_beat),
      .parse_bufm_commit  (r2e_parse_bufm_commit),
      .parse_bufm_desc    (r2e_parse_bufm_desc),
      .bufm_commit_valid  (r2e_bufm_seq_commit_valid),
      .bufm_commit_ready  (r2e_bufm_seq_commit_ready),
      .bufm_commit_desc   (r2e_bufm_seq_commit_desc),
      .reader_req_valid   (egate_bufm_req_valid),
      .reader_req_ready   (egate_bufm_req_ready),
      .reader_req_head    (egate_bufm_req_head),
      .reader_req_discard (egate_bufm_req_discard),
      .bufm_rdesc_valid   (r2e_bufm_egate_rdesc_valid),
      .bufm_rdesc_ready   (r2e_bufm_egate_rdesc_ready),
      .bufm_rdesc         (r2e_bufm_egate_rdesc),
      .bufm_beat_valid    (r2e_bufm_egate_beat_valid),
      .bufm_beat_ready    (r2e_bufm_egate_beat_ready),
      .bufm_beat          (r2e_bufm_egate_beat),
      .free_valid         ({hold_bufm_free_valid, seq_bufm_free_valid}),
      .free_ready         ({hold_bufm_free_ready, seq_bufm_free_ready}),
      .free_req           ({hold_bufm_free, seq_bufm_free}),
      .bufm_csr_drop_valid(r2e_bufm_csr_drop_valid),
      .bufm_csr_free_cells(r2e_bufm_csr_free_cells)
  );

  logic                 seq_hold_valid;
  logic                 seq_hold_ready;
  abt_desc_t            seq_hold_desc;
  logic                 seq_egate_valid;
  logic                 seq_egate_ready;
  abt_desc_t            seq_egate_desc;
  logic                 seq_csr_drop_valid;
  abt_drop_e            seq_csr_drop_reason;
  logic                 seq_csr_gap_valid;
  logic      [SeqW-1:0] seq_csr_gap_count;
  logic                 seq_csr_resync;

  abt_seq #(
      .NumStreams(NumStreams)
  ) u_seq (
      .clk                  (clk),
      .rst_n                (rst_sync_n),
      .init_done            (seq_init_done),
      .csr_seq_cfg          (csr_seq_cfg),
      .tbase_sched_time     (tbase_sched_time),
      .bufm_seq_commit_valid(r2e_bufm_seq_commit_valid),
      .bufm_seq_commit_ready(r2e_bufm_seq_commit_ready),
      .bufm_seq_commit_desc (r2e_bufm_seq_commit_desc),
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
      .seq_csr_gap_count    (seq_csr_gap_count),
      .seq_csr_resync       (seq_csr_resync)
  );

  logic      hold_egate_valid;
  logic      hold_egate_ready;
  abt_desc_t hold_egate_desc;
  abt_time_t hold_egate_sched;
  logic      hold_csr_drop_valid;
  abt_drop_e hold_csr_drop_reason;
  logic      hold_csr_late_release;

  abt_hold #(
      .NumSlots        (NumSlots),
      .NumSorterEntries(SorterEntries),
      .NumCells        (NumCells)
  ) u_hold (
      .clk                  (clk),
      .rst_n                (rst_sync_n),
      .init_done            (hold_init_done),
      .csr_hold_cfg         (csr_hold_cfg),
      .tbase_sched_time     (tbase_sched_time),
      .tbase_sched_offset   (tbase_sched_offset),
      .tbase_step           (tbase_step),
      .tbase_step_busy      (tbase_step_busy),
      .hold_tbase_ready     (hold_tbase_ready),
      .seq_hold_valid       (seq_hold_valid),
      .seq_hold_ready       (seq_hold_ready),
      .seq_hold_desc        (seq_hold_desc),
      .hold_egate_valid     (hold_egate_valid),
      .hold_egate_ready     (hold_egate_ready),
      .hold_egate_desc      (hold_egate_desc),
      .hold_egate_sched     (hold_egate_sched),
      .hold_bufm_free_valid (hold_bufm_free_valid),
      .hold_bufm_free_ready (hold_bufm_free_ready),
      .hold_bufm_free       (hold_bufm_free),
      .hold_csr_drop_valid  (hold_csr_drop_valid),
      .hold_csr_drop_reason (hold_csr_drop_reason),
      .hold_csr_late_release(hold_csr_late_release)
  );

  logic      egate_csr_sent;
  logic      egate_csr_drop_valid;
  abt_drop_e egate_csr_drop_reason;

  abt_egate #(
      .NumCells(NumCells)
  ) u_egate (
      .clk                   (clk),
      .rst_n                 (rst_sync_n),
      .init_done             (egate_init_done),
      .csr_egate_latency     (csr_egate_latency),
      .csr_qbv_ctl           (csr_qbv_ctl),
      .csr_qbv_read_bank     (csr_qbv_read_bank),
      .csr_qbv_read_index    (csr_qbv_read_index),
      .egate_csr_qbv_entry   (egate_csr_qbv_entry),
      .egate_csr_qbv_status  (egate_csr_qbv_status),
      .egate_csr_qbv_switched(egate_csr_qbv_switched),
      .tbase_local_time      (tbase_local_time),
      .tbase_sched_time      (tbase_sched_time),
      .tbase_step            (tbase_step),
      .tbase_step_busy       (tbase_step_busy),
      .egate_tbase_ready     (egate_tbase_ready),
      .seq_egate_valid       (seq_egate_valid),
      .seq_egate_ready       (seq_egate_ready),
      .seq_egate_desc        (seq_egate_desc),
      .hold_egate_valid      (hold_egate_valid),
      .hold_egate_ready      (hold_egate_ready),
      .hold_egate_desc       (hold_egate_desc),
      .hold_egate_sched      (hold_egate_sched),
      .egate_bufm_req_valid  (egate_bufm_req_valid),
      .egate_bufm_req_ready  (egate_bufm_req_ready),
      .egate_bufm_req_head   (egate_bufm_req_head),
      .egate_bufm_req_discard(egate_bufm_req_discard),
      .bufm_egate_rdesc_valid(r2e_bufm_egate_rdesc_valid),
      .bufm_egate_rdesc_ready(r2e_bufm_egate_rdesc_ready),
      .bufm_egate_rdesc      (r2e_bufm_egate_rdesc),
      .bufm_egate_beat_valid (r2e_bufm_egate_beat_valid),
      .bufm_egate_beat_ready (r2e_bufm_egate_beat_ready),
      .bufm_egate_beat       (r2e_bufm_egate_beat),
      .m_eth_tdata           (m_eth_tdata),
      .m_eth_tkeep           (m_eth_tkeep),
      .m_eth_tlast           (m_eth_tlast),
      .m_eth_tvalid          (m_eth_tvalid),
      .m_eth_tuser           (m_eth_tuser),
      .m_eth_tready          (m_eth_tready),
      .egate_csr_sent        (egate_csr_sent),
      .egate_csr_drop_valid  (egate_csr_drop_valid),
      .egate_csr_drop_reason (egate_csr_drop_reason)
  );

  // Registers
  abt_csr #(
      .NumCells  (NumCells),
      .NumSlots  (NumSlots),
      .NumStreams(NumStreams)
  ) u_csr (
      .clk                      (clk),
      .rst_n                    (rst_sync_n),
      .psel                     (psel),
      .penable                  (penable),
      .pwrite                   (pwrite),
      .paddr                    (paddr),
      .pwdata                   (pwdata),
      .prdata                   (prdata),
      .pready                   (pready),
      .pslverr                  (pslverr),
      .irq                      (irq),
      .init_done                (init_done),
      .csr_tbase_ctl            (csr_tbase_ctl),
      .tbase_local_time         (tbase_local_time),
      .tbase_sched_time         (tbase_sched_time),
      .tbase_sched_offset       (tbase_sched_offset),
      .tbase_step               (tbase_step),
      .tbase_csr_busy           (tbase_csr_busy),
      .tbase_csr_step_pending   (tbase_csr_step_pending),
      .csr_e2r_parse_cfg        (csr_e2r_parse_cfg),
      .csr_r2e_parse_cfg        (csr_r2e_parse_cfg),
      .csr_e2r_quota_cfg        (csr_e2r_quota_cfg),
      .csr_r2e_quota_cfg        (csr_r2e_quota_cfg),
      .csr_seq_cfg              (csr_seq_cfg),
      .csr_hold_cfg             (csr_hold_cfg),
      .csr_egate_latency        (csr_egate_latency),
      .csr_qbv_ctl              (csr_qbv_ctl),
      .csr_qbv_read_bank        (csr_qbv_read_bank),
      .csr_qbv_read_index       (csr_qbv_read_index),
      .egate_csr_qbv_entry      (egate_csr_qbv_entry),
      .egate_csr_qbv_status     (egate_csr_qbv_status),
      .egate_csr_qbv_switched   (egate_csr_qbv_switched),
      .csr_e2r_table_write      (csr_e2r_table_write),
      .csr_e2r_table_index      (csr_e2r_table_index),
      .csr_e2r_table_entry      (csr_e2r_table_entry),
      .e2r_parse_csr_table_entry(e2r_parse_csr_table_entry),
      .csr_r2e_table_write      (csr_r2e_table_write),
      .csr_r2e_table_index      (csr_r2e_table_index),
      .csr_r2e_table_entry      (csr_r2e_table_entry),
      .r2e_parse_csr_table_entry(r2e_parse_csr_table_entry),
      .e2r_parse_csr_drop_valid (e2r_parse_csr_drop_valid),
      .e2r_parse_csr_drop_reason(e2r_parse_csr_drop_reason),
      .e2r_bufm_csr_drop_valid  (e2r_bufm_csr_drop_valid),
      .e2r_bufm_csr_free_cells  (e2r_bufm_csr_free_cells),
      .stamp_csr_sent           (stamp_csr_sent),
      .r2e_parse_csr_drop_valid (r2e_parse_csr_drop_valid),
      .r2e_parse_csr_drop_reason(r2e_parse_csr_drop_reason),
      .r2e_bufm_csr_drop_valid  (r2e_bufm_csr_drop_valid),
      .r2e_bufm_csr_free_cells  (r2e_bufm_csr_free_cells),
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

endmodule
