// Stream table of the Ethernet ingress parser, a CAM of NumStreams entries
// (256 at full size) in flops keyed by DA, tag flag and VID. The key is registered, compared against every
// entry in one cycle with the lowest match found inside each group of 16, and
// the lowest matching group is chosen in the next cycle. All table contents
// used by a lookup are read in its compare cycle.
module abt_parse_cam
  import abt_pkg::*;
#(
    parameter int unsigned NumStreams = Streams
) (
    input logic clk,
    input logic rst_n,

    input  logic                                 table_write,
    input  logic              [StreamIndexW-1:0] table_index,
    // verilator lint_off UNUSEDSIGNAL
    // The hold flag has no meaning on the Ethernet side and is not stored
    input  abt_stream_entry_t                    table_entry,
    // verilator lint_on UNUSEDSIGNAL
    output abt_stream_entry_t                    table_read_entry,

    input logic        lookup_valid,
    input logic [47:0] lookup_da,
    input logic        lookup_vlan,
    input logic [11:0] lookup_vid,

    output logic                    result_valid,
    output logic                    result_hit,
    output logic [StreamIndexW-1:0] result_index,
    output logic [      ClassW-1:0] result_tclass
);

  localparam int unsigned GroupSize = 16;
  localparam int unsigned Groups = NumStreams / GroupSize;
  localparam int unsigned LocalW = $clog2(GroupSize);
  localparam int unsigned EntryW = $clog2(NumStreams);

  typedef struct packed {
    logic [47:0] da;
    logic        vlan;
    logic [11:0] vid;
  } key_t;

  typedef struct packed {
    logic              hit;
    logic [LocalW-1:0] index;
    logic [ClassW-1:0] tclass;
  } group_result_t;

  // Table storage
  // Packed arrays with one write enable per entry, so that synthesis keeps
  // the table in flops and never infers a memory.
  logic [NumStreams-1:0]             entry_valid_q;
  logic [NumStreams-1:0][ClassW-1:0] entry_tclass_q;
  key_t [NumStreams-1:0]             entry_key_q;
  logic [NumStreams-1:0]             entry_write;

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
        entry_tclass_q[i] <= table_entry.tclass;
        entry_key_q[i] <= '{da: table_entry.da, vlan: table_entry.vlan, vid: table_entry.vid};
      end
    end
  end

  // Read back, an index past NumStreams reads as zero
  logic                           table_in_range;
  logic              [EntryW-1:0] table_entry_index;
  abt_stream_entry_t              read_entry_q;

  assign table_in_range = ({1'b0, table_index} < (StreamIndexW + 1)'(NumStreams));
  assign table_entry_index = table_index[EntryW-1:0];

  always_ff @(posedge clk) begin
    read_entry_q <= '0;
    if (table_in_range) begin
      read_entry_q <= '{
          valid: entry_valid_q[table_entry_index],
          hold: 1'b0,
          tclass: entry_tclass_q[table_entry_index],
          vlan: entry_key_q[table_entry_index].vlan,
          vid: entry_key_q[table_entry_index].vid,
          da: entry_key_q[table_entry_index].da
      };
    end
  end

  assign table_read_entry = read_entry_q;

  // Key register
  logic lookup_valid_q1;
  key_t lookup_key_q1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lookup_valid_q1 <= 1'b0;
    end else begin
      lookup_valid_q1 <= lookup_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (lookup_valid) begin
      lookup_key_q1 <= '{da: lookup_da, vlan: lookup_vlan, vid: lookup_vid & {12{lookup_vlan}}};
    end
  end

  // Compare, lowest match per group
  logic          [NumStreams-1:0] entry_match;
  group_result_t                  group_next  [Groups];

  always_comb begin
    for (int i = 0; i < NumStreams; i++) begin
      entry_match[i] = entry_valid_q[i]
          && (entry_key_q[i].da == lookup_key_q1.da)
          && (entry_key_q[i].vlan == lookup_key_q1.vlan)
          && (!lookup_key_q1.vlan || (entry_key_q[i].vid == lookup_key_q1.vid));
    end
  end

  always_comb begin
    for (int g = 0; g < Groups; g++) begin
      group_next[g] = '0;
      for (int j = GroupSize - 1; j >= 0; j--) begin
        if (entry_match[g*GroupSize+j]) begin
          group_next[g].hit = 1'b1;
          group_next[g].index = LocalW'(j);
          group_next[g].tclass = entry_tclass_q[g*GroupSize+j];
        end
      end
    end
  end

  logic          lookup_valid_q2;
  group_result_t group_result_q2 [Groups];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lookup_valid_q2 <= 1'b0;
    end else begin
      lookup_valid_q2 <= lookup_valid_q1;
    end
  end

  always_ff @(posedge clk) begin
    if (lookup_valid_q1) begin
      group_result_q2 <= group_next;
    end
  end

  // Lowest matching group
  logic                    final_hit;
  logic [StreamIndexW-1:0] final_index;
  logic [      ClassW-1:0] final_tclass;

  always_comb begin
    final_hit = 1'b0;
    final_index = '0;
    final_tclass = '0;
    for (int g = Groups - 1; g >= 0; g--) begin
      if (group_result_q2[g].hit) begin
        final_hit = 1'b1;
        final_index = StreamIndexW'(g * GroupSize) | StreamIndexW'(group_result_q2[g].index);
        final_tclass = group_result_q2[g].tclass;
      end
    end
  end

  logic                    result_valid_q3;
  logic                    result_hit_q3;
  logic [StreamIndexW-1:0] result_index_q3;
  logic [      ClassW-1:0] result_tclass_q3;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      result_valid_q3 <= 1'b0;
    end else begin
      result_valid_q3 <= lookup_valid_q2;
    end
  end

  always_ff @(posedge clk) begin
    if (lookup_valid_q2) begin
      result_hit_q3 <= final_hit;
      result_index_q3 <= final_index;
      result_tclass_q3 <= final_tclass;
    end
  end

  assign result_valid = result_valid_q3;
  assign result_hit = result_hit_q3;
  assign result_index = result_index_q3;
  assign result_tclass = result_tclass_q3;

endmodule
