// Proof stand-in for the one-port RAM wrapper. Arrays narrower than a data
// row behave like the wrapper (registered read, old data on a read during a
// write, no mask) but keep every word in a register of its own, so that the
// checker can look at each one. Data rows read back as unconstrained
// values, because no property depends on frame bytes.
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

  if (Width >= abt_pkg::RowW) begin : g_abstract

    (* anyseq *) logic [Width-1:0] any_data;

    assign rdata = any_data;

    logic unused;
    assign unused = ^{clk, en, we, addr, wdata};

  end else begin : g_flops

    logic [Width-1:0] words[Depth];

    for (genvar i = 0; i < Depth; i++) begin : g_word
      logic [Width-1:0] q;

      always_ff @(posedge clk) begin
        if (en && we && addr == AddrW'(i)) begin
          q <= wdata;
        end
      end

      assign words[i] = q;
    end

    always_ff @(posedge clk) begin
      if (en) begin
        rdata <= words[addr];
      end
    end

  end

endmodule
