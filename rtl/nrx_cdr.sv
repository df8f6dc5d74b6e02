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
  localparam int unsigned Group = (P < 8) ? P : 8;
  localparam int unsigned Groups = P / Group;
  localparam int unsigned RefW = NRX_THR_W;
  localparam int unsigned TermW = NRX_Y_W + RefW + 1;
  localparam int unsigned GroupW = TermW + $clog2(Group);
  localparam int unsigned SumW = TermW + $clog2(P);
  localparam int unsigned CountW = $clog2(P + 1);
  localparam int unsigned FracW = NRX_CDR_FRAC_W;
  localparam int unsigned PhaseW = NRX_CODE_W + FracW;
  localparam int signed FreqMax = 161061;  // floor(2.4576 * 2^16), 300 ppm
  localparam int signed MaxStep = 4;
  localparam int signed PropMax = MaxStep * (2 ** FracW) - FreqMax;
  localparam int unsigned FreqW = $clog2(FreqMax + 1) + 1;
  localparam int unsigned PropW = $clog2(PropMax + 1) + 1;
  localparam int unsigned IncW = $clog2(MaxStep * (2 ** FracW)) + 2;
  localparam int unsigned PhaseSumW = PhaseW + 2;
  localparam int unsigned FreqSumW = SumW + 2;
  localparam int unsigned FailW = 24;
  localparam int unsigned DwellW = 16;

  typedef logic signed [RefW-1:0] ref_t;
  typedef logic signed [NRX_Y_W-1:0] y_t;
  typedef logic signed [TermW-1:0] term_t;
  typedef logic signed [GroupW-1:0] group_t;
  typedef logic [NRX_SYM_W-1:0] sym_t;
  typedef logic [NRX_LEVELS-1:0][NRX_LEVELS-1:0][RefW-1:0] ref_table_t;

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

  // DETECTOR TERMS (EDGE 8)
  logic                last_valid_q;
  y_t                  last_y_q;
  ref_t                last_ref_q;
  sym_t                last_sym_q;  // last decision of the previous valid word
  logic                word_valid;
  y_t                  y_cur                                                   [     P];
  y_t                  y_prev                                                  [     P];
  ref_t                ref_cur                                                 [     P];
  ref_t                ref_prev                                                [     P];
  term_t               term                                                    [     P];
  logic   [     P-1:0] toggle;
  logic   [     P-1:0] slicer_fail;
  group_t              group_sum                                               [Groups];
  logic   [CountW-1:0] toggles;
  group_t              group_q                                                 [Groups];
  logic   [CountW-1:0] toggles_q;
  logic   [     P-1:0] slicer_fail_q;
  logic                valid_s8_q;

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

    for (int k = 0; k < P; k++) begin
      y_prev[k]   = (k == 0) ? last_y_q : y_cur[k-1];
      ref_prev[k] = (k == 0) ? last_ref_q : ref_cur[k-1];
      if (k == 0 && !last_valid_q) begin
        term[k] = '0;
      end else begin
        term[k] = TermW'(y_cur[k] * ref_prev[k]) - TermW'(y_prev[k] * ref_cur[k]);
      end
    end

    for (int g = 0; g < Groups; g++) begin
      group_sum[g] = '0;
      for (int k = 0; k < Group; k++) begin
        group_sum[g] = group_sum[g] + GroupW'(term[g*Group+k]);
      end
    end

    toggles = '0;
    for (int k = 0; k < P; k++) begin
      toggles = toggles + CountW'(toggle[k]);
    end
  end

  always_ff @(posedge clk_i) begin
    group_q       <= group_sum;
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
  logic signed [  SumW-1:0] detector_sum;
  logic signed [  SumW-1:0] gated_sum;
  logic signed [  SumW-1:0] prop_shifted;
  logic signed [  SumW-1:0] integ_shifted;
  logic signed [ PropW-1:0] prop;
  logic        [CountW-1:0] fail_count;
  logic        [       3:0] kp;
  logic        [       3:0] ki;
  logic                     low_density;
  logic                     gate;
  logic signed [ PropW-1:0] prop_q;
  logic signed [  SumW-1:0] integ_q;
  logic        [CountW-1:0] fail_count_q;
  logic                     valid_s9_q;
  logic                     low_density_q;

  always_comb begin
    detector_sum = '0;
    for (int g = 0; g < Groups; g++) begin
      detector_sum = detector_sum + SumW'(group_q[g]);
    end

    fail_count = '0;
    for (int k = 0; k < P; k++) begin
      fail_count = fail_count + CountW'(slicer_fail_q[k]);
    end

    kp = ctrl_i.fast ? ctrl_i.kp_fast : ctrl_i.kp_slow;
    ki = ctrl_i.fast ? ctrl_i.ki_fast : ctrl_i.ki_slow;
    low_density = valid_s8_q && (9'(toggles_q) < 9'(ctrl_i.density_floor));
    gate = !valid_s8_q || low_density || ctrl_i.freeze || ctrl_i.manual;
    gated_sum = gate ? '0 : detector_sum;

    prop_shifted = gated_sum >>> kp;
    if (prop_shifted > SumW'(PropMax)) begin
      prop = PropW'(PropMax);
    end else if (prop_shifted < -SumW'(PropMax)) begin
      prop = -PropW'(PropMax);
    end else begin
      prop = PropW'(prop_shifted);
    end

    // Kept out of a conditional with an unsigned zero, which would turn the
    // arithmetic shift into a logical one.
    integ_shifted = gated_sum >>> ki;
    if (!ctrl_i.integral_en || ctrl_i.search) begin
      integ_shifted = '0;
    end
  end

  always_ff @(posedge clk_i) begin
    prop_q       <= prop;
    integ_q      <= integ_shifted;
    fail_count_q <= fail_count;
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
  logic                     search_active_q;
  logic                     search_locked_q;
  logic        [DwellW-1:0] dwell_q;
  logic        [ FailW-1:0] fail_q;
  logic        [ FreqW-2:0] grid_mag_q;
  logic                     grid_neg_q;
  logic        [DwellW-1:0] dwell_last;
  logic        [ FailW-1:0] fail_add;
  logic        [   FailW:0] fail_sum;
  logic        [ FailW-1:0] fail_next;
  logic                     dwell_done;
  logic        [ FreqW-1:0] grid_next_mag;
  logic                     grid_next_neg;
  logic signed [ FreqW-1:0] grid_value;
  logic                     search_load;

  always_comb begin
    dwell_last = (ctrl_i.search_dwell == '0) ? '0 : ctrl_i.search_dwell - 1'b1;
    dwell_done = (dwell_q >= dwell_last);

    fail_add   = '0;
    if (dwell_q >= (ctrl_i.search_dwell >> 1)) begin
      fail_add = valid_s9_q ? FailW'(fail_count_q) : FailW'(P);
    end
    fail_sum = {1'b0, fail_q} + {1'b0, fail_add};
    fail_next = fail_sum[FailW] ? '1 : fail_sum[FailW-1:0];

    grid_next_mag = {1'b0, grid_mag_q};
    grid_next_neg = 1'b0;
    if (grid_mag_q == '0) begin
      grid_next_mag = FreqW'(ctrl_i.search_step);
    end else if (!grid_neg_q) begin
      grid_next_neg = 1'b1;
    end else if (grid_mag_q + FreqW'(ctrl_i.search_step) > FreqW'(FreqMax)) begin
      grid_next_mag = '0;
    end else begin
      grid_next_mag = grid_mag_q + FreqW'(ctrl_i.search_step);
    end
    grid_value  = grid_next_neg ? -$signed(grid_next_mag) : $signed(grid_next_mag);

    search_load = 1'b0;
    if (ctrl_i.search && !search_active_q) begin
      search_load = 1'b1;
    end else if (ctrl_i.search && !search_locked_q && dwell_done &&
                 (fail_next > FailW'(ctrl_i.lock_limit))) begin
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
        if (fail_next <= FailW'(ctrl_i.lock_limit)) begin
          search_locked_q <= 1'b1;
        end else begin
          grid_mag_q <= grid_next_mag[FreqW-2:0];
          grid_neg_q <= grid_next_neg;
        end
      end else begin
        dwell_q <= dwell_q + 1'b1;
        fail_q  <= fail_next;
      end
    end
  end

  // PHASE AND FREQUENCY ACCUMULATORS (EDGE 10)
  logic        [       PhaseW-1:0] phase_q;
  logic signed [        FreqW-1:0] freq_q;
  logic        [   NRX_CODE_W-1:0] code_distance;
  logic signed [   NRX_CODE_W-1:0] distance;
  logic signed [              3:0] manual_step;
  logic signed [         IncW-1:0] increment;
  logic signed [    PhaseSumW-1:0] phase_sum;
  logic signed [     FreqSumW-1:0] freq_sum;
  logic signed [        FreqW-1:0] freq_next;
  logic                            freq_load;
  logic signed [NRX_CDR_REG_W-1:0] freq_load_value;
  nrx_wrap_t                       wrap_next;
  nrx_wrap_t                       wrap_q;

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
    // frequency stays in range from any search state.
    freq_sum = FreqSumW'(freq_q) + FreqSumW'(integ_q);
    freq_load = ctrl_i.freq_write || (ctrl_i.search && search_load);
    if (ctrl_i.freq_write) begin
      freq_load_value = $signed(ctrl_i.freq_value);
    end else if (search_active_q) begin
      freq_load_value = NRX_CDR_REG_W'(grid_value);
    end else begin
      freq_load_value = '0;
    end

    if (freq_load) begin
      if (freq_load_value > NRX_CDR_REG_W'(FreqMax)) begin
        freq_next = FreqW'(FreqMax);
      end else if (freq_load_value < -NRX_CDR_REG_W'(FreqMax)) begin
        freq_next = -FreqW'(FreqMax);
      end else begin
        freq_next = FreqW'(freq_load_value);
      end
    end else if (ctrl_i.search) begin
      freq_next = freq_q;
    end else if (freq_sum > FreqSumW'(FreqMax)) begin
      freq_next = FreqW'(FreqMax);
    end else if (freq_sum < -FreqSumW'(FreqMax)) begin
      freq_next = -FreqW'(FreqMax);
    end else begin
      freq_next = FreqW'(freq_sum);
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
