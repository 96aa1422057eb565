// Both gate list banks as software wrote them, in one RAM. Writes go first,
// then the read-back port, which reads only when its address changes or an
// entry has been written. The run pass takes the clocks that are left.
module abt_egate_list
  import abt_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic                          list_write,
    input logic            [QbvIndexW:0] list_write_addr,
    input abt_gate_entry_t               list_write_entry,

    input  logic            [QbvIndexW:0] readback_addr,
    output abt_gate_entry_t               readback_entry,

    input  logic                          pass_read,
    input  logic            [QbvIndexW:0] pass_addr,
    output logic                          pass_stall,
    output abt_gate_entry_t               pass_entry
);

  localparam int unsigned Rows = 2 * QbvEntries;

  // Read-back wants the RAM
  logic            [QbvIndexW:0] readback_addr_q;
  logic                          stale_q;
  logic                          readback_read;
  logic                          readback_fresh_q;
  abt_gate_entry_t               readback_hold_q;

  assign readback_read = !list_write && (stale_q || (readback_addr != readback_addr_q));
  assign pass_stall    = list_write || readback_read;

  abt_gate_entry_t ram_rdata;

  abt_ram_sp #(
      .Depth(Rows),
      .Width($bits(abt_gate_entry_t))
  ) u_list_ram (
      .clk  (clk),
      .en   (list_write | readback_read | pass_read),
      .we   (list_write),
      .addr (list_write ? list_write_addr : readback_read ? readback_addr : pass_addr),
      .wdata(list_write_entry),
      .rdata(ram_rdata)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      readback_addr_q  <= '0;
      stale_q          <= 1'b1;
      readback_fresh_q <= 1'b0;
      readback_hold_q  <= '0;
    end else begin
      readback_addr_q  <= readback_addr;
      readback_fresh_q <= readback_read;
      if (list_write) begin
        stale_q <= 1'b1;
      end else if (readback_read) begin
        stale_q <= 1'b0;
      end
      if (readback_fresh_q) begin
        readback_hold_q <= ram_rdata;
      end
    end
  end

  assign readback_entry = readback_fresh_q ? ram_rdata : readback_hold_q;
  assign pass_entry     = ram_rdata;

endmodule
