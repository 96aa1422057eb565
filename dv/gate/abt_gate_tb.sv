`timescale 1ps / 1ps
// Gate-level testbench of abt_top at the layout sizes (NumCells 512, NumStreams 16)
module abt_gate_tb;

  localparam int ClockPs = 2778;
  localparam int NumStreams = 16;
  localparam int Watchdog = 60_000;

  localparam int EthFrames = 5;
  localparam int RadioFrames = 4;
  localparam int MaxBytes = 1024;
  localparam int TrailerBytes = 16;

  localparam logic [11:0] RegStatus = 12'h004;
  localparam logic [11:0] RegE2rTable = 12'h380;
  localparam logic [11:0] RegR2eTable = 12'h3A0;
  localparam logic [11:0] RegDropBase = 12'h400;
  localparam int StartupOffset = 4 * 14;

  localparam int E2rStream = 3;
  localparam int R2eStream = 5;
  localparam logic [47:0] StreamDa = 48'h0200_0000_0033;

  // Block ports
  logic        clk;
  logic        rst_n;

  logic [63:0] s_eth_tdata;
  logic [ 7:0] s_eth_tkeep;
  logic        s_eth_tlast;
  logic        s_eth_tvalid;
  logic [80:0] s_eth_tuser;
  wire         s_eth_tready;

  wire  [63:0] m_radio_tdata;
  wire  [ 7:0] m_radio_tkeep;
  wire         m_radio_tlast;
  wire         m_radio_tvalid;
  logic        m_radio_tready;

  logic [63:0] s_radio_tdata;
  logic [ 7:0] s_radio_tkeep;
  logic        s_radio_tlast;
  logic        s_radio_tvalid;
  logic [ 0:0] s_radio_tuser;
  wire         s_radio_tready;

  wire  [63:0] m_eth_tdata;
  wire  [ 7:0] m_eth_tkeep;
  wire         m_eth_tlast;
  wire         m_eth_tvalid;
  wire  [ 0:0] m_eth_tuser;
  logic        m_eth_tready;

  logic        psel;
  logic        penable;
  logic        pwrite;
  logic [11:0] paddr;
  logic [31:0] pwdata;
  wire  [31:0] prdata;
  wire         pready;
  wire         pslverr;

  wire         irq;
  wire  [79:0] time_o;

  // With RTL defined the testbench runs on the RTL at the same sizes
`ifdef RTL
  abt_top #(
      .NumCells  (512),
      .NumStreams(NumStreams)
  ) u_dut (
`else
  abt_top u_dut (
`endif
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

  // Clock and cycle count
  int cycle;

  initial begin
    clk = 1'b0;
    forever #(ClockPs / 2) clk = ~clk;
  end

  initial cycle = 0;
  always @(posedge clk) cycle <= cycle + 1;

  // Results
  int errors;
  int checks;

  initial begin
    errors = 0;
    checks = 0;
  end

  // Only the first errors are printed, an unknown output repeats every cycle
  task automatic fail(input string what);
    errors++;
    if (errors <= 20) begin
      $display("ERROR cycle %0d: %s", cycle, what);
      $fflush();
    end
  endtask

  // CRC-16/CCITT-FALSE, bit by bit
  function automatic logic [15:0] crc16(input logic [15:0] crc, input logic [7:0] data);
    logic [15:0] value;
    value = crc ^ {data, 8'h00};
    for (int i = 0; i < 8; i++) begin
      value = value[15] ? ((value << 1) ^ 16'h1021) : (value << 1);
    end
    return value;
  endfunction

  // Frame contents
  // Frames are kept in flat byte memories, frame k at k * MaxBytes, because
  // Icarus takes no unpacked arrays as task ports. Source frames 0 to 4 go to
  // s_eth, 5 to 8 to s_radio, and 9 is the discarded first frame. The
  // expected output of source frame k is kept at the same place.
  localparam int PrimeFrame = EthFrames + RadioFrames;
  localparam int SourceFrames = PrimeFrame + 1;

  logic [ 7:0] source_mem  [SourceFrames * MaxBytes];
  int          source_len  [SourceFrames];
  logic [79:0] source_stamp[SourceFrames];
  logic [ 7:0] expect_mem  [SourceFrames * MaxBytes];
  int          expect_len  [SourceFrames];

  function automatic int frame_length(input int frame);
    case (frame)
      0: return 60;
      1: return 64;
      2: return 77;
      3: return 200;
      4: return 513;
      5: return 60;
      6: return 65;
      7: return 128;
      8: return 333;
      default: return 64;
    endcase
  endfunction

  // Bytes come from a small LCG seeded by the frame number
  task automatic fill_frame(input int frame, input int len, input logic [47:0] da);
    int unsigned state;
    state = 32'h1234_5678 ^ frame;
    for (int i = 0; i < len; i++) begin
      state = state * 1103515245 + 12345;
      source_mem[frame*MaxBytes+i] = state[23:16];
    end
    for (int i = 0; i < 6; i++) source_mem[frame*MaxBytes+i] = da[47-8*i-:8];
    // EtherType 0x0800, so no tag and no gPTP
    source_mem[frame*MaxBytes+12] = 8'h08;
    source_mem[frame*MaxBytes+13] = 8'h00;
    source_len[frame] = len;
  endtask

  task automatic make_trailer(input logic [79:0] stamp, input logic [15:0] seq,
                              input logic [11:0] stream, output logic [127:0] trailer);
    logic [15:0] crc;
    trailer = {stamp, seq, stream, 4'h1, 16'h0};
    crc = 16'hFFFF;
    for (int i = 0; i < 14; i++) crc = crc16(crc, trailer[127-8*i-:8]);
    trailer[15:0] = crc;
  endtask

  initial begin
    logic [127:0] trailer;
    int           e2r_seq;

    // Ethernet ingress: frames 0, 2 and 4 belong to stream 3, the others to none
    e2r_seq = 0;
    for (int f = 0; f < EthFrames; f++) begin
      logic        in_stream;
      logic [47:0] da;
      in_stream = (f % 2 == 0);
      da = in_stream ? StreamDa : {8'h02, 8'hAA, 8'(f), 24'h00_0001};
      fill_frame(f, frame_length(f), da);
      source_stamp[f] = {64'h0000_0012_3456_0000 + 64'(1000 * f), 16'h4000 + 16'(f)};
      make_trailer(source_stamp[f], in_stream ? 16'(e2r_seq) : 16'h0,
                   in_stream ? 12'(E2rStream) : 12'hFFF, trailer);
      if (in_stream) e2r_seq++;
      for (int i = 0; i < source_len[f]; i++) expect_mem[f*MaxBytes+i] = source_mem[f*MaxBytes+i];
      for (int i = 0; i < TrailerBytes; i++) begin
        expect_mem[f*MaxBytes+source_len[f]+i] = trailer[127-8*i-:8];
      end
      expect_len[f] = source_len[f] + TrailerBytes;
    end

    // Radio ingress: an unheld stream with sequence numbers from 0
    for (int f = EthFrames; f < PrimeFrame; f++) begin
      fill_frame(f, frame_length(f), {8'h02, 8'hBB, 8'(f), 24'h00_0002});
      for (int i = 0; i < source_len[f]; i++) expect_mem[f*MaxBytes+i] = source_mem[f*MaxBytes+i];
      expect_len[f] = source_len[f];
      source_stamp[f] = {64'h0000_0012_0000_0000 + 64'(2000 * f), 16'h0};
      make_trailer(source_stamp[f], 16'(f - EthFrames), 12'(R2eStream), trailer);
      for (int i = 0; i < TrailerBytes; i++) begin
        source_mem[f*MaxBytes+source_len[f]+i] = trailer[127-8*i-:8];
      end
      source_len[f] = source_len[f] + TrailerBytes;
    end

    fill_frame(PrimeFrame, 64, 48'h02CC_0000_0001);
    source_stamp[PrimeFrame] = '0;
  end

  // Control outputs known
  // From the third cycle of reset on, every handshake, APB and interrupt
  // output must be 0 or 1, and data must be known wherever it is valid. The
  // reduction XOR is X if any bit is, and Icarus gets $isunknown of a
  // concatenation wrong.
  logic x_check_on;

  initial x_check_on = 1'b0;

  always @(negedge clk) begin
    if (x_check_on) begin
      if ((^{s_eth_tready, s_radio_tready, m_radio_tvalid, m_radio_tlast, m_eth_tvalid, m_eth_tlast,
             m_eth_tuser, pready, pslverr, irq}) === 1'bx) begin
        fail($sformatf({"control output unknown: s_eth_tready %b s_radio_tready %b m_radio_tvalid %b ",
                        "m_radio_tlast %b m_eth_tvalid %b m_eth_tlast %b m_eth_tuser %b pready %b ",
                        "pslverr %b irq %b"}, s_eth_tready, s_radio_tready, m_radio_tvalid,
                       m_radio_tlast, m_eth_tvalid, m_eth_tlast, m_eth_tuser, pready, pslverr, irq));
      end
      if (m_radio_tvalid === 1'b1 && (^{m_radio_tlast, m_radio_tkeep, m_radio_tdata}) === 1'bx) begin
        fail("m_radio beat unknown while tvalid is high");
      end
      if (m_eth_tvalid === 1'b1 && (^{m_eth_tlast, m_eth_tuser, m_eth_tkeep, m_eth_tdata}) === 1'bx) begin
        fail("m_eth beat unknown while tvalid is high");
      end
      if (pready === 1'b1 && (^{pslverr, prdata}) === 1'bx) begin
        fail("APB response unknown while pready is high");
      end
    end
  end

  // Egress backpressure
  logic [15:0] ready_lfsr;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ready_lfsr <= 16'hACE1;
    end else begin
      ready_lfsr <= {ready_lfsr[14:0], ready_lfsr[15] ^ ready_lfsr[13] ^ ready_lfsr[12] ^ ready_lfsr[10]};
    end
  end

  always @(*) begin
    m_radio_tready = (ready_lfsr[1:0] != 2'b00);
    m_eth_tready   = (ready_lfsr[3:2] != 2'b00);
  end

  // m_radio sink
  // After reset the block closes the far end with a 16-byte frame of zeros,
  // which is expected first.
  logic [7:0] radio_got[MaxBytes];
  int         radio_got_len;
  int         radio_frames_seen;
  logic       radio_closed;

  initial begin
    radio_got_len = 0;
    radio_frames_seen = 0;
    radio_closed = 1'b0;
  end

  always @(posedge clk) begin
    if (rst_n && m_radio_tvalid === 1'b1 && m_radio_tready) begin
      for (int lane = 0; lane < 8; lane++) begin
        if (m_radio_tkeep[lane] && radio_got_len < MaxBytes) begin
          radio_got[radio_got_len] = m_radio_tdata[8*lane+:8];
          radio_got_len++;
        end
      end
      if (m_radio_tlast) begin
        check_radio_frame();
        radio_got_len = 0;
      end
    end
  end

  task automatic check_radio_frame();
    int mismatches;
    checks++;
    mismatches = 0;
    if (!radio_closed) begin
      radio_closed = 1'b1;
      if (radio_got_len != TrailerBytes) mismatches++;
      for (int i = 0; i < radio_got_len && i < TrailerBytes; i++) begin
        if (radio_got[i] !== 8'h00) mismatches++;
      end
      if (mismatches != 0) fail($sformatf("m_radio closing frame: %0d bytes, not 16 zeros", radio_got_len));
      return;
    end
    if (radio_frames_seen >= EthFrames) begin
      fail($sformatf("m_radio: unexpected frame of %0d bytes", radio_got_len));
      return;
    end
    if (radio_got_len != expect_len[radio_frames_seen]) begin
      fail($sformatf("m_radio frame %0d: %0d bytes, expected %0d", radio_frames_seen, radio_got_len,
                     expect_len[radio_frames_seen]));
    end else begin
      for (int i = 0; i < radio_got_len; i++) begin
        if (radio_got[i] !== expect_mem[radio_frames_seen*MaxBytes+i]) begin
          if (mismatches == 0) begin
            fail($sformatf("m_radio frame %0d byte %0d: %h, expected %h", radio_frames_seen, i,
                           radio_got[i], expect_mem[radio_frames_seen*MaxBytes+i]));
          end
          mismatches++;
        end
      end
    end
    if (mismatches == 0) begin
      $display("m_radio frame %0d: %0d bytes with trailer as expected", radio_frames_seen,
               radio_got_len);
    end
    radio_frames_seen++;
  endtask

  // m_eth sink
  // After reset the block sends one beat with tlast and the abort flag.
  logic [7:0] eth_got[MaxBytes];
  int         eth_got_len;
  int         eth_frames_seen;
  logic       eth_closed;

  initial begin
    eth_got_len = 0;
    eth_frames_seen = 0;
    eth_closed = 1'b0;
  end

  always @(posedge clk) begin
    if (rst_n && m_eth_tvalid === 1'b1 && m_eth_tready) begin
      for (int lane = 0; lane < 8; lane++) begin
        if (m_eth_tkeep[lane] && eth_got_len < MaxBytes) begin
          eth_got[eth_got_len] = m_eth_tdata[8*lane+:8];
          eth_got_len++;
        end
      end
      if (m_eth_tlast) begin
        check_eth_frame();
        eth_got_len = 0;
      end
    end
  end

  task automatic check_eth_frame();
    int mismatches;
    checks++;
    mismatches = 0;
    if (!eth_closed) begin
      eth_closed = 1'b1;
      if (m_eth_tuser !== 1'b1) fail("m_eth: first beat after reset is not an abort");
      return;
    end
    if (eth_frames_seen >= RadioFrames) begin
      fail($sformatf("m_eth: unexpected frame of %0d bytes", eth_got_len));
      return;
    end
    if (m_eth_tuser !== 1'b0) fail($sformatf("m_eth frame %0d aborted", eth_frames_seen));
    if (eth_got_len != expect_len[EthFrames+eth_frames_seen]) begin
      fail($sformatf("m_eth frame %0d: %0d bytes, expected %0d", eth_frames_seen, eth_got_len,
                     expect_len[EthFrames+eth_frames_seen]));
    end else begin
      for (int i = 0; i < eth_got_len; i++) begin
        if (eth_got[i] !== expect_mem[(EthFrames+eth_frames_seen)*MaxBytes+i]) begin
          if (mismatches == 0) begin
            fail($sformatf("m_eth frame %0d byte %0d: %h, expected %h", eth_frames_seen, i,
                           eth_got[i], expect_mem[(EthFrames+eth_frames_seen)*MaxBytes+i]));
          end
          mismatches++;
        end
      end
    end
    if (mismatches == 0) begin
      $display("m_eth frame %0d: %0d bytes, trailer stripped as expected", eth_frames_seen,
               eth_got_len);
    end
    eth_frames_seen++;
  endtask

  // APB master
  task automatic apb_access(input logic write, input logic [11:0] addr, input logic [31:0] wdata,
                            output logic [31:0] rdata, output logic error);
    @(posedge clk);
    psel    <= 1'b1;
    penable <= 1'b0;
    pwrite  <= write;
    paddr   <= addr;
    pwdata  <= wdata;
    @(posedge clk);
    penable <= 1'b1;
    do @(posedge clk); while (pready !== 1'b1);
    rdata = prdata;
    error = pslverr;
    psel    <= 1'b0;
    penable <= 1'b0;
  endtask

  task automatic apb_write(input logic [11:0] addr, input logic [31:0] data,
                           input logic expect_error);
    logic [31:0] unused;
    logic        error;
    apb_access(1'b1, addr, data, unused, error);
    checks++;
    if (error !== expect_error) begin
      fail($sformatf("APB write %h = %h: pslverr %b, expected %b", addr, data, error, expect_error));
    end
  endtask

  task automatic apb_read(input logic [11:0] addr, output logic [31:0] data);
    logic error;
    apb_access(1'b0, addr, 32'h0, data, error);
    checks++;
    if (error !== 1'b0) fail($sformatf("APB read %h: pslverr", addr));
  endtask

  task automatic table_write(input logic [11:0] base, input int index, input logic [47:0] da,
                             input logic hold);
    apb_write(base + 12'h04, da[31:0], 1'b0);
    apb_write(base + 12'h08, {16'h0, da[47:32]}, 1'b0);
    // valid, hold, class 0, untagged
    apb_write(base + 12'h0C, {1'b1, 6'h0, hold, 24'h0}, 1'b0);
    apb_write(base + 12'h00, {1'b1, 23'h0, 8'(index)}, 1'b0);
  endtask

  // Stream sources
  task automatic send_frame(input logic radio, input int frame);
    int          beats;
    int          len;
    logic [79:0] stamp;
    len   = source_len[frame];
    stamp = source_stamp[frame];
    beats = (len + 7) / 8;
    for (int beat = 0; beat < beats; beat++) begin
      logic [63:0] data;
      logic [ 7:0] keep;
      data = '0;
      keep = '0;
      for (int lane = 0; lane < 8; lane++) begin
        if (8 * beat + lane < len) begin
          data[8*lane+:8] = source_mem[frame*MaxBytes+8*beat+lane];
          keep[lane] = 1'b1;
        end
      end
      if (radio) begin
        s_radio_tdata  <= data;
        s_radio_tkeep  <= keep;
        s_radio_tlast  <= (beat == beats - 1);
        s_radio_tvalid <= 1'b1;
        s_radio_tuser  <= 1'b0;
        do @(posedge clk); while (s_radio_tready !== 1'b1);
      end else begin
        s_eth_tdata  <= data;
        s_eth_tkeep  <= keep;
        s_eth_tlast  <= (beat == beats - 1);
        s_eth_tvalid <= 1'b1;
        s_eth_tuser  <= (beat == 0) ? {stamp, 1'b0} : 81'h0;
        do @(posedge clk); while (s_eth_tready !== 1'b1);
      end
    end
    if (radio) begin
      s_radio_tvalid <= 1'b0;
      s_radio_tlast  <= 1'b0;
    end else begin
      s_eth_tvalid <= 1'b0;
      s_eth_tlast  <= 1'b0;
    end
    repeat (4) @(posedge clk);
  endtask

  // Sequence
  initial begin
    logic [31:0] value;

    // Inputs idle, block state unknown
    rst_n          = 1'b0;
    s_eth_tdata    = '0;
    s_eth_tkeep    = '0;
    s_eth_tlast    = 1'b0;
    s_eth_tvalid   = 1'b0;
    s_eth_tuser    = '0;
    s_radio_tdata  = '0;
    s_radio_tkeep  = '0;
    s_radio_tlast  = 1'b0;
    s_radio_tvalid = 1'b0;
    s_radio_tuser  = '0;
    psel           = 1'b0;
    penable        = 1'b0;
    pwrite         = 1'b0;
    paddr          = '0;
    pwdata         = '0;

    // Reset
    repeat (2) @(posedge clk);
    x_check_on = 1'b1;
    repeat (8) @(posedge clk);
    rst_n <= 1'b1;

    // Initialization, the read waits for it
    apb_read(RegStatus, value);
    checks++;
    if (value[0] !== 1'b1) fail($sformatf("STATUS %h, INIT_DONE not set", value));
    $display("initialized after %0d cycles", cycle);
    // A gate-level run is slow, and vvp buffers its output into a file
    $fflush();

    // Stream tables
    table_write(RegE2rTable, E2rStream, StreamDa, 1'b0);
    table_write(RegR2eTable, R2eStream, 48'h0, 1'b0);
    // This build has NumStreams entries, and an index past them is refused
    apb_write(RegE2rTable, {1'b1, 23'h0, 8'(NumStreams)}, 1'b1);

    // The first frame on each ingress port is discarded
    fork
      send_frame(1'b0, PrimeFrame);
      send_frame(1'b1, PrimeFrame);
    join
    repeat (200) @(posedge clk);

    // Traffic both ways
    fork
      for (int f = 0; f < EthFrames; f++) send_frame(1'b0, f);
      for (int f = EthFrames; f < PrimeFrame; f++) send_frame(1'b1, f);
    join

    // Drain
    while ((radio_frames_seen < EthFrames || eth_frames_seen < RadioFrames) && cycle < Watchdog) begin
      @(posedge clk);
    end
    repeat (200) @(posedge clk);

    if (radio_frames_seen != EthFrames) begin
      fail($sformatf("m_radio: %0d of %0d frames by cycle %0d", radio_frames_seen, EthFrames, cycle));
    end
    if (eth_frames_seen != RadioFrames) begin
      fail($sformatf("m_eth: %0d of %0d frames by cycle %0d", eth_frames_seen, RadioFrames, cycle));
    end
    if (!radio_closed || !eth_closed) fail("egress closing beats missing");

    // Drop counters, only the two start-up discards
    for (int offset = 0; offset < 'h80; offset += 4) begin
      logic        error;
      logic [31:0] expected;
      apb_access(1'b0, RegDropBase + 12'(offset), 32'h0, value, error);
      expected = (offset == StartupOffset || offset == 'h40 + StartupOffset) ? 32'd1 : 32'd0;
      if (!error) begin
        checks++;
        if (value !== expected) begin
          fail($sformatf("drop counter %h: %0d, expected %0d", RegDropBase + 12'(offset), value,
                         expected));
        end
      end
    end

    if (errors == 0 && checks > 0) begin
      $display("PASS gate test: %0d checks, %0d cycles", checks, cycle);
    end else begin
      $display("FAIL gate test: %0d errors in %0d checks", errors, checks);
    end
    $finish;
  end

endmodule
