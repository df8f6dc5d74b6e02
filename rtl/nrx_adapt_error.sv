// Slot selection, error and signed steps of the adaptation engine, one word a cycle.
module nrx_adapt_error
  import nrx_pkg::*;
#(
    parameter nrx_cfg_t CFG        = NRX_CFG_LR,
    parameter type      x_word_t   = logic,
    parameter type      y_word_t   = logic,
    parameter type      dec_word_t = logic
) (
    input logic clk_i,
    // The port reset only disables the assertions here.
    input logic rst_ni,
    input logic dp_rst_ni,
    input x_word_t x_i,
    // The valid bit of y is not used, because the decisions carry the same one.
    // verilator lint_off UNUSEDSIGNAL
    input y_word_t y_i,
    // verilator lint_on UNUSEDSIGNAL
    // The flags of the decisions are not used here.
    // verilator lint_off UNUSEDSIGNAL
    input dec_word_t dec_i,
    // verilator lint_on UNUSEDSIGNAL
    // Only the levels and the references of the table are used here.
    // verilator lint_off UNUSEDSIGNAL
    input nrx_level_table_t table_i,
    // verilator lint_on UNUSEDSIGNAL
    input logic blind_i,  // start-up mode, read before edge 9
    input logic couple_i,  // gain group runs, read before edge 9
    input logic [NRX_GROUPS-1:0][3:0] step_i,  // step shift of each group, gear applied
    output logic valid_o,  // word at edge 9 was valid
    output logic blind_o,  // word takes the start-up rules
    output logic couple_o,  // word takes the coupled level rules
    output logic large_o,  // slicer error above a quarter of the inner spacing
    output logic [NRX_LEVELS-1:0] decided_o,  // decision d(k), one-hot
    output logic flip_o,  // decision of the other polarity than the one before
    output logic [1:0] group_o,  // turn of the word
    output logic [NRX_LEVELS-1:0] level_write_o,  // levels to write
    output logic [CFG.taps-1:0][NRX_ADAPT_FRAC+1:0] tap_delta_o,  // signed step of tap t
    output logic [NRX_ADAPT_FRAC+1:0] target_delta_o,
    output logic [NRX_LEVELS-1:0][NRX_ADAPT_FRAC+2:0] level_delta_o  // signed step of level m
);

  localparam int unsigned Par = CFG.par;
  localparam int unsigned Taps = CFG.taps;
  localparam int unsigned Pre = CFG.pre_taps;
  localparam int unsigned Post = nrx_post_taps(CFG);
  localparam int unsigned Span = Post + Par + Pre;
  localparam int unsigned SlotW = $clog2(Par);
  localparam int unsigned ErrorW = NRX_THR_W + 1;
  localparam int unsigned Frac = NRX_ADAPT_FRAC;

  typedef logic [1:0] sign_t;  // {nonzero, negative}
  typedef logic [SlotW-1:0] slot_t;

  function automatic sign_t sign_of_sample(logic [NRX_X_W-1:0] value);
    return {|value, value[NRX_X_W-1]};
  endfunction

  // SLOT AND TURN COUNTERS
  slot_t       slot_q;
  logic  [1:0] turn_q;

  always_ff @(posedge clk_i or negedge dp_rst_ni) begin
    if (!dp_rst_ni) begin
      slot_q <= '0;
      turn_q <= '0;
    end else begin
      slot_q <= (slot_q == slot_t'(Par - 1)) ? '0 : slot_q + slot_t'(1);
      turn_q <= (turn_q == 2'd2) ? 2'd0 : turn_q + 2'd1;
    end
  end

  // X SIGNS (EDGES 3 AND 4)
  // A sample of an invalid word counts as zero, as it does in the FFE. The
  // window waits for the next word to be registered rather than reading it
  // from x_i, which keeps the engine off the FFE's look-ahead path.
  sign_t [ Par-1:0] x_sign;
  sign_t [ Par-1:0] next_sign_q;
  sign_t [ Par-1:0] word_sign_q;
  sign_t [Post-1:0] tail_sign_q;
  logic             next_valid_q;
  logic             word_valid_q;
  logic             tail_valid_q;
  slot_t            slot_s4_q;
  logic  [     1:0] turn_s4_q;

  always_comb begin
    for (int k = 0; k < Par; k++) begin
      x_sign[k] = sign_of_sample(x_i.sample[k]);
    end
  end

  always_ff @(posedge clk_i) begin
    next_sign_q <= x_sign;
    word_sign_q <= next_sign_q;
    tail_sign_q <= word_sign_q[Par-Post+:Post];
    slot_s4_q   <= slot_q;
  end

  always_ff @(posedge clk_i or negedge dp_rst_ni) begin
    if (!dp_rst_ni) begin
      next_valid_q <= 1'b0;
      word_valid_q <= 1'b0;
      tail_valid_q <= 1'b0;
    end else begin
      next_valid_q <= x_i.valid;
      word_valid_q <= next_valid_q;
      tail_valid_q <= word_valid_q;
    end
  end

  // SLOT WINDOW (EDGE 5)
  // span[j] is the sign of x(j - post) counted from slot 0 of the word, and
  // the slot's window starts at span[k].
  sign_t [Span-1:0] span;
  sign_t [Span-1:0] shifted;
  sign_t [Taps-1:0] window_s5_q;

  always_comb begin
    for (int j = 0; j < Post; j++) begin
      span[j] = tail_valid_q ? tail_sign_q[j] : '0;
    end
    for (int j = 0; j < Par; j++) begin
      span[Post+j] = word_valid_q ? word_sign_q[j] : '0;
    end
    for (int j = 0; j < Pre; j++) begin
      span[Post+Par+j] = next_valid_q ? next_sign_q[j] : '0;
    end
    shifted = span >> (2 * slot_s4_q);
  end

  always_ff @(posedge clk_i) begin
    for (int t = 0; t < Taps; t++) begin
      // tap t reads x(k + pre - t), which is window entry taps - 1 - t
      window_s5_q[t] <= shifted[Taps-1-t];
    end
  end

  // SLOT PIPELINE (EDGES 5 TO 9)
  sign_t [Taps-1:0] window_s6_q;
  sign_t [Taps-1:0] window_s7_q;
  sign_t [Taps-1:0] window_s8_q;
  slot_t            slot_s5_q;
  slot_t            slot_s6_q;
  slot_t            slot_s7_q;
  logic  [     1:0] turn_s5_q;
  logic  [     1:0] turn_s6_q;
  logic  [     1:0] turn_s7_q;
  logic  [     1:0] turn_s8_q;
  logic  [     1:0] turn_s9_q;

  always_ff @(posedge clk_i) begin
    window_s6_q <= window_s5_q;
    window_s7_q <= window_s6_q;
    window_s8_q <= window_s7_q;
    slot_s5_q   <= slot_s4_q;
    slot_s6_q   <= slot_s5_q;
    slot_s7_q   <= slot_s6_q;
  end

  always_ff @(posedge clk_i or negedge dp_rst_ni) begin
    if (!dp_rst_ni) begin
      turn_s4_q <= '0;
      turn_s5_q <= '0;
      turn_s6_q <= '0;
      turn_s7_q <= '0;
      turn_s8_q <= '0;
      turn_s9_q <= '0;
    end else begin
      turn_s4_q <= turn_q;
      turn_s5_q <= turn_s4_q;
      turn_s6_q <= turn_s5_q;
      turn_s7_q <= turn_s6_q;
      turn_s8_q <= turn_s7_q;
      turn_s9_q <= turn_s8_q;
    end
  end

  // EQUALIZED SAMPLE (EDGE 6)
  logic [NRX_Y_W-1:0] sample_s6_q;
  logic [NRX_Y_W-1:0] sample_s7_q;
  logic [NRX_Y_W-1:0] sample_s8_q;

  always_ff @(posedge clk_i) begin
    sample_s6_q <= y_i.sample[slot_s5_q];
    sample_s7_q <= sample_s6_q;
    sample_s8_q <= sample_s7_q;
  end

  // DECISIONS (EDGE 8)
  // Slot 0 takes the last decision of the previous valid word, as the DFE does.
  logic [NRX_SYM_W-1:0] seed_q;
  logic [NRX_SYM_W-1:0] symbol_s7;
  logic [NRX_SYM_W-1:0] previous_s7;
  logic [NRX_SYM_W-1:0] symbol_s8_q;
  logic [NRX_SYM_W-1:0] previous_s8_q;
  logic [NRX_LEVELS-1:0] decided_s8_q;
  logic [NRX_LEVELS*NRX_LEVELS-1:0] pair_s8_q;  // one-hot of d(k-1), d(k)
  logic flip_s8_q;  // decision of the other polarity than the one before
  logic valid_s8_q;

  assign symbol_s7   = dec_i.symbol[slot_s7_q];
  assign previous_s7 = (slot_s7_q == '0) ? seed_q : dec_i.symbol[slot_s7_q-slot_t'(1)];

  // The settle flags, the one-hot decision that selects the level update and
  // the one-hot pair that selects the reference are formed here, which keeps
  // the decode off the edge-9 error path.
  always_ff @(posedge clk_i) begin
    symbol_s8_q   <= symbol_s7;
    previous_s8_q <= previous_s7;
    decided_s8_q  <= NRX_LEVELS'(1) << symbol_s7;
    pair_s8_q     <= (NRX_LEVELS * NRX_LEVELS)'(1) << {previous_s7, symbol_s7};
    flip_s8_q     <= symbol_s7[1] ^ previous_s7[1];
  end

  always_ff @(posedge clk_i or negedge dp_rst_ni) begin
    if (!dp_rst_ni) begin
      seed_q     <= '0;
      valid_s8_q <= 1'b0;
    end else begin
      valid_s8_q <= dec_i.valid;
      if (dec_i.valid) begin
        seed_q <= dec_i.symbol[Par-1];
      end
    end
  end

  // ERROR SIGN AND STEPS (EDGE 9)
  // The signed step of every accumulator is formed here, a cycle ahead of the
  // accumulator adders. A step of 2^(15 - shift) and its negative are shifts
  // of constants, because -2^k has every bit from k up set.
  localparam logic [Frac+1:0] StepTop = (Frac + 2)'(1) << Frac;
  localparam logic [Frac+1:0] StepBelow = StepTop - (Frac + 2)'(1);
  localparam int unsigned BlindW = ErrorW + 2;
  localparam int unsigned LargeW = ErrorW + 3;

  logic signed        [    ErrorW-1:0]           error;
  logic               [    ErrorW-1:0]           error_size;
  // Only the inner spacing is used here.
  // verilator lint_off UNUSEDSIGNAL
  nrx_level_spacing_t                            level_spacing;
  // verilator lint_on UNUSEDSIGNAL
  logic signed        [    LargeW-1:0]           error_scaled;
  logic signed        [    BlindW-1:0]           blind_value;
  logic signed        [    BlindW-1:0]           blind_error;
  logic               [ NRX_LVL_W-1:0]           previous_level;
  logic               [ NRX_LVL_W-1:0]           blind_threshold;
  sign_t                                         error_sign;
  sign_t                                         level_sign;
  sign_t                                         sato_sign;
  sign_t                                         gain_sign;
  sign_t                                         tap_sign;
  logic               [NRX_GROUPS-1:0][Frac+1:0] step_up;
  logic               [NRX_GROUPS-1:0][Frac+1:0] step_down;
  logic               [      Frac+2:0]           level_up;
  logic               [      Frac+2:0]           level_down;
  logic               [      Frac+2:0]           outer_up;
  logic               [      Frac+2:0]           outer_down;
  logic               [ NRX_SYM_W-1:0]           blind_level;
  logic                                          outer_pair;
  logic               [      Taps-1:0][Frac+1:0] tap_delta_q;
  logic               [      Frac+1:0]           target_delta_q;
  logic               [NRX_LEVELS-1:0][Frac+2:0] level_delta_q;
  logic               [NRX_LEVELS-1:0]           write_s9_q;
  logic                                          valid_s9_q;
  logic                                          blind_s9_q;
  logic                                          couple_s9_q;
  logic                                          large_s9_q;
  logic               [NRX_LEVELS-1:0]           decided_s9_q;
  logic                                          flip_s9_q;
  logic               [ NRX_SYM_W-1:0]           slot_low_s8_q;  // s mod 4

  always_ff @(posedge clk_i) begin
    slot_low_s8_q <= NRX_SYM_W'(slot_s7_q);
  end

  function automatic logic [Frac+1:0] signed_step(sign_t direction, logic [Frac+1:0] up,
                                                  logic [Frac+1:0] down);
    if (!direction[1]) begin
      return '0;
    end
    return direction[0] ? down : up;
  endfunction

  logic [NRX_THR_W-1:0] pair_reference;

  always_comb begin
    pair_reference = '0;
    for (int i = 0; i < NRX_LEVELS; i++) begin
      for (int j = 0; j < NRX_LEVELS; j++) begin
        pair_reference |= {NRX_THR_W{pair_s8_q[NRX_LEVELS*i+j]}} & table_i.reference[i][j];
      end
    end
    error = ErrorW'($signed(sample_s8_q)) - ErrorW'($signed(pair_reference));
    previous_level = table_i.level[previous_s8_q];
    error_sign = {|error, error[ErrorW-1]};
    level_sign = {|previous_level, previous_level[NRX_LVL_W-1]};

    // large error against a quarter of the inner level spacing
    error_size = error[ErrorW-1] ? -error : error;
    level_spacing = nrx_level_spacing(table_i.level);
    error_scaled = $signed({1'b0, error_size, 2'b00});

    // Start-up error: the sample with the previous symbol's target term taken
    // off, y - aL(d(k-1)) = e + L(d(k)), against the outer threshold of its sign.
    blind_value = BlindW'(error) + BlindW'($signed(table_i.level[symbol_s8_q]));
    blind_threshold = blind_value[BlindW-1] ? table_i.threshold[0] : table_i.threshold[2];
    blind_error = blind_value - BlindW'($signed(blind_threshold));
    sato_sign = {|blind_error, blind_error[BlindW-1]};
    // The scale grows when the sample lies beyond the level of its decision.
    gain_sign = {error_sign[1], error_sign[0] ^ !symbol_s8_q[1]};

    // The start-up level update moves all four levels as one scale, the outer
    // two by three steps, and writes level s mod 4 of the slot.
    blind_level = slot_low_s8_q;

    // While the gain group owns the scale an outer decision moves both outer
    // levels by one step, so their span never changes.
    outer_pair = couple_i && (decided_s8_q[0] || decided_s8_q[NRX_LEVELS-1]);

    for (int g = 0; g < NRX_GROUPS; g++) begin
      step_up[g]   = StepTop >> step_i[g];
      step_down[g] = ~(StepBelow >> step_i[g]);
    end
    tap_sign   = blind_i ? sato_sign : error_sign;
    level_up   = {1'b0, step_up[NRX_GROUP_LEVELS]};
    level_down = {1'b1, step_down[NRX_GROUP_LEVELS]};
    outer_up   = level_up + (level_up << 1);
    outer_down = level_down + (level_down << 1);
  end

  // A tap moves against sgn(e).sgn(x), the target with sgn(e).sgn(L(d(k-1)))
  // and the level of d(k) with sgn(e). The first pre-cursor follows the phase
  // tie in nrx_adapt and takes no step here.
  always_ff @(posedge clk_i) begin
    for (int t = 0; t < Taps; t++) begin
      tap_delta_q[t] <= signed_step(
          {
            tap_sign[1] & window_s8_q[t][1], !(tap_sign[0] ^ window_s8_q[t][0])
          },
          (t == Pre) ? step_up[NRX_GROUP_GAIN] : step_up[NRX_GROUP_FFE],
          (t == Pre) ? step_down[NRX_GROUP_GAIN] : step_down[NRX_GROUP_FFE]
      );
    end
    tap_delta_q[Pre-1] <= '0;
    target_delta_q <= signed_step(
        {
          error_sign[1] & level_sign[1], error_sign[0] ^ level_sign[0]
        },
        step_up[NRX_GROUP_TARGET],
        step_down[NRX_GROUP_TARGET]
    );
    level_delta_q <= '0;
    write_s9_q <= '0;
    if (blind_i) begin
      if (gain_sign[1]) begin
        level_delta_q[0] <= gain_sign[0] ? outer_up : outer_down;
        level_delta_q[1] <= gain_sign[0] ? level_up : level_down;
        level_delta_q[2] <= gain_sign[0] ? level_down : level_up;
        level_delta_q[3] <= gain_sign[0] ? outer_down : outer_up;
      end
      write_s9_q[blind_level] <= 1'b1;
    end else if (outer_pair) begin
      if (error_sign[1]) begin
        level_delta_q[0] <= error_sign[0] ? level_down : level_up;
        level_delta_q[NRX_LEVELS-1] <= error_sign[0] ? level_down : level_up;
      end
      write_s9_q[0] <= 1'b1;
      write_s9_q[NRX_LEVELS-1] <= 1'b1;
    end else begin
      for (int m = 0; m < NRX_LEVELS; m++) begin
        if (error_sign[1] && decided_s8_q[m]) begin
          level_delta_q[m] <= error_sign[0] ? level_down : level_up;
        end
      end
      write_s9_q <= decided_s8_q;
    end
    blind_s9_q   <= blind_i;
    couple_s9_q  <= couple_i;
    large_s9_q   <= error_scaled > LargeW'($signed(level_spacing.inner));
    decided_s9_q <= decided_s8_q;
    flip_s9_q    <= flip_s8_q;
  end

  always_ff @(posedge clk_i or negedge dp_rst_ni) begin
    if (!dp_rst_ni) begin
      valid_s9_q <= 1'b0;
    end else begin
      valid_s9_q <= valid_s8_q;
    end
  end

  assign valid_o        = valid_s9_q;
  assign blind_o        = blind_s9_q;
  assign couple_o       = couple_s9_q;
  assign large_o        = large_s9_q;
  assign decided_o      = decided_s9_q;
  assign flip_o         = flip_s9_q;
  assign group_o        = turn_s9_q;
  assign level_write_o  = write_s9_q;
  assign tap_delta_o    = tap_delta_q;
  assign target_delta_o = target_delta_q;
  assign level_delta_o  = level_delta_q;

  // ASSERTIONS
`ifndef SYNTHESIS
  turn_in_range_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !dp_rst_ni) turn_q <= 2'd2)
  else $error("nrx_adapt_error: turn counter out of range");

  slot_in_range_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !dp_rst_ni) 32'(slot_q) < Par)
  else $error("nrx_adapt_error: slot counter out of range");

  valid_follows_decisions_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !dp_rst_ni) ##2 valid_s9_q == $past(
      dec_i.valid, 2
  ))
  else $error("nrx_adapt_error: valid does not follow the decisions by two edges");

  level_write_pair_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !dp_rst_ni) valid_s9_q |-> $onehot(
      write_s9_q
  ) || (write_s9_q == {1'b1, {(NRX_LEVELS - 2) {1'b0}}, 1'b1}))
  else $error("nrx_adapt_error: level write mask neither one level nor the outer pair");
`endif

endmodule
