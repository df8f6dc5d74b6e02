// Clock-recovery loop filter: detector sum, gating and the shifted gain terms.
module nrx_cdr_filter
  import nrx_pkg::*;
#(
    parameter int unsigned SumW     = 31,
    parameter int unsigned Rows     = 96,
    parameter int unsigned CountW   = 8,
    parameter int unsigned TermW    = 16,  // proportional and direct terms, saturated
    parameter int unsigned IntegW   = 21,  // integral term, beyond twice the frequency range
    parameter int unsigned PropLift = 0    // proportional shift taken down by this
) (
    input  logic                                 clk_i,
    input  logic                                 dp_rst_ni,
    input  logic          [  Rows-1:0][SumW-1:0] rows_i,
    input  logic          [CountW-1:0]           toggles_i,
    input  logic                                 valid_i,
    input  nrx_cdr_ctrl_t                        ctrl_i,
    output logic signed   [ TermW-1:0]           prop_o,
    output logic signed   [ TermW-1:0]           direct_o,
    output logic signed   [IntegW-1:0]           integ_o,
    output logic                                 integ_round_o,
    output logic                                 valid_o,
    output logic                                 low_density_o,
    output logic                                 live_o          // valid and not gated
);

  localparam int unsigned ShiftOffset = 4;  // the trim factor is 16 times the gain

  typedef logic [SumW-1:0] row_t;
  typedef logic signed [TermW-1:0] term_t;
  typedef logic signed [IntegW-1:0] integ_t;

  localparam term_t TermMax = {1'b0, {(TermW - 1) {1'b1}}};
  localparam term_t TermMin = {1'b1, {(TermW - 1) {1'b0}}};
  localparam integ_t IntegMax = {1'b0, {(IntegW - 1) {1'b1}}};
  localparam integ_t IntegMin = {1'b1, {(IntegW - 1) {1'b0}}};

  typedef struct packed {
    term_t  prop;
    term_t  direct;
    integ_t integ;
    logic   round;   // bit below the integral shift
  } terms_t;

  // Saturation of a shifted sum to Width bits. The overflow test reads the
  // unshifted sum above the shift plus Width - 1, so it runs beside the shifter
  // rather than after it.
  function automatic logic overflows(logic signed [SumW-1:0] value, logic [5:0] top);
    logic [SumW-1:0] mask;
    mask = {SumW{1'b1}} << top;
    return |((value ^{SumW{value[SumW-1]}}) & mask);
  endfunction

  // Shifted and saturated terms of one gain setting. The saturation tests run
  // beside the shifters. The integral term rounds half up: the bit below its
  // shift is kept apart and enters the frequency sum as its carry, so no add
  // sits ahead of the shift. An integral term saturated at 2^(IntegW-1) moves
  // a frequency within the range to the same clamped value as the full term.
  function automatic terms_t gain_terms(logic signed [SumW-1:0] sum, logic [3:0] kp, logic [3:0] ki,
                                        logic [1:0] lead);
    terms_t               result;
    logic        [   4:0] prop_shift;
    logic        [   4:0] direct_shift;
    logic        [   4:0] integ_shift;
    logic signed [SumW:0] integ_twice;
    term_t                prop_shifted;
    term_t                direct_shifted;

    prop_shift = 5'(kp) + 5'(ShiftOffset - PropLift);
    direct_shift = 5'(kp) + 5'(ShiftOffset) - 5'(lead);
    integ_shift = 5'(ki) + 5'(ShiftOffset);
    prop_shifted = term_t'(sum >>> prop_shift);
    direct_shifted = term_t'(sum >>> direct_shift);
    integ_twice = $signed({sum, 1'b0}) >>> integ_shift;

    if (overflows(sum, 6'(prop_shift) + 6'(TermW - 1))) begin
      result.prop = sum[SumW-1] ? TermMin : TermMax;
    end else begin
      result.prop = prop_shifted;
    end
    if (lead == '0) begin
      result.direct = '0;
    end else if (overflows(sum, 6'(direct_shift) + 6'(TermW - 1))) begin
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

  // The code, frequency, search and detector fields are used elsewhere.
  logic unused_ctrl;

  assign unused_ctrl = ^{ctrl_i.manual_code, ctrl_i.gain_trim, ctrl_i.freq_write,
                         ctrl_i.freq_value, ctrl_i.search_step, ctrl_i.search_dwell,
                         ctrl_i.lock_error, ctrl_i.lock_limit, ctrl_i.phase_window,
                         ctrl_i.phase_threshold, ctrl_i.trust, ctrl_i.trust_limit};

  // SUM, GATING AND GAINS (EDGE 9)
  logic signed [SumW-1:0] detector_sum;
  // Both settings are kept apart, because synthesis otherwise shares one
  // shifter between them behind a select of the gains, and the mode bit then
  // runs through the shifter and misses the clock.
  (* keep *)terms_t                 fast_terms;
  (* keep *)terms_t                 slow_terms;
  terms_t                 chosen;
  term_t                  prop;
  term_t                  direct;
  integ_t                 integ_floor;
  logic                   integ_round;
  logic                   low_density;
  logic                   gate;
  term_t                  prop_q;
  term_t                  direct_q;
  integ_t                 integ_q;
  logic                   integ_round_q;  // carry into the frequency sum
  logic                   valid_s9_q;
  logic                   low_density_q;
  logic                   live_q;

  // Both settings are formed from the sum, and the mode fields only select
  // and gate at the end, because the sequencer derives them from its state.
  // The rows are reduced by full adders to two before the one carry-propagate
  // add, a prefix tree, so synthesis does not build the sum as a chain of
  // adders.
  row_t                   reduced_sum;
  row_t                   reduced_carry;

  nrx_csa_reduce #(
      .Rows(Rows),
      .SumW(SumW)
  ) u_reduce (
      .rows_i (rows_i),
      .sum_o  (reduced_sum),
      .carry_o(reduced_carry)
  );

  nrx_prefix_add #(
      .SumW(SumW)
  ) u_add (
      .augend_i(reduced_sum),
      .addend_i(reduced_carry),
      .sum_o   (detector_sum)
  );

  always_comb begin
    fast_terms = gain_terms(detector_sum, ctrl_i.kp_fast, ctrl_i.ki_fast, ctrl_i.lead_fast);
    slow_terms = gain_terms(detector_sum, ctrl_i.kp_slow, ctrl_i.ki_slow, ctrl_i.lead_slow);
    chosen = ctrl_i.fast ? fast_terms : slow_terms;

    low_density = valid_i && (9'(toggles_i) < 9'(ctrl_i.density_floor));
    gate = !valid_i || low_density || ctrl_i.freeze || ctrl_i.manual || ctrl_i.sweep;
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
  end

  always_ff @(posedge clk_i or negedge dp_rst_ni) begin
    if (!dp_rst_ni) begin
      valid_s9_q    <= 1'b0;
      low_density_q <= 1'b0;
      live_q        <= 1'b0;
    end else begin
      valid_s9_q    <= valid_i;
      low_density_q <= low_density;
      live_q        <= !gate;
    end
  end

  // OUTPUTS
  assign prop_o        = prop_q;
  assign direct_o      = direct_q;
  assign integ_o       = integ_q;
  assign integ_round_o = integ_round_q;
  assign valid_o       = valid_s9_q;
  assign low_density_o = low_density_q;
  assign live_o        = live_q;

  // ASSERTIONS
`ifndef SYNTHESIS
  live_valid_a :
  assert property (@(posedge clk_i) disable iff (!dp_rst_ni) live_q |-> valid_s9_q);

  low_density_valid_a :
  assert property (@(posedge clk_i) disable iff (!dp_rst_ni) low_density_q |-> valid_s9_q);

  prefix_sum_a :
  assert property (@(posedge clk_i) !$isunknown(
      {reduced_sum, reduced_carry}
  ) |-> (detector_sum == $signed(
      reduced_sum + reduced_carry
  )));
`endif

endmodule
