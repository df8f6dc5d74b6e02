// Simulation model of the ASAP7 register-file macro of 128 words of 64 bits.
module fakeregfile_128x64 (
    output logic [63:0] rdata_out,
    input  logic [63:0] wdata_in,
    input  logic [ 6:0] raddr_in,
    input  logic [ 6:0] waddr_in,
    input  logic [63:0] wmask_in,
    input  logic        wen_in,
    input  logic        ren_in,
    input  logic        wclk,
    input  logic        rclk
);

  // Packed, so that a synthesis without the macro's Liberty builds it from
  // flops instead of refusing a memory above its limit.
  logic [127:0][63:0] memory_q;

  always_ff @(posedge wclk) begin
    if (wen_in) begin
      memory_q[waddr_in] <= (memory_q[waddr_in] & ~wmask_in) | (wdata_in & wmask_in);
    end
  end

  // The read address is registered and the word is selected behind it, as
  // in the macro, so a synthesis of this model keeps the word select off the
  // path from the read address pins. The data is defined until the next edge.
  // The macro's read of a word written on the same edge is not specified, so
  // the model returns unknown bits wherever the write mask was set, and
  // unknown data after an edge without a read.
  logic [ 6:0] read_row_q;
  logic        read_q;
  logic [63:0] collide_q;

  always_ff @(posedge rclk) begin
    read_row_q <= raddr_in;
    read_q     <= ren_in;
    collide_q  <= (wen_in && waddr_in == raddr_in) ? wmask_in : '0;
  end

  always_comb begin
    if (!read_q) begin
      rdata_out = 'x;
    end else begin
      rdata_out = memory_q[read_row_q] ^ (collide_q & 64'bx);
    end
  end

endmodule
