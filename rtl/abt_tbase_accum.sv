// Skewed 96-bit time accumulator for abt_tbase. The value is held in three
// 32-bit segments with registered carries, and each segment runs one cycle
// behind the one below it, so no add spans more than 32 bits. Delayed copies
// of the lower segments put a coherent value on the output three cycles
// after the inputs. An adjustment either adds an 80-bit signed step, which
// is reported as given even when it was added negated, or only measures
// how far a load value lies from the upper 80 bits and reports that.
module abt_tbase_accum
  import abt_pkg::*;
#(
    localparam int unsigned IncrW  = 40,
    localparam int unsigned SegW   = 32,
    localparam int unsigned AccumW = 3 * SegW
) (
    input  logic                     clk,
    input  logic                     rst_n,
    input  logic        [ IncrW-1:0] incr,
    input  logic                     adjust_valid,
    input  logic                     adjust_measure,
    input  logic                     adjust_negate,
    input  abt_offset_t              adjust_value,
    output logic        [AccumW-1:0] value,
    output logic                     change_valid,
    output logic                     measure_valid,
    output abt_offset_t              change
);

  localparam int unsigned HiddenW = 16;
  localparam int unsigned CarryW = 2;

  typedef struct packed {
    logic        valid;
    logic        measure;
    abt_offset_t value;
  } adjust_t;

  // Segment addends
  logic [  SegW-1:0] step0;
  logic [  SegW-1:0] step1;
  logic [  SegW-1:0] step2;
  logic              carry_in;
  logic [AccumW-1:0] step_wide;

  always_comb begin
    step_wide = {adjust_value, HiddenW'(0)};
    if (adjust_negate) begin
      step_wide = ~step_wide;
    end
  end

  // Segment 0 (fraction and hidden bits), cycle 0
  logic [       SegW-1:0] seg0_q;
  logic [     CarryW-1:0] carry0_q;
  logic [SegW+CarryW-1:0] sum0;
  logic [      HiddenW:0] diff0;
  logic                   borrow0_q;
  logic [    HiddenW-1:0] change0_q;

  assign step0 = (adjust_valid && !adjust_measure) ? step_wide[SegW-1:0] : '0;
  assign carry_in = adjust_valid && !adjust_measure && adjust_negate;
  assign sum0     = (SegW + CarryW)'(seg0_q) + (SegW + CarryW)'(incr[SegW-1:0]) +
      (SegW + CarryW)'(step0) + (SegW + CarryW)'(carry_in);
  assign diff0 = {1'b0, adjust_value[HiddenW-1:0]} - {1'b0, seg0_q[SegW-1:HiddenW]};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seg0_q    <= '0;
      carry0_q  <= '0;
      borrow0_q <= 1'b0;
      change0_q <= '0;
    end else begin
      seg0_q    <= sum0[SegW-1:0];
      carry0_q  <= sum0[SegW+:CarryW];
      borrow0_q <= diff0[HiddenW];
      change0_q <= diff0[HiddenW-1:0];
    end
  end

  // Stage 1 operands
  adjust_t                  adjust1_q;
  logic    [IncrW-SegW-1:0] incr1_q;
  logic    [      SegW-1:0] step1_wide_q;
  logic    [      SegW-1:0] step2_wide_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      adjust1_q    <= '0;
      incr1_q      <= '0;
      step1_wide_q <= '0;
      step2_wide_q <= '0;
    end else begin
      adjust1_q    <= '{valid: adjust_valid, measure: adjust_measure, value: adjust_value};
      incr1_q      <= incr[IncrW-1:SegW];
      step1_wide_q <= step_wide[2*SegW-1:SegW];
      step2_wide_q <= step_wide[3*SegW-1:2*SegW];
    end
  end

  // Segment 1 (nanoseconds 31:0), cycle 1
  logic [       SegW-1:0] seg1_q;
  logic [     CarryW-1:0] carry1_q;
  logic [SegW+CarryW-1:0] sum1;
  logic [         SegW:0] diff1;
  logic                   borrow1_q;
  logic [       SegW-1:0] change1_q;
  logic [    HiddenW-1:0] change0_d_q;

  assign step1 = (adjust1_q.valid && !adjust1_q.measure) ? step1_wide_q : '0;
  assign sum1  = (SegW + CarryW)'(seg1_q) + (SegW + CarryW)'(incr1_q) +
      (SegW + CarryW)'(step1) + (SegW + CarryW)'(carry0_q);
  assign diff1 = {1'b0, adjust1_q.value[HiddenW+:SegW]} - {1'b0, seg1_q} - (SegW + 1)'(borrow0_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seg1_q      <= '0;
      carry1_q    <= '0;
      borrow1_q   <= 1'b0;
      change1_q   <= '0;
      change0_d_q <= '0;
    end else begin
      seg1_q      <= sum1[SegW-1:0];
      carry1_q    <= sum1[SegW+:CarryW];
      borrow1_q   <= diff1[SegW];
      change1_q   <= diff1[SegW-1:0];
      change0_d_q <= change0_q;
    end
  end

  // Stage 2 operands
  adjust_t            adjust2_q;
  logic    [SegW-1:0] step2_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      adjust2_q <= '0;
      step2_q   <= '0;
    end else begin
      adjust2_q <= adjust1_q;
      step2_q   <= step2_wide_q;
    end
  end

  // Segment 2 (nanoseconds 63:32), cycle 2
  logic [SegW-1:0] seg2_q;
  logic [SegW-1:0] diff2;

  assign step2 = (adjust2_q.valid && !adjust2_q.measure) ? step2_q : '0;
  assign diff2 = adjust2_q.value[HiddenW+SegW+:SegW] - seg2_q - SegW'(borrow1_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seg2_q <= '0;
    end else begin
      seg2_q <= seg2_q + step2 + SegW'(carry1_q);
    end
  end

  // Aligned copies of the lower segments
  logic [SegW-1:0] seg0_d1_q;
  logic [SegW-1:0] seg0_d2_q;
  logic [SegW-1:0] seg1_d1_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seg0_d1_q <= '0;
      seg0_d2_q <= '0;
      seg1_d1_q <= '0;
    end else begin
      seg0_d1_q <= seg0_q;
      seg0_d2_q <= seg0_d1_q;
      seg1_d1_q <= seg1_q;
    end
  end

  assign value = {seg2_q, seg1_d1_q, seg0_d2_q};

  // Change report, aligned with the value that first shows it
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      change_valid  <= 1'b0;
      measure_valid <= 1'b0;
      change        <= '0;
    end else begin
      change_valid  <= adjust2_q.valid && !adjust2_q.measure;
      measure_valid <= adjust2_q.valid && adjust2_q.measure;
      if (adjust2_q.valid) begin
        if (adjust2_q.measure) begin
          change <= {diff2, change1_q, change0_d_q};
        end else begin
          change <= adjust2_q.value;
        end
      end
    end
  end

endmodule
