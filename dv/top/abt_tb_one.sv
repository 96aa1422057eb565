// Top-level testbench with one block
`timescale 1ps / 1ps

module abt_tb_one
  import abt_pkg::*;
  import abt_tb_pkg::*;
#(
    parameter int unsigned NumCells   = Cells,
    parameter int unsigned NumSlots   = Slots,
    parameter int unsigned NumStreams = Streams
);

  logic clk = 0;
  always #(ClockPs / 2) clk = ~clk;

  abt_ctl_if ctl (.clk(clk));
  abt_apb_if apb (.clk(clk));
  abt_stream_if s_eth (.clk(clk));
  abt_stream_if m_radio (.clk(clk));
  abt_stream_if s_radio (.clk(clk));
  abt_stream_if m_eth (.clk(clk));

  abt_top #(
    .NumCells  (NumCells),
    .NumSlots  (NumSlots),
    .NumStreams(NumStreams)
  ) dut (
    .clk           (clk),
    .rst_n         (ctl.rst_n),
    .s_eth_tdata   (s_eth.tdata),
    .s_eth_tkeep   (s_eth.tkeep),
    .s_eth_tlast   (s_eth.tlast),
    .s_eth_tvalid  (s_eth.tvalid),
    .s_eth_tuser   (s_eth.tuser),
    .s_eth_tready  (s_eth.tready),
    .m_radio_tdata (m_radio.tdata),
    .m_radio_tkeep (m_radio.tkeep),
    .m_radio_tlast (m_radio.tlast),
    .m_radio_tvalid(m_radio.tvalid),
    .m_radio_tready(m_radio.tready),
    .s_radio_tdata (s_radio.tdata),
    .s_radio_tkeep (s_radio.tkeep),
    .s_radio_tlast (s_radio.tlast),
    .s_radio_tvalid(s_radio.tvalid),
    .s_radio_tuser (s_radio.tuser[0:0]),
    .s_radio_tready(s_radio.tready),
    .m_eth_tdata   (m_eth.tdata),
    .m_eth_tkeep   (m_eth.tkeep),
    .m_eth_tlast   (m_eth.tlast),
    .m_eth_tvalid  (m_eth.tvalid),
    .m_eth_tuser   (m_eth.tuser[0:0]),
    .m_eth_tready  (m_eth.tready),
    .psel          (apb.psel),
    .penable       (apb.penable),
    .pwrite        (apb.pwrite),
    .paddr         (apb.paddr),
    .pwdata        (apb.pwdata),
    .prdata        (apb.prdata),
    .pready        (apb.pready),
    .pslverr       (apb.pslverr),
    .irq           (ctl.irq),
    .time_o        (ctl.time_o)
  );

  assign m_radio.tuser = '0;
  assign m_eth.tuser[TimeW:1] = '0;

  initial begin
    abt_block_env env;
    abt_tests tests;
    // Random initial state may leave rst_n low with no falling edge, which an
    // asynchronous reset never sees, so make the edge
    ctl.rst_n = 1;
    #1 ctl.rst_n = 0;
    env = new("A", ctl, apb, s_eth, m_radio, s_radio, m_eth, 1, NumCells, NumSlots, NumStreams);
    tests = new(ctl);
    tests.add_env(env);
    tests.main();
  end
endmodule
