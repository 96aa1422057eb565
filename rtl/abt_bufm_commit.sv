// Commit queue of the buffer manager. Admitted frames are linked in order
// through a next-frame RAM indexed by head cell, so the queue holds every
// frame that owns cells and a push is never refused. The front frame moves
// into the output register with its descriptor read back from the frame
// table, and the frame behind it is read ahead, so a waiting frame follows
// every three cycles while the next unit is ready.
module abt_bufm_commit #(
    parameter int unsigned NumCells = 2048,
    localparam int unsigned PtrW = $clog2(NumCells),
    localparam int unsigned CountW = PtrW + 1,
    localparam int unsigned CellW = abt_pkg::CellW,
    localparam int unsigned TableW = $bits(abt_pkg::abt_desc_t) - CellW
) (
    input logic clk,
    input logic rst_n,

    // Admitted frames, at most one every other cycle
    input logic            push_valid,
    input logic [PtrW-1:0] push_head,

    // Frame table lookup of the front frame, data one cycle after the grant
    output logic              table_fetch_valid,
    input  logic              table_fetch_ready,
    output logic [  PtrW-1:0] table_fetch_addr,
    input  logic [TableW-1:0] table_fetch_data,

    // Frames handed on
    output logic               bufm_commit_valid,
    input  logic               bufm_commit_ready,
    output abt_pkg::abt_desc_t bufm_commit_desc
);

  // Linked list, with the head cell of the frame behind the front one read
  // ahead
  logic [  PtrW-1:0] list_head_q;
  logic [  PtrW-1:0] list_tail_q;
  logic [CountW-1:0] list_count_q;
  logic [CountW-1:0] count_after;
  logic [  PtrW-1:0] second_q;
  logic              second_valid_q;
  logic              read_pending_q;

  // Output stage
  logic              fetch;
  logic              fetch_pending_q;
  logic              out_valid_q;
  logic [  PtrW-1:0] out_head_q;
  logic [TableW-1:0] out_entry_q;
  logic              pop;

  // Next-frame RAM port
  logic              next_write;
  logic              next_read;
  logic [  PtrW-1:0] next_rdata;

  // Front frame to the output stage, once the frame behind it is known
  assign table_fetch_valid = (list_count_q != '0) &&
      ((list_count_q == CountW'(1)) || second_valid_q) && !fetch_pending_q && !out_valid_q;
  assign table_fetch_addr = list_head_q;
  assign fetch = table_fetch_valid && table_fetch_ready;

  assign count_after = list_count_q - CountW'(fetch);

  // A push links onto the tail unless it finds the list empty. The read of
  // the frame behind the front one takes any other cycle, and a fetch never
  // needs the port, so a push can delay a fetch by one cycle at most.
  assign next_write = push_valid && (count_after != '0);
  assign next_read = (list_count_q >= CountW'(2)) && !second_valid_q && !read_pending_q &&
      !next_write;

  abt_ram_sp #(
      .Depth       (NumCells),
      .Width       (PtrW),
      .HoldReadData(1'b0)
  ) u_next_ram (
      .clk  (clk),
      .en   (next_write || next_read),
      .we   (next_write),
      .addr (next_write ? list_tail_q : list_head_q),
      .wdata(push_head),
      .rdata(next_rdata)
  );

  // List head, tail and length
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      list_head_q    <= '0;
      list_tail_q    <= '0;
      list_count_q   <= '0;
      second_valid_q <= 1'b0;
      read_pending_q <= 1'b0;
    end else begin
      read_pending_q <= next_read;
      if (push_valid && (count_after == '0)) begin
        list_head_q <= push_head;
      end else if (fetch && (list_count_q != CountW'(1))) begin
        list_head_q <= second_q;
      end
      if (push_valid) begin
        list_tail_q <= push_head;
      end
      if (push_valid && !fetch) begin
        list_count_q <= list_count_q + 1'b1;
      end else if (fetch && !push_valid) begin
        list_count_q <= list_count_q - 1'b1;
      end

      // A push behind a lone front frame needs no read
      if (push_valid && (count_after == CountW'(1))) begin
        second_valid_q <= 1'b1;
      end else if (fetch) begin
        second_valid_q <= 1'b0;
      end else if (read_pending_q) begin
        second_valid_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (push_valid && (count_after == CountW'(1))) begin
      second_q <= push_head;
    end else if (read_pending_q) begin
      second_q <= next_rdata;
    end
  end

  // Output register
  assign pop = out_valid_q && bufm_commit_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fetch_pending_q <= 1'b0;
      out_valid_q     <= 1'b0;
    end else begin
      fetch_pending_q <= fetch;
      if (fetch_pending_q) begin
        out_valid_q <= 1'b1;
      end else if (pop) begin
        out_valid_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (fetch) begin
      out_head_q <= list_head_q;
    end
    if (fetch_pending_q) begin
      out_entry_q <= table_fetch_data;
    end
  end

  assign bufm_commit_valid = out_valid_q;
  assign bufm_commit_desc  = {CellW'(out_head_q), out_entry_q};

endmodule
