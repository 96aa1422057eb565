// List engine of hold: the slot table, the next-pointer RAM and the one
// arbiter that serializes every operation on them. An operation is either
// the admission of one frame (into its slot list, or straight into the sorter
// when the loader has passed its slot) or the load of one slot, whose list is
// walked into the sorter one frame a cycle. The loader runs one slot ahead of
// schedule time, walks skipped slots after a forward step, and sweeps the
// whole wheel when it falls a full turn behind. Frames that arrive during a
// sweep are queued in arrival order and admitted once the sweep is done.
module abt_hold_list
  import abt_pkg::*;
#(
    parameter int unsigned NumSlots = 2048,
    parameter int unsigned NumCells = Cells,
    parameter int unsigned KeyW = 22,
    localparam int unsigned SlotW = $clog2(NumSlots),
    localparam int unsigned AbsW = SlotW + 3,
    localparam int unsigned TurnW = AbsW - SlotW,
    localparam int unsigned SlotShift = KeyW - AbsW,
    localparam int unsigned PtrW = $clog2(NumCells)
) (
    input  logic clk,
    input  logic rst_n,
    output logic init_done,

    input logic [     3:0] cfg_slot_limit,
    input logic [    31:0] cfg_late_tolerance,
    input logic [AbsW-1:0] time_slot,
    input logic            time_giant_step,
    input logic            time_turn_step,
    input logic            time_forward_step,
    input logic            time_step_busy,

    // Turn steps taken up, and admission held off around a step
    output logic list_turn,
    output logic list_judge_block,
    output logic list_settled,

    // Admission request, one frame held until its operation ends
    input  logic                 admit_valid,
    output logic                 admit_ready,
    input  logic      [KeyW-1:0] admit_key,
    input  logic      [PtrW-1:0] admit_head,
    input  abt_free_t            admit_free,
    input  logic                 admit_past,
    input  logic                 admit_stale,
    input  logic                 admit_stale_next,

    // Sorter
    output logic            sorter_insert_valid,
    output logic [KeyW-1:0] sorter_insert_key,
    output logic [PtrW-1:0] sorter_insert_head,
    input  logic            sorter_has_room,
    input  logic            sorter_empty,

    // Release stage
    output logic            list_force_due,
    output logic            list_hold_head,
    output logic            list_walk_active,
    output logic [AbsW-1:0] list_walk_slot,

    // Info RAM read for the free request of a queued frame
    output logic                 fetch_valid,
    output logic      [PtrW-1:0] fetch_cell,
    input  abt_free_t            fetch_free,

    // Overflow drops and late releases
    output logic      overflow_valid,
    input  logic      overflow_ready,
    output abt_free_t overflow_free,
    output logic      late_release
);

  typedef struct packed {
    logic                 valid;
    logic [TurnW-1:0]     turn;
    logic                 loaded;
    logic [3:0]           count;
    logic [PtrW-1:0]      head;
    logic [SlotShift-1:0] head_offset;
    logic [PtrW-1:0]      tail;
  } slot_entry_t;

  typedef struct packed {
    logic [PtrW-1:0] next;
    logic [KeyW-1:0] next_key;
    logic            next_past;
    logic            next_direct;
  } next_entry_t;

  typedef struct packed {
    logic [PtrW-1:0] head;
    logic [KeyW-1:0] key;
    logic            past;
    logic            direct;
  } queued_t;

  typedef enum logic [2:0] {
    OpInit,
    OpIdle,
    OpAdmit,
    OpLoad,
    OpWalk,
    OpFetch,
    OpCapture,
    OpDrop
  } op_e;

  op_e                         op_q;
  logic        [      SlotW:0] init_index_q;
  logic                        init_done_q;
  logic        [     AbsW-1:0] load_slot_q;
  logic                        load_turn_q;
  logic                        op_drain_q;
  logic                        op_flush_q;
  logic                        op_replay_q;
  logic        [     KeyW-1:0] op_key_q;
  logic        [     PtrW-1:0] op_head_q;
  logic                        op_past_q;
  logic                        flush_q;
  logic                        flush_started_q;
  logic        [          1:0] flush_delay_q;
  logic        [      SlotW:0] flush_left_q;
  logic        [     AbsW-1:0] restart_slot_q;
  logic                        turn_taken_q;
  logic                        turn_settle_q;
  queued_t                     queue_first_q;
  logic        [     PtrW-1:0] queue_tail_q;
  logic        [       PtrW:0] queue_count_q;
  logic                        queue_fetch_q;
  abt_free_t                   drop_free_q;
  logic                        sweep_giant_q;
  logic                        drain_q;
  logic        [          3:0] walk_left_q;
  logic                        walk_first_q;
  logic        [     PtrW-1:0] walk_head_q;
  logic        [SlotShift-1:0] walk_offset_q;
  logic        [     AbsW-1:0] walk_slot_q;

  logic                        slot_en;
  logic                        slot_we;
  logic        [    SlotW-1:0] slot_addr;
  slot_entry_t                 slot_wdata;
  slot_entry_t                 slot_rdata;
  logic                        next_en;
  logic                        next_we;
  logic        [     PtrW-1:0] next_addr;
  next_entry_t                 next_wdata;
  next_entry_t                 next_rdata;

  logic        [     AbsW-1:0] lag;
  logic                        lag_behind;
  logic                        lag_turn;
  logic        [     AbsW-1:0] new_slot;
  logic        [     AbsW-1:0] new_distance;
  logic        [     AbsW-1:0] new_restart_distance;
  logic                        new_listable;
  logic                        new_queueable;
  logic        [     AbsW-1:0] admit_slot;
  logic        [     AbsW-1:0] admit_distance;
  logic                        admit_direct;
  logic                        queue_ready;
  logic                        loader_frozen;
  logic                        queue_open;
  logic                        stale_ahead;
  logic                        sweep_wait;
  logic                        want_load;
  logic                        want_admit;
  logic                        want_replay;
  logic                        grant_load;
  logic                        grant_admit;
  logic                        grant_append;
  logic                        grant_replay;
  queued_t                     new_frame;
  logic                        entry_live;
  logic        [          3:0] entry_count;
  logic                        entry_full;
  logic                        admit_done;
  logic                        admit_overflow;
  logic                        load_has_frames;
  logic                        walk_insert;
  logic                        walk_done;
  logic        [     PtrW-1:0] walk_cell;
  logic        [SlotShift-1:0] walk_offset;
  logic                        flush_trigger;
  logic                        stale_waiting;
  logic                        take_turn;
  logic                        take_giant;
  logic                        new_direct;

  // Distances on the absolute slot number, modulo eight turns
  assign lag = time_slot + AbsW'(1) - load_slot_q;
  assign lag_behind = !lag[AbsW-1];
  assign lag_turn = lag_behind && (lag > AbsW'(NumSlots));
  assign new_slot = admit_key[KeyW-1:SlotShift];
  assign new_distance = new_slot - load_slot_q;
  assign new_listable = new_distance[AbsW-1] || (new_distance < AbsW'(NumSlots));
  assign new_restart_distance = new_slot - restart_slot_q;
  assign new_queueable = admit_stale || (new_restart_distance < AbsW'(NumSlots));
  assign admit_slot = op_key_q[KeyW-1:SlotShift];
  assign admit_distance = admit_slot - load_slot_q;
  assign admit_direct = admit_distance[AbsW-1];

  // Step take-up. A step comes only while the unit is settled, so a step of
  // two turns or more starts a sweep at once, and any smaller forward step
  // leaves the loader behind, to walk or to sweep once the lag passes a
  // turn. While tbase holds a committed step back, the loader stays where
  // it is, because schedule time may already have jumped.
  assign stale_waiting = admit_stale_next || (admit_valid && admit_stale);
  assign take_turn = init_done_q && time_turn_step;
  assign take_giant = take_turn && time_giant_step;
  assign flush_trigger        = init_done_q && !flush_q && (queue_count_q == 0) &&
                                (take_giant || (lag_turn && (!time_step_busy || time_forward_step)));

  // Nothing of an earlier step is left, and the loader has caught up
  assign list_settled = init_done_q && !lag_behind && !flush_q && (queue_count_q == 0) &&
                        !drain_q && !stale_waiting && !turn_taken_q && !turn_settle_q;

  // A stale frame of the queue goes straight into the sorter when its slot
  // lies before the restart slot, or after a giant step, where slot distances
  // mean nothing. Otherwise it is admitted into its slot like any other.
  assign new_direct = admit_stale && (sweep_giant_q || new_restart_distance[AbsW-1]);
  assign new_frame = '{head: admit_head, key: admit_key, past: admit_past, direct: new_direct};
  assign queue_ready = (queue_count_q != 0) && !queue_fetch_q;

  // Requests. During a sweep every frame joins the queue, and so does every
  // frame that comes while the queue is not empty, so that slot counts are
  // taken in arrival order. The loader waits until the queue has been
  // admitted and the drain is done, so that no queued frame finds its slot
  // already passed. While it waits, a frame that seems to lie behind it is a
  // whole number of turns ahead and waits too.
  assign queue_open = flush_q || (queue_count_q != 0);
  assign loader_frozen = drain_q || (queue_count_q != 0);

  // A frame judged before the step that started the sweep goes ahead of the
  // sweep when its slot is in range, so that the sweep walks it in order.
  // The sweep starts once the late tests of such frames are done and they
  // have gone ahead or joined the queue.
  assign stale_ahead = flush_q && !flush_started_q && admit_stale && new_listable;
  assign sweep_wait  = !flush_started_q &&
      ((flush_delay_q != 0) || admit_stale_next || (admit_valid && admit_stale));

  always_comb begin
    want_load   = flush_q ? !sweep_wait : (lag_behind && !loader_frozen && !time_step_busy);
    want_replay = !flush_q && queue_ready;
    want_admit  = 1'b0;
    if (admit_valid) begin
      if (stale_ahead) begin
        want_admit = 1'b1;
      end else if (queue_open) begin
        want_admit = new_queueable;
      end else if (admit_stale) begin
        want_admit = 1'b1;
      end else if (loader_frozen) begin
        want_admit = !new_distance[AbsW-1] && (new_distance < AbsW'(NumSlots));
      end else begin
        want_admit = new_listable;
      end
    end
  end

  assign grant_load = (op_q == OpIdle) && want_load && (!want_admit || load_turn_q);
  assign grant_replay = (op_q == OpIdle) && want_replay && (!want_admit || load_turn_q);
  assign grant_admit = (op_q == OpIdle) && want_admit && !grant_load && !grant_replay;
  assign grant_append = grant_admit && queue_open && !stale_ahead;

  // Admission decision on the slot entry read in the grant cycle
  assign entry_live = slot_rdata.valid && (slot_rdata.turn == admit_slot[AbsW-1:SlotW]);
  assign entry_count = entry_live ? slot_rdata.count : 4'd0;
  assign entry_full = entry_count >= cfg_slot_limit;
  assign admit_overflow = (op_q == OpAdmit) && !op_drain_q && entry_full;
  assign admit_done     = (op_q == OpAdmit) &&
                          (admit_overflow ? (op_replay_q || overflow_ready) :
                           (op_drain_q || admit_direct) ? sorter_has_room : 1'b1);

  // Load decision
  assign load_has_frames = slot_rdata.valid && !slot_rdata.loaded && (slot_rdata.count != 0) &&
                           (op_flush_q || (slot_rdata.turn == load_slot_q[AbsW-1:SlotW]));

  // Walk: the first frame comes from the slot entry, the rest from next RAM
  assign walk_cell = walk_first_q ? walk_head_q : next_rdata.next;
  assign walk_offset = walk_first_q ? walk_offset_q : next_rdata.next_key[SlotShift-1:0];
  assign walk_insert = (op_q == OpWalk) && (walk_left_q != 0) && sorter_has_room;
  assign walk_done = (op_q == OpWalk) && (walk_left_q == 0);

  // Slot table port
  always_comb begin
    slot_en    = 1'b0;
    slot_we    = 1'b0;
    slot_addr  = load_slot_q[SlotW-1:0];
    slot_wdata = slot_rdata;
    unique case (op_q)
      OpInit: begin
        slot_en    = 1'b1;
        slot_we    = 1'b1;
        slot_addr  = init_index_q[SlotW-1:0];
        slot_wdata = '0;
      end
      OpIdle: begin
        // Every admission that is not a queue append reads its slot entry,
        // stale or not. OpAdmit decides on whatever the RAM returned last, so
        // a skipped read would list the frame against another slot's entry.
        slot_en = grant_load || (grant_admit && !grant_append) ||
            (grant_replay && !queue_first_q.direct);
        if (grant_load) begin
          slot_addr = load_slot_q[SlotW-1:0];
        end else if (grant_replay) begin
          slot_addr = queue_first_q.key[SlotShift+:SlotW];
        end else begin
          slot_addr = new_slot[SlotW-1:0];
        end
      end
      OpAdmit: begin
        slot_addr         = admit_slot[SlotW-1:0];
        slot_en           = admit_done && !op_drain_q && !admit_overflow;
        slot_we           = slot_en;
        slot_wdata.valid  = 1'b1;
        slot_wdata.turn   = admit_slot[AbsW-1:SlotW];
        slot_wdata.loaded = entry_live ? slot_rdata.loaded : admit_direct;
        slot_wdata.count  = entry_count + 4'd1;
        if (!admit_direct) begin
          slot_wdata.tail = op_head_q;
          if (entry_count == 0) begin
            slot_wdata.head        = op_head_q;
            slot_wdata.head_offset = op_key_q[SlotShift-1:0];
          end
        end
      end
      OpLoad: begin
        slot_en           = 1'b1;
        slot_we           = 1'b1;
        slot_wdata.valid  = !op_flush_q;
        slot_wdata.turn   = load_slot_q[AbsW-1:SlotW];
        slot_wdata.loaded = 1'b1;
        if (!op_flush_q && (slot_rdata.turn != load_slot_q[AbsW-1:SlotW] || !slot_rdata.valid)) begin
          slot_wdata.count = 4'd0;
        end
      end
      default: begin
      end
    endcase
  end

  abt_ram_sp #(
      .Depth(NumSlots),
      .Width($bits(slot_entry_t))
  ) u_slot_ram (
      .clk  (clk),
      .en   (slot_en),
      .we   (slot_we),
      .addr (slot_addr),
      .wdata(slot_wdata),
      .rdata(slot_rdata)
  );

  // Next RAM port: list and queue appends, walk and queue reads
  always_comb begin
    next_en    = 1'b0;
    next_we    = 1'b0;
    next_addr  = walk_cell;
    next_wdata = '{next: op_head_q, next_key: op_key_q, next_past: 1'b0, next_direct: 1'b0};
    if ((op_q == OpAdmit) && admit_done && !op_drain_q && !admit_overflow && !admit_direct &&
        (entry_count != 0)) begin
      next_en   = 1'b1;
      next_we   = 1'b1;
      next_addr = slot_rdata.tail;
    end else if (grant_append && (queue_count_q != 0)) begin
      next_en = 1'b1;
      next_we = 1'b1;
      next_addr = queue_tail_q;
      next_wdata = '{
          next: admit_head,
          next_key: admit_key,
          next_past: admit_past,
          next_direct: new_direct
      };
    end else if (grant_replay && (queue_count_q != 1)) begin
      next_en   = 1'b1;
      next_addr = queue_first_q.head;
    end else if (walk_insert && (walk_left_q > 4'd1)) begin
      next_en = 1'b1;
    end
  end

  abt_ram_sp #(
      .Depth(NumCells),
      .Width($bits(next_entry_t))
  ) u_next_ram (
      .clk  (clk),
      .en   (next_en),
      .we   (next_we),
      .addr (next_addr),
      .wdata(next_wdata),
      .rdata(next_rdata)
  );

  // Sorter inserts, from a walk or a direct admission
  always_comb begin
    sorter_insert_valid = 1'b0;
    sorter_insert_key   = op_key_q;
    sorter_insert_head  = op_head_q;
    if (walk_insert) begin
      sorter_insert_valid = 1'b1;
      sorter_insert_key   = {walk_slot_q, walk_offset};
      sorter_insert_head  = walk_cell;
    end else if (admit_done && !admit_overflow && (op_drain_q || admit_direct)) begin
      sorter_insert_valid = 1'b1;
    end
  end

  // Operation sequencing
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      op_q            <= OpInit;
      init_index_q    <= '0;
      init_done_q     <= 1'b0;
      load_slot_q     <= '0;
      load_turn_q     <= 1'b0;
      op_drain_q      <= 1'b0;
      op_flush_q      <= 1'b0;
      op_replay_q     <= 1'b0;
      op_key_q        <= '0;
      op_head_q       <= '0;
      op_past_q       <= 1'b0;
      flush_q         <= 1'b0;
      flush_started_q <= 1'b0;
      flush_delay_q   <= '0;
      flush_left_q    <= '0;
      restart_slot_q  <= '0;
      turn_taken_q    <= 1'b0;
      turn_settle_q   <= 1'b0;
      queue_first_q   <= '0;
      queue_tail_q    <= '0;
      queue_count_q   <= '0;
      queue_fetch_q   <= 1'b0;
      drop_free_q     <= '0;
      sweep_giant_q   <= 1'b0;
      drain_q         <= 1'b0;
      walk_left_q     <= '0;
      walk_first_q    <= 1'b0;
      walk_head_q     <= '0;
      walk_offset_q   <= '0;
      walk_slot_q     <= '0;
    end else begin
      // Frames in admission are marked stale when a turn step is taken up
      // and when a sweep starts, so that they go ahead of it
      turn_taken_q  <= take_turn || flush_trigger;
      turn_settle_q <= turn_taken_q;

      // Flush and drain state. The restart slot is the earliest slot that a
      // frame judged after the trigger can have.
      if (flush_delay_q != 0) begin
        flush_delay_q <= flush_delay_q - 2'd1;
      end
      if (flush_trigger) begin
        flush_q         <= 1'b1;
        flush_started_q <= 1'b0;
        flush_delay_q   <= 2'd3;
        flush_left_q    <= (SlotW + 1)'(NumSlots);
        restart_slot_q  <= time_slot - AbsW'(cfg_late_tolerance >> SlotShift) - AbsW'(2);
        sweep_giant_q   <= take_giant;
      end
      if (drain_q && sorter_empty && (queue_count_q == 0) && !admit_stale_next &&
          !(admit_valid && admit_stale) && (op_q == OpIdle)) begin
        drain_q <= 1'b0;
      end

      // Queue of frames that arrived during a sweep
      if (grant_append) begin
        queue_count_q <= queue_count_q + 1'b1;
        queue_tail_q  <= admit_head;
        if (queue_count_q == 0) begin
          queue_first_q <= new_frame;
        end
      end
      if (grant_replay) begin
        queue_count_q <= queue_count_q - 1'b1;
        queue_fetch_q <= (queue_count_q != 1);
      end
      if (queue_fetch_q) begin
        queue_fetch_q <= 1'b0;
        queue_first_q <= '{
            head: next_rdata.next,
            key: next_rdata.next_key,
            past: next_rdata.next_past,
            direct: next_rdata.next_direct
        };
      end

      unique case (op_q)
        OpInit: begin
          init_index_q <= init_index_q + 1'b1;
          if (init_index_q == (SlotW + 1)'(NumSlots - 1)) begin
            op_q        <= OpIdle;
            init_done_q <= 1'b1;
            load_slot_q <= time_slot;
          end
        end
        OpIdle: begin
          if (grant_load) begin
            op_q        <= OpLoad;
            op_flush_q  <= flush_q;
            load_turn_q <= 1'b0;
            if (flush_q) begin
              flush_started_q <= 1'b1;
            end
          end else if (grant_replay) begin
            op_q        <= OpAdmit;
            op_replay_q <= 1'b1;
            op_drain_q  <= queue_first_q.direct;
            op_key_q    <= queue_first_q.key;
            op_head_q   <= queue_first_q.head;
            op_past_q   <= queue_first_q.past;
            load_turn_q <= 1'b0;
          end else if (grant_admit) begin
            load_turn_q <= 1'b1;
            if (!grant_append) begin
              op_q        <= OpAdmit;
              op_replay_q <= 1'b0;
              op_drain_q  <= admit_stale && !stale_ahead && !new_listable;
              op_key_q    <= admit_key;
              op_head_q   <= admit_head;
              op_past_q   <= admit_past;
            end
          end
        end
        OpAdmit: begin
          if (admit_done) begin
            op_q <= (admit_overflow && op_replay_q) ? OpFetch : OpIdle;
          end
        end
        OpFetch: begin
          op_q <= OpCapture;
        end
        OpCapture: begin
          op_q        <= OpDrop;
          drop_free_q <= fetch_free;
        end
        OpDrop: begin
          if (overflow_ready) begin
            op_q <= OpIdle;
          end
        end
        OpLoad: begin
          op_q          <= OpWalk;
          walk_left_q   <= load_has_frames ? slot_rdata.count : 4'd0;
          walk_first_q  <= 1'b1;
          walk_head_q   <= slot_rdata.head;
          walk_offset_q <= slot_rdata.head_offset;
          walk_slot_q   <= op_flush_q ? {slot_rdata.turn, load_slot_q[SlotW-1:0]} : load_slot_q;
        end
        OpWalk: begin
          if (walk_insert) begin
            walk_left_q  <= walk_left_q - 4'd1;
            walk_first_q <= 1'b0;
          end
          if (walk_done) begin
            op_q <= OpIdle;
            if (op_flush_q) begin
              flush_left_q <= flush_left_q - 1'b1;
              if (flush_left_q == (SlotW + 1)'(1)) begin
                flush_q <= 1'b0;
                drain_q <= drain_q || sweep_giant_q;
                load_slot_q <= restart_slot_q;
              end else begin
                load_slot_q <= load_slot_q + 1'b1;
              end
            end else begin
              load_slot_q <= load_slot_q + 1'b1;
            end
          end
        end
        default: begin
          op_q <= OpIdle;
        end
      endcase
    end
  end

  // After a step of two turns or more every frame held before it is due,
  // and its key may alias into the future, so the sweep and the drain
  // release without the due test.
  assign init_done = init_done_q;
  assign list_turn = turn_taken_q;
  assign list_judge_block = time_step_busy || turn_taken_q || turn_settle_q;
  assign admit_ready = grant_append || (admit_done && !op_replay_q);
  assign list_force_due = drain_q || (flush_q && sweep_giant_q);
  assign list_walk_active = (op_q == OpWalk) && (walk_left_q != 0);
  // Stale frames of the queue go straight into the sorter, and the head
  // waits until they are all in, so they leave in S order among themselves
  assign list_hold_head   = !flush_q && sorter_has_room &&
      (((op_q == OpAdmit) && op_drain_q) || ((queue_count_q != 0) && queue_first_q.direct));
  assign list_walk_slot = walk_slot_q;
  assign fetch_valid = (op_q == OpFetch);
  assign fetch_cell = op_head_q;
  assign overflow_valid = (admit_overflow && !op_replay_q) || (op_q == OpDrop);
  assign overflow_free = (op_q == OpDrop) ? drop_free_q : admit_free;
  assign late_release = admit_done && !admit_overflow && op_past_q;

endmodule
