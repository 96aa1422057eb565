// FIFO invariants, bound to every abt_sync_fifo
module abt_sync_fifo_checker #(
    parameter int unsigned Width  = 8,
    parameter int unsigned Depth  = 4,
    parameter int unsigned CountW = 3
) (
    input logic              clk,
    input logic              rst_n,
    input logic              in_valid,
    input logic              in_ready,
    input logic [ Width-1:0] in_data,
    input logic              out_valid,
    input logic              out_ready,
    input logic [ Width-1:0] out_data,
    input logic [CountW-1:0] count
);

  // Fill level bounds
  assert property (@(posedge clk) disable iff (!rst_n) count <= CountW'(Depth));
  assert property (@(posedge clk) disable iff (!rst_n) out_valid == (count != '0));
  assert property (@(posedge clk) disable iff (!rst_n) in_ready == (count != CountW'(Depth)));

  // Level follows the handshakes
  assert property (@(posedge clk) disable iff (!rst_n)
    (in_valid && in_ready && !(out_valid && out_ready)) |=> count == $past(
      count
  ) + 1'b1);
  assert property (@(posedge clk) disable iff (!rst_n)
    (!(in_valid && in_ready) && out_valid && out_ready) |=> count == $past(
      count
  ) - 1'b1);

  // Head holds until popped
  assert property (@(posedge clk) disable iff (!rst_n)
    (out_valid && !out_ready) |=> (out_valid && out_data == $past(
      out_data
  )));

endmodule

bind abt_sync_fifo abt_sync_fifo_checker #(
    .Width (Width),
    .Depth (Depth),
    .CountW(CountW)
) u_abt_sync_fifo_checker (
    .clk      (clk),
    .rst_n    (rst_n),
    .in_valid (in_valid),
    .in_ready (in_ready),
    .in_data  (in_data),
    .out_valid(out_valid),
    .out_ready(out_ready),
    .out_data (out_data),
    .count    (count)
);
