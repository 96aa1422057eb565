// Stream attribute table of the radio ingress parser: valid, hold and class of
// each of the 256 streams, in flops, with a registered lookup port and a
// registered read-back port.
module abt_parse_attr
  import abt_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input  logic                                 table_write,
    input  logic              [StreamIndexW-1:0] table_index,
    // verilator lint_off UNUSEDSIGNAL
    // The lookup key fields are used only on the Ethernet side
    input  abt_stream_entry_t                    table_entry,
    // verilator lint_on UNUSEDSIGNAL
    output abt_stream_entry_t                    table_read_entry,

    input  logic                    lookup_valid,
    input  logic [StreamIndexW-1:0] lookup_index,
    output logic                    result_entry_valid,
    output logic                    result_hold,
    output logic [      ClassW-1:0] result_tclass
);

  typedef struct packed {
    logic              hold;
    logic [ClassW-1:0] tclass;
  } attr_t;

  // Table storage
  // Packed arrays with one write enable per entry, so that synthesis keeps
  // the table in flops and never infers a memory.
  logic  [Streams-1:0] entry_valid_q;
  attr_t [Streams-1:0] entry_attr_q;
  logic  [Streams-1:0] entry_write;

  always_comb begin
    for (int i = 0; i < Streams; i++) begin
      entry_write[i] = table_write && (table_index == StreamIndexW'(i));
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      entry_valid_q <= '0;
    end else begin
      for (int i = 0; i < Streams; i++) begin
        if (entry_write[i]) begin
          entry_valid_q[i] <= table_entry.valid;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int i = 0; i < Streams; i++) begin
      if (entry_write[i]) begin
        entry_attr_q[i] <= '{hold: table_entry.hold, tclass: table_entry.tclass};
      end
    end
  end

  // Read back, fields of the Ethernet key read as zero
  abt_stream_entry_t read_entry_q;

  always_ff @(posedge clk) begin
    read_entry_q <= '{
        valid: entry_valid_q[table_index],
        hold: entry_attr_q[table_index].hold,
        tclass: entry_attr_q[table_index].tclass,
        vlan: 1'b0,
        vid: '0,
        da: '0
    };
  end

  assign table_read_entry = read_entry_q;

  // Lookup
  logic  result_entry_valid_q;
  attr_t result_attr_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      result_entry_valid_q <= 1'b0;
    end else if (lookup_valid) begin
      result_entry_valid_q <= entry_valid_q[lookup_index];
    end
  end

  always_ff @(posedge clk) begin
    if (lookup_valid) begin
      result_attr_q <= entry_attr_q[lookup_index];
    end
  end

  assign result_entry_valid = result_entry_valid_q;
  assign result_hold = result_attr_q.hold;
  assign result_tclass = result_attr_q.tclass;

endmodule
