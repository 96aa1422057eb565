// Asynchronous assert, synchronous release of the block reset
module abt_reset_sync #(
    parameter int unsigned Stages = 2
) (
    input  logic clk,
    input  logic rst_n,
    output logic rst_sync_n
);

  // The last stage is the block's asynchronous reset, which Verilator sees as
  // a net flopped both ways. That is the purpose of a reset synchronizer.
  /* verilator lint_off SYNCASYNCNET */
  logic [Stages-1:0] sync_q;
  /* verilator lint_on SYNCASYNCNET */

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sync_q <= '0;
    end else begin
      sync_q <= {sync_q[Stages-2:0], 1'b1};
    end
  end

  assign rst_sync_n = sync_q[Stages-1];

endmodule
