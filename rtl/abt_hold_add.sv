// Three-stage 80-bit adder for the hold unit, one 32-bit segment a stage
module abt_hold_add (
    input  logic        clk,
    input  logic        rst_n,
    input  logic        en,
    input  logic [79:0] a,
    input  logic [79:0] b,
    input  logic        carry_in,
    output logic [79:0] sum
);

  localparam int unsigned SegW = 32;
  localparam int unsigned TopW = 80 - 2 * SegW;

  logic [SegW-1:0] low_q1;
  logic            carry_q1;
  logic [    47:0] a_upper_q1;
  logic [    47:0] b_upper_q1;
  logic [SegW-1:0] low_q2;
  logic [SegW-1:0] mid_q2;
  logic            carry_q2;
  logic [TopW-1:0] a_top_q2;
  logic [TopW-1:0] b_top_q2;
  logic [  SegW:0] low_sum;
  logic [  SegW:0] mid_sum;

  assign low_sum = {1'b0, a[SegW-1:0]} + {1'b0, b[SegW-1:0]} + {{SegW{1'b0}}, carry_in};
  assign mid_sum = {1'b0, a_upper_q1[SegW-1:0]} + {1'b0, b_upper_q1[SegW-1:0]} +
                   {{SegW{1'b0}}, carry_q1};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      low_q1     <= '0;
      carry_q1   <= 1'b0;
      a_upper_q1 <= '0;
      b_upper_q1 <= '0;
      low_q2     <= '0;
      mid_q2     <= '0;
      carry_q2   <= 1'b0;
      a_top_q2   <= '0;
      b_top_q2   <= '0;
      sum        <= '0;
    end else if (en) begin
      // Low segment
      low_q1     <= low_sum[SegW-1:0];
      carry_q1   <= low_sum[SegW];
      a_upper_q1 <= a[79:SegW];
      b_upper_q1 <= b[79:SegW];

      // Middle segment
      low_q2     <= low_q1;
      mid_q2     <= mid_sum[SegW-1:0];
      carry_q2   <= mid_sum[SegW];
      a_top_q2   <= a_upper_q1[47:SegW];
      b_top_q2   <= b_upper_q1[47:SegW];

      // Top segment
      sum        <= {a_top_q2 + b_top_q2 + {{(TopW - 1) {1'b0}}, carry_q2}, mid_q2, low_q2};
    end
  end

endmodule
