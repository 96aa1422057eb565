`timescale 1ps / 1ps
// Reset of abt_top from unknown state, for the netlist in Icarus
module abt_gate_reset_tb;

  localparam int ClockPs = 2778;
  localparam int ResetCycles = 8;
  localparam int RunCycles = 48;

  localparam logic [11:0] RegStatus = 12'h004;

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

`ifdef RTL
  abt_top #(
      .NumCells  (512),
      .NumStreams(16)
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
  int known_checks;
  int held_checks;

  initial begin
    errors = 0;
    known_checks = 0;
    held_checks = 0;
  end

  task automatic fail(input string what);
    errors++;
    if (errors <= 30) begin
      $display("ERROR cycle %0d: %s", cycle, what);
      $fflush();
    end
  endtask

  // Known outputs
  // Each control output is checked on its own, and the log names the first
  // cycle in which it is unknown. A reduction XOR is X if any bit is.
  logic       check_on;
  logic [9:0] reported;

  initial begin
    check_on = 1'b0;
    reported = '0;
  end

  task automatic check_known(input int index, input string name, input logic value);
    known_checks++;
    if (value !== 1'b0 && value !== 1'b1) begin
      errors++;
      if (!reported[index]) begin
        reported[index] = 1'b1;
        $display("ERROR cycle %0d: %s is %b", cycle, name, value);
        $fflush();
      end
    end
  endtask

  always @(negedge clk) begin
    if (check_on) begin
      check_known(0, "s_eth_tready", s_eth_tready);
      check_known(1, "s_radio_tready", s_radio_tready);
      check_known(2, "m_radio_tvalid", m_radio_tvalid);
      check_known(3, "m_radio_tlast", m_radio_tlast);
      check_known(4, "m_eth_tvalid", m_eth_tvalid);
      check_known(5, "m_eth_tlast", m_eth_tlast);
      check_known(6, "m_eth_tuser", m_eth_tuser[0]);
      check_known(7, "pready", pready);
      check_known(8, "pslverr", pslverr);
      check_known(9, "irq", irq);

      known_checks++;
      if ((^time_o) === 1'bx) fail("time_o unknown");
      if (m_radio_tvalid === 1'b1) begin
        known_checks++;
        if ((^{m_radio_tkeep, m_radio_tdata}) === 1'bx) fail("m_radio beat unknown while tvalid is high");
      end
      if (m_eth_tvalid === 1'b1) begin
        known_checks++;
        if ((^{m_eth_tkeep, m_eth_tdata}) === 1'bx) fail("m_eth beat unknown while tvalid is high");
      end
    end
  end

  // Held handshakes
  // While rst_n is low no port may take or offer a transfer. After the
  // release initialization takes about 2,100 cycles, longer than this run,
  // so ingress tready and pready stay low to the end.
  task automatic check_low(input string name, input logic value);
    held_checks++;
    if (value !== 1'b0) fail($sformatf("%s is %b, expected 0", name, value));
  endtask

  always @(negedge clk) begin
    if (check_on) begin
      check_low("s_eth_tready", s_eth_tready);
      check_low("s_radio_tready", s_radio_tready);
      check_low("pready", pready);
      check_low("irq", irq);
      if (!rst_n) begin
        check_low("m_radio_tvalid during reset", m_radio_tvalid);
        check_low("m_eth_tvalid during reset", m_eth_tvalid);
      end
    end
  end

  // Sequence
  // The sources offer a beat and an APB read from the first cycle on, so
  // that a port leaving reset too early would show.
  initial begin
    rst_n          = 1'b0;
    s_eth_tdata    = 64'h0011_2233_4455_6677;
    s_eth_tkeep    = 8'hFF;
    s_eth_tlast    = 1'b0;
    s_eth_tvalid   = 1'b1;
    s_eth_tuser    = '0;
    s_radio_tdata  = 64'h8899_AABB_CCDD_EEFF;
    s_radio_tkeep  = 8'hFF;
    s_radio_tlast  = 1'b0;
    s_radio_tvalid = 1'b1;
    s_radio_tuser  = '0;
    m_radio_tready = 1'b1;
    m_eth_tready   = 1'b1;
    psel           = 1'b1;
    penable        = 1'b0;
    pwrite         = 1'b0;
    paddr          = RegStatus;
    pwdata         = '0;

    @(posedge clk);
    penable <= 1'b1;
    @(posedge clk);
    check_on = 1'b1;
    repeat (ResetCycles - 2) @(posedge clk);
    rst_n <= 1'b1;
    repeat (RunCycles) @(posedge clk);
    @(negedge clk);

    if (errors == 0 && known_checks > 0 && held_checks > 0) begin
      $display("PASS gate reset test: %0d checks (%0d known, %0d held), %0d cycles",
               known_checks + held_checks, known_checks, held_checks, cycle);
    end else begin
      $display("FAIL gate reset test: %0d errors in %0d checks", errors, known_checks + held_checks);
    end
    $finish;
  end

endmodule
