// Data RAM of the buffer with its port arbiter. Row writes from the write
// port and row reads from the read engine share the one-port RAM, taking
// turns when both are waiting, so each side gets at least every other cycle.
module abt_bufm_data #(
    parameter int unsigned NumCells = 2048,
    localparam int unsigned Rows = 2 * NumCells,
    localparam int unsigned RowAddrW = $clog2(Rows),
    localparam int unsigned RowW = abt_pkg::RowW
) (
    input logic clk,
    input logic rst_n,

    // Row writes
    input  logic                write_valid,
    output logic                write_ready,
    input  logic [RowAddrW-1:0] write_addr,
    input  logic [    RowW-1:0] write_data,

    // Row reads, data one cycle after the grant
    input  logic                read_valid,
    output logic                read_ready,
    input  logic [RowAddrW-1:0] read_addr,
    output logic [    RowW-1:0] read_data
);

  logic last_write_q;
  logic grant_write;
  logic grant_read;

  // Turn taking
  assign grant_write = write_valid && (!read_valid || !last_write_q);
  assign grant_read  = read_valid && !grant_write;
  assign write_ready = grant_write;
  assign read_ready  = grant_read;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_write_q <= 1'b0;
    end else if (grant_write || grant_read) begin
      last_write_q <= grant_write;
    end
  end

  abt_ram_sp #(
      .Depth(Rows),
      .Width(RowW)
  ) u_data_ram (
      .clk  (clk),
      .en   (grant_write || grant_read),
      .we   (grant_write),
      .addr (grant_write ? write_addr : read_addr),
      .wdata(write_data),
      .rdata(read_data)
  );

endmodule
