// Buffer manager of one direction. Frames from parse are written into
// 64-byte cells taken from a linked free list and admitted per class at
// commit. Admitted frames wait in a queue linked by head cell until the
// next unit takes their descriptors, and are read back as beats on request.
// Every chain returns to the free list in one splice, whether it was
// aborted, dropped, discarded or sent.
module abt_bufm #(
    parameter int unsigned NumCells = abt_pkg::Cells
) (
    input  logic                    clk,
    input  logic                    rst_n,
    output logic                    init_done,
    input  abt_pkg::abt_quota_cfg_t quota_cfg,

    // Write port
    input logic               parse_bufm_valid,
    input abt_pkg::abt_beat_t parse_bufm_beat,
    input logic               parse_bufm_commit,
    input abt_pkg::abt_desc_t parse_bufm_desc,

    // Admitted frames
    output logic               bufm_commit_valid,
    input  logic               bufm_commit_ready,
    output abt_pkg::abt_desc_t bufm_commit_desc,

    // Reader
    input  logic                                    reader_req_valid,
    output logic                                    reader_req_ready,
    input  logic               [abt_pkg::CellW-1:0] reader_req_head,
    input  logic                                    reader_req_discard,
    output logic                                    bufm_rdesc_valid,
    input  logic                                    bufm_rdesc_ready,
    output abt_pkg::abt_desc_t                      bufm_rdesc,
    output logic                                    bufm_beat_valid,
    input  logic                                    bufm_beat_ready,
    output abt_pkg::abt_beat_t                      bufm_beat,

    // Free ports
    input  logic               [1:0] free_valid,
    output logic               [1:0] free_ready,
    input  abt_pkg::abt_free_t [1:0] free_req,

    output logic                    bufm_csr_drop_valid,
    output logic [abt_pkg::CellW:0] bufm_csr_free_cells
);

  import abt_pkg::*;
  import abt_bufm_pkg::*;

  localparam int unsigned PtrW = $clog2(NumCells);
  localparam int unsigned RowAddrW = PtrW + 1;
  localparam int unsigned TableW = $bits(abt_desc_t) - CellW;

  // One MAX_LEN frame, the list tail the prefetcher leaves alone, and two
  // cells the next frame may take before a dropped chain is back in the list

  // Free list and prefetch
  logic                              prefetch_valid;
  logic               [    PtrW-1:0] prefetch_cell;
  logic                              prefetch_take;
  logic                              link_write_valid;
  logic                              link_write_ready;
  logic               [    PtrW-1:0] link_write_cell;
  logic               [    PtrW-1:0] link_write_next;
  logic                              walk_valid;
  logic                              walk_ready;
  logic               [    PtrW-1:0] walk_cell;
  logic               [    PtrW-1:0] walk_next;
  logic                              splice_valid;
  logic                              splice_ready;
  abt_free_t                         splice_req;
  logic                              splice_credit;
  logic                              credit_valid;
  logic                              credit_ready;
  logic               [     CellW:0] credit_cells;
  logic               [  ClassW-1:0] credit_class;

  // Write port
  logic                              row_write_valid;
  logic                              row_write_ready;
  logic               [RowAddrW-1:0] row_write_addr;
  logic               [    RowW-1:0] row_write_data;
  logic                              table_write;
  logic               [    PtrW-1:0] table_write_addr;
  logic               [  TableW-1:0] table_write_data;
  logic                              end_valid;
  logic                              end_ready;
  abt_bufm_end_t                     end_event;

  // Admission and commit queue
  logic                              commit_push_valid;
  logic               [    PtrW-1:0] commit_push_head;
  logic                              commit_fetch_valid;
  logic                              commit_fetch_ready;
  logic               [    PtrW-1:0] commit_fetch_addr;
  logic               [    PtrW-1:0] table_addr;
  logic                              write_free_valid;
  logic                              write_free_ready;
  abt_free_t                         write_free_req;

  // Read engine
  logic                              table_read_valid;
  logic                              table_read_ready;
  logic               [    PtrW-1:0] table_read_addr;
  logic               [  TableW-1:0] table_read_data;
  logic                              row_read_valid;
  logic                              row_read_ready;
  logic               [RowAddrW-1:0] row_read_addr;
  abt_bufm_row_meta_t                row_read_meta;
  logic               [    RowW-1:0] row_read_data;
  logic                              row_credit;
  logic                              read_free_valid;
  logic                              read_free_ready;
  abt_free_t                         read_free_req;

  abt_bufm_freelist #(
      .NumCells(NumCells)
  ) u_freelist (
      .clk             (clk),
      .rst_n           (rst_n),
      .init_done       (init_done),
      .prefetch_valid  (prefetch_valid),
      .prefetch_cell   (prefetch_cell),
      .prefetch_take   (prefetch_take),
      .link_write_valid(link_write_valid),
      .link_write_ready(link_write_ready),
      .link_write_cell (link_write_cell),
      .link_write_next (link_write_next),
      .walk_valid      (walk_valid),
      .walk_ready      (walk_ready),
      .walk_cell       (walk_cell),
      .walk_next       (walk_next),
      .splice_valid    (splice_valid),
      .splice_ready    (splice_ready),
      .splice_req      (splice_req),
      .splice_credit   (splice_credit),
      .credit_valid    (credit_valid),
      .credit_ready    (credit_ready),
      .credit_cells    (credit_cells),
      .credit_class    (credit_class),
      .free_cells      (bufm_csr_free_cells)
  );

  abt_bufm_write #(
      .NumCells(NumCells)
  ) u_write (
      .clk              (clk),
      .rst_n            (rst_n),
      .enable           (init_done),
      .parse_bufm_valid (parse_bufm_valid),
      .parse_bufm_beat  (parse_bufm_beat),
      .parse_bufm_commit(parse_bufm_commit),
      .parse_bufm_desc  (parse_bufm_desc),
      .prefetch_valid   (prefetch_valid),
      .prefetch_cell    (prefetch_cell),
      .prefetch_take    (prefetch_take),
      .link_write_valid (link_write_valid),
      .link_write_ready (link_write_ready),
      .link_write_cell  (link_write_cell),
      .link_write_next  (link_write_next),
      .row_valid        (row_write_valid),
      .row_ready        (row_write_ready),
      .row_addr         (row_write_addr),
      .row_data         (row_write_data),
      .table_write      (table_write),
      .table_addr       (table_write_addr),
      .table_data       (table_write_data),
      .end_valid        (end_valid),
      .end_ready        (end_ready),
      .end_event        (end_event)
  );

  abt_bufm_admit #(
      .NumCells       (NumCells),
      .InFlightReserve(InFlightReserve)
  ) u_admit (
      .clk              (clk),
      .rst_n            (rst_n),
      .quota_cfg        (quota_cfg),
      .end_valid        (end_valid),
      .end_ready        (end_ready),
      .end_event        (end_event),
      .credit_valid     (credit_valid),
      .credit_ready     (credit_ready),
      .credit_cells     (credit_cells),
      .credit_class     (credit_class),
      .commit_push_valid(commit_push_valid),
      .commit_push_head (commit_push_head),
      .free_valid       (write_free_valid),
      .free_ready       (write_free_ready),
      .free_req         (write_free_req),
      .drop_valid       (bufm_csr_drop_valid)
  );

  abt_bufm_commit #(
      .NumCells(NumCells)
  ) u_commit (
      .clk              (clk),
      .rst_n            (rst_n),
      .push_valid       (commit_push_valid),
      .push_head        (commit_push_head),
      .table_fetch_valid(commit_fetch_valid),
      .table_fetch_ready(commit_fetch_ready),
      .table_fetch_addr (commit_fetch_addr),
      .table_fetch_data (table_read_data),
      .bufm_commit_valid(bufm_commit_valid),
      .bufm_commit_ready(bufm_commit_ready),
      .bufm_commit_desc (bufm_commit_desc)
  );

  abt_bufm_free_arb u_free_arb (
      .clk             (clk),
      .rst_n           (rst_n),
      .enable          (init_done),
      .write_free_valid(write_free_valid),
      .write_free_ready(write_free_ready),
      .write_free_req  (write_free_req),
      .read_free_valid (read_free_valid),
      .read_free_ready (read_free_ready),
      .read_free_req   (read_free_req),
      .free_valid      (free_valid),
      .free_ready      (free_ready),
      .free_req        (free_req),
      .splice_valid    (splice_valid),
      .splice_ready    (splice_ready),
      .splice_req      (splice_req),
      .splice_credit   (splice_credit)
  );

  // Frame table, written at a frame's end, read when the frame is handed on
  // and again before its beats. The write cannot wait, so it wins, and the
  // read engine's lookup goes before the commit port's.
  assign table_read_ready   = !table_write;
  assign commit_fetch_ready = !table_write && !table_read_valid;

  always_comb begin
    table_addr = commit_fetch_addr;
    if (table_write) begin
      table_addr = table_write_addr;
    end else if (table_read_valid) begin
      table_addr = table_read_addr;
    end
  end

  abt_ram_sp #(
      .Depth       (NumCells),
      .Width       (TableW),
      .HoldReadData(1'b0)
  ) u_table_ram (
      .clk  (clk),
      .en   (table_write || table_read_valid || commit_fetch_valid),
      .we   (table_write),
      .addr (table_addr),
      .wdata(table_write_data),
      .rdata(table_read_data)
  );

  // A build with fewer cells uses only the low bits of the request's head,
  // the others are zero
  if (PtrW < CellW) begin : g_short_head
    logic unused_head;
    assign unused_head = ^reader_req_head[CellW-1:PtrW];
  end

  abt_bufm_read #(
      .NumCells(NumCells)
  ) u_read (
      .clk               (clk),
      .rst_n             (rst_n),
      .enable            (init_done),
      .reader_req_valid  (reader_req_valid),
      .reader_req_ready  (reader_req_ready),
      .reader_req_head   (reader_req_head[PtrW-1:0]),
      .reader_req_discard(reader_req_discard),
      .bufm_rdesc_valid  (bufm_rdesc_valid),
      .bufm_rdesc_ready  (bufm_rdesc_ready),
      .bufm_rdesc        (bufm_rdesc),
      .table_read_valid  (table_read_valid),
      .table_read_ready  (table_read_ready),
      .table_read_addr   (table_read_addr),
      .table_read_data   (table_read_data),
      .walk_valid        (walk_valid),
      .walk_ready        (walk_ready),
      .walk_cell         (walk_cell),
      .walk_next         (walk_next),
      .row_read_valid    (row_read_valid),
      .row_read_ready    (row_read_ready),
      .row_read_addr     (row_read_addr),
      .row_read_meta     (row_read_meta),
      .row_credit        (row_credit),
      .free_valid        (read_free_valid),
      .free_ready        (read_free_ready),
      .free_req          (read_free_req)
  );

  abt_bufm_read_beat u_read_beat (
      .clk            (clk),
      .rst_n          (rst_n),
      .row_issue      (row_read_valid && row_read_ready),
      .row_issue_meta (row_read_meta),
      .row_data       (row_read_data),
      .row_credit     (row_credit),
      .bufm_beat_valid(bufm_beat_valid),
      .bufm_beat_ready(bufm_beat_ready),
      .bufm_beat      (bufm_beat)
  );

  abt_bufm_data #(
      .NumCells(NumCells)
  ) u_data (
      .clk        (clk),
      .write_valid(row_write_valid),
      .write_ready(row_write_ready),
      .write_addr (row_write_addr),
      .write_data (row_write_data),
      .read_valid (row_read_valid),
      .read_ready (row_read_ready),
      .read_addr  (row_read_addr),
      .read_data  (row_read_data)
  );

endmodule
