// Indirect access to one stream table of abt_parse. Software stages an
// entry and writes it with a one-cycle strobe, and reads back the entry at
// the same index through a snapshot taken by the low-word read.
module abt_csr_table
  import abt_pkg::*;
#(
    parameter logic        [11:0] Base       = 12'h380,
    parameter int unsigned        NumStreams = Streams
) (
    input logic clk,
    input logic rst_n,

    // Register bus
    input  logic        bus_valid,
    input  logic        bus_write,
    input  logic [11:0] bus_addr,
    input  logic [31:0] bus_wdata,
    output logic        bus_hit,
    output logic        bus_refuse,
    output logic [31:0] bus_rdata,

    // Table port of abt_parse
    output logic                                 table_write,
    output logic              [StreamIndexW-1:0] table_index,
    output abt_stream_entry_t                    table_entry,
    input  abt_stream_entry_t                    table_read_entry
);

  localparam int unsigned DaLoW = 32;
  localparam int unsigned DaHiW = 16;
  localparam int unsigned VidW = 12;
  localparam int unsigned VlanBit = 12;
  localparam int unsigned ClassShift = 16;
  localparam int unsigned HoldBit = 24;
  localparam int unsigned ValidBit = 31;
  localparam int unsigned WriteBit = 31;

  localparam logic [11:0] AddrCtrl = Base + 12'h00;
  localparam logic [11:0] AddrDaLo = Base + 12'h04;
  localparam logic [11:0] AddrDaHi = Base + 12'h08;
  localparam logic [11:0] AddrAttr = Base + 12'h0C;
  localparam logic [11:0] AddrReadDaLo = Base + 12'h10;
  localparam logic [11:0] AddrReadDaHi = Base + 12'h14;
  localparam logic [11:0] AddrReadAttr = Base + 12'h18;

  // Entry fields other than DA
  typedef struct packed {
    logic              valid;
    logic              hold;
    logic [ClassW-1:0] tclass;
    logic              vlan;
    logic [VidW-1:0]   vid;
  } attr_t;

  function automatic logic [31:0] attr_word(input attr_t attr);
    logic [31:0] word;
    word                     = '0;
    word[VidW-1:0]           = attr.vid;
    word[VlanBit]            = attr.vlan;
    word[ClassShift+:ClassW] = attr.tclass;
    word[HoldBit]            = attr.hold;
    word[ValidBit]           = attr.valid;
    return word;
  endfunction

  logic write_en;
  logic read_en;

  assign write_en = bus_valid & bus_write & ~bus_refuse;
  assign read_en  = bus_valid & ~bus_write;
  // A build with fewer streams refuses an index past its table
  logic index_in_range;

  assign index_in_range = ({1'b0, bus_wdata[StreamIndexW-1:0]} < (StreamIndexW + 1)'(NumStreams));
  assign bus_refuse = (bus_addr == AddrReadDaLo) | (bus_addr == AddrReadDaHi) |
                      (bus_addr == AddrReadAttr) | ((bus_addr == AddrCtrl) & ~index_in_range);

  // Index and write strobe
  logic [StreamIndexW-1:0] index_q;
  logic                    write_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      index_q <= '0;
    end else if (write_en && (bus_addr == AddrCtrl)) begin
      index_q <= bus_wdata[StreamIndexW-1:0];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_q <= 1'b0;
    end else begin
      write_q <= write_en & (bus_addr == AddrCtrl) & bus_wdata[WriteBit];
    end
  end

  // Staged entry
  abt_stream_entry_t entry_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      entry_q.da[DaLoW-1:0] <= '0;
    end else if (write_en && (bus_addr == AddrDaLo)) begin
      entry_q.da[DaLoW-1:0] <= bus_wdata;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      entry_q.da[47:DaLoW] <= '0;
    end else if (write_en && (bus_addr == AddrDaHi)) begin
      entry_q.da[47:DaLoW] <= bus_wdata[DaHiW-1:0];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      entry_q.valid  <= 1'b0;
      entry_q.hold   <= 1'b0;
      entry_q.tclass <= '0;
      entry_q.vlan   <= 1'b0;
      entry_q.vid    <= '0;
    end else if (write_en && (bus_addr == AddrAttr)) begin
      entry_q.valid  <= bus_wdata[ValidBit];
      entry_q.hold   <= bus_wdata[HoldBit];
      entry_q.tclass <= bus_wdata[ClassShift+:ClassW];
      entry_q.vlan   <= bus_wdata[VlanBit];
      entry_q.vid    <= bus_wdata[VidW-1:0];
    end
  end

  assign table_write = write_q;
  assign table_index = index_q;
  assign table_entry = entry_q;

  // Read-back snapshot
  attr_t staged_attr;
  attr_t read_attr;

  always_comb begin
    staged_attr.valid  = entry_q.valid;
    staged_attr.hold   = entry_q.hold;
    staged_attr.tclass = entry_q.tclass;
    staged_attr.vlan   = entry_q.vlan;
    staged_attr.vid    = entry_q.vid;
    read_attr.valid    = table_read_entry.valid;
    read_attr.hold     = table_read_entry.hold;
    read_attr.tclass   = table_read_entry.tclass;
    read_attr.vlan     = table_read_entry.vlan;
    read_attr.vid      = table_read_entry.vid;
  end

  attr_t             attr_snap_q;
  logic  [DaHiW-1:0] da_hi_snap_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      attr_snap_q  <= '0;
      da_hi_snap_q <= '0;
    end else if (read_en && (bus_addr == AddrReadDaLo)) begin
      attr_snap_q  <= read_attr;
      da_hi_snap_q <= table_read_entry.da[47:DaLoW];
    end
  end

  // Read
  always_comb begin
    bus_hit   = 1'b1;
    bus_rdata = '0;
    unique case (bus_addr)
      AddrCtrl:     bus_rdata = 32'(index_q);
      AddrDaLo:     bus_rdata = entry_q.da[DaLoW-1:0];
      AddrDaHi:     bus_rdata = 32'(entry_q.da[47:DaLoW]);
      AddrAttr:     bus_rdata = attr_word(staged_attr);
      AddrReadDaLo: bus_rdata = table_read_entry.da[DaLoW-1:0];
      AddrReadDaHi: bus_rdata = 32'(da_hi_snap_q);
      AddrReadAttr: bus_rdata = attr_word(attr_snap_q);
      default:      bus_hit = 1'b0;
    endcase
  end

endmodule
