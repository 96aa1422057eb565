// Loopback testbench of abt_top: m_radio returns to s_radio through a link model

module integ_tb;
  import abt_pkg::*;
  import integ_regs_pkg::*;

  localparam int ClockPs = 2778;
  localparam int MaxErrors = 20;
  // One cycle of the reset increment, 0x2_C71C_71C7 in units of 2^-32 ns, in 2^-16 ns
  localparam longint CycleUnits = 64'h2_C71C;
  localparam logic [47:0] BestEffortDa = 48'h02_00_00_00_00_01;
  localparam logic [47:0] ScheduledDa = 48'h01_1B_19_00_00_05;
  localparam logic [47:0] PtpDa = 48'h01_80_C2_00_00_0E;
  localparam logic [11:0] ScheduledVid = 12'd100;
  localparam int ScheduledIndex = 5;
  localparam int UnknownIndex = 9;
  localparam logic [47:0] UnknownDa = 48'h02_00_00_00_00_09;

  class frame_c;
    byte unsigned data[$];
    abt_time_t ingress;
    int epoch;
    int tclass;
    logic held;
  endclass

  class link_beat_c;
    abt_beat_t beat;
    logic error;
    longint due;
  endclass

  typedef struct {
    logic [47:0] da;
    logic vlan;
    logic [11:0] vid;
    int tclass;
  } cam_entry_t;

  logic clk = 1'b0;
  logic rst_n = 1'b1;
  always #(ClockPs / 2) clk = ~clk;

  logic [DataW-1:0] s_eth_tdata = '0;
  logic [KeepW-1:0] s_eth_tkeep = '0;
  logic s_eth_tlast = 1'b0;
  logic s_eth_tvalid = 1'b0;
  logic [TimeW:0] s_eth_tuser = '0;
  logic s_eth_tready;
  logic [DataW-1:0] m_radio_tdata;
  logic [KeepW-1:0] m_radio_tkeep;
  logic m_radio_tlast;
  logic m_radio_tvalid;
  logic m_radio_tready = 1'b0;
  logic [DataW-1:0] s_radio_tdata = '0;
  logic [KeepW-1:0] s_radio_tkeep = '0;
  logic s_radio_tlast = 1'b0;
  logic s_radio_tvalid = 1'b0;
  logic [0:0] s_radio_tuser = '0;
  logic s_radio_tready;
  logic [DataW-1:0] m_eth_tdata;
  logic [KeepW-1:0] m_eth_tkeep;
  logic m_eth_tlast;
  logic m_eth_tvalid;
  logic [0:0] m_eth_tuser;
  logic m_eth_tready = 1'b0;
  logic psel = 1'b0;
  logic penable = 1'b0;
  logic pwrite = 1'b0;
  logic [11:0] paddr = '0;
  logic [31:0] pwdata = '0;
  logic [31:0] prdata;
  logic pready;
  logic pslverr;
  logic irq;
  abt_time_t time_o;

  abt_top u_dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .s_eth_tdata   (s_eth_tdata),
      .s_eth_tkeep   (s_eth_tkeep),
      .s_eth_tlast   (s_eth_tlast),
      .s_eth_tvalid  (s_eth_tvalid),
      .s_eth_tuser   (s_eth_tuser),
      .s_eth_tready  (s_eth_tready),
      .m_radio_tdata (m_radio_tdata),
      .m_radio_tkeep (m_radio_tkeep),
      .m_radio_tlast (m_radio_tlast),
      .m_radio_tvalid(m_radio_tvalid),
      .m_radio_tready(m_radio_tready),
      .s_radio_tdata (s_radio_tdata),
      .s_radio_tkeep (s_radio_tkeep),
      .s_radio_tlast (s_radio_tlast),
      .s_radio_tvalid(s_radio_tvalid),
      .s_radio_tuser (s_radio_tuser),
      .s_radio_tready(s_radio_tready),
      .m_eth_tdata   (m_eth_tdata),
      .m_eth_tkeep   (m_eth_tkeep),
      .m_eth_tlast   (m_eth_tlast),
      .m_eth_tvalid  (m_eth_tvalid),
      .m_eth_tuser   (m_eth_tuser),
      .m_eth_tready  (m_eth_tready),
      .psel          (psel),
      .penable       (penable),
      .pwrite        (pwrite),
      .paddr         (paddr),
      .pwdata        (pwdata),
      .prdata        (prdata),
      .pready        (pready),
      .pslverr       (pslverr),
      .irq           (irq),
      .time_o        (time_o)
  );

  // Options
  string test_name = "best_effort";
  int frames = 20;
  int seed = 1;
  int link_delay = 40;
  int link_duty = 70;
  int link_gap = 10;
  int eth_duty = 60;
  int max_in_flight = 2;
  int cell_budget = 300;
  int min_len = 60;
  int max_len = 9212;
  longint max_cycles = 2_000_000;
  int spacing = 0;
  logic mac_pace = 1'b0;
  logic verbose = 1'b0;
  logic [63:0] time_load = '0;
  int time_load_epoch = -1;
  int load_wait = 20;
  int gate_cycle_ns = 0;
  int gate_open_ns = 0;
  logic gate_switched = 1'b0;
  int gated_frames = 0;

  // Configuration seen by the models
  int bridge_delay_ns = 300_000;
  logic [31:0] egress_latency = '0;
  cam_entry_t cam[int];
  int attr_class[int];
  logic attr_hold[int];
  int e2r_max_len = MaxLenReset;
  int r2e_max_len = MaxLenReset;
  int link_error = 0;
  int link_corrupt = 0;

  // State of the models
  longint cycle = 0;
  int errors = 0;
  int epoch = 0;
  logic eth_startup_pending = 1'b1;
  logic radio_startup_pending = 1'b1;
  logic m_radio_closing_pending = 1'b1;
  logic m_eth_closing_pending = 1'b1;
  frame_c e2r_expected[$];
  frame_c r2e_expected[$];
  frame_c end_to_end[$];
  link_beat_c link[$];
  int link_frames = 0;
  int link_depth;
  logic [15:0] seq_next[Streams];
  int e2r_drops[DropCodes];
  int r2e_drops[DropCodes];
  int e2r_sent = 0;
  int r2e_sent = 0;
  int scheduled_seen = 0;
  longint scheduled_worst = 0;
  int sync_seen = 0;
  int eth_accepted = 0;

  // Error reporting
  function automatic void fail(input string message);
    errors++;
    $display("ERROR [%0d] %s", cycle, message);
    if (errors >= MaxErrors) begin
      $fatal(1, "too many errors");
    end
  endfunction

  // CRC-16/CCITT-FALSE, bit by bit
  function automatic logic [15:0] crc16(input byte unsigned message[$]);
    logic [15:0] crc;
    crc = 16'hFFFF;
    foreach (message[i]) begin
      crc = crc ^ {message[i], 8'h00};
      for (int bit_index = 0; bit_index < 8; bit_index++) begin
        crc = crc[15] ? {crc[14:0], 1'b0} ^ 16'h1021 : {crc[14:0], 1'b0};
      end
    end
    return crc;
  endfunction

  function automatic logic [15:0] get16(input byte unsigned data[$], input int offset);
    return {data[offset], data[offset+1]};
  endfunction

  function automatic logic [63:0] get64(input byte unsigned data[$], input int offset);
    logic [63:0] value;
    value = '0;
    for (int i = 0; i < 8; i++) begin
      value = {value[55:0], data[offset+i]};
    end
    return value;
  endfunction

  // Header rules of the parse section
  function automatic int header_bytes(input byte unsigned data[$]);
    return (get16(data, 12) == 16'h8100) ? 18 : 14;
  endfunction

  function automatic logic is_sync(input byte unsigned data[$]);
    int h;
    h = header_bytes(data);
    return get16(data, h - 2) == 16'h88F7 && data[h][3:0] == 4'h0;
  endfunction

  function automatic logic early_last(input byte unsigned data[$]);
    int h;
    logic [15:0] ether_type;
    h = header_bytes(data);
    ether_type = get16(data, h - 2);
    if (ether_type < 16'h0600) begin
      return data.size() < h + int'(ether_type);
    end
    if (ether_type == 16'h88F7) begin
      return data.size() < h + int'(get16(data, h + 2));
    end
    return 1'b0;
  endfunction

  // Stream of an Ethernet frame, lowest matching entry first
  function automatic logic [11:0] e2r_stream(input byte unsigned data[$]);
    logic [47:0] da;
    logic tagged_frame;
    for (int i = 0; i < 6; i++) begin
      da = {da[39:0], data[i]};
    end
    tagged_frame = get16(data, 12) == 16'h8100;
    foreach (cam[index]) begin
      if (cam[index].da == da && cam[index].vlan == tagged_frame &&
          (!tagged_frame || cam[index].vid == (get16(
              data, 14
          ) & 16'h0FFF))) begin
        return 12'(index);
      end
    end
    return StreamNone;
  endfunction

  // Class by the parse rules, with the reset PCP maps and default class 0
  function automatic int pcp_class(input byte unsigned data[$]);
    if (get16(data, 12) == 16'h8100) begin
      return int'(data[14][7:5]);
    end
    return 0;
  endfunction

  // Frames of one class leave in order, classes may pass one another
  function automatic int oldest_of_class(ref frame_c queue[$], input int tclass);
    foreach (queue[i]) begin
      if (queue[i].tclass == tclass) return i;
    end
    return -1;
  endfunction

  function automatic logic same_frame(input byte unsigned seen[$], input byte unsigned data[$]);
    int field;
    if (seen.size() < data.size()) return 1'b0;
    field = is_sync(data) ? header_bytes(data) + 8 : data.size();
    foreach (data[i]) begin
      if ((i < field || i >= field + 8) && seen[i] != data[i]) return 1'b0;
    end
    return 1'b1;
  endfunction

  function automatic int find_frame(ref frame_c queue[$], input byte unsigned seen[$],
                                    input int extra);
    int index;
    for (int tclass = 0; tclass < Classes; tclass++) begin
      index = oldest_of_class(queue, tclass);
      if (index >= 0 && seen.size() == queue[index].data.size() + extra && same_frame(
              seen, queue[index].data
          )) begin
        return index;
      end
    end
    return -1;
  endfunction

  // A later pending frame that matches means the ones of its class before it were lost
  function automatic int find_later(ref frame_c queue[$], input byte unsigned seen[$],
                                    input int extra, input string port);
    foreach (queue[index]) begin
      if (seen.size() == queue[index].data.size() + extra && same_frame(
              seen, queue[index].data
          )) begin
        for (int lost = index - 1; lost >= 0; lost--) begin
          if (queue[lost].tclass == queue[index].tclass) begin
            fail($sformatf(
                 "%s: frame of %0d bytes (class %0d) is missing",
                 port,
                 queue[lost].data.size(),
                 queue[lost].tclass
                 ));
            queue.delete(lost);
            index--;
          end
        end
        return index;
      end
    end
    return -1;
  endfunction

  function automatic string dump_diff(input byte unsigned seen[$], input byte unsigned expected[$]);
    int first;
    first = -1;
    for (int i = 0; i < seen.size() && i < expected.size(); i++) begin
      if (seen[i] != expected[i]) begin
        first = i;
        break;
      end
    end
    return $sformatf(
        "length %0d (expected %0d), first difference at byte %0d",
        seen.size(),
        expected.size(),
        first
    );
  endfunction

  // Reset of the models at the reset edge
  always @(negedge rst_n) begin
    epoch++;
    eth_startup_pending = 1'b1;
    radio_startup_pending = 1'b1;
    m_radio_closing_pending = 1'b1;
    m_eth_closing_pending = 1'b1;
    e2r_expected.delete();
    r2e_expected.delete();
    foreach (seq_next[i]) seq_next[i] = '0;
    foreach (e2r_drops[i]) e2r_drops[i] = 0;
    foreach (r2e_drops[i]) r2e_drops[i] = 0;
    e2r_sent = 0;
    r2e_sent = 0;
    cam.delete();
    attr_class.delete();
    attr_hold.delete();
    e2r_max_len = MaxLenReset;
    r2e_max_len = MaxLenReset;
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > max_cycles) begin
      $fatal(1, "watchdog: %0d cycles, pending e2r %0d, link %0d beats, r2e %0d", cycle,
             e2r_expected.size(), link.size(), r2e_expected.size());
    end
  end

  // Ethernet ingress monitor
  byte unsigned eth_in_bytes[$];
  abt_time_t eth_in_stamp;

  logic eth_in_error = 1'b0;

  always @(posedge clk) begin
    frame_c frame;
    logic [11:0] stream;
    if (!rst_n) begin
      eth_in_bytes.delete();
      eth_in_error = 1'b0;
    end else if (s_eth_tvalid && s_eth_tready) begin
      if (eth_in_bytes.size() == 0) begin
        eth_in_stamp = s_eth_tuser[TimeW:1];
      end
      eth_in_error |= s_eth_tuser[0];
      for (int lane = 0; lane < KeepW; lane++) begin
        if (s_eth_tkeep[lane]) begin
          eth_in_bytes.push_back(s_eth_tdata[8*lane+:8]);
        end
      end
      if (s_eth_tlast) begin
        if (verbose) $display("[%0d] s_eth frame of %0d bytes", cycle, eth_in_bytes.size());
        if (eth_startup_pending) begin
          eth_startup_pending = 1'b0;
          e2r_drops[DropCodeStartup]++;
        end else if (eth_in_error) begin
          e2r_drops[DropCodeMacError]++;
        end else if (eth_in_bytes.size() < 60) begin
          e2r_drops[DropCodeRunt]++;
        end else if (early_last(eth_in_bytes)) begin
          e2r_drops[DropCodeEarlyLast]++;
        end else if (eth_in_bytes.size() > e2r_max_len) begin
          e2r_drops[DropCodeOversize]++;
        end else begin
          frame = new();
          frame.data = eth_in_bytes;
          frame.ingress = eth_in_stamp;
          frame.epoch = epoch;
          stream = e2r_stream(frame.data);
          frame.tclass = stream == StreamNone ? pcp_class(frame.data) : cam[int'(stream)].tclass;
          e2r_expected.push_back(frame);
          end_to_end.push_back(frame);
          eth_accepted++;
        end
        eth_in_bytes.delete();
        eth_in_error = 1'b0;
      end
    end
  end

  // Radio egress monitor: the frame followed by its trailer
  byte unsigned radio_out_bytes[$];
  int radio_out_beats = 0;
  logic radio_out_open = 1'b0;

  task automatic check_radio_frame(input byte unsigned seen[$], input int beats);
    frame_c frame;
    byte unsigned expected[$];
    byte unsigned message[$];
    logic [15:0] crc;
    logic [11:0] stream;
    logic [15:0] seq;
    int index;
    if (m_radio_closing_pending) begin
      m_radio_closing_pending = 1'b0;
      if (beats != 2 || seen.size() != 16 || seen.sum() with (int'(item)) != 0) begin
        fail($sformatf(
             "m_radio: closing frame expected, got %0d beats of %0d bytes", beats, seen.size()));
      end
      return;
    end
    if (e2r_expected.size() == 0) begin
      fail($sformatf("m_radio: unexpected frame of %0d bytes", seen.size()));
      return;
    end
    index = find_frame(e2r_expected, seen, 16);
    if (index < 0) index = find_later(e2r_expected, seen, 16, "m_radio");
    if (index < 0) begin
      fail($sformatf(
           "m_radio: frame of %0d bytes matches no pending frame at the head of its class",
           seen.size()
           ));
      index = 0;
    end
    frame = e2r_expected[index];
    e2r_expected.delete(index);
    stream = e2r_stream(frame.data);
    seq = '0;
    if (stream != StreamNone) begin
      seq = seq_next[stream];
      seq_next[stream]++;
    end
    for (int i = 0; i < 8; i++) message.push_back(frame.ingress.ns[8*(7-i)+:8]);
    message.push_back(frame.ingress.frac[15:8]);
    message.push_back(frame.ingress.frac[7:0]);
    message.push_back(seq[15:8]);
    message.push_back(seq[7:0]);
    message.push_back(stream[11:4]);
    message.push_back({stream[3:0], 4'd1});
    crc = crc16(message);
    expected = frame.data;
    foreach (message[i]) expected.push_back(message[i]);
    expected.push_back(crc[15:8]);
    expected.push_back(crc[7:0]);
    if (seen != expected) begin
      fail($sformatf(
           "m_radio: frame differs from s_eth frame and trailer, %s", dump_diff(seen, expected)));
    end
    if (beats != (frame.data.size() + 7) / 8 + 2) begin
      fail($sformatf("m_radio: %0d-byte frame took %0d beats", frame.data.size(), beats));
    end
    e2r_sent++;
  endtask

  always @(posedge clk) begin
    if (!rst_n) begin
      radio_out_bytes.delete();
      radio_out_beats = 0;
      radio_out_open  = 1'b0;
    end else begin
      if (radio_out_open && !m_radio_tvalid) begin
        fail("m_radio: tvalid fell inside a frame");
      end
      if (m_radio_tvalid && m_radio_tready) begin
        radio_out_open = !m_radio_tlast;
        radio_out_beats++;
        for (int lane = 0; lane < KeepW; lane++) begin
          if (m_radio_tkeep[lane]) begin
            radio_out_bytes.push_back(m_radio_tdata[8*lane+:8]);
          end
        end
        if (m_radio_tlast) begin
          if (verbose) $display("[%0d] m_radio frame of %0d bytes", cycle, radio_out_bytes.size());
          check_radio_frame(radio_out_bytes, radio_out_beats);
          radio_out_bytes.delete();
          radio_out_beats = 0;
        end
      end
    end
  end

  // Link model: a FIFO with a fixed delay, random backpressure and random gaps.
  // It keeps its contents through a reset of the block, like the modem pair.
  logic link_open = 1'b0;
  int   link_error_beat = -1;
  logic link_corrupt_frame = 1'b0;
  int   link_beat_index = 0;

  always @(posedge clk) begin
    link_beat_c entry;
    logic present;
    if (m_radio_tvalid && m_radio_tready && rst_n) begin
      entry = new();
      entry.beat = '{data: m_radio_tdata, keep: m_radio_tkeep, last: m_radio_tlast};
      // The last beat holds trailer bytes only, so a flip in lane 0 breaks the CRC
      if (!link_open) begin
        link_error_beat = $urandom_range(99) < link_error ? $urandom_range(3) : -1;
        link_corrupt_frame = $urandom_range(99) < link_corrupt;
        link_beat_index = 0;
      end
      entry.error = link_beat_index == link_error_beat ||
          (m_radio_tlast && link_error_beat > link_beat_index);
      if (m_radio_tlast && link_corrupt_frame) entry.beat.data[0] = ~entry.beat.data[0];
      link_beat_index++;
      link_open = !m_radio_tlast;
      entry.due = cycle + link_delay;
      link.push_back(entry);
      if (m_radio_tlast) link_frames++;
    end
    present = s_radio_tvalid && !s_radio_tready;
    if (s_radio_tvalid && s_radio_tready) begin
      if (link[0].beat.last) link_frames--;
      void'(link.pop_front());
    end
    if (!present) begin
      present = link.size() > 0 && link[0].due <= cycle && $urandom_range(99) >= link_gap;
    end
    s_radio_tvalid <= present;
    if (present) begin
      s_radio_tdata <= link[0].beat.data;
      s_radio_tkeep <= link[0].beat.keep;
      s_radio_tlast <= link[0].beat.last;
      s_radio_tuser <= link[0].error;
    end
    m_radio_tready <= link.size() < link_depth && $urandom_range(99) < link_duty;
  end

  // Radio ingress model: decides the fate of every frame that enters s_radio
  byte unsigned radio_in_bytes[$];

  // A frame dropped at radio ingress is not expected on m_eth
  function automatic void forget(input byte unsigned inner[$]);
    foreach (end_to_end[i]) begin
      if (end_to_end[i].data == inner) begin
        end_to_end.delete(i);
        return;
      end
    end
  endfunction

  task automatic radio_frame_in(input byte unsigned seen[$], input logic error);
    frame_c frame;
    byte unsigned message[$];
    byte unsigned inner[$];
    int length;
    int trailer;
    logic [11:0] stream;
    if (radio_startup_pending) begin
      radio_startup_pending = 1'b0;
      r2e_drops[DropCodeStartup]++;
      return;
    end
    length = seen.size() - 16;
    if (length < 60) begin
      r2e_drops[error?DropCodeMacError : DropCodeRunt]++;
      return;
    end
    inner = seen[0:length-1];
    if (error) begin
      r2e_drops[DropCodeMacError]++;
      forget(inner);
      return;
    end
    if (early_last(inner)) begin
      r2e_drops[DropCodeEarlyLast]++;
      forget(inner);
      return;
    end
    if (length > r2e_max_len) begin
      r2e_drops[DropCodeOversize]++;
      forget(inner);
      return;
    end
    trailer = length;
    message = seen[trailer:trailer+13];
    if (crc16(message) != get16(seen, trailer + 14)) begin
      r2e_drops[DropCodeTrailerCrc]++;
      forget(inner);
      return;
    end
    if (seen[trailer+13][3:0] != 4'd1) begin
      r2e_drops[DropCodeTrailerVersion]++;
      forget(inner);
      return;
    end
    stream = get16(seen, trailer + 12) >> 4;
    if (stream != StreamNone && !attr_class.exists(int'(stream))) begin
      r2e_drops[DropCodeUnknownStream]++;
      forget(inner);
      return;
    end
    frame = new();
    frame.data = inner;
    frame.ingress = {get64(seen, trailer), get16(seen, trailer + 8)};
    frame.held = stream != StreamNone && attr_hold[int'(stream)];
    frame.tclass = stream == StreamNone ? pcp_class(inner) : attr_class[int'(stream)];
    r2e_expected.push_back(frame);
  endtask

  logic radio_in_error = 1'b0;

  always @(posedge clk) begin
    if (!rst_n) begin
      radio_in_bytes.delete();
      radio_in_error = 1'b0;
    end else if (s_radio_tvalid && s_radio_tready) begin
      radio_in_error |= s_radio_tuser[0];
      for (int lane = 0; lane < KeepW; lane++) begin
        if (s_radio_tkeep[lane]) begin
          radio_in_bytes.push_back(s_radio_tdata[8*lane+:8]);
        end
      end
      if (s_radio_tlast) begin
        if (verbose) $display("[%0d] s_radio frame of %0d bytes", cycle, radio_in_bytes.size());
        radio_frame_in(radio_in_bytes, radio_in_error);
        radio_in_bytes.delete();
        radio_in_error = 1'b0;
      end
    end
  end

  // Ethernet egress monitor
  byte unsigned eth_out_bytes[$];
  logic eth_out_open = 1'b0;
  logic eth_out_abort = 1'b0;
  abt_time_t eth_out_start;
  abt_time_t eth_out_end;

  task automatic check_eth_frame(input byte unsigned seen[$], input logic abort,
                                 input int keep_last);
    frame_c frame;
    byte unsigned expected[$];
    logic [63:0] correction;
    logic [63:0] egress;
    abt_time_t release_time;
    longint lateness;
    int field;
    int index;
    if (m_eth_closing_pending) begin
      m_eth_closing_pending = 1'b0;
      if (!abort || seen.size() != 1 || keep_last != 1) begin
        fail($sformatf(
             "m_eth: closing abort beat expected, got %0d bytes, abort %0b", seen.size(), abort));
      end
      return;
    end
    if (abort) begin
      fail("m_eth: frame aborted");
      return;
    end
    if (r2e_expected.size() == 0) begin
      fail($sformatf("m_eth: unexpected frame of %0d bytes", seen.size()));
      return;
    end
    index = find_frame(r2e_expected, seen, 0);
    if (index < 0) index = find_later(r2e_expected, seen, 0, "m_eth");
    if (index < 0) begin
      fail(
          $sformatf(
          "m_eth: frame of %0d bytes matches no pending frame at the head of its class", seen.size()
          ));
      index = 0;
    end
    frame = r2e_expected[index];
    r2e_expected.delete(index);
    expected = frame.data;
    if (is_sync(expected)) begin
      field = header_bytes(expected) + 8;
      egress = {eth_out_start.ns[47:0], eth_out_start.frac} + 64'(egress_latency);
      correction = get64(expected, field) + egress - {frame.ingress.ns[47:0], frame.ingress.frac};
      for (int i = 0; i < 8; i++) expected[field+i] = correction[8*(7-i)+:8];
      sync_seen++;
    end
    if (seen != expected) begin
      fail($sformatf("m_eth: frame differs from its radio frame, %s", dump_diff(seen, expected)));
    end
    // With a gate list, class 0 is open from each cycle start for gate_open_ns
    if (gate_cycle_ns != 0) begin
      longint unsigned phase;
      longint unsigned done;
      phase = eth_out_start.ns % 64'(gate_cycle_ns);
      done  = phase + (eth_out_end.ns - eth_out_start.ns);
      gated_frames++;
      if (phase >= 64'(gate_open_ns) || done > 64'(gate_open_ns)) begin
        fail($sformatf(
             "m_eth: frame on the wire from %0d to %0d ns of the gate cycle, open until %0d",
             phase,
             done,
             gate_open_ns
             ));
      end
    end
    if (frame.held) begin
      release_time = frame.ingress + {64'(bridge_delay_ns), 16'h0};
      lateness = longint'({eth_out_start.ns[47:0], eth_out_start.frac} -
                          {release_time.ns[47:0], release_time.frac});
      scheduled_seen++;
      if (lateness > scheduled_worst || -lateness > scheduled_worst) begin
        scheduled_worst = lateness < 0 ? -lateness : lateness;
      end
      if (lateness > 2 * CycleUnits || lateness < -2 * CycleUnits) begin
        fail($sformatf(
             "m_eth: held frame started %0d/65536 ns from ingress + BRIDGE_DELAY", lateness));
      end
    end
    // Across a reset, frames that were inside the block may be missing
    index = 0;
    while (index < end_to_end.size()) begin
      if (end_to_end[index].tclass != frame.tclass) begin
        index++;
      end else if (end_to_end[index].data.size() == seen.size() && same_frame(
              seen, end_to_end[index].data
          )) begin
        break;
      end else if (end_to_end[index].epoch < epoch) begin
        end_to_end.delete(index);
      end else begin
        fail($sformatf(
             "m_eth: s_eth frame of %0d bytes (class %0d) skipped, %s",
             end_to_end[index].data.size(),
             frame.tclass,
             dump_diff(
                 seen, end_to_end[index].data
             )
             ));
        end_to_end.delete(index);
      end
    end
    if (index < end_to_end.size()) begin
      end_to_end.delete(index);
    end else begin
      fail("m_eth: frame that never entered s_eth");
    end
    r2e_sent++;
  endtask

  always @(posedge clk) begin
    if (!rst_n) begin
      eth_out_bytes.delete();
      eth_out_open  = 1'b0;
      eth_out_abort = 1'b0;
    end else begin
      if (eth_out_open && !m_eth_tvalid) begin
        fail("m_eth: tvalid fell inside a frame");
      end
      if (m_eth_tvalid && m_eth_tready) begin
        if (!eth_out_open) begin
          eth_out_start = time_o;
        end
        eth_out_open = !m_eth_tlast;
        eth_out_abort |= m_eth_tuser[0];
        for (int lane = 0; lane < KeepW; lane++) begin
          if (m_eth_tkeep[lane]) begin
            eth_out_bytes.push_back(m_eth_tdata[8*lane+:8]);
          end
        end
        if (m_eth_tlast) begin
          eth_out_end = time_o;
          if (verbose)
            $display(
                "[%0d] m_eth frame of %0d bytes, abort %0b",
                cycle,
                eth_out_bytes.size(),
                eth_out_abort
            );
          check_eth_frame(eth_out_bytes, eth_out_abort, $countones(m_eth_tkeep));
          eth_out_bytes.delete();
          eth_out_abort = 1'b0;
        end
      end
    end
    m_eth_tready <= $urandom_range(99) < eth_duty;
  end

  // APB master, driven between clock edges
  task automatic apb_access(input logic write, input logic [11:0] address, input logic [31:0] wdata,
                            output logic [31:0] rdata, output logic error);
    @(negedge clk);
    psel = 1'b1;
    penable = 1'b0;
    pwrite = write;
    paddr = address;
    pwdata = wdata;
    @(negedge clk);
    penable = 1'b1;
    while (!pready) @(negedge clk);
    rdata = prdata;
    error = pslverr;
    @(negedge clk);
    psel = 1'b0;
    penable = 1'b0;
  endtask

  task automatic apb_write(input logic [11:0] address, input logic [31:0] wdata);
    logic [31:0] rdata;
    logic error;
    apb_access(1'b1, address, wdata, rdata, error);
    if (error) fail($sformatf("APB write of 0x%08h to 0x%03h refused", wdata, address));
  endtask

  task automatic apb_read(input logic [11:0] address, output logic [31:0] rdata);
    logic error;
    apb_access(1'b0, address, '0, rdata, error);
    if (error) fail($sformatf("APB read of 0x%03h refused", address));
  endtask

  task automatic wait_init();
    logic [31:0] value;
    apb_read(RegStatus, value);
    if (!value[0]) fail("STATUS.INIT_DONE low after an access completed");
    apb_read(RegId, value);
    if (value != IdValue) fail($sformatf("ID reads 0x%08h", value));
  endtask

  task automatic table_write(input logic [11:0] base, input int index, input logic [47:0] da,
                             input logic [31:0] attr);
    logic [31:0] value;
    apb_write(base + TableDaLo, da[31:0]);
    apb_write(base + TableDaHi, 32'(da[47:32]));
    apb_write(base + TableAttr, attr);
    apb_write(base + TableCtrl, TableCtrlWrite | 32'(index));
    if (base == RegE2rTable) begin
      apb_read(base + TableReadDaLo, value);
      if (value != da[31:0]) begin
        fail($sformatf("Ethernet table entry %0d reads DA 0x%08h", index, value));
      end
      cam.delete(index);
      if (attr & TableAttrValid) begin
        cam[index] = '{
            da: da,
            vlan: (attr & TableAttrVlan) != 0,
            vid: attr[11:0],
            tclass: int'(attr[18:16])
        };
      end
    end else begin
      attr_class.delete(index);
      attr_hold.delete(index);
      if (attr & TableAttrValid) begin
        attr_class[index] = int'(attr[18:16]);
        attr_hold[index]  = (attr & TableAttrHold) != 0;
      end
    end
  endtask

  // Ethernet source, driven between clock edges
  task automatic send_frame(input byte unsigned data[$], input int gap,
                            input logic mac_error = 1'b0);
    int beats;
    int error_beat;
    beats = (data.size() + 7) / 8;
    error_beat = mac_error ? $urandom_range(beats - 1) : -1;
    for (int beat = 0; beat < beats; beat++) begin
      logic [DataW-1:0] tdata;
      logic [KeepW-1:0] tkeep;
      tdata = '0;
      tkeep = '0;
      for (int lane = 0; lane < KeepW; lane++) begin
        if (8 * beat + lane < data.size()) begin
          tdata[8*lane+:8] = data[8*beat+lane];
          tkeep[lane] = 1'b1;
        end
      end
      @(negedge clk);
      s_eth_tvalid = 1'b1;
      s_eth_tdata  = tdata;
      s_eth_tkeep  = tkeep;
      s_eth_tlast  = beat == beats - 1;
      if (beat == 0) s_eth_tuser[TimeW:1] = time_o;
      s_eth_tuser[0] = beat == error_beat;
      while (!s_eth_tready) @(negedge clk);
    end
    @(negedge clk);
    s_eth_tvalid = 1'b0;
    repeat (gap) @(negedge clk);
    // A 10 Gb/s MAC takes 0.288 clocks a byte, preamble and gap included
    if (mac_pace) begin
      repeat (((data.size() + 20) * 288 + 999) / 1000 - beats - 1 - gap) @(negedge clk);
    end
  endtask

  function automatic int in_flight();
    return e2r_expected.size() + link_frames + r2e_expected.size();
  endfunction

  // Cells held anywhere in the loop, in 64-byte cells
  function automatic int in_flight_cells();
    int cells;
    cells = (link.size() + 7) / 8 + (radio_in_bytes.size() + 63) / 64;
    foreach (e2r_expected[i]) cells += (e2r_expected[i].data.size() + 63) / 64;
    foreach (r2e_expected[i]) cells += (r2e_expected[i].data.size() + 63) / 64;
    return cells;
  endfunction

  // Keep the loop inside the shared pool of class 0, so no quota drop is due
  task automatic wait_room();
    while (in_flight() >= max_in_flight || in_flight_cells() + (max_len + 63) / 64 > cell_budget) begin
      @(posedge clk);
    end
  endtask

  function automatic void put_header(ref byte unsigned data[$], input logic [47:0] da,
                                     input logic tagged_frame, input logic [2:0] pcp,
                                     input logic [11:0] vid, input logic [15:0] ether_type);
    for (int i = 0; i < 6; i++) data[i] = da[8*(5-i)+:8];
    for (int i = 6; i < 12; i++) data[i] = (i == 6) ? 8'h02 : 8'(i);
    if (tagged_frame) begin
      data[12] = 8'h81;
      data[13] = 8'h00;
      data[14] = {pcp, 1'b0, vid[11:8]};
      data[15] = vid[7:0];
      data[16] = ether_type[15:8];
      data[17] = ether_type[7:0];
    end else begin
      data[12] = ether_type[15:8];
      data[13] = ether_type[7:0];
    end
  endfunction

  function automatic void best_effort_frame(ref byte unsigned data[$], input int length);
    data.delete();
    for (int i = 0; i < length; i++) data.push_back(8'($urandom));
    put_header(data, BestEffortDa, 1'b0, 3'd0, 12'd0, 16'h88B5);
  endfunction

  function automatic void scheduled_frame(ref byte unsigned data[$], input int length);
    data.delete();
    for (int i = 0; i < length; i++) data.push_back(8'($urandom));
    put_header(data, ScheduledDa, 1'b1, 3'd7, ScheduledVid, 16'h88B5);
  endfunction

  function automatic void sync_frame(ref byte unsigned data[$], input logic tagged_frame);
    int h;
    logic [63:0] correction;
    data.delete();
    h = tagged_frame ? 18 : 14;
    for (int i = 0; i < h + 46; i++) data.push_back(8'($urandom));
    put_header(data, PtpDa, tagged_frame, 3'd6, 12'd7, 16'h88F7);
    data[h] = 8'h10;
    data[h+1] = 8'h02;
    data[h+2] = 8'h00;
    data[h+3] = 8'd44;
    correction = {$urandom, $urandom};
    for (int i = 0; i < 8; i++) data[h+8+i] = correction[8*(7-i)+:8];
  endfunction

  task automatic startup_frame();
    byte unsigned data[$];
    best_effort_frame(data, 60);
    send_frame(data, 20);
  endtask

  // Wait for the loop to empty. Frames still pending after a long idle spell are lost.
  task automatic drain();
    int quiet;
    int idle;
    quiet = 0;
    idle  = 0;
    while (quiet < 200) begin
      @(posedge clk);
      quiet = (in_flight() == 0 && link.size() == 0 && !m_eth_tvalid && !m_radio_tvalid) ?
          quiet + 1 : 0;
      idle = (m_eth_tvalid || m_radio_tvalid || s_radio_tvalid) ? 0 : idle + 1;
      if (idle > 50_000) begin
        fail($sformatf(
             "%0d frames never left m_radio, %0d never left m_eth",
             e2r_expected.size(),
             r2e_expected.size()
             ));
        break;
      end
    end
  endtask

  // Counters against the models
  task automatic check_counters();
    logic [31:0] value;
    for (int code = 0; code < DropCodes; code++) begin
      if (E2rDropMapped[code]) begin
        apb_read(reg_e2r_drop(code), value);
        if (value != 32'(e2r_drops[code])) begin
          fail($sformatf(
               "E2R drop counter %0d reads %0d, expected %0d", code, value, e2r_drops[code]));
        end
      end
      apb_read(reg_r2e_drop(code), value);
      if (value != 32'(r2e_drops[code])) begin
        fail($sformatf("R2E drop counter %0d reads %0d, expected %0d", code, value, r2e_drops[code]
             ));
      end
    end
    apb_read(RegE2rSent, value);
    if (value != 32'(e2r_sent))
      fail($sformatf("E2R_SENT reads %0d, expected %0d", value, e2r_sent));
    apb_read(RegR2eSent, value);
    if (value != 32'(r2e_sent))
      fail($sformatf("R2E_SENT reads %0d, expected %0d", value, r2e_sent));
    apb_read(RegSeqGap, value);
    if (value != 0) fail($sformatf("SEQ_GAP reads %0d", value));
    apb_read(RegSeqResync, value);
    if (value != 0) fail($sformatf("SEQ_RESYNC reads %0d", value));
    apb_read(RegLateRelease, value);
    if (value != 0) fail($sformatf("LATE_RELEASE reads %0d", value));
    // Both start-up discards are drops, and a time load is a step
    apb_read(RegIrqStatus, value);
    if (value != {25'd0, 3'b000, gate_switched, 1'(time_load_epoch == epoch), 2'b11}) begin
      fail($sformatf("IRQ_STATUS reads 0x%02h", value));
    end
    apb_read(RegE2rFreeCells, value);
    if (value != 2048) fail($sformatf("E2R_FREE_CELLS reads %0d after the traffic", value));
    apb_read(RegR2eFreeCells, value);
    if (value != 2048) fail($sformatf("R2E_FREE_CELLS reads %0d after the traffic", value));
    $display("sent: e2r %0d, r2e %0d", e2r_sent, r2e_sent);
    $display("e2r drops by reason: %p", e2r_drops);
    $display("r2e drops by reason: %p", r2e_drops);
  endtask

  task automatic reset_block(input int cycles);
    #(ClockPs / 3);
    rst_n = 1'b0;
    repeat (cycles) @(posedge clk);
    #(ClockPs / 4);
    rst_n = 1'b1;
  endtask

  // Tests
  task automatic run_best_effort(input int count);
    byte unsigned data[$];
    for (int i = 0; i < count; i++) begin
      wait_room();
      best_effort_frame(data, $urandom_range(max_len, min_len));
      send_frame(data, $urandom_range(30));
    end
  endtask

  task automatic run_scheduled();
    byte unsigned data[$];
    bridge_delay_ns = 20_000;
    apb_write(RegBridgeDelay, 32'(bridge_delay_ns));
    apb_write(RegMaxHold, 32'd100_000);
    table_write(
        RegE2rTable, ScheduledIndex, ScheduledDa,
        TableAttrValid | (32'd7 << TableAttrTclassShift) | TableAttrVlan | 32'(ScheduledVid));
    table_write(RegR2eTable, ScheduledIndex, '0,
                TableAttrValid | TableAttrHold | (32'd7 << TableAttrTclassShift));
    eth_duty = 100;
    mac_pace = 1'b1;
    startup_frame();
    for (int i = 0; i < frames; i++) begin
      // Leave the port idle at each release
      if (spacing == 0) begin
        scheduled_frame(data, $urandom_range(1500, 60));
        send_frame(data, 600 + $urandom_range(600));
      end else begin
        scheduled_frame(data, 60);
        send_frame(data, spacing);
      end
    end
  endtask

  // Sync frames, tagged and untagged. With held_sync, the tagged ones belong
  // to a held stream and are the only traffic, so the port is idle when each is due.
  task automatic run_sync();
    byte unsigned data[$];
    logic held_sync;
    held_sync = $test$plusargs("held_sync");
    egress_latency = 32'h0012_3456;
    apb_write(RegEgressLatency, egress_latency);
    if (held_sync) begin
      bridge_delay_ns = 20_000;
      apb_write(RegBridgeDelay, 32'(bridge_delay_ns));
      apb_write(RegMaxHold, 32'd100_000);
      table_write(RegE2rTable, ScheduledIndex, PtpDa,
                  TableAttrValid | (32'd7 << TableAttrTclassShift) | TableAttrVlan | 32'd7);
      table_write(RegR2eTable, ScheduledIndex, '0,
                  TableAttrValid | TableAttrHold | (32'd7 << TableAttrTclassShift));
      eth_duty = 100;
      mac_pace = 1'b1;
    end
    startup_frame();
    for (int i = 0; i < frames; i++) begin
      wait_room();
      if (held_sync) begin
        sync_frame(data, 1'b1);
      end else if (i % 3 == 2) begin
        best_effort_frame(data, $urandom_range(200, 60));
      end else begin
        sync_frame(data, 1'(i % 2));
      end
      send_frame(data, $urandom_range(40));
    end
  endtask

  // Every ingress drop reason that the configuration allows
  task automatic run_drops();
    byte unsigned data[$];
    logic mac_error;
    e2r_max_len = 1000;
    r2e_max_len = 800;
    apb_write(RegE2rMaxLen, 32'(e2r_max_len));
    apb_write(RegR2eMaxLen, 32'(r2e_max_len));
    table_write(
        RegE2rTable, ScheduledIndex, ScheduledDa,
        TableAttrValid | (32'd3 << TableAttrTclassShift) | TableAttrVlan | 32'(ScheduledVid));
    table_write(RegR2eTable, ScheduledIndex, '0, TableAttrValid | (32'd3 << TableAttrTclassShift));
    table_write(RegE2rTable, UnknownIndex, UnknownDa,
                TableAttrValid | (32'd2 << TableAttrTclassShift));
    link_error   = 10;
    link_corrupt = 15;
    startup_frame();
    for (int i = 0; i < frames; i++) begin
      wait_room();
      mac_error = 1'b0;
      case ($urandom_range(
          7
      ))
        0: begin
          best_effort_frame(data, $urandom_range(59, 1));
        end
        1: begin
          best_effort_frame(data, $urandom_range(1200, 1001));
        end
        2: begin
          best_effort_frame(data, $urandom_range(1000, 801));
        end
        3: begin
          // 802.3 length field of 256
          best_effort_frame(data, $urandom_range(300, 60));
          data[12] = 8'h01;
          data[13] = 8'h00;
        end
        4: begin
          best_effort_frame(data, $urandom_range(800, 60));
          mac_error = 1'b1;
        end
        5: begin
          best_effort_frame(data, $urandom_range(800, 60));
          put_header(data, UnknownDa, 1'b0, 3'd0, 12'd0, 16'h88B5);
        end
        6: begin
          scheduled_frame(data, $urandom_range(800, 60));
        end
        default: begin
          best_effort_frame(data, $urandom_range(800, 60));
        end
      endcase
      send_frame(data, $urandom_range(30), mac_error);
    end
  endtask

  // Two-entry gate list: every gate open for the first half of the cycle
  task automatic run_gates();
    byte unsigned data[$];
    logic [31:0] value;
    gate_cycle_ns = 20_000;
    gate_open_ns  = 10_000;
    apb_write(RegQbvEntryGates, 32'hFF);
    apb_write(RegQbvEntryInterval, 32'(gate_open_ns));
    apb_write(RegQbvEntryCtrl, QbvEntryWrite | 32'd0);
    apb_write(RegQbvEntryGates, 32'h00);
    apb_write(RegQbvEntryInterval, 32'(gate_cycle_ns - gate_open_ns));
    apb_write(RegQbvEntryCtrl, QbvEntryWrite | 32'd1);
    apb_write(RegQbvListLength, 32'd2);
    apb_write(RegQbvCycleTime, 32'(gate_cycle_ns));
    apb_write(RegQbvBaseLo, 32'd0);
    apb_write(RegQbvBaseHi, 32'd0);
    apb_write(RegQbvCtrl, QbvCtrlEnable | QbvCtrlChange);
    value = '0;
    for (int poll = 0; poll < 100 && !(value & QbvStatusOperValid); poll++) begin
      repeat (100) @(negedge clk);
      apb_read(RegQbvStatus, value);
    end
    if (!(value & QbvStatusOperValid)) fail("gate list never came into force");
    gate_switched = 1'b1;
    eth_duty = 100;
    startup_frame();
    for (int i = 0; i < frames; i++) begin
      wait_room();
      best_effort_frame(data, $urandom_range(max_len, min_len));
      send_frame(data, $urandom_range(30));
    end
  endtask

  task automatic run_reset();
    byte unsigned data[$];
    int first_part;
    startup_frame();
    first_part = frames / 2;
    fork
      run_best_effort(first_part);
      begin
        wait (eth_accepted >= first_part / 2 + 1);
        repeat ($urandom_range(400, 50)) @(posedge clk);
        $display("reset at cycle %0d, %0d frames in flight", cycle, in_flight());
        reset_block(12);
      end
    join
    wait_init();
    run_best_effort(frames - first_part);
  endtask

  initial begin
    void'($value$plusargs("test=%s", test_name));
    void'($value$plusargs("frames=%d", frames));
    void'($value$plusargs("seed=%d", seed));
    void'($value$plusargs("link_delay=%d", link_delay));
    void'($value$plusargs("link_duty=%d", link_duty));
    void'($value$plusargs("link_gap=%d", link_gap));
    void'($value$plusargs("eth_duty=%d", eth_duty));
    void'($value$plusargs("in_flight=%d", max_in_flight));
    void'($value$plusargs("min_len=%d", min_len));
    void'($value$plusargs("max_len=%d", max_len));
    void'($value$plusargs("cell_budget=%d", cell_budget));
    link_depth = link_delay + 64;
    void'($value$plusargs("max_cycles=%d", max_cycles));
    void'($value$plusargs("spacing=%d", spacing));
    void'($value$plusargs("time_load=%h", time_load));
    void'($value$plusargs("load_wait=%d", load_wait));
    verbose = $test$plusargs("verbose");
    void'($urandom(seed));
    if (crc16('{8'h31, 8'h32, 8'h33, 8'h34, 8'h35, 8'h36, 8'h37, 8'h38, 8'h39}) != 16'h29B1) begin
      fail("CRC model misses the check value 0x29B1");
    end
    foreach (seq_next[i]) seq_next[i] = '0;

    // Power-on reset with an edge, so the asynchronous resets act at once
    #1;
    rst_n = 1'b0;

    repeat (5) @(posedge clk);
    #(ClockPs / 4);
    rst_n = 1'b1;
    wait_init();
    if (verbose) $display("[%0d] initialized", cycle);
    if (time_load != 0) begin
      apb_write(RegTbaseLoadFrac, 32'h0000_8000);
      apb_write(RegTbaseLoadNsLo, time_load[31:0]);
      apb_write(RegTbaseLoadNsHi, time_load[63:32]);
      repeat (load_wait) @(negedge clk);
      time_load_epoch = epoch;
    end

    case (test_name)
      "best_effort": begin
        startup_frame();
        run_best_effort(frames);
      end
      "scheduled": run_scheduled();
      "sync": run_sync();
      "reset": run_reset();
      "drops": run_drops();
      "gates": run_gates();
      default: $fatal(1, "unknown test %s", test_name);
    endcase

    drain();
    while (end_to_end.size() > 0 && end_to_end[0].epoch < epoch) void'(end_to_end.pop_front());
    if (eth_accepted == 0 || r2e_sent == 0) fail("no frame went through the loop");
    if (test_name == "scheduled" && scheduled_seen != frames) begin
      fail($sformatf("%0d of %0d held frames left m_eth", scheduled_seen, frames));
    end
    if (test_name == "sync" && sync_seen == 0) fail("no Sync left m_eth");
    if (test_name == "gates" && gated_frames == 0) fail("no frame checked against the gate list");
    if (test_name == "drops") begin
      foreach (E2rDropMapped[code]) begin
        if (E2rDropMapped[code] && code != DropCodeNoBuffer && e2r_drops[code] == 0) begin
          fail($sformatf("no Ethernet-to-radio drop of reason %0d was provoked", code));
        end
      end
      if (r2e_drops[DropCodeMacError] == 0 || r2e_drops[DropCodeOversize] == 0 ||
          r2e_drops[DropCodeTrailerCrc] == 0 || r2e_drops[DropCodeUnknownStream] == 0) begin
        fail("a radio-to-Ethernet drop reason was never provoked");
      end
    end
    if (end_to_end.size() != 0)
      fail($sformatf("%0d s_eth frames never left m_eth", end_to_end.size()));
    check_counters();
    if (test_name == "scheduled") begin
      $display("held frames %0d, largest distance from release time %0d/65536 ns", scheduled_seen,
               scheduled_worst);
    end
    $display("%0d frames in, %0d out, %0d cycles", eth_accepted, r2e_sent, cycle);
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("ERROR: %0d errors", errors);
    end
    $finish;
  end

endmodule
