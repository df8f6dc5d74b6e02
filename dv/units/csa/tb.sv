// Unit testbench of the carry-save sum over small and full-size configurations.
`timescale 1ns / 1ps

module tb;

  localparam int Cases = 11;

  // CASES
  // Negate and Constant are cut to the case's Terms and SumW bits. A case
  // with no draws runs every input.
  typedef struct packed {
    int unsigned terms;
    int unsigned factor_w;
    int unsigned multiplicand_w;
    bit          multiplicand_signed;
    logic [31:0] negate;
    bit          use_addend;
    int unsigned sum_w;
    logic [31:0] constant;
    bit          digit_input;
    bit          constant_in_addend;
    int unsigned draws;
  } case_t;

  localparam case_t Table[Cases] = '{
      // terms, factor, multiplicand, signed, negate, addend, sum, constant, digits, folded, draws

      // One signed product, even and odd factor widths
      '{1, 4, 5, 1, 'b0, 0, 9, 0, 0, 0, 0},
      '{1, 5, 4, 1, 'b0, 0, 10, 37, 0, 0, 0},
      // Two terms, one subtracted, unsigned multiplicands and an addend
      '{2, 3, 3, 0, 'b10, 1, 6, 5, 0, 0, 0},
      // Rows wider than the sum: results modulo 2^SumW
      '{3, 2, 3, 1, 'b101, 0, 4, 0, 0, 0, 0},
      // The sub-ADC correction: sample times four times the gain, and a bias
      '{1, 8, 12, 0, 'b0, 1, 21, 0, 0, 0, 200000},
      // The sub-ADC bias: the negated offset times the gain, and the rounding half
      '{1, 8, 10, 0, 'b1, 0, 21, 1024, 0, 0, 50000},
      // A group of 17 detector products, as in the clock recovery
      '{17, 9, 10, 1, 'b0, 0, 24, 0, 0, 0, 50000},
      // The sub-ADC correction with the gain digits registered: four times the
      // sample, the digits of the gain and a bias
      '{1, 11, 10, 1, 'b0, 1, 21, 0, 1, 0, 200000},
      // Recoded digits, every input of two small terms
      '{2, 5, 3, 1, 'b01, 0, 9, 0, 1, 0, 0},
      // The sub-ADC correction as built: the sample's digits, four times the gain
      // and a bias that holds the constant row
      '{1, 8, 12, 0, 'b0, 1, 21, 0, 1, 1, 200000},
      // Folded constant, every input of two small terms
      '{2, 3, 3, 1, 'b10, 1, 7, 100, 0, 1, 0}
  };

  localparam string Names[Cases] = '{
      "signed 4x5",
      "signed 5x4 and constant",
      "two terms, unsigned, addend",
      "three terms, narrow sum",
      "sub-ADC correction",
      "sub-ADC bias",
      "detector group",
      "correction from gain digits",
      "two terms from digits",
      "correction with folded constant",
      "two terms, folded constant"
  };

  logic             start;
  logic [Cases-1:0] done;
  int               errors[Cases];
  int               checks[Cases];

  for (genvar c = 0; c < Cases; c++) begin : g_case
    tb_csa_case #(
        .Terms             (Table[c].terms),
        .FactorW           (Table[c].factor_w),
        .MultiplicandW     (Table[c].multiplicand_w),
        .MultiplicandSigned(Table[c].multiplicand_signed),
        .Negate            (Table[c].negate[Table[c].terms-1:0]),
        .UseAddend         (Table[c].use_addend),
        .SumW              (Table[c].sum_w),
        .Constant          (Table[c].constant[Table[c].sum_w-1:0]),
        .DigitInput        (Table[c].digit_input),
        .ConstantInAddend  (Table[c].constant_in_addend),
        .Draws             (Table[c].draws),
        .Name              (Names[c])
    ) u_case (
        .start_i (start),
        .done_o  (done[c]),
        .errors_o(errors[c]),
        .checks_o(checks[c])
    );
  end

  initial begin
    int total_errors;
    int total_checks;
    start = 1'b0;
    #1 start = 1'b1;
    wait (&done);
    total_errors = 0;
    total_checks = 0;
    for (int c = 0; c < Cases; c++) begin
      total_errors += errors[c];
      total_checks += checks[c];
    end
    $display("tb: %0d sums checked in %0d configurations, %0d wrong", total_checks, Cases,
             total_errors);
    if (total_errors != 0) $error("tb: %0d wrong sums", total_errors);
    $finish;
  end

  initial begin
    #100000000;
    $fatal(1, "tb: watchdog");
  end

endmodule
