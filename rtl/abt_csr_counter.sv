// Saturating event counter. An increment in the cycle of a clear is kept,
// so the counter then holds the increment instead of 0.
module abt_csr_counter #(
    parameter int unsigned Width = 32,
    parameter int unsigned IncW  = 1
) (
    input  logic             clk,
    input  logic             rst_n,
    input  logic             clear,
    input  logic [ IncW-1:0] inc,
    output logic [Width-1:0] count
);

  logic [Width-1:0] count_q;
  logic [Width-1:0] base;
  logic [  Width:0] sum;
  logic [Width-1:0] count_d;
  logic             count_en;

  assign base     = clear ? '0 : count_q;
  assign sum      = {1'b0, base} + (Width + 1)'(inc);
  assign count_d  = sum[Width] ? '1 : sum[Width-1:0];
  assign count_en = clear | (inc != '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_q <= '0;
    end else if (count_en) begin
      count_q <= count_d;
    end
  end

  assign count = count_q;

endmodule
