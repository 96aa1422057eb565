// Read engine of the buffer manager. A request looks up the frame table at
// its head cell, then either frees the chain (discard) or hands the
// descriptor out and queues the frame for the row engine. The row engine
// walks the chain through the link RAM one cell ahead and issues row reads
// as long as the row FIFO has room, and frees the chain once its last row
// read has been issued.
module abt_bufm_read #(
    parameter int unsigned NumCells = 2048,
    parameter int unsigned ReqFifoDepth = 2,
    parameter int unsigned JobFifoDepth = 2,
    parameter int unsigned DescFifoDepth = 2,
    parameter int unsigned FreeFifoDepth = 2,
    localparam int unsigned PtrW = $clog2(NumCells),
    localparam int unsigned RowAddrW = PtrW + 1,
    localparam int unsigned CellW = abt_pkg::CellW,
    localparam int unsigned LenW = abt_pkg::LenW,
    localparam int unsigned ClassW = abt_pkg::ClassW,
    localparam int unsigned TableW = $bits(abt_pkg::abt_desc_t) - CellW
) (
    input logic clk,
    input logic rst_n,
    input logic enable,

    // Requests of the reader
    input  logic            reader_req_valid,
    output logic            reader_req_ready,
    input  logic [PtrW-1:0] reader_req_head,
    input  logic            reader_req_discard,

    // Descriptor of each frame read
    output logic               bufm_rdesc_valid,
    input  logic               bufm_rdesc_ready,
    output abt_pkg::abt_desc_t bufm_rdesc,

    // Frame table lookup, data one cycle after the grant
    output logic              table_read_valid,
    input  logic              table_read_ready,
    output logic [  PtrW-1:0] table_read_addr,
    input  logic [TableW-1:0] table_read_data,

    // Chain walk, next cell one cycle after the grant
    output logic            walk_valid,
    input  logic            walk_ready,
    output logic [PtrW-1:0] walk_cell,
    input  logic [PtrW-1:0] walk_next,

    // Row reads
    output logic                                            row_read_valid,
    input  logic                                            row_read_ready,
    output logic                             [RowAddrW-1:0] row_read_addr,
    output abt_bufm_pkg::abt_bufm_row_meta_t                row_read_meta,
    input  logic                                            row_credit,

    // Chains to free, with their class credit
    output logic               free_valid,
    input  logic               free_ready,
    output abt_pkg::abt_free_t free_req
);

  import abt_pkg::*;
  import abt_bufm_pkg::*;

  localparam int unsigned RowIndexW = LenW - 4;

  typedef struct packed {
    logic [PtrW-1:0]   head;
    logic [PtrW-1:0]   tail;
    logic [LenW-1:0]   len;
    logic [ClassW-1:0] tclass;
  } job_t;

  // Request FIFO
  logic                      req_in_ready;
  logic                      req_valid;
  logic                      req_pop;
  logic      [     PtrW-1:0] req_head;
  logic                      req_discard;

  // Lookup and its result
  logic                      lookup_q;
  logic      [     PtrW-1:0] lookup_head_q;
  logic                      lookup_discard_q;
  logic                      stage_valid_q;
  logic      [     PtrW-1:0] stage_head_q;
  logic                      stage_discard_q;
  logic      [   TableW-1:0] stage_entry_q;
  abt_desc_t                 stage_desc;
  logic                      stage_leave;
  logic                      stage_free;
  logic                      desc_in_ready;
  logic                      job_in_ready;

  // Row engine
  logic                      job_valid;
  logic                      job_pop;
  job_t                      job;
  job_t                      job_in;
  logic                      active_q;
  job_t                      frame_q;
  logic      [RowIndexW-1:0] row_q;
  logic      [RowIndexW-1:0] last_row_q;
  logic      [          1:0] last_beats_q;
  logic      [          7:0] last_keep_q;
  logic      [     PtrW-1:0] cur_cell_q;
  logic                      cur_valid_q;
  logic      [     PtrW-1:0] next_cell_q;
  logic                      next_valid_q;
  logic                      walk_pending_q;
  logic      [      CellW:0] fetch_left_q;
  logic                      last_row;
  logic                      issue;
  logic                      consume;
  logic                      finish;
  logic                      start;
  logic      [      CellW:0] job_cells;

  // Free FIFO
  logic                      free_in_valid;
  logic                      free_in_ready;
  abt_free_t                 free_in;

  // Requests
  // Fill level not used
  // verilator lint_off PINCONNECTEMPTY
  abt_sync_fifo #(
      .Width(PtrW + 1),
      .Depth(ReqFifoDepth)
  ) u_req_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (reader_req_valid && enable),
      .in_ready (req_in_ready),
      .in_data  ({reader_req_head, reader_req_discard}),
      .out_valid(req_valid),
      .out_ready(req_pop),
      .out_data ({req_head, req_discard}),
      .count    ()
  );
  // verilator lint_on PINCONNECTEMPTY

  // Nothing is taken before the free list is built
  assign reader_req_ready = req_in_ready && enable;

  // Frame table lookup. The stage register must be free when the data
  // arrives, so a lookup waits while the previous one is still in flight.
  assign table_read_valid = req_valid && !lookup_q && (!stage_valid_q || stage_leave);
  assign table_read_addr  = req_head;
  assign req_pop          = table_read_valid && table_read_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lookup_q      <= 1'b0;
      stage_valid_q <= 1'b0;
    end else begin
      lookup_q <= req_pop;
      if (lookup_q) begin
        stage_valid_q <= 1'b1;
      end else if (stage_leave) begin
        stage_valid_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (req_pop) begin
      lookup_head_q    <= req_head;
      lookup_discard_q <= req_discard;
    end
    if (lookup_q) begin
      stage_head_q    <= lookup_head_q;
      stage_discard_q <= lookup_discard_q;
      stage_entry_q   <= table_read_data;
    end
  end

  assign stage_desc = {CellW'(stage_head_q), stage_entry_q};

  // A discarded frame goes straight to the free FIFO, after any chain the
  // row engine is freeing in the same cycle
  assign stage_free = stage_valid_q && stage_discard_q && !finish && free_in_ready;
  assign stage_leave = stage_valid_q &&
      (stage_discard_q ? stage_free : (desc_in_ready && job_in_ready));

  // Fill level not used
  // verilator lint_off PINCONNECTEMPTY
  abt_sync_fifo #(
      .Width($bits(abt_desc_t)),
      .Depth(DescFifoDepth)
  ) u_desc_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (stage_valid_q && !stage_discard_q && job_in_ready),
      .in_ready (desc_in_ready),
      .in_data  (stage_desc),
      .out_valid(bufm_rdesc_valid),
      .out_ready(bufm_rdesc_ready),
      .out_data (bufm_rdesc),
      .count    ()
  );

  // verilator lint_on PINCONNECTEMPTY

  assign job_in.head   = stage_head_q;
  assign job_in.tail   = stage_desc.tail[PtrW-1:0];
  assign job_in.len    = stage_desc.len;
  assign job_in.tclass = stage_desc.tclass;

  // Fill level not used
  // verilator lint_off PINCONNECTEMPTY
  abt_sync_fifo #(
      .Width($bits(job_t)),
      .Depth(JobFifoDepth)
  ) u_job_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (stage_valid_q && !stage_discard_q && desc_in_ready),
      .in_ready (job_in_ready),
      .in_data  (job_in),
      .out_valid(job_valid),
      .out_ready(job_pop),
      .out_data (job),
      .count    ()
  );

  // verilator lint_on PINCONNECTEMPTY

  // Row issue
  assign last_row = (row_q == last_row_q);
  // The second row of a cell is only issued once the next cell is known or
  // arriving, so the walk always has a current cell to read from
  assign row_read_valid = active_q && cur_valid_q && row_credit &&
      (last_row ? free_in_ready : (!row_q[0] || next_valid_q || walk_pending_q));
  assign row_read_addr = {cur_cell_q, row_q[0]};
  assign issue = row_read_valid && row_read_ready;
  assign finish = issue && last_row;
  assign consume = issue && !last_row && row_q[0];
  assign start = job_valid && (!active_q || finish);
  assign job_pop = start;
  assign job_cells = abt_cells(job.len);

  always_comb begin
    row_read_meta.frame_last     = last_row;
    row_read_meta.beats_less_one = last_row ? last_beats_q : 2'd3;
    row_read_meta.last_keep      = last_keep_q;
  end

  // Chain walk, one cell ahead of the rows
  assign walk_valid = active_q && cur_valid_q && !next_valid_q && !walk_pending_q &&
      (fetch_left_q != '0) && !finish;
  assign walk_cell = cur_cell_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_q       <= 1'b0;
      cur_valid_q    <= 1'b0;
      next_valid_q   <= 1'b0;
      walk_pending_q <= 1'b0;
      row_q          <= '0;
      fetch_left_q   <= '0;
    end else begin
      walk_pending_q <= walk_valid && walk_ready;

      if (start) begin
        active_q     <= 1'b1;
        cur_valid_q  <= 1'b1;
        next_valid_q <= 1'b0;
        row_q        <= '0;
        fetch_left_q <= job_cells - 1'b1;
      end else begin
        if (finish) begin
          active_q    <= 1'b0;
          cur_valid_q <= 1'b0;
        end else if (issue) begin
          row_q <= row_q + 1'b1;
        end

        if (walk_valid && walk_ready) begin
          fetch_left_q <= fetch_left_q - 1'b1;
        end

        // A returning link goes to the current cell if that one is used up
        if (walk_pending_q) begin
          if (consume || !cur_valid_q) begin
            cur_valid_q <= 1'b1;
          end else begin
            next_valid_q <= 1'b1;
          end
        end else if (consume) begin
          cur_valid_q  <= next_valid_q;
          next_valid_q <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (start) begin
      frame_q      <= job;
      cur_cell_q   <= job.head;
      last_row_q   <= RowIndexW'((job.len - 1'b1) >> 5);
      last_beats_q <= 2'((job.len - 1'b1) >> 3);
      last_keep_q  <= (job.len[2:0] == '0) ? 8'hFF : ((8'h01 << job.len[2:0]) - 1'b1);
    end else if (walk_pending_q) begin
      if (consume || !cur_valid_q) begin
        cur_cell_q <= walk_next;
      end else begin
        next_cell_q <= walk_next;
      end
    end else if (consume) begin
      cur_cell_q <= next_cell_q;
    end
  end

  // Chains to free
  assign free_in_valid = finish || stage_free;

  always_comb begin
    free_in.head   = CellW'(stage_head_q);
    free_in.tail   = stage_desc.tail;
    free_in.cells  = abt_cells(stage_desc.len);
    free_in.tclass = stage_desc.tclass;
    if (finish) begin
      free_in.head   = CellW'(frame_q.head);
      free_in.tail   = CellW'(frame_q.tail);
      free_in.cells  = abt_cells(frame_q.len);
      free_in.tclass = frame_q.tclass;
    end
  end

  // Fill level not used
  // verilator lint_off PINCONNECTEMPTY
  abt_sync_fifo #(
      .Width($bits(abt_free_t)),
      .Depth(FreeFifoDepth)
  ) u_free_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (free_in_valid),
      .in_ready (free_in_ready),
      .in_data  (free_in),
      .out_valid(free_valid),
      .out_ready(free_ready),
      .out_data (free_req),
      .count    ()
  );

  // verilator lint_on PINCONNECTEMPTY

endmodule
