// Ingress parser of one port, in Ethernet mode (Radio=0) or radio mode
// (Radio=1). Beats are registered, the header fields of the first three beats
// are captured, and each beat is released into a three-stage pipeline toward
// bufm while the frame-end checks run beside it, so the commit decision and
// the last beat leave together. In radio mode the last two beats of a frame
// are held back until tlast shows where the 16-byte trailer starts, and only
// the inner frame is released.
module abt_parse
  import abt_pkg::*;
#(
    parameter bit          Radio      = 1'b0,
    parameter int unsigned UserW      = TimeW + 1,
    parameter int unsigned NumStreams = Streams
) (
    input logic clk,
    input logic rst_n,
    input logic init_done,

    input  logic [DataW-1:0] s_tdata,
    input  logic [KeepW-1:0] s_tkeep,
    input  logic             s_tlast,
    input  logic             s_tvalid,
    input  logic [UserW-1:0] s_tuser,
    output logic             s_tready,

    input abt_parse_cfg_t cfg,

    input  logic                                 table_write,
    input  logic              [StreamIndexW-1:0] table_index,
    input  abt_stream_entry_t                    table_entry,
    output abt_stream_entry_t                    table_read_entry,

    output logic      parse_bufm_valid,
    output abt_beat_t parse_bufm_beat,
    output logic      parse_bufm_commit,
    output abt_desc_t parse_bufm_desc,

    output logic      parse_csr_drop_valid,
    output abt_drop_e parse_csr_drop_reason
);

  localparam int unsigned TrailerLen = Radio ? TrailerBytes : 0;
  localparam int unsigned IndexW = 14;
  localparam int unsigned TotalW = IndexW + 4;
  localparam int unsigned ImpliedW = 17;
  localparam int unsigned CutIndexW = LenW - 3;
  localparam logic [IndexW-1:0] IndexMax = '1;

  typedef struct packed {
    logic [CutIndexW-1:0] index;
    logic [3:0]           lanes;
  } cut_t;

  typedef struct packed {
    logic [47:0] da;
    logic [15:0] word12;
    logic [15:0] word14;
    logic [15:0] word16;
    logic [3:0]  nibble18;
    logic [15:0] word20;
  } header_t;

  typedef struct packed {
    abt_beat_t beat;
    logic      cut;
  } release_t;

  // Frame-end record, registered at tlast
  typedef struct packed {
    logic                    startup;
    logic                    error;
    logic                    oversize;
    logic [TotalW-1:0]       total;
    logic                    vlan;
    logic [2:0]              pcp;
    logic                    sync;
    logic                    check_length;
    logic [ImpliedW-1:0]     implied;
    logic                    hit;
    logic [StreamIndexW-1:0] hit_index;
    logic [ClassW-1:0]       hit_tclass;
    abt_time_t               ingress;
  } frame_end_t;

  // Checks after the length compares
  typedef struct packed {
    logic                    startup;
    logic                    error;
    logic                    runt;
    logic                    early;
    logic                    oversize;
    logic [LenW-1:0]         len;
    logic                    vlan;
    logic [2:0]              pcp;
    logic                    sync;
    logic                    hit;
    logic [StreamIndexW-1:0] hit_index;
    logic [ClassW-1:0]       hit_tclass;
    abt_time_t               ingress;
  } frame_check_t;

  function automatic logic [3:0] keep_lanes(input logic [KeepW-1:0] keep);
    logic [3:0] count;
    count = '0;
    for (int i = 0; i < KeepW; i++) begin
      count = count + 4'(keep[i]);
    end
    return count;
  endfunction

  function automatic logic [KeepW-1:0] lanes_keep(input logic [3:0] lanes);
    logic [KeepW-1:0] keep;
    for (int i = 0; i < KeepW; i++) begin
      keep[i] = (4'(i) < lanes);
    end
    return keep;
  endfunction

  // Port ready, sticky after initialization
  logic ready_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ready_q <= 1'b0;
    end else if (init_done) begin
      ready_q <= 1'b1;
    end
  end

  assign s_tready = ready_q;

  // Input register
  logic                  in_accept;
  logic                  in_valid_q1;
  abt_beat_t             in_beat_q1;
  logic      [UserW-1:0] in_user_q1;

  assign in_accept = s_tvalid && ready_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_valid_q1 <= 1'b0;
    end else begin
      in_valid_q1 <= in_accept;
    end
  end

  always_ff @(posedge clk) begin
    if (in_accept) begin
      in_beat_q1 <= '{data: s_tdata, keep: s_tkeep, last: s_tlast};
      in_user_q1 <= s_tuser;
    end
  end

  // Frame position and start-up discard
  logic              front_startup_q;
  logic [IndexW-1:0] front_index_q;
  logic              front_error_q;
  logic              front_end;
  logic              front_beat;
  logic              front_error;
  logic [       3:0] front_lanes;
  logic [TotalW-1:0] front_total;

  assign front_end   = in_valid_q1 && in_beat_q1.last;
  assign front_beat  = in_valid_q1 && !front_startup_q;
  assign front_error = front_error_q || in_user_q1[0];
  assign front_lanes = keep_lanes(in_beat_q1.keep);
  assign front_total = TotalW'({front_index_q, 3'b000}) + TotalW'(front_lanes);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      front_startup_q <= 1'b1;
      front_index_q   <= '0;
      front_error_q   <= 1'b0;
    end else if (in_valid_q1) begin
      if (in_beat_q1.last) begin
        front_startup_q <= 1'b0;
        front_index_q   <= '0;
        front_error_q   <= 1'b0;
      end else begin
        front_index_q <= (front_index_q == IndexMax) ? IndexMax : front_index_q + 1'b1;
        front_error_q <= front_error;
      end
    end
  end

  // Header capture
  // verilator lint_off UNUSEDSIGNAL
  // The radio side does not use the DA
  header_t header_q;
  // verilator lint_on UNUSEDSIGNAL

  always_ff @(posedge clk) begin
    if (front_beat && (front_index_q == 0)) begin
      for (int b = 0; b < 6; b++) begin
        header_q.da[47-8*b-:8] <= in_beat_q1.data[8*b+:8];
      end
    end
    if (front_beat && (front_index_q == 1)) begin
      header_q.word12 <= {in_beat_q1.data[39:32], in_beat_q1.data[47:40]};
      header_q.word14 <= {in_beat_q1.data[55:48], in_beat_q1.data[63:56]};
    end
    if (front_beat && (front_index_q == 2)) begin
      header_q.word16   <= {in_beat_q1.data[7:0], in_beat_q1.data[15:8]};
      header_q.nibble18 <= in_beat_q1.data[19:16];
      header_q.word20   <= {in_beat_q1.data[39:32], in_beat_q1.data[47:40]};
    end
  end

  logic                vlan;
  logic [        15:0] ether_type;
  logic [         3:0] ptp_type;
  logic [        15:0] ptp_length;
  logic                is_length;
  logic                is_ptp;
  logic [ImpliedW-1:0] implied;

  always_comb begin
    vlan = (header_q.word12 == EtherTypeVlan);
    ether_type = vlan ? header_q.word16 : header_q.word12;
    ptp_type = vlan ? header_q.nibble18 : header_q.word14[11:8];
    ptp_length = vlan ? header_q.word20 : header_q.word16;
    is_length = (ether_type < 16'h0600);
    is_ptp = (ether_type == EtherTypePtp);
    implied = ImpliedW'(is_length ? ether_type : ptp_length) + ImpliedW'(vlan ? 18 : 14) +
        ImpliedW'(TrailerLen);
  end

  // Length limit, sampled at the first beat of each frame
  cut_t cfg_cut_q;
  cut_t frame_cut_q;
  cut_t frame_cut;
  logic [LenW-1:0] cfg_last_byte;

  assign cfg_last_byte = cfg.max_len - 1'b1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cfg_cut_q <= '{
          index: CutIndexW'((MaxLenReset - 1) / 8),
          lanes: 4'((MaxLenReset - 1) % 8 + 1)
      };
    end else begin
      cfg_cut_q <= '{index: cfg_last_byte[LenW-1:3], lanes: {1'b0, cfg_last_byte[2:0]} + 4'd1};
    end
  end

  always_ff @(posedge clk) begin
    if (front_beat && (front_index_q == 0)) begin
      frame_cut_q <= cfg_cut_q;
    end
  end

  assign frame_cut = (front_index_q == 0) ? cfg_cut_q : frame_cut_q;

  // Release toward the output pipeline
  logic                         release_valid;
  abt_beat_t                    release_beat;
  logic                         end_valid_q1;
  logic                         lookup_hit;
  logic      [StreamIndexW-1:0] lookup_index;
  logic      [      ClassW-1:0] lookup_tclass;
  abt_time_t                    front_ingress;
  logic                         attr_entry_valid;
  logic                         attr_hold;
  logic      [      ClassW-1:0] attr_tclass;
  abt_time_t                    trailer_ingress;
  logic      [        SeqW-1:0] trailer_seq;
  logic      [     StreamW-1:0] trailer_stream;
  logic      [             3:0] trailer_version;
  logic                         trailer_crc_ok;

  if (Radio) begin : g_radio

    // The last two beats may hold trailer bytes, so they wait for tlast
    logic               hold_valid_q      [2];
    logic [  DataW-1:0] hold_data_q       [2];
    logic [3*DataW-1:0] trailer_window;
    // verilator lint_off UNUSEDSIGNAL
    // Stream indices of 256 and above are caught by the known-stream check
    logic [StreamW-1:0] trailer_stream_q1;
    // verilator lint_on UNUSEDSIGNAL

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        hold_valid_q[0] <= 1'b0;
        hold_valid_q[1] <= 1'b0;
      end else if (front_beat) begin
        hold_valid_q[0] <= !in_beat_q1.last;
        hold_valid_q[1] <= !in_beat_q1.last && hold_valid_q[0];
      end
    end

    always_ff @(posedge clk) begin
      if (front_beat) begin
        hold_data_q[0] <= in_beat_q1.data;
        hold_data_q[1] <= hold_data_q[0];
      end
    end

    assign release_valid = front_beat && hold_valid_q[1];
    assign release_beat = '{
            data: hold_data_q[1],
            keep: in_beat_q1.last ? in_beat_q1.keep : '1,
            last: in_beat_q1.last
        };
    assign trailer_window = {in_beat_q1.data, hold_data_q[0], hold_data_q[1]};

    abt_parse_trailer u_trailer (
        .clk               (clk),
        .capture           (front_end),
        .window            (trailer_window),
        .lanes             (front_lanes),
        .advance           (end_valid_q1),
        .trailer_stream_q1 (trailer_stream_q1),
        .trailer_ingress_q2(trailer_ingress),
        .trailer_seq_q2    (trailer_seq),
        .trailer_stream_q2 (trailer_stream),
        .trailer_version_q2(trailer_version),
        .trailer_crc_ok_q2 (trailer_crc_ok)
    );

    abt_parse_attr #(
        .NumStreams(NumStreams)
    ) u_attr (
        .clk               (clk),
        .rst_n             (rst_n),
        .table_write       (table_write),
        .table_index       (table_index),
        .table_entry       (table_entry),
        .table_read_entry  (table_read_entry),
        .lookup_valid      (end_valid_q1),
        .lookup_index      (trailer_stream_q1[StreamIndexW-1:0]),
        .result_entry_valid(attr_entry_valid),
        .result_hold       (attr_hold),
        .result_tclass     (attr_tclass)
    );

    assign lookup_hit = 1'b0;
    assign lookup_index = '0;
    assign lookup_tclass = '0;
    assign front_ingress = '0;

  end else begin : g_ethernet

    abt_time_t front_ingress_q;
    // verilator lint_off UNUSEDSIGNAL
    // Not needed: the lookup ends well before the last beat of any frame that can commit
    logic      cam_result_valid;
    // verilator lint_on UNUSEDSIGNAL

    assign release_valid = front_beat;
    assign release_beat  = in_beat_q1;

    abt_parse_cam #(
        .NumStreams(NumStreams)
    ) u_cam (
        .clk             (clk),
        .rst_n           (rst_n),
        .table_write     (table_write),
        .table_index     (table_index),
        .table_entry     (table_entry),
        .table_read_entry(table_read_entry),
        .lookup_valid    (front_beat && (front_index_q == 1)),
        .lookup_da       (header_q.da),
        .lookup_vlan     ({in_beat_q1.data[39:32], in_beat_q1.data[47:40]} == EtherTypeVlan),
        .lookup_vid      ({in_beat_q1.data[51:48], in_beat_q1.data[63:56]}),
        .result_valid    (cam_result_valid),
        .result_hit      (lookup_hit),
        .result_index    (lookup_index),
        .result_tclass   (lookup_tclass)
    );

    // Ingress time from the first beat's tuser
    always_ff @(posedge clk) begin
      if (front_beat && (front_index_q == 0)) begin
        front_ingress_q <= in_user_q1[TimeW:1];
      end
    end

    assign front_ingress = front_ingress_q;
    assign attr_entry_valid = 1'b0;
    assign attr_hold = 1'b0;
    assign attr_tclass = '0;
    assign trailer_ingress = '0;
    assign trailer_seq = '0;
    assign trailer_stream = '0;
    assign trailer_version = '0;
    assign trailer_crc_ok = 1'b0;

  end

  // Length cut
  logic     [IndexW-1:0] release_index_q;
  logic                  release_cut_q;
  logic                  release_at_cut;
  logic                  release_fits;
  logic                  release_cut;
  release_t              release_next;

  assign release_at_cut = (release_index_q == IndexW'(frame_cut.index));
  assign release_fits = release_beat.last && (front_lanes <= frame_cut.lanes);
  assign release_cut = release_valid && !release_cut_q && release_at_cut && !release_fits;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      release_index_q <= '0;
      release_cut_q   <= 1'b0;
    end else if (front_end) begin
      release_index_q <= '0;
      release_cut_q   <= 1'b0;
    end else if (release_valid) begin
      release_index_q <= (release_index_q == IndexMax) ? IndexMax : release_index_q + 1'b1;
      release_cut_q   <= release_cut_q || release_cut;
    end
  end

  always_comb begin
    release_next.beat = release_beat;
    release_next.cut  = release_cut;
    if (release_cut) begin
      release_next.beat.keep = lanes_keep(frame_cut.lanes);
      release_next.beat.last = 1'b1;
    end
  end

  // Beat delay, matched to the checks
  logic     release_valid_q1;
  logic     release_valid_q2;
  release_t release_q1;
  release_t release_q2;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      release_valid_q1 <= 1'b0;
      release_valid_q2 <= 1'b0;
    end else begin
      release_valid_q1 <= release_valid && !release_cut_q;
      release_valid_q2 <= release_valid_q1;
    end
  end

  always_ff @(posedge clk) begin
    if (release_valid && !release_cut_q) begin
      release_q1 <= release_next;
    end
    if (release_valid_q1) begin
      release_q2 <= release_q1;
    end
  end

  // Frame end, stage 1
  frame_end_t end_q1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      end_valid_q1 <= 1'b0;
    end else begin
      end_valid_q1 <= front_end;
    end
  end

  always_ff @(posedge clk) begin
    if (front_end) begin
      end_q1 <= '{
          startup: front_startup_q,
          error: front_error,
          oversize: release_cut_q || release_cut,
          total: front_total,
          vlan: vlan,
          pcp: header_q.word14[15:13],
          sync: is_ptp && (ptp_type == PtpMsgSync),
          check_length: is_length || is_ptp,
          implied: implied,
          hit: lookup_hit,
          hit_index: lookup_index,
          hit_tclass: lookup_tclass,
          ingress: front_ingress
      };
    end
  end

  // Frame end, stage 2
  logic         end_valid_q2;
  frame_check_t check_q2;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      end_valid_q2 <= 1'b0;
    end else begin
      end_valid_q2 <= end_valid_q1;
    end
  end

  always_ff @(posedge clk) begin
    if (end_valid_q1) begin
      check_q2 <= '{
          startup: end_q1.startup,
          error: end_q1.error,
          runt: end_q1.total < TotalW'(MinLen + TrailerLen),
          early: end_q1.check_length && (end_q1.total < TotalW'(end_q1.implied)),
          oversize: end_q1.oversize,
          len: LenW'(end_q1.total - TotalW'(TrailerLen)),
          vlan: end_q1.vlan,
          pcp: end_q1.pcp,
          sync: end_q1.sync,
          hit: end_q1.hit,
          hit_index: end_q1.hit_index,
          hit_tclass: end_q1.hit_tclass,
          ingress: end_q1.ingress
      };
    end
  end

  // Decision
  logic      stream_known;
  logic      drop;
  abt_drop_e drop_reason;
  abt_desc_t desc;

  assign stream_known = (trailer_stream == StreamNone) ||
      ((trailer_stream[StreamW-1:StreamIndexW] == '0) && attr_entry_valid);

  always_comb begin
    drop = 1'b1;
    drop_reason = DropStartup;
    if (check_q2.startup) begin
      drop_reason = DropStartup;
    end else if (check_q2.error) begin
      drop_reason = DropMacError;
    end else if (check_q2.runt) begin
      drop_reason = DropRunt;
    end else if (check_q2.early) begin
      drop_reason = DropEarlyLast;
    end else if (check_q2.oversize) begin
      drop_reason = DropOversize;
    end else if (Radio && !trailer_crc_ok) begin
      drop_reason = DropTrailerCrc;
    end else if (Radio && (trailer_version != TrailerVersion)) begin
      drop_reason = DropTrailerVersion;
    end else if (Radio && !stream_known) begin
      drop_reason = DropUnknownStream;
    end else begin
      drop = 1'b0;
    end
  end

  always_comb begin
    desc = '0;
    desc.len = check_q2.len;
    desc.flags.sync = check_q2.sync;
    desc.flags.vlan = check_q2.vlan;
    desc.tclass = check_q2.vlan ? cfg.pcp_class[check_q2.pcp] : cfg.default_class;
    if (Radio) begin
      desc.stream = trailer_stream;
      desc.seq = trailer_seq;
      desc.ingress = trailer_ingress;
      if (trailer_stream != StreamNone) begin
        desc.tclass = attr_tclass;
        desc.flags.hold = attr_hold;
      end
    end else begin
      desc.stream  = check_q2.hit ? StreamW'(check_q2.hit_index) : StreamNone;
      desc.ingress = check_q2.ingress;
      if (check_q2.hit) begin
        desc.tclass = check_q2.hit_tclass;
      end
    end
  end

  // Output registers
  logic      out_valid_q;
  abt_beat_t out_beat_q;
  logic      out_commit_q;
  abt_desc_t out_desc_q;
  logic      out_drop_valid_q;
  abt_drop_e out_drop_reason_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid_q <= 1'b0;
      out_commit_q <= 1'b0;
      out_drop_valid_q <= 1'b0;
      out_drop_reason_q <= DropStartup;
    end else begin
      out_valid_q <= release_valid_q2;
      out_commit_q <= release_valid_q2 && release_q2.beat.last && !release_q2.cut &&
          end_valid_q2 && !drop;
      out_drop_valid_q <= end_valid_q2 && drop;
      if (end_valid_q2) begin
        out_drop_reason_q <= drop_reason;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (release_valid_q2) begin
      out_beat_q <= release_q2.beat;
    end
    if (end_valid_q2) begin
      out_desc_q <= desc;
    end
  end

  assign parse_bufm_valid = out_valid_q;
  assign parse_bufm_beat = out_beat_q;
  assign parse_bufm_commit = out_commit_q;
  assign parse_bufm_desc = out_desc_q;
  assign parse_csr_drop_valid = out_drop_valid_q;
  assign parse_csr_drop_reason = out_drop_reason_q;

endmodule
