// Gate control list. Both banks sit in one RAM as software wrote them. The
// switch block turns change requests into a switch instant, the cycle engine
// runs the oper bank on local time, and the run table gives every entry's
// close times. Here we merge the two lists across a pending switch into the
// gates, close times and longest windows that selection sees.
module abt_egate_gcl
  import abt_pkg::*;
  import abt_egate_pkg::*;
(
    input  logic clk,
    input  logic rst_n,
    output logic init_done,

    input  abt_qbv_ctl_t                    csr_qbv_ctl,
    input  logic                            csr_qbv_read_bank,
    input  logic            [QbvIndexW-1:0] csr_qbv_read_index,
    output abt_gate_entry_t                 egate_csr_qbv_entry,
    output abt_qbv_status_t                 egate_csr_qbv_status,
    output logic                            egate_csr_qbv_switched,

    input  abt_time_t tbase_local_time,
    input  abt_step_t tbase_step,
    input  logic      tbase_step_busy,
    output logic      egate_tbase_ready,

    // Running list
    output logic                            gcl_pause,
    output logic                            gcl_settled,
    output logic [Classes-1:0]              gcl_gates,
    output logic [Classes-1:0][       31:0] gcl_close_rel,
    output logic [Classes-1:0]              gcl_close_never,
    output logic [Classes-1:0][WindowW-1:0] gcl_longest,
    output logic [Classes-1:0]              gcl_longest_never
);

  logic                          gcl_ram_write;
  logic            [QbvIndexW:0] gcl_ram_addr;
  abt_gate_entry_t               gcl_ram_data;

  // Initialization sweep
  logic                          init_busy_q;
  logic            [QbvIndexW:0] init_addr_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      init_busy_q <= 1'b1;
      init_addr_q <= '0;
    end else if (init_busy_q) begin
      init_addr_q <= init_addr_q + 1'b1;
      if (init_addr_q == '1) begin
        init_busy_q <= 1'b0;
      end
    end
  end

  assign init_done = ~init_busy_q;

  // Running list
  logic                         oper_valid;
  logic                         oper_bank;
  logic [       31:0]           oper_cycle;
  logic [       63:0]           cycle_start;
  logic                         cycle_carry;
  logic                         find_realign;
  logic                         catching;
  logic                         switched;
  logic [Classes-1:0]           entry_gates;
  logic [       31:0]           entry_start;
  logic [Classes-1:0][RunW-1:0] entry_runs;

  // Admin bank writes
  assign gcl_ram_write = init_busy_q | csr_qbv_ctl.entry_write;
  assign gcl_ram_addr  = init_busy_q ? init_addr_q : {~oper_bank, csr_qbv_ctl.entry_index};
  assign gcl_ram_data  = init_busy_q ? '0 : csr_qbv_ctl.entry;

  // Both banks
  logic                          runs_list_read;
  logic            [QbvIndexW:0] runs_list_addr;
  logic                          runs_list_stall;
  abt_gate_entry_t               runs_list_entry;

  abt_egate_list u_list (
      .clk             (clk),
      .rst_n           (rst_n),
      .list_write      (gcl_ram_write),
      .list_write_addr (gcl_ram_addr),
      .list_write_entry(gcl_ram_data),
      .readback_addr   ({csr_qbv_read_bank, csr_qbv_read_index}),
      .readback_entry  (egate_csr_qbv_entry),
      .pass_read       (runs_list_read),
      .pass_addr       (runs_list_addr),
      .pass_stall      (runs_list_stall),
      .pass_entry      (runs_list_entry)
  );

  // Local time, one clock late
  logic [63:0] local_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      local_q <= '0;
    end else begin
      local_q <= tbase_local_time.ns;
    end
  end

  logic step;

  assign step = tbase_step.valid;

  // Change requests and the switch instant
  logic               engine_settled;
  logic               realign_done;
  logic [       63:0] realign_start;
  logic               runs_done;
  logic               enable;
  logic               pending;
  logic               change;
  logic               rewrite;
  logic [       31:0] admin_cycle;
  logic [QbvIndexW:0] admin_length;
  logic               switch_now;
  logic [       63:0] switch_time;
  logic               opening;
  logic [       31:0] bound_ns;
  logic               bound_apply;
  logic               admin_ready;

  abt_egate_switch u_switch (
      .clk              (clk),
      .rst_n            (rst_n),
      .init_done        (init_done),
      .csr_qbv_ctl      (csr_qbv_ctl),
      .step             (step),
      .tbase_step_busy  (tbase_step_busy),
      .egate_tbase_ready(egate_tbase_ready),
      .tbase_local_ns   (tbase_local_time.ns),
      .local_ns         (local_q),
      .oper_valid       (oper_valid),
      .oper_cycle       (oper_cycle),
      .cycle_start      (cycle_start),
      .cycle_carry      (cycle_carry),
      .find_realign     (find_realign),
      .engine_settled   (engine_settled),
      .realign_done     (realign_done),
      .realign_start    (realign_start),
      .runs_done        (runs_done),
      .list_enable      (enable),
      .list_pending     (pending),
      .change           (change),
      .rewrite          (rewrite),
      .admin_cycle      (admin_cycle),
      .admin_length     (admin_length),
      .switch_now       (switch_now),
      .switch_time      (switch_time),
      .opening          (opening),
      .bound_ns         (bound_ns),
      .bound_apply      (bound_apply),
      .admin_ready      (admin_ready)
  );

  // Cycle engine and lookup
  logic                                       ends_read;
  logic [     GroupW:0]                       ends_addr;
  logic                                       table_read;
  logic [  QbvIndexW:0]                       table_addr;
  logic [TableRowW-1:0]                       row_data;
  logic [          1:0][Groups-1:0][EndW-1:0] group_ends;

  abt_egate_engine u_engine (
      .clk          (clk),
      .rst_n        (rst_n),
      .step         (step),
      .local_ns     (local_q[31:0]),
      .switch_now   (switch_now),
      .switch_time  (switch_time),
      .switch_cycle (admin_cycle),
      .realign_done (realign_done),
      .realign_start(realign_start),
      .ends_read    (ends_read),
      .ends_addr    (ends_addr),
      .table_read   (table_read),
      .table_addr   (table_addr),
      .row_data     (row_data),
      .group_ends   (group_ends),
      .oper_valid   (oper_valid),
      .oper_bank    (oper_bank),
      .oper_cycle   (oper_cycle),
      .cycle_start  (cycle_start),
      .cycle_carry  (cycle_carry),
      .find_realign (find_realign),
      .catching     (catching),
      .switched     (switched),
      .entry_gates  (entry_gates),
      .entry_start  (entry_start),
      .entry_runs   (entry_runs)
  );

  // Run table
  logic                            runs_start;
  logic [Classes-1:0][WindowW-1:0] runs_longest;
  logic [Classes-1:0]              runs_never;
  logic [Classes-1:0][       31:0] admin_first;
  logic [Classes-1:0][WindowW-1:0] admin_longest;
  logic [Classes-1:0]              admin_never;

  assign runs_start = change || rewrite;

  abt_egate_runs u_runs (
      .clk               (clk),
      .rst_n             (rst_n),
      .runs_list_read    (runs_list_read),
      .runs_list_addr    (runs_list_addr),
      .runs_list_stall   (runs_list_stall),
      .runs_list_entry   (runs_list_entry),
      .runs_start        (runs_start),
      .runs_bank         (~oper_bank),
      .runs_cycle_time   (change ? csr_qbv_ctl.cycle_time : admin_cycle),
      .runs_list_length  (change ? csr_qbv_ctl.list_length : admin_length),
      .runs_done         (runs_done),
      .table_read        (table_read),
      .table_addr        (table_addr),
      .ends_read         (ends_read),
      .ends_addr         (ends_addr),
      .row_data          (row_data),
      .group_ends        (group_ends),
      .runs_switch       (switch_now),
      .runs_longest      (runs_longest),
      .runs_never        (runs_never),
      .runs_admin_first  (admin_first),
      .runs_admin_longest(admin_longest),
      .runs_admin_never  (admin_never)
  );

  // Selection pause. Close times and longest windows reach the verdict five
  // clocks after a request, a rewrite, a step or the list being enabled, so
  // no frame is chosen in that clock or the four after it.
  logic       pause_start;
  logic [2:0] pause_q;

  assign pause_start = change || rewrite || step || (csr_qbv_ctl.enable && !enable);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pause_q <= '0;
    end else if (pause_start) begin
      pause_q <= 3'd4;
    end else if (pause_q != '0) begin
      pause_q <= pause_q - 1'b1;
    end
  end

  assign gcl_pause = pause_start || (pause_q != '0);

  // With the list off, or none yet, every gate is open for ever. While the
  // running entry is being found after a step only gates that never close
  // are open.
  logic               active;
  logic [Classes-1:0] run_gates;
  logic [Classes-1:0] run_never;
  logic [Classes-1:0] opening_gates;

  assign active    = enable && oper_valid;
  assign run_never = active ? runs_never : '1;
  assign run_gates = !active ? '1 : opening ? opening_gates : catching ? runs_never : entry_gates;

  // Opening of the new list. From the switch until the engine has found the
  // running entry, every class takes its gate and close from the new list's
  // first run, W + r, which is exact while local time lies in that run and
  // too early after it. This lets a head whose window opens at W start in
  // it. The admin runs stay put until a new request or rewrite, which ends
  // the opening.
  for (genvar c = 0; c < Classes; c++) begin : g_opening
    assign opening_gates[c] = (admin_first[c] != '0);
  end

  // Close of each class across a pending switch. A frame that starts before
  // W must end before its gate closes under the running list and, if it
  // runs past W, before W + r under the new list, so we take the earlier of
  // the two. The running close still matters past W because a later request
  // or entry write can move the switch and leave the running list in force.
  // From the switch clock until the running entry is found, W + r alone
  // applies. Every close is carried relative to local time, which selection
  // brings up to date.
  logic [       31:0]       elapsed_q;
  logic [Classes-1:0][31:0] close_rel_a_q;
  logic                     admin_ready_a_q;
  logic [Classes-1:0]       new_never_a_q;
  logic [Classes-1:0]       old_never_a_q;
  logic [       31:0]       bound_rel_a_q;
  logic                     apply_a_q;
  logic                     opening_a_q;
  logic [Classes-1:0][31:0] close_out_q;
  logic [Classes-1:0]       never_out_q;
  logic [Classes-1:0][31:0] first_used;
  logic [Classes-1:0][31:0] new_close;
  logic [Classes-1:0]       running_first;
  logic [Classes-1:0]       take_new;

  // Whether close < bound + first, with close and bound relative to now
  // (signed) and first a run (unsigned). The three operands go through one
  // carry-save level and a single 35-bit add that runs beside the add of
  // bound + first, so no compare waits for that sum. The +2 of the two
  // negations enters as the low bit of the shifted carries and the carry in.
  function automatic logic before_sum(input logic [31:0] close, input logic [31:0] bound,
                                      input logic [31:0] first);
    logic [33:0] wide_close;
    logic [33:0] neg_bound;
    logic [33:0] neg_first;
    logic [33:0] partial;
    logic [32:0] carries;
    wide_close = {{2{close[31]}}, close};
    neg_bound = ~{{2{bound[31]}}, bound};
    neg_first = ~{2'b00, first};
    partial = wide_close ^ neg_bound ^ neg_first;
    carries    = (wide_close[32:0] & neg_bound[32:0]) | (wide_close[32:0] & neg_first[32:0]) |
                 (neg_bound[32:0] & neg_first[32:0]);
    return 1'(({partial, 1'b1} + {carries, 2'b11}) >> 34);
  endfunction

  for (genvar c = 0; c < Classes; c++) begin : g_across
    assign first_used[c] = admin_ready_a_q ? admin_first[c] : 32'd0;
    assign new_close[c] = bound_rel_a_q + first_used[c];
    assign running_first[c] = before_sum(close_rel_a_q[c], bound_rel_a_q, first_used[c]);
    assign take_new[c]      = apply_a_q && (opening_a_q || old_never_a_q[c] ||
                                            (!new_never_a_q[c] && !running_first[c]));
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      elapsed_q       <= '0;
      close_rel_a_q   <= '0;
      admin_ready_a_q <= 1'b0;
      new_never_a_q   <= '0;
      old_never_a_q   <= '1;
      bound_rel_a_q   <= '0;
      apply_a_q       <= 1'b0;
      opening_a_q     <= 1'b0;
      close_out_q     <= '0;
      never_out_q     <= '1;
    end else begin
      elapsed_q       <= tbase_local_time.ns[31:0] - entry_start;
      bound_rel_a_q   <= bound_ns - local_q[31:0];
      apply_a_q       <= bound_apply;
      opening_a_q     <= switch_now || opening;
      // The admin runs stay as they are for three clocks after a new pass
      // starts, so they need no copy of their own here
      admin_ready_a_q <= admin_ready;
      old_never_a_q   <= run_never;
      for (int c = 0; c < Classes; c++) begin
        close_rel_a_q[c] <= 32'(entry_runs[c]) - elapsed_q;
        new_never_a_q[c] <= admin_ready && admin_never[c];
      end

      for (int c = 0; c < Classes; c++) begin
        if (take_new[c]) begin
          close_out_q[c] <= new_close[c];
          never_out_q[c] <= new_never_a_q[c];
        end else begin
          close_out_q[c] <= close_rel_a_q[c];
          never_out_q[c] <= old_never_a_q[c];
        end
      end
    end
  end

  // Close times lag the gates by two clocks, which only ever shortens a
  // window, so selection waits as long after a switch or a step
  logic [1:0] catching_d_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      catching_d_q <= '1;
    end else begin
      catching_d_q <= {catching_d_q[0], catching};
    end
  end

  // Longest windows: with a switch pending a head is kept if either list
  // can take it, and nothing is dropped until the new list is known
  logic [Classes-1:0][WindowW-1:0] longest_q;
  logic [Classes-1:0]              longest_never_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      longest_q       <= '0;
      longest_never_q <= '1;
    end else begin
      for (int c = 0; c < Classes; c++) begin
        if (pending && runs_done && (admin_longest[c] > runs_longest[c])) begin
          longest_q[c] <= admin_longest[c];
        end else begin
          longest_q[c] <= runs_longest[c];
        end
        longest_never_q[c] <= run_never[c] || (pending && (!runs_done || admin_never[c]));
      end
    end
  end

  // Close times hold once the engine has found the running entry, from a
  // switch until it does, and whenever no list is in force. With no list in
  // force they never come from the engine. The running list closes no class,
  // and while a first list is pending and near, each class closes at the
  // switch bound plus its first run in the new list.
  assign engine_settled                      = !catching && (catching_d_q == '0);
  assign gcl_settled                         = engine_settled || opening || !active;
  assign gcl_gates                           = run_gates;
  assign gcl_close_rel                       = close_out_q;
  assign gcl_close_never                     = never_out_q;
  assign gcl_longest                         = longest_q;
  assign gcl_longest_never                   = longest_never_q;

  assign egate_csr_qbv_status.oper_bank      = oper_bank;
  assign egate_csr_qbv_status.change_pending = pending;
  assign egate_csr_qbv_status.oper_valid     = oper_valid;
  assign egate_csr_qbv_switched              = switched;

  // The list runs on whole nanoseconds, and a step is seen by its strobe
  logic unused_gcl;
  assign unused_gcl = ^{tbase_local_time.frac, tbase_step.size};

endmodule
