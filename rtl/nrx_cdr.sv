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
  // Each two groups are joined at edge 8 only where edge 9 reduces many rows
  // (P = 128: 64 rows in 10 adder levels, 48 in 9 when joined). At P = 8
  // edge 9 reduces four rows and has the room that edge 8 lacks.
  localparam bit JoinGroups = Groups >= 16;
  localparam int unsigned Rows8 = JoinGroups ? 3 * Groups / 2 : 2 * Groups;  // rows registered at edge 8
  localparam int unsigned ScaledW = NRX_THR_W + 5;  // reference times 16 + trim
  localparam int unsigned WeightW = NRX_Y_W + 1;
  localparam int unsigned SumW = WeightW + ScaledW + $clog2(P);
  localparam int unsigned CountW = $clog2(P + 1);
  localparam int unsigned FracW = NRX_CDR_FRAC_W;
  localparam int unsigned PhaseW = NRX_CODE_W + FracW;
  localparam int signed FreqMax = nrx_cdr_ppm(P, NRX_CDR_RANGE_PPM);  // 161061 at P = 128
  localparam int unsigned TermMaxW = 16;  // proportional and direct terms, saturated
  // The frequency keeps the width of P = 128 in every configuration, so that
  // a search step written beyond a small clamp cannot wrap the grid sum.
  localparam int unsigned FreqW = $clog2(nrx_cdr_ppm(128, NRX_CDR_RANGE_PPM) + 1) + 1;
  localparam int unsigned IntegW = FreqW + 2;  // beyond twice the frequency range
  localparam int unsigned FreqSumW = IntegW + 1;
  localparam int unsigned FailW = 24;  // search failure counts
  localparam int unsigned SweepStep = NRX_CDR_SWEEP_STEP;
  localparam int unsigned StepMax = 4;  // code steps a word at most
  // The detector sums P slots, so a small word scales every gain by P / 128.
  // Lifting the proportional term by the square root of 128 / P (4 at P = 8)
  // restores the design's damping. The direct term is not lifted, because it
  // passes the noise of a short word straight to the code.
  localparam int unsigned PropLift = $clog2(128 / P) / 2;
  localparam int unsigned WrapHold = 1;  // steps past the wrap before the code wraps back
  localparam int signed FreqRest = nrx_cdr_ppm(P, NRX_CDR_REST_PPM);
  localparam int unsigned HeldW = PhaseW;  // direct term and hold offset, modulo the phase

  typedef logic signed [TermMaxW-1:0] term_t;
  typedef logic signed [IntegW-1:0] integ_t;
  typedef logic signed [HeldW-1:0] held_t;
  typedef logic [4:0][PhaseW-1:0] sum_rows_t;

  // DETECTOR (EDGES 6 TO 8)
  logic [ Rows8-1:0][SumW-1:0] rows8;
  logic [CountW-1:0]           toggles;
  logic [     P-1:0]           slicer_fail;
  logic                        valid_s8;

  nrx_cdr_detector #(
      .CFG       (CFG),
      .y_word_t  (y_word_t),
      .dec_word_t(dec_word_t),
      .SumW      (SumW),
      .Rows      (Rows8),
      .CountW    (CountW)
  ) u_detector (
      .clk_i        (clk_i),
      .dp_rst_ni    (dp_rst_ni),
      .y_i          (y_i),
      .dec_i        (dec_i),
      .table_i      (table_i),
      .ctrl_i       (ctrl_i),
      .rows_o       (rows8),
      .toggles_o    (toggles),
      .slicer_fail_o(slicer_fail),
      .valid_o      (valid_s8)
  );

  // LOOP FILTER (EDGE 9)
  term_t  prop_q;
  term_t  direct_q;
  integ_t integ_q;
  logic   integ_round_q;  // carry into the frequency sum
  logic   valid_s9_q;
  logic   low_density_q;
  logic   live_s9_q;

  nrx_cdr_filter #(
      .SumW    (SumW),
      .Rows    (Rows8),
      .CountW  (CountW),
      .TermW   (TermMaxW),
      .IntegW  (IntegW),
      .PropLift(PropLift)
  ) u_filter (
      .clk_i        (clk_i),
      .dp_rst_ni    (dp_rst_ni),
      .rows_i       (rows8),
      .toggles_i    (toggles),
      .valid_i      (valid_s8),
      .ctrl_i       (ctrl_i),
      .prop_o       (prop_q),
      .direct_o     (direct_q),
      .integ_o      (integ_q),
      .integ_round_o(integ_round_q),
      .valid_o      (valid_s9_q),
      .low_density_o(low_density_q),
      .live_o       (live_s9_q)
  );

  // FREQUENCY SEARCH (EDGE 10)
  logic                     search_load;
  logic                     search_kick;
  logic signed [ FreqW-1:0] grid_next;
  logic                     search_locked_q;
  logic        [ FailW-1:0] search_best_q;
  logic        [CountW-1:0] fail_count;
  logic        [CountW-1:0] fail_word_q;

  nrx_cdr_search #(
      .Par    (P),
      .FreqW  (FreqW),
      .FreqMax(FreqMax),
      .FailW  (FailW),
      .CountW (CountW)
  ) u_search (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .dp_rst_ni   (dp_rst_ni),
      .ctrl_i      (ctrl_i),
      .valid_i     (valid_s9_q),
      .fail_i      (slicer_fail),
      .load_o      (search_load),
      .kick_o      (search_kick),
      .load_value_o(grid_next),
      .locked_o    (search_locked_q),
      .best_o      (search_best_q),
      .fail_count_o(fail_count),
      .fail_word_o (fail_word_q)
  );

  // PHASE LOCK AND TRACKING KICK (EDGE 10)
  logic phase_locked_q;
  logic track_kick;
  logic leaning_q;
  logic over_limit;  // trust set and the word over its failure limit

  assign over_limit = ctrl_i.trust && (9'(fail_count) > 9'(ctrl_i.trust_limit));

  nrx_cdr_lock #(
      .Par       (P),
      .TermW     (TermMaxW),
      .FailCountW(CountW)
  ) u_lock (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .dp_rst_ni(dp_rst_ni),
      .ctrl_i   (ctrl_i),
      .prop_i   (prop_q),
      .live_i   (live_s9_q),
      .fail_i   (fail_word_q),
      .held_i   (over_limit),
      .locked_o (phase_locked_q),
      .kick_o   (track_kick),
      .lean_o   (leaning_q)
  );

  // PHASE AND FREQUENCY ACCUMULATORS (EDGE 10)
  function automatic logic signed [FreqW-1:0] clamp_freq(logic signed [NRX_CDR_REG_W-1:0] value);
    if (value > NRX_CDR_REG_W'(FreqMax)) return FreqW'(FreqMax);
    if (value < -NRX_CDR_REG_W'(FreqMax)) return -FreqW'(FreqMax);
    return FreqW'(value);
  endfunction

  // The code moves by at most 4, so a crossing of 63 and 0 shows in the ends
  // of the range that the two codes sit in. The codes are compared with
  // constants rather than subtracted, because the wrap closes the edge-10
  // path behind the phase sum.
  localparam logic [NRX_CODE_W-1:0] CodeLow = NRX_CODE_W'(StepMax - 1);
  localparam logic [NRX_CODE_W-1:0] CodeHigh = NRX_CODE_W'((1 << NRX_CODE_W) - StepMax);
  localparam logic [NRX_CODE_W-1:0] CodeTop = NRX_CODE_W'((1 << NRX_CODE_W) - 1);
  localparam logic [NRX_CODE_W-1:0] CodeHold = NRX_CODE_W'((1 << NRX_CODE_W) - WrapHold);
  localparam logic [NRX_CODE_W-1:0] CodeRelease = NRX_CODE_W'(WrapHold - 1);

  function automatic nrx_wrap_t code_wrap(logic [NRX_CODE_W-1:0] code_new,
                                          logic [NRX_CODE_W-1:0] code_old);
    nrx_wrap_t wrap;
    logic      carry;
    logic      borrow;
    carry = (code_old >= CodeHigh) && (code_new <= CodeLow);
    borrow = (code_old <= CodeLow) && (code_new >= CodeHigh);
    wrap = '0;
    wrap.event_valid = carry || borrow;
    wrap.repeat_dir = !borrow;
    return wrap;
  endfunction

  logic        [    PhaseW-1:0] phase_q;
  logic        [NRX_CODE_W-1:0] code_q;
  held_t                        held_q;  // direct term and hold offset within the code
  logic signed [     FreqW-1:0] freq_q;
  logic        [NRX_CODE_W-1:0] code_distance;
  logic signed [NRX_CODE_W-1:0] distance;
  logic signed [           3:0] manual_step;
  logic signed [           3:0] slew_step;  // manual step, or a kick's
  logic        [    PhaseW-1:0] slew_freq;  // frequency of a kick
  logic        [    PhaseW-1:0] phase_loop;
  logic        [    PhaseW-1:0] phase_manual;
  logic        [NRX_CODE_W-1:0] code_loop;
  logic        [NRX_CODE_W-1:0] code_manual;
  logic        [NRX_CODE_W-1:0] code_hold;
  nrx_wrap_t                    wrap_loop;
  nrx_wrap_t                    wrap_manual;
  sum_rows_t                    distance_rows;  // terms, then -code_q
  logic        [    PhaseW-1:0] code_sum;  // phase, both terms and the frequency
  logic        [    PhaseW-1:0] code_sum_row;
  logic        [    PhaseW-1:0] code_carry_row;
  logic        [    PhaseW-1:0] distance_sum;  // the same less code_q
  logic        [    PhaseW-1:0] distance_sum_row;
  logic        [    PhaseW-1:0] distance_carry_row;
  logic        [NRX_CODE_W-1:0] code_raw;
  logic signed [NRX_CODE_W-1:0] raw_distance;
  logic        [NRX_CODE_W-1:0] code_up;
  logic        [NRX_CODE_W-1:0] code_down;
  nrx_wrap_t                    wrap_free;
  nrx_wrap_t                    wrap_low;
  nrx_wrap_t                    wrap_high;
  nrx_wrap_t                    wrap_up;
  nrx_wrap_t                    wrap_down;
  logic        [NRX_CODE_W-1:0] held_base;  // integer part of the direct term
  logic        [NRX_CODE_W-1:0] held_low;
  logic        [NRX_CODE_W-1:0] held_high;
  logic        [NRX_CODE_W-1:0] held_up;
  logic        [NRX_CODE_W-1:0] held_down;
  logic        [NRX_CODE_W-1:0] held_loop;
  logic                         within_step;
  logic                         resting;
  logic                         hold_low;
  logic                         hold_high;
  held_t                        held_next;
  logic        [    PhaseW-1:0] phase_next;
  logic        [NRX_CODE_W-1:0] code_next;
  logic                         untrusted;  // integral term of a word with too many failures
  logic signed [  FreqSumW-1:0] freq_sum;
  logic signed [     FreqW-1:0] freq_next;
  logic signed [     FreqW-1:0] freq_write_next;
  logic signed [     FreqW-1:0] freq_hold_next;
  nrx_wrap_t                    wrap_next;
  nrx_wrap_t                    wrap_q;

  // CODE AND DISTANCE SUMS
  // The four terms are reduced by full adders, and the code and its distance
  // from code_q each take one prefix add from there. The distance subtracts
  // code_q in a fifth row rather than after the code is formed.
  assign distance_rows = {
    PhaseW'(-code_q) << FracW, PhaseW'(direct_q), PhaseW'(freq_q), PhaseW'(prop_q), phase_q
  };

  nrx_csa_reduce #(
      .Rows(4),
      .SumW(PhaseW)
  ) u_code_reduce (
      .rows_i (distance_rows[3:0]),
      .sum_o  (code_sum_row),
      .carry_o(code_carry_row)
  );

  nrx_prefix_add #(
      .SumW(PhaseW)
  ) u_code_add (
      .augend_i(code_sum_row),
      .addend_i(code_carry_row),
      .sum_o   (code_sum)
  );

  nrx_csa_reduce #(
      .Rows(5),
      .SumW(PhaseW)
  ) u_distance_reduce (
      .rows_i (distance_rows),
      .sum_o  (distance_sum_row),
      .carry_o(distance_carry_row)
  );

  nrx_prefix_add #(
      .SumW(PhaseW)
  ) u_distance_add (
      .augend_i(distance_sum_row),
      .addend_i(distance_carry_row),
      .sum_o   (distance_sum)
  );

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
    code_raw = NRX_CODE_W'(code_sum >> FracW);
    raw_distance = $signed(NRX_CODE_W'(distance_sum >> FracW));

    // WRAP HYSTERESIS
    // A resting code beside the wrap holds at its side while the loop's code
    // is less than WrapHold steps over it, so that dither at the wrap does not
    // slip on every word. The move toward the loop's code is limited to
    // StepMax, and the offset from it stays in the held term, so the code
    // remains the integer part of the phase and the held term. The hold is off
    // from NRX_CDR_REST_PPM up, because against a moving line each hold pushes
    // the integral path and moves where the frequency settles.
    resting = (freq_q < FreqW'(FreqRest)) && (freq_q > -FreqW'(FreqRest));
    hold_low = resting && (code_q <= CodeLow) && (code_raw >= CodeHold);
    hold_high = resting && (code_q >= CodeHigh) && (code_raw <= CodeRelease);
    within_step = (raw_distance <= $signed(NRX_CODE_W'(StepMax))) &&
        (raw_distance >= -$signed(NRX_CODE_W'(StepMax)));

    // Every outcome is formed beside the sums and selected last. The held
    // offset is the chosen code less code_raw, so each candidate adds the
    // complement of code_raw to a bias known from code_q and the direct term.
    code_up = code_q + NRX_CODE_W'(StepMax);
    code_down = code_q - NRX_CODE_W'(StepMax);
    wrap_free = code_wrap(code_raw, code_q);
    wrap_low = code_wrap('0, code_q);
    wrap_high = code_wrap(CodeTop, code_q);
    wrap_up = code_wrap(code_up, code_q);
    wrap_down = code_wrap(code_down, code_q);
    held_base = NRX_CODE_W'(HeldW'(direct_q) >> FracW);
    held_low = (held_base + NRX_CODE_W'(1)) + ~code_raw;
    held_high = held_base + ~code_raw;
    held_up = (held_base + code_up + NRX_CODE_W'(1)) + ~code_raw;
    held_down = (held_base + code_down + NRX_CODE_W'(1)) + ~code_raw;

    if (hold_low) begin
      code_loop = '0;
      wrap_loop = wrap_low;
      held_loop = held_low;
    end else if (hold_high) begin
      code_loop = CodeTop;
      wrap_loop = wrap_high;
      held_loop = held_high;
    end else if (within_step) begin
      code_loop = code_raw;
      wrap_loop = wrap_free;
      held_loop = held_base;
    end else if (raw_distance > 0) begin
      code_loop = code_up;
      wrap_loop = wrap_up;
      held_loop = held_up;
    end else begin
      code_loop = code_down;
      wrap_loop = wrap_down;
      held_loop = held_down;
    end

    // A sweep is a manual step of +3 outside manual mode. Both kicks step by
    // +1 with the frequency added, which moves the code by less than 4 steps
    // and half a UI against the line over 32 edges. All share the manual sum,
    // so that edge 10 selects from two results.
    if (ctrl_i.manual) begin
      slew_step = manual_step;
    end else if (ctrl_i.sweep) begin
      slew_step = 4'(SweepStep);
    end else begin
      slew_step = 4'sd1;
    end
    slew_freq = (!ctrl_i.manual && !ctrl_i.sweep) ? PhaseW'(freq_q) : '0;
    phase_manual = phase_q + (PhaseW'(slew_step) << FracW) + PhaseW'(held_q) + slew_freq;
    code_manual = NRX_CODE_W'(phase_manual >> FracW);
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
    end else if (ctrl_i.manual || ctrl_i.sweep || search_kick || track_kick) begin
      phase_next = phase_manual;
      code_next  = code_manual;
      held_next  = '0;
      wrap_next  = wrap_manual;
    end else begin
      phase_next = phase_loop;
      code_next  = code_loop;
      held_next  = {held_loop, FracW'(direct_q)};
      wrap_next  = wrap_loop;
    end

    // Every candidate is clamped before the choice, and the search's load
    // comes from a register, so the frequency only selects.
    freq_write_next = clamp_freq($signed(ctrl_i.freq_value));

    // The trust gate compares the word's failure count beside the frequency
    // sum and only selects the held value. A window that leaned while the
    // gate held every word releases it until the next window test, because
    // the proportional term then carries a frequency offset that a held
    // integral would keep.
    untrusted = over_limit && !leaning_q;
    freq_sum = FreqSumW'(freq_q) + FreqSumW'(integ_q) + FreqSumW'(integ_round_q);
    if (ctrl_i.search || ctrl_i.sweep || track_kick || untrusted) begin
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
    stat                           = '0;
    stat.code                      = code_q;
    stat.phase                     = NRX_CDR_REG_W'(phase_q);
    stat.freq                      = NRX_CDR_REG_W'(freq_q);
    stat.wrap                      = wrap_q.event_valid;
    stat.low_density               = low_density_q;
    stat.search_locked             = search_locked_q;
    stat.search_best               = search_best_q;
    stat.phase_locked              = phase_locked_q;
    stat.word_failures[CountW-1:0] = fail_word_q;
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

  loop_sum_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      code_sum == phase_q + PhaseW'(prop_q) + PhaseW'(freq_q) + PhaseW'(direct_q));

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

  track_kick_hold_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      dp_rst_ni && track_kick && !ctrl_i.freq_write && !ctrl_i.search |=> $stable(
      freq_q
  ));

  kick_step_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      dp_rst_ni && !ctrl_i.manual && !ctrl_i.sweep && search_kick |=> (phase_q == $past(
      phase_q + (PhaseW'(1) << FracW) + PhaseW'(held_q) + PhaseW'(freq_q)
  )) && (held_q == '0));

  sweep_step_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      dp_rst_ni && !ctrl_i.manual && ctrl_i.sweep |=> code_o == $past(
      code_o
  ) + NRX_CODE_W'(SweepStep));

  untrusted_hold_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      dp_rst_ni && untrusted && !ctrl_i.freq_write && !(ctrl_i.search && search_load) |=> $stable(
      freq_q
  ));
`endif

endmodule
