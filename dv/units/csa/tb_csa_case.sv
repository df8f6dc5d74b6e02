// One configuration of the carry-save sum, checked against plain integer products.
`timescale 1ns / 1ps

module tb_csa_case #(
    parameter int unsigned             Terms              = 1,
    parameter int unsigned             FactorW            = 4,
    parameter int unsigned             MultiplicandW      = 4,
    parameter bit                      MultiplicandSigned = 1'b1,
    parameter logic        [Terms-1:0] Negate             = '0,
    parameter bit                      UseAddend          = 1'b0,
    parameter int unsigned             SumW               = 12,
    parameter logic        [ SumW-1:0] Constant           = '0,
    parameter bit                      DigitInput         = 1'b0,
    parameter bit                      ConstantInAddend   = 1'b0,
    parameter int unsigned             Draws              = 0,      // 0: every input
    parameter string                   Name               = "case"
) (
    input  logic start_i,
    output logic done_o,
    output int   errors_o,
    output int   checks_o
);

  localparam int unsigned InputW = Terms * (FactorW + MultiplicandW) + (UseAddend ? SumW : 0);

  logic [Terms-1:0][            FactorW-1:0]      factor;
  logic [Terms-1:0][      MultiplicandW-1:0]      multiplicand;
  logic [ SumW-1:0]                               addend;
  logic [ SumW-1:0]                               dut_addend;
  logic [Terms-1:0][(FactorW + 1) / 2 - 1:0][2:0] digit;
  logic [ SumW-1:0]                               sum;
  logic [ SumW-1:0]                               carry;

  nrx_csa_sum #(
      .Terms             (Terms),
      .FactorW           (FactorW),
      .MultiplicandW     (MultiplicandW),
      .MultiplicandSigned(MultiplicandSigned),
      .Negate            (Negate),
      .UseAddend         (UseAddend),
      .SumW              (SumW),
      .Constant          (Constant),
      .DigitInput        (DigitInput),
      .ConstantInAddend  (ConstantInAddend)
  ) u_dut (
      .factor_i      (factor),
      .digit_i       (digit),
      .multiplicand_i(multiplicand),
      .addend_i      (dut_addend),
      .sum_o         (sum),
      .carry_o       (carry)
  );

  // The recoder stands apart when the sum takes digits
  for (genvar t = 0; t < Terms; t++) begin : g_term
    if (DigitInput) begin : g_recode
      nrx_csa_digits #(
          .FactorW(FactorW)
      ) u_digits (
          .factor_i(factor[t]),
          .digit_o (digit[t])
      );
    end else begin : g_none
      assign digit[t] = '0;
    end
  end

  // A folded constant row: the caller adds the constant and takes back one
  // offset of 2^(MultipleW-1) for every digit row of every term
  function automatic logic [63:0] sign_offsets();
    logic [63:0] offset = '0;
    int multiple_w = MultiplicandW + (MultiplicandSigned ? 1 : 2);
    for (int t = 0; t < Terms; t++) begin
      for (int i = 0; i < (FactorW + 1) / 2; i++) offset += 64'(1) << (multiple_w - 1 + 2 * i);
    end
    return offset;
  endfunction

  localparam logic [SumW-1:0] Folded = SumW'(Constant - sign_offsets());

  if (ConstantInAddend) begin : g_folded
    assign dut_addend = addend + Folded;
  end else begin : g_plain
    assign dut_addend = addend;
  end

  initial begin
    if (sign_offsets() != nrx_csa_pkg::nrx_csa_sign_offset(
            Terms, FactorW, MultiplicandW, MultiplicandSigned
        )) begin
      $error("tb %s: the package sign offset differs", Name);
    end
  end

  // REFERENCE
  function automatic longint signed_of(logic [63:0] bits, int width);
    return longint'(bits << (64 - width)) >>> (64 - width);
  endfunction

  function automatic logic [SumW-1:0] expected();
    longint total;
    longint a;
    longint b;
    total = longint'(Constant);  // added by the caller when folded
    for (int t = 0; t < Terms; t++) begin
      a = signed_of(64'(factor[t]), FactorW);
      b = MultiplicandSigned ? signed_of(64'(multiplicand[t]), MultiplicandW) :
          longint'(multiplicand[t]);
      if (Negate[t]) total -= a * b;
      else total += a * b;
    end
    if (UseAddend) total += longint'(addend);
    return SumW'(total);
  endfunction

  // An edge value of the field one time in four, else a random one
  function automatic logic [63:0] draw(int width);
    logic [63:0] value;
    value = {$urandom(), $urandom()};
    if ($urandom_range(3) == 0) begin
      case ($urandom_range(
          3
      ))
        0: value = '0;
        1: value = '1;
        2: value = 64'(1) << (width - 1);
        default: value = (64'(1) << (width - 1)) - 1;
      endcase
    end
    return value;
  endfunction

  task automatic check();
    #1;
    checks_o++;
    if (SumW'(sum + carry) !== expected()) begin
      errors_o++;
      if (errors_o <= 10) begin
        $error("tb %s: factor %h multiplicand %h addend %h: sum %h, expected %h", Name, factor,
               multiplicand, addend, SumW'(sum + carry), expected());
      end
    end
  endtask

  // STIMULUS
  initial begin
    done_o       = 1'b0;
    errors_o     = 0;
    checks_o     = 0;
    factor       = '0;
    multiplicand = '0;
    addend       = '0;
    wait (start_i);
    if (Draws == 0) begin
      for (longint n = 0; n < (longint'(1) << InputW); n++) begin
        logic [63:0] bits;
        bits = 64'(n);
        {addend, multiplicand, factor} = InputW'(bits);
        check();
      end
    end else begin
      for (int n = 0; n < Draws; n++) begin
        for (int t = 0; t < Terms; t++) begin
          factor[t]       = FactorW'(draw(FactorW));
          multiplicand[t] = MultiplicandW'(draw(MultiplicandW));
        end
        addend = UseAddend ? SumW'(draw(SumW)) : '0;
        check();
      end
    end
    $display("tb %s: %0d sums checked, %0d wrong", Name, checks_o, errors_o);
    done_o = 1'b1;
  end

endmodule
