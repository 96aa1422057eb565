// Free-request arbiter of the buffer manager. Chains of dropped and aborted
// frames from the write port go first, because the in-flight reserve counts
// on them coming back quickly. The read engine and the two free ports share
// the rest round robin. The winner waits in one output register for its
// splice.
module abt_bufm_free_arb #(
    parameter int unsigned PortFifoDepth = 2
) (
    input logic clk,
    input logic rst_n,
    input logic enable,

    // Dropped and aborted frames, never charged to a class
    input  logic               write_free_valid,
    output logic               write_free_ready,
    input  abt_pkg::abt_free_t write_free_req,

    // Frames sent or discarded by the read engine
    input  logic               read_free_valid,
    output logic               read_free_ready,
    input  abt_pkg::abt_free_t read_free_req,

    // Free ports
    input  logic               [1:0] free_valid,
    output logic               [1:0] free_ready,
    input  abt_pkg::abt_free_t [1:0] free_req,

    // Chain to splice, with its class credit
    output logic               splice_valid,
    input  logic               splice_ready,
    output abt_pkg::abt_free_t splice_req,
    output logic               splice_credit
);

  import abt_pkg::*;

  localparam int unsigned Sources = 3;

  logic      [        1:0] port_in_ready;
  logic      [        1:0] port_valid;
  logic      [        1:0] port_pop;
  abt_free_t [        1:0] port_req;

  logic      [Sources-1:0] request;
  logic      [Sources-1:0] winner;
  logic      [Sources-1:0] last_q;
  logic                    load;
  logic                    load_write;
  logic                    load_shared;
  abt_free_t               shared_req;

  logic                    out_valid_q;
  abt_free_t               out_req_q;
  logic                    out_credit_q;

  // Free port FIFOs
  for (genvar p = 0; p < 2; p++) begin : g_port
    // Fill level not used
    // verilator lint_off PINCONNECTEMPTY
    abt_sync_fifo #(
        .Width($bits(abt_free_t)),
        .Depth(PortFifoDepth)
    ) u_port_fifo (
        .clk      (clk),
        .rst_n    (rst_n),
        .in_valid (free_valid[p] && enable),
        .in_ready (port_in_ready[p]),
        .in_data  (free_req[p]),
        .out_valid(port_valid[p]),
        .out_ready(port_pop[p]),
        .out_data (port_req[p]),
        .count    ()
    );
    // verilator lint_on PINCONNECTEMPTY
  end

  // Nothing is taken before the free list is built
  assign free_ready = enable ? port_in_ready : 2'b00;

  // Round robin over the read engine and the ports
  assign request = {port_valid, read_free_valid};

  always_comb begin
    winner = '0;
    for (int k = 0; k < Sources; k++) begin
      if (last_q[k]) begin
        for (int offset = Sources; offset >= 1; offset--) begin
          if (request[(k+offset)%Sources]) begin
            winner = '0;
            winner[(k+offset)%Sources] = 1'b1;
          end
        end
      end
    end
  end

  assign load = !out_valid_q || splice_ready;
  assign load_write = load && write_free_valid;
  assign load_shared = load && !write_free_valid && (winner != '0);

  assign write_free_ready = load_write;
  assign read_free_ready = load_shared && winner[0];
  assign port_pop = load_shared ? winner[2:1] : 2'b00;

  always_comb begin
    shared_req = read_free_req;
    if (winner[1]) begin
      shared_req = port_req[0];
    end else if (winner[2]) begin
      shared_req = port_req[1];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_q <= Sources'(1);
    end else if (load_shared) begin
      last_q <= winner;
    end
  end

  // Output register
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid_q <= 1'b0;
    end else if (load) begin
      out_valid_q <= load_write || load_shared;
    end
  end

  always_ff @(posedge clk) begin
    if (load_write) begin
      out_req_q    <= write_free_req;
      out_credit_q <= 1'b0;
    end else if (load_shared) begin
      out_req_q    <= shared_req;
      out_credit_q <= 1'b1;
    end
  end

  assign splice_valid  = out_valid_q;
  assign splice_req    = out_req_q;
  assign splice_credit = out_credit_q;

endmodule
