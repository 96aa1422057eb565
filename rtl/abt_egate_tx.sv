// Staging and transmit. Requested frames arrive from the buffer into a beat
// FIFO; the first beat of a frame is let out once enough of it is staged and,
// for a time-gated frame, once schedule time has reached S. After a reset we
// send one aborting beat so that the MAC drops any frame the reset cut.
module abt_egate_tx
  import abt_pkg::*;
  import abt_egate_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic init_done,

    input logic      [31:0] csr_egate_latency,
    input abt_time_t        tbase_local_time,
    input abt_time_t        tbase_sched_time,

    input  logic             frame_valid,
    input  abt_egate_frame_t frame,
    output logic             tx_room,

    input  logic      bufm_egate_rdesc_valid,
    output logic      bufm_egate_rdesc_ready,
    input  abt_desc_t bufm_egate_rdesc,
    input  logic      bufm_egate_beat_valid,
    output logic      bufm_egate_beat_ready,
    input  abt_beat_t bufm_egate_beat,

    output logic [DataW-1:0] m_eth_tdata,
    output logic [KeepW-1:0] m_eth_tkeep,
    output logic             m_eth_tlast,
    output logic             m_eth_tvalid,
    output logic [      0:0] m_eth_tuser,
    input  logic             m_eth_tready,

    output logic egate_csr_sent
);

  localparam int unsigned StageDepth = 24;
  // bufm gives every beat after a frame's first in the next clock, so four
  // staged beats are ample. Waiting for more would make the fetch of a
  // 60-byte frame too long for back-to-back frames at 10 Gb/s.
  localparam int unsigned StartBeats = 4;
  localparam int unsigned NearEndBeats = 12;
  localparam int unsigned CountW = $clog2(StageDepth + 1);
  localparam int unsigned BeatsW = LenW - 3 + 1;
  // correctionField position in the frame
  localparam int unsigned FieldUntagged = 22;
  localparam int unsigned FieldTagged = 26;
  localparam int unsigned FieldBytes = 8;

  // A staged frame as the transmit side needs it
  typedef struct packed {
    logic              gated;
    logic [31:0]       sched_ns;
    logic [15:0]       sched_fr;
    logic              sync;
    logic              vlan;
    logic [63:0]       pre;
    logic [BeatsW-1:0] beats;
    logic [2:0]        tail;      // bytes in the last beat, 0 for eight
  } tx_frame_t;

  typedef enum logic [2:0] {
    WrIdle,
    WrData,
    WrAddLow,
    WrAddHigh,
    WrSubHigh,
    WrPush
  } wr_state_e;

  // Requested frames, in request order
  logic                   req_out_valid;
  logic                   req_out_ready;
  abt_egate_frame_t       req_out;
  logic             [1:0] req_count;
  logic                   req_in_ready;

  abt_sync_fifo #(
      .Width($bits(abt_egate_frame_t)),
      .Depth(2)
  ) u_request_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (frame_valid),
      .in_ready (req_in_ready),
      .in_data  (frame),
      .out_valid(req_out_valid),
      .out_ready(req_out_ready),
      .out_data (req_out),
      .count    (req_count)
  );

  // Staged beats. Only their data are kept, because the frame length gives
  // each beat's tlast and tkeep exactly as bufm sends them.
  logic              stage_in_valid;
  logic              stage_in_ready;
  logic              stage_out_valid;
  logic              stage_out_ready;
  logic [ DataW-1:0] stage_out;
  logic [CountW-1:0] stage_count;

  abt_sync_fifo #(
      .Width(DataW),
      .Depth(StageDepth)
  ) u_stage_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (stage_in_valid),
      .in_ready (stage_in_ready),
      .in_data  (bufm_egate_beat.data),
      .out_valid(stage_out_valid),
      .out_ready(stage_out_ready),
      .out_data (stage_out),
      .count    (stage_count)
  );

  // Staged frames ready to start
  logic            ready_in_valid;
  logic            ready_in_ready;
  tx_frame_t       ready_in;
  logic            ready_out_valid;
  logic            ready_out_ready;
  tx_frame_t       ready_out;
  logic      [1:0] ready_count;

  abt_sync_fifo #(
      .Width($bits(tx_frame_t)),
      .Depth(2)
  ) u_ready_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (ready_in_valid),
      .in_ready (ready_in_ready),
      .in_data  (ready_in),
      .out_valid(ready_out_valid),
      .out_ready(ready_out_ready),
      .out_data (ready_out),
      .count    (ready_count)
  );

  // Write side
  wr_state_e              wr_q;
  logic      [BeatsW-1:0] wr_beat_q;
  logic      [      63:0] wr_field_q;
  logic      [      63:0] wr_ingress_q;
  logic                   wr_carry_q;
  logic                   wr_last_seen_q;
  logic                   wr_field_done_q;
  tx_frame_t              wr_frame_q;
  logic                   beat_fire;
  logic                   rdesc_fire;
  logic      [BeatsW-1:0] field_last_beat;

  logic                   wr_pushed_q;
  logic                   wr_taking;

  assign wr_taking              = (wr_q != WrIdle) && !wr_last_seen_q;
  assign bufm_egate_rdesc_ready = (wr_q == WrIdle) && req_out_valid;
  assign rdesc_fire             = bufm_egate_rdesc_valid && bufm_egate_rdesc_ready;
  assign bufm_egate_beat_ready  = stage_in_ready && wr_taking;
  assign stage_in_valid         = bufm_egate_beat_valid && wr_taking;
  assign beat_fire              = stage_in_valid && stage_in_ready;
  assign req_out_ready          = (wr_q == WrData) && wr_pushed_q && wr_last_seen_q;
  assign ready_in_valid         = (wr_q == WrPush);
  assign ready_in               = wr_frame_q;

  // The field ends in beat 3 untagged, beat 4 tagged
  assign field_last_beat        = wr_frame_q.vlan ? BeatsW'(4) : BeatsW'(3);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_q            <= WrIdle;
      wr_beat_q       <= '0;
      wr_field_q      <= '0;
      wr_ingress_q    <= '0;
      wr_carry_q      <= 1'b0;
      wr_last_seen_q  <= 1'b0;
      wr_field_done_q <= 1'b0;
      wr_pushed_q     <= 1'b0;
      wr_frame_q      <= '0;
    end else begin
      if (beat_fire) begin
        wr_beat_q <= wr_beat_q + 1'b1;
        if (bufm_egate_beat.last) begin
          wr_last_seen_q <= 1'b1;
        end
        if (wr_beat_q == field_last_beat || bufm_egate_beat.last) begin
          wr_field_done_q <= 1'b1;
        end
        // Capture the correctionField bytes, each from its own beat and lane
        for (int k = 0; k < FieldBytes; k++) begin
          if (!wr_frame_q.vlan && (wr_beat_q == BeatsW'((FieldUntagged + k) / KeepW))) begin
            wr_field_q[63-8*k-:8] <= bufm_egate_beat.data[8*((FieldUntagged+k)%KeepW)+:8];
          end
          if (wr_frame_q.vlan && (wr_beat_q == BeatsW'((FieldTagged + k) / KeepW))) begin
            wr_field_q[63-8*k-:8] <= bufm_egate_beat.data[8*((FieldTagged+k)%KeepW)+:8];
          end
        end
      end

      unique case (wr_q)
        WrIdle: begin
          if (rdesc_fire) begin
            wr_frame_q.gated    <= req_out.gated;
            wr_frame_q.sched_ns <= req_out.sched_ns;
            wr_frame_q.sched_fr <= req_out.sched_fr;
            wr_frame_q.sync     <= req_out.sync;
            wr_frame_q.vlan     <= req_out.vlan;
            wr_frame_q.pre      <= '0;
            wr_frame_q.beats    <= BeatsW'((bufm_egate_rdesc.len + LenW'(7)) >> 3);
            wr_frame_q.tail     <= bufm_egate_rdesc.len[2:0];
            wr_ingress_q        <= bufm_egate_rdesc.ingress[63:0];
            wr_field_q          <= '0;
            wr_beat_q           <= '0;
            wr_last_seen_q      <= 1'b0;
            wr_field_done_q     <= 1'b0;
            wr_pushed_q         <= 1'b0;
            wr_q                <= WrData;
          end
        end

        // Other frames are ready at once, a Sync once its field is in
        WrData: begin
          if (wr_pushed_q) begin
            if (wr_last_seen_q) begin
              wr_q <= WrIdle;
            end
          end else if (!wr_frame_q.sync) begin
            wr_q <= WrPush;
          end else if (wr_field_done_q) begin
            wr_q <= WrAddLow;
          end
        end

        // pre = correctionField + latency - ingress, in 32-bit halves. The
        // sum with the latency is kept in the field register, whose bytes
        // have all arrived by now.
        WrAddLow: begin
          {wr_carry_q, wr_field_q[31:0]} <= {1'b0, wr_field_q[31:0]} + {1'b0, csr_egate_latency};
          wr_q <= WrAddHigh;
        end

        WrAddHigh: begin
          wr_field_q[63:32] <= wr_field_q[63:32] + {31'd0, wr_carry_q};
          {wr_carry_q, wr_frame_q.pre[31:0]} <= {1'b0, wr_field_q[31:0]} +
                                                {1'b0, ~wr_ingress_q[31:0]} + 33'd1;
          wr_q <= WrSubHigh;
        end

        WrSubHigh: begin
          wr_frame_q.pre[63:32] <= wr_field_q[63:32] + ~wr_ingress_q[63:32] + {31'd0, wr_carry_q};
          wr_q <= WrPush;
        end

        WrPush: begin
          if (ready_in_ready) begin
            wr_pushed_q <= 1'b1;
            wr_q        <= WrData;
          end
        end

        default: wr_q <= WrIdle;
      endcase
    end
  end

  // Read side
  logic              closing_q;
  logic              in_frame_q;
  logic              start_ready_q;
  logic              due_q;
  logic [BeatsW-1:0] rd_beat_q;
  logic [CountW-1:0] stage_lasts_q;
  logic              handshake;
  logic              first_beat;
  logic              last_beat;
  logic              start;
  logic [      31:0] due_diff;
  logic              out_last;
  logic [ KeepW-1:0] out_keep;

  // Beat on the output and its place in the frame
  assign out_last = ((in_frame_q ? rd_beat_q : '0) == ready_out.beats - 1'b1);
  assign out_keep = !out_last || (ready_out.tail == '0) ? '1 : (KeepW'(1) << ready_out.tail) - 1'b1;

  assign start = start_ready_q && ready_out_valid && (!ready_out.gated || due_q);
  assign m_eth_tvalid = (closing_q && init_done) ||
                        (!closing_q && stage_out_valid && (in_frame_q || start));
  assign handshake = m_eth_tvalid && m_eth_tready;
  assign first_beat = handshake && !closing_q && !in_frame_q;
  assign last_beat = handshake && !closing_q && out_last;
  assign stage_out_ready = handshake && !closing_q;
  assign ready_out_ready = last_beat;

  // Due against schedule time, the low word wrap-safe
  assign due_diff = tbase_sched_time.ns[31:0] - ready_out.sched_ns;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      closing_q     <= 1'b1;
      in_frame_q    <= 1'b0;
      start_ready_q <= 1'b0;
      due_q         <= 1'b0;
      rd_beat_q     <= '0;
      stage_lasts_q <= '0;
    end else begin
      if (closing_q && handshake) begin
        closing_q <= 1'b0;
      end

      if (first_beat) begin
        in_frame_q <= !out_last;
      end else if (last_beat) begin
        in_frame_q <= 1'b0;
      end

      if (first_beat) begin
        rd_beat_q <= BeatsW'(1);
      end else if (handshake && !closing_q) begin
        rd_beat_q <= rd_beat_q + 1'b1;
      end

      if ((beat_fire && bufm_egate_beat.last) != (last_beat)) begin
        stage_lasts_q <= (beat_fire && bufm_egate_beat.last) ? stage_lasts_q + 1'b1 :
                                                               stage_lasts_q - 1'b1;
      end

      // Ready to start next clock: the head frame is known, enough is staged
      start_ready_q <= !closing_q && !in_frame_q && !handshake && ready_out_valid &&
                       ((stage_count >= CountW'(StartBeats)) || (stage_lasts_q != '0));

      due_q <= (!due_diff[31] && (due_diff != '0)) ||
               ((due_diff == '0) && (tbase_sched_time.frac >= ready_out.sched_fr));
    end
  end

  // Correction: low half every clock, kept at the first beat, high half next
  logic [32:0] corr_low_sum;
  logic [31:0] corr_low_q;
  logic        corr_carry_q;
  logic [31:0] corr_time_high_q;
  logic        corr_high_step_q;
  logic [31:0] corr_high_q;
  logic [63:0] corr_value;

  assign corr_low_sum = {1'b0, ready_out.pre[31:0]} +
                        {1'b0, tbase_local_time.ns[15:0], tbase_local_time.frac};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      corr_low_q       <= '0;
      corr_carry_q     <= 1'b0;
      corr_time_high_q <= '0;
      corr_high_step_q <= 1'b0;
      corr_high_q      <= '0;
    end else begin
      corr_high_step_q <= first_beat;
      if (first_beat) begin
        corr_low_q       <= corr_low_sum[31:0];
        corr_carry_q     <= corr_low_sum[32];
        corr_time_high_q <= tbase_local_time.ns[47:16];
      end
      if (corr_high_step_q) begin
        corr_high_q <= ready_out.pre[63:32] + corr_time_high_q + {31'd0, corr_carry_q};
      end
    end
  end

  assign corr_value = {corr_high_q, corr_low_q};

  // Output beat, with the new field patched into a Sync
  always_comb begin
    m_eth_tdata = stage_out;
    m_eth_tkeep = out_keep;
    m_eth_tlast = out_last;
    m_eth_tuser = 1'b0;
    if (closing_q) begin
      m_eth_tdata = '0;
      m_eth_tkeep = KeepW'(1);
      m_eth_tlast = 1'b1;
      m_eth_tuser = 1'b1;
    end else if (ready_out.sync && in_frame_q) begin
      for (int k = 0; k < FieldBytes; k++) begin
        if (!ready_out.vlan && (rd_beat_q == BeatsW'((FieldUntagged + k) / KeepW))) begin
          m_eth_tdata[8*((FieldUntagged+k)%KeepW)+:8] = corr_value[63-8*k-:8];
        end
        if (ready_out.vlan && (rd_beat_q == BeatsW'((FieldTagged + k) / KeepW))) begin
          m_eth_tdata[8*((FieldTagged+k)%KeepW)+:8] = corr_value[63-8*k-:8];
        end
      end
    end
  end

  // Room for one more request near the end of the frame on the wire
  logic [       1:0] frames_q;
  logic [BeatsW-1:0] left_beats;

  assign left_beats = ready_out.beats - rd_beat_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frames_q <= '0;
    end else if (frame_valid != last_beat) begin
      frames_q <= frame_valid ? frames_q + 1'b1 : frames_q - 1'b1;
    end
  end

  assign tx_room = (frames_q == '0) ||
                   ((frames_q == 2'd1) && in_frame_q && (left_beats <= BeatsW'(NearEndBeats)));

  assign egate_csr_sent = last_beat;

  logic unused_tx;
  assign unused_tx = ^{req_count, req_in_ready, ready_count, bufm_egate_beat.keep,
                       bufm_egate_rdesc.head,
                       bufm_egate_rdesc.tail, bufm_egate_rdesc.tclass, bufm_egate_rdesc.stream,
                       bufm_egate_rdesc.seq, bufm_egate_rdesc.flags, bufm_egate_rdesc.ingress.frac};

endmodule
