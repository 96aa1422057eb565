// Assertions of abt_tbase
module abt_tbase_checker
  import abt_pkg::*;
(
    input logic           clk,
    input logic           rst_n,
    input abt_tbase_ctl_t csr_tbase_ctl,
    input abt_time_t      tbase_local_time,
    input abt_time_t      tbase_sched_time,
    input abt_offset_t    tbase_sched_offset,
    input abt_step_t      tbase_step,
    input logic           tbase_csr_busy
);

  localparam logic [TimeW-1:0] LargestAdvance = TimeW'(1) << 25;

  logic [TimeW-1:0] local_advance;
  logic [TimeW-1:0] sched_advance;
  logic [TimeW-1:0] offset_expected;
  logic [TimeW-1:0] local_past;
  logic [TimeW-1:0] sched_past;
  logic [TimeW-1:0] offset_past;
  logic             past_valid_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      past_valid_q <= 1'b0;
      local_past   <= '0;
      sched_past   <= '0;
      offset_past  <= '0;
    end else begin
      past_valid_q <= 1'b1;
      local_past   <= tbase_local_time;
      sched_past   <= tbase_sched_time;
      offset_past  <= tbase_sched_offset;
    end
  end

  assign local_advance   = tbase_local_time - local_past;
  assign sched_advance   = tbase_sched_time - sched_past;
  assign offset_expected = offset_past - tbase_step.size;

  // Coherent exports
  a_offset_coherent :
  assert property (@(posedge clk) disable iff (!rst_n)
    (tbase_sched_time - tbase_local_time) == tbase_sched_offset);

  a_offset_not_negative :
  assert property (@(posedge clk) disable iff (!rst_n) !tbase_sched_offset[TimeW-1]);

  // Schedule time never runs backward
  a_sched_forward :
  assert property (@(posedge clk) disable iff (!rst_n) past_valid_q |-> !sched_advance[TimeW-1]);

  // Between steps local time advances by one increment
  a_local_advance :
  assert property (@(posedge clk) disable iff (!rst_n)
    past_valid_q && !tbase_step.valid |-> local_advance < LargestAdvance);

  a_offset_steady :
  assert property (@(posedge clk) disable iff (!rst_n)
    past_valid_q && !tbase_step.valid |-> tbase_sched_offset == offset_past);

  a_offset_backward :
  assert property (@(posedge clk) disable iff (!rst_n)
    past_valid_q && tbase_step.valid && tbase_step.size[TimeW-1] |->
      tbase_sched_offset == offset_expected);

  a_offset_forward :
  assert property (@(posedge clk) disable iff (!rst_n)
    past_valid_q && tbase_step.valid && !tbase_step.size[TimeW-1] |->
      tbase_sched_offset == offset_past);

  a_outputs_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {tbase_local_time, tbase_sched_time, tbase_sched_offset, tbase_step.valid, tbase_csr_busy}
  ));

  // Commands are the csr's to check
  logic unused_ctl;

  assign unused_ctl = ^csr_tbase_ctl;

endmodule

bind abt_tbase abt_tbase_checker u_abt_tbase_checker (.*);
