// Constants shared by the carry-save sum and the callers that fold its constant row.
package nrx_csa_pkg;

  // A digit row holds its multiple with the sign bit inverted, which is the
  // multiple plus 2^(MultipleW-1) at the row's place. This is the sum of
  // those offsets over every digit row, which the constant row takes back.
  function automatic logic [63:0] nrx_csa_sign_offset(int unsigned terms, int unsigned factor_w,
                                                      int unsigned multiplicand_w,
                                                      bit multiplicand_signed);
    int unsigned digits;
    int unsigned multiple_w;
    logic [63:0] offset;
    digits     = (factor_w + 1) / 2;
    multiple_w = multiplicand_w + (multiplicand_signed ? 1 : 2);
    offset     = '0;
    for (int unsigned t = 0; t < terms; t++) begin
      for (int unsigned i = 0; i < digits; i++) begin
        offset = offset + (64'(1) << (multiple_w - 1 + 2 * i));
      end
    end
    return offset;
  endfunction

endpackage
