// Assertions of abt_parse, bound into every instance
module abt_parse_checker
  import abt_pkg::*;
#(
    parameter bit Radio = 1'b0
) (
    input logic                  clk,
    input logic                  rst_n,
    input logic                  init_done,
    input logic                  s_tvalid,
    input logic                  s_tready,
    input logic      [KeepW-1:0] s_tkeep,
    input logic                  s_tlast,
    input logic                  parse_bufm_valid,
    // verilator lint_off UNUSEDSIGNAL
    // Only keep and last are checked
    input abt_beat_t             parse_bufm_beat,
    // verilator lint_on UNUSEDSIGNAL
    input logic                  parse_bufm_commit,
    input logic                  parse_csr_drop_valid,
    input abt_drop_e             parse_csr_drop_reason,
    input logic                  front_startup_q,
    input logic                  release_valid,
    input logic                  release_cut_q,
    input logic      [     13:0] release_index_q,
    input logic      [ LenW-4:0] frame_cut_index,
    input logic                  release_valid_q2,
    input logic                  release_last_q2,
    input logic                  release_cut_q2,
    input logic                  end_valid_q2
);

  function automatic logic keep_ok(input logic [KeepW-1:0] keep);
    return (keep != '0) && ((keep & (keep + 1'b1)) == '0);
  endfunction

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // Input port
  a_ready_sticky :
  assert property (s_tready |=> s_tready);

  a_ready_after_init :
  assert property ($rose(s_tready) |-> $past(init_done));

  a_input_keep :
  assert property (s_tvalid && s_tready |-> keep_ok(s_tkeep) && (s_tlast || (s_tkeep == '1)));

  // Beats toward bufm
  a_output_keep :
  assert property (parse_bufm_valid |-> keep_ok(
      parse_bufm_beat.keep
  ) && (parse_bufm_beat.last || (parse_bufm_beat.keep == '1)));

  a_commit_on_last :
  assert property (parse_bufm_commit |-> parse_bufm_valid && parse_bufm_beat.last);

  a_commit_or_drop :
  assert property (!(parse_bufm_commit && parse_csr_drop_valid));

  // Drop reasons owned by parse
  if (Radio) begin : g_radio_reason
    a_drop_reason :
    assert property (parse_csr_drop_valid |-> parse_csr_drop_reason inside {DropStartup,
        DropMacError, DropRunt, DropEarlyLast, DropOversize, DropTrailerCrc,
        DropTrailerVersion, DropUnknownStream});
  end else begin : g_ethernet_reason
    a_drop_reason :
    assert property (parse_csr_drop_valid |-> parse_csr_drop_reason inside {DropStartup,
        DropMacError, DropRunt, DropEarlyLast, DropOversize});
  end

  // Pipeline invariants
  a_startup_not_released :
  assert property (front_startup_q |-> !release_valid);

  a_within_limit :
  assert property (release_valid && !release_cut_q |-> release_index_q <= 14'(frame_cut_index));

  a_decision_with_last :
  assert property (release_valid_q2 && release_last_q2 && !release_cut_q2 |-> end_valid_q2);

endmodule

bind abt_parse abt_parse_checker #(
    .Radio(Radio)
) u_abt_parse_checker (
    .clk                  (clk),
    .rst_n                (rst_n),
    .init_done            (init_done),
    .s_tvalid             (s_tvalid),
    .s_tready             (s_tready),
    .s_tkeep              (s_tkeep),
    .s_tlast              (s_tlast),
    .parse_bufm_valid     (parse_bufm_valid),
    .parse_bufm_beat      (parse_bufm_beat),
    .parse_bufm_commit    (parse_bufm_commit),
    .parse_csr_drop_valid (parse_csr_drop_valid),
    .parse_csr_drop_reason(parse_csr_drop_reason),
    .front_startup_q      (front_startup_q),
    .release_valid        (release_valid),
    .release_cut_q        (release_cut_q),
    .release_index_q      (release_index_q),
    .frame_cut_index      (frame_cut.index),
    .release_valid_q2     (release_valid_q2),
    .release_last_q2      (release_q2.beat.last),
    .release_cut_q2       (release_q2.cut),
    .end_valid_q2         (end_valid_q2)
);
