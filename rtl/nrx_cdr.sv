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
  localparam int unsigned Group = (P < 16) ? P : 16;
  localparam int unsigned Groups = P / Group;
  localparam int unsigned RefW = NRX_THR_W;
  localparam int unsigned TermW = NRX_Y_W + RefW + 1;
  localparam int unsigned SumW = TermW + $clog2(P);
  localparam int unsigned WeightW = NRX_Y_W + 1;
  localparam int unsigned MultipleW = RefW + 1;
  localparam int unsigned Digits = (WeightW + 1) / 2;  // radix-4 digits of a weight
  localparam int unsigned TermRows = Digits + 1;  // digit rows and their negation bits
  localparam int unsigned GroupRows = (Group + 1) * TermRows + 1;  // and the bias row
  localparam int unsigned WorkRows = 3 * ((GroupRows + 2) / 3);
  localparam int unsigned CountW = $clog2(P + 1);
  localparam int unsigned FracW = NRX_CDR_FRAC_W;
  localparam int unsigned PhaseW = NRX_CODE_W + FracW;
  localparam int signed FreqMax = 161061;  // floor(2.4576 * 2^16), 300 ppm
  localparam int signed MaxStep = 4;
  localparam int signed PropMax = MaxStep * (2 ** FracW) - FreqMax;
  localparam int unsigned FreqW = $clog2(FreqMax + 1) + 1;
  localparam int unsigned PropW = $clog2(PropMax + 1) + 1;
  localparam int unsigned LimitW = PropW + 16;  // a limit shifted by the largest kp
  localparam int unsigned IncW = $clog2(MaxStep * (2 ** FracW)) + 2;
  localparam int unsigned PhaseSumW = PhaseW + 2;
  localparam int unsigned FreqSumW = SumW + 2;
  localparam int unsigned FailW = 24;
  localparam int unsigned DwellW = 16;

  typedef logic signed [RefW-1:0] ref_t;
  typedef logic signed [NRX_Y_W-1:0] y_t;
  typedef logic signed [WeightW-1:0] weight_t;
  typedef logic signed [MultipleW-1:0] multiple_t;
  typedef logic [SumW-1:0] row_t;
  typedef row_t [TermRows-1:0] term_rows_t;
  typedef row_t [GroupRows-1:0] group_rows_t;
  typedef row_t [WorkRows-1:0] work_rows_t;
  typedef row_t [1:0] row_pair_t;
  typedef logic [NRX_SYM_W-1:0] sym_t;
  typedef logic signed [LimitW-1:0] limit_t;
  typedef logic [NRX_LEVELS-1:0][NRX_LEVELS-1:0][RefW-1:0] ref_table_t;

  // CARRY-SAVE ARITHMETIC
  // Every row is taken modulo 2^SumW. S fits in SumW bits, so the sum of the
  // rows of all groups is S exactly.
  function automatic int unsigned compress_levels(int unsigned rows);
    int unsigned count;
    int unsigned levels;
    count  = rows;
    levels = 0;
    while (count > 2) begin
      count  = 2 * (count / 3) + count % 3;
      levels = levels + 1;
    end
    return levels;
  endfunction

  localparam int unsigned CompressLevels = compress_levels(GroupRows);

  // Each digit row holds its multiple with the sign bit inverted, which adds
  // 2^(MultipleW-1) at the row's place. The bias row of a group takes these
  // back, so no row needs a sign extension.
  function automatic row_t digit_bias();
    row_t bias;
    bias = '0;
    for (int i = 0; i < Digits; i++) begin
      bias = bias + (row_t'(1) << (MultipleW - 1 + 2 * i));
    end
    return bias;
  endfunction

  localparam row_t DigitBias = digit_bias();
  localparam row_t FirstBias = row_t'(0) - row_t'(Group + 1) * DigitBias;  // with the boundary
  localparam row_t GroupBias = row_t'(0) - row_t'(Group) * DigitBias;

  // Radix-4 digits of the early weight choose the multiples of the late
  // reference.
  function automatic term_rows_t booth_rows(weight_t factor, ref_t reference);
    logic       [2*Digits:0] bits;
    multiple_t               single;
    multiple_t               double;
    multiple_t               multiple;
    logic       [       2:0] triple;
    term_rows_t              rows;
    bits   = {{(2 * Digits - WeightW) {factor[WeightW-1]}}, factor, 1'b0};
    single = multiple_t'(reference);
    double = single <<< 1;
    rows   = '0;
    for (int i = 0; i < Digits; i++) begin
      triple = bits[2*i+:3];
      case (triple)
        3'b001, 3'b010: multiple = single;
        3'b011: multiple = double;
        3'b100: multiple = ~double;
        3'b101, 3'b110: multiple = ~single;
        default: multiple = '0;
      endcase
      rows[i] = row_t'({~multiple[MultipleW-1], multiple[MultipleW-2:0]}) << (2 * i);
      rows[Digits][2*i] = triple[2] && !(triple[1] && triple[0]);
    end
    return rows;
  endfunction

  // Wallace reduction by full adders to a sum and a carry row
  function automatic row_pair_t compress(work_rows_t rows, int unsigned rows_in);
    work_rows_t  work;
    work_rows_t  next;
    int unsigned count;
    int unsigned next_count;
    work  = rows;
    count = rows_in;

    for (int level = 0; level < CompressLevels; level++) begin
      next       = '0;
      next_count = 0;
      for (int t = 0; t < WorkRows / 3; t++) begin
        if (3 * t + 2 < count) begin
          next[2*t] = work[3*t] ^ work[3*t+1] ^ work[3*t+2];
          next[2*t+1] = ((work[3*t] & work[3*t+1]) | (work[3*t] & work[3*t+2]) |
                         (work[3*t+1] & work[3*t+2])) << 1;
          next_count = next_count + 2;
        end else if (3 * t < count) begin
          next[2*t]   = work[3*t];
          next[2*t+1] = work[3*t+1];
          next_count  = next_count + count - 3 * t;
        end
      end
      work  = next;
      count = next_count;
    end
    return {work[1], work[0]};
  endfunction

  // The flags and the other level tables are not used here.
  logic unused_inputs;

  assign unused_inputs = ^{dec_i.flag, table_i.level, table_i.target, table_i.threshold,
                           table_i.spec_threshold};

  // Y AND TABLE DELAY (EDGES 6, 7)
  logic       [P-1:0][NRX_Y_W-1:0] y_d1_q;
  logic       [P-1:0][NRX_Y_W-1:0] y_d2_q;
  logic                            y_valid_d1_q;
  logic                            y_valid_d2_q;
  ref_table_t                      ref_d1_q;
  ref_table_t                      ref_d2_q;

  always_ff @(posedge clk_i) begin
    y_d1_q   <= y_i.sample;
    y_d2_q   <= y_d1_q;
    ref_d1_q <= table_i.reference;
    ref_d2_q <= ref_d1_q;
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
  // The detector sum is regrouped by reference: r(k) is weighed by
  // y(k+1) - y(k-1), and r(P-1) by -y(P-2), which leaves a single product per
  // slot behind the decisions. Slot 0 holds y(1) only, because whether y(-1)
  // counts is known at edge 8.
  weight_t weight_q[P];

  always_ff @(posedge clk_i) begin
    for (int k = 0; k < P; k++) begin
      if (k == 0) begin
        weight_q[k] <= weight_t'(y_t'(y_d1_q[k+1]));
      end else if (k == P - 1) begin
        weight_q[k] <= -weight_t'(y_t'(y_d1_q[k-1]));
      end else begin
        weight_q[k] <= weight_t'(y_t'(y_d1_q[k+1])) - weight_t'(y_t'(y_d1_q[k-1]));
      end
    end
  end

  // DETECTOR ROWS (EDGE 8)
  logic                     last_valid_q;
  y_t                       last_y_q;
  ref_t                     last_ref_q;
  sym_t                     last_sym_q;  // last decision of the previous valid word
  logic                     word_valid;
  y_t                       y_cur                                                   [     P];
  ref_t                     ref_cur                                                 [     P];
  weight_t                  weight                                                  [     P];
  weight_t                  boundary_weight;
  group_rows_t              group_rows                                              [Groups];
  row_pair_t                group_pair                                              [Groups];
  logic        [     P-1:0] toggle;
  logic        [     P-1:0] slicer_fail;
  logic        [CountW-1:0] toggles;
  row_pair_t                group_q                                                 [Groups];
  logic        [CountW-1:0] toggles_q;
  logic        [     P-1:0] slicer_fail_q;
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
      toggle[k] = (dec_i.symbol[k] != sym_before) && ((k != 0) || last_valid_q);

      slicer_error = (RefW + 1)'(y_cur[k]) - (RefW + 1)'(ref_cur[k]);
      error_mag = slicer_error[RefW] ? $unsigned(-slicer_error) : $unsigned(slicer_error);
      slicer_fail[k] = error_mag > (RefW + 1)'(ctrl_i.lock_error);
    end

    // A word after an invalid one has e(0) = 0: y(-1) and the boundary
    // product y(0) * r(-1) both drop out.
    for (int k = 0; k < P; k++) begin
      weight[k] = weight_q[k];
    end
    if (last_valid_q) begin
      weight[0] = weight_q[0] - weight_t'(last_y_q);
      boundary_weight = weight_t'(y_cur[0]);
    end else begin
      boundary_weight = '0;
    end

    for (int g = 0; g < Groups; g++) begin
      group_rows[g] = '0;
      for (int k = 0; k < Group; k++) begin
        group_rows[g][k*TermRows+:TermRows] = booth_rows(weight[g*Group+k], ref_cur[g*Group+k]);
      end
      if (g == 0) begin
        group_rows[g][Group*TermRows+:TermRows] = booth_rows(boundary_weight, last_ref_q);
        group_rows[g][GroupRows-1] = FirstBias;
      end else begin
        group_rows[g][GroupRows-1] = GroupBias;
      end
      group_pair[g] = compress(work_rows_t'(group_rows[g]), GroupRows);
    end

    toggles = '0;
    for (int k = 0; k < P; k++) begin
      toggles = toggles + CountW'(toggle[k]);
    end
  end

  always_ff @(posedge clk_i) begin
    group_q       <= group_pair;
    toggles_q     <= toggles;
    slicer_fail_q <= slicer_fail;
    last_y_q      <= y_cur[P-1];
    last_ref_q    <= ref_cur[P-1];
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
  work_rows_t               detector_rows;
  row_pair_t                detector_pair;
  logic signed [  SumW-1:0] detector_sum;
  logic signed [  SumW-1:0] gated_sum;
  logic signed [ PropW-1:0] prop_shifted;
  limit_t                   upper_limit;
  limit_t                   lower_limit;
  logic signed [    SumW:0] integ_twice;
  logic signed [  SumW-1:0] integ_floor;
  logic                     integ_round;
  logic signed [ PropW-1:0] prop;
  logic        [CountW-1:0] fail_count;
  logic        [       3:0] kp;
  logic        [       3:0] ki;
  logic                     low_density;
  logic                     gate;
  logic signed [ PropW-1:0] prop_q;
  logic signed [  SumW-1:0] integ_q;
  logic                     integ_round_q;  // carry into the frequency sum
  logic        [CountW-1:0] fail_count_q;
  logic                     valid_s9_q;
  logic                     low_density_q;

  always_comb begin
    detector_rows = '0;
    for (int g = 0; g < Groups; g++) begin
      detector_rows[2*g]   = group_q[g][0];
      detector_rows[2*g+1] = group_q[g][1];
    end
    detector_pair = compress(detector_rows, 2 * Groups);
    detector_sum = $signed(detector_pair[0] + detector_pair[1]);

    fail_count = '0;
    for (int k = 0; k < P; k++) begin
      fail_count = fail_count + CountW'(slicer_fail_q[k]);
    end

    kp = ctrl_i.fast ? ctrl_i.kp_fast : ctrl_i.kp_slow;
    ki = ctrl_i.fast ? ctrl_i.ki_fast : ctrl_i.ki_slow;
    low_density = valid_s8_q && (9'(toggles_q) < 9'(ctrl_i.density_floor));
    gate = !valid_s8_q || low_density || ctrl_i.freeze || ctrl_i.manual;
    gated_sum = gate ? '0 : detector_sum;

    // The clamp compares the unshifted sum with limits shifted by kp, which
    // is the same test because the shift rounds down: floor(S / 2^kp) passes
    // PropMax exactly when S >= (PropMax + 1) * 2^kp. It runs beside the shift.
    upper_limit = (limit_t'(PropMax) + limit_t'(1)) <<< kp;
    lower_limit = -(limit_t'(PropMax) <<< kp);
    prop_shifted = PropW'(gated_sum >>> kp);
    if (!gate && (limit_t'(detector_sum) >= upper_limit)) begin
      prop = PropW'(PropMax);
    end else if (!gate && (limit_t'(detector_sum) < lower_limit)) begin
      prop = -PropW'(PropMax);
    end else begin
      prop = prop_shifted;
    end

    // Round half up. The bit below the shift point is kept apart and enters
    // the frequency sum as its carry, so no add sits ahead of the shift. With
    // a zero ki the appended zero is that bit. Kept out of a conditional with
    // an unsigned zero, which would turn the arithmetic shift into a logical
    // one.
    integ_twice = $signed({gated_sum, 1'b0}) >>> ki;
    integ_floor = integ_twice[SumW:1];
    integ_round = integ_twice[0];
    if (!ctrl_i.integral_en || ctrl_i.search) begin
      integ_floor = '0;
      integ_round = 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    prop_q        <= prop;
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

  logic        [    PhaseW-1:0] phase_q;
  logic signed [     FreqW-1:0] freq_q;
  logic        [NRX_CODE_W-1:0] code_distance;
  logic signed [NRX_CODE_W-1:0] distance;
  logic signed [           3:0] manual_step;
  logic signed [      IncW-1:0] increment;
  logic signed [ PhaseSumW-1:0] phase_sum;
  logic signed [  FreqSumW-1:0] freq_sum;
  logic signed [     FreqW-1:0] freq_next;
  logic signed [     FreqW-1:0] freq_write_next;
  logic signed [     FreqW-1:0] grid_next;
  logic        [     FreqW-1:0] grid_step_sum;
  logic signed [     FreqW-1:0] freq_hold_next;
  nrx_wrap_t                    wrap_next;
  nrx_wrap_t                    wrap_q;

  always_comb begin
    code_distance = ctrl_i.manual_code - phase_q[PhaseW-1-:NRX_CODE_W];
    distance = $signed(code_distance);
    if (distance > 6'sd4) begin
      manual_step = 4'sd4;
    end else if (distance < -6'sd4) begin
      manual_step = -4'sd4;
    end else begin
      manual_step = 4'(distance);
    end

    if (ctrl_i.manual) begin
      increment = IncW'(manual_step) <<< FracW;
    end else begin
      increment = IncW'(prop_q) + IncW'(freq_q);
    end

    phase_sum = $signed({2'b00, phase_q}) + PhaseSumW'(increment);
    wrap_next.event_valid = phase_sum[PhaseSumW-1] || phase_sum[PhaseSumW-2];
    wrap_next.repeat_dir = !phase_sum[PhaseSumW-1];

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
      freq_q  <= '0;
      wrap_q  <= '0;
    end else if (!dp_rst_ni) begin
      wrap_q <= '0;
    end else begin
      phase_q <= phase_sum[PhaseW-1:0];
      freq_q  <= freq_next;
      wrap_q  <= wrap_next;
    end
  end

  // OUTPUTS
  nrx_cdr_stat_t stat;

  always_comb begin
    stat               = '0;
    stat.code          = phase_q[PhaseW-1-:NRX_CODE_W];
    stat.phase         = NRX_CDR_REG_W'(phase_q);
    stat.freq          = NRX_CDR_REG_W'(freq_q);
    stat.wrap          = wrap_q.event_valid;
    stat.low_density   = low_density_q;
    stat.search_locked = search_locked_q;
  end

  assign code_o = phase_q[PhaseW-1-:NRX_CODE_W];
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

  dp_reset_hold_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !dp_rst_ni |=> $stable(
      code_o
  ) && !wrap_o.event_valid);
`endif

endmodule
