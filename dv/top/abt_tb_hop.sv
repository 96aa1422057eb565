// Top-level testbench with the two ends of a hop and a modem model in each direction
`timescale 1ps / 1ps

module abt_tb_hop;
  import abt_pkg::*;
  import abt_tb_pkg::*;

  logic clk = 0;
  always #(ClockPs / 2) clk = ~clk;

  abt_ctl_if ctl[2] (.clk(clk));
  abt_apb_if apb[2] (.clk(clk));
  abt_stream_if s_eth[2] (.clk(clk));
  abt_stream_if m_radio[2] (.clk(clk));
  abt_stream_if s_radio[2] (.clk(clk));
  abt_stream_if m_eth[2] (.clk(clk));

  for (genvar end_index = 0; end_index < 2; end_index++) begin : g_end
    abt_top dut (
      .clk           (clk),
      .rst_n         (ctl[end_index].rst_n),
      .s_eth_tdata   (s_eth[end_index].tdata),
      .s_eth_tkeep   (s_eth[end_index].tkeep),
      .s_eth_tlast   (s_eth[end_index].tlast),
      .s_eth_tvalid  (s_eth[end_index].tvalid),
      .s_eth_tuser   (s_eth[end_index].tuser),
      .s_eth_tready  (s_eth[end_index].tready),
      .m_radio_tdata (m_radio[end_index].tdata),
      .m_radio_tkeep (m_radio[end_index].tkeep),
      .m_radio_tlast (m_radio[end_index].tlast),
      .m_radio_tvalid(m_radio[end_index].tvalid),
      .m_radio_tready(m_radio[end_index].tready),
      .s_radio_tdata (s_radio[end_index].tdata),
      .s_radio_tkeep (s_radio[end_index].tkeep),
      .s_radio_tlast (s_radio[end_index].tlast),
      .s_radio_tvalid(s_radio[end_index].tvalid),
      .s_radio_tuser (s_radio[end_index].tuser[0:0]),
      .s_radio_tready(s_radio[end_index].tready),
      .m_eth_tdata   (m_eth[end_index].tdata),
      .m_eth_tkeep   (m_eth[end_index].tkeep),
      .m_eth_tlast   (m_eth[end_index].tlast),
      .m_eth_tvalid  (m_eth[end_index].tvalid),
      .m_eth_tuser   (m_eth[end_index].tuser[0:0]),
      .m_eth_tready  (m_eth[end_index].tready),
      .psel          (apb[end_index].psel),
      .penable       (apb[end_index].penable),
      .pwrite        (apb[end_index].pwrite),
      .paddr         (apb[end_index].paddr),
      .pwdata        (apb[end_index].pwdata),
      .prdata        (apb[end_index].prdata),
      .pready        (apb[end_index].pready),
      .pslverr       (apb[end_index].pslverr),
      .irq           (ctl[end_index].irq),
      .time_o        (ctl[end_index].time_o)
    );

    assign m_radio[end_index].tuser = '0;
    assign m_eth[end_index].tuser[TimeW:1] = '0;
  end

  initial begin
    abt_block_env env[2];
    abt_modem modem[2];
    abt_tests tests;
    longint unsigned seed = 1;
    longint unsigned base;
    // Random initial state may leave rst_n low with no falling edge, which an
    // asynchronous reset never sees, so make the edge
    ctl[0].rst_n = 1;
    ctl[1].rst_n = 1;
    #1;
    ctl[0].rst_n = 0;
    ctl[1].rst_n = 0;
    // the test seed moves the models' seeds too, and seed 1 keeps them at 1 to 4
    void'($value$plusargs("seed=%d", seed));
    base = (seed - 1) * 4;
    env[0] = new("A", ctl[0], apb[0], s_eth[0], m_radio[0], s_radio[0], m_eth[0], base + 1);
    env[1] = new("B", ctl[1], apb[1], s_eth[1], m_radio[1], s_radio[1], m_eth[1], base + 2);
    tests = new(ctl[0]);
    tests.add_env(env[0]);
    tests.add_env(env[1]);
    modem[0] = new("modem A-B", env[0].radio_out_monitor, env[0].radio_sink, env[1].radio_source, base + 3);
    modem[1] = new("modem B-A", env[1].radio_out_monitor, env[1].radio_sink, env[0].radio_source, base + 4);
    tests.add_modem(modem[0]);
    tests.add_modem(modem[1]);
    tests.main();
  end
endmodule
