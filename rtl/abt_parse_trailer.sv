// Trailer extraction and check of the radio ingress parser. At the end of a
// frame the 16 trailer bytes are cut out of the last three beats, which start
// at the lane given by the last beat's byte count, and registered. The next
// cycle computes CRC-16/CCITT-FALSE over bytes 0 to 13 as one XOR network.
module abt_parse_trailer
  import abt_pkg::*;
(
    input logic clk,

    input logic               capture,
    input logic [3*DataW-1:0] window,
    input logic [        3:0] lanes,
    input logic               advance,

    output logic [StreamW-1:0] trailer_stream_q1,

    output abt_time_t               trailer_ingress_q2,
    output logic      [   SeqW-1:0] trailer_seq_q2,
    output logic      [StreamW-1:0] trailer_stream_q2,
    output logic      [        3:0] trailer_version_q2,
    output logic                    trailer_crc_ok_q2
);

  localparam int unsigned TrailerW = 8 * TrailerBytes;
  localparam int unsigned MessageW = TrailerW - 16;

  typedef struct packed {
    abt_time_t          ingress;
    logic [SeqW-1:0]    seq;
    logic [StreamW-1:0] stream;
    logic [3:0]         version;
    logic [15:0]        crc;
  } trailer_t;

  // Bit k of the message is the k-th bit sent, MSB of byte 0 first
  function automatic logic [15:0] crc_serial(input logic [15:0] init,
                                             input logic [MessageW-1:0] message);
    logic [15:0] crc;
    logic        feedback;
    crc = init;
    for (int k = 0; k < MessageW; k++) begin
      feedback = crc[15] ^ message[k];
      crc = {crc[14:0], 1'b0} ^ (feedback ? 16'h1021 : 16'h0000);
    end
    return crc;
  endfunction

  function automatic logic [15:0][MessageW-1:0] crc_matrix();
    logic [15:0][MessageW-1:0] matrix;
    logic [15:0]               column;
    matrix = '0;
    for (int k = 0; k < MessageW; k++) begin
      column = crc_serial(16'h0000, MessageW'(1) << k);
      for (int j = 0; j < 16; j++) begin
        matrix[j][k] = column[j];
      end
    end
    return matrix;
  endfunction

  localparam logic [15:0] CrcConstant = crc_serial(16'hFFFF, '0);
  localparam logic [15:0][MessageW-1:0] CrcMatrix = crc_matrix();

  // Trailer alignment
  logic     [TrailerW-1:0] lanes_bytes;
  trailer_t                trailer_next;

  always_comb begin
    lanes_bytes = window[8'({lanes, 3'b000})+:TrailerW];
    for (int b = 0; b < TrailerBytes; b++) begin
      trailer_next[TrailerW-1-8*b-:8] = lanes_bytes[8*b+:8];
    end
  end

  trailer_t trailer_q1;

  always_ff @(posedge clk) begin
    if (capture) begin
      trailer_q1 <= trailer_next;
    end
  end

  assign trailer_stream_q1 = trailer_q1.stream;

  // CRC check
  logic [MessageW-1:0] message;
  logic [        15:0] crc;

  always_comb begin
    for (int k = 0; k < MessageW; k++) begin
      message[k] = trailer_q1[TrailerW-1-k];
    end
    for (int j = 0; j < 16; j++) begin
      crc[j] = CrcConstant[j] ^ (^(message & CrcMatrix[j]));
    end
  end

  always_ff @(posedge clk) begin
    if (advance) begin
      trailer_ingress_q2 <= trailer_q1.ingress;
      trailer_seq_q2 <= trailer_q1.seq;
      trailer_stream_q2 <= trailer_q1.stream;
      trailer_version_q2 <= trailer_q1.version;
      trailer_crc_ok_q2 <= (crc == trailer_q1.crc);
    end
  end

endmodule
