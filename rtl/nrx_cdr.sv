// Clock recovery: Mueller-Muller detector, loop filter and interpolator code.
module nrx_cdr
  import nrx_pkg::*;
#(
    parameter nrx_cfg_t CFG        = NRX_CFG_LR,
    parameter type      y_word_t   = logic,
    parameter type      dec_word_t = logic
) (
    input  logic                              clk_i,
    input  logic                              rst_ni,
    input  logic                              dp_rst_ni,
    input  y_word_t                           y_i,
    input  dec_word_t                         dec_i,
    input  nrx_level_table_t                  table_i,
    input  nrx_cdr_ctrl_t                     ctrl_i,
    output logic             [NRX_CODE_W-1:0] code_o,
    output nrx_wrap_t                         wrap_o,
    output nrx_cdr_stat_t                     stat_o
);

  // WIDTHS AND LIMITS
  localparam int unsigned P = CFG.par;
  localparam int unsigned Group = (P < 4) ? P : 4;
  localparam int unsigned Groups = P / Group;
  localparam int unsigned Rows8 = (Groups > 1) ? 3 * Groups / 2 : 2;  // rows registered at edge 8
  localparam int unsigned RefW = NRX_THR_W;
  localparam int unsigned TrimW = 4;
  localparam int unsigned ScaleW = TrimW + 2;  // 16 + trim as a signed factor
  localparam int unsigned ScaledW = RefW + TrimW + 1;
  localparam int unsigned WeightW = NRX_Y_W + 1;
  localparam int unsigned Digits = (WeightW + 1) / 2;  // radix-4 digits of a weight
  localparam int unsigned TermW = WeightW + ScaledW;
  localparam int unsigned SumW = TermW + $clog2(P);
  localparam int unsigned CountW = $clog2(P + 1);
  localparam int unsigned FracW = NRX_CDR_FRAC_W;
  localparam int unsigned PhaseW = NRX_CODE_W + FracW;
  localparam int signed FreqMax = 161061;  // floor(2.4576 * 2^16), 300 ppm
  localparam int unsigned TermMaxW = 16;  // proportional and direct terms, saturated
  localparam int unsigned ShiftOffset = TrimW;  // the trim factor is 16 times the gain
  localparam int unsigned FreqW = $clog2(FreqMax + 1) + 1;
  localparam int unsigned IntegW = FreqW + 2;  // beyond twice the frequency range
  localparam int unsigned FreqSumW = IntegW + 1;
  localparam int unsigned FailW = 24;
  localparam int unsigned DwellW = 16;

  typedef logic signed [RefW-1:0] ref_t;
  typedef logic signed [ScaledW-1:0] scaled_t;
  typedef logic signed [NRX_Y_W-1:0] y_t;
  typedef logic signed [WeightW-1:0] weight_t;
  typedef logic [Digits-1:0][2:0] digits_t;
  typedef logic [SumW-1:0] row_t;
  typedef logic [NRX_SYM_W-1:0] sym_t;
  typedef logic signed [TermMaxW-1:0] term_t;
  typedef logic signed [IntegW-1:0] integ_t;

  localparam term_t TermMax = {1'b0, {(TermMaxW - 1) {1'b1}}};
  localparam term_t TermMin = {1'b1, {(TermMaxW - 1) {1'b0}}};
  localparam integ_t IntegMax = {1'b0, {(IntegW - 1) {1'b1}}};
  localparam integ_t IntegMin = {1'b1, {(IntegW - 1) {1'b0}}};
  typedef logic [NRX_LEVELS-1:0][NRX_LEVELS-1:0][RefW-1:0] ref_table_t;
  typedef logic [NRX_LEVELS-1:0][NRX_LEVELS-1:0][ScaledW-1:0] scaled_table_t;

  typedef struct packed {
    row_t sum;
    row_t carry;
  } row_pair_t;

  // Saturation of a shifted sum to Width bits. The overflow test reads the
  // unshifted sum above the shift plus Width - 1, so it runs beside the shifter
  // rather than after it.
  function automatic logic overflows(logic signed [SumW-1:0] value, logic [5:0] top);
    logic [SumW-1:0] mask;
    mask = {SumW{1'b1}} << top;
    return |((value ^ {SumW{value[SumW-1]}}) & mask);
  endfunction

  // The flags and the other level tables are not used here.
  logic unused_inputs;

  assign unused_inputs = ^{dec_i.flag, table_i.level, table_i.target, table_i.threshold,
                           table_i.spec_threshold};

  // Y AND TABLE DELAY (EDGES 6, 7)
  logic          [P-1:0][NRX_Y_W-1:0] y_d1_q;
  logic          [P-1:0][NRX_Y_W-1:0] y_d2_q;
  logic                               y_valid_d1_q;
  logic                               y_valid_d2_q;
  ref_table_t                         ref_d1_q;
  ref_table_t                         ref_d2_q;
  scaled_table_t                      scaled_q;
  logic signed   [ ScaleW-1:0]        scale;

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
  weight_t                weight           [P];
  weight_t                weight_first_full;
  digits_t                digits           [P];
  digits_t                digits_first_full;
  digits_t                digits_boundary;
  logic    [P-1:0][Digits-1:0][2:0] digits_q;
  digits_t                digits_first_full_q;
  digits_t                digits_boundary_q;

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
  logic                     last_valid_q;
  scaled_t                  last_scaled_q;
  sym_t                     last_sym_q;  // last decision of the previous valid word
  logic                     word_valid;
  y_t                       y_cur          [     P];
  ref_t                     ref_cur        [     P];
  logic    [P-1:0][ScaledW-1:0] scaled_cur;
  logic    [P-1:0][Digits-1:0][2:0] digits_cur;
  digits_t                  boundary_digits;
  row_pair_t                group_pair     [Groups];
  logic    [     P-1:0]     toggle;
  logic    [     P-1:0]     slicer_fail;
  logic    [CountW-1:0]     toggles;
  row_t                     rows8          [ Rows8];
  row_t                     rows8_q        [ Rows8];
  logic    [CountW-1:0]     toggles_q;
  logic    [     P-1:0]     slicer_fail_q;
  logic                     valid_s8_q;

  assign word_valid = y_valid_d2_q && dec_i.valid;

  always_comb begin
    for (int k = 0; k < P; k++) begin
      sym_t sym_before;
      logic signed [RefW:0] slicer_error;
      logic [RefW:0] error_mag;

      sym_before = (k == 0) ? last_sym_q : dec_i.symbol[k-1];
      y_cur[k] = y_t'(y_d2_q[k]);
      ref_cur[k] = ref_t'(ref_d2_q[sym_before][dec_i.symbol[k]]);
      scaled_cur[k] = scaled_q[sym_before][dec_i.symbol[k]];
      toggle[k] = (dec_i.symbol[k] != sym_before) && ((k != 0) || last_valid_q);

      slicer_error = (RefW + 1)'(y_cur[k]) - (RefW + 1)'(ref_cur[k]);
      error_mag = slicer_error[RefW] ? $unsigned(-slicer_error) : $unsigned(slicer_error);
      slicer_fail[k] = error_mag > (RefW + 1)'(ctrl_i.lock_error);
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

  // Each two groups meet in one row of full adders, which moves an adder level
  // from edge 9 to edge 8.
  if (Groups > 1) begin : g_join
    for (genvar h = 0; h < Groups / 2; h++) begin : g_pair
      assign rows8[3*h] = group_pair[2*h].sum ^ group_pair[2*h].carry ^ group_pair[2*h+1].sum;
      assign rows8[3*h+1] = ((group_pair[2*h].sum & group_pair[2*h].carry) |
                             (group_pair[2*h].sum & group_pair[2*h+1].sum) |
                             (group_pair[2*h].carry & group_pair[2*h+1].sum)) << 1;
      assign rows8[3*h+2] = group_pair[2*h+1].carry;
    end
  end else begin : g_single
    assign rows8[0] = group_pair[0].sum;
    assign rows8[1] = group_pair[0].carry;
  end

  always_ff @(posedge clk_i) begin
    rows8_q       <= rows8;
    toggles_q     <= toggles;
    slicer_fail_q <= slicer_fail;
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

  // SUM, GATING AND GAINS (EDGE 9)
  typedef struct packed {
    term_t  prop;
    term_t  direct;
    integ_t integ;
    logic   round;  // bit below the integral shift
  } terms_t;

  // Shifted and saturated terms of one gain setting. The saturation tests run
  // beside the shifters. The integral term rounds half up: the bit below its
  // shift is kept apart and enters the frequency sum as its carry, so no add
  // sits ahead of the shift. An integral term saturated at 2^(IntegW-1) moves
  // a frequency within the range to the same clamped value as the full term.
  function automatic terms_t gain_terms(logic signed [SumW-1:0] sum, logic [3:0] kp, logic [3:0] ki,
                                        logic [1:0] lead);
    terms_t                   result;
    logic        [       4:0] prop_shift;
    logic        [       4:0] direct_shift;
    logic        [       4:0] integ_shift;
    logic signed [    SumW:0] integ_twice;
    term_t                    prop_shifted;
    term_t                    direct_shifted;

    prop_shift = 5'(kp) + 5'(ShiftOffset);
    direct_shift = prop_shift - 5'(lead);
    integ_shift = 5'(ki) + 5'(ShiftOffset);
    prop_shifted = term_t'(sum >>> prop_shift);
    direct_shifted = term_t'(sum >>> direct_shift);
    integ_twice = $signed({sum, 1'b0}) >>> integ_shift;

    if (overflows(sum, 6'(prop_shift) + 6'(TermMaxW - 1))) begin
      result.prop = sum[SumW-1] ? TermMin : TermMax;
    end else begin
      result.prop = prop_shifted;
    end
    if (lead == '0) begin
      result.direct = '0;
    end else if (overflows(sum, 6'(direct_shift) + 6'(TermMaxW - 1))) begin
      result.direct = sum[SumW-1] ? TermMin : TermMax;
    end else begin
      result.direct = direct_shifted;
    end
    if (overflows(sum, 6'(integ_shift) + 6'(IntegW - 1))) begin
      result.integ = sum[SumW-1] ? IntegMin : IntegMax;
    end else begin
      result.integ = IntegW'(integ_twice[SumW:1]);
    end
    result.round = integ_twice[0];
    return result;
  endfunction

  logic signed [  SumW-1:0] detector_sum;
  terms_t                   fast_terms;
  terms_t                   slow_terms;
  terms_t                   chosen;
  term_t                    prop;
  term_t                    direct;
  integ_t                   integ_floor;
  logic                     integ_round;
  logic        [CountW-1:0] fail_count;
  logic                     low_density;
  logic                     gate;
  term_t                    prop_q;
  term_t                    direct_q;
  integ_t                   integ_q;
  logic                     integ_round_q;  // carry into the frequency sum
  logic        [CountW-1:0] fail_count_q;
  logic                     valid_s9_q;
  logic                     low_density_q;

  // Both settings are formed from the sum, and the mode fields only select
  // and gate at the end, because the sequencer derives them from its state.
  // The rows are reduced by full adders to two before the one carry-propagate
  // add, so synthesis does not build the sum as a chain of adders.
  logic [Rows8-1:0][SumW-1:0] reduce_rows;
  row_t                       reduced_sum;
  row_t                       reduced_carry;

  for (genvar r = 0; r < Rows8; r++) begin : g_reduce_row
    assign reduce_rows[r] = rows8_q[r];
  end

  nrx_csa_reduce #(
      .Rows(Rows8),
      .SumW(SumW)
  ) u_reduce (
      .rows_i (reduce_rows),
      .sum_o  (reduced_sum),
      .carry_o(reduced_carry)
  );

  always_comb begin
    detector_sum = $signed(reduced_sum + reduced_carry);

    fail_count = '0;
    for (int k = 0; k < P; k++) begin
      fail_count = fail_count + CountW'(slicer_fail_q[k]);
    end

    fast_terms = gain_terms(detector_sum, ctrl_i.kp_fast, ctrl_i.ki_fast, ctrl_i.lead_fast);
    slow_terms = gain_terms(detector_sum, ctrl_i.kp_slow, ctrl_i.ki_slow, ctrl_i.lead_slow);
    chosen = ctrl_i.fast ? fast_terms : slow_terms;

    low_density = valid_s8_q && (9'(toggles_q) < 9'(ctrl_i.density_floor));
    gate = !valid_s8_q || low_density || ctrl_i.freeze || ctrl_i.manual;
    prop = gate ? '0 : chosen.prop;
    direct = gate ? '0 : chosen.direct;
    if (gate || !ctrl_i.integral_en || ctrl_i.search) begin
      integ_floor = '0;
      integ_round = 1'b0;
    end else begin
      integ_floor = chosen.integ;
      integ_round = chosen.round;
    end
  end

  always_ff @(posedge clk_i) begin
    prop_q        <= prop;
    direct_q      <= direct;
    integ_q       <= integ_floor;
    integ_round_q <= integ_round;
    fail_count_q  <= fail_count;
  end

  always_ff @(posedge clk_i or negedge dp_rst_ni) begin
    if (!dp_rst_ni) begin
      valid_s9_q    <= 1'b0;
      low_density_q <= 1'b0;
    end else begin
      valid_s9_q    <= valid_s8_q;
      low_density_q <= low_density;
    end
  end

  // FREQUENCY SEARCH
  logic              search_active_q;
  logic              search_locked_q;
  logic [DwellW-1:0] dwell_q;
  logic [ FailW-1:0] fail_q;
  logic [ FreqW-2:0] grid_mag_q;
  logic              grid_neg_q;
  logic [DwellW-1:0] dwell_last;
  logic              fail_half;
  logic [ FailW-1:0] fail_word;
  logic [ FailW-1:0] fail_add;
  logic              fail_over;
  logic [   FailW:0] fail_sum;
  logic [ FailW-1:0] fail_next;
  logic              dwell_done;
  logic [ FreqW-2:0] grid_next_mag;
  logic              grid_next_neg;
  logic              search_load;

  always_comb begin
    dwell_last = (ctrl_i.search_dwell == '0) ? '0 : ctrl_i.search_dwell - 1'b1;
    dwell_done = (dwell_q >= dwell_last);

    fail_half = dwell_q >= (ctrl_i.search_dwell >> 1);
    fail_word = valid_s9_q ? FailW'(fail_count_q) : FailW'(P);
    fail_add = fail_half ? fail_word : '0;
    fail_sum = {1'b0, fail_q} + {1'b0, fail_add};
    fail_next = fail_sum[FailW] ? '1 : fail_sum[FailW-1:0];

    // The limit is below the saturated count, so the lock test can use the
    // unsaturated sum. Both outcomes are formed beside the dwell compares.
    fail_over = fail_half ?
        ({1'b0, fail_q} + {1'b0, fail_word}) > (FailW + 1)'(ctrl_i.lock_limit) :
        fail_q > FailW'(ctrl_i.lock_limit);

    grid_next_mag = grid_mag_q;
    grid_next_neg = 1'b0;
    if (grid_mag_q == '0) begin
      grid_next_mag = (FreqW - 1)'(ctrl_i.search_step);
    end else if (!grid_neg_q) begin
      grid_next_neg = 1'b1;
    end else if (grid_mag_q + FreqW'(ctrl_i.search_step) > FreqW'(FreqMax)) begin
      grid_next_mag = '0;
    end else begin
      grid_next_mag = grid_mag_q + (FreqW - 1)'(ctrl_i.search_step);
    end

    search_load = 1'b0;
    if (ctrl_i.search && !search_active_q) begin
      search_load = 1'b1;
    end else if (ctrl_i.search && !search_locked_q && dwell_done && fail_over) begin
      search_load = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      search_active_q <= 1'b0;
      search_locked_q <= 1'b0;
      dwell_q         <= '0;
      fail_q          <= '0;
      grid_mag_q      <= '0;
      grid_neg_q      <= 1'b0;
    end else if (!dp_rst_ni || !ctrl_i.search) begin
      search_active_q <= 1'b0;
      search_locked_q <= 1'b0;
      dwell_q         <= '0;
      fail_q          <= '0;
      grid_mag_q      <= '0;
      grid_neg_q      <= 1'b0;
    end else if (!search_active_q) begin
      search_active_q <= 1'b1;
      dwell_q         <= '0;
      fail_q          <= '0;
      grid_mag_q      <= '0;
      grid_neg_q      <= 1'b0;
    end else if (!search_locked_q) begin
      if (dwell_done) begin
        dwell_q <= '0;
        fail_q  <= '0;
        if (!fail_over) begin
          search_locked_q <= 1'b1;
        end else begin
          grid_mag_q <= grid_next_mag;
          grid_neg_q <= grid_next_neg;
        end
      end else begin
        dwell_q <= dwell_q + 1'b1;
        fail_q  <= fail_next;
      end
    end
  end

  // PHASE AND FREQUENCY ACCUMULATORS (EDGE 10)
  function automatic logic signed [FreqW-1:0] clamp_freq(logic signed [NRX_CDR_REG_W-1:0] value);
    if (value > NRX_CDR_REG_W'(FreqMax)) return FreqW'(FreqMax);
    if (value < -NRX_CDR_REG_W'(FreqMax)) return -FreqW'(FreqMax);
    return FreqW'(value);
  endfunction

  // The code moves by at most 4, so a crossing of 63 and 0 shows in the two
  // codes alone.
  function automatic nrx_wrap_t code_wrap(logic [NRX_CODE_W-1:0] code_new,
                                          logic [NRX_CODE_W-1:0] code_old);
    nrx_wrap_t             wrap;
    logic [NRX_CODE_W-1:0] step;
    logic                  carry;
    logic                  borrow;
    step = code_new - code_old;
    carry = (step >= 6'd1) && (step <= 6'd4) && (code_new < code_old);
    borrow = (step >= 6'd60) && (code_new > code_old);
    wrap = '0;
    wrap.event_valid = carry || borrow;
    wrap.repeat_dir = !borrow;
    return wrap;
  endfunction

  logic        [    PhaseW-1:0] phase_q;
  logic        [NRX_CODE_W-1:0] code_q;
  term_t                        held_q;  // direct term within the code
  logic signed [     FreqW-1:0] freq_q;
  logic        [NRX_CODE_W-1:0] code_distance;
  logic signed [NRX_CODE_W-1:0] distance;
  logic signed [           3:0] manual_step;
  logic        [    PhaseW-1:0] phase_loop;
  logic        [    PhaseW-1:0] phase_manual;
  logic        [NRX_CODE_W-1:0] code_loop;
  logic        [NRX_CODE_W-1:0] code_manual;
  logic        [NRX_CODE_W-1:0] code_hold;
  nrx_wrap_t                    wrap_loop;
  nrx_wrap_t                    wrap_manual;
  term_t                        held_next;
  logic        [    PhaseW-1:0] phase_next;
  logic        [NRX_CODE_W-1:0] code_next;
  logic signed [  FreqSumW-1:0] freq_sum;
  logic signed [     FreqW-1:0] freq_next;
  logic signed [     FreqW-1:0] freq_write_next;
  logic signed [     FreqW-1:0] grid_next;
  logic        [     FreqW-1:0] grid_step_sum;
  logic signed [     FreqW-1:0] freq_hold_next;
  nrx_wrap_t                    wrap_next;
  nrx_wrap_t                    wrap_q;

  always_comb begin
    code_distance = ctrl_i.manual_code - code_q;
    distance = $signed(code_distance);
    if (distance > 6'sd4) begin
      manual_step = 4'sd4;
    end else if (distance < -6'sd4) begin
      manual_step = -4'sd4;
    end else begin
      manual_step = 4'(distance);
    end

    // Every sum is modulo 2^PhaseW, and each code sum is formed beside its
    // phase sum rather than from it. The loop and manual results are both
    // formed and the mode selects at the end, because the sequencer derives
    // it from its state. In manual mode the direct term moves into the phase,
    // so the code steps by the manual step alone.
    phase_loop = phase_q + PhaseW'(prop_q) + PhaseW'(freq_q);
    code_loop = NRX_CODE_W'((phase_q + PhaseW'(prop_q) + PhaseW'(freq_q) + PhaseW'(direct_q)) >>
                            FracW);
    phase_manual = phase_q + (PhaseW'(manual_step) << FracW) + PhaseW'(held_q);
    code_manual = NRX_CODE_W'(phase_manual >> FracW);
    wrap_loop = code_wrap(code_loop, code_q);
    wrap_manual = code_wrap(code_manual, code_q);

    // Under the datapath reset the code reloads the value it holds from the
    // phase and the held term, so the three registers cannot drift apart from
    // any start state, which the step proof needs.
    code_hold = NRX_CODE_W'((phase_q + PhaseW'(held_q)) >> FracW);

    if (!dp_rst_ni) begin
      phase_next = phase_q;
      code_next  = code_hold;
      held_next  = held_q;
      wrap_next  = '0;
    end else if (ctrl_i.manual) begin
      phase_next = phase_manual;
      code_next  = code_manual;
      held_next  = '0;
      wrap_next  = wrap_manual;
    end else begin
      phase_next = phase_loop;
      code_next  = code_loop;
      held_next  = direct_q;
      wrap_next  = wrap_loop;
    end

    // Grid values pass through the same clamp as a register write, so the
    // frequency stays in range from any search state. Every candidate is
    // clamped before the choice, so the late search decision only selects.
    freq_write_next = clamp_freq($signed(ctrl_i.freq_value));
    // The next grid point, clamped case by case: a first step is below the
    // limit, and a step up is taken only when it stays within it, so only
    // the flipped point needs the clamp, and that from the register alone.
    grid_step_sum = {1'b0, grid_mag_q} + FreqW'(ctrl_i.search_step);
    if (!search_active_q) begin
      grid_next = '0;
    end else if (grid_mag_q == '0) begin
      grid_next = FreqW'(ctrl_i.search_step);
    end else if (!grid_neg_q) begin
      grid_next = clamp_freq(-NRX_CDR_REG_W'(grid_mag_q));
    end else if (grid_step_sum > FreqW'(FreqMax)) begin
      grid_next = '0;
    end else begin
      grid_next = grid_step_sum;
    end

    freq_sum = FreqSumW'(freq_q) + FreqSumW'(integ_q) + FreqSumW'(integ_round_q);
    if (ctrl_i.search) begin
      freq_hold_next = freq_q;
    end else if (freq_sum > FreqSumW'(FreqMax)) begin
      freq_hold_next = FreqW'(FreqMax);
    end else if (freq_sum < -FreqSumW'(FreqMax)) begin
      freq_hold_next = -FreqW'(FreqMax);
    end else begin
      freq_hold_next = FreqW'(freq_sum);
    end

    if (ctrl_i.freq_write) begin
      freq_next = freq_write_next;
    end else if (ctrl_i.search && search_load) begin
      freq_next = grid_next;
    end else begin
      freq_next = freq_hold_next;
    end
  end

  // The accumulators and the code are reset by the port reset only; the
  // datapath reset holds them so that it never steps the code.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      phase_q <= '0;
      code_q  <= '0;
      held_q  <= '0;
      freq_q  <= '0;
      wrap_q  <= '0;
    end else if (!dp_rst_ni) begin
      code_q <= code_next;
      wrap_q <= '0;
    end else begin
      phase_q <= phase_next;
      code_q  <= code_next;
      held_q  <= held_next;
      freq_q  <= freq_next;
      wrap_q  <= wrap_next;
    end
  end

  // OUTPUTS
  nrx_cdr_stat_t stat;

  always_comb begin
    stat               = '0;
    stat.code          = code_q;
    stat.phase         = NRX_CDR_REG_W'(phase_q);
    stat.freq          = NRX_CDR_REG_W'(freq_q);
    stat.wrap          = wrap_q.event_valid;
    stat.low_density   = low_density_q;
    stat.search_locked = search_locked_q;
  end

  assign code_o = code_q;
  assign wrap_o = wrap_q;
  assign stat_o = stat;

  // ASSERTIONS
`ifndef SYNTHESIS
  function automatic logic step_within(logic [NRX_CODE_W-1:0] current,
                                       logic [NRX_CODE_W-1:0] previous);
    logic [NRX_CODE_W-1:0] step;
    step = current - previous;
    return (step <= 6'd4) || (step >= 6'd60);
  endfunction

  function automatic logic crossed(logic [NRX_CODE_W-1:0] current, logic [NRX_CODE_W-1:0] previous);
    logic [NRX_CODE_W-1:0] step;
    step = current - previous;
    return ((step >= 6'd1) && (step <= 6'd4) && (current < previous)) ||
        ((step >= 6'd60) && (current > previous));
  endfunction

  step_limit_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $past(
      rst_ni
  ) |-> step_within(
      code_o, $past(code_o)
  ));

  freq_range_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (freq_q <= FreqW'(FreqMax)) && (freq_q >= -FreqW'(FreqMax)));

  wrap_iff_crossing_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $past(
      rst_ni
  ) |-> (wrap_o.event_valid == crossed(
      code_o, $past(code_o)
  )));

  wrap_direction_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      wrap_o.event_valid |-> (wrap_o.repeat_dir == (code_o < $past(
      code_o
  ))));

  code_sum_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      code_q == NRX_CODE_W'((phase_q + PhaseW'(held_q)) >> FracW));

  dp_reset_hold_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !dp_rst_ni |=> $stable(
      code_o
  ) && !wrap_o.event_valid);
`endif

endmodule
