// Unit testbench of abt_csr

module tb_csr;
  import abt_pkg::*;
  import csr_model_pkg::*;

  // Clock and cycle count. Inputs from the environment change 1 ns after
  // the rising edge, APB is driven and everything is observed at the
  // falling edge.
  logic   clk;
  logic   rst_n;
  longint cyc;
  longint max_cycles;
  int     errors;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  initial cyc = 0;
  always @(posedge clk) cyc <= cyc + 1;

  // DUT ports
  logic                                 psel;
  logic                                 penable;
  logic                                 pwrite;
  logic              [            11:0] paddr;
  logic              [            31:0] pwdata;
  logic              [            31:0] prdata;
  logic                                 pready;
  logic                                 pslverr;
  logic                                 irq;
  logic                                 init_done;
  abt_tbase_ctl_t                       csr_tbase_ctl;
  abt_time_t                            tbase_local_time;
  abt_time_t                            tbase_sched_time;
  abt_offset_t                          tbase_sched_offset;
  abt_step_t                            tbase_step;
  logic                                 tbase_csr_busy;
  logic                                 tbase_csr_step_pending;
  abt_parse_cfg_t                       csr_e2r_parse_cfg;
  abt_parse_cfg_t                       csr_r2e_parse_cfg;
  abt_quota_cfg_t                       csr_e2r_quota_cfg;
  abt_quota_cfg_t                       csr_r2e_quota_cfg;
  abt_seq_cfg_t                         csr_seq_cfg;
  abt_hold_cfg_t                        csr_hold_cfg;
  logic              [            31:0] csr_egate_latency;
  abt_qbv_ctl_t                         csr_qbv_ctl;
  logic                                 csr_qbv_read_bank;
  logic              [   QbvIndexW-1:0] csr_qbv_read_index;
  abt_gate_entry_t                      egate_csr_qbv_entry;
  abt_qbv_status_t                      egate_csr_qbv_status;
  logic                                 egate_csr_qbv_switched;
  logic                                 csr_e2r_table_write;
  logic              [StreamIndexW-1:0] csr_e2r_table_index;
  abt_stream_entry_t                    csr_e2r_table_entry;
  abt_stream_entry_t                    e2r_parse_csr_table_entry;
  logic                                 csr_r2e_table_write;
  logic              [StreamIndexW-1:0] csr_r2e_table_index;
  abt_stream_entry_t                    csr_r2e_table_entry;
  abt_stream_entry_t                    r2e_parse_csr_table_entry;
  logic                                 e2r_parse_csr_drop_valid;
  abt_drop_e                            e2r_parse_csr_drop_reason;
  logic                                 e2r_bufm_csr_drop_valid;
  logic              [         CellW:0] e2r_bufm_csr_free_cells;
  logic                                 stamp_csr_sent;
  logic                                 r2e_parse_csr_drop_valid;
  abt_drop_e                            r2e_parse_csr_drop_reason;
  logic                                 r2e_bufm_csr_drop_valid;
  logic              [         CellW:0] r2e_bufm_csr_free_cells;
  logic                                 seq_csr_drop_valid;
  abt_drop_e                            seq_csr_drop_reason;
  logic                                 seq_csr_gap_valid;
  logic              [        SeqW-1:0] seq_csr_gap_count;
  logic                                 seq_csr_resync;
  logic                                 hold_csr_drop_valid;
  abt_drop_e                            hold_csr_drop_reason;
  logic                                 hold_csr_late_release;
  logic                                 egate_csr_drop_valid;
  abt_drop_e                            egate_csr_drop_reason;
  logic                                 egate_csr_sent;

  abt_csr u_dut (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .psel                     (psel),
      .penable                  (penable),
      .pwrite                   (pwrite),
      .paddr                    (paddr),
      .pwdata                   (pwdata),
      .prdata                   (prdata),
      .pready                   (pready),
      .pslverr                  (pslverr),
      .irq                      (irq),
      .init_done                (init_done),
      .csr_tbase_ctl            (csr_tbase_ctl),
      .tbase_local_time         (tbase_local_time),
      .tbase_sched_time         (tbase_sched_time),
      .tbase_sched_offset       (tbase_sched_offset),
      .tbase_step               (tbase_step),
      .tbase_csr_busy           (tbase_csr_busy),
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
      .egate_csr_qbv_entry      (egate_csr_qbv_entry),
      .egate_csr_qbv_status     (egate_csr_qbv_status),
      .egate_csr_qbv_switched   (egate_csr_qbv_switched),
      .csr_e2r_table_write      (csr_e2r_table_write),
      .csr_e2r_table_index      (csr_e2r_table_index),
      .csr_e2r_table_entry      (csr_e2r_table_entry),
      .e2r_parse_csr_table_entry(e2r_parse_csr_table_entry),
      .csr_r2e_table_write      (csr_r2e_table_write),
      .csr_r2e_table_index      (csr_r2e_table_index),
      .csr_r2e_table_entry      (csr_r2e_table_entry),
      .r2e_parse_csr_table_entry(r2e_parse_csr_table_entry),
      .e2r_parse_csr_drop_valid (e2r_parse_csr_drop_valid),
      .e2r_parse_csr_drop_reason(e2r_parse_csr_drop_reason),
      .e2r_bufm_csr_drop_valid  (e2r_bufm_csr_drop_valid),
      .e2r_bufm_csr_free_cells  (e2r_bufm_csr_free_cells),
      .stamp_csr_sent           (stamp_csr_sent),
      .r2e_parse_csr_drop_valid (r2e_parse_csr_drop_valid),
      .r2e_parse_csr_drop_reason(r2e_parse_csr_drop_reason),
      .r2e_bufm_csr_drop_valid  (r2e_bufm_csr_drop_valid),
      .r2e_bufm_csr_free_cells  (r2e_bufm_csr_free_cells),
      .seq_csr_drop_valid       (seq_csr_drop_valid),
      .seq_csr_drop_reason      (seq_csr_drop_reason),
      .seq_csr_gap_valid        (seq_csr_gap_valid),
      .seq_csr_gap_count        (seq_csr_gap_count),
      .seq_csr_resync           (seq_csr_resync),
      .hold_csr_drop_valid      (hold_csr_drop_valid),
      .hold_csr_drop_reason     (hold_csr_drop_reason),
      .hold_csr_late_release    (hold_csr_late_release),
      .egate_csr_drop_valid     (egate_csr_drop_valid),
      .egate_csr_drop_reason    (egate_csr_drop_reason),
      .egate_csr_sent           (egate_csr_sent)
  );

  csr_model model;

  // Environment
  typedef enum int {
    SrcE2rParse,
    SrcE2rBufm,
    SrcStampSent,
    SrcR2eParse,
    SrcR2eBufm,
    SrcSeqDrop,
    SrcSeqGap,
    SrcSeqResync,
    SrcHoldDrop,
    SrcHoldLate,
    SrcEgateDrop,
    SrcEgateSent,
    SrcStep,
    SrcQbvSwitched,
    Sources
  } src_e;

  typedef struct {
    longint cycle;
    src_e   src;
    int     value;
  } pulse_t;

  pulse_t        pulses            [$];
  bit            init_done_next;
  bit            busy_next;
  int            step_wait_next;
  int            step_pending_left;
  bit            step_strobe_seen;
  bit            pending_next;
  bit            oper_bank_next;
  bit            oper_valid_next;
  logic   [11:0] e2r_free_next;
  logic   [11:0] r2e_free_next;
  logic   [11:0] e2r_free_prev;
  logic   [11:0] r2e_free_prev;
  longint        release_cycle;
  bit            time_frozen;
  logic   [65:0] env_table         [2] [256];
  logic   [39:0] env_gates         [2] [ 64];
  logic   [ 7:0] table_index_delay [2] [  2];
  logic   [ 6:0] qbv_select_delay  [2];

  // Moving times: every word of every value changes in every cycle
  function automatic logic [79:0] local_at(longint n);
    return {64'hFFFF_FFF0_FFFF_0000 + 64'(n) * 64'h0000_0001_0001_0003, 16'(n * 16'h3779)};
  endfunction

  function automatic logic [79:0] sched_at(longint n);
    return {64'h0000_1234_FFFF_FF00 + 64'(n) * 64'h0000_0003_0000_0101, 16'(n * 16'h1357 + 5)};
  endfunction

  function automatic logic [79:0] offset_at(longint n);
    return {64'hFFFF_FFFF_FFF0_0000 - 64'(n) * 64'h0000_0002_0007_0001, 16'(16'hA5A5 - n * 3)};
  endfunction

  function automatic bit scheduled(longint cycle, src_e src);
    foreach (pulses[i]) begin
      if (pulses[i].cycle == cycle && pulses[i].src == src) return 1'b1;
    end
    return 1'b0;
  endfunction

  // A reason that the source may report
  function automatic int any_reason(src_e src);
    case (src)
      SrcE2rParse: return ($urandom_range(0, 4) == 4) ? 14 : int'($urandom_range(0, 3));
      SrcR2eParse: return ($urandom_range(0, 7) == 7) ? 14 : int'($urandom_range(0, 6));
      SrcSeqDrop: return int'($urandom_range(8, 9));
      SrcHoldDrop: return int'($urandom_range(10, 12));
      SrcEgateDrop: return 13;
      SrcSeqGap: return int'($urandom_range(0, 65535));
      default: return 0;
    endcase
  endfunction

  // Random traffic skips a source already busy in that cycle
  task automatic schedule_random(longint cycle, src_e src);
    if (!scheduled(cycle, src)) schedule(cycle, src, any_reason(src));
  endtask

  task automatic schedule(longint cycle, src_e src, int value = 0);
    pulse_t item;
    if (scheduled(cycle, src)) begin
      $display("ERROR: testbench scheduled source %0d twice in cycle %0d", src, cycle);
      errors++;
      return;
    end
    item.cycle = cycle;
    item.src   = src;
    item.value = value;
    pulses.push_back(item);
  endtask

  function automatic void record(pulse_t item);
    case (item.src)
      SrcE2rParse: begin
        model.add_event(item.value, item.cycle, 1);
        model.add_irq(IrqE2rDrop, item.cycle);
      end
      SrcE2rBufm: begin
        model.add_event(7, item.cycle, 1);
        model.add_irq(IrqE2rDrop, item.cycle);
      end
      SrcStampSent: model.add_event(CntE2rSent, item.cycle, 1);
      SrcR2eParse, SrcSeqDrop, SrcHoldDrop: begin
        model.add_event(CntR2e + item.value, item.cycle, 1);
        model.add_irq(IrqR2eDrop, item.cycle);
      end
      SrcR2eBufm: begin
        model.add_event(CntR2e + 7, item.cycle, 1);
        model.add_irq(IrqR2eDrop, item.cycle);
      end
      SrcEgateDrop: begin
        model.add_event(CntR2e + 13, item.cycle, 1);
        model.add_irq(IrqR2eDrop, item.cycle);
      end
      SrcSeqGap: model.add_event(CntGap, item.cycle, longint'(item.value));
      SrcSeqResync: begin
        model.add_event(CntResync, item.cycle, 1);
        model.add_irq(IrqResync, item.cycle);
      end
      SrcHoldLate: model.add_event(CntLate, item.cycle, 1);
      SrcEgateSent: model.add_event(CntR2eSent, item.cycle, 1);
      SrcStep: model.add_irq(IrqStep, item.cycle);
      SrcQbvSwitched: model.add_irq(IrqQbvSwitch, item.cycle);
      default: ;
    endcase
  endfunction

  always @(posedge clk) begin
    pulse_t kept[$];
    #1;
    kept.delete();
    e2r_parse_csr_drop_valid  = 1'b0;
    e2r_parse_csr_drop_reason = abt_drop_e'($urandom_range(0, 14));
    e2r_bufm_csr_drop_valid   = 1'b0;
    stamp_csr_sent            = 1'b0;
    r2e_parse_csr_drop_valid  = 1'b0;
    r2e_parse_csr_drop_reason = abt_drop_e'($urandom_range(0, 14));
    r2e_bufm_csr_drop_valid   = 1'b0;
    seq_csr_drop_valid        = 1'b0;
    seq_csr_drop_reason       = abt_drop_e'($urandom_range(0, 14));
    seq_csr_gap_valid         = 1'b0;
    seq_csr_gap_count         = 16'($urandom);
    seq_csr_resync            = 1'b0;
    hold_csr_drop_valid       = 1'b0;
    hold_csr_drop_reason      = abt_drop_e'($urandom_range(0, 14));
    hold_csr_late_release     = 1'b0;
    egate_csr_drop_valid      = 1'b0;
    egate_csr_drop_reason     = abt_drop_e'($urandom_range(0, 14));
    egate_csr_sent            = 1'b0;
    tbase_step.valid          = 1'b0;
    tbase_step.size           = {$urandom, $urandom, 16'($urandom)};
    egate_csr_qbv_switched    = 1'b0;

    foreach (pulses[i]) begin
      if (pulses[i].cycle < cyc) begin
        $display("ERROR: pulse of source %0d scheduled for past cycle %0d", pulses[i].src,
                 pulses[i].cycle);
        errors++;
      end else if (pulses[i].cycle == cyc) begin
        case (pulses[i].src)
          SrcE2rParse: begin
            e2r_parse_csr_drop_valid  = 1'b1;
            e2r_parse_csr_drop_reason = abt_drop_e'(pulses[i].value);
          end
          SrcE2rBufm: e2r_bufm_csr_drop_valid = 1'b1;
          SrcStampSent: stamp_csr_sent = 1'b1;
          SrcR2eParse: begin
            r2e_parse_csr_drop_valid  = 1'b1;
            r2e_parse_csr_drop_reason = abt_drop_e'(pulses[i].value);
          end
          SrcR2eBufm: r2e_bufm_csr_drop_valid = 1'b1;
          SrcSeqDrop: begin
            seq_csr_drop_valid  = 1'b1;
            seq_csr_drop_reason = abt_drop_e'(pulses[i].value);
          end
          SrcSeqGap: begin
            seq_csr_gap_valid = 1'b1;
            seq_csr_gap_count = 16'(pulses[i].value);
          end
          SrcSeqResync: seq_csr_resync = 1'b1;
          SrcHoldDrop: begin
            hold_csr_drop_valid  = 1'b1;
            hold_csr_drop_reason = abt_drop_e'(pulses[i].value);
          end
          SrcHoldLate: hold_csr_late_release = 1'b1;
          SrcEgateDrop: begin
            egate_csr_drop_valid  = 1'b1;
            egate_csr_drop_reason = DropGateWindow;
          end
          SrcEgateSent: egate_csr_sent = 1'b1;
          SrcStep: tbase_step.valid = 1'b1;
          SrcQbvSwitched: egate_csr_qbv_switched = 1'b1;
          default: ;
        endcase
        if (rst_n) record(pulses[i]);
      end else begin
        kept.push_back(pulses[i]);
      end
    end
    pulses = kept;

    if (!time_frozen) begin
      tbase_local_time   = local_at(cyc);
      tbase_sched_time   = sched_at(cyc);
      tbase_sched_offset = offset_at(cyc);
    end

    e2r_free_prev = e2r_bufm_csr_free_cells;
    r2e_free_prev = r2e_bufm_csr_free_cells;
    e2r_bufm_csr_free_cells = e2r_free_next;
    r2e_bufm_csr_free_cells = r2e_free_next;
    init_done = init_done_next;
    tbase_csr_busy = busy_next;

    // The time base holds a step or load pending from the cycle after its
    // strobe, here for step_wait_next cycles
    if (!rst_n) begin
      step_pending_left = 0;
      step_strobe_seen  = 1'b0;
    end else if (step_strobe_seen) begin
      step_pending_left = step_wait_next;
      step_strobe_seen  = 1'b0;
    end
    tbase_csr_step_pending = (step_pending_left > 0);
    if (step_pending_left > 0) step_pending_left--;
    egate_csr_qbv_status.change_pending = pending_next;
    egate_csr_qbv_status.oper_bank = oper_bank_next;
    egate_csr_qbv_status.oper_valid = oper_valid_next;

    // Read-back two cycles after the selection, the latest the map allows
    e2r_parse_csr_table_entry = env_table[0][table_index_delay[0][1]];
    r2e_parse_csr_table_entry = env_table[1][table_index_delay[1][1]];
    egate_csr_qbv_entry = env_gates[qbv_select_delay[1][6]][qbv_select_delay[1][5:0]];
    table_index_delay[0][1] = table_index_delay[0][0];
    table_index_delay[1][1] = table_index_delay[1][0];
    qbv_select_delay[1] = qbv_select_delay[0];
    table_index_delay[0][0] = csr_e2r_table_index;
    table_index_delay[1][0] = csr_r2e_table_index;
    qbv_select_delay[0] = {csr_qbv_read_bank, csr_qbv_read_index};
  end

  // Free-cell causes of the previous cycle, against the threshold in force
  longint free_cause_cycle;
  always @(posedge clk) begin
    #2;
    free_cause_cycle = cyc - 1;
    if (rst_n && free_cause_cycle >= release_cycle) begin
      if (e2r_free_prev < model.free_threshold[0]) model.add_irq(IrqE2rFreeLow, free_cause_cycle);
      if (r2e_free_prev < model.free_threshold[1]) model.add_irq(IrqR2eFreeLow, free_cause_cycle);
    end
  end

  // Write ports of the tables behind csr
  always @(negedge clk) begin
    if (csr_e2r_table_write) env_table[0][csr_e2r_table_index] = csr_e2r_table_entry;
    if (csr_r2e_table_write) env_table[1][csr_r2e_table_index] = csr_r2e_table_entry;
    if (csr_qbv_ctl.entry_write) begin
      env_gates[!egate_csr_qbv_status.oper_bank][csr_qbv_ctl.entry_index] = csr_qbv_ctl.entry;
    end
  end

  // Strobe monitor
  function automatic void check_strobe(strobe_e kind, logic [127:0] payload);
    int found;
    found = -1;
    foreach (model.strobes[i]) begin
      if (found < 0 && model.strobes[i].kind == kind && model.strobes[i].cycle == cyc) found = i;
    end
    if (found < 0) begin
      $display("ERROR: strobe %s in cycle %0d expected none seen one", kind.name(), cyc);
      errors++;
      return;
    end
    if (kind != StrobeQbvChange && model.strobes[found].payload != payload) begin
      $display("ERROR: strobe %s payload expected %h seen %h", kind.name(),
               model.strobes[found].payload, payload);
      errors++;
    end
    model.strobes.delete(found);
  endfunction

  longint strobe_count;

  always @(negedge clk) begin
    if (cyc == 0) begin
      // Nothing is reset before the first edge
    end else begin
      if (csr_tbase_ctl.incr_write) check_strobe(StrobeIncr, 128'(csr_tbase_ctl.incr));
      if (csr_tbase_ctl.trim_write) check_strobe(StrobeTrim, 128'(csr_tbase_ctl.trim));
      if (csr_tbase_ctl.load_write) check_strobe(StrobeLoad, 128'(csr_tbase_ctl.load_time));
      if (csr_tbase_ctl.step_write) check_strobe(StrobeStep, 128'(csr_tbase_ctl.step));
      if (rst_n && (csr_tbase_ctl.load_write || csr_tbase_ctl.step_write)) step_strobe_seen = 1'b1;
      if (csr_tbase_ctl.slew_write) begin
        check_strobe(StrobeSlew, 128'({csr_tbase_ctl.slew_rate, csr_tbase_ctl.slew}));
      end
      if (csr_qbv_ctl.entry_write) begin
        check_strobe(StrobeQbvEntry, 128'({csr_qbv_ctl.entry_index, csr_qbv_ctl.entry}));
      end
      if (csr_qbv_ctl.change_request) check_strobe(StrobeQbvChange, '0);
      if (csr_e2r_table_write) begin
        check_strobe(StrobeE2rTable, 128'({csr_e2r_table_index, csr_e2r_table_entry}));
      end
      if (csr_r2e_table_write) begin
        check_strobe(StrobeR2eTable, 128'({csr_r2e_table_index, csr_r2e_table_entry}));
      end
      strobe_count += longint'($countones(
          {
            csr_tbase_ctl.incr_write,
            csr_tbase_ctl.trim_write,
            csr_tbase_ctl.load_write,
            csr_tbase_ctl.step_write,
            csr_tbase_ctl.slew_write,
            csr_qbv_ctl.entry_write,
            csr_qbv_ctl.change_request,
            csr_e2r_table_write,
            csr_r2e_table_write
          }
      ));
      foreach (model.strobes[i]) begin
        if (model.strobes[i].cycle <= cyc) begin
          $display("ERROR: strobe %s in cycle %0d expected one seen none",
                   model.strobes[i].kind.name(), model.strobes[i].cycle);
          errors++;
          model.strobes.delete(i);
          break;
        end
      end
    end
  end

  // Outputs against the model
  task automatic expect_equal(string what, logic [127:0] expected, logic [127:0] seen);
    if (expected !== seen) begin
      $display("ERROR: %s expected %h seen %h (cycle %0d)", what, expected, seen, cyc);
      errors++;
    end
  endtask

  task automatic check_outputs();
    abt_parse_cfg_t parse[2];
    abt_quota_cfg_t quota[2];
    abt_stream_entry_t entry[2];
    logic [7:0] index[2];
    parse[0] = csr_e2r_parse_cfg;
    parse[1] = csr_r2e_parse_cfg;
    quota[0] = csr_e2r_quota_cfg;
    quota[1] = csr_r2e_quota_cfg;
    entry[0] = csr_e2r_table_entry;
    entry[1] = csr_r2e_table_entry;
    index[0] = csr_e2r_table_index;
    index[1] = csr_r2e_table_index;
    expect_equal("incr", 128'(model.incr), 128'(csr_tbase_ctl.incr));
    expect_equal("trim", 128'(model.trim), 128'(csr_tbase_ctl.trim));
    expect_equal("slew_rate", 128'(model.slew_rate), 128'(csr_tbase_ctl.slew_rate));
    expect_equal("load_time", 128'(model.load_time), 128'(csr_tbase_ctl.load_time));
    expect_equal("step", 128'(model.step), 128'(csr_tbase_ctl.step));
    expect_equal("slew", 128'(model.slew), 128'(csr_tbase_ctl.slew));
    expect_equal("bridge_delay", 128'(model.bridge_delay), 128'(csr_hold_cfg.bridge_delay));
    expect_equal("max_hold", 128'(model.max_hold), 128'(csr_hold_cfg.max_hold));
    expect_equal("late_tolerance", 128'(model.late_tolerance), 128'(csr_hold_cfg.late_tolerance));
    expect_equal("slot_limit", 128'(model.slot_limit), 128'(csr_hold_cfg.slot_limit));
    expect_equal("forward_limit", 128'(model.forward_limit), 128'(csr_seq_cfg.forward_limit));
    expect_equal("resync_run", 128'(model.resync_run), 128'(csr_seq_cfg.resync_run));
    expect_equal("timeout", 128'(model.timeout), 128'(csr_seq_cfg.timeout));
    expect_equal("egress_latency", 128'(model.egress_latency), 128'(csr_egate_latency));
    for (int dir = 0; dir < 2; dir++) begin
      expect_equal($sformatf("max_len[%0d]", dir), 128'(model.max_len[dir]),
                   128'(parse[dir].max_len));
      expect_equal($sformatf("default_class[%0d]", dir), 128'(model.default_class[dir]),
                   128'(parse[dir].default_class));
      for (int pcp = 0; pcp < 8; pcp++) begin
        expect_equal($sformatf("pcp_class[%0d][%0d]", dir, pcp), 128'(model.pcp_map[dir][4*pcp+:3]),
                     128'(parse[dir].pcp_class[pcp]));
      end
      for (int tclass = 0; tclass < 8; tclass++) begin
        expect_equal($sformatf("reserve[%0d][%0d]", dir, tclass), 128'(model.reserve[dir][tclass]),
                     128'(quota[dir].reserve[tclass]));
        expect_equal($sformatf("shared_limit[%0d][%0d]", dir, tclass),
                     128'(model.shared_limit[dir][tclass]), 128'(quota[dir].shared_limit[tclass]));
      end
      expect_equal($sformatf("table_index[%0d]", dir), 128'(model.table_index[dir]),
                   128'(index[dir]));
      expect_equal($sformatf("table_entry[%0d]", dir), 128'(model.table_entry(dir)),
                   128'(entry[dir]));
    end
    expect_equal("qbv enable", 128'(model.qbv_enable), 128'(csr_qbv_ctl.enable));
    expect_equal("qbv entry_index", 128'(model.entry_index), 128'(csr_qbv_ctl.entry_index));
    expect_equal("qbv entry gates", 128'(model.entry_gates), 128'(csr_qbv_ctl.entry.gates));
    expect_equal("qbv entry interval", 128'(model.entry_interval),
                 128'(csr_qbv_ctl.entry.interval));
    expect_equal("qbv base_time", 128'(model.base_time), 128'(csr_qbv_ctl.base_time));
    expect_equal("qbv cycle_time", 128'(model.cycle_time), 128'(csr_qbv_ctl.cycle_time));
    expect_equal("qbv list_length", 128'(model.list_length), 128'(csr_qbv_ctl.list_length));
    expect_equal("qbv read bank", 128'(model.read_bank), 128'(csr_qbv_read_bank));
    expect_equal("qbv read index", 128'(model.read_index), 128'(csr_qbv_read_index));
  endtask

  // irq and outputs in every cycle
  always @(posedge clk) begin
    logic expected_irq;
    #3;
    check_outputs();
    expected_irq = |(model.irq_status(cyc) & model.irq_enable);
    if (irq !== expected_irq) begin
      $display("ERROR: irq in cycle %0d expected %0b seen %0b", cyc, expected_irq, irq);
      errors++;
    end
    if (!rst_n && pready !== 1'b0) begin
      $display("ERROR: pready during reset expected 0 seen %b", pready);
      errors++;
    end
  end

  // Watchdog
  always @(posedge clk) begin
    if (cyc > max_cycles) begin
      $display("ERROR: watchdog expired after %0d cycles", cyc);
      $fatal(1, "watchdog");
    end
  end

  // APB master
  longint last_setup_cycle;
  longint last_exec_cycle;
  longint last_pready_cycle;
  int     last_waits;

  function automatic env_t env_now();
    env_t env;
    env.local_time    = tbase_local_time;
    env.sched_time    = tbase_sched_time;
    env.sched_offset  = tbase_sched_offset;
    env.busy          = tbase_csr_busy;
    env.step_pending  = tbase_csr_step_pending;
    env.oper_bank     = egate_csr_qbv_status.oper_bank;
    env.pending       = egate_csr_qbv_status.change_pending;
    env.oper_valid    = egate_csr_qbv_status.oper_valid;
    env.e2r_free_prev = e2r_free_prev;
    env.r2e_free_prev = r2e_free_prev;
    return env;
  endfunction

  // Called at a falling edge; returns at the falling edge after pready,
  // so accesses can follow back to back.
  task automatic apb(input bit write, input logic [11:0] addr, input logic [31:0] wdata,
                     output logic [31:0] rdata, output bit err, output bit aborted);
    logic [31:0] expected_rdata;
    bit          expected_err;
    bit          executed;
    int          waits;
    executed         = 1'b0;
    aborted          = 1'b0;
    waits            = 0;
    expected_rdata   = '0;
    expected_err     = 1'b0;
    psel             = 1'b1;
    penable          = 1'b0;
    pwrite           = write;
    paddr            = addr;
    pwdata           = wdata;
    last_setup_cycle = cyc;
    @(negedge clk);
    penable = 1'b1;
    forever begin
      if (!rst_n) begin
        aborted = 1'b1;
        break;
      end
      if (pready) begin
        if (!executed || cyc != last_exec_cycle + 1) begin
          $display("ERROR: pready in cycle %0d expected in the cycle after execution", cyc);
          errors++;
        end
        break;
      end
      if (executed) begin
        $display("ERROR: pready in cycle %0d expected 1 seen 0", cyc);
        errors++;
      end
      if (init_done && !executed) begin
        executed = 1'b1;
        last_exec_cycle = cyc;
        expected_err = model.access(write, addr, wdata, env_now(), cyc, expected_rdata);
      end
      waits++;
      @(negedge clk);
    end
    rdata = prdata;
    err = pslverr;
    last_waits = waits;
    last_pready_cycle = cyc;
    if (!aborted) begin
      if (err !== expected_err) begin
        $display("ERROR: pslverr of %s 0x%03h (data %h) expected %0b seen %0b",
                 write ? "write" : "read", addr, wdata, expected_err, err);
        errors++;
      end
      if (!write && rdata !== expected_rdata) begin
        $display("ERROR: read 0x%03h expected %h seen %h (cycle %0d)", addr, expected_rdata, rdata,
                 cyc);
        errors++;
      end
      @(negedge clk);
    end
    psel    = 1'b0;
    penable = 1'b0;
  endtask

  task automatic write_reg(logic [11:0] addr, logic [31:0] data, output bit err);
    logic [31:0] unused;
    bit aborted;
    apb(1'b1, addr, data, unused, err, aborted);
  endtask

  task automatic read_reg(logic [11:0] addr, output logic [31:0] data);
    bit err;
    bit aborted;
    apb(1'b0, addr, '0, data, err, aborted);
  endtask

  task automatic wr(logic [11:0] addr, logic [31:0] data);
    bit err;
    write_reg(addr, data, err);
  endtask

  task automatic rd(logic [11:0] addr);
    logic [31:0] data;
    read_reg(addr, data);
  endtask

  task automatic expect_err(bit expected, bit seen, string what);
    if (expected != seen) begin
      $display("ERROR: pslverr of %s expected %0b seen %0b", what, expected, seen);
      errors++;
    end
  endtask

  task automatic idle(int cycles);
    repeat (cycles) @(negedge clk);
  endtask

  // Reset with init_done held low for init_cycles after the release
  task automatic do_reset(int cycles, int init_cycles);
    rst_n = 1'b0;
    model.reset();
    pulses.delete();
    init_done_next = 1'b0;
    psel = 1'b0;
    penable = 1'b0;
    repeat (cycles) @(negedge clk);
    rst_n = 1'b1;
    release_cycle = cyc;
    if (init_cycles == 0) begin
      init_done_next = 1'b1;
    end else begin
      fork
        begin
          repeat (init_cycles) @(negedge clk);
          init_done_next = 1'b1;
        end
      join_none
    end
  endtask

  // Every mapped register, with unmapped neighbours
  logic [11:0] all_addrs[$];

  task automatic read_all();
    foreach (all_addrs[i]) rd(all_addrs[i]);
  endtask

  // Register lists
  logic [11:0] writable[$];
  logic [11:0] tbase_commits[5] = '{
      TBASE_INCR_INT,
      TBASE_TRIM,
      TBASE_LOAD_NS_HI,
      TBASE_STEP_NS_HI,
      TBASE_SLEW_NS
  };

  task automatic build_lists();
    for (int word = 0; word < 1024; word++) begin
      logic [11:0] addr;
      addr = 12'(word * 4);
      if (model.mapped(addr)) begin
        all_addrs.push_back(addr);
        if (!model.read_only(addr)) writable.push_back(addr);
      end
    end
  endtask

  // Random value, biased toward legal ones for registers with a range
  function automatic logic [31:0] random_value(logic [11:0] addr);
    logic [31:0] value;
    value = $urandom;
    if ($urandom_range(0, 3) != 0) begin
      case (addr)
        MAX_HOLD, LATE_TOLERANCE: value = $urandom_range(0, 300_000);
        SLOT_LIMIT: value = $urandom_range(0, 9);
        SEQ_FORWARD_LIMIT: value = $urandom_range(0, 32769);
        E2R_MAX_LEN, R2E_MAX_LEN: value = $urandom_range(50, 9300);
        QBV_LIST_LENGTH: value = $urandom_range(0, 65);
        QBV_CTRL: value = $urandom_range(0, 3);
        CTRL: value = 0;
        default: begin
          if (addr >= E2R_QUOTA && addr < R2E_QUOTA + 12'h20) begin
            value = {4'b0, 12'($urandom), 4'b0, 12'($urandom_range(0, 400))};
          end
        end
      endcase
    end
    return value;
  endfunction

  `include "tb_csr_tests.svh"

  initial begin
    string test;
    int    seed;
    model = new();
    model.reset_tables();
    errors = 0;
    strobe_count = 0;
    if (!$value$plusargs("TEST=%s", test)) test = "reset";
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    if (!$value$plusargs("MAX_CYCLES=%d", max_cycles)) max_cycles = 400_000;
    void'($urandom(seed));
    for (int bank = 0; bank < 2; bank++) begin
      for (int index = 0; index < 64; index++)
      env_gates[bank][index] = model.gate_init(bank, index);
    end
    for (int dir = 0; dir < 2; dir++) begin
      for (int index = 0; index < 256; index++) begin
        logic [79:0] entry;
        entry = model.stream_init(dir, index);
        env_table[dir][index] = entry[65:0];
      end
      table_index_delay[dir][0] = '0;
      table_index_delay[dir][1] = '0;
    end
    qbv_select_delay[0] = '0;
    qbv_select_delay[1] = '0;
    release_cycle = 0;
    time_frozen = 1'b0;
    busy_next = 1'b0;
    step_wait_next = 1;
    step_pending_left = 0;
    step_strobe_seen = 1'b0;
    tbase_csr_step_pending = 1'b0;
    pending_next = 1'b0;
    oper_bank_next = 1'b0;
    oper_valid_next = 1'b0;
    e2r_free_next = 12'd2048;
    r2e_free_next = 12'd2048;
    e2r_free_prev = 12'd2048;
    r2e_free_prev = 12'd2048;
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
    paddr = '0;
    pwdata = '0;
    init_done_next = 1'b0;
    rst_n = 1'b0;
    build_lists();
    @(negedge clk);
    $display("Running %s with seed %0d", test, seed);

    case (test)
      "reset": test_reset();
      "rw": test_rw();
      "errors": test_errors();
      "snapshot": test_snapshot();
      "staged": test_staged();
      "counters": test_counters();
      "irq": test_irq();
      "init_wait": test_init_wait();
      "random": test_random();
      "step_pending": test_step_pending();
      default: begin
        $display("ERROR: unknown test %s", test);
        errors++;
      end
    endcase

    idle(10);
    if (model.strobes.size() != 0) begin
      $display("ERROR: %0d strobes expected but never seen", model.strobes.size());
      errors++;
    end
    if (errors == 0) begin
      $display("TEST PASSED %s (%0d cycles, %0d strobes)", test, cyc, strobe_count);
    end else begin
      $display("FAIL %s with %0d errors", test, errors);
    end
    $finish;
  end

endmodule
