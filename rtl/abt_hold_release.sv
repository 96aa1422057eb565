// Release stage of hold. The sorter head leaves when its key is within the
// egress lead time of schedule time, its frame fields are read from the info
// RAM and the descriptor goes to egate through a small FIFO. While a slot
// list is being walked into the sorter, only frames of earlier slots leave,
// because the rest of that slot may still be ahead of the head.
module abt_hold_release
  import abt_pkg::*;
#(
    parameter int unsigned NumCells = Cells,
    parameter int unsigned KeyW = 22,
    parameter int unsigned AbsW = 14,
    parameter int unsigned InfoW = 111,
    localparam int unsigned PtrW = $clog2(NumCells)
) (
    input logic clk,
    input logic rst_n,
    input logic enable,

    // Sorter head
    input  logic            sorter_head_valid,
    input  logic [KeyW-1:0] sorter_head_key,
    input  logic [PtrW-1:0] sorter_head_cell,
    output logic            sorter_pop,

    // Timing
    input logic [KeyW-1:0] time_due_key,
    input logic            list_force_due,
    input logic            list_hold_head,
    input logic            list_walk_active,
    input logic [AbsW-1:0] list_walk_slot,

    // Info RAM write from admission
    input  logic             admit_info_valid,
    output logic             admit_info_ready,
    input  logic [ PtrW-1:0] admit_info_cell,
    input  logic [InfoW-1:0] admit_info_data,

    // Info RAM read for the list engine, data in the next cycle
    input  logic                 list_fetch_valid,
    input  logic      [PtrW-1:0] list_fetch_cell,
    output abt_free_t            list_fetch_free,

    // Egate
    output logic      hold_egate_valid,
    input  logic      hold_egate_ready,
    output abt_desc_t hold_egate_desc,
    output abt_time_t hold_egate_sched
);

  typedef struct packed {
    abt_time_t         sched;
    logic [CellW-1:0]  tail;
    logic [LenW-1:0]   len;
    logic [ClassW-1:0] tclass;
    abt_flags_t        flags;
  } info_t;

  typedef struct packed {
    info_t            info;
    logic [CellW-1:0] head;
  } release_t;

  localparam int unsigned OutDepth = 4;
  localparam int unsigned OutCountW = $clog2(OutDepth + 1);

  logic     [     KeyW-1:0] due_difference;
  logic     [     AbsW-1:0] walk_difference;
  logic                     head_due;
  logic                     head_clear_of_walk;
  logic                     out_room;
  logic     [OutCountW-1:0] out_count;
  logic                     read_valid_q1;
  logic     [     PtrW-1:0] read_cell_q1;
  logic     [    InfoW-1:0] info_rdata;
  info_t                    info_read;
  release_t                 out_in;
  release_t                 out_data;
  logic                     out_valid;
  logic                     info_write;
  logic     [     PtrW-1:0] info_addr;
  /* verilator lint_off UNUSEDSIGNAL */
  logic                     out_in_ready;  // room is reserved before the pop
  /* verilator lint_on UNUSEDSIGNAL */

  // Due test, wrap-safe over the key range
  assign due_difference = sorter_head_key - time_due_key;
  assign head_due = list_force_due | due_difference[KeyW-1];
  assign walk_difference = sorter_head_key[KeyW-1:KeyW-AbsW] - list_walk_slot;
  assign head_clear_of_walk = !list_walk_active | walk_difference[AbsW-1];
  assign out_room = (out_count + OutCountW'(read_valid_q1)) < OutCountW'(OutDepth);
  assign sorter_pop = enable & sorter_head_valid & head_due & head_clear_of_walk & out_room &
      !list_hold_head & !admit_info_valid & !list_fetch_valid;

  // Info RAM. A list engine read goes first, then the admission write, and
  // the head waits, which keeps the due test out of the admission
  // pipeline's stall path.
  assign admit_info_ready = !list_fetch_valid;
  assign info_write = admit_info_valid & !list_fetch_valid;

  always_comb begin
    info_addr = sorter_head_cell;
    if (list_fetch_valid) begin
      info_addr = list_fetch_cell;
    end else if (admit_info_valid) begin
      info_addr = admit_info_cell;
    end
  end

  abt_ram_sp #(
      .Depth(NumCells),
      .Width(InfoW)
  ) u_info_ram (
      .clk  (clk),
      .en   (sorter_pop | info_write | list_fetch_valid),
      .we   (info_write),
      .addr (info_addr),
      .wdata(admit_info_data),
      .rdata(info_rdata)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_valid_q1 <= 1'b0;
      read_cell_q1  <= '0;
    end else begin
      read_valid_q1 <= sorter_pop;
      if (sorter_pop | list_fetch_valid) begin
        read_cell_q1 <= info_addr;
      end
    end
  end

  // Descriptor to egate
  assign info_read = info_t'(info_rdata);
  assign out_in = '{info: info_read, head: CellW'(read_cell_q1)};
  assign list_fetch_free = '{
          head: CellW'(read_cell_q1),
          tail: info_read.tail,
          cells: abt_cells(info_read.len),
          tclass: info_read.tclass
      };

  abt_sync_fifo #(
      .Width($bits(release_t)),
      .Depth(OutDepth)
  ) u_out_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (read_valid_q1),
      .in_ready (out_in_ready),
      .in_data  (out_in),
      .out_valid(out_valid),
      .out_ready(hold_egate_ready),
      .out_data (out_data),
      .count    (out_count)
  );

  assign hold_egate_valid = out_valid;
  assign hold_egate_sched = out_data.info.sched;

  always_comb begin
    hold_egate_desc        = '0;
    hold_egate_desc.head   = out_data.head;
    hold_egate_desc.tail   = out_data.info.tail;
    hold_egate_desc.len    = out_data.info.len;
    hold_egate_desc.tclass = out_data.info.tclass;
    hold_egate_desc.flags  = out_data.info.flags;
  end

endmodule
