// Unit testbench of abt_parse in either mode, with its own model of the checks
`timescale 1ps / 1ps

module tb_parse
  import abt_pkg::*;
#(
    parameter bit Radio = 1'b0
);

  localparam int unsigned UserW = Radio ? 1 : TimeW + 1;
  localparam int unsigned TrailerLen = Radio ? TrailerBytes : 0;
  localparam int unsigned Latency = 3;
  localparam int unsigned LookupDelay = 1;
  localparam longint WatchdogCycles = 3_000_000;

  typedef byte unsigned bytes_t[$];

  // Stimulus of one frame as sent by the source
  class frame_t;
    bytes_t        data;
    int            error_beat;  // -1 for none
    logic   [79:0] timestamp;
    int            gap;  // idle cycles before the frame
    int            bubble_pct;  // chance of an idle cycle before each later beat
    int            cut_after;  // reset after this many beats, -1 for none
  endclass

  // A frame as accepted at the port
  class accepted_t;
    bytes_t                   data;
    bit                       error;
    logic              [79:0] timestamp;
    bit                       startup;
    longint                   last_cycle;
    bit                       lookup_done;
    bit                       hit;
    int                       hit_index;
    abt_stream_entry_t        attr;
  endclass

  // Expected or observed outcome
  class outcome_t;
    bytes_t          data;
    bit        [7:0] last_keep;
    bit              commit;
    abt_desc_t       desc;
    longint          cycle;
    bit              check_cycle;
  endclass

  class drop_t;
    abt_drop_e reason;
    longint    cycle;
  endclass

  // DUT signals
  logic                                 clk;
  logic                                 rst_n;
  logic                                 init_done;
  logic              [       DataW-1:0] s_tdata;
  logic              [       KeepW-1:0] s_tkeep;
  logic                                 s_tlast;
  logic                                 s_tvalid;
  logic              [       UserW-1:0] s_tuser;
  logic                                 s_tready;
  abt_parse_cfg_t                       cfg;
  logic                                 table_write;
  logic              [StreamIndexW-1:0] table_index;
  abt_stream_entry_t                    table_entry;
  abt_stream_entry_t                    table_read_entry;
  logic                                 parse_bufm_valid;
  abt_beat_t                            parse_bufm_beat;
  logic                                 parse_bufm_commit;
  abt_desc_t                            parse_bufm_desc;
  logic                                 parse_csr_drop_valid;
  abt_drop_e                            parse_csr_drop_reason;

  abt_parse #(
      .Radio(Radio),
      .UserW(UserW)
  ) u_dut (
      .clk                  (clk),
      .rst_n                (rst_n),
      .init_done            (init_done),
      .s_tdata              (s_tdata),
      .s_tkeep              (s_tkeep),
      .s_tlast              (s_tlast),
      .s_tvalid             (s_tvalid),
      .s_tuser              (s_tuser),
      .s_tready             (s_tready),
      .cfg                  (cfg),
      .table_write          (table_write),
      .table_index          (table_index),
      .table_entry          (table_entry),
      .table_read_entry     (table_read_entry),
      .parse_bufm_valid     (parse_bufm_valid),
      .parse_bufm_beat      (parse_bufm_beat),
      .parse_bufm_commit    (parse_bufm_commit),
      .parse_bufm_desc      (parse_bufm_desc),
      .parse_csr_drop_valid (parse_csr_drop_valid),
      .parse_csr_drop_reason(parse_csr_drop_reason)
  );

  initial clk = 1'b0;
  always #1389 clk = !clk;

  // Test state
  longint            cycle;
  int                errors;
  string             test_name;
  int unsigned       seed;
  abt_stream_entry_t model_table        [    Streams];
  bit                model_written      [    Streams];
  abt_stream_entry_t write_queue        [          $];
  int                write_index_queue  [          $];
  accepted_t         assembling;
  accepted_t         lookup_pending     [          $];
  longint            lookup_due         [          $];
  accepted_t         finalize_pending   [          $];
  outcome_t          expected           [          $];
  outcome_t          observed           [          $];
  drop_t             expected_drops     [          $];
  drop_t             observed_drops     [          $];
  outcome_t          out_current;
  bit                next_is_startup;
  int                read_index;
  int                drop_counts        [DropReasons];
  int                commits;
  int                aborts;
  int                frames_sent;
  longint            first_commit_cycle;
  longint            last_commit_cycle;

  function automatic int unsigned rand_range(int unsigned low, int unsigned high);
    return low + ($urandom() % (high - low + 1));
  endfunction

  function automatic void error(string what, string expected_text, string seen_text);
    $display("ERROR: %s expected %s seen %s", what, expected_text, seen_text);
    errors++;
  endfunction

  // Reference CRC, bit-serial
  function automatic logic [15:0] crc16_ccitt_false(bytes_t data, int first, int count);
    logic [15:0] crc;
    crc = 16'hFFFF;
    for (int i = 0; i < count; i++) begin
      crc = crc ^ {data[first+i], 8'h00};
      for (int k = 0; k < 8; k++) begin
        crc = crc[15] ? ((crc << 1) ^ 16'h1021) : (crc << 1);
      end
    end
    return crc;
  endfunction

  function automatic logic [15:0] word_at(bytes_t data, int offset);
    return {data[offset], data[offset+1]};
  endfunction

  // Model of the checks, from the unit specification
  function automatic void predict(accepted_t frame);
    int               total;
    int               inner;
    bit               vlan;
    int               header;
    logic      [15:0] ether_type;
    bit               runt;
    bit               early;
    bit               oversize;
    bit               trailer_crc_bad;
    bit               trailer_version_bad;
    bit               stream_unknown;
    bit               drop;
    abt_drop_e        reason;
    int               trailer_at;
    logic      [11:0] stream;
    outcome_t         outcome;
    drop_t            drop_record;
    int               forward_len;

    total = frame.data.size();
    inner = total - int'(TrailerLen);
    if (frame.startup) begin
      drop_record = new();
      drop_record.reason = DropStartup;
      drop_record.cycle = frame.last_cycle + Latency;
      expected_drops.push_back(drop_record);
      return;
    end

    runt   = (inner < int'(MinLen));
    vlan   = (total >= 14) && (word_at(frame.data, 12) == 16'h8100);
    header = vlan ? 18 : 14;
    early  = 1'b0;
    if (!runt) begin
      ether_type = word_at(frame.data, header - 2);
      if (ether_type < 16'h0600) begin
        early = inner < header + int'(ether_type);
      end else if (ether_type == 16'h88F7) begin
        early = inner < header + int'(word_at(frame.data, header + 2));
      end
    end
    oversize = inner > int'(cfg.max_len);

    trailer_crc_bad = 1'b0;
    trailer_version_bad = 1'b0;
    stream_unknown = 1'b0;
    stream = StreamNone;
    trailer_at = inner;
    if (Radio && !runt) begin
      trailer_crc_bad = crc16_ccitt_false(frame.data, trailer_at, 14) !=
          word_at(frame.data, trailer_at + 14);
      trailer_version_bad = frame.data[trailer_at+13][3:0] != 4'd1;
      stream = 12'(word_at(frame.data, trailer_at + 12) >> 4);
      stream_unknown = !((stream == 12'hFFF) || ((stream < 256) && frame.attr.valid));
    end

    drop   = 1'b1;
    reason = DropStartup;
    if (frame.error) reason = DropMacError;
    else if (runt) reason = DropRunt;
    else if (early) reason = DropEarlyLast;
    else if (oversize) reason = DropOversize;
    else if (trailer_crc_bad) reason = DropTrailerCrc;
    else if (trailer_version_bad) reason = DropTrailerVersion;
    else if (stream_unknown) reason = DropUnknownStream;
    else drop = 1'b0;

    if (drop) begin
      drop_record = new();
      drop_record.reason = reason;
      drop_record.cycle = frame.last_cycle + Latency;
      expected_drops.push_back(drop_record);
    end

    // Radio frames without an inner byte send nothing
    if (inner <= 0) return;

    outcome = new();
    forward_len = oversize ? int'(cfg.max_len) : inner;
    for (int i = 0; i < forward_len; i++) outcome.data.push_back(frame.data[i]);
    outcome.last_keep = 8'hFF >> (7 - ((forward_len - 1) % 8));
    outcome.commit = !drop;
    outcome.cycle = frame.last_cycle + Latency;
    outcome.check_cycle = !oversize;
    outcome.desc = '0;
    if (!drop) begin
      outcome.desc.len = LenW'(inner);
      outcome.desc.flags.vlan = vlan;
      outcome.desc.flags.sync = (word_at(frame.data, header - 2) == 16'h88F7) &&
          (frame.data[header][3:0] == 4'h0);
      outcome.desc.tclass = vlan ? cfg.pcp_class[frame.data[14][7:5]] : cfg.default_class;
      if (Radio) begin
        for (int i = 0; i < 8; i++) begin
          outcome.desc.ingress.ns[63-8*i-:8] = frame.data[trailer_at+i];
        end
        outcome.desc.ingress.frac = word_at(frame.data, trailer_at + 8);
        outcome.desc.seq = word_at(frame.data, trailer_at + 10);
        outcome.desc.stream = stream;
        if (stream != 12'hFFF) begin
          outcome.desc.tclass = frame.attr.tclass;
          outcome.desc.flags.hold = frame.attr.hold;
        end
      end else begin
        outcome.desc.ingress = frame.timestamp;
        outcome.desc.stream  = frame.hit ? StreamW'(frame.hit_index) : StreamNone;
        if (frame.hit) outcome.desc.tclass = frame.attr.tclass;
      end
    end
    expected.push_back(outcome);
  endfunction

  // Lookup in the model table as it stands now
  function automatic void lookup(accepted_t frame);
    logic [47:0] da;
    bit          vlan;
    logic [11:0] vid;
    int          trailer_at;
    logic [11:0] stream;
    frame.lookup_done = 1'b1;
    if (Radio) begin
      frame.attr = '0;
      trailer_at = frame.data.size() - 16;
      if (trailer_at < 0) return;
      stream = 12'(word_at(frame.data, trailer_at + 12) >> 4);
      if (stream < 256) frame.attr = model_table[stream];
    end else begin
      if (frame.data.size() < 16) return;
      for (int i = 0; i < 6; i++) da[47-8*i-:8] = frame.data[i];
      vlan = word_at(frame.data, 12) == 16'h8100;
      vid = 12'(word_at(frame.data, 14));
      frame.hit = 1'b0;
      for (int i = 0; i < int'(Streams); i++) begin
        if (model_table[i].valid && (model_table[i].da == da) && (model_table[i].vlan == vlan) &&
            (!vlan || (model_table[i].vid == vid))) begin
          frame.hit = 1'b1;
          frame.hit_index = i;
          // Class is taken at the same time as the match
          frame.attr = model_table[i];
          break;
        end
      end
    end
  endfunction

  function automatic string desc_text(abt_desc_t desc);
    return $sformatf(
        "len %0d class %0d stream %03x seq %04x sync %0d vlan %0d hold %0d ingress %020x",
        desc.len,
        desc.tclass,
        desc.stream,
        desc.seq,
        desc.flags.sync,
        desc.flags.vlan,
        desc.flags.hold,
        desc.ingress
    );
  endfunction

  function automatic void compare_outcomes();
    outcome_t want;
    outcome_t seen;
    drop_t    want_drop;
    drop_t    seen_drop;
    int       mismatch;
    while ((expected.size() > 0) && (observed.size() > 0)) begin
      want = expected.pop_front();
      seen = observed.pop_front();
      if (want.data.size() != seen.data.size()) begin
        error("forwarded length", $sformatf("%0d", want.data.size()), $sformatf(
              "%0d", seen.data.size()));
      end else begin
        mismatch = -1;
        foreach (want.data[i]) if ((mismatch < 0) && (want.data[i] != seen.data[i])) mismatch = i;
        if (mismatch >= 0) begin
          error($sformatf("forwarded byte %0d", mismatch), $sformatf("%02x", want.data[mismatch]),
                $sformatf("%02x", seen.data[mismatch]));
        end
      end
      if (want.last_keep != seen.last_keep) begin
        error("last keep", $sformatf("%02x", want.last_keep), $sformatf("%02x", seen.last_keep));
      end
      if (want.commit != seen.commit) begin
        error("commit", $sformatf("%0d", want.commit), $sformatf("%0d", seen.commit));
      end
      if (want.commit && (want.desc != seen.desc)) begin
        error("descriptor", desc_text(want.desc), desc_text(seen.desc));
      end
      if (want.check_cycle && (want.cycle != seen.cycle)) begin
        error("last beat cycle", $sformatf("%0d", want.cycle), $sformatf("%0d", seen.cycle));
      end
    end
    while ((expected_drops.size() > 0) && (observed_drops.size() > 0)) begin
      want_drop = expected_drops.pop_front();
      seen_drop = observed_drops.pop_front();
      if (want_drop.reason != seen_drop.reason) begin
        error("drop reason", want_drop.reason.name(), seen_drop.reason.name());
      end
      if (want_drop.cycle != seen_drop.cycle) begin
        error($sformatf("drop cycle (%s)", want_drop.reason.name()), $sformatf(
              "%0d", want_drop.cycle), $sformatf("%0d", seen_drop.cycle));
      end
    end
  endfunction

  // Monitors, model and table writes, all at the falling edge where every
  // DUT output is stable
  always @(negedge clk) begin
    if (!rst_n) begin
      assembling  = null;
      out_current = null;
      lookup_pending.delete();
      lookup_due.delete();
      finalize_pending.delete();
      next_is_startup = 1'b1;
      table_write <= 1'b0;
      // Reset clears the valid bits only
      for (int i = 0; i < int'(Streams); i++) model_table[i].valid = 1'b0;
    end else begin
      // Output side
      if (parse_bufm_valid) begin
        if (out_current == null) out_current = new();
        for (int i = 0; i < 8; i++) begin
          if (parse_bufm_beat.keep[i]) out_current.data.push_back(parse_bufm_beat.data[8*i+:8]);
        end
        if (parse_bufm_commit && !parse_bufm_beat.last) error("commit on a middle beat", "0", "1");
        if (parse_bufm_beat.last) begin
          out_current.last_keep = parse_bufm_beat.keep;
          out_current.commit = parse_bufm_commit;
          out_current.desc = parse_bufm_desc;
          out_current.desc.head = '0;
          out_current.desc.tail = '0;
          out_current.cycle = cycle;
          observed.push_back(out_current);
          if (parse_bufm_commit) begin
            commits++;
            if (first_commit_cycle < 0) first_commit_cycle = cycle;
            last_commit_cycle = cycle;
          end else begin
            aborts++;
          end
          out_current = null;
        end
      end else if (parse_bufm_commit) begin
        error("commit without a beat", "0", "1");
      end
      if (parse_csr_drop_valid) begin
        drop_t record;
        record = new();
        record.reason = parse_csr_drop_reason;
        record.cycle = cycle;
        observed_drops.push_back(record);
        drop_counts[parse_csr_drop_reason]++;
      end

      // Lookups due now see every write taken up to this cycle's rising edge
      while ((lookup_due.size() > 0) && (lookup_due[0] <= cycle)) begin
        void'(lookup_due.pop_front());
        lookup(lookup_pending.pop_front());
      end
      while ((finalize_pending.size() > 0) &&
             (finalize_pending[0].last_cycle + LookupDelay <= cycle)) begin
        predict(finalize_pending.pop_front());
      end

      // Table writes, taken at the next rising edge
      if (write_queue.size() > 0) begin
        abt_stream_entry_t entry;
        int                index;
        entry = write_queue.pop_front();
        index = write_index_queue.pop_front();
        table_write <= 1'b1;
        table_index <= StreamIndexW'(index);
        table_entry <= entry;
        model_table[index]   = entry;
        model_written[index] = 1'b1;
      end else begin
        table_write <= 1'b0;
        table_index <= StreamIndexW'(read_index);
      end

      compare_outcomes();
    end
  end

  // Input monitor at the rising edge that takes the beat
  always @(posedge clk) begin
    if (rst_n && s_tvalid && s_tready) begin
      if (assembling == null) begin
        assembling = new();
        assembling.startup = next_is_startup;
        next_is_startup = 1'b0;
        assembling.timestamp = TimeW'((TimeW + 1)'(s_tuser) >> 1);
      end
      for (int i = 0; i < 8; i++) begin
        if (s_tkeep[i]) assembling.data.push_back(s_tdata[8*i+:8]);
      end
      if (s_tuser[0]) assembling.error = 1'b1;
      if (!Radio && !assembling.startup && (assembling.data.size() > 8) &&
          (assembling.data.size() <= 16)) begin
        lookup_pending.push_back(assembling);
        lookup_due.push_back(cycle + 1 + LookupDelay);
      end
      if (s_tlast) begin
        assembling.last_cycle = cycle + 1;
        if (Radio && !assembling.startup) begin
          lookup_pending.push_back(assembling);
          lookup_due.push_back(cycle + 1 + LookupDelay);
        end
        finalize_pending.push_back(assembling);
        assembling = null;
      end
    end
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WatchdogCycles) begin
      $display("ERROR: watchdog expected end before cycle %0d seen no end", WatchdogCycles);
      $finish;
    end
  end

  // Source
  task automatic idle(int cycles);
    repeat (cycles) begin
      @(negedge clk);
      s_tvalid <= 1'b0;
    end
  endtask

  task automatic send(frame_t frame);
    int beats;
    int sent;
    beats = (frame.data.size() + 7) / 8;
    idle(frame.gap);
    sent = 0;
    for (int b = 0; b < beats; b++) begin
      if ((b > 0) && (rand_range(0, 99) < frame.bubble_pct)) idle(rand_range(1, 3));
      @(negedge clk);
      s_tvalid <= 1'b1;
      s_tlast  <= (b == beats - 1);
      for (int i = 0; i < 8; i++) begin
        s_tkeep[i] <= (8 * b + i) < frame.data.size();
        s_tdata[8*i+:8] <= ((8 * b + i) < frame.data.size()) ? frame.data[8*b+i] : 8'($urandom());
      end
      // The timestamp counts only on the first beat
      s_tuser <= UserW'({
        (b == 0) ? frame.timestamp : 80'({$urandom(), $urandom(), $urandom()}),
        b == frame.error_beat
      });
      // Held until taken
      #1;
      while (!s_tready) begin
        @(negedge clk);
        #1;
      end
      sent++;
      if (sent == frame.cut_after) begin
        fork
          pulse_reset(5, 7);
        join_none
      end
    end
    frames_sent++;
  endtask

  task automatic pulse_reset(int low_cycles, int init_cycles);
    @(posedge clk);
    #100;
    rst_n = 1'b0;
    init_done = 1'b0;
    // Written in the first cycle after reset
    write_entry(60, make_entry(1, da_pool[0], 0, 12'd0, 3'd2, 1));
    repeat (low_cycles) @(posedge clk);
    #100;
    rst_n = 1'b1;
    repeat (init_cycles) @(posedge clk);
    #100;
    init_done = 1'b1;
  endtask

  // Frame builder
  typedef struct {
    int          len;          // port bytes of the inner frame
    bit          vlan_tag;
    logic [47:0] da;
    logic [11:0] vid;
    logic [2:0]  pcp;
    int          kind;         // 0 plain, 1 gPTP, 2 length field
    logic [3:0]  ptp_type;
    int          field_delta;  // implied length minus actual length
    int          error_beat;
    logic [11:0] stream;
    logic [3:0]  version;
    bit          bad_crc;
    int          truncate;     // keep only this many bytes, 0 for all
  } shape_t;

  function automatic frame_t build(shape_t shape);
    frame_t        frame;
    int            header;
    int            field;
    logic   [15:0] crc;
    logic   [79:0] ingress;
    logic   [15:0] seq;
    frame = new();
    for (int i = 0; i < shape.len; i++) frame.data.push_back(8'($urandom()));
    for (int i = 0; i < 6 && i < shape.len; i++) frame.data[i] = shape.da[47-8*i-:8];
    header = shape.vlan_tag ? 18 : 14;
    if (shape.vlan_tag && shape.len >= 16) begin
      frame.data[12] = 8'h81;
      frame.data[13] = 8'h00;
      frame.data[14] = {shape.pcp, 1'b0, shape.vid[11:8]};
      frame.data[15] = shape.vid[7:0];
    end else if (shape.len >= 14 && word_at(frame.data, 12) == 16'h8100) begin
      frame.data[12] = 8'h08;
    end
    if (shape.len >= header) begin
      case (shape.kind)
        1: begin
          frame.data[header-2] = 8'h88;
          frame.data[header-1] = 8'hF7;
          field = shape.len - header + shape.field_delta;
          if (field < 0) field = 0;
          if (shape.len > header) frame.data[header] = {4'h1, shape.ptp_type};
          if (shape.len > header + 3) begin
            frame.data[header+2] = 8'(field >> 8);
            frame.data[header+3] = 8'(field);
          end
        end
        2: begin
          field = shape.len - header + shape.field_delta;
          if (field < 0) field = 0;
          if (field > 16'h05FF) field = 16'h05FF;
          frame.data[header-2] = 8'(field >> 8);
          frame.data[header-1] = 8'(field);
        end
        default: begin
          frame.data[header-2] = 8'h08;
          frame.data[header-1] = 8'h00;
        end
      endcase
    end
    if (Radio) begin
      ingress = {$urandom(), $urandom(), $urandom()};
      seq = 16'($urandom());
      for (int i = 0; i < 8; i++) frame.data.push_back(ingress[79-8*i-:8]);
      frame.data.push_back(ingress[15:8]);
      frame.data.push_back(ingress[7:0]);
      frame.data.push_back(seq[15:8]);
      frame.data.push_back(seq[7:0]);
      frame.data.push_back(shape.stream[11:4]);
      frame.data.push_back({shape.stream[3:0], shape.version});
      crc = crc16_ccitt_false(frame.data, shape.len, 14);
      if (shape.bad_crc) crc = crc ^ (16'h1 << rand_range(0, 15));
      frame.data.push_back(crc[15:8]);
      frame.data.push_back(crc[7:0]);
    end
    if ((shape.truncate > 0) && (shape.truncate < frame.data.size())) begin
      frame.data = frame.data[0:shape.truncate-1];
    end
    frame.error_beat = shape.error_beat;
    frame.timestamp = {$urandom(), $urandom(), $urandom()};
    frame.gap = 0;
    frame.bubble_pct = 0;
    frame.cut_after = -1;
    return frame;
  endfunction

  logic [47:0] da_pool[8];

  function automatic shape_t good_shape(int len);
    shape_t shape;
    shape.len = len;
    shape.vlan_tag = 1'b0;
    shape.da = da_pool[0];
    shape.vid = 12'd5;
    shape.pcp = 3'd3;
    shape.kind = 0;
    shape.ptp_type = 4'h0;
    shape.field_delta = 0;
    shape.error_beat = -1;
    shape.stream = 12'hFFF;
    shape.version = 4'd1;
    shape.bad_crc = 1'b0;
    shape.truncate = 0;
    return shape;
  endfunction

  function automatic shape_t random_shape(int max_len);
    shape_t shape;
    int     pick;
    shape = good_shape(60);
    pick  = rand_range(0, 99);
    if (pick < 25) shape.len = 60;
    else if (pick < 35) shape.len = rand_range(1, 59);
    else if (pick < 75) shape.len = rand_range(60, (max_len < 600) ? max_len : 600);
    else if (pick < 92) shape.len = rand_range((max_len < 600) ? 60 : 600, max_len);
    else shape.len = rand_range(max_len - 8, max_len + 40);
    if (Radio && (rand_range(0, 99) < 3)) shape.len = rand_range(0, 3);
    shape.vlan_tag = rand_range(0, 1);
    shape.da = (rand_range(0, 9) < 8) ? da_pool[rand_range(0, 7)] : {$urandom(), 16'($urandom())};
    shape.vid = 12'(rand_range(1, 4));
    shape.pcp = 3'($urandom());
    shape.kind = rand_range(0, 2);
    shape.ptp_type = (rand_range(0, 1) == 0) ? 4'h0 : 4'($urandom());
    pick = rand_range(0, 99);
    shape.field_delta = (pick < 10) ? rand_range(1, 20) : ((pick < 30) ? -rand_range(1, 20) : 0);
    shape.error_beat = (rand_range(0, 99) < 5) ? rand_range(0, (shape.len + 23) / 8) : -1;
    pick = rand_range(0, 99);
    if (pick < 40) shape.stream = 12'hFFF;
    else if (pick < 90) shape.stream = 12'(rand_range(0, 15));
    else shape.stream = 12'(rand_range(0, 4095));
    shape.version = (rand_range(0, 99) < 4) ? 4'($urandom()) : 4'd1;
    shape.bad_crc = rand_range(0, 99) < 4;
    if (Radio && (rand_range(0, 99) < 3)) shape.truncate = rand_range(1, 24);
    return shape;
  endfunction

  task automatic write_entry(int index, abt_stream_entry_t entry);
    write_queue.push_back(entry);
    write_index_queue.push_back(index);
  endtask

  function automatic abt_stream_entry_t make_entry(bit valid, logic [47:0] da, bit vlan,
                                                   logic [11:0] vid, logic [2:0] tclass, bit hold);
    abt_stream_entry_t entry;
    entry.valid = valid;
    entry.hold = hold;
    entry.tclass = tclass;
    entry.vlan = vlan;
    entry.vid = vid;
    entry.da = da;
    return entry;
  endfunction

  task automatic fill_table();
    for (int i = 0; i < int'(Streams); i++) begin
      write_entry(i, make_entry(
                  rand_range(
                      0, 3
                  ) != 0,
                  da_pool[rand_range(
                      0, 7
                  )],
                  rand_range(
                      0, 1
                  ),
                  12'(rand_range(
                      1, 4
                  )),
                  3'($urandom()),
                  rand_range(
                      0, 1)
                  ));
    end
    wait (write_queue.size() == 0);
    @(negedge clk);
  endtask

  task automatic drain();
    idle(Latency + LookupDelay + 8);
    repeat (4) @(negedge clk);
    if ((expected.size() != 0) || (observed.size() != 0) || (expected_drops.size() != 0) ||
        (observed_drops.size() != 0) || (finalize_pending.size() != 0)) begin
      error("outstanding frames after drain", "0 0 0 0", $sformatf(
            "%0d %0d %0d %0d",
            expected.size(),
            observed.size(),
            expected_drops.size(),
            observed_drops.size()
            ));
      expected.delete();
      observed.delete();
      expected_drops.delete();
      observed_drops.delete();
    end
  endtask

  // Read back every entry and compare with what was written
  task automatic check_read_back();
    abt_stream_entry_t want;
    for (int i = 0; i < int'(Streams); i++) begin
      read_index = i;
      repeat (2) @(negedge clk);
      want = model_table[i];
      if (Radio) begin
        want.da   = '0;
        want.vlan = 1'b0;
        want.vid  = '0;
      end else begin
        want.hold = 1'b0;
      end
      // Only the valid bit of an entry never written is defined
      if (!model_written[i]) begin
        if (table_read_entry.valid)
          error($sformatf("valid bit of unwritten entry %0d", i), "0", "1");
      end else if (table_read_entry != want) begin
        error($sformatf("read back of entry %0d", i), $sformatf("%p", want), $sformatf(
              "%p", table_read_entry));
      end
    end
  endtask

  // Directed cases
  task automatic directed();
    shape_t shape;
    frame_t frame;

    // Entries for hits, several matching keys and a lowest-wins check
    write_entry(3, make_entry(1, da_pool[1], 0, 12'd0, 3'd6, 1));
    write_entry(7, make_entry(1, da_pool[1], 0, 12'd9, 3'd2, 0));
    write_entry(9, make_entry(1, da_pool[2], 1, 12'd5, 3'd5, 1));
    write_entry(10, make_entry(1, da_pool[2], 1, 12'd5, 3'd1, 0));
    write_entry(2, make_entry(0, da_pool[2], 1, 12'd5, 3'd7, 0));
    write_entry(40, make_entry(1, da_pool[3], 1, 12'd6, 3'd4, 0));
    write_entry(200, make_entry(1, da_pool[4], 0, 12'd0, 3'd7, 1));
    write_entry(50, make_entry(1, da_pool[5], 0, 12'd77, 3'd3, 0));
    wait (write_queue.size() == 0);
    check_read_back();

    // Start-up discard of a good frame
    send(build(good_shape(100)));
    drain();

    // Good frames, tagged and untagged, hit and miss
    send(build(good_shape(60)));
    shape = good_shape(61);
    shape.da = da_pool[1];
    send(build(shape));
    shape = good_shape(64);
    shape.da = da_pool[2];
    shape.vlan_tag = 1'b1;
    send(build(shape));
    shape.vid = 12'd6;
    send(build(shape));
    shape.da = da_pool[3];
    send(build(shape));
    shape.vlan_tag = 1'b0;
    send(build(shape));
    shape.da = da_pool[5];
    send(build(shape));
    shape.da = da_pool[4];
    shape.stream = 12'd200;
    send(build(shape));
    shape.stream = 12'd3;
    send(build(shape));
    shape.stream = 12'd9;
    send(build(shape));
    drain();

    // gPTP Sync and other messages, tagged and untagged
    for (int vlan_tag = 0; vlan_tag < 2; vlan_tag++) begin
      for (int ptp_type = 0; ptp_type < 3; ptp_type++) begin
        shape = good_shape(90);
        shape.vlan_tag = vlan_tag;
        shape.kind = 1;
        shape.ptp_type = 4'(ptp_type * 8);
        send(build(shape));
      end
    end
    drain();

    // Drop reasons one by one
    shape = good_shape(100);
    shape.error_beat = 5;
    send(build(shape));
    shape = good_shape(100);
    shape.error_beat = 12;
    send(build(shape));
    for (int len = 1; len < 60; len++) send(build(good_shape(len)));
    for (int kind = 1; kind < 3; kind++) begin
      for (int delta = -1; delta < 3; delta++) begin
        shape = good_shape(80);
        shape.kind = kind;
        shape.field_delta = delta;
        send(build(shape));
        shape.vlan_tag = 1'b1;
        send(build(shape));
      end
    end
    shape = good_shape(int'(cfg.max_len) + 1);
    send(build(shape));
    shape = good_shape(int'(cfg.max_len) + 9);
    send(build(shape));
    shape = good_shape(int'(cfg.max_len) + 1);
    shape.error_beat = (int'(cfg.max_len) + 8) / 8;
    send(build(shape));
    shape = good_shape(int'(cfg.max_len) + 3);
    shape.kind = 1;
    shape.field_delta = 1;
    send(build(shape));
    if (Radio) begin
      shape = good_shape(70);
      shape.bad_crc = 1'b1;
      send(build(shape));
      shape = good_shape(70);
      shape.version = 4'd2;
      send(build(shape));
      shape.version = 4'd0;
      send(build(shape));
      shape.bad_crc = 1'b1;
      send(build(shape));
      shape = good_shape(70);
      shape.stream = 12'd5;
      send(build(shape));
      shape.stream = 12'h103;
      send(build(shape));
      shape.stream = 12'hFFE;
      send(build(shape));
      shape.version = 4'd3;
      send(build(shape));
      shape = good_shape(70);
      shape.error_beat = 10;
      shape.bad_crc = 1'b1;
      send(build(shape));
      for (int len = 0; len < 3; len++) send(build(good_shape(len)));
      for (int bytes = 1; bytes <= 24; bytes++) begin
        shape = good_shape(60);
        shape.truncate = bytes;
        send(build(shape));
      end
    end
    drain();

    // Every last-beat lane, every length near the limit
    for (int len = 60; len < 84; len++) send(build(good_shape(len)));
    for (int len = int'(cfg.max_len) - 9; len <= int'(cfg.max_len) + 9; len++) begin
      send(build(good_shape(len)));
    end
    drain();

    // Limit off a beat boundary
    cfg.max_len = 14'd1003;
    for (int len = 995; len <= 1014; len++) send(build(good_shape(len)));
    drain();
    cfg.max_len = 14'd1000;
    for (int len = 990; len <= 1010; len++) send(build(good_shape(len)));
    drain();
    cfg.max_len = 14'(MaxLenReset);

    // Reset in mid-frame, the tail is the start-up discard
    frame = build(good_shape(300));
    frame.cut_after = 10;
    send(frame);
    frame = build(good_shape(300));
    send(frame);
    drain();
    check_read_back();

    // Bubbles inside frames
    for (int i = 0; i < 20; i++) begin
      frame = build(good_shape(rand_range(60, 200)));
      frame.bubble_pct = 40;
      send(frame);
    end
    drain();
  endtask

  // Frames longer than the 14-bit beat index, which must saturate rather
  // than wrap back to the header beats
  task automatic giant();
    shape_t shape;
    fill_table();
    send(build(good_shape(64)));

    shape = good_shape(16384 * 8);
    send(build(shape));
    send(build(good_shape(60)));

    shape = good_shape(140001);
    shape.vlan_tag = 1'b1;
    shape.kind = 1;
    send(build(shape));

    shape = good_shape(16400 * 8 + 3);
    shape.error_beat = 16399;
    send(build(shape));
    drain();

    random_traffic(300, 1'b0);
  endtask

  task automatic random_traffic(int count, bit table_race);
    frame_t frame;
    shape_t shape;
    for (int i = 0; i < count; i++) begin
      shape = random_shape(int'(cfg.max_len));
      frame = build(shape);
      frame.gap = (rand_range(0, 99) < 60) ? 0 : rand_range(1, 5);
      frame.bubble_pct = (rand_range(0, 99) < 80) ? 0 : 20;
      if (table_race) begin
        fork
          begin
            repeat (rand_range(0, 12)) @(negedge clk);
            write_entry(rand_range(0, 15), make_entry(
                        rand_range(
                            0, 3
                        ) != 0,
                        da_pool[rand_range(
                            0, 7
                        )],
                        rand_range(
                            0, 1
                        ),
                        12'(rand_range(
                            1, 4
                        )),
                        3'($urandom()),
                        rand_range(
                            0, 1)
                        ));
          end
        join_none
      end
      send(frame);
    end
    drain();
  endtask

  // Back-to-back minimum frames at full rate
  task automatic rate(int count);
    shape_t shape;
    longint start_cycle;
    int     commits_before;
    shape = good_shape(60);
    commits_before = commits;
    first_commit_cycle = -1;
    start_cycle = cycle;
    for (int i = 0; i < count; i++) begin
      shape.da = da_pool[i%8];
      shape.stream = 12'hFFF;
      send(build(shape));
    end
    drain();
    $display("rate: %0d frames of %0d bytes in %0d cycles, one commit every %0.2f cycles",
             commits - commits_before, 60 + TrailerLen, cycle - start_cycle,
             real'(last_commit_cycle - first_commit_cycle) / real'(count - 1));
    if ((commits - commits_before) != count) begin
      error("commits at full rate", $sformatf("%0d", count), $sformatf(
            "%0d", commits - commits_before));
    end
    if ((last_commit_cycle - first_commit_cycle) != longint'((count - 1) * (Radio ? 10 : 8))) begin
      error("commit spacing at full rate", $sformatf("%0d", (count - 1) * (Radio ? 10 : 8)),
            $sformatf("%0d", last_commit_cycle - first_commit_cycle));
    end
  endtask

  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "directed";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    errors = 0;
    cycle = 0;
    commits = 0;
    aborts = 0;
    frames_sent = 0;
    first_commit_cycle = -1;
    last_commit_cycle = -1;
    for (int i = 0; i < int'(DropReasons); i++) drop_counts[i] = 0;
    for (int i = 0; i < 8; i++) da_pool[i] = {$urandom(), 16'($urandom())};
    for (int i = 0; i < int'(Streams); i++) begin
      model_table[i]   = '0;
      model_written[i] = 1'b0;
    end
    next_is_startup = 1'b1;

    cfg.max_len = 14'(MaxLenReset);
    for (int i = 0; i < 8; i++) cfg.pcp_class[i] = 3'(7 - i);
    cfg.default_class = 3'd1;
    rst_n = 1'b0;
    init_done = 1'b0;
    s_tvalid = 1'b0;
    s_tlast = 1'b0;
    s_tkeep = '0;
    s_tdata = '0;
    s_tuser = '0;
    table_write = 1'b0;
    table_index = '0;
    table_entry = '0;
    begin
      bytes_t check;
      check = {"1", "2", "3", "4", "5", "6", "7", "8", "9"};
      if (crc16_ccitt_false(check, 0, 9) != 16'h29B1) begin
        error("reference CRC of 123456789", "29b1", $sformatf("%04x", crc16_ccitt_false(check, 0, 9)
              ));
      end
    end
    repeat (4) @(posedge clk);
    #100;
    rst_n = 1'b1;
    repeat (6) @(posedge clk);
    if (s_tready) error("tready before init_done", "0", "1");
    #100;
    init_done = 1'b1;
    repeat (3) @(posedge clk);

    case (test_name)
      "directed": directed();
      "random": begin
        fill_table();
        send(build(good_shape(64)));
        cfg.max_len = 14'd2000;
        random_traffic(3000, 1'b0);
      end
      "table": begin
        fill_table();
        check_read_back();
        send(build(good_shape(64)));
        cfg.max_len = 14'd300;
        random_traffic(3000, 1'b1);
        check_read_back();
      end
      "jumbo": begin
        fill_table();
        send(build(good_shape(64)));
        random_traffic(300, 1'b0);
      end
      "rate": begin
        fill_table();
        send(build(good_shape(64)));
        drain();
        rate(2000);
      end
      "giant": giant();
      default: error("test name", "directed, random, table, jumbo, rate or giant", test_name);
    endcase
    drain();

    $display("frames sent %0d, commits %0d, aborts %0d", frames_sent, commits, aborts);
    for (int i = 0; i < int'(DropReasons); i++) begin
      abt_drop_e reason;
      reason = abt_drop_e'(i);
      if (drop_counts[i] != 0) $display("drops %s: %0d", reason.name(), drop_counts[i]);
    end
    if (errors == 0) $display("TEST PASSED %s", test_name);
    else $display("FAIL %s with %0d errors", test_name, errors);
    $finish;
  end

endmodule
