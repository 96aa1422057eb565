// Staging FIFO for frame beats. Entries move one place toward the output
// whenever a beat leaves, so the head is always in the first place and the
// output needs no read multiplexer. Handshakes match abt_sync_fifo.
module abt_egate_stage #(
    parameter  int unsigned Width  = 8,
    parameter  int unsigned Depth  = 4,
    localparam int unsigned CountW = $clog2(Depth + 1)
) (
    input logic clk,
    input logic rst_n,

    input  logic             in_valid,
    output logic             in_ready,
    input  logic [Width-1:0] in_data,

    output logic             out_valid,
    input  logic             out_ready,
    output logic [Width-1:0] out_data,

    output logic [CountW-1:0] count
);

  logic [ Width-1:0] mem_q     [Depth];
  logic [CountW-1:0] count_q;
  logic              push;
  logic              pop;
  logic [CountW-1:0] push_slot;

  assign in_ready  = (count_q != CountW'(Depth));
  assign out_valid = (count_q != '0);
  assign push      = in_valid & in_ready;
  assign pop       = out_valid & out_ready;
  assign out_data  = mem_q[0];
  assign count     = count_q;

  // A beat pushed while one leaves lands one place lower
  assign push_slot = pop ? count_q - 1'b1 : count_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_q <= '0;
    end else if (push != pop) begin
      count_q <= push ? count_q + 1'b1 : count_q - 1'b1;
    end
  end

  for (genvar i = 0; i < Depth; i++) begin : g_slot
    logic load;

    assign load = push && (push_slot == CountW'(i));

    if (i == Depth - 1) begin : g_last
      always_ff @(posedge clk) begin
        if (load) begin
          mem_q[i] <= in_data;
        end
      end
    end else begin : g_inner
      always_ff @(posedge clk) begin
        if (load) begin
          mem_q[i] <= in_data;
        end else if (pop) begin
          mem_q[i] <= mem_q[i+1];
        end
      end
    end
  end

endmodule
