// Radio egress. Committed frames wait in eight strict-priority queues linked
// through a next-pointer RAM indexed by head cell. The highest non-empty
// queue is read from bufm while a sequence counter is taken for its stream
// and the trailer and its CRC are prepared. A frame starts on m_radio only
// once enough of it is buffered, and the trailer follows the last byte,
// realigned to its lane.
module abt_stamp
  import abt_pkg::*;
#(
    parameter int unsigned NumCells   = Cells,
    parameter int unsigned NumStreams = Streams
) (
    input  logic clk,
    input  logic rst_n,
    output logic init_done,

    input  logic      bufm_stamp_commit_valid,
    output logic      bufm_stamp_commit_ready,
    input  abt_desc_t bufm_stamp_commit_desc,

    output logic             stamp_bufm_req_valid,
    input  logic             stamp_bufm_req_ready,
    output logic [CellW-1:0] stamp_bufm_req_head,
    output logic             stamp_bufm_req_discard,

    input  logic      bufm_stamp_rdesc_valid,
    output logic      bufm_stamp_rdesc_ready,
    input  abt_desc_t bufm_stamp_rdesc,

    input  logic      bufm_stamp_beat_valid,
    output logic      bufm_stamp_beat_ready,
    input  abt_beat_t bufm_stamp_beat,

    output logic [DataW-1:0] m_radio_tdata,
    output logic [KeepW-1:0] m_radio_tkeep,
    output logic             m_radio_tlast,
    output logic             m_radio_tvalid,
    input  logic             m_radio_tready,

    output logic stamp_csr_sent
);

  localparam int unsigned CellIndexW = $clog2(NumCells);
  localparam int unsigned InflightW = 2;
  localparam int unsigned MaxInflight = 3;
  localparam int unsigned BeatDepth = 16;
  localparam int unsigned BeatCountW = $clog2(BeatDepth + 1);
  localparam int unsigned StartBeats = 8;
  localparam int unsigned InfoDepth = 4;
  localparam int unsigned InfoCountW = $clog2(InfoDepth + 1);
  localparam int unsigned MessageW = 8 * (TrailerBytes - 2);
  localparam int unsigned TailW = DataW + 8 * TrailerBytes;
  localparam int unsigned CrcW = 16;

  // CRC-16/CCITT-FALSE of the 14-byte message as an XOR matrix. Bit j of the
  // CRC is the parity of the message under mask j, flipped by bit j of the
  // CRC of an all-zero message (the effect of the 0xFFFF preset). The
  // message holds byte 0 in its top bits, and its MSB is sent first.
  function automatic logic [CrcW-1:0] crc_serial(input logic [CrcW-1:0] init,
                                                 input logic [MessageW-1:0] message);
    logic [CrcW-1:0] crc;
    logic            feedback;
    crc = init;
    for (int k = MessageW - 1; k >= 0; k--) begin
      feedback = crc[CrcW-1] ^ message[k];
      crc = {crc[CrcW-2:0], 1'b0} ^ (feedback ? 16'h1021 : 16'h0000);
    end
    return crc;
  endfunction

  function automatic logic [CrcW-1:0][MessageW-1:0] crc_masks();
    logic [CrcW-1:0][MessageW-1:0] masks;
    logic [CrcW-1:0]               column;
    masks = '0;
    for (int k = 0; k < MessageW; k++) begin
      column = crc_serial('0, MessageW'(1) << k);
      for (int j = 0; j < CrcW; j++) begin
        masks[j][k] = column[j];
      end
    end
    return masks;
  endfunction

  localparam logic [CrcW-1:0] CrcZero = crc_serial(16'hFFFF, '0);
  localparam logic [CrcW-1:0][MessageW-1:0] CrcMask = crc_masks();

  typedef enum logic [2:0] {
    OutInit,
    OutClose0,
    OutClose1,
    OutIdle,
    OutData,
    OutTrailer0,
    OutTrailer1
  } out_state_e;

  // Trailer prepared for one frame, placed after its last byte
  typedef struct packed {
    logic [TailW-1:0] tail;
    logic [KeepW-1:0] final_keep;
  } info_t;

  typedef struct packed {
    logic [LenW-1:0]    len;
    logic [StreamW-1:0] stream;
    abt_time_t          ingress;
  } prep_t;

  localparam int unsigned CounterW = $clog2(NumStreams);

  // Sequence counter clear
  logic                clear_active_q;
  logic [CounterW-1:0] clear_index_q;
  logic                init_done_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      clear_active_q <= 1'b1;
      clear_index_q  <= '0;
      init_done_q    <= 1'b0;
    end else if (clear_active_q) begin
      clear_index_q <= clear_index_q + 1'b1;
      if (clear_index_q == CounterW'(NumStreams - 1)) begin
        clear_active_q <= 1'b0;
        init_done_q    <= 1'b1;
      end
    end
  end

  assign init_done = init_done_q;

  // Class queues
  logic [   Classes-1:0]            queue_busy_q;
  logic [   Classes-1:0]            queue_wait_q;
  logic [   Classes-1:0][CellW-1:0] head_q;
  logic [   Classes-1:0][CellW-1:0] tail_q;
  logic [   Classes-1:0]            eligible;
  logic [    ClassW-1:0]            select_class;
  logic                             select_fire;
  logic                             select_last;

  // Commit register
  logic                             enqueue_valid_q;
  logic [     CellW-1:0]            enqueue_cell_q;
  logic [    ClassW-1:0]            enqueue_class_q;
  logic                             enqueue_fire;
  logic                             enqueue_link;
  logic                             commit_fire;

  // Request register
  logic                             req_valid_q;
  logic [     CellW-1:0]            req_head_q;
  logic [ InflightW-1:0]            inflight_q;
  logic                             frame_done;

  // Link read in flight
  logic                             link_wait_q;
  logic [    ClassW-1:0]            link_class_q;

  // Next-pointer RAM
  logic                             link_en;
  logic                             link_we;
  logic [CellIndexW-1:0]            link_addr;
  logic [     CellW-1:0]            link_wdata;
  logic [     CellW-1:0]            link_rdata;

  assign eligible = queue_busy_q & ~queue_wait_q;

  always_comb begin
    select_class = '0;
    for (int c = 0; c < Classes; c++) begin
      if (eligible[c]) begin
        select_class = ClassW'(c);
      end
    end
  end

  assign select_fire  = init_done_q && !req_valid_q && (eligible != '0) &&
      (inflight_q < InflightW'(MaxInflight));
  assign select_last = (head_q[select_class] == tail_q[select_class]);
  assign enqueue_fire = enqueue_valid_q && !select_fire;
  assign enqueue_link = queue_busy_q[enqueue_class_q];
  assign commit_fire = bufm_stamp_commit_valid && bufm_stamp_commit_ready;

  assign bufm_stamp_commit_ready = init_done_q && (!enqueue_valid_q || enqueue_fire);

  // A dequeue reads the link of the head and has the port first. An enqueue
  // writes a link only behind a queue that is not empty, because the tail of
  // an empty queue is stale and its cell may already sit in another queue.
  always_comb begin
    link_en    = 1'b0;
    link_we    = 1'b0;
    link_addr  = head_q[select_class][CellIndexW-1:0];
    link_wdata = enqueue_cell_q;
    if (select_fire) begin
      link_en = 1'b1;
    end else if (enqueue_fire && enqueue_link) begin
      link_en   = 1'b1;
      link_we   = 1'b1;
      link_addr = tail_q[enqueue_class_q][CellIndexW-1:0];
    end
  end

  abt_ram_sp #(
      .Depth(NumCells),
      .Width(CellW)
  ) u_link_ram (
      .clk  (clk),
      .en   (link_en),
      .we   (link_we),
      .addr (link_addr),
      .wdata(link_wdata),
      .rdata(link_rdata)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      enqueue_valid_q <= 1'b0;
      enqueue_cell_q  <= '0;
      enqueue_class_q <= '0;
    end else begin
      if (commit_fire) begin
        enqueue_valid_q <= 1'b1;
        enqueue_cell_q  <= bufm_stamp_commit_desc.head;
        enqueue_class_q <= bufm_stamp_commit_desc.tclass;
      end else if (enqueue_fire) begin
        enqueue_valid_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      queue_busy_q <= '0;
      queue_wait_q <= '0;
      head_q       <= '0;
      tail_q       <= '0;
      link_wait_q  <= 1'b0;
      link_class_q <= '0;
    end else begin
      link_wait_q <= select_fire && !select_last;
      if (select_fire) begin
        link_class_q <= select_class;
      end

      // New head from the link read
      if (link_wait_q) begin
        head_q[link_class_q]       <= link_rdata;
        queue_wait_q[link_class_q] <= 1'b0;
      end

      // Dequeue
      if (select_fire) begin
        if (select_last) begin
          queue_busy_q[select_class] <= 1'b0;
        end else begin
          queue_wait_q[select_class] <= 1'b1;
        end
      end

      // Enqueue
      if (enqueue_fire) begin
        tail_q[enqueue_class_q] <= enqueue_cell_q;
        if (!enqueue_link) begin
          head_q[enqueue_class_q]       <= enqueue_cell_q;
          queue_busy_q[enqueue_class_q] <= 1'b1;
        end
      end
    end
  end

  // Frame request
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      req_valid_q <= 1'b0;
      req_head_q  <= '0;
      inflight_q  <= '0;
    end else begin
      if (select_fire) begin
        req_valid_q <= 1'b1;
        req_head_q  <= head_q[select_class];
      end else if (stamp_bufm_req_ready) begin
        req_valid_q <= 1'b0;
      end
      if (select_fire && !frame_done) begin
        inflight_q <= inflight_q + 1'b1;
      end else if (frame_done && !select_fire) begin
        inflight_q <= inflight_q - 1'b1;
      end
    end
  end

  assign stamp_bufm_req_valid   = req_valid_q;
  assign stamp_bufm_req_head    = req_head_q;
  assign stamp_bufm_req_discard = 1'b0;

  // Trailer preparation: capture, sequence read, sequence write and message,
  // then CRC and lane shift
  logic                 prep_a_valid_q;
  prep_t                prep_a_q;
  logic                 prep_b_valid_q;
  prep_t                prep_b_q;
  logic                 prep_c_valid_q;
  logic  [MessageW-1:0] prep_c_message_q;
  logic  [         2:0] prep_c_shift_q;
  logic                 rdesc_fire;
  logic                 prep_a_counted;
  logic                 prep_b_counted;
  logic  [    SeqW-1:0] seq_value;

  logic                 seq_en;
  logic                 seq_we;
  logic  [CounterW-1:0] seq_addr;
  logic  [    SeqW-1:0] seq_wdata;
  logic  [    SeqW-1:0] seq_rdata;

  assign bufm_stamp_rdesc_ready = init_done_q && !prep_a_valid_q && !prep_b_valid_q;
  assign rdesc_fire             = bufm_stamp_rdesc_valid && bufm_stamp_rdesc_ready;
  assign prep_a_counted         = (prep_a_q.stream != StreamNone);
  assign prep_b_counted         = (prep_b_q.stream != StreamNone);
  assign seq_value              = prep_b_counted ? seq_rdata : '0;

  always_comb begin
    seq_en    = 1'b0;
    seq_we    = 1'b0;
    seq_addr  = prep_a_q.stream[CounterW-1:0];
    seq_wdata = seq_rdata + 1'b1;
    if (clear_active_q) begin
      seq_en    = 1'b1;
      seq_we    = 1'b1;
      seq_addr  = clear_index_q;
      seq_wdata = '0;
    end else if (prep_a_valid_q && prep_a_counted) begin
      seq_en = 1'b1;
    end else if (prep_b_valid_q && prep_b_counted) begin
      seq_en   = 1'b1;
      seq_we   = 1'b1;
      seq_addr = prep_b_q.stream[CounterW-1:0];
    end
  end

  abt_ram_sp #(
      .Depth(NumStreams),
      .Width(SeqW)
  ) u_seq_ram (
      .clk  (clk),
      .en   (seq_en),
      .we   (seq_we),
      .addr (seq_addr),
      .wdata(seq_wdata),
      .rdata(seq_rdata)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prep_a_valid_q   <= 1'b0;
      prep_a_q         <= '0;
      prep_b_valid_q   <= 1'b0;
      prep_b_q         <= '0;
      prep_c_valid_q   <= 1'b0;
      prep_c_message_q <= '0;
      prep_c_shift_q   <= '0;
    end else begin
      prep_a_valid_q <= rdesc_fire;
      if (rdesc_fire) begin
        prep_a_q <= '{
            len: bufm_stamp_rdesc.len,
            stream: bufm_stamp_rdesc.stream,
            ingress: bufm_stamp_rdesc.ingress
        };
      end
      prep_b_valid_q <= prep_a_valid_q;
      if (prep_a_valid_q) begin
        prep_b_q <= prep_a_q;
      end
      prep_c_valid_q <= prep_b_valid_q;
      if (prep_b_valid_q) begin
        prep_c_message_q <= {prep_b_q.ingress, seq_value, prep_b_q.stream, TrailerVersion};
        prep_c_shift_q   <= prep_b_q.len[2:0];
      end
    end
  end

  // CRC and realignment
  logic  [        CrcW-1:0]      crc;
  logic  [TrailerBytes-1:0][7:0] trailer_bytes;
  logic  [       TailW-1:0]      tail;
  logic  [             3:0]      last_bytes;
  info_t                         info_in;
  info_t                         info_out;
  logic                          info_in_ready;
  logic                          info_out_valid;
  logic                          info_pop;
  logic  [  InfoCountW-1:0]      info_count;

  always_comb begin
    for (int j = 0; j < CrcW; j++) begin
      crc[j] = CrcZero[j] ^ (^(prep_c_message_q & CrcMask[j]));
    end
  end

  // Lane n of a beat carries byte n, so trailer byte i goes to lane i
  always_comb begin
    for (int i = 0; i < TrailerBytes - 2; i++) begin
      trailer_bytes[i] = prep_c_message_q[MessageW-8-8*i+:8];
    end
    trailer_bytes[TrailerBytes-2] = crc[15:8];
    trailer_bytes[TrailerBytes-1] = crc[7:0];
  end

  assign last_bytes         = (prep_c_shift_q == 3'd0) ? 4'd8 : {1'b0, prep_c_shift_q};
  assign tail               = TailW'(trailer_bytes) << (8 * last_bytes);

  assign info_in.tail       = tail;
  assign info_in.final_keep = KeepW'(8'hFF >> (4'd8 - last_bytes));

  abt_sync_fifo #(
      .Width($bits(info_t)),
      .Depth(InfoDepth)
  ) u_info_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (prep_c_valid_q),
      .in_ready (info_in_ready),
      .in_data  (info_in),
      .out_valid(info_out_valid),
      .out_ready(info_pop),
      .out_data (info_out),
      .count    (info_count)
  );

  // Beat buffer
  abt_beat_t                  beat_out;
  logic                       beat_out_valid;
  logic                       beat_pop;
  logic      [BeatCountW-1:0] beat_count;
  logic      [BeatCountW-1:0] last_count_q;
  logic                       beat_push_last;
  logic                       beat_pop_last;

  abt_sync_fifo #(
      .Width($bits(abt_beat_t)),
      .Depth(BeatDepth)
  ) u_beat_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (bufm_stamp_beat_valid),
      .in_ready (bufm_stamp_beat_ready),
      .in_data  (bufm_stamp_beat),
      .out_valid(beat_out_valid),
      .out_ready(beat_pop),
      .out_data (beat_out),
      .count    (beat_count)
  );

  assign beat_push_last = bufm_stamp_beat_valid && bufm_stamp_beat_ready && bufm_stamp_beat.last;
  assign beat_pop_last  = beat_pop && beat_out.last;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_count_q <= '0;
    end else if (beat_push_last != beat_pop_last) begin
      last_count_q <= beat_push_last ? last_count_q + 1'b1 : last_count_q - 1'b1;
    end
  end

  // Output
  out_state_e             out_state_q;
  logic                   out_load;
  logic                   out_counted_q;
  logic                   start_ready;
  logic       [DataW-1:0] lane_mask;
  logic       [DataW-1:0] beat_data;

  // A frame starts only with its trailer ready and either StartBeats of it
  // buffered or all of it, so that bufm's start-up jitter never makes a gap.
  assign start_ready = info_out_valid && ((beat_count >= BeatCountW'(StartBeats)) ||
      (last_count_q != '0));
  assign out_load = !m_radio_tvalid || m_radio_tready;

  always_comb begin
    for (int n = 0; n < KeepW; n++) begin
      lane_mask[8*n+:8] = {8{beat_out.keep[n]}};
    end
  end

  assign beat_data = beat_out.last ? ((beat_out.data & lane_mask) | info_out.tail[DataW-1:0]) :
      beat_out.data;

  always_comb begin
    beat_pop   = 1'b0;
    info_pop   = 1'b0;
    frame_done = 1'b0;
    if (out_load) begin
      unique case (out_state_q)
        OutIdle: beat_pop = start_ready;
        OutData: beat_pop = beat_out_valid;
        OutTrailer1: begin
          info_pop   = 1'b1;
          frame_done = 1'b1;
        end
        default: begin
        end
      endcase
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_state_q    <= OutInit;
      m_radio_tvalid <= 1'b0;
      m_radio_tdata  <= '0;
      m_radio_tkeep  <= '0;
      m_radio_tlast  <= 1'b0;
      out_counted_q  <= 1'b0;
    end else if (out_load) begin
      m_radio_tvalid <= 1'b0;
      unique case (out_state_q)
        OutInit: begin
          if (init_done_q) begin
            out_state_q <= OutClose0;
          end
        end
        OutClose0, OutClose1: begin
          // Closing frame of zeros ends whatever a reset cut on the modem
          m_radio_tvalid <= 1'b1;
          m_radio_tdata  <= '0;
          m_radio_tkeep  <= '1;
          m_radio_tlast  <= (out_state_q == OutClose1);
          out_counted_q  <= 1'b0;
          out_state_q    <= (out_state_q == OutClose1) ? OutIdle : OutClose1;
        end
        OutIdle, OutData: begin
          if (beat_pop) begin
            m_radio_tvalid <= 1'b1;
            m_radio_tdata  <= beat_data;
            m_radio_tkeep  <= '1;
            m_radio_tlast  <= 1'b0;
            out_state_q    <= beat_out.last ? OutTrailer0 : OutData;
          end
        end
        OutTrailer0: begin
          m_radio_tvalid <= 1'b1;
          m_radio_tdata  <= info_out.tail[2*DataW-1:DataW];
          m_radio_tkeep  <= '1;
          out_state_q    <= OutTrailer1;
        end
        OutTrailer1: begin
          m_radio_tvalid <= 1'b1;
          m_radio_tdata  <= info_out.tail[3*DataW-1:2*DataW];
          m_radio_tkeep  <= info_out.final_keep;
          m_radio_tlast  <= 1'b1;
          out_counted_q  <= 1'b1;
          out_state_q    <= OutIdle;
        end
        default: begin
          out_state_q <= OutInit;
        end
      endcase
    end
  end

  assign stamp_csr_sent = m_radio_tvalid && m_radio_tready && m_radio_tlast && out_counted_q;

  // Unused fields and status
  logic unused_status;

  assign unused_status = ^{info_in_ready, info_count, bufm_stamp_commit_desc.tail,
                           bufm_stamp_commit_desc.len, bufm_stamp_commit_desc.stream,
                           bufm_stamp_commit_desc.seq, bufm_stamp_commit_desc.flags,
                           bufm_stamp_commit_desc.ingress, bufm_stamp_rdesc.head,
                           bufm_stamp_rdesc.tail, bufm_stamp_rdesc.tclass, bufm_stamp_rdesc.seq,
                           bufm_stamp_rdesc.flags, prep_a_q.stream[StreamW-1:CounterW]};

endmodule
