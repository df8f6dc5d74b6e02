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

  // The macro's read of a word written on the same edge is not specified, so
  // the model returns unknown bits wherever the write mask is set, and unknown
  // data after an edge without a read.
  always_ff @(posedge rclk) begin
    if (!ren_in) begin
      rdata_out <= 'x;
    end else if (wen_in && waddr_in == raddr_in) begin
      rdata_out <= memory_q[raddr_in] ^ (wmask_in & 64'bx);
    end else begin
      rdata_out <= memory_q[raddr_in];
    end
  end

endmodule
