// Data RAM of the buffer with its port arbiter. Row writes from the write
// port always go first, because the write port keeps no copy of a row. A
// frame writes at most two rows in consecutive cycles and then leaves the
// RAM free for at least three, which the read engine is sized for.
module abt_bufm_data #(
    parameter int unsigned NumCells = 2048,
    localparam int unsigned Rows = 2 * NumCells,
    localparam int unsigned RowAddrW = $clog2(Rows),
    localparam int unsigned RowW = abt_pkg::RowW
) (
    input logic clk,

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

  logic grant_write;
  logic grant_read;

  assign grant_write = write_valid;
  assign grant_read  = read_valid && !write_valid;
  assign write_ready = grant_write;
  assign read_ready  = grant_read;

  abt_ram_sp #(
      .Depth       (Rows),
      .Width       (RowW),
      .HoldReadData(1'b0)
  ) u_data_ram (
      .clk  (clk),
      .en   (grant_write || grant_read),
      .we   (grant_write),
      .addr (grant_write ? write_addr : read_addr),
      .wdata(write_data),
      .rdata(read_data)
  );

endmodule
