// Radix-4 recoding of a signed factor into digit selects for the carry-save sum.
module nrx_csa_digits #(
    parameter int unsigned FactorW = 8
) (
    input  logic [            FactorW-1:0]      factor_i,
    output logic [(FactorW + 1) / 2 - 1:0][2:0] digit_o    // negative, double, single
);

  localparam int unsigned Digits = (FactorW + 1) / 2;
  localparam int unsigned RecodeW = 2 * Digits + 1;  // factor, its sign extension and a zero below

  // Digit i is -2 to +2 times 4^i, from factor bits 2i+1, 2i and 2i-1. A
  // digit of zero has neither select set and is never negative.
  always_comb begin
    logic [RecodeW-1:0] recoded;
    logic [        2:0] triple;

    recoded = '0;
    for (int b = 0; b < RecodeW - 1; b++) begin
      if (b < FactorW) recoded[b+1] = factor_i[b];
      else recoded[b+1] = factor_i[FactorW-1];
    end

    for (int i = 0; i < Digits; i++) begin
      triple = recoded[2*i+:3];
      digit_o[i][0] = triple inside {3'b001, 3'b010, 3'b101, 3'b110};
      digit_o[i][1] = triple inside {3'b011, 3'b100};
      digit_o[i][2] = triple inside {3'b100, 3'b101, 3'b110};
    end
  end

endmodule
