// Proof harness and checker of abt_bufm at a small size
module abt_bufm_formal #(
    parameter int unsigned NumCells = 16,
    parameter bit JoinProperties = 1'b0
) (
    input logic                                     clk,
    input logic                                     rst_n,
    input logic                                     parse_bufm_valid,
    input abt_pkg::abt_beat_t                       parse_bufm_beat,
    input logic                                     parse_bufm_commit,
    input logic               [  abt_pkg::LenW-1:0] parse_len,
    input logic               [abt_pkg::ClassW-1:0] parse_tclass,
    input logic                                     bufm_commit_ready,
    input logic                                     reader_req_valid,
    input logic               [ abt_pkg::CellW-1:0] reader_req_head,
    input logic                                     reader_req_discard,
    input logic                                     bufm_rdesc_ready,
    input logic                                     bufm_beat_ready,
    input logic               [                1:0] free_valid,
    input logic               [ abt_pkg::CellW-1:0] free_head_0,
    input logic               [ abt_pkg::CellW-1:0] free_head_1
);

  import abt_pkg::*;
  import abt_bufm_pkg::*;

  localparam int unsigned PtrW = $clog2(NumCells);
  localparam int unsigned PosW = PtrW + 1;
  localparam int unsigned TableW = $bits(abt_desc_t) - CellW;

  //--------------------------------------------------------------------------
  // Design under proof. Frame fields that no property reads are tied off.
  //--------------------------------------------------------------------------
  logic                     init_done;
  abt_desc_t                parse_bufm_desc;
  logic                     bufm_commit_valid;
  abt_desc_t                bufm_commit_desc;
  logic                     reader_req_ready;
  logic                     bufm_rdesc_valid;
  abt_desc_t                bufm_rdesc;
  logic                     bufm_beat_valid;
  abt_beat_t                bufm_beat;
  logic           [    1:0] free_ready;
  abt_free_t      [    1:0] free_req;
  logic                     bufm_csr_drop_valid;
  logic           [CellW:0] bufm_csr_free_cells;

  // Any quotas, fixed for the run, since no property depends on them
  (* anyconst *)abt_quota_cfg_t           quota_cfg;

  always_comb begin
    parse_bufm_desc        = '0;
    parse_bufm_desc.len    = parse_len;
    parse_bufm_desc.tclass = parse_tclass;
  end

  abt_bufm #(
      .NumCells(NumCells)
  ) u_dut (
      .clk                (clk),
      .rst_n              (rst_n),
      .init_done          (init_done),
      .quota_cfg          (quota_cfg),
      .parse_bufm_valid   (parse_bufm_valid),
      .parse_bufm_beat    (parse_bufm_beat),
      .parse_bufm_commit  (parse_bufm_commit),
      .parse_bufm_desc    (parse_bufm_desc),
      .bufm_commit_valid  (bufm_commit_valid),
      .bufm_commit_ready  (bufm_commit_ready),
      .bufm_commit_desc   (bufm_commit_desc),
      .reader_req_valid   (reader_req_valid),
      .reader_req_ready   (reader_req_ready),
      .reader_req_head    (reader_req_head),
      .reader_req_discard (reader_req_discard),
      .bufm_rdesc_valid   (bufm_rdesc_valid),
      .bufm_rdesc_ready   (bufm_rdesc_ready),
      .bufm_rdesc         (bufm_rdesc),
      .bufm_beat_valid    (bufm_beat_valid),
      .bufm_beat_ready    (bufm_beat_ready),
      .bufm_beat          (bufm_beat),
      .free_valid         (free_valid),
      .free_ready         (free_ready),
      .free_req           (free_req),
      .bufm_csr_drop_valid(bufm_csr_drop_valid),
      .bufm_csr_free_cells(bufm_csr_free_cells)
  );

  //--------------------------------------------------------------------------
  // Environment
  //--------------------------------------------------------------------------
  logic                started_q = 1'b0;
  logic [        10:0] beats_q;
  logic [NumCells-1:0] held_q;
  logic [    PtrW-1:0] held_tail_q      [NumCells];
  logic [    LenW-1:0] held_len_q       [NumCells];
  logic [  ClassW-1:0] held_class_q     [NumCells];
  logic [        10:0] beats;
  logic [    PtrW-1:0] commit_head;
  logic [    PtrW-1:0] req_head;
  logic [    PtrW-1:0] free_head        [       2];

  assign beats = beats_q + 11'd1;
  assign commit_head = bufm_commit_desc.head[PtrW-1:0];
  assign req_head = reader_req_head[PtrW-1:0];
  assign free_head[0] = free_head_0[PtrW-1:0];
  assign free_head[1] = free_head_1[PtrW-1:0];

  // Free ports carry what was committed
  for (genvar p = 0; p < 2; p++) begin : g_free_req
    assign free_req[p].head   = CellW'(free_head[p]);
    assign free_req[p].tail   = CellW'(held_tail_q[free_head[p]]);
    assign free_req[p].cells  = abt_cells(held_len_q[free_head[p]]);
    assign free_req[p].tclass = held_class_q[free_head[p]];
  end

  always_ff @(posedge clk) begin
    started_q <= 1'b1;
  end

  // Beats of the frame under way
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beats_q <= '0;
    end else if (parse_bufm_valid) begin
      beats_q <= parse_bufm_beat.last ? '0 : beats;
    end
  end

  // Frames committed and not yet handed back
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_q <= '0;
    end else begin
      for (int i = 0; i < NumCells; i++) begin
        if (bufm_commit_valid && bufm_commit_ready && commit_head == PtrW'(i)) begin
          held_q[i] <= 1'b1;
        end
        if ((reader_req_valid && reader_req_ready && req_head == PtrW'(i)) ||
            (free_valid[0] && free_ready[0] && free_head[0] == PtrW'(i)) ||
            (free_valid[1] && free_ready[1] && free_head[1] == PtrW'(i))) begin
          held_q[i] <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (bufm_commit_valid && bufm_commit_ready) begin
      held_tail_q[commit_head]  <= bufm_commit_desc.tail[PtrW-1:0];
      held_len_q[commit_head]   <= bufm_commit_desc.len;
      held_class_q[commit_head] <= bufm_commit_desc.tclass;
    end
  end

  always_comb begin
    if (!started_q) begin
      assume (!rst_n);
    end else begin
      assume (rst_n);
    end

    // Parse: beats only after initialization, lengths that match the beats
    if (parse_bufm_valid) begin
      assume (init_done);
      assume (beats < 11'd1152 || (beats == 11'd1152 && parse_bufm_beat.last));
      if (parse_bufm_beat.last && parse_bufm_commit) begin
        assume (parse_len != '0);
        assume (11'((parse_len + 14'd7) >> 3) == beats);
      end
    end

    // Reader and free ports hand back only held frames, each once
    if (reader_req_valid) begin
      assume (held_q[req_head]);
    end
    for (int p = 0; p < 2; p++) begin
      if (free_valid[p]) begin
        assume (held_q[free_head[p]]);
        assume (!(reader_req_valid && req_head == free_head[p]));
      end
    end
    if (free_valid[0] && free_valid[1]) begin
      assume (free_head[0] != free_head[1]);
    end
  end

  //--------------------------------------------------------------------------
  // Auxiliary state: where every cell is. A cell in a frame carries the head
  // cell of its chain and its place in that chain; a cell in the free list
  // carries its place in the list.
  //--------------------------------------------------------------------------
  typedef enum logic [1:0] {
    OwnList,
    OwnPrefetch,
    OwnFrame
  } owner_e;

  owner_e               owner_q          [NumCells];
  logic      [PtrW-1:0] chain_q          [NumCells];
  logic      [PosW-1:0] fpos_q           [NumCells];
  logic      [PosW-1:0] lpos_q           [NumCells];
  logic      [PosW-1:0] size_q           [NumCells];

  // Design state read by the checker
  logic                 prefetch_grant;
  logic                 prefetch_pending;
  logic                 splice_grant;
  abt_free_t            splice_req;
  logic                 take;
  logic      [PtrW-1:0] take_cell;
  logic      [PtrW-1:0] take_head;
  logic      [PtrW-1:0] list_head;
  logic      [PtrW-1:0] list_tail;
  logic      [  PtrW:0] list_count;
  logic      [PtrW-1:0] link_rdata;
  logic      [PtrW-1:0] link             [NumCells];
  logic      [PtrW-1:0] next             [NumCells];
  logic                 init_busy;
  logic      [PtrW-1:0] init_index;

  assign prefetch_grant   = u_dut.u_freelist.prefetch_grant;
  assign prefetch_pending = u_dut.u_freelist.prefetch_pending_q;
  assign splice_grant     = u_dut.u_freelist.splice_grant;
  assign splice_req       = u_dut.u_freelist.splice_req;
  assign take             = u_dut.u_write.take;
  assign take_cell        = u_dut.u_write.prefetch_cell;
  assign take_head        = u_dut.u_write.head_next;
  assign list_head        = u_dut.u_freelist.head_q;
  assign list_tail        = u_dut.u_freelist.tail_q;
  assign list_count       = u_dut.u_freelist.count_q;
  assign link_rdata       = u_dut.u_freelist.ram_rdata;
  assign init_busy        = !u_dut.u_freelist.init_done_q;
  assign init_index       = u_dut.u_freelist.init_index_q;

  // Link of every cell, with the write port's pending link already applied
  for (genvar c = 0; c < NumCells; c++) begin : g_link
    assign link[c] = u_dut.u_freelist.u_link_ram.g_flops.g_word[c].q;
    assign next[c] = (u_dut.u_write.link_pending_q && u_dut.u_write.link_cell_q == PtrW'(c)) ?
        u_dut.u_write.link_next_q : link[c];
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int c = 0; c < NumCells; c++) begin
        owner_q[c] <= OwnList;
        chain_q[c] <= '0;
        fpos_q[c]  <= '0;
        lpos_q[c]  <= PosW'(c);
        size_q[c]  <= '0;
      end
    end else begin
      for (int c = 0; c < NumCells; c++) begin
        if (prefetch_grant && owner_q[c] == OwnList) begin
          lpos_q[c] <= lpos_q[c] - 1'b1;
          if (PtrW'(c) == list_head) begin
            owner_q[c] <= OwnPrefetch;
          end
        end
        if (take && PtrW'(c) == take_cell) begin
          owner_q[c] <= OwnFrame;
          chain_q[c] <= take_head;
          fpos_q[c]  <= size_q[take_head];
        end
        if (splice_grant && owner_q[c] == OwnFrame && chain_q[c] == splice_req.head[PtrW-1:0]) begin
          owner_q[c] <= OwnList;
          lpos_q[c]  <= PosW'(list_count) + fpos_q[c];
        end
      end
      if (take) begin
        size_q[take_head] <= size_q[take_head] + 1'b1;
      end
      if (splice_grant) begin
        size_q[splice_req.head[PtrW-1:0]] <= '0;
      end
    end
  end

  //--------------------------------------------------------------------------
  // Auxiliary state of the commit queue: which frames are in it, and each
  // one's place, 0 being the next to leave
  //--------------------------------------------------------------------------
  logic [NumCells-1:0] queued_q;
  logic [    PosW-1:0] qpos_q          [NumCells];
  logic [    PosW-1:0] queued_count;
  logic                queue_push;
  logic [    PtrW-1:0] queue_push_head;
  logic                queue_take;
  logic [    PtrW-1:0] next_word       [NumCells];

  assign queue_push      = u_dut.u_commit.push_valid;
  assign queue_push_head = u_dut.u_commit.push_head;
  assign queue_take      = bufm_commit_valid && bufm_commit_ready;

  for (genvar c = 0; c < NumCells; c++) begin : g_next
    assign next_word[c] = u_dut.u_commit.u_next_ram.g_flops.g_word[c].q;
  end

  always_comb begin
    queued_count = '0;
    for (int c = 0; c < NumCells; c++) begin
      queued_count += PosW'(queued_q[c]);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      queued_q <= '0;
      for (int c = 0; c < NumCells; c++) begin
        qpos_q[c] <= '0;
      end
    end else begin
      for (int c = 0; c < NumCells; c++) begin
        if (queue_take && queued_q[c]) begin
          qpos_q[c] <= qpos_q[c] - 1'b1;
        end
      end
      if (queue_take) begin
        queued_q[commit_head] <= 1'b0;
      end
      if (queue_push) begin
        queued_q[queue_push_head] <= 1'b1;
        qpos_q[queue_push_head]   <= queued_count - PosW'(queue_take);
      end
    end
  end

  //--------------------------------------------------------------------------
  // Chain records: every place that holds a frame's head, tail and cells
  //--------------------------------------------------------------------------
  localparam int unsigned EndDepth = 4;
  localparam int unsigned Records = EndDepth + 1 + 1 + NumCells + 2 + 1 + 1 + 2 + 1 + 2 + 4 + 1 + 1;

  typedef struct packed {
    logic            valid;
    logic [PtrW-1:0] head;
    logic [PtrW-1:0] tail;
    logic [CellW:0]  cells;
  } record_t;

  record_t rec[Records];
  abt_desc_t table_desc[NumCells];

  function automatic logic fifo_ok(input logic [1:0] wr_ptr, input logic [1:0] rd_ptr,
                                   input logic [2:0] count, input logic [2:0] depth);
    logic [1:0] wrap;
    wrap = (depth == 3'd4) ? 2'(rd_ptr + count[1:0]) : {1'b0, 1'(rd_ptr[0] + count[0])};
    return (count <= depth) && (wr_ptr == wrap) && (3'(rd_ptr) < depth);
  endfunction

  function automatic logic [CellW:0] cells_of(input logic [LenW-1:0] len);
    return abt_cells(len);
  endfunction

  // Frame table as the next lookup would see it
  for (genvar c = 0; c < NumCells; c++) begin : g_table
    always_comb begin
      table_desc[c] = {CellW'(0), u_dut.u_table_ram.g_flops.g_word[c].q};
      if (u_dut.u_write.table_write_q && u_dut.u_write.table_addr_q == PtrW'(c)) begin
        table_desc[c] = {CellW'(0), u_dut.u_write.table_data_q};
      end
    end
  end

  always_comb begin
    int                       r;
    abt_bufm_end_t            end_entry;
    abt_desc_t                desc;
    abt_free_t                free_entry;
    logic          [PtrW-1:0] head;
    r = 0;
    for (int i = 0; i < Records; i++) rec[i] = '0;

    // Frame being written
    rec[r] = '{
        u_dut.u_write.in_frame_q && (u_dut.u_write.cells_q != '0),
        u_dut.u_write.head_q,
        u_dut.u_write.cell_q,
        u_dut.u_write.cells_q
    };
    r++;

    // Frame ends waiting for admission
    for (int k = 0; k < EndDepth; k++) begin
      end_entry = u_dut.u_admit.u_end_fifo.mem_q[2'(u_dut.u_admit.u_end_fifo.rd_ptr_q+2'(k))];
      rec[r] = '{
          (
          k < int'(u_dut.u_admit.u_end_fifo.count_q)
          ) && (
          (end_entry.kind == EndCommit) || (end_entry.cells != '0)
          ),
          end_entry.head[PtrW-1:0],
          end_entry.tail[PtrW-1:0],
          end_entry.cells
      };
      r++;
    end

    // Admission slot and the chain it frees
    rec[r] = '{
        u_dut.u_admit.apply_q
        && (
        u_dut.u_admit.apply_action_q != 2'd3
        ) && (
        (u_dut.u_admit.apply_action_q == 2'd0) || (u_dut.u_admit.apply_event_q.cells != '0)
        ),
        u_dut.u_admit.apply_event_q.head[PtrW-1:0],
        u_dut.u_admit.apply_event_q.tail[PtrW-1:0],
        u_dut.u_admit.apply_event_q.cells
    };
    r++;
    rec[r] = '{
        u_dut.u_admit.free_valid_q,
        u_dut.u_admit.free_req_q.head[PtrW-1:0],
        u_dut.u_admit.free_req_q.tail[PtrW-1:0],
        u_dut.u_admit.free_req_q.cells
    };
    r++;

    // Frames in the commit queue, described by the frame table, and frames
    // held outside. No frame is in both.
    for (int c = 0; c < NumCells; c++) begin
      rec[r] = '{
          held_q[c] || queued_q[c],
          PtrW'(c),
          held_q[c] ? held_tail_q[c] : table_desc[c].tail[PtrW-1:0],
          cells_of(held_q[c] ? held_len_q[c] : table_desc[c].len)
      };
      r++;
    end

    // Read requests and lookups, described by the frame table
    for (int k = 0; k < 2; k++) begin
      head = u_dut.u_read.u_req_fifo.mem_q[1'(u_dut.u_read.u_req_fifo.rd_ptr_q+1'(k))][PtrW:1];
      rec[r] = '{
          k < int'(u_dut.u_read.u_req_fifo.count_q),
          head,
          table_desc[head].tail[PtrW-1:0],
          cells_of(table_desc[head].len)
      };
      r++;
    end
    head = u_dut.u_read.lookup_head_q;
    rec[r] = '{
        u_dut.u_read.lookup_q,
        head,
        table_desc[head].tail[PtrW-1:0],
        cells_of(table_desc[head].len)
    };
    r++;
    desc = u_dut.u_read.stage_desc;
    rec[r] = '{
        u_dut.u_read.stage_valid_q,
        desc.head[PtrW-1:0],
        desc.tail[PtrW-1:0],
        cells_of(desc.len)
    };
    r++;

    // Frames queued for and in the row engine
    for (int k = 0; k < 2; k++) begin
      rec[r] = '{
          k < int'(u_dut.u_read.u_job_fifo.count_q),
          u_dut.u_read.u_job_fifo.mem_q[
          1'(u_dut.u_read.u_job_fifo.rd_ptr_q+1'(k))
          ][
          2*PtrW+LenW+ClassW-1
          -:
          PtrW
          ],
          u_dut.u_read.u_job_fifo.mem_q[
          1'(u_dut.u_read.u_job_fifo.rd_ptr_q+1'(k))
          ][
          PtrW+LenW+ClassW-1
          -:
          PtrW
          ],
          cells_of
          (
            u_dut.u_read.u_job_fifo.mem_q[
            1'(u_dut.u_read.u_job_fifo.rd_ptr_q+1'(k))
            ][
            LenW+ClassW-1
            -:
            LenW
            ]
          )
      };
      r++;
    end
    rec[r] = '{
        u_dut.u_read.active_q,
        u_dut.u_read.frame_q.head,
        u_dut.u_read.frame_q.tail,
        cells_of(u_dut.u_read.frame_q.len)
    };
    r++;

    // Chains waiting for the free arbiter and its output
    for (int k = 0; k < 2; k++) begin
      free_entry = u_dut.u_read.u_free_fifo.mem_q[1'(u_dut.u_read.u_free_fifo.rd_ptr_q+1'(k))];
      rec[r] = '{
          k < int'(u_dut.u_read.u_free_fifo.count_q),
          free_entry.head[PtrW-1:0],
          free_entry.tail[PtrW-1:0],
          free_entry.cells
      };
      r++;
    end
    for (int k = 0; k < 2; k++) begin
      free_entry = u_dut.u_free_arb.g_port[0].u_port_fifo.mem_q[
          1'(u_dut.u_free_arb.g_port[0].u_port_fifo.rd_ptr_q + 1'(k))];
      rec[r] = '{
          k < int'(u_dut.u_free_arb.g_port[0].u_port_fifo.count_q),
          free_entry.head[PtrW-1:0],
          free_entry.tail[PtrW-1:0],
          free_entry.cells
      };
      r++;
      free_entry = u_dut.u_free_arb.g_port[1].u_port_fifo.mem_q[
          1'(u_dut.u_free_arb.g_port[1].u_port_fifo.rd_ptr_q + 1'(k))];
      rec[r] = '{
          k < int'(u_dut.u_free_arb.g_port[1].u_port_fifo.count_q),
          free_entry.head[PtrW-1:0],
          free_entry.tail[PtrW-1:0],
          free_entry.cells
      };
      r++;
    end
    rec[r] = '{
        u_dut.u_free_arb.out_valid_q,
        u_dut.u_free_arb.out_req_q.head[PtrW-1:0],
        u_dut.u_free_arb.out_req_q.tail[PtrW-1:0],
        u_dut.u_free_arb.out_req_q.cells
    };
    r++;
  end

  //--------------------------------------------------------------------------
  // Reachability of the moves the properties are about
  //--------------------------------------------------------------------------
  always_comb begin
    if (started_q && rst_n) begin
      cover (take && u_dut.u_write.cells != '0);
      cover (splice_grant && !u_dut.u_free_arb.out_credit_q);
      cover (splice_grant && u_dut.u_free_arb.out_credit_q);
      cover (splice_grant && prefetch_pending);
      cover (bufm_csr_drop_valid);
      cover (u_dut.u_commit.next_write);
      cover (u_dut.u_commit.next_read);
    end
  end

  //--------------------------------------------------------------------------
  // Properties
  //--------------------------------------------------------------------------
  int unsigned   owned_list;
  int unsigned   owned_prefetch;
  abt_bufm_end_t end_check;
  abt_desc_t     desc_check;

  always_comb begin
    owned_list = 0;
    owned_prefetch = 0;
    for (int c = 0; c < NumCells; c++) begin
      owned_list += (owner_q[c] == OwnList) ? 1 : 0;
      owned_prefetch += (owner_q[c] == OwnPrefetch) ? 1 : 0;
    end
  end

  // The pdr task proves one property, the conjunction of all of them, so
  // that the invariants help each other. Other tasks check them one by one.
  logic proof_ok;

  `define PROOF_CHECK(condition) \
  begin \
    proof_ok &= (condition); \
    if (!JoinProperties) assert (condition); \
  end

  always_comb begin
    proof_ok = 1'b1;
    if (started_q && rst_n) begin
      //-- Cell moves: each cell leaves exactly the place it is in
      if (prefetch_grant) begin
        `PROOF_CHECK(owner_q[list_head] == OwnList);
        `PROOF_CHECK(list_count >= (PtrW + 1)'(2));
      end
      if (take) begin
        `PROOF_CHECK(owner_q[take_cell] == OwnPrefetch);
      end
      if (splice_grant) begin
        `PROOF_CHECK(owner_q[splice_req.head[PtrW-1:0]] == OwnFrame);
        `PROOF_CHECK(chain_q[splice_req.head[PtrW-1:0]] == splice_req.head[PtrW-1:0]);
        `PROOF_CHECK(owner_q[splice_req.tail[PtrW-1:0]] == OwnFrame);
        `PROOF_CHECK(chain_q[splice_req.tail[PtrW-1:0]] == splice_req.head[PtrW-1:0]);
        `PROOF_CHECK((CellW + 1)'(size_q[splice_req.head[PtrW-1:0]]) == splice_req.cells);
      end

      //-- Conservation: the design's counts match the cells in each place
      `PROOF_CHECK(32'(list_count) == owned_list);
      `PROOF_CHECK(32'(u_dut.u_freelist.fifo_count) == owned_prefetch);
      `PROOF_CHECK(32'(bufm_csr_free_cells) == owned_list + owned_prefetch);

      //-- Free list in RAM, in order from head to tail
      if (init_busy) begin
        for (int c = 0; c < NumCells; c++) begin
          `PROOF_CHECK(owner_q[c] == OwnList);
          `PROOF_CHECK(lpos_q[c] == PosW'(c));
          if (PtrW'(c) < init_index) begin
            `PROOF_CHECK(link[c] == PtrW'(c + 1));
          end
        end
        `PROOF_CHECK(list_head == '0);
        `PROOF_CHECK(list_tail == PtrW'(NumCells - 1));
        `PROOF_CHECK(!prefetch_pending);
      end else begin
        `PROOF_CHECK(owner_q[list_tail] == OwnList);
        `PROOF_CHECK(lpos_q[list_tail] == PosW'(list_count) - 1'b1);
        if (prefetch_pending) begin
          `PROOF_CHECK(owner_q[link_rdata] == OwnList);
          `PROOF_CHECK(lpos_q[link_rdata] == '0);
        end else begin
          `PROOF_CHECK(owner_q[list_head] == OwnList);
          `PROOF_CHECK(lpos_q[list_head] == '0);
        end
        for (int c = 0; c < NumCells; c++) begin
          if (owner_q[c] == OwnList) begin
            `PROOF_CHECK(lpos_q[c] < PosW'(list_count));
            if (PtrW'(c) != list_tail) begin
              `PROOF_CHECK(owner_q[link[c]] == OwnList);
              `PROOF_CHECK(lpos_q[link[c]] == lpos_q[c] + 1'b1);
            end
          end
        end
      end
      for (int c = 0; c < NumCells; c++) begin
        for (int d = c + 1; d < NumCells; d++) begin
          if (owner_q[c] == OwnList && owner_q[d] == OwnList) begin
            `PROOF_CHECK(lpos_q[c] != lpos_q[d]);
          end
          if (owner_q[c] == OwnFrame && owner_q[d] == OwnFrame && chain_q[c] == chain_q[d]) begin
            `PROOF_CHECK(fpos_q[c] != fpos_q[d]);
          end
        end
      end

      //-- FIFO pointers agree with their fill levels
      `PROOF_CHECK(fifo_ok(
                   u_dut.u_freelist.u_prefetch_fifo.wr_ptr_q,
                   u_dut.u_freelist.u_prefetch_fifo.rd_ptr_q,
                   u_dut.u_freelist.u_prefetch_fifo.count_q,
                   4
                   ));
      `PROOF_CHECK(fifo_ok(
                   u_dut.u_admit.u_end_fifo.wr_ptr_q,
                   u_dut.u_admit.u_end_fifo.rd_ptr_q,
                   u_dut.u_admit.u_end_fifo.count_q,
                   EndDepth
                   ));
      `PROOF_CHECK(fifo_ok(
                   u_dut.u_admit.u_credit_fifo.wr_ptr_q,
                   u_dut.u_admit.u_credit_fifo.rd_ptr_q,
                   u_dut.u_admit.u_credit_fifo.count_q,
                   2
                   ));
      `PROOF_CHECK(fifo_ok(
                   u_dut.u_read.u_req_fifo.wr_ptr_q,
                   u_dut.u_read.u_req_fifo.rd_ptr_q,
                   u_dut.u_read.u_req_fifo.count_q,
                   2
                   ));
      `PROOF_CHECK(fifo_ok(
                   u_dut.u_read.u_job_fifo.wr_ptr_q,
                   u_dut.u_read.u_job_fifo.rd_ptr_q,
                   u_dut.u_read.u_job_fifo.count_q,
                   2
                   ));
      `PROOF_CHECK(fifo_ok(
                   u_dut.u_read.u_free_fifo.wr_ptr_q,
                   u_dut.u_read.u_free_fifo.rd_ptr_q,
                   u_dut.u_read.u_free_fifo.count_q,
                   2
                   ));
      `PROOF_CHECK(fifo_ok(
                   u_dut.u_free_arb.g_port[0].u_port_fifo.wr_ptr_q,
                   u_dut.u_free_arb.g_port[0].u_port_fifo.rd_ptr_q,
                   u_dut.u_free_arb.g_port[0].u_port_fifo.count_q,
                   2
                   ));
      `PROOF_CHECK(fifo_ok(
                   u_dut.u_free_arb.g_port[1].u_port_fifo.wr_ptr_q,
                   u_dut.u_free_arb.g_port[1].u_port_fifo.rd_ptr_q,
                   u_dut.u_free_arb.g_port[1].u_port_fifo.count_q,
                   2
                   ));

      //-- Prefetch FIFO holds exactly the prefetched cells
      for (int k = 0; k < 4; k++) begin
        if (k < int'(u_dut.u_freelist.fifo_count)) begin
          `PROOF_CHECK(
              owner_q[u_dut.u_freelist.u_prefetch_fifo.mem_q[
              2'(u_dut.u_freelist.u_prefetch_fifo.rd_ptr_q + 2'(k))]] == OwnPrefetch);
          for (int j = k + 1; j < 4; j++) begin
            if (j < int'(u_dut.u_freelist.fifo_count)) begin
              `PROOF_CHECK(
                  u_dut.u_freelist.u_prefetch_fifo.mem_q[
                  2'(u_dut.u_freelist.u_prefetch_fifo.rd_ptr_q + 2'(k))] !=
                  u_dut.u_freelist.u_prefetch_fifo.mem_q[
                  2'(u_dut.u_freelist.u_prefetch_fifo.rd_ptr_q + 2'(j))]);
            end
          end
        end
      end

      //-- Chains in frames, linked in order
      for (int c = 0; c < NumCells; c++) begin
        `PROOF_CHECK(owner_q[c] inside {OwnList, OwnPrefetch, OwnFrame});
        if (size_q[c] != '0) begin
          `PROOF_CHECK(owner_q[c] == OwnFrame);
          `PROOF_CHECK(chain_q[c] == PtrW'(c));
        end
        if (owner_q[c] == OwnFrame) begin
          `PROOF_CHECK(owner_q[chain_q[c]] == OwnFrame);
          `PROOF_CHECK(chain_q[chain_q[c]] == chain_q[c]);
          `PROOF_CHECK(fpos_q[chain_q[c]] == '0);
          `PROOF_CHECK(fpos_q[c] < size_q[chain_q[c]]);
          if (fpos_q[c] + 1'b1 < size_q[chain_q[c]]) begin
            `PROOF_CHECK(owner_q[next[c]] == OwnFrame);
            `PROOF_CHECK(chain_q[next[c]] == chain_q[c]);
            `PROOF_CHECK(fpos_q[next[c]] == fpos_q[c] + 1'b1);
          end
        end
      end
      if (u_dut.u_write.link_pending_q) begin
        `PROOF_CHECK(owner_q[u_dut.u_write.link_cell_q] == OwnFrame);
      end

      //-- The write port's place in the frame agrees with the beats sent
      `PROOF_CHECK(beats_q <= 11'd1151);
      `PROOF_CHECK(u_dut.u_write.in_frame_q == (beats_q != '0));
      if (u_dut.u_write.in_frame_q) begin
        `PROOF_CHECK(u_dut.u_write.pos_q == beats_q[2:0]);
        if (u_dut.u_write.nobuf_q) begin
          `PROOF_CHECK(u_dut.u_write.cells_q <= 12'((beats_q + 11'd4) >> 3));
        end else begin
          `PROOF_CHECK(u_dut.u_write.cells_q == 12'((beats_q + 11'd4) >> 3));
        end
      end

      //-- Committed frames are described by the frame table
      for (int c = 0; c < NumCells; c++) begin
        if (held_q[c]) begin
          `PROOF_CHECK(table_desc[c].tail[PtrW-1:0] == held_tail_q[c]);
          `PROOF_CHECK(table_desc[c].len == held_len_q[c]);
        end
      end
      for (int k = 0; k < EndDepth; k++) begin
        end_check = u_dut.u_admit.u_end_fifo.mem_q[2'(u_dut.u_admit.u_end_fifo.rd_ptr_q+2'(k))];
        if (k < int'(u_dut.u_admit.u_end_fifo.count_q) && end_check.kind == EndCommit) begin
          `PROOF_CHECK(end_check.cells == abt_cells(table_desc[end_check.head[PtrW-1:0]].len));
          `PROOF_CHECK(table_desc[end_check.head[PtrW-1:0]].tail == end_check.tail);
        end
      end
      if (u_dut.u_admit.apply_q && u_dut.u_admit.apply_action_q == 2'd0) begin
        end_check = u_dut.u_admit.apply_event_q;
        `PROOF_CHECK(end_check.cells == abt_cells(table_desc[end_check.head[PtrW-1:0]].len));
        `PROOF_CHECK(table_desc[end_check.head[PtrW-1:0]].tail == end_check.tail);
      end
      if (u_dut.u_commit.fetch_pending_q) begin
        desc_check = {CellW'(0), u_dut.u_table_ram.rdata};
        `PROOF_CHECK(desc_check.tail == table_desc[u_dut.u_commit.out_head_q].tail);
        `PROOF_CHECK(desc_check.len == table_desc[u_dut.u_commit.out_head_q].len);
      end
      if (u_dut.u_commit.out_valid_q) begin
        desc_check = bufm_commit_desc;
        `PROOF_CHECK(desc_check.head[PtrW-1:0] == u_dut.u_commit.out_head_q);
        `PROOF_CHECK(desc_check.tail == table_desc[u_dut.u_commit.out_head_q].tail);
        `PROOF_CHECK(desc_check.len == table_desc[u_dut.u_commit.out_head_q].len);
      end

      //-- Commit queue: each frame enters once and leaves in order, the
      //-- design's count equals the frames inside, and the list is linked
      //-- from head to tail in that order
      if (queue_push) begin
        `PROOF_CHECK(!queued_q[queue_push_head]);
      end
      if (queue_take) begin
        `PROOF_CHECK(queued_q[commit_head]);
        `PROOF_CHECK(qpos_q[commit_head] == '0);
      end
      `PROOF_CHECK(!(u_dut.u_commit.next_write && u_dut.u_commit.next_read));
      `PROOF_CHECK(!(u_dut.u_commit.fetch_pending_q && u_dut.u_commit.out_valid_q));
      `PROOF_CHECK(
          PosW'(u_dut.u_commit.list_count_q) + PosW'(u_dut.u_commit.fetch_pending_q) +
                   PosW'(u_dut.u_commit.out_valid_q) == queued_count);
      if (u_dut.u_commit.fetch_pending_q || u_dut.u_commit.out_valid_q) begin
        `PROOF_CHECK(queued_q[u_dut.u_commit.out_head_q]);
        `PROOF_CHECK(qpos_q[u_dut.u_commit.out_head_q] == '0);
      end
      if (u_dut.u_commit.list_count_q != '0) begin
        `PROOF_CHECK(queued_q[u_dut.u_commit.list_tail_q]);
        `PROOF_CHECK(qpos_q[u_dut.u_commit.list_tail_q] == queued_count - 1'b1);
        `PROOF_CHECK(queued_q[u_dut.u_commit.list_head_q]);
        `PROOF_CHECK(
            qpos_q[u_dut.u_commit.list_head_q] == queued_count -
                     PosW'(u_dut.u_commit.list_count_q));
      end
      if (u_dut.u_commit.second_valid_q || u_dut.u_commit.read_pending_q) begin
        `PROOF_CHECK(u_dut.u_commit.list_count_q >= (PtrW + 1)'(2));
        `PROOF_CHECK(!(u_dut.u_commit.second_valid_q && u_dut.u_commit.read_pending_q));
      end
      if (u_dut.u_commit.second_valid_q) begin
        `PROOF_CHECK(u_dut.u_commit.second_q == next_word[u_dut.u_commit.list_head_q]);
      end
      if (u_dut.u_commit.read_pending_q) begin
        `PROOF_CHECK(u_dut.u_commit.next_rdata == next_word[u_dut.u_commit.list_head_q]);
      end
      for (int c = 0; c < NumCells; c++) begin
        `PROOF_CHECK(!(queued_q[c] && held_q[c]));
        if (queued_q[c]) begin
          `PROOF_CHECK(qpos_q[c] < queued_count);
          if (qpos_q[c] + 1'b1 < queued_count &&
              qpos_q[c] >= queued_count - PosW'(u_dut.u_commit.list_count_q)) begin
            `PROOF_CHECK(queued_q[next_word[c]]);
            `PROOF_CHECK(qpos_q[next_word[c]] == qpos_q[c] + 1'b1);
          end
        end
        for (int d = c + 1; d < NumCells; d++) begin
          if (queued_q[c] && queued_q[d]) begin
            `PROOF_CHECK(qpos_q[c] != qpos_q[d]);
          end
        end
      end
      if (u_dut.u_read.lookup_q) begin
        desc_check = {CellW'(0), u_dut.u_table_ram.rdata};
        `PROOF_CHECK(desc_check.tail == table_desc[u_dut.u_read.lookup_head_q].tail);
        `PROOF_CHECK(desc_check.len == table_desc[u_dut.u_read.lookup_head_q].len);
      end

      //-- Every record names a whole chain, and no two name the same one
      for (int i = 0; i < Records; i++) begin
        if (rec[i].valid) begin
          `PROOF_CHECK(owner_q[rec[i].head] == OwnFrame);
          `PROOF_CHECK(chain_q[rec[i].head] == rec[i].head);
          `PROOF_CHECK(owner_q[rec[i].tail] == OwnFrame);
          `PROOF_CHECK(chain_q[rec[i].tail] == rec[i].head);
          `PROOF_CHECK((CellW + 1)'(size_q[rec[i].head]) == rec[i].cells);
          `PROOF_CHECK((CellW + 1)'(fpos_q[rec[i].tail]) + 1'b1 == rec[i].cells);
          for (int j = i + 1; j < Records; j++) begin
            if (rec[j].valid) begin
              `PROOF_CHECK(rec[i].head != rec[j].head);
            end
          end
        end
      end
    end
  end

  always_comb begin
    if (JoinProperties && started_q && rst_n) assert (proof_ok);
  end

  `undef PROOF_CHECK

endmodule
