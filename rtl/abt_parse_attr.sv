// Stream attribute table of the radio ingress parser: valid, hold and class of
// each stream, in flops, with a registered lookup port and a registered
// read-back port. An index past NumStreams reads as an invalid entry.
module abt_parse_attr
  import abt_pkg::*;
#(
    parameter int unsigned NumStreams = Streams
) (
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

  localparam int unsigned EntryW = $clog2(NumStreams);

  // Index range
  logic              table_in_range;
  logic              lookup_in_range;
  logic [EntryW-1:0] table_entry_index;
  logic [EntryW-1:0] lookup_entry_index;

  assign table_in_range = ({1'b0, table_index} < (StreamIndexW + 1)'(NumStreams));
  assign lookup_in_range = ({1'b0, lookup_index} < (StreamIndexW + 1)'(NumStreams));
  assign table_entry_index = table_index[EntryW-1:0];
  assign lookup_entry_index = lookup_index[EntryW-1:0];

  // Table storage
  // Packed arrays with one write enable per entry, so that synthesis keeps
  // the table in flops and never infers a memory.
  logic  [NumStreams-1:0] entry_valid_q;
  attr_t [NumStreams-1:0] entry_attr_q;
  logic  [NumStreams-1:0] entry_write;

  always_comb begin
    for (int i = 0; i < NumStreams; i++) begin
      entry_write[i] = table_write && (table_index == StreamIndexW'(i));
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      entry_valid_q <= '0;
    end else begin
      for (int i = 0; i < NumStreams; i++) begin
        if (entry_write[i]) begin
          entry_valid_q[i] <= table_entry.valid;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int i = 0; i < NumStreams; i++) begin
      if (entry_write[i]) begin
        entry_attr_q[i] <= '{hold: table_entry.hold, tclass: table_entry.tclass};
      end
    end
  end

  // Read back, fields of the Ethernet key read as zero
  abt_stream_entry_t read_entry_q;

  always_ff @(posedge clk) begin
    read_entry_q <= '{
        valid: table_in_range && entry_valid_q[table_entry_index],
        hold: table_in_range && entry_attr_q[table_entry_index].hold,
        tclass: table_in_range ? entry_attr_q[table_entry_index].tclass : '0,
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
      result_entry_valid_q <= lookup_in_range && entry_valid_q[lookup_entry_index];
    end
  end

  always_ff @(posedge clk) begin
    if (lookup_valid) begin
      result_attr_q <= entry_attr_q[lookup_entry_index];
    end
  end

  assign result_entry_valid = result_entry_valid_q;
  assign result_hold = result_attr_q.hold;
  assign result_tclass = result_attr_q.tclass;

endmodule
