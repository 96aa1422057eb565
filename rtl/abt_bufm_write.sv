// Write port of the buffer manager. Beats are gathered four at a time into
// 256-bit rows, and a cell is taken from the prefetch FIFO when the first row
// of the cell is written, so a frame that is aborted early takes nothing. A
// row goes to the data RAM straight from the gather registers in the cycle
// after its last beat. A frame that finds no prefetched cell is marked
// no-buffer and writes nothing more. Every frame that took a cell, and every
// committed frame, ends with one end event for admission.
module abt_bufm_write #(
    parameter int unsigned NumCells = 2048,
    localparam int unsigned PtrW = $clog2(NumCells),
    localparam int unsigned RowAddrW = PtrW + 1,
    localparam int unsigned RowW = abt_pkg::RowW,
    localparam int unsigned DataW = abt_pkg::DataW,
    localparam int unsigned CellW = abt_pkg::CellW,
    localparam int unsigned TableW = $bits(abt_pkg::abt_desc_t) - CellW
) (
    input logic clk,
    input logic rst_n,
    input logic enable,

    // Beats from parse
    input logic               parse_bufm_valid,
    // Keep is not stored, the read side rebuilds it from the length
    // verilator lint_off UNUSEDSIGNAL
    input abt_pkg::abt_beat_t parse_bufm_beat,
    // verilator lint_on UNUSEDSIGNAL
    input logic               parse_bufm_commit,
    input abt_pkg::abt_desc_t parse_bufm_desc,

    // Prefetched cells
    input  logic            prefetch_valid,
    input  logic [PtrW-1:0] prefetch_cell,
    output logic            prefetch_take,

    // Chain links
    output logic            link_write_valid,
    input  logic            link_write_ready,
    output logic [PtrW-1:0] link_write_cell,
    output logic [PtrW-1:0] link_write_next,

    // Rows to the data RAM, granted at once
    output logic                row_valid,
    // verilator lint_off UNUSEDSIGNAL
    // The data RAM gives row writes priority, so this is always high with
    // row_valid. The checker asserts it.
    input  logic                row_ready,
    // verilator lint_on UNUSEDSIGNAL
    output logic [RowAddrW-1:0] row_addr,
    output logic [    RowW-1:0] row_data,

    // Frame table entry of a committed frame
    output logic              table_write,
    output logic [  PtrW-1:0] table_addr,
    output logic [TableW-1:0] table_data,

    // End of frame
    output logic                        end_valid,
    // verilator lint_off UNUSEDSIGNAL
    // Admission takes an end within a few cycles whatever the commit port
    // does, so this is never low when end_valid is high. The checker
    // asserts it.
    input  logic                        end_ready,
    // verilator lint_on UNUSEDSIGNAL
    output abt_bufm_pkg::abt_bufm_end_t end_event
);

  import abt_pkg::*;
  import abt_bufm_pkg::*;

  localparam int unsigned Lanes = RowW / DataW;

  // Frame state
  logic                     in_frame_q;
  logic                     nobuf_q;
  logic      [         2:0] pos_q;
  logic      [    PtrW-1:0] head_q;
  logic      [    PtrW-1:0] cell_q;
  logic      [     CellW:0] cells_q;
  logic      [   DataW-1:0] gather_q       [Lanes];

  // Row write
  logic                     row_valid_q;
  logic      [RowAddrW-1:0] row_addr_q;

  // Pending chain link
  logic                     link_pending_q;
  logic      [    PtrW-1:0] link_cell_q;
  logic      [    PtrW-1:0] link_next_q;

  // Frame table write
  logic                     table_write_q;
  logic      [    PtrW-1:0] table_addr_q;
  logic      [  TableW-1:0] table_data_q;

  // Beat decode
  logic                     beat;
  logic                     last;
  logic                     commit;
  logic      [         2:0] pos;
  logic                     nobuf;
  logic      [     CellW:0] cells;
  logic                     row_done;
  logic                     need_cell;
  logic                     take;
  logic                     nobuf_next;
  logic      [     CellW:0] cells_next;
  logic      [    PtrW-1:0] head_next;
  logic      [    PtrW-1:0] cell_next;
  logic                     row_push;
  abt_desc_t                desc_out;

  assign beat   = enable && parse_bufm_valid;
  assign last   = parse_bufm_beat.last;
  assign commit = parse_bufm_commit;
  assign pos    = in_frame_q ? pos_q : '0;
  assign nobuf  = in_frame_q && nobuf_q;
  assign cells  = in_frame_q ? cells_q : '0;

  // A row is written when it is full, or at a committed last beat. An
  // aborted frame leaves its last partial row unwritten.
  assign row_done = beat && (last ? commit : (pos[1:0] == 2'd3));
  assign need_cell = row_done && !pos[2] && !nobuf;
  assign take = need_cell && prefetch_valid;
  assign nobuf_next = nobuf || (need_cell && !prefetch_valid);
  assign cells_next = cells + (CellW + 1)'(take);
  assign head_next = (take && (cells == '0)) ? prefetch_cell : head_q;
  assign cell_next = take ? prefetch_cell : cell_q;
  assign row_push = row_done && !nobuf_next;

  assign prefetch_take = take;

  // Row assembly
  always_ff @(posedge clk) begin
    for (int lane = 0; lane < Lanes; lane++) begin
      if (beat && (pos[1:0] == 2'(lane))) begin
        gather_q[lane] <= parse_bufm_beat.data;
      end
    end
  end

  // Frame state
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_frame_q <= 1'b0;
      nobuf_q    <= 1'b0;
      pos_q      <= '0;
      head_q     <= '0;
      cell_q     <= '0;
      cells_q    <= '0;
    end else if (beat) begin
      in_frame_q <= !last;
      nobuf_q    <= nobuf_next;
      pos_q      <= pos + 3'd1;
      head_q     <= head_next;
      cell_q     <= cell_next;
      cells_q    <= cells_next;
    end
  end

  // Chain link from the previous cell to the one just taken
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      link_pending_q <= 1'b0;
      link_cell_q    <= '0;
      link_next_q    <= '0;
    end else if (take && (cells != '0)) begin
      link_pending_q <= 1'b1;
      link_cell_q    <= cell_q;
      link_next_q    <= prefetch_cell;
    end else if (link_write_ready) begin
      link_pending_q <= 1'b0;
    end
  end

  assign link_write_valid = link_pending_q;
  assign link_write_cell  = link_cell_q;
  assign link_write_next  = link_next_q;

  // Row write. The beat after a full row only replaces lane 0, and it does
  // so at the end of the write cycle, so the gather registers need no copy.
  // Lanes past a frame's last beat keep bytes of an earlier row.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      row_valid_q <= 1'b0;
    end else begin
      row_valid_q <= row_push;
    end
  end

  always_ff @(posedge clk) begin
    if (row_push) begin
      row_addr_q <= {cell_next, pos[2]};
    end
  end

  assign row_valid = row_valid_q;
  assign row_addr  = row_addr_q;

  always_comb begin
    for (int lane = 0; lane < Lanes; lane++) begin
      row_data[lane*DataW+:DataW] = gather_q[lane];
    end
  end

  // End event
  always_comb begin
    desc_out      = parse_bufm_desc;
    desc_out.head = CellW'(head_next);
    desc_out.tail = CellW'(cell_next);
  end

  always_comb begin
    end_valid        = 1'b0;
    end_event.kind   = EndCommit;
    end_event.cells  = cells_next;
    end_event.head   = desc_out.head;
    end_event.tail   = desc_out.tail;
    end_event.tclass = desc_out.tclass;
    if (beat && last) begin
      if (!commit) begin
        end_valid      = (cells_next != '0);
        end_event.kind = EndAbort;
      end else if (nobuf_next) begin
        end_valid      = 1'b1;
        end_event.kind = EndNoBuffer;
      end else begin
        end_valid = 1'b1;
      end
    end
  end

  // Frame table entry, written the cycle after the last beat
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      table_write_q <= 1'b0;
    end else begin
      table_write_q <= beat && last && commit && !nobuf_next;
    end
  end

  always_ff @(posedge clk) begin
    if (beat && last) begin
      table_addr_q <= head_next;
      table_data_q <= desc_out[TableW-1:0];
    end
  end

  assign table_write = table_write_q;
  assign table_addr  = table_addr_q;
  assign table_data  = table_data_q;

endmodule
