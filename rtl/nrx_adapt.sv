// Time-shared sign-sign LMS engine for the FFE taps, the target and the levels.
module nrx_adapt
  import nrx_pkg::*;
#(
    parameter nrx_cfg_t CFG        = NRX_CFG_LR,
    parameter type      x_word_t   = logic,
    parameter type      y_word_t   = logic,
    parameter type      dec_word_t = logic
) (
    input  logic                                                clk_i,
    input  logic                                                rst_ni,
    input  logic                                                dp_rst_ni,
    input  x_word_t                                             x_i,
    input  y_word_t                                             y_i,
    input  dec_word_t                                           dec_i,
    input  nrx_level_table_t                                    table_i,
    input  logic                                                low_density_i,
    input  logic             [NRX_MAX_TAPS-1:0][NRX_COEF_W-1:0] active_i,
    input  nrx_adapt_ctrl_t                                     ctrl_i,
    input  logic             [  NRX_GROUPS-1:0]                 seq_freeze_i,
    output nrx_bank_req_t                                       bank_o,
    output nrx_levels_ctrl_t                                    levels_o,
    output logic             [  NRX_GROUPS-1:0]                 owns_o,
    output nrx_adapt_stat_t                                     stat_o
);

  localparam int unsigned Taps = CFG.taps;
  localparam int unsigned Pre = CFG.pre_taps;
  localparam int unsigned Adapted = Taps - 2;  // all but the main cursor and the first pre-cursor
  localparam int unsigned Frac = NRX_ADAPT_FRAC;
  localparam int unsigned TapAccW = NRX_COEF_W + Frac;
  localparam int unsigned TargetAccW = NRX_A_W + Frac;
  localparam int unsigned LevelAccW = NRX_LVL_W + Frac;
  localparam int unsigned TapW = $clog2(NRX_MAX_TAPS);
  localparam int unsigned IndexW = (Adapted > 1) ? $clog2(Adapted) : 1;
  localparam int unsigned LoadDelay = 4;  // edges from ownership to the accumulator load
  localparam int unsigned AgeW = $clog2(LoadDelay + 1);
  localparam int unsigned CountW = 16;
  localparam int unsigned GroupFfe = NRX_GROUP_FFE;
  localparam int unsigned GroupTarget = NRX_GROUP_TARGET;
  localparam int unsigned GroupLevels = NRX_GROUP_LEVELS;

  typedef logic signed [TapAccW-1:0] tap_acc_t;
  typedef logic signed [TargetAccW-1:0] target_acc_t;
  typedef logic signed [LevelAccW-1:0] level_acc_t;
  typedef logic [IndexW-1:0] index_t;

  localparam logic signed [NRX_LVL_W-1:0] ResetLevel[NRX_LEVELS] = '{
      -8'sd96,
      -8'sd32,
      8'sd32,
      8'sd96
  };

  // Adapted tap i in increasing tap order, skipping the two held taps.
  function automatic logic [TapW-1:0] adapted_tap(int unsigned i);
    return (i + 1 < Pre) ? TapW'(i) : TapW'(i + 2);
  endfunction

  // An integer part still counts as settled when it moved by limit or less.
  function automatic logic close_enough(logic signed [NRX_COEF_W-1:0] now,
                                        logic signed [NRX_COEF_W-1:0] reference, logic [3:0] limit);
    logic signed [NRX_COEF_W:0] move;
    logic signed [NRX_COEF_W:0] bound;
    move  = (NRX_COEF_W + 1)'(now) - (NRX_COEF_W + 1)'(reference);
    bound = (NRX_COEF_W + 1)'($signed({1'b0, limit}));
    return (move <= bound) && (move >= -bound);
  endfunction

  // ERROR PIPELINE (EDGES 3 TO 9)
  logic                            word_valid;
  logic                            word_blind;
  logic                            word_large;
  logic                            word_outer;
  logic                            word_flip;
  logic [           1:0]           word_group;
  logic [ NRX_SYM_W-1:0]           word_symbol;
  logic [NRX_GROUPS-1:0][     3:0] step;
  logic [      Taps-1:0][Frac+1:0] tap_delta;
  logic [      Frac+1:0]           target_delta;
  logic [NRX_LEVELS-1:0][Frac+2:0] level_delta;

  nrx_adapt_error #(
      .CFG       (CFG),
      .x_word_t  (x_word_t),
      .y_word_t  (y_word_t),
      .dec_word_t(dec_word_t)
  ) u_error (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .dp_rst_ni     (dp_rst_ni),
      .x_i           (x_i),
      .y_i           (y_i),
      .dec_i         (dec_i),
      .table_i       (table_i),
      .blind_i       (ctrl_i.blind),
      .step_i        (step),
      .valid_o       (word_valid),
      .blind_o       (word_blind),
      .large_o       (word_large),
      .outer_o       (word_outer),
      .flip_o        (word_flip),
      .group_o       (word_group),
      .symbol_o      (word_symbol),
      .tap_delta_o   (tap_delta),
      .target_delta_o(target_delta),
      .level_delta_o (level_delta)
  );

  // OWNERSHIP AND LOAD
  // A group waits LoadDelay edges after it takes ownership, so that every
  // register write accepted before that edge has reached the bank or the
  // level table that the accumulators load from.
  logic [NRX_GROUPS-1:0]           run;
  logic [NRX_GROUPS-1:0]           load;
  logic [NRX_GROUPS-1:0]           owns_q;
  logic [NRX_GROUPS-1:0]           loaded_q;
  logic [NRX_GROUPS-1:0][AgeW-1:0] age_q;

  always_comb begin
    for (int g = 0; g < NRX_GROUPS; g++) begin
      run[g]  = dp_rst_ni && !ctrl_i.freeze[g] && !seq_freeze_i[g];
      load[g] = run[g] && !loaded_q[g] && (age_q[g] == AgeW'(LoadDelay));
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      owns_q   <= '0;
      loaded_q <= '0;
      age_q    <= '0;
    end else begin
      owns_q <= run;
      for (int g = 0; g < NRX_GROUPS; g++) begin
        if (!run[g]) begin
          loaded_q[g] <= 1'b0;
          age_q[g]    <= '0;
        end else if (load[g]) begin
          loaded_q[g] <= 1'b1;
        end else if (!loaded_q[g]) begin
          age_q[g] <= age_q[g] + AgeW'(1);
        end
      end
    end
  end

  assign owns_o = owns_q;

  // UPDATE SELECTION (EDGE 10)
  // The target holds in start-up mode, so its turns are lost there.
  logic [NRX_GROUPS-1:0] apply;

  always_comb begin
    for (int g = 0; g < NRX_GROUPS; g++) begin
      apply[g] = word_valid && !low_density_i && (32'(word_group) == g) && loaded_q[g] && run[g];
    end
    apply[GroupTarget] = apply[GroupTarget] && !word_blind;
  end

  // GEAR
  // A group counts its applied updates from its load. While the count is
  // below 2^gear_length the error stage takes gear_step instead of the
  // group's step. A group updates at most every third edge, so the count read
  // before edge 9 is still the count before the update at edge 10.
  logic [NRX_GROUPS-1:0][CountW-1:0] gear_count_q;
  logic [    CountW-1:0]             gear_last;
  logic [NRX_GROUPS-1:0]             gear;

  always_comb begin
    gear_last = (CountW'(1) << ctrl_i.gear_length);
    for (int g = 0; g < NRX_GROUPS; g++) begin
      gear[g] = (ctrl_i.gear_length != '0) && (gear_count_q[g] < gear_last);
      step[g] = gear[g] ? ctrl_i.gear_step : ctrl_i.step[g];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      gear_count_q <= '0;
    end else begin
      for (int g = 0; g < NRX_GROUPS; g++) begin
        if (!run[g] || load[g]) begin
          gear_count_q[g] <= '0;
        end else if (apply[g] && !gear_count_q[g][CountW-1]) begin
          gear_count_q[g] <= gear_count_q[g] + CountW'(1);
        end
      end
    end
  end

  // TAP ACCUMULATORS
  // A step is at most 2^Frac, so a sum leaves the range by one bit at most.
  tap_acc_t [Taps-1:0] tap_acc_q;
  tap_acc_t [Taps-1:0] tap_acc_d;

  always_comb begin
    for (int t = 0; t < Taps; t++) begin
      logic signed [TapAccW:0] sum;
      sum = (TapAccW + 1)'(tap_acc_q[t]) + (TapAccW + 1)'($signed(tap_delta[t]));
      if (sum[TapAccW] != sum[TapAccW-1]) begin
        tap_acc_d[t] = {sum[TapAccW], {(TapAccW - 1) {!sum[TapAccW]}}};
      end else begin
        tap_acc_d[t] = sum[TapAccW-1:0];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tap_acc_q <= '0;
    end else begin
      for (int t = 0; t < Taps; t++) begin
        if (t != Pre && t != Pre - 1) begin
          if (load[GroupFfe]) begin
            tap_acc_q[t] <= {active_i[t], Frac'(0)};
          end else if (apply[GroupFfe]) begin
            tap_acc_q[t] <= tap_acc_d[t];
          end
        end
      end
    end
  end

  // TARGET ACCUMULATOR
  target_acc_t target_acc_q;
  target_acc_t target_acc_d;

  always_comb begin
    logic signed [TargetAccW:0] sum;
    sum = (TargetAccW + 1)'(target_acc_q) + (TargetAccW + 1)'($signed(target_delta));
    if (sum[TargetAccW] != sum[TargetAccW-1]) begin
      target_acc_d = {sum[TargetAccW], {(TargetAccW - 1) {!sum[TargetAccW]}}};
    end else begin
      target_acc_d = sum[TargetAccW-1:0];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      target_acc_q <= '0;
    end else if (load[GroupTarget]) begin
      target_acc_q <= {table_i.target, Frac'(0)};
    end else if (apply[GroupTarget]) begin
      target_acc_q <= target_acc_d;
    end
  end

  // LEVEL ACCUMULATORS
  // A decision-directed update moves the level of the decision only, and a
  // start-up update moves all four.
  level_acc_t [NRX_LEVELS-1:0] level_acc_q;
  level_acc_t [NRX_LEVELS-1:0] level_acc_d;

  always_comb begin
    for (int m = 0; m < NRX_LEVELS; m++) begin
      logic signed [LevelAccW:0] sum;
      sum = (LevelAccW + 1)'(level_acc_q[m]) + (LevelAccW + 1)'($signed(level_delta[m]));
      if (sum[LevelAccW] != sum[LevelAccW-1]) begin
        level_acc_d[m] = {sum[LevelAccW], {(LevelAccW - 1) {!sum[LevelAccW]}}};
      end else begin
        level_acc_d[m] = sum[LevelAccW-1:0];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int m = 0; m < NRX_LEVELS; m++) begin
        level_acc_q[m] <= {ResetLevel[m], Frac'(0)};
      end
    end else if (load[GroupLevels]) begin
      for (int m = 0; m < NRX_LEVELS; m++) begin
        level_acc_q[m] <= {table_i.level[m], Frac'(0)};
      end
    end else if (apply[GroupLevels]) begin
      level_acc_q <= level_acc_d;
    end
  end

  // LEVEL AND TARGET WRITES
  // The strobe and the ownership load from the same run bit, so a write is
  // never presented while its group is not owned.
  nrx_levels_ctrl_t levels_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      levels_q <= '0;
    end else begin
      levels_q <= '0;
      if (apply[GroupLevels]) begin
        levels_q.level_write[word_symbol] <= 1'b1;
        levels_q.level_value <= level_acc_d[word_symbol][LevelAccW-1-:NRX_LVL_W];
      end
      if (apply[GroupTarget]) begin
        levels_q.target_write <= 1'b1;
        levels_q.target_value <= target_acc_d[TargetAccW-1-:NRX_A_W];
      end
    end
  end

  assign levels_o = levels_q;

  // BANK BURSTS
  // The integer taps are copied at the burst start and written one a cycle,
  // the swap riding on the last write.
  logic   [ CountW-1:0]                 interval;
  logic   [ CountW-1:0]                 timer_q;
  logic                                 start;
  logic                                 burst_q;
  index_t                               index_q;
  logic   [Adapted-1:0][NRX_COEF_W-1:0] copy_q;

  always_comb begin
    interval = (ctrl_i.bank_interval > CountW'(Adapted)) ? ctrl_i.bank_interval : CountW'(Adapted);
    start = loaded_q[GroupFfe] && run[GroupFfe] && (timer_q >= interval - CountW'(1));
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      timer_q <= '0;
      burst_q <= 1'b0;
      index_q <= '0;
    end else begin
      if (!run[GroupFfe] || load[GroupFfe] || start) begin
        timer_q <= '0;
      end else if (loaded_q[GroupFfe] && (timer_q != '1)) begin
        timer_q <= timer_q + CountW'(1);
      end

      if (!run[GroupFfe]) begin
        burst_q <= 1'b0;
        index_q <= '0;
      end else if (start) begin
        burst_q <= 1'b1;
        index_q <= '0;
      end else if (burst_q) begin
        if (index_q == index_t'(Adapted - 1)) begin
          burst_q <= 1'b0;
          index_q <= '0;
        end else begin
          index_q <= index_q + index_t'(1);
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (start) begin
      for (int i = 0; i < Adapted; i++) begin
        copy_q[i] <= tap_acc_q[adapted_tap(i)][TapAccW-1-:NRX_COEF_W];
      end
    end
  end

  always_comb begin
    bank_o = '0;
    for (int i = 0; i < Adapted; i++) begin
      if (burst_q && (index_q == index_t'(i))) begin
        bank_o.write = 1'b1;
        bank_o.tap   = adapted_tap(i);
        bank_o.value = copy_q[i];
        bank_o.swap  = (i == Adapted - 1);
      end
    end
  end

  // SETTLE WINDOWS
  // Updates of one group are at least three edges apart, so the window is
  // closed on the edge after its last update from the registered values.
  localparam int unsigned StreakW = 4;

  logic [NRX_GROUPS-1:0]                 close_q;
  logic [NRX_GROUPS-1:0]                 settled_q;
  logic [NRX_GROUPS-1:0][    CountW-1:0] count_q;
  logic [NRX_GROUPS-1:0][    CountW-1:0] large_count_q;
  logic [NRX_GROUPS-1:0][    CountW-1:0] large_window_q;
  logic [NRX_GROUPS-1:0][    CountW-1:0] outer_count_q;
  logic [NRX_GROUPS-1:0][    CountW-1:0] outer_window_q;
  logic [NRX_GROUPS-1:0][    CountW-1:0] flip_count_q;
  logic [NRX_GROUPS-1:0][    CountW-1:0] flip_window_q;
  logic [NRX_GROUPS-1:0]                 decisions_mixed;
  logic [    CountW-1:0]                 window_size;
  logic [    CountW-1:0]                 quarter_low;
  logic [    CountW-1:0]                 quarter_high;
  logic [NRX_GROUPS-1:0][   StreakW-1:0] streak_q;
  logic [NRX_GROUPS-1:0][   StreakW-1:0] streak_next;
  logic [NRX_GROUPS-1:0]                 window_good;
  logic [    CountW-1:0]                 large_limit;
  logic [NRX_GROUPS-1:0]                 window_end;
  logic [NRX_GROUPS-1:0]                 still;
  logic [      Taps-1:0][NRX_COEF_W-1:0] tap_ref_q;
  logic [NRX_LEVELS-1:0][ NRX_LVL_W-1:0] level_ref_q;
  logic [   NRX_A_W-1:0]                 target_ref_q;
  logic [    CountW-1:0]                 window_last;

  always_comb begin
    window_size  = CountW'(1) << ctrl_i.settle_window;
    window_last  = window_size - CountW'(1);
    large_limit  = window_size >> ctrl_i.settle_errors;
    quarter_low  = window_size >> 2;
    quarter_high = window_size - quarter_low;
    for (int g = 0; g < NRX_GROUPS; g++) begin
      window_end[g] = apply[g] && (count_q[g] >= window_last);
      decisions_mixed[g] = (outer_window_q[g] >= quarter_low) &&
          (outer_window_q[g] <= quarter_high) && (flip_window_q[g] >= quarter_low) &&
          (flip_window_q[g] <= quarter_high);
    end

    still = '1;
    for (int t = 0; t < Taps; t++) begin
      if (t != Pre && t != Pre - 1) begin
        still[GroupFfe] &= close_enough($signed(tap_acc_q[t][TapAccW-1-:NRX_COEF_W]),
                                        $signed(tap_ref_q[t]), ctrl_i.settle_limit);
      end
    end
    still[GroupTarget] = close_enough(
      NRX_COEF_W'($signed(
          target_acc_q[TargetAccW-1-:NRX_A_W]
      )),
      NRX_COEF_W'($signed(
          target_ref_q
      )),
      ctrl_i.settle_limit
    );
    for (int m = 0; m < NRX_LEVELS; m++) begin
      still[GroupLevels] &= close_enough(
          NRX_COEF_W'($signed(
              level_acc_q[m][LevelAccW-1-:NRX_LVL_W]
          )),
          NRX_COEF_W'($signed(
              level_ref_q[m]
          )),
          ctrl_i.settle_limit
      );
    end
  end

  // The levels in use must rise and be spread evenly, each spacing at least
  // half of every other one. A lane stuck on a degenerate constellation has small
  // slicer errors and still coefficients, so only this test rejects it.
  logic signed        [NRX_LVL_W+1:0] spacing       [NRX_LEVELS-1];
  logic                               levels_even;
  nrx_level_spacing_t                 level_spacing;

  always_comb begin
    level_spacing = nrx_level_spacing(table_i.level);
    spacing[0] = (NRX_LVL_W + 2)'($signed(level_spacing.lower));
    spacing[1] = (NRX_LVL_W + 2)'($signed(level_spacing.inner));
    spacing[2] = (NRX_LVL_W + 2)'($signed(level_spacing.upper));
    levels_even = 1'b1;
    for (int i = 0; i < NRX_LEVELS - 1; i++) begin
      if (spacing[i] <= 0) begin
        levels_even = 1'b0;
      end
      for (int j = 0; j < NRX_LEVELS - 1; j++) begin
        if (i != j && (spacing[i] <<< 1) < spacing[j]) begin
          levels_even = 1'b0;
        end
      end
    end
  end

  // A good window moved no integer part by more than settle_limit, had no
  // more large errors than its limit, ended on evenly spread levels, and had
  // a quarter to three quarters of its decisions outer and of a new polarity,
  // where random data gives half. Decisions alternating on one pair of levels
  // fit samples near 0 at a near 1 with small errors, and only the decision
  // test rejects them. settled needs settle_count good windows in a row.
  always_comb begin
    for (int g = 0; g < NRX_GROUPS; g++) begin
      window_good[g] = still[g] && ((ctrl_i.settle_errors == '0) ||
                                    ((large_window_q[g] <= large_limit) && levels_even &&
                                     decisions_mixed[g]));
      if (!window_good[g]) begin
        streak_next[g] = '0;
      end else if (streak_q[g] == '1) begin
        streak_next[g] = streak_q[g];
      end else begin
        streak_next[g] = streak_q[g] + StreakW'(1);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      close_q        <= '0;
      settled_q      <= '0;
      count_q        <= '0;
      large_count_q  <= '0;
      large_window_q <= '0;
      outer_count_q  <= '0;
      outer_window_q <= '0;
      flip_count_q   <= '0;
      flip_window_q  <= '0;
      streak_q       <= '0;
    end else begin
      for (int g = 0; g < NRX_GROUPS; g++) begin
        if (!run[g] || load[g]) begin
          close_q[g]        <= 1'b0;
          settled_q[g]      <= 1'b0;
          count_q[g]        <= '0;
          large_count_q[g]  <= '0;
          large_window_q[g] <= '0;
          outer_count_q[g]  <= '0;
          outer_window_q[g] <= '0;
          flip_count_q[g]   <= '0;
          flip_window_q[g]  <= '0;
          streak_q[g]       <= '0;
        end else begin
          close_q[g] <= window_end[g];
          if (close_q[g]) begin
            streak_q[g]  <= streak_next[g];
            settled_q[g] <= window_good[g] && (streak_next[g] >= ctrl_i.settle_count);
          end
          if (window_end[g]) begin
            count_q[g]        <= '0;
            large_count_q[g]  <= '0;
            large_window_q[g] <= large_count_q[g] + CountW'(word_large);
            outer_count_q[g]  <= '0;
            outer_window_q[g] <= outer_count_q[g] + CountW'(word_outer);
            flip_count_q[g]   <= '0;
            flip_window_q[g]  <= flip_count_q[g] + CountW'(word_flip);
          end else if (apply[g]) begin
            count_q[g]       <= count_q[g] + CountW'(1);
            large_count_q[g] <= large_count_q[g] + CountW'(word_large);
            outer_count_q[g] <= outer_count_q[g] + CountW'(word_outer);
            flip_count_q[g]  <= flip_count_q[g] + CountW'(word_flip);
          end
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tap_ref_q    <= '0;
      level_ref_q  <= '0;
      target_ref_q <= '0;
    end else begin
      for (int t = 0; t < Taps; t++) begin
        if (load[GroupFfe]) begin
          tap_ref_q[t] <= active_i[t];
        end else if (close_q[GroupFfe]) begin
          tap_ref_q[t] <= tap_acc_q[t][TapAccW-1-:NRX_COEF_W];
        end
      end
      if (load[GroupTarget]) begin
        target_ref_q <= table_i.target;
      end else if (close_q[GroupTarget]) begin
        target_ref_q <= target_acc_q[TargetAccW-1-:NRX_A_W];
      end
      for (int m = 0; m < NRX_LEVELS; m++) begin
        if (load[GroupLevels]) begin
          level_ref_q[m] <= table_i.level[m];
        end else if (close_q[GroupLevels]) begin
          level_ref_q[m] <= level_acc_q[m][LevelAccW-1-:NRX_LVL_W];
        end
      end
    end
  end

  // STATUS
  nrx_adapt_stat_t stat;

  always_comb begin
    stat = '0;
    stat.running = owns_q;
    stat.settled = settled_q;
    for (int t = 0; t < Taps; t++) begin
      if (t != Pre && t != Pre - 1) begin
        stat.tap[t] = tap_acc_q[t][TapAccW-1-:NRX_COEF_W];
      end
    end
    for (int m = 0; m < NRX_LEVELS; m++) begin
      stat.level[m] = level_acc_q[m][LevelAccW-1-:NRX_LVL_W];
    end
    stat.target = target_acc_q[TargetAccW-1-:NRX_A_W];
  end

  assign stat_o = stat;

  // ASSERTIONS
`ifndef SYNTHESIS
  bank_write_owned_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) bank_o.write |-> owns_q[GroupFfe])
  else $error("nrx_adapt: bank write presented without ownership");

  bank_swap_with_write_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) bank_o.swap |-> bank_o.write)
  else $error("nrx_adapt: swap presented without the last tap write");

  held_taps_never_written_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      bank_o.write |-> (32'(bank_o.tap) != Pre) && (32'(bank_o.tap) != Pre - 1) &&
      (32'(bank_o.tap) < Taps))
  else $error("nrx_adapt: write to a held tap or beyond the last tap");

  level_write_owned_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (levels_q.level_write != '0) |-> owns_q[GroupLevels])
  else $error("nrx_adapt: level write presented without ownership");

  target_write_owned_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) levels_q.target_write |-> owns_q[GroupTarget])
  else $error("nrx_adapt: target write presented without ownership");

  one_level_write_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(
      {levels_q.level_write, levels_q.target_write}
  ))
  else $error("nrx_adapt: more than one level or target write on one edge");

  no_write_before_load_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $rose(
      owns_q[GroupFfe]
  ) |-> !bank_o.write [* LoadDelay])
  else $error("nrx_adapt: bank write within the load delay");

  target_held_in_startup_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) word_blind |=> !levels_q.target_write)
  else $error("nrx_adapt: target written by a start-up word");

  for (genvar g = 0; g < NRX_GROUPS; g++) begin : gen_gear_check
    gear_count_bounded_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni) gear_count_q[g] <= (CountW'(1) << 15))
    else $error("nrx_adapt: gear count of group %0d past 2^15", g);
  end

  settled_only_owned_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (settled_q & ~owns_q) == '0)
  else $error("nrx_adapt: a group is settled while it does not run");
`endif

endmodule
