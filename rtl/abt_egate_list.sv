// Gate list banks in flops. We keep every entry of both banks as software
// wrote it, beside the end offsets that the run pass derives for a bank
// before it comes into force. The lookup compares against all end offsets
// of the running bank at once. Two registered read ports serve the
// read-back and, shared, the run pass and the cycle engine.
module abt_egate_list
  import abt_pkg::*;
  import abt_egate_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic                          list_write,
    input logic            [QbvIndexW:0] list_write_addr,
    input abt_gate_entry_t               list_write_entry,

    input logic               end_write,
    input logic [QbvIndexW:0] end_write_addr,
    input logic [       31:0] end_write_ns,

    input  logic            [QbvIndexW:0] readback_addr,
    output abt_gate_entry_t               readback_entry,

    input  logic            [QbvIndexW:0] slot_read_addr,
    output abt_egate_slot_t               slot_read,

    output logic [1:0][QbvEntries-1:0][31:0] list_ends
);

  localparam int unsigned Rows = 2 * QbvEntries;

  // Packed, so that synthesis keeps them in flops
  abt_gate_entry_t [Rows-1:0]       entries_q;
  logic            [Rows-1:0][31:0] ends_q;

  always_ff @(posedge clk) begin
    if (list_write) begin
      entries_q[list_write_addr] <= list_write_entry;
    end
    if (end_write) begin
      ends_q[end_write_addr] <= end_write_ns;
    end
  end

  assign list_ends = ends_q;

  // Entry with its offsets
  function automatic abt_egate_slot_t slot_at(input logic [QbvIndexW:0] addr);
    abt_egate_slot_t slot;
    slot.gates    = entries_q[addr].gates;
    slot.interval = entries_q[addr].interval;
    slot.end_ns   = ends_q[addr];
    slot.start_ns = (addr[QbvIndexW-1:0] == '0) ? 32'd0 : ends_q[addr-1'b1];
    return slot;
  endfunction

  // Read ports
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      readback_entry <= '0;
      slot_read      <= '0;
    end else begin
      readback_entry <= entries_q[readback_addr];
      slot_read      <= slot_at(slot_read_addr);
    end
  end

endmodule
