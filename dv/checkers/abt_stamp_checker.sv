// Assertions of abt_stamp
module abt_stamp_checker
  import abt_pkg::*;
(
    input logic                  clk,
    input logic                  rst_n,
    input logic                  init_done,
    input logic                  bufm_stamp_commit_valid,
    input logic                  bufm_stamp_commit_ready,
    input logic                  stamp_bufm_req_valid,
    input logic                  stamp_bufm_req_ready,
    input logic      [CellW-1:0] stamp_bufm_req_head,
    input logic                  stamp_bufm_req_discard,
    input logic                  bufm_stamp_rdesc_valid,
    input logic                  bufm_stamp_rdesc_ready,
    input abt_desc_t             bufm_stamp_rdesc,
    input logic                  bufm_stamp_beat_valid,
    input logic                  bufm_stamp_beat_ready,
    input abt_beat_t             bufm_stamp_beat,
    input logic      [DataW-1:0] m_radio_tdata,
    input logic      [KeepW-1:0] m_radio_tkeep,
    input logic                  m_radio_tlast,
    input logic                  m_radio_tvalid,
    input logic                  m_radio_tready,
    input logic                  stamp_csr_sent,
    // Internal state
    input logic                  prep_c_valid_q,
    input logic                  info_in_ready,
    input logic      [      1:0] inflight_q,
    input logic                  beat_out_valid,
    input logic                  out_load,
    input logic                  out_in_data,
    input logic      [      7:0] queue_busy_q,
    input logic      [      7:0] queue_wait_q
);

  localparam int unsigned MaxInflight = 3;

  // Radio stream
  a_radio_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    m_radio_tvalid && !m_radio_tready |=>
      m_radio_tvalid && $stable(
      m_radio_tdata
  ) && $stable(
      m_radio_tkeep
  ) && $stable(
      m_radio_tlast
  ));

  a_radio_keep_full :
  assert property (@(posedge clk) disable iff (!rst_n)
    m_radio_tvalid && !m_radio_tlast |-> m_radio_tkeep == '1);

  a_radio_keep_contiguous :
  assert property (@(posedge clk) disable iff (!rst_n)
    m_radio_tvalid |-> m_radio_tkeep != '0 && ((m_radio_tkeep + 1'b1) & m_radio_tkeep) == '0);

  // No gap once a frame has started
  logic radio_in_frame_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      radio_in_frame_q <= 1'b0;
    end else if (m_radio_tvalid && m_radio_tready) begin
      radio_in_frame_q <= !m_radio_tlast;
    end
  end

  a_radio_no_gap :
  assert property (@(posedge clk) disable iff (!rst_n) radio_in_frame_q |-> m_radio_tvalid);

  a_data_no_underrun :
  assert property (@(posedge clk) disable iff (!rst_n) out_load && out_in_data |-> beat_out_valid);

  a_sent_at_last :
  assert property (@(posedge clk) disable iff (!rst_n)
    stamp_csr_sent |-> m_radio_tvalid && m_radio_tready && m_radio_tlast);

  // Requests to bufm
  a_req_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    stamp_bufm_req_valid && !stamp_bufm_req_ready |=>
      stamp_bufm_req_valid && $stable(
      stamp_bufm_req_head
  ));

  a_req_keep :
  assert property (@(posedge clk) disable iff (!rst_n)
    stamp_bufm_req_valid |-> !stamp_bufm_req_discard);

  a_inflight_bound :
  assert property (@(posedge clk) disable iff (!rst_n) inflight_q <= 2'(MaxInflight));

  a_info_room :
  assert property (@(posedge clk) disable iff (!rst_n) prep_c_valid_q |-> info_in_ready);

  a_queue_wait_busy :
  assert property (@(posedge clk) disable iff (!rst_n) (queue_wait_q & ~queue_busy_q) == '0);

  // Nothing is taken before initialization, which then holds
  a_commit_after_init :
  assert property (@(posedge clk) disable iff (!rst_n) bufm_stamp_commit_ready |-> init_done);

  a_init_holds :
  assert property (@(posedge clk) disable iff (!rst_n) init_done |=> init_done);

  // Last beat length agrees with the descriptor
  logic [2:0] rdesc_tail_q[$];
  logic [2:0] last_bytes;

  always_comb begin
    last_bytes = '0;
    for (int n = 0; n < KeepW; n++) begin
      last_bytes = last_bytes + 3'(bufm_stamp_beat.keep[n]);
    end
  end

  always_ff @(posedge clk) begin
    if (rst_n && bufm_stamp_rdesc_valid && bufm_stamp_rdesc_ready) begin
      rdesc_tail_q.push_back(bufm_stamp_rdesc.len[2:0]);
    end
    if (rst_n && bufm_stamp_beat_valid && bufm_stamp_beat_ready && bufm_stamp_beat.last) begin
      a_last_keep_len : assert (rdesc_tail_q.size() > 0 && rdesc_tail_q[0] == last_bytes);
      if (rdesc_tail_q.size() > 0) begin
        void'(rdesc_tail_q.pop_front());
      end
    end
    if (!rst_n) begin
      rdesc_tail_q.delete();
    end
  end

  logic unused_inputs;

  assign unused_inputs = ^{bufm_stamp_commit_valid, bufm_stamp_rdesc};

endmodule

bind abt_stamp abt_stamp_checker u_abt_stamp_checker (
    .out_in_data(out_state_q == OutData),
    .*
);
