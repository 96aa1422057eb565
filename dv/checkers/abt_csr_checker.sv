// APB protocol and register invariants of abt_csr
module abt_csr_checker
  import abt_pkg::*;
(
    input logic                                 clk,
    input logic                                 rst_n,
    input logic                                 psel,
    input logic                                 penable,
    input logic                                 pwrite,
    input logic              [            11:0] paddr,
    input logic              [            31:0] pwdata,
    input logic                                 pready,
    input logic                                 pslverr,
    input logic                                 init_done,
    input abt_tbase_ctl_t                       csr_tbase_ctl,
    input logic                                 tbase_csr_step_pending,
    input abt_parse_cfg_t                       csr_e2r_parse_cfg,
    input abt_parse_cfg_t                       csr_r2e_parse_cfg,
    input abt_quota_cfg_t                       csr_e2r_quota_cfg,
    input abt_quota_cfg_t                       csr_r2e_quota_cfg,
    input abt_seq_cfg_t                         csr_seq_cfg,
    input abt_hold_cfg_t                        csr_hold_cfg,
    input logic              [            31:0] csr_egate_latency,
    input abt_qbv_ctl_t                         csr_qbv_ctl,
    input logic                                 csr_qbv_read_bank,
    input logic              [   QbvIndexW-1:0] csr_qbv_read_index,
    input logic                                 csr_e2r_table_write,
    input logic              [StreamIndexW-1:0] csr_e2r_table_index,
    input abt_stream_entry_t                    csr_e2r_table_entry,
    input logic                                 csr_r2e_table_write,
    input logic              [StreamIndexW-1:0] csr_r2e_table_index,
    input abt_stream_entry_t                    csr_r2e_table_entry,
    input logic                                 e2r_parse_csr_drop_valid,
    input abt_drop_e                            e2r_parse_csr_drop_reason,
    input logic                                 r2e_parse_csr_drop_valid,
    input abt_drop_e                            r2e_parse_csr_drop_reason,
    input logic                                 seq_csr_drop_valid,
    input abt_drop_e                            seq_csr_drop_reason,
    input logic                                 hold_csr_drop_valid,
    input abt_drop_e                            hold_csr_drop_reason,
    input logic                                 egate_csr_drop_valid,
    input abt_drop_e                            egate_csr_drop_reason
);

  localparam int unsigned QuotaW = CellW + 1;
  localparam int unsigned SumW = QuotaW + $clog2(Classes);
  localparam logic [32:0] HoldRangeMax = 33'(Slots * SlotNs - 2 * SlotNs);
  localparam logic [SumW-1:0] ReserveSumMax = SumW'(Cells - abt_cells(LenW'(MaxLenLimit)));

  // Derived signals
  logic setup;
  logic access;
  logic tbase_strobe;
  logic any_strobe;
  logic [4:0] tbase_strobes;
  logic [SumW-1:0] e2r_reserve_sum;
  logic [SumW-1:0] r2e_reserve_sum;
  logic [32:0] hold_range;

  assign setup = psel & ~penable;
  assign access = psel & penable;

  assign tbase_strobes = {
    csr_tbase_ctl.incr_write,
    csr_tbase_ctl.trim_write,
    csr_tbase_ctl.load_write,
    csr_tbase_ctl.step_write,
    csr_tbase_ctl.slew_write
  };
  assign tbase_strobe = |tbase_strobes;
  assign any_strobe    = tbase_strobe | csr_qbv_ctl.entry_write | csr_qbv_ctl.change_request |
                         csr_e2r_table_write | csr_r2e_table_write;

  always_comb begin
    e2r_reserve_sum = '0;
    r2e_reserve_sum = '0;
    for (int tclass = 0; tclass < Classes; tclass++) begin
      e2r_reserve_sum = e2r_reserve_sum + SumW'(csr_e2r_quota_cfg.reserve[tclass]);
      r2e_reserve_sum = r2e_reserve_sum + SumW'(csr_r2e_quota_cfg.reserve[tclass]);
    end
  end

  assign hold_range = {1'b0, csr_hold_cfg.max_hold} + {1'b0, csr_hold_cfg.late_tolerance};

  // Everything software can set, strobes excluded
  logic [1199:0] config_all;
  assign config_all = 1200'({
    csr_e2r_parse_cfg,
    csr_r2e_parse_cfg,
    csr_e2r_quota_cfg,
    csr_r2e_quota_cfg,
    csr_seq_cfg,
    csr_hold_cfg,
    csr_egate_latency,
    csr_qbv_ctl.enable,
    csr_qbv_ctl.base_time,
    csr_qbv_ctl.cycle_time,
    csr_qbv_ctl.list_length,
    csr_qbv_ctl.entry_index,
    csr_qbv_ctl.entry,
    csr_qbv_read_bank,
    csr_qbv_read_index,
    csr_e2r_table_index,
    csr_e2r_table_entry,
    csr_r2e_table_index,
    csr_r2e_table_entry,
    csr_tbase_ctl.incr,
    csr_tbase_ctl.trim,
    csr_tbase_ctl.load_time,
    csr_tbase_ctl.step,
    csr_tbase_ctl.slew,
    csr_tbase_ctl.slew_rate
  });


  // Reset, sampled on the clock here only to check the flops behind pready.
  // The check starts at the second edge of a reset, because a reset that is
  // already low when simulation starts gives no edge to the flops.
  /* verilator lint_off SYNCASYNCNET */
  a_pready_low_in_reset :
  assert property (@(posedge clk) disable iff (1'b0) !rst_n ##1 !rst_n |-> !pready)
  else $error("pready high during reset");
  /* verilator lint_on SYNCASYNCNET */

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // APB master behaviour
  a_penable_needs_psel :
  assert property (penable |-> psel)
  else $error("penable without psel");

  a_setup_then_access :
  assert property (setup |=> access)
  else $error("setup phase not followed by an access phase");

  a_request_stable_into_access :
  assert property (setup |=> $stable(paddr) && $stable(pwrite) && $stable(pwdata))
  else $error("request changed between setup and access");

  a_request_stable_while_waiting :
  assert property (access && !pready |=> access && $stable(
      paddr
  ) && $stable(
      pwrite
  ) && $stable(
      pwdata
  ))
  else $error("request changed or dropped while pready was low");

  // APB slave behaviour
  a_pready_only_in_access :
  assert property (pready |-> access)
  else $error("pready outside an access phase");

  a_one_wait_state :
  assert property (setup |=> !pready)
  else $error("pready in the first access cycle");

  a_pready_one_cycle :
  assert property (pready |=> !pready)
  else $error("pready high for two cycles");

  a_pslverr_with_pready :
  assert property (pslverr |-> pready)
  else $error("pslverr without pready");

  a_pready_after_init :
  assert property (pready |-> $past(init_done))
  else $error("access answered before init_done");

  // Strobes and configuration changes only complete a write
  a_strobe_one_cycle :
  assert property (any_strobe |=> !any_strobe)
  else $error("command strobe longer than one cycle");

  a_strobe_single :
  assert property ($onehot0(
      {
        tbase_strobes,
        csr_qbv_ctl.entry_write,
        csr_qbv_ctl.change_request,
        csr_e2r_table_write,
        csr_r2e_table_write
      }
  ))
  else $error("two command strobes in one cycle");

  a_strobe_with_write :
  assert property (any_strobe |-> pready && pwrite && !pslverr)
  else $error("strobe outside the response of a successful write");

  a_config_with_write :
  assert property ($changed(config_all) |-> pready && pwrite && !pslverr)
  else $error("configuration changed outside a successful write");

  // Values the units can honour
  a_hold_range :
  assert property (hold_range <= HoldRangeMax)
  else $error("MAX_HOLD + LATE_TOLERANCE beyond the wheel horizon");

  a_slot_limit :
  assert property (csr_hold_cfg.slot_limit <= 4'(SorterEntries / 2))
  else $error("SLOT_LIMIT above half the sorter");

  a_max_len :
  assert property (csr_e2r_parse_cfg.max_len >= LenW'(MinLen) &&
                   csr_e2r_parse_cfg.max_len <= LenW'(MaxLenLimit) &&
                   csr_r2e_parse_cfg.max_len >= LenW'(MinLen) &&
                   csr_r2e_parse_cfg.max_len <= LenW'(MaxLenLimit))
  else $error("MAX_LEN out of range");

  a_reserve_sum :
  assert property (e2r_reserve_sum <= ReserveSumMax && r2e_reserve_sum <= ReserveSumMax)
  else $error("reservations exceed the pool less the in-flight reserve");

  a_seq_limits :
  assert property (csr_seq_cfg.forward_limit != '0 && csr_seq_cfg.forward_limit <= 16'd32768 &&
                   csr_seq_cfg.resync_run != '0)
  else $error("sequence window limits out of range");

  a_qbv_limits :
  assert property (csr_qbv_ctl.list_length != '0 &&
                   csr_qbv_ctl.list_length <= (QbvIndexW + 1)'(QbvEntries) &&
                   csr_qbv_ctl.cycle_time != '0)
  else $error("Qbv list length or cycle time out of range");

  // A step or load leaves only when none waits in the time base or is on
  // its way there
  a_step_one_at_a_time :
  assert property (csr_tbase_ctl.load_write || csr_tbase_ctl.step_write |-> $past(
      !tbase_csr_step_pending && !csr_tbase_ctl.load_write && !csr_tbase_ctl.step_write
  ))
  else $error("step or load strobe while one is pending");

  a_tbase_limits :
  assert property (csr_tbase_ctl.incr != '0)
  else $error("zero increment");

  // Drop reasons each unit may report
  a_e2r_parse_reason :
  assert property (e2r_parse_csr_drop_valid |->
                   e2r_parse_csr_drop_reason == DropMacError ||
                   e2r_parse_csr_drop_reason == DropRunt ||
                   e2r_parse_csr_drop_reason == DropEarlyLast ||
                   e2r_parse_csr_drop_reason == DropOversize ||
                   e2r_parse_csr_drop_reason == DropStartup)
  else $error("Ethernet parse reported reason %0d", e2r_parse_csr_drop_reason);

  a_r2e_parse_reason :
  assert property (r2e_parse_csr_drop_valid |->
                   r2e_parse_csr_drop_reason <= DropUnknownStream ||
                   r2e_parse_csr_drop_reason == DropStartup)
  else $error("radio parse reported reason %0d", r2e_parse_csr_drop_reason);

  a_seq_reason :
  assert property (seq_csr_drop_valid |->
                   seq_csr_drop_reason == DropDuplicate ||
                   seq_csr_drop_reason == DropOutOfWindow)
  else $error("seq reported reason %0d", seq_csr_drop_reason);

  a_hold_reason :
  assert property (hold_csr_drop_valid |->
                   hold_csr_drop_reason == DropTooEarly ||
                   hold_csr_drop_reason == DropLate ||
                   hold_csr_drop_reason == DropOverflow)
  else $error("hold reported reason %0d", hold_csr_drop_reason);

  a_egate_reason :
  assert property (egate_csr_drop_valid |-> egate_csr_drop_reason == DropGateWindow)
  else $error("egate reported reason %0d", egate_csr_drop_reason);

  // Coverage of the corner cases
  c_wait_for_init :
  cover property (access && !pready && !init_done);

  c_refused_write :
  cover property (pready && pwrite && pslverr);

endmodule

bind abt_csr abt_csr_checker u_abt_csr_checker (
    .clk                      (clk),
    .rst_n                    (rst_n),
    .psel                     (psel),
    .penable                  (penable),
    .pwrite                   (pwrite),
    .paddr                    (paddr),
    .pwdata                   (pwdata),
    .pready                   (pready),
    .pslverr                  (pslverr),
    .init_done                (init_done),
    .csr_tbase_ctl            (csr_tbase_ctl),
    .tbase_csr_step_pending   (tbase_csr_step_pending),
    .csr_e2r_parse_cfg        (csr_e2r_parse_cfg),
    .csr_r2e_parse_cfg        (csr_r2e_parse_cfg),
    .csr_e2r_quota_cfg        (csr_e2r_quota_cfg),
    .csr_r2e_quota_cfg        (csr_r2e_quota_cfg),
    .csr_seq_cfg              (csr_seq_cfg),
    .csr_hold_cfg             (csr_hold_cfg),
    .csr_egate_latency        (csr_egate_latency),
    .csr_qbv_ctl              (csr_qbv_ctl),
    .csr_qbv_read_bank        (csr_qbv_read_bank),
    .csr_qbv_read_index       (csr_qbv_read_index),
    .csr_e2r_table_write      (csr_e2r_table_write),
    .csr_e2r_table_index      (csr_e2r_table_index),
    .csr_e2r_table_entry      (csr_e2r_table_entry),
    .csr_r2e_table_write      (csr_r2e_table_write),
    .csr_r2e_table_index      (csr_r2e_table_index),
    .csr_r2e_table_entry      (csr_r2e_table_entry),
    .e2r_parse_csr_drop_valid (e2r_parse_csr_drop_valid),
    .e2r_parse_csr_drop_reason(e2r_parse_csr_drop_reason),
    .r2e_parse_csr_drop_valid (r2e_parse_csr_drop_valid),
    .r2e_parse_csr_drop_reason(r2e_parse_csr_drop_reason),
    .seq_csr_drop_valid       (seq_csr_drop_valid),
    .seq_csr_drop_reason      (seq_csr_drop_reason),
    .hold_csr_drop_valid      (hold_csr_drop_valid),
    .hold_csr_drop_reason     (hold_csr_drop_reason),
    .egate_csr_drop_valid     (egate_csr_drop_valid),
    .egate_csr_drop_reason    (egate_csr_drop_reason)
);
