// Time-shared sign-sign LMS engine for the FFE taps, the gain, the target and the levels.
module nrx_adapt
  import nrx_pkg::*;
  import nrx_preset_pkg::*;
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
    input  logic                                                data_step_i,
    input  logic             [NRX_PRESET_W-1:0]                 preset_i,
    output nrx_bank_req_t                                       bank_o,
    output nrx_levels_ctrl_t                                    levels_o,
    output logic             [  NRX_GROUPS-1:0]                 owns_o,
    output nrx_adapt_stat_t                                     stat_o
);

  localparam int unsigned Taps = CFG.taps;
  localparam int unsigned Pre = CFG.pre_taps;
  localparam int unsigned Frac = NRX_ADAPT_FRAC;
  localparam int unsigned TapAccW = NRX_COEF_W + Frac;
  localparam int unsigned TargetAccW = NRX_A_W + Frac;
  localparam int unsigned LevelAccW = NRX_LVL_W + Frac;
  localparam int unsigned TapW = $clog2(NRX_MAX_TAPS);
  localparam int unsigned IndexW = $clog2(Taps);
  localparam int unsigned LoadDelay = 4;  // edges from ownership to the accumulator load
  localparam int unsigned AgeW = $clog2(LoadDelay + 1);
  localparam int unsigned CountW = 16;
  localparam int unsigned GroupFfe = NRX_GROUP_FFE;
  localparam int unsigned GroupTarget = NRX_GROUP_TARGET;
  localparam int unsigned GroupLevels = NRX_GROUP_LEVELS;
  localparam int unsigned GroupGain = NRX_GROUP_GAIN;
  localparam int unsigned TieShift = 3;  // the first pre-cursor steps 1/8 LSB an update
  localparam int unsigned TieW = 2 * NRX_COEF_W + 1;

  typedef logic signed [TapAccW-1:0] tap_acc_t;
  typedef logic signed [TargetAccW-1:0] target_acc_t;
  typedef logic signed [LevelAccW-1:0] level_acc_t;
  typedef logic [IndexW-1:0] index_t;

  localparam logic signed [NRX_LVL_W-1:0] ResetLevel[NRX_LEVELS] = '{
      -NRX_LVL_W'(3 * NRX_SPACING / 2),
      -NRX_LVL_W'(NRX_SPACING / 2),
      NRX_LVL_W'(NRX_SPACING / 2),
      NRX_LVL_W'(3 * NRX_SPACING / 2)
  };

  // The main cursor and the first pre-cursor belong to the gain group, and so
  // does the first post-cursor while preset 0 ties it.
  function automatic int unsigned tap_group(int unsigned t, logic post);
    return (t == Pre || t == Pre - 1 || (post && t == Pre + 1)) ? GroupGain : GroupFfe;
  endfunction

  // ERROR PIPELINE (EDGES 3 TO 9)
  logic                            run_gain;
  logic                            word_valid;
  logic                            word_blind;
  logic                            word_couple;
  logic                            word_large;
  logic [NRX_LEVELS-1:0]           word_decided;
  logic                            word_flip;
  logic [           1:0]           word_group;
  logic [NRX_LEVELS-1:0]           word_write;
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
      .couple_i      (run_gain),
      .step_i        (step),
      .valid_o       (word_valid),
      .blind_o       (word_blind),
      .couple_o      (word_couple),
      .large_o       (word_large),
      .decided_o     (word_decided),
      .flip_o        (word_flip),
      .group_o       (word_group),
      .level_write_o (word_write),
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
  logic                            flat;  // preset 0's rules in force
  logic [NRX_GROUPS-1:0]           owns_q;
  logic [NRX_GROUPS-1:0]           loaded_q;
  logic [NRX_GROUPS-1:0][AgeW-1:0] age_q;

  always_comb begin
    for (int g = 0; g < NRX_GROUPS; g++) begin
      run[g]  = dp_rst_ni && !ctrl_i.freeze[g] && !seq_freeze_i[g];
      load[g] = run[g] && !loaded_q[g] && (age_q[g] == AgeW'(LoadDelay));
    end
    run_gain = run[GroupGain];
    flat = run_gain && (preset_i == '0);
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
  // The gain group takes the turns of the FFE group. The target holds in
  // start-up mode, and so do the levels while the gain group owns the scale,
  // so their turns are lost there.
  logic [NRX_GROUPS-1:0] apply;

  always_comb begin
    for (int g = 0; g < NRX_GROUPS; g++) begin
      apply[g] = word_valid && !low_density_i && loaded_q[g] && run[g] &&
          (32'(word_group) == ((g == GroupGain) ? GroupFfe : g));
    end
    apply[GroupTarget] = apply[GroupTarget] && !word_blind;
    apply[GroupLevels] = apply[GroupLevels] && !(word_blind && word_couple);
  end

  // GEAR AND DATA-MODE STEP
  // The FFE group counts its applied updates from its load. While the count
  // is below 2^gear_length the error stage takes gear_step instead of the
  // group's step, and otherwise data_step while the sequencer is in data
  // mode. The group updates at most every third edge, so the count read
  // before edge 9 is still the count before the update at edge 10.
  logic [CountW-1:0] gear_count_q;
  logic [CountW-1:0] gear_last;
  logic              gear;

  always_comb begin
    gear_last = (CountW'(1) << ctrl_i.gear_length);
    gear = (ctrl_i.gear_length != '0) && (gear_count_q < gear_last);
    step = ctrl_i.step;
    if (gear) begin
      step[GroupFfe] = ctrl_i.gear_step;
    end else if (data_step_i) begin
      step[GroupFfe] = ctrl_i.data_step;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      gear_count_q <= '0;
    end else if (!run[GroupFfe] || load[GroupFfe]) begin
      gear_count_q <= '0;
    end else if (apply[GroupFfe] && !gear_count_q[CountW-1]) begin
      gear_count_q <= gear_count_q + CountW'(1);
    end
  end

  // PHASE TIE
  // The first pre-cursor steps towards the preset's ratio to the main cursor,
  // in the direction of p(-1).c(0) - p(0).c(-1). The sign is registered from
  // the integer parts one edge ahead, which still holds at the update edge
  // because the gain group updates at most every third edge. While preset 0
  // runs with the gain group, the first post-cursor is tied the same way and
  // the target is held.
  tap_acc_t    [Taps-1:0] tap_acc_q;
  tap_acc_t    [Taps-1:0] tap_acc_d;
  logic signed [TieW-1:0] tie_goal;
  logic        [     1:0] tie_q;  // {nonzero, negative}
  logic        [     1:0] post_tie_q;  // {nonzero, negative}
  logic        [Frac+1:0] tie_delta;
  logic        [Frac+1:0] post_delta;
  nrx_coef_t              tie_first;
  nrx_coef_t              tie_main;
  nrx_coef_t              post_value;

  always_comb begin
    tie_first = nrx_preset_tap(CFG, 32'(preset_i), Pre - 1);
    tie_main = nrx_preset_tap(CFG, 32'(preset_i), Pre);
    tie_goal = TieW'(tie_first) * TieW'($signed(tap_acc_q[Pre][TapAccW-1-:NRX_COEF_W])) -
        TieW'(tie_main) * TieW'($signed(tap_acc_q[Pre-1][TapAccW-1-:NRX_COEF_W]));
  end

  // Preset 0's first post-cursor is 0 and its main cursor positive, so the
  // post-cursor's goal -p(0).c(1) has the sign of -c(1) and needs no multiply.
  assign post_value = tap_acc_q[Pre+1][TapAccW-1-:NRX_COEF_W];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tie_q      <= '0;
      post_tie_q <= '0;
    end else begin
      tie_q      <= {|tie_goal, tie_goal[TieW-1]};
      post_tie_q <= {|post_value, !post_value[NRX_COEF_W-1]};
    end
  end

  always_comb begin
    tie_delta  = '0;
    post_delta = '0;
    if (tie_q[1]) begin
      tie_delta = tie_q[0] ? -((Frac + 2)'(1) << (Frac - TieShift)) :
          ((Frac + 2)'(1) << (Frac - TieShift));
    end
    if (post_tie_q[1]) begin
      post_delta = post_tie_q[0] ? -((Frac + 2)'(1) << (Frac - TieShift)) :
          ((Frac + 2)'(1) << (Frac - TieShift));
    end
  end

  // TAP ACCUMULATORS
  // A step is at most 2^Frac, so a sum leaves the range by one bit at most.
  function automatic tap_acc_t tap_sum(tap_acc_t acc, logic [Frac+1:0] delta);
    logic signed [TapAccW:0] sum;
    sum = (TapAccW + 1)'(acc) + (TapAccW + 1)'($signed(delta));
    if (sum[TapAccW] != sum[TapAccW-1]) begin
      return {sum[TapAccW], {(TapAccW - 1) {!sum[TapAccW]}}};
    end
    return sum[TapAccW-1:0];
  endfunction

  // The first post-cursor adds both its FFE step and its preset 0 tie, and
  // flat selects between the saturated sums. Flat is decoded from the
  // datapath reset and the freezes and arrives too late to select the adder
  // input.
  tap_acc_t post_tied;

  always_comb begin
    for (int t = 0; t < Taps; t++) begin
      tap_acc_d[t] = tap_sum(tap_acc_q[t], (t == Pre - 1) ? tie_delta : tap_delta[t]);
    end
    post_tied = tap_sum(tap_acc_q[Pre+1], post_delta);
    if (flat) begin
      tap_acc_d[Pre+1] = post_tied;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tap_acc_q <= '0;
    end else begin
      for (int t = 0; t < Taps; t++) begin
        if (load[tap_group(t, flat)]) begin
          tap_acc_q[t] <= {active_i[t], Frac'(0)};
        end else if (apply[tap_group(t, flat)]) begin
          tap_acc_q[t] <= tap_acc_d[t];
        end
      end
    end
  end

  // TARGET ACCUMULATOR
  // An update is held within target_min and target_max, which lie inside the
  // accumulator's range, so the clamp also saturates. The held target of
  // preset 0 still takes its turns, so that its settle windows close.
  target_acc_t                target_acc_q;
  target_acc_t                target_acc_d;
  logic signed [TargetAccW:0] target_low;
  logic signed [TargetAccW:0] target_high;

  always_comb begin
    logic signed [TargetAccW:0] sum;
    sum = (TargetAccW + 1)'(target_acc_q) + (TargetAccW + 1)'($signed(target_delta));
    target_low = (TargetAccW + 1)'($signed({ctrl_i.target_min, Frac'(0)}));
    target_high = (TargetAccW + 1)'($signed({ctrl_i.target_max, Frac'(0)}));
    if (sum < target_low) begin
      target_acc_d = TargetAccW'(target_low);
    end else if (sum > target_high) begin
      target_acc_d = TargetAccW'(target_high);
    end else begin
      target_acc_d = sum[TargetAccW-1:0];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      target_acc_q <= '0;
    end else if (load[GroupTarget]) begin
      target_acc_q <= {table_i.target, Frac'(0)};
    end else if (apply[GroupTarget] && !flat) begin
      target_acc_q <= target_acc_d;
    end
  end

  // LEVEL ACCUMULATORS
  // A coupled outer update moves both outer levels or neither, so that their
  // span stays exact when one of them would saturate.
  //
  // Each sum is split below the step's sign bit. The upper part and its
  // overflow are formed for both carries from the registers, and the carry of
  // the lower part picks one, so the outer pair's hold waits on a short carry
  // rather than on the whole sum.
  localparam int unsigned LevelLowW = Frac + 2;
  localparam int unsigned LevelHighW = LevelAccW - LevelLowW + 1;  // with the sum's extra bit

  level_acc_t [NRX_LEVELS-1:0] level_acc_q;
  level_acc_t [NRX_LEVELS-1:0] level_acc_d;
  logic       [NRX_LEVELS-1:0] level_over;
  logic                        pair_held;

  always_comb begin
    for (int m = 0; m < NRX_LEVELS; m++) begin
      logic        [   LevelLowW:0] low;  // lower sum and its carry
      logic signed [LevelHighW-1:0] high_base;
      logic signed [LevelHighW-1:0] high_carry;
      logic signed [LevelHighW-1:0] high;
      logic                         over_base;
      logic                         over_carry;

      low = {1'b0, level_acc_q[m][LevelLowW-1:0]} + {1'b0, level_delta[m][LevelLowW-1:0]};
      high_base = LevelHighW'($signed(level_acc_q[m][LevelAccW-1:LevelLowW])) -
          LevelHighW'(level_delta[m][LevelLowW]);
      high_carry = high_base + LevelHighW'(1);
      over_base = high_base[LevelHighW-1] != high_base[LevelHighW-2];
      over_carry = high_carry[LevelHighW-1] != high_carry[LevelHighW-2];
      high = low[LevelLowW] ? high_carry : high_base;
      level_over[m] = low[LevelLowW] ? over_carry : over_base;
      if (level_over[m]) begin
        level_acc_d[m] = {high[LevelHighW-1], {(LevelAccW - 1) {!high[LevelHighW-1]}}};
      end else begin
        level_acc_d[m] = {high[LevelHighW-2:0], low[LevelLowW-1:0]};
      end
    end
    pair_held = word_couple && !word_blind && (level_over[0] || level_over[NRX_LEVELS-1]);
    if (pair_held) begin
      level_acc_d[0] = level_acc_q[0];
      level_acc_d[NRX_LEVELS-1] = level_acc_q[NRX_LEVELS-1];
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
        levels_q.level_write <= word_write;
        for (int m = 0; m < NRX_LEVELS; m++) begin
          if (word_write[m]) begin
            levels_q.level_value[m] <= level_acc_d[m][LevelAccW-1-:NRX_LVL_W];
          end
        end
      end
      if (apply[GroupTarget] && !flat) begin
        levels_q.target_write <= 1'b1;
        levels_q.target_value <= target_acc_d[TargetAccW-1-:NRX_A_W];
      end
    end
  end

  assign levels_o = levels_q;

  // BANK BURSTS
  // The FFE and gain groups share the bursts. A burst copies the integer part
  // of every tap at its start and presents those of the groups then loaded,
  // one a cycle in increasing tap order, the swap riding on the last. It ends
  // without its swap when a group it writes stops or either group loads,
  // because its copy predates the load. The interval is at least the longest
  // burst the live groups can have, whichever taps preset 0 gives the gain
  // group, so that a change of preset inside a burst never starts the next
  // burst before this one ends.
  //
  // The swap is dropped already in the cycle before that edge, because the
  // FFE takes it there. A cut burst leaves some taps in the shadow bank, so
  // the next burst presents every tap, those of the other groups with their
  // active values, and no swap activates a tap of the cut burst.
  localparam int unsigned Adapted = Taps - 2;
  localparam int unsigned FirstAdapted = (Pre == 1) ? 2 : 0;
  localparam int unsigned GainBurst = 3;  // longest burst of the gain group alone

  logic   [CountW-1:0]                 timer_q;
  logic                                wide;  // a cut is pending or a burst of every tap runs
  logic                                reach_bank;
  logic                                reach_all;
  logic                                ready_ffe;
  logic                                ready_gain;
  logic                                ready_both;
  logic   [       1:0]                 live_groups;  // {gain, FFE} loaded and running
  logic   [       1:0]                 burst_groups_q;  // groups copied from their accumulators
  logic                                burst_post_q;  // the first post-cursor is the gain group's
  logic                                burst_full_q;  // the burst presents every tap
  logic                                restore_q;  // a burst was cut since the last swap
  logic                                bank_run;
  logic                                bank_load;
  logic                                burst_cut;
  logic                                burst_end;
  logic                                start;
  logic                                burst_start;  // a burst starts at this edge
  logic                                burst_q;
  logic                                last;
  index_t                              index_q;
  index_t                              first_index;
  index_t                              next_index;
  logic   [  Taps-1:0][NRX_COEF_W-1:0] copy_q;

  always_comb begin
    live_groups = {loaded_q[GroupGain] && run[GroupGain], loaded_q[GroupFfe] && run[GroupFfe]};
    bank_run = run[GroupFfe] || run[GroupGain];
    bank_load = load[GroupFfe] || load[GroupGain];
    burst_cut = (burst_groups_q[0] && !run[GroupFfe]) || (burst_groups_q[1] && !run[GroupGain]);
    burst_end = !bank_run || bank_load || burst_cut;

    // The timer is compared from registers alone with the interval of each
    // set of live groups, and the live groups then pick one result. They
    // decode the datapath reset and the freezes, and arrive too late to
    // form the interval ahead of the comparison.
    wide = restore_q || (burst_q && burst_full_q);
    reach_bank = ({1'b0, timer_q} + (CountW + 1)'(1)) >= {1'b0, ctrl_i.bank_interval};
    reach_all = timer_q >= CountW'(Taps - 1);
    ready_ffe = reach_bank && (wide ? reach_all : (timer_q >= CountW'(Adapted - 1)));
    ready_gain = reach_bank && (wide ? reach_all : (timer_q >= CountW'(GainBurst - 1)));
    ready_both = reach_bank && reach_all;
    case (live_groups)
      2'b01:   start = ready_ffe;
      2'b10:   start = ready_gain;
      2'b11:   start = ready_both;
      default: start = 1'b0;
    endcase
    // A cut edge can meet the interval of the groups left live, but no burst
    // starts there, so the timer counts on through it.
    burst_start = start && !burst_end;

    if (restore_q) begin
      first_index = '0;
    end else if (!live_groups[1]) begin
      first_index = index_t'(FirstAdapted) + index_t'(Pre == 1 && flat);
    end else begin
      first_index = live_groups[0] ? '0 : index_t'(Pre - 1);
    end
    if (!burst_full_q && burst_groups_q == 2'b01 && (32'(index_q) + 2 == Pre)) begin
      next_index = index_q + index_t'(3) + index_t'(burst_post_q);
    end else begin
      next_index = index_q + index_t'(1);
    end
    last = (burst_full_q || burst_groups_q[0]) ? (32'(index_q) == Taps - 1) :
        (32'(index_q) == Pre + 32'(burst_post_q));
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      timer_q        <= '0;
      burst_q        <= 1'b0;
      burst_groups_q <= '0;
      burst_post_q   <= 1'b0;
      burst_full_q   <= 1'b0;
      restore_q      <= 1'b0;
      index_q        <= '0;
    end else begin
      if (!bank_run || bank_load || burst_start) begin
        timer_q <= '0;
      end else if ((live_groups != '0) && (timer_q != '1)) begin
        timer_q <= timer_q + CountW'(1);
      end

      if (burst_q && burst_end) begin
        restore_q <= 1'b1;
      end else if (burst_q && last) begin
        restore_q <= 1'b0;
      end

      if (burst_end) begin
        burst_q        <= 1'b0;
        burst_groups_q <= '0;
        index_q        <= '0;
      end else if (start) begin
        burst_q        <= 1'b1;
        burst_groups_q <= live_groups;
        burst_post_q   <= flat;
        burst_full_q   <= restore_q;
        index_q        <= first_index;
      end else if (burst_q) begin
        if (last) begin
          burst_q        <= 1'b0;
          burst_groups_q <= '0;
          index_q        <= '0;
        end else begin
          index_q <= next_index;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (start) begin
      for (int t = 0; t < Taps; t++) begin
        if (live_groups[tap_group(t, flat) == GroupGain]) begin
          copy_q[t] <= tap_acc_q[t][TapAccW-1-:NRX_COEF_W];
        end else begin
          copy_q[t] <= active_i[t];
        end
      end
    end
  end

  always_comb begin
    bank_o = '0;
    for (int t = 0; t < Taps; t++) begin
      if (burst_q && (index_q == index_t'(t))) begin
        bank_o.write = 1'b1;
        bank_o.tap   = TapW'(t);
        bank_o.value = copy_q[t];
        bank_o.swap  = last && !burst_end;
      end
    end
  end

  // SETTLE WINDOWS
  logic [      Taps-1:0][NRX_COEF_W-1:0] tap_value;
  logic [   NRX_A_W-1:0]                 target_value;
  logic [NRX_LEVELS-1:0][ NRX_LVL_W-1:0] level_value;
  logic [NRX_GROUPS-1:0]                 settled;

  always_comb begin
    for (int t = 0; t < Taps; t++) begin
      tap_value[t] = tap_acc_q[t][TapAccW-1-:NRX_COEF_W];
    end
    for (int m = 0; m < NRX_LEVELS; m++) begin
      level_value[m] = level_acc_q[m][LevelAccW-1-:NRX_LVL_W];
    end
    target_value = target_acc_q[TargetAccW-1-:NRX_A_W];
  end

  nrx_adapt_settle #(
      .CFG(CFG)
  ) u_settle (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .ctrl_i   (ctrl_i),
      .table_i  (table_i),
      .run_i    (run),
      .load_i   (load),
      .apply_i  (apply),
      .flat_i   (flat),
      .large_i  (word_large),
      .flip_i   (word_flip),
      .decided_i(word_decided),
      .active_i (active_i),
      .tap_i    (tap_value),
      .target_i (target_value),
      .level_i  (level_value),
      .settled_o(settled)
  );

  // STATUS
  nrx_adapt_stat_t stat;

  always_comb begin
    stat = '0;
    stat.running = owns_q;
    stat.settled = settled;
    for (int t = 0; t < Taps; t++) begin
      stat.tap[t] = tap_value[t];
    end
    stat.level  = level_value;
    stat.target = target_value;
  end

  assign stat_o = stat;

  // ASSERTIONS
`ifndef SYNTHESIS
  bank_write_owned_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      bank_o.write |-> owns_q[GroupFfe] || owns_q[GroupGain])
  else $error("nrx_adapt: bank write presented without ownership of the bank");

  bank_swap_with_write_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) bank_o.swap |-> bank_o.write)
  else $error("nrx_adapt: swap presented without the last tap write");

  burst_writes_loaded_groups_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      bank_o.write && burst_groups_q[tap_group(32'(bank_o.tap), burst_post_q) == GroupGain] |->
      loaded_q[tap_group(32'(bank_o.tap), burst_post_q)] &&
      owns_q[tap_group(32'(bank_o.tap), burst_post_q)])
  else $error("nrx_adapt: burst writes an accumulator of a group that is not loaded");

  bank_tap_in_range_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) bank_o.write |-> 32'(bank_o.tap) < Taps)
  else $error("nrx_adapt: write beyond the last tap");

  level_write_owned_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (levels_q.level_write != '0) |-> owns_q[GroupLevels])
  else $error("nrx_adapt: level write presented without ownership");

  target_write_owned_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) levels_q.target_write |-> owns_q[GroupTarget])
  else $error("nrx_adapt: target write presented without ownership");

  level_or_target_write_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !((levels_q.level_write != '0) && levels_q.target_write))
  else $error("nrx_adapt: a level and the target written on one edge");

  outer_span_kept_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      apply[GroupLevels] && word_couple |=>
      $signed(
      level_acc_q[NRX_LEVELS-1]
  ) - $signed(
      level_acc_q[0]
  ) == $past(
      $signed(level_acc_q[NRX_LEVELS-1]) - $signed(level_acc_q[0])
  ))
  else $error("nrx_adapt: a coupled level update changed the outer span");

  for (genvar g = 0; g < NRX_GROUPS; g++) begin : gen_load_check
    if (g == GroupFfe || g == GroupGain) begin : gen_tap_group
      no_write_before_load_a :
      assert property (@(posedge clk_i) disable iff (!rst_ni) $rose(
          owns_q[g]
      ) |-> !(bank_o.write && burst_groups_q[g == GroupGain] && (tap_group(
          32'(bank_o.tap), burst_post_q
      ) == g)) [* LoadDelay])
      else $error("nrx_adapt: accumulator of group %0d written within its load delay", g);
    end
  end

  target_held_in_startup_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) word_blind |=> !levels_q.target_write)
  else $error("nrx_adapt: target written by a start-up word");

  target_within_limits_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) apply[GroupTarget] && !flat |=> ($signed(
      target_acc_q[TargetAccW-1-:NRX_A_W]
  ) >= $signed(
      $past(ctrl_i.target_min)
  )) && ($signed(
      target_acc_q[TargetAccW-1-:NRX_A_W]
  ) <= $signed(
      $past(ctrl_i.target_max)
  )) || ($past(
      ctrl_i.target_min
  ) > $past(
      ctrl_i.target_max
  )))
  else $error("nrx_adapt: target update left its limits");

  gear_count_bounded_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) gear_count_q <= (CountW'(1) << 15))
  else $error("nrx_adapt: gear count past 2^15");

  flat_target_held_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) flat |=> !levels_q.target_write)
  else $error("nrx_adapt: target written while preset 0 holds it");

  flat_post_zero_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) nrx_preset_tap(CFG, 0, Pre + 1) == '0)
  else $error("nrx_adapt: preset 0 has a first post-cursor, which the post-cursor tie takes as 0");

  settled_only_owned_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (settled & ~owns_q) == '0)
  else $error("nrx_adapt: a group is settled while it does not run");
`endif

endmodule
