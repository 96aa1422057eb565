// Assertions of abt_bufm, bound to every instance
module abt_bufm_checker #(
    parameter int unsigned NumCells = 2048,
    parameter int unsigned InFlightReserve = 147,
    localparam int unsigned PtrW = $clog2(NumCells),
    localparam int unsigned CellW = abt_pkg::CellW,
    localparam int unsigned Classes = abt_pkg::Classes
) (
    input logic                    clk,
    input logic                    rst_n,
    input logic                    init_done,
    input abt_pkg::abt_quota_cfg_t quota_cfg,

    // Ports
    input logic                           parse_bufm_valid,
    input abt_pkg::abt_beat_t             parse_bufm_beat,
    input logic                           bufm_commit_valid,
    input logic                           bufm_commit_ready,
    input abt_pkg::abt_desc_t             bufm_commit_desc,
    input logic                           reader_req_valid,
    input logic                           reader_req_ready,
    input logic               [CellW-1:0] reader_req_head,
    input logic                           reader_req_discard,
    input logic                           bufm_rdesc_valid,
    input logic                           bufm_rdesc_ready,
    input abt_pkg::abt_desc_t             bufm_rdesc,
    input logic                           bufm_beat_valid,
    input logic                           bufm_beat_ready,
    input abt_pkg::abt_beat_t             bufm_beat,
    input logic               [      1:0] free_valid,
    input logic               [      1:0] free_ready,
    input abt_pkg::abt_free_t [      1:0] free_req,
    input logic               [  CellW:0] bufm_csr_free_cells,

    // Cell moves
    input logic                          prefetch_grant,
    input logic               [PtrW-1:0] list_head,
    input logic                          list_head_valid,
    input logic               [PtrW-1:0] list_tail,
    input logic               [  PtrW:0] list_count,
    input logic               [     2:0] prefetch_count,
    input logic                          prefetch_take,
    input logic               [PtrW-1:0] prefetch_cell,
    input logic               [PtrW-1:0] write_head,
    input logic                          splice_grant,
    input abt_pkg::abt_free_t            splice_req,
    input logic                          splice_credit,

    // Write port
    input logic nobuf_mark,
    input logic link_write_valid,
    input logic link_write_ready,
    input logic link_load,
    input logic row_write,
    input logic row_write_ready,
    input logic row_read_valid,
    input logic row_read_ready,
    input logic end_valid,
    input logic end_ready,

    // Admission
    input logic           end_head_valid,
    input logic           end_head_pop,
    input logic [    1:0] end_head_kind,
    input logic [CellW:0] reserve_used  [Classes],
    input logic [CellW:0] shared_used   [Classes],
    input logic [CellW:0] pool_used,

    // Commit queue
    input logic            queue_push,
    input logic [PtrW-1:0] queue_push_head,
    input logic [  PtrW:0] queue_count,
    input logic            queue_next_write,
    input logic            queue_next_read,

    // Read engine
    input logic read_row_push,
    input logic read_row_push_ready
);

  import abt_pkg::*;

  typedef enum logic [1:0] {
    OwnList,
    OwnPrefetch,
    OwnFrame
  } owner_e;

  //--------------------------------------------------------------------------
  // Where every cell is. A cell taken by the write port belongs to the chain
  // of its frame's head cell until that chain is spliced back.
  //--------------------------------------------------------------------------
  owner_e                     owner          [NumCells];
  logic        [    PtrW-1:0] chain          [NumCells];
  int unsigned                chain_size     [NumCells];
  int unsigned                owned_list;
  int unsigned                owned_prefetch;
  int unsigned                owned_frame;
  logic        [NumCells-1:0] committed;
  logic        [    PtrW-1:0] splice_head;
  logic        [    PtrW-1:0] splice_tail;

  assign splice_head = splice_req.head[PtrW-1:0];
  assign splice_tail = splice_req.tail[PtrW-1:0];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int i = 0; i < NumCells; i++) begin
        owner[i]      <= OwnList;
        chain[i]      <= '0;
        chain_size[i] <= 0;
      end
      owned_list     <= NumCells;
      owned_prefetch <= 0;
      owned_frame    <= 0;
    end else begin
      if (prefetch_grant) begin
        owner[list_head] <= OwnPrefetch;
      end
      if (prefetch_take) begin
        owner[prefetch_cell]   <= OwnFrame;
        chain[prefetch_cell]   <= write_head;
        chain_size[write_head] <= chain_size[write_head] + 1;
      end
      if (splice_grant) begin
        for (int i = 0; i < NumCells; i++) begin
          if (owner[i] == OwnFrame && chain[i] == splice_head) begin
            owner[i] <= OwnList;
          end
        end
        chain_size[splice_head] <= 0;
      end
      owned_list <= owned_list - 32'(prefetch_grant) + (splice_grant ? 32'(splice_req.cells) : 0);
      owned_prefetch <= owned_prefetch + 32'(prefetch_grant) - 32'(prefetch_take);
      owned_frame <= owned_frame + 32'(prefetch_take) - (splice_grant ? 32'(splice_req.cells) : 0);
    end
  end

  // Committed frames not yet handed back
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      committed <= '0;
    end else begin
      for (int i = 0; i < NumCells; i++) begin
        if (bufm_commit_valid && bufm_commit_ready &&
            bufm_commit_desc.head[PtrW-1:0] == PtrW'(i)) begin
          committed[i] <= 1'b1;
        end
        if ((reader_req_valid && reader_req_ready && reader_req_head[PtrW-1:0] == PtrW'(i)) ||
            (free_valid[0] && free_ready[0] && free_req[0].head[PtrW-1:0] == PtrW'(i)) ||
            (free_valid[1] && free_ready[1] && free_req[1].head[PtrW-1:0] == PtrW'(i))) begin
          committed[i] <= 1'b0;
        end
      end
    end
  end

  // Cell conservation and single ownership
  a_prefetch_from_list :
  assert property (@(posedge clk) disable iff (!rst_n)
    prefetch_grant |-> (owner[list_head] == OwnList) && (list_head != list_tail));

  a_take_from_prefetch :
  assert property (@(posedge clk) disable iff (!rst_n)
    prefetch_take |-> owner[prefetch_cell] == OwnPrefetch);

  a_splice_whole_chain :
  assert property (@(posedge clk) disable iff (!rst_n)
    splice_grant |-> (owner[splice_head] == OwnFrame) && (chain[splice_head] == splice_head) &&
        (owner[splice_tail] == OwnFrame) && (chain[splice_tail] == splice_head) &&
        (chain_size[splice_head] == 32'(splice_req.cells)));

  a_list_count :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(list_count) == owned_list);

  a_list_ends_free :
  assert property (@(posedge clk) disable iff (!rst_n)
    (!list_head_valid || owner[list_head] == OwnList) && (owner[list_tail] == OwnList) &&
        (list_count != '0));

  a_prefetch_count :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(prefetch_count) == owned_prefetch);

  a_free_cells :
  assert property (@(posedge clk) disable iff (!rst_n)
    32'(bufm_csr_free_cells) == owned_list + owned_prefetch);

  a_conservation :
  assert property (@(posedge clk) disable iff (!rst_n)
    owned_list + owned_prefetch + owned_frame == NumCells);

  // The reader and the free ports hand back only committed frames they hold,
  // and nothing is taken before init_done
  a_reader_head_committed :
  assert property (@(posedge clk) disable iff (!rst_n)
    reader_req_valid && reader_req_ready |-> committed[reader_req_head[PtrW-1:0]]);

  a_free_head_committed_0 :
  assert property (@(posedge clk) disable iff (!rst_n)
    free_valid[0] && free_ready[0] |-> committed[free_req[0].head[PtrW-1:0]]);

  a_nothing_taken_in_init :
  assert property (@(posedge clk) disable iff (!rst_n)
    !init_done |-> !reader_req_ready && free_ready == 2'b00);

  a_free_head_committed_1 :
  assert property (@(posedge clk) disable iff (!rst_n)
    free_valid[1] && free_ready[1] |-> committed[free_req[1].head[PtrW-1:0]]);

  //--------------------------------------------------------------------------
  // Start-up, queues and handshakes
  //--------------------------------------------------------------------------
  a_init_done_stays :
  assert property (@(posedge clk) disable iff (!rst_n) init_done |=> init_done);

  a_no_beat_before_init :
  assert property (@(posedge clk) disable iff (!rst_n) parse_bufm_valid |-> init_done);

  a_link_write_granted :
  assert property (@(posedge clk) disable iff (!rst_n) link_write_valid |-> link_write_ready);

  a_link_write_single :
  assert property (@(posedge clk) disable iff (!rst_n)
    link_load |-> !link_write_valid || link_write_ready);

  a_write_row_granted :
  assert property (@(posedge clk) disable iff (!rst_n) row_write |-> row_write_ready);

  // Row writes come at most two in a row, so a row read never waits longer
  int unsigned read_wait_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_wait_q <= 0;
    end else if (row_read_valid && !row_read_ready) begin
      read_wait_q <= read_wait_q + 1;
    end else begin
      read_wait_q <= 0;
    end
  end

  a_row_read_wait :
  assert property (@(posedge clk) disable iff (!rst_n) read_wait_q <= 2);

  a_end_fifo :
  assert property (@(posedge clk) disable iff (!rst_n) end_valid |-> end_ready);

  // Admission takes a frame end within a few cycles, whatever the commit
  // port does. Ends come at least five cycles apart, so this keeps the end
  // FIFO from filling with a wide margin.
  localparam int unsigned EndWaitMax = 16;
  int unsigned end_wait_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      end_wait_q <= 0;
    end else if (end_head_valid && !end_head_pop) begin
      end_wait_q <= end_wait_q + 1;
    end else begin
      end_wait_q <= 0;
    end
  end

  a_end_taken :
  assert property (@(posedge clk) disable iff (!rst_n) end_wait_q < EndWaitMax);

  a_read_row_fifo :
  assert property (@(posedge clk) disable iff (!rst_n) read_row_push |-> read_row_push_ready);

  a_commit_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    bufm_commit_valid && !bufm_commit_ready |=> bufm_commit_valid && $stable(
      bufm_commit_desc
  ));

  a_rdesc_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    bufm_rdesc_valid && !bufm_rdesc_ready |=> bufm_rdesc_valid && $stable(
      bufm_rdesc
  ));

  a_beat_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    bufm_beat_valid && !bufm_beat_ready |=> bufm_beat_valid && $stable(
      bufm_beat
  ));

  // Once a frame's first beat is out, the next one is there every cycle
  a_beat_no_bubble :
  assert property (@(posedge clk) disable iff (!rst_n)
    bufm_beat_valid && bufm_beat_ready && !bufm_beat.last |=> bufm_beat_valid);

  a_beat_keep :
  assert property (@(posedge clk) disable iff (!rst_n)
    bufm_beat_valid && !bufm_beat.last |-> bufm_beat.keep == '1);

  //--------------------------------------------------------------------------
  // Commit queue. Every admitted frame enters once and leaves once, in the
  // order it entered, and the design's count equals the frames inside.
  //--------------------------------------------------------------------------
  logic        [NumCells-1:0] queued;
  int unsigned                queue_serial[NumCells];
  int unsigned                queue_in;
  int unsigned                queue_out;
  logic        [    PtrW-1:0] commit_head;
  logic                       commit_take;

  assign commit_head = bufm_commit_desc.head[PtrW-1:0];
  assign commit_take = bufm_commit_valid && bufm_commit_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      queued    <= '0;
      queue_in  <= 0;
      queue_out <= 0;
    end else begin
      if (commit_take) begin
        queued[commit_head] <= 1'b0;
        queue_out <= queue_out + 1;
      end
      if (queue_push) begin
        queued[queue_push_head] <= 1'b1;
        queue_serial[queue_push_head] <= queue_in;
        queue_in <= queue_in + 1;
      end
    end
  end

  a_queue_push_once :
  assert property (@(posedge clk) disable iff (!rst_n) queue_push |-> !queued[queue_push_head]);

  a_queue_push_owner :
  assert property (@(posedge clk) disable iff (!rst_n)
    queue_push |-> (owner[queue_push_head] == OwnFrame) && (chain[queue_push_head] == queue_push_head)
        && !committed[queue_push_head]);

  a_queue_leave_queued :
  assert property (@(posedge clk) disable iff (!rst_n) commit_take |-> queued[commit_head]);

  a_queue_order :
  assert property (@(posedge clk) disable iff (!rst_n)
    commit_take |-> queue_serial[commit_head] == queue_out);

  a_queue_count :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(queue_count) == queue_in - queue_out);

  // A lookup, a table write and a lookup in a row hold off the frame table
  // read, and a push delays the read of the next link by one cycle, so the
  // output register is empty for at most five cycles while frames wait
  localparam int unsigned QueueWaitMax = 5;
  int unsigned queue_wait_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      queue_wait_q <= 0;
    end else if (!bufm_commit_valid && queue_count != '0) begin
      queue_wait_q <= queue_wait_q + 1;
    end else begin
      queue_wait_q <= 0;
    end
  end

  a_queue_wait :
  assert property (@(posedge clk) disable iff (!rst_n) queue_wait_q <= QueueWaitMax);

  a_queue_next_port :
  assert property (@(posedge clk) disable iff (!rst_n) !(queue_next_write && queue_next_read));

  //--------------------------------------------------------------------------
  // Admission. While the reservations leave room for the in-flight reserve
  // and none has changed since the direction was last idle, charged cells
  // stay within the buffer less that reserve and the write port never runs
  // out of cells.
  //--------------------------------------------------------------------------
  int unsigned                        reserve_sum;
  int unsigned                        charged_sum;
  int unsigned                        shared_sum;
  logic                               quota_sane_q;
  logic        [Classes-1:0][CellW:0] reserve_last_q;
  logic                               reserve_last_valid_q;
  logic                               reserve_moved;
  logic                               holds_cells;
  logic                               reserve_moved_q;

  always_comb begin
    reserve_sum = 0;
    charged_sum = 32'(pool_used);
    shared_sum  = 0;
    for (int c = 0; c < Classes; c++) begin
      reserve_sum += 32'(quota_cfg.reserve[c]);
      charged_sum += 32'(reserve_used[c]);
      shared_sum += 32'(shared_used[c]);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      quota_sane_q <= 1'b1;
    end else if (reserve_sum + InFlightReserve > NumCells) begin
      quota_sane_q <= 1'b0;
    end
  end

  // A reservation changed while the direction holds cells keeps the cells
  // already charged, so the charged total can pass the buffer less the
  // reserve, as the register map allows. A change under a frame that holds
  // cells but is not charged yet counts as well, because its decision can see
  // the new reservations before the pool size that follows them. The flag
  // clears once every cell is free again.
  assign holds_cells   = 32'(bufm_csr_free_cells) != NumCells;
  assign reserve_moved = reserve_last_valid_q && (quota_cfg.reserve != reserve_last_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reserve_last_q       <= '0;
      reserve_last_valid_q <= 1'b0;
      reserve_moved_q      <= 1'b0;
    end else begin
      reserve_last_q       <= quota_cfg.reserve;
      reserve_last_valid_q <= 1'b1;
      if (reserve_moved && holds_cells) begin
        reserve_moved_q <= 1'b1;
      end else if (!holds_cells) begin
        reserve_moved_q <= 1'b0;
      end
    end
  end

  a_pool_is_shared_sum :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(pool_used) == shared_sum);

  a_charged_within_buffer :
  assert property (@(posedge clk) disable iff (!rst_n)
    quota_sane_q && !reserve_moved_q |-> charged_sum + InFlightReserve <= NumCells);

  a_reserve_keeps_writer_fed :
  assert property (@(posedge clk) disable iff (!rst_n)
    quota_sane_q && !reserve_moved_q |-> !nobuf_mark);

  // Frames that take the write port's last cells do happen
  c_nobuf :
  cover property (@(posedge clk) disable iff (!rst_n) nobuf_mark);
  c_splice_credit :
  cover property (@(posedge clk) disable iff (!rst_n) splice_grant && splice_credit);
  c_queue_deep :
  cover property (@(posedge clk) disable iff (!rst_n) queue_count >= (PtrW + 1)'(NumCells / 4));
  c_reserve_moved_settled :
  cover property (@(posedge clk) disable iff (!rst_n) reserve_moved_q ##1 !reserve_moved_q);

  logic unused_ok;
  assign unused_ok = ^{parse_bufm_beat, bufm_rdesc, reader_req_discard, end_head_kind};

endmodule

bind abt_bufm abt_bufm_checker #(
    .NumCells(NumCells),
    .InFlightReserve(InFlightReserve)
) u_abt_bufm_checker (
    .clk(clk),
    .rst_n(rst_n),
    .init_done(init_done),
    .quota_cfg(quota_cfg),
    .parse_bufm_valid(parse_bufm_valid),
    .parse_bufm_beat(parse_bufm_beat),
    .bufm_commit_valid(bufm_commit_valid),
    .bufm_commit_ready(bufm_commit_ready),
    .bufm_commit_desc(bufm_commit_desc),
    .reader_req_valid(reader_req_valid),
    .reader_req_ready(reader_req_ready),
    .reader_req_head(reader_req_head),
    .reader_req_discard(reader_req_discard),
    .bufm_rdesc_valid(bufm_rdesc_valid),
    .bufm_rdesc_ready(bufm_rdesc_ready),
    .bufm_rdesc(bufm_rdesc),
    .bufm_beat_valid(bufm_beat_valid),
    .bufm_beat_ready(bufm_beat_ready),
    .bufm_beat(bufm_beat),
    .free_valid(free_valid),
    .free_ready(free_ready),
    .free_req(free_req),
    .bufm_csr_free_cells(bufm_csr_free_cells),
    .prefetch_grant(u_freelist.prefetch_grant),
    .list_head(u_freelist.head_q),
    .list_head_valid(!u_freelist.prefetch_pending_q),
    .list_tail(u_freelist.tail_q),
    .list_count(u_freelist.count_q),
    .prefetch_count(u_freelist.fifo_count),
    .prefetch_take(prefetch_take),
    .prefetch_cell(prefetch_cell),
    .write_head(u_write.head_next),
    .splice_grant(splice_ready),
    .splice_req(splice_req),
    .splice_credit(splice_credit),
    .nobuf_mark(u_write.need_cell && !prefetch_valid),
    .link_write_valid(link_write_valid),
    .link_write_ready(link_write_ready),
    .link_load(u_write.take && (u_write.cells != '0)),
    .row_write(u_write.row_valid),
    .row_write_ready(u_write.row_ready),
    .row_read_valid(row_read_valid),
    .row_read_ready(row_read_ready),
    .end_valid(end_valid),
    .end_ready(end_ready),
    .end_head_valid(u_admit.end_fifo_valid),
    .end_head_pop(u_admit.end_fifo_pop),
    .end_head_kind(u_admit.end_fifo_event.kind),
    .reserve_used(u_admit.reserve_used_q),
    .shared_used(u_admit.shared_used_q),
    .pool_used(u_admit.pool_used_q),
    .queue_push(u_commit.push_valid),
    .queue_push_head(u_commit.push_head),
    .queue_count        (u_commit.list_count_q + (PtrW + 1)'(u_commit.fetch_pending_q) +
                         (PtrW + 1)'(u_commit.out_valid_q)),
    .queue_next_write(u_commit.next_write),
    .queue_next_read(u_commit.next_read),
    .read_row_push(u_read_beat.issued_q),
    .read_row_push_ready(u_read_beat.u_row_fifo.in_ready)
);
