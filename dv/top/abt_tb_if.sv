// Testbench interfaces of the top-level tests
`timescale 1ps / 1ps

interface abt_stream_if (
  input logic clk
);
  import abt_pkg::*;

  logic [DataW-1:0] tdata;
  logic [KeepW-1:0] tkeep;
  logic             tlast;
  logic             tvalid;
  logic [TimeW:0]   tuser;
  logic             tready;

  clocking source_cb @(posedge clk);
    default input #1step output #0;
    output tdata, tkeep, tlast, tvalid, tuser;
    input tready;
  endclocking

  clocking sink_cb @(posedge clk);
    default input #1step output #0;
    input tdata, tkeep, tlast, tvalid, tuser;
    output tready;
  endclocking

  clocking monitor_cb @(posedge clk);
    default input #1step;
    input tdata, tkeep, tlast, tvalid, tuser, tready;
  endclocking
endinterface

interface abt_apb_if (
  input logic clk
);
  logic        psel;
  logic        penable;
  logic        pwrite;
  logic [11:0] paddr;
  logic [31:0] pwdata;
  logic [31:0] prdata;
  logic        pready;
  logic        pslverr;

  clocking cb @(posedge clk);
    default input #1step output #0;
    output psel, penable, pwrite, paddr, pwdata;
    input prdata, pready, pslverr;
  endclocking
endinterface

// Reset, interrupt, local time and a cycle count for one block
interface abt_ctl_if (
  input logic clk
);
  logic        rst_n;
  logic        irq;
  logic [79:0] time_o;
  longint unsigned cycle = 0;

  // Never driven, so it keeps the simulator's power-up value
  logic [31:0] powerup_probe;

  always @(posedge clk) cycle <= cycle + 1;

  clocking cb @(posedge clk);
    default input #1step;
    input irq, time_o, cycle, rst_n;
  endclocking
endinterface
