// Free list of the buffer and owner of the cell link RAM. Free cells form a
// list through the link RAM from head_q to tail_q; a few of them are moved
// ahead into a prefetch FIFO for the write port. A whole chain is returned
// by one link write that hangs it onto the list tail (a splice). The link
// RAM port also serves the write port's chain links and the read engine's
// walk, in fixed priority.
module abt_bufm_freelist #(
    parameter int unsigned NumCells = 2048,
    parameter int unsigned PrefetchDepth = 4,
    localparam int unsigned PtrW = $clog2(NumCells),
    localparam int unsigned CountW = PtrW + 1,
    localparam int unsigned CellW = abt_pkg::CellW,
    localparam int unsigned ClassW = abt_pkg::ClassW
) (
    input  logic clk,
    input  logic rst_n,
    output logic init_done,

    // Prefetched cells for the write port
    output logic            prefetch_valid,
    output logic [PtrW-1:0] prefetch_cell,
    input  logic            prefetch_take,

    // Chain links from the write port, always granted
    input  logic            link_write_valid,
    output logic            link_write_ready,
    input  logic [PtrW-1:0] link_write_cell,
    input  logic [PtrW-1:0] link_write_next,

    // Chain walk of the read engine, next cell one cycle after the grant
    input  logic            walk_valid,
    output logic            walk_ready,
    input  logic [PtrW-1:0] walk_cell,
    output logic [PtrW-1:0] walk_next,

    // Chains to return
    input  logic               splice_valid,
    output logic               splice_ready,
    input  abt_pkg::abt_free_t splice_req,
    input  logic               splice_credit,

    // Class credit of a returned committed chain
    output logic              credit_valid,
    input  logic              credit_ready,
    output logic [   CellW:0] credit_cells,
    output logic [ClassW-1:0] credit_class,

    output logic [CellW:0] free_cells
);

  localparam int unsigned PrefetchCountW = $clog2(PrefetchDepth + 1);

  // Initialization walk
  logic                      init_done_q;
  logic [          PtrW-1:0] init_index_q;

  // RAM list
  logic [          PtrW-1:0] head_q;
  logic [          PtrW-1:0] tail_q;
  logic [        CountW-1:0] count_q;
  logic                      prefetch_pending_q;
  logic [           CellW:0] free_cells_q;

  // Port requests and grants
  logic                      prefetch_can;
  logic                      prefetch_urgent;
  logic                      splice_can;
  logic                      port_idle;
  logic                      link_write_grant;
  logic                      walk_grant;
  logic                      prefetch_grant;
  logic                      splice_grant;

  logic                      ram_en;
  logic                      ram_we;
  logic [          PtrW-1:0] ram_addr;
  logic [          PtrW-1:0] ram_wdata;
  logic [          PtrW-1:0] ram_rdata;

  logic                      fifo_in_ready;
  logic [PrefetchCountW-1:0] fifo_count;

  // Port arbitration
  assign prefetch_can = init_done_q && !prefetch_pending_q && (count_q >= CountW'(2)) &&
      fifo_in_ready;
  assign prefetch_urgent = (fifo_count < PrefetchCountW'(2));
  assign splice_can = init_done_q && splice_valid && (!splice_credit || credit_ready);
  assign port_idle = init_done_q && !link_write_valid && !walk_valid;

  assign link_write_grant = init_done_q && link_write_valid;
  assign walk_grant = init_done_q && walk_valid && !link_write_valid;
  assign prefetch_grant = port_idle && prefetch_can && (prefetch_urgent || !splice_can);
  assign splice_grant = port_idle && splice_can && !prefetch_grant;

  assign link_write_ready = link_write_grant;
  assign walk_ready = walk_grant;
  assign splice_ready = splice_grant;

  // Link RAM port
  always_comb begin
    ram_en    = 1'b1;
    ram_we    = 1'b1;
    ram_addr  = init_index_q;
    ram_wdata = init_index_q + 1'b1;
    if (init_done_q) begin
      ram_en    = link_write_grant || walk_grant || prefetch_grant || splice_grant;
      ram_we    = link_write_grant || splice_grant;
      ram_addr  = head_q;
      ram_wdata = splice_req.head[PtrW-1:0];
      if (link_write_grant) begin
        ram_addr  = link_write_cell;
        ram_wdata = link_write_next;
      end else if (walk_grant) begin
        ram_addr = walk_cell;
      end else if (splice_grant) begin
        ram_addr = tail_q;
      end
    end
  end

  abt_ram_sp #(
      .Depth       (NumCells),
      .Width       (PtrW),
      .HoldReadData(1'b0)
  ) u_link_ram (
      .clk  (clk),
      .en   (ram_en),
      .we   (ram_we),
      .addr (ram_addr),
      .wdata(ram_wdata),
      .rdata(ram_rdata)
  );

  assign walk_next = ram_rdata;

  // Initialization
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      init_done_q  <= 1'b0;
      init_index_q <= '0;
    end else if (!init_done_q) begin
      init_index_q <= init_index_q + 1'b1;
      if (init_index_q == PtrW'(NumCells - 1)) begin
        init_done_q <= 1'b1;
      end
    end
  end

  assign init_done = init_done_q;

  // List head, tail and length
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_q             <= '0;
      tail_q             <= PtrW'(NumCells - 1);
      count_q            <= CountW'(NumCells);
      prefetch_pending_q <= 1'b0;
    end else begin
      prefetch_pending_q <= prefetch_grant;
      if (prefetch_pending_q) begin
        head_q <= ram_rdata;
      end
      if (splice_grant) begin
        tail_q <= splice_req.tail[PtrW-1:0];
      end
      if (prefetch_grant) begin
        count_q <= count_q - 1'b1;
      end else if (splice_grant) begin
        count_q <= count_q + splice_req.cells[CountW-1:0];
      end
    end
  end

  // Prefetched cells
  abt_sync_fifo #(
      .Width(PtrW),
      .Depth(PrefetchDepth)
  ) u_prefetch_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (prefetch_grant),
      .in_ready (fifo_in_ready),
      .in_data  (head_q),
      .out_valid(prefetch_valid),
      .out_ready(prefetch_take),
      .out_data (prefetch_cell),
      .count    (fifo_count)
  );

  // Cells owned by no frame
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      free_cells_q <= (CellW + 1)'(NumCells);
    end else if (splice_grant || prefetch_take) begin
      free_cells_q <= free_cells_q + (splice_grant ? splice_req.cells : '0) -
          (CellW + 1)'(prefetch_take);
    end
  end

  assign free_cells   = free_cells_q;

  // Class credit
  assign credit_valid = splice_grant && splice_credit;
  assign credit_cells = splice_req.cells;
  assign credit_class = splice_req.tclass;

endmodule
