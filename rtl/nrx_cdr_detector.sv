// Clock-recovery detector: slot weights, reference selection and carry-save rows.
module nrx_cdr_detector
  import nrx_pkg::*;
#(
    parameter nrx_cfg_t    CFG        = NRX_CFG_LR,
    parameter type         y_word_t   = logic,
    parameter type         dec_word_t = logic,
    parameter int unsigned SumW       = 31,          // exact detector sum
    parameter int unsigned Rows       = 96,          // carry-save rows registered at edge 8
    parameter int unsigned CountW     = 8            // slot counts of a word
) (
    input  logic                                     clk_i,
    input  logic                                     dp_rst_ni,
    input  y_word_t                                  y_i,
    input  dec_word_t                                dec_i,
    input  nrx_level_table_t                         table_i,
    input  nrx_cdr_ctrl_t                            ctrl_i,
    output logic             [   Rows-1:0][SumW-1:0] rows_o,
    output logic             [ CountW-1:0]           toggles_o,
    output logic             [CFG.par-1:0]           slicer_fail_o,
    output logic                                     valid_o
);

  // WIDTHS
  localparam int unsigned P = CFG.par;
  localparam int unsigned Group = (P < 4) ? P : 4;
  localparam int unsigned Groups = P / Group;
  localparam int unsigned RefW = NRX_THR_W;
  localparam int unsigned TrimW = 4;
  localparam int unsigned ScaleW = TrimW + 2;  // 16 + trim as a signed factor
  localparam int unsigned ScaledW = RefW + TrimW + 1;
  localparam int unsigned WeightW = NRX_Y_W + 1;
  localparam int unsigned Digits = (WeightW + 1) / 2;  // radix-4 digits of a weight
  localparam int unsigned TermW = WeightW + ScaledW;
  localparam bit JoinGroups = (Groups > 1) && (Rows == 3 * Groups / 2);  // the caller's choice

  if (SumW != TermW + $clog2(
          P
      ) || !(Rows inside {2 * Groups, 3 * Groups / 2}) || CountW != $clog2(
          P + 1
      )) begin : g_width_check
    $error("nrx_cdr_detector: widths do not match the configuration");
  end

  typedef logic signed [RefW-1:0] ref_t;
  typedef logic signed [ScaledW-1:0] scaled_t;
  typedef logic signed [NRX_Y_W-1:0] y_t;
  typedef logic signed [WeightW-1:0] weight_t;
  typedef logic [Digits-1:0][2:0] digits_t;
  typedef logic [SumW-1:0] row_t;
  typedef logic [NRX_SYM_W-1:0] sym_t;
  typedef logic [NRX_LEVELS-1:0][NRX_LEVELS-1:0][RefW-1:0] ref_table_t;
  typedef logic [NRX_LEVELS-1:0][NRX_LEVELS-1:0][ScaledW-1:0] scaled_table_t;

  typedef struct packed {
    row_t sum;
    row_t carry;
  } row_pair_t;

  // The flags and the other level tables are not used here.
  logic unused_inputs;

  assign unused_inputs = ^{dec_i.flag, table_i.level, table_i.target, table_i.threshold,
                           table_i.spec_threshold, ctrl_i.manual, ctrl_i.manual_code, ctrl_i.sweep, ctrl_i.trust,
                           ctrl_i.freeze, ctrl_i.fast, ctrl_i.integral_en, ctrl_i.kp_fast,
                           ctrl_i.ki_fast, ctrl_i.kp_slow, ctrl_i.ki_slow, ctrl_i.lead_fast,
                           ctrl_i.lead_slow, ctrl_i.density_floor, ctrl_i.freq_write,
                           ctrl_i.freq_value, ctrl_i.search, ctrl_i.search_step,
                           ctrl_i.search_dwell, ctrl_i.lock_limit, ctrl_i.phase_window,
                           ctrl_i.phase_threshold, ctrl_i.sweep, ctrl_i.trust,
                           ctrl_i.trust_limit};

  // Y AND TABLE DELAY (EDGES 6, 7)
  logic          [     P-1:0][NRX_Y_W-1:0] y_d1_q;
  logic          [     P-1:0][NRX_Y_W-1:0] y_d2_q;
  logic                                    y_valid_d1_q;
  logic                                    y_valid_d2_q;
  ref_table_t                              ref_d1_q;
  ref_table_t                              ref_d2_q;
  scaled_table_t                           scaled_q;
  logic signed   [ScaleW-1:0]              scale;

  assign scale = $signed({2'b01, ctrl_i.gain_trim});

  always_ff @(posedge clk_i) begin
    y_d1_q   <= y_i.sample;
    y_d2_q   <= y_d1_q;
    ref_d1_q <= table_i.reference;
    ref_d2_q <= ref_d1_q;
    for (int i = 0; i < NRX_LEVELS; i++) begin
      for (int j = 0; j < NRX_LEVELS; j++) begin
        scaled_q[i][j] <= ScaledW'(ref_t'(ref_d1_q[i][j]) * scale);
      end
    end
  end

  always_ff @(posedge clk_i or negedge dp_rst_ni) begin
    if (!dp_rst_ni) begin
      y_valid_d1_q <= 1'b0;
      y_valid_d2_q <= 1'b0;
    end else begin
      y_valid_d1_q <= y_i.valid;
      y_valid_d2_q <= y_valid_d1_q;
    end
  end

  // SLOT WEIGHTS (EDGE 7)
  // The detector sum is regrouped by reference: q(k) is weighed by
  // y(k+1) - y(k-1), and q(P-1) by -y(P-2), which leaves a single product per
  // slot behind the decisions. The weights are registered as radix-4 digits.
  // Slot 0 keeps two versions, with and without y(-1), because whether the
  // previous word counts is known at edge 8, and the boundary product
  // y(0) * q(-1) has its own digits.
  weight_t                          weight              [P];
  weight_t                          weight_first_full;
  digits_t                          digits              [P];
  digits_t                          digits_first_full;
  digits_t                          digits_boundary;
  logic    [P-1:0][Digits-1:0][2:0] digits_q;
  digits_t                          digits_first_full_q;
  digits_t                          digits_boundary_q;

  always_comb begin
    for (int k = 0; k < P; k++) begin
      if (k == 0) begin
        weight[k] = weight_t'(y_t'(y_d1_q[k+1]));
      end else if (k == P - 1) begin
        weight[k] = -weight_t'(y_t'(y_d1_q[k-1]));
      end else begin
        weight[k] = weight_t'(y_t'(y_d1_q[k+1])) - weight_t'(y_t'(y_d1_q[k-1]));
      end
    end
    weight_first_full = weight_t'(y_t'(y_d1_q[1])) - weight_t'(y_t'(y_d2_q[P-1]));
  end

  for (genvar k = 0; k < P; k++) begin : g_weight_digits
    nrx_csa_digits #(
        .FactorW(WeightW)
    ) u_digits (
        .factor_i(weight[k]),
        .digit_o (digits[k])
    );
  end

  nrx_csa_digits #(
      .FactorW(WeightW)
  ) u_first_digits (
      .factor_i(weight_first_full),
      .digit_o (digits_first_full)
  );

  nrx_csa_digits #(
      .FactorW(WeightW)
  ) u_boundary_digits (
      .factor_i(weight_t'(y_t'(y_d1_q[0]))),
      .digit_o (digits_boundary)
  );

  always_ff @(posedge clk_i) begin
    for (int k = 0; k < P; k++) begin
      digits_q[k] <= digits[k];
    end
    digits_first_full_q <= digits_first_full;
    digits_boundary_q   <= digits_boundary;
  end

  // DETECTOR ROWS (EDGE 8)
  logic last_valid_q;
  scaled_t last_scaled_q;
  sym_t last_sym_q;  // last decision of the previous valid word
  logic word_valid;
  logic [P-1:0][ScaledW-1:0] scaled_cur;
  logic [P-1:0][Digits-1:0][2:0] digits_cur;
  digits_t boundary_digits;
  row_pair_t group_pair[Groups];
  logic [P-1:0] toggle;
  logic [CountW-1:0] toggles;
  row_t rows8[Rows];
  row_t rows8_q[Rows];
  logic [CountW-1:0] toggles_q;
  logic valid_s8_q;

  assign word_valid = y_valid_d2_q && dec_i.valid;

  always_comb begin
    for (int k = 0; k < P; k++) begin
      sym_t sym_before;
      sym_before = (k == 0) ? last_sym_q : dec_i.symbol[k-1];
      scaled_cur[k] = scaled_q[sym_before][dec_i.symbol[k]];
      toggle[k] = (dec_i.symbol[k] != sym_before) && ((k != 0) || last_valid_q);
    end

    // A word after an invalid one has e(0) = 0: y(-1) and the boundary
    // product y(0) * q(-1) both drop out.
    for (int k = 0; k < P; k++) begin
      digits_cur[k] = digits_q[k];
    end
    if (last_valid_q) begin
      digits_cur[0]   = digits_first_full_q;
      boundary_digits = digits_boundary_q;
    end else begin
      boundary_digits = '0;
    end

    toggles = '0;
    for (int k = 0; k < P; k++) begin
      toggles = toggles + CountW'(toggle[k]);
    end
  end

  for (genvar g = 0; g < Groups; g++) begin : g_group
    if (g == 0) begin : g_first
      // the boundary product joins the first group
      nrx_csa_sum #(
          .Terms        (Group + 1),
          .FactorW      (WeightW),
          .MultiplicandW(ScaledW),
          .SumW         (SumW),
          .DigitInput   (1'b1)
      ) u_sum (
          .factor_i      ('0),
          .digit_i       ({boundary_digits, digits_cur[Group-1:0]}),
          .multiplicand_i({last_scaled_q, scaled_cur[Group-1:0]}),
          .addend_i      ('0),
          .sum_o         (group_pair[g].sum),
          .carry_o       (group_pair[g].carry)
      );
    end else begin : g_other
      nrx_csa_sum #(
          .Terms        (Group),
          .FactorW      (WeightW),
          .MultiplicandW(ScaledW),
          .SumW         (SumW),
          .DigitInput   (1'b1)
      ) u_sum (
          .factor_i      ('0),
          .digit_i       (digits_cur[g*Group+:Group]),
          .multiplicand_i(scaled_cur[g*Group+:Group]),
          .addend_i      ('0),
          .sum_o         (group_pair[g].sum),
          .carry_o       (group_pair[g].carry)
      );
    end
  end

  // Each two groups meet in one row of full adders where the caller asks for
  // it, which moves an adder level from edge 9 to edge 8.
  if (JoinGroups) begin : g_join
    for (genvar h = 0; h < Groups / 2; h++) begin : g_pair
      assign rows8[3*h] = group_pair[2*h].sum ^ group_pair[2*h].carry ^ group_pair[2*h+1].sum;
      assign rows8[3*h+1] = ((group_pair[2*h].sum & group_pair[2*h].carry) |
                             (group_pair[2*h].sum & group_pair[2*h+1].sum) |
                             (group_pair[2*h].carry & group_pair[2*h+1].sum)) << 1;
      assign rows8[3*h+2] = group_pair[2*h+1].carry;
    end
  end else begin : g_apart
    for (genvar g = 0; g < Groups; g++) begin : g_group_rows
      assign rows8[2*g]   = group_pair[g].sum;
      assign rows8[2*g+1] = group_pair[g].carry;
    end
  end

  always_ff @(posedge clk_i) begin
    rows8_q       <= rows8;
    toggles_q     <= toggles;
    last_scaled_q <= scaled_cur[P-1];
  end

  always_ff @(posedge clk_i or negedge dp_rst_ni) begin
    if (!dp_rst_ni) begin
      valid_s8_q   <= 1'b0;
      last_valid_q <= 1'b0;
      last_sym_q   <= '0;
    end else begin
      valid_s8_q   <= word_valid;
      last_valid_q <= word_valid;
      if (word_valid) begin
        last_sym_q <= dec_i.symbol[P-1];
      end
    end
  end

  // SLICER ERRORS (EDGE 9)
  // The decisions are registered again for the slicer errors, so that at
  // edge 8 they drive only the reference selection of the detector rows.
  logic [P-1:0][NRX_SYM_W-1:0] sym_s8_q;
  sym_t sym_first_before_s8_q;  // decision ahead of slot 0
  logic [P-1:0][NRX_Y_W-1:0] y_d3_q;
  ref_table_t ref_d3_q;
  logic [7:0] lock_error_q;
  logic [P-1:0] slicer_fail;
  logic [P-1:0] slicer_fail_q;

  always_ff @(posedge clk_i) begin
    sym_s8_q              <= dec_i.symbol;
    sym_first_before_s8_q <= last_sym_q;
    y_d3_q                <= y_d2_q;
    ref_d3_q              <= ref_d2_q;
    lock_error_q          <= ctrl_i.lock_error;
  end

  always_comb begin
    for (int k = 0; k < P; k++) begin
      sym_t sym_before;
      ref_t reference;
      logic signed [RefW:0] slicer_error;
      logic [RefW:0] error_mag;

      sym_before = (k == 0) ? sym_first_before_s8_q : sym_s8_q[k-1];
      reference = ref_t'(ref_d3_q[sym_before][sym_s8_q[k]]);
      slicer_error = (RefW + 1)'(y_t'(y_d3_q[k])) - (RefW + 1)'(reference);
      error_mag = slicer_error[RefW] ? $unsigned(-slicer_error) : $unsigned(slicer_error);
      slicer_fail[k] = error_mag > (RefW + 1)'(lock_error_q);
    end
  end

  always_ff @(posedge clk_i) begin
    slicer_fail_q <= slicer_fail;
  end

  // OUTPUTS
  for (genvar r = 0; r < Rows; r++) begin : g_row_out
    assign rows_o[r] = rows8_q[r];
  end

  assign toggles_o     = toggles_q;
  assign slicer_fail_o = slicer_fail_q;
  assign valid_o       = valid_s8_q;

  // ASSERTIONS
`ifndef SYNTHESIS
  toggle_count_a :
  assert property (@(posedge clk_i) disable iff (!dp_rst_ni)
      valid_s8_q |-> (toggles_q <= CountW'(P)));
`endif

endmodule
