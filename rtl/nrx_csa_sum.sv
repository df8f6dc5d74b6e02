// Sum of radix-4 products, an addend and a constant, reduced to carry-save form.
module nrx_csa_sum
  import nrx_csa_pkg::*;
#(
    parameter int unsigned Terms = 1,
    parameter int unsigned FactorW = 8,  // signed, recoded to radix-4 digits
    parameter int unsigned MultiplicandW = 10,
    parameter bit MultiplicandSigned = 1'b1,
    parameter logic [Terms-1:0] Negate = '0,  // terms that are subtracted
    parameter bit UseAddend = 1'b0,
    parameter int unsigned SumW = 24,
    parameter logic [SumW-1:0] Constant = '0,
    parameter bit DigitInput = 1'b0,  // digit_i carries the recoded factors
    // The caller has added Constant minus the sign offset to addend_i
    parameter bit ConstantInAddend = 1'b0
) (
    input  logic [Terms-1:0][            FactorW-1:0]      factor_i,
    input  logic [Terms-1:0][(FactorW + 1) / 2 - 1:0][2:0] digit_i,
    input  logic [Terms-1:0][      MultiplicandW-1:0]      multiplicand_i,
    input  logic [ SumW-1:0]                               addend_i,
    output logic [ SumW-1:0]                               sum_o,
    output logic [ SumW-1:0]                               carry_o
);

  // WIDTHS
  localparam int unsigned Digits = (FactorW + 1) / 2;
  localparam int unsigned MultipleW = MultiplicandW + (MultiplicandSigned ? 1 : 2);
  localparam int unsigned TermRows = Digits + 1;  // digit rows and one row of negation bits
  localparam int unsigned Rows = Terms * TermRows + (ConstantInAddend ? 0 : 1) + (UseAddend ? 1 : 0);

  typedef logic signed [MultipleW-1:0] multiple_t;
  typedef logic [SumW-1:0] row_t;

  // CONSTANT ROW
  // The constant row adds Constant and takes back the sign offsets of the
  // digit rows, so no row needs a sign extension.
  localparam row_t ConstantRow = Constant - row_t'(nrx_csa_sign_offset(
      Terms, FactorW, MultiplicandW, MultiplicandSigned
  ));

  // DIGIT ROWS
  // Digit i of a term chooses 0, 1 or 2 times the multiplicand at place 2i.
  // A negative choice is written as the inverted multiple, and its +1 goes to
  // bit 2i of the term's negation row.
  logic [Terms-1:0][Digits-1:0][2:0] digit;
  row_t                              rows  [Rows];

  if (DigitInput) begin : g_given
    assign digit = digit_i;
  end else begin : g_recode
    for (genvar t = 0; t < Terms; t++) begin : g_term
      nrx_csa_digits #(
          .FactorW(FactorW)
      ) u_digits (
          .factor_i(factor_i[t]),
          .digit_o (digit[t])
      );
    end
  end

  always_comb begin
    multiple_t single;
    multiple_t double;
    multiple_t multiple;
    logic      negative;

    for (int r = 0; r < Rows; r++) rows[r] = '0;
    for (int t = 0; t < Terms; t++) begin
      if (MultiplicandSigned) single = multiple_t'($signed(multiplicand_i[t]));
      else single = multiple_t'($unsigned(multiplicand_i[t]));
      double = single <<< 1;

      for (int i = 0; i < Digits; i++) begin
        multiple = '0;
        if (digit[t][i][0]) multiple = single;
        if (digit[t][i][1]) multiple = double;
        negative = digit[t][i][2] ^ (Negate[t] && (digit[t][i][0] || digit[t][i][1]));
        if (negative) multiple = ~multiple;

        rows[t*TermRows+i] = row_t'({~multiple[MultipleW-1], multiple[MultipleW-2:0]}) << (2 * i);
        rows[t*TermRows+Digits][2*i] = negative;
      end
    end

    if (!ConstantInAddend) rows[Terms*TermRows] = ConstantRow;
    if (UseAddend) rows[Rows-1] = addend_i;
  end

  // WALLACE REDUCTION
  logic [Rows-1:0][SumW-1:0] reduce_rows;

  for (genvar r = 0; r < Rows; r++) begin : g_reduce_row
    assign reduce_rows[r] = rows[r];
  end

  nrx_csa_reduce #(
      .Rows(Rows),
      .SumW(SumW)
  ) u_reduce (
      .rows_i (reduce_rows),
      .sum_o  (sum_o),
      .carry_o(carry_o)
  );

  // Inputs the configuration leaves out
  logic unused_inputs;

  assign unused_inputs = ^{UseAddend ? 1'b0 : ^addend_i, DigitInput ? ^factor_i : ^digit_i};

  // ASSERTIONS
  if (SumW < MultipleW || FactorW < 2 || Terms < 1 || (ConstantInAddend && !UseAddend))
  begin : g_width_check
    $error("nrx_csa_sum: a row must hold one multiple, and a folded constant needs the addend");
  end

endmodule
