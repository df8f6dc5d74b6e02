// Unit testbench of the carry-save sum over small and full-size configurations.
`timescale 1ns / 1ps

module tb;

  localparam int Cases = 11;

  logic             start;
  logic [Cases-1:0] done;
  int               errors[Cases];
  int               checks[Cases];

  // EXHAUSTIVE CASES
  // One signed product, even and odd factor widths
  tb_csa_case #(
      .Terms        (1),
      .FactorW      (4),
      .MultiplicandW(5),
      .SumW         (9),
      .Name         ("signed 4x5")
  ) u_signed (
      .start_i (start),
      .done_o  (done[0]),
      .errors_o(errors[0]),
      .checks_o(checks[0])
  );

  tb_csa_case #(
      .Terms        (1),
      .FactorW      (5),
      .MultiplicandW(4),
      .SumW         (10),
      .Constant     (10'd37),
      .Name         ("signed 5x4 and constant")
  ) u_odd (
      .start_i (start),
      .done_o  (done[1]),
      .errors_o(errors[1]),
      .checks_o(checks[1])
  );

  // Two terms, one subtracted, unsigned multiplicands and an addend
  tb_csa_case #(
      .Terms             (2),
      .FactorW           (3),
      .MultiplicandW     (3),
      .MultiplicandSigned(1'b0),
      .Negate            (2'b10),
      .UseAddend         (1'b1),
      .SumW              (6),
      .Constant          (6'd5),
      .Name              ("two terms, unsigned, addend")
  ) u_mixed (
      .start_i (start),
      .done_o  (done[2]),
      .errors_o(errors[2]),
      .checks_o(checks[2])
  );

  // Rows wider than the sum: results modulo 2^SumW
  tb_csa_case #(
      .Terms        (3),
      .FactorW      (2),
      .MultiplicandW(3),
      .Negate       (3'b101),
      .SumW         (4),
      .Name         ("three terms, narrow sum")
  ) u_narrow (
      .start_i (start),
      .done_o  (done[3]),
      .errors_o(errors[3]),
      .checks_o(checks[3])
  );

  // FULL-SIZE CASES, RANDOM
  // The sub-ADC correction: sample times four times the gain, and a bias
  tb_csa_case #(
      .Terms             (1),
      .FactorW           (8),
      .MultiplicandW     (12),
      .MultiplicandSigned(1'b0),
      .UseAddend         (1'b1),
      .SumW              (21),
      .Draws             (200000),
      .Name              ("sub-ADC correction")
  ) u_correction (
      .start_i (start),
      .done_o  (done[4]),
      .errors_o(errors[4]),
      .checks_o(checks[4])
  );

  // The sub-ADC bias: the negated offset times the gain, and the rounding half
  tb_csa_case #(
      .Terms             (1),
      .FactorW           (8),
      .MultiplicandW     (10),
      .MultiplicandSigned(1'b0),
      .Negate            (1'b1),
      .SumW              (21),
      .Constant          (21'd1024),
      .Draws             (50000),
      .Name              ("sub-ADC bias")
  ) u_bias (
      .start_i (start),
      .done_o  (done[5]),
      .errors_o(errors[5]),
      .checks_o(checks[5])
  );

  // A group of 17 detector products, as in the clock recovery
  tb_csa_case #(
      .Terms        (17),
      .FactorW      (9),
      .MultiplicandW(10),
      .SumW         (24),
      .Draws        (50000),
      .Name         ("detector group")
  ) u_group (
      .start_i (start),
      .done_o  (done[6]),
      .errors_o(errors[6]),
      .checks_o(checks[6])
  );

  // The sub-ADC correction with the gain digits registered: four times the
  // sample, the digits of the gain and a bias
  tb_csa_case #(
      .Terms        (1),
      .FactorW      (11),
      .MultiplicandW(10),
      .UseAddend    (1'b1),
      .SumW         (21),
      .DigitInput   (1'b1),
      .Draws        (200000),
      .Name         ("correction from gain digits")
  ) u_digits (
      .start_i (start),
      .done_o  (done[7]),
      .errors_o(errors[7]),
      .checks_o(checks[7])
  );

  // Recoded digits, every input of two small terms
  tb_csa_case #(
      .Terms        (2),
      .FactorW      (5),
      .MultiplicandW(3),
      .Negate       (2'b01),
      .SumW         (9),
      .DigitInput   (1'b1),
      .Name         ("two terms from digits")
  ) u_small_digits (
      .start_i (start),
      .done_o  (done[8]),
      .errors_o(errors[8]),
      .checks_o(checks[8])
  );

  // The sub-ADC correction as built: the sample's digits, four times the gain
  // and a bias that holds the constant row
  tb_csa_case #(
      .Terms             (1),
      .FactorW           (8),
      .MultiplicandW     (12),
      .MultiplicandSigned(1'b0),
      .UseAddend         (1'b1),
      .SumW              (21),
      .DigitInput        (1'b1),
      .ConstantInAddend  (1'b1),
      .Draws             (200000),
      .Name              ("correction with folded constant")
  ) u_folded (
      .start_i (start),
      .done_o  (done[9]),
      .errors_o(errors[9]),
      .checks_o(checks[9])
  );

  // Folded constant, every input of two small terms
  tb_csa_case #(
      .Terms           (2),
      .FactorW         (3),
      .MultiplicandW   (3),
      .Negate          (2'b10),
      .UseAddend       (1'b1),
      .SumW            (7),
      .Constant        (7'd100),
      .ConstantInAddend(1'b1),
      .Name            ("two terms, folded constant")
  ) u_small_folded (
      .start_i (start),
      .done_o  (done[10]),
      .errors_o(errors[10]),
      .checks_o(checks[10])
  );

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
