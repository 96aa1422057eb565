// One-port RAM with a registered read and no write mask. Arrays of 4,096
// bits or less stay in flops. Larger ones are tiled onto the ASAP7 fakeram
// macros: 256x256 for rows of 256 bits or more, 2048x39 for deep narrow
// arrays and 256x32 for the rest. A wide array that fits in fewer 2048x39
// macros goes onto those instead. A read and a write of the same address in
// one cycle returns the old contents, and read data stay until the next
// read. A user that takes read data only in the cycle after the read can set
// HoldReadData to 0, which leaves out the hold register of a macro array.
module abt_ram_sp #(
    parameter  int unsigned Depth        = 256,
    parameter  int unsigned Width        = 32,
    parameter  bit          HoldReadData = 1'b1,
    localparam int unsigned AddrW        = (Depth > 1) ? $clog2(Depth) : 1
) (
    input  logic             clk,
    input  logic             en,
    input  logic             we,
    input  logic [AddrW-1:0] addr,
    input  logic [Width-1:0] wdata,
    output logic [Width-1:0] rdata
);

  localparam int unsigned Bits = Depth * Width;

  // Macro choice. A 4096x256 array takes 14 deep macros instead of 16 wide
  // ones, and its bank select shrinks from 16 ways to 2.
  localparam int unsigned WideMacros = ((Depth + 255) / 256) * ((Width + 255) / 256);
  localparam int unsigned DeepMacros = ((Depth + 2047) / 2048) * ((Width + 38) / 39);
  localparam bit UseFlops = (Bits <= 4096);
  localparam bit UseWide = !UseFlops && (Width >= 256) && (WideMacros <= DeepMacros);
  localparam bit UseDeep = !UseFlops && !UseWide && (Depth > 256);
  localparam int unsigned MacroDepth = UseWide ? 256 : (UseDeep ? 2048 : 256);
  localparam int unsigned MacroWidth = UseWide ? 256 : (UseDeep ? 39 : 32);
  localparam int unsigned MacroAddrW = $clog2(MacroDepth);
  localparam int unsigned Banks = (Depth + MacroDepth - 1) / MacroDepth;
  localparam int unsigned Columns = (Width + MacroWidth - 1) / MacroWidth;
  localparam int unsigned BankW = (Banks > 1) ? $clog2(Banks) : 1;
  localparam int unsigned PadW = Columns * MacroWidth;

  if (UseFlops) begin : g_flops

    logic [Width-1:0] mem_q[Depth];

    always_ff @(posedge clk) begin
      if (en) begin
        if (we) begin
          mem_q[addr] <= wdata;
        end
        rdata <= mem_q[addr];
      end
    end

  end else begin : g_macros

    logic [     BankW-1:0] bank;
    logic [MacroAddrW-1:0] macro_addr;
    logic [     BankW-1:0] bank_q;
    logic [      PadW-1:0] wdata_pad;
    logic [      PadW-1:0] bank_rdata [Banks];

    // An array shallower than one macro uses its low rows
    if (AddrW > MacroAddrW) begin : g_bank_sel
      assign bank       = addr[AddrW-1:MacroAddrW];
      assign macro_addr = addr[MacroAddrW-1:0];
    end else begin : g_one_bank
      assign bank       = '0;
      assign macro_addr = MacroAddrW'(addr);
    end
    assign wdata_pad = PadW'(wdata);

    // Bank of the read in flight
    always_ff @(posedge clk) begin
      if (en) begin
        bank_q <= bank;
      end
    end

    for (genvar b = 0; b < Banks; b++) begin : g_bank
      logic bank_en;

      assign bank_en = en && (bank == BankW'(b));

      for (genvar c = 0; c < Columns; c++) begin : g_col
        if (UseWide) begin : g_256x256
          fakeram7_256x256 u_macro (
              .clk    (clk),
              .ce_in  (bank_en),
              .we_in  (we),
              .addr_in(macro_addr),
              .wd_in  (wdata_pad[c*MacroWidth+:MacroWidth]),
              .rd_out (bank_rdata[b][c*MacroWidth+:MacroWidth])
          );
        end else if (UseDeep) begin : g_2048x39
          fakeram7_2048x39 u_macro (
              .clk    (clk),
              .ce_in  (bank_en),
              .we_in  (we),
              .addr_in(macro_addr),
              .wd_in  (wdata_pad[c*MacroWidth+:MacroWidth]),
              .rd_out (bank_rdata[b][c*MacroWidth+:MacroWidth])
          );
        end else begin : g_256x32
          fakeram7_256x32 u_macro (
              .clk    (clk),
              .ce_in  (bank_en),
              .we_in  (we),
              .addr_in(macro_addr),
              .wd_in  (wdata_pad[c*MacroWidth+:MacroWidth]),
              .rd_out (bank_rdata[b][c*MacroWidth+:MacroWidth])
          );
        end
      end
    end

    logic [Width-1:0] macro_rdata;

    assign macro_rdata = bank_rdata[bank_q][Width-1:0];

    if (HoldReadData) begin : g_hold
      // Read data held until the next read. A macro's output is not defined
      // while ce_in is low, and several units use a read result for a few
      // cycles while they stall.
      logic             read_q;
      logic [Width-1:0] hold_rdata_q;

      always_ff @(posedge clk) begin
        read_q <= en;
        if (read_q) begin
          hold_rdata_q <= macro_rdata;
        end
      end

      assign rdata = read_q ? macro_rdata : hold_rdata_q;
    end else begin : g_no_hold
      assign rdata = macro_rdata;
    end

  end

endmodule
