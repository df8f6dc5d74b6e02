// Settle windows and settled flags of the adaptation engine's groups.
module nrx_adapt_settle
  import nrx_pkg::*;
#(
    parameter nrx_cfg_t CFG = NRX_CFG_LR
) (
    input logic clk_i,
    input logic rst_ni,
    // Only the settle fields and the upper target limit are used here.
    // verilator lint_off UNUSEDSIGNAL
    input nrx_adapt_ctrl_t ctrl_i,
    // verilator lint_on UNUSEDSIGNAL
    // Only the levels and the target of the table are used here.
    // verilator lint_off UNUSEDSIGNAL
    input nrx_level_table_t table_i,
    // verilator lint_on UNUSEDSIGNAL
    input logic [NRX_GROUPS-1:0] run_i,  // group runs
    input logic [NRX_GROUPS-1:0] load_i,  // group loads its accumulators
    input logic [NRX_GROUPS-1:0] apply_i,  // group takes an update
    input logic flat_i,  // preset 0's rules in force
    input logic large_i,  // word had a large slicer error
    input logic flip_i,  // word decided the other polarity
    input logic [NRX_LEVELS-1:0] decided_i,  // decision of the word, one-hot
    input logic [NRX_MAX_TAPS-1:0][NRX_COEF_W-1:0] active_i,  // active bank, loaded taps
    input logic [CFG.taps-1:0][NRX_COEF_W-1:0] tap_i,  // integer part of each tap accumulator
    input logic [NRX_A_W-1:0] target_i,  // integer part of the target accumulator
    input logic [NRX_LEVELS-1:0][NRX_LVL_W-1:0] level_i,  // integer part of each level
    output logic [NRX_GROUPS-1:0] settled_o
);

  localparam int unsigned Taps = CFG.taps;
  localparam int unsigned Pre = CFG.pre_taps;
  localparam int unsigned CountW = 16;
  localparam int unsigned ShareW = CountW + 5;
  localparam int unsigned GroupFfe = NRX_GROUP_FFE;
  localparam int unsigned GroupTarget = NRX_GROUP_TARGET;
  localparam int unsigned GroupLevels = NRX_GROUP_LEVELS;
  localparam int unsigned GroupGain = NRX_GROUP_GAIN;

  // Same grouping as tap_group in nrx_adapt, and both must change together,
  // because the reference copy of a tap loads and closes with its group.
  function automatic int unsigned tap_group(int unsigned t, logic post);
    return (t == Pre || t == Pre - 1 || (post && t == Pre + 1)) ? GroupGain : GroupFfe;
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

  // WINDOW COUNTERS
  // Updates of one group are at least three edges apart, so the window is
  // closed on the edge after its last update from the registered values.
  // Every group counts its large errors, polarity changes and the decisions
  // on each level, one counter of each a flag.
  localparam int unsigned StreakW = 4;
  localparam int unsigned FlagLarge = 0;
  localparam int unsigned FlagFlip = 1;
  localparam int unsigned FlagLevel = 2;  // flags FlagLevel to FlagLevel + 3, one a level
  localparam int unsigned Flags = FlagLevel + NRX_LEVELS;
  localparam logic signed [NRX_LVL_W+1:0] OuterSpan = (NRX_LVL_W + 2)'(3 * NRX_SPACING);
  localparam logic signed [NRX_LVL_W+1:0] SpanMargin = (NRX_LVL_W + 2)'(NRX_SPACING / 8);

  typedef logic [Flags-1:0][CountW-1:0] flag_counts_t;

  logic         [     Flags-1:0]                 word_flags;
  logic         [NRX_GROUPS-1:0]                 close_q;
  logic         [NRX_GROUPS-1:0]                 settled_q;
  logic         [NRX_GROUPS-1:0][    CountW-1:0] count_q;
  flag_counts_t [NRX_GROUPS-1:0]                 flag_count_q;
  flag_counts_t [NRX_GROUPS-1:0]                 flag_window_q;
  logic         [NRX_GROUPS-1:0]                 decisions_mixed;
  logic         [NRX_GROUPS-1:0]                 shares_even;
  logic         [    CountW-1:0]                 window_size;
  logic         [    CountW-1:0]                 quarter_low_q;
  logic         [    CountW-1:0]                 quarter_high_q;
  logic         [    ShareW-1:0]                 share_low_q;
  logic         [    ShareW-1:0]                 share_high_q;
  logic         [NRX_GROUPS-1:0][   StreakW-1:0] streak_q;
  logic         [NRX_GROUPS-1:0][   StreakW-1:0] streak_next;
  logic         [NRX_GROUPS-1:0]                 window_good;
  logic         [    CountW-1:0]                 large_limit_q;
  logic                                          errors_off_q;
  logic         [NRX_GROUPS-1:0]                 window_end;
  logic         [NRX_GROUPS-1:0]                 still;
  logic         [      Taps-1:0][NRX_COEF_W-1:0] tap_ref_q;
  logic         [NRX_LEVELS-1:0][ NRX_LVL_W-1:0] level_ref_q;
  logic         [   NRX_A_W-1:0]                 target_ref_q;
  logic         [    CountW-1:0]                 window_last_q;

  always_comb begin
    word_flags = '0;
    word_flags[FlagLarge] = large_i;
    word_flags[FlagFlip] = flip_i;
    word_flags[FlagLevel+:NRX_LEVELS] = decided_i;
  end

  // WINDOW BOUNDS
  // Register the bounds derived from settle_window and settle_errors one edge
  // ahead of their use, because the shifts from the register field and the
  // compares behind them do not fit one cycle in the full build. A write of
  // either field reaches the window count and the settle test one edge later.
  always_comb begin
    window_size = CountW'(1) << ctrl_i.settle_window;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      window_last_q  <= '0;
      large_limit_q  <= '0;
      errors_off_q   <= 1'b0;
      quarter_low_q  <= '0;
      quarter_high_q <= '0;
      share_low_q    <= '0;
      share_high_q   <= '0;
    end else begin
      window_last_q  <= window_size - CountW'(1);
      large_limit_q  <= window_size >> ctrl_i.settle_errors;
      errors_off_q   <= ctrl_i.settle_errors == '0;
      quarter_low_q  <= window_size >> 2;
      quarter_high_q <= window_size - (window_size >> 2);
      share_low_q    <= (ShareW'(window_size) << 1) + ShareW'(window_size);
      share_high_q   <= (ShareW'(window_size) << 3) - ShareW'(window_size);
    end
  end

  // LEVEL SHARES AND MOVES
  // A level's share of the decisions lies within 15% and 35% of the window
  // when 20 n is within 3 W and 7 W, which needs no divide.
  always_comb begin
    for (int g = 0; g < NRX_GROUPS; g++) begin
      logic [CountW-1:0] outer;
      window_end[g] = apply_i[g] && (count_q[g] >= window_last_q);
      outer = flag_window_q[g][FlagLevel] + flag_window_q[g][FlagLevel+NRX_LEVELS-1];
      decisions_mixed[g] = (outer >= quarter_low_q) && (outer <= quarter_high_q) &&
          (flag_window_q[g][FlagFlip] >= quarter_low_q) &&
          (flag_window_q[g][FlagFlip] <= quarter_high_q);
      shares_even[g] = 1'b1;
      for (int m = 0; m < NRX_LEVELS; m++) begin
        logic [ShareW-1:0] share;
        share = (ShareW'(flag_window_q[g][FlagLevel+m]) << 4) +
            (ShareW'(flag_window_q[g][FlagLevel+m]) << 2);
        if (share < share_low_q || share > share_high_q) begin
          shares_even[g] = 1'b0;
        end
      end
    end

    still = '1;
    for (int t = 0; t < Taps; t++) begin
      still[tap_group(t, flat_i)] &=
          close_enough($signed(tap_i[t]), $signed(tap_ref_q[t]), ctrl_i.settle_limit);
    end
    still[GroupTarget] = close_enough(NRX_COEF_W'($signed(target_i)),
                                      NRX_COEF_W'($signed(target_ref_q)), ctrl_i.settle_limit);
    for (int m = 0; m < NRX_LEVELS; m++) begin
      still[GroupLevels] &= close_enough(
          NRX_COEF_W'($signed(
              level_i[m]
          )),
          NRX_COEF_W'($signed(
              level_ref_q[m]
          )),
          ctrl_i.settle_limit
      );
    end
  end

  // SPACING TEST
  // The levels in use must rise and be spread evenly, each spacing at least
  // half of every other one, and while the gain group owns the scale the
  // outer span must lie within D/8 of 3D. A lane stuck on a degenerate
  // constellation has small slicer errors and still coefficients, so only
  // these tests reject it.
  logic signed        [NRX_LVL_W+1:0] spacing       [NRX_LEVELS-1];
  logic signed        [NRX_LVL_W+1:0] span;
  logic                               levels_even;
  logic                               span_right;
  logic                               target_inside;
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
    span = spacing[0] + spacing[1] + spacing[2];
    span_right = !run_i[GroupGain] ||
        ((span >= OuterSpan - SpanMargin) && (span <= OuterSpan + SpanMargin));
    target_inside = $signed(table_i.target) < $signed(ctrl_i.target_max);
  end

  // GOOD WINDOWS
  // A good window moved no integer part by more than settle_limit, had no
  // more large errors than its limit, ended on evenly spread levels of the
  // design span and a target below its upper limit, and had a quarter to
  // three quarters of its decisions outer and of a new polarity, where random
  // data gives half, with 15% to 35% on every level. Decisions alternating on
  // one pair of levels fit samples near 0 at a near 1 with small errors, and
  // only the decision tests reject them. settled needs settle_count good
  // windows in a row.
  always_comb begin
    for (int g = 0; g < NRX_GROUPS; g++) begin
      window_good[g] = still[g] && (errors_off_q ||
                                    ((flag_window_q[g][FlagLarge] <= large_limit_q) &&
                                     levels_even && span_right && target_inside &&
                                     decisions_mixed[g] && shares_even[g]));
      if (!window_good[g]) begin
        streak_next[g] = '0;
      end else if (streak_q[g] == '1) begin
        streak_next[g] = streak_q[g];
      end else begin
        streak_next[g] = streak_q[g] + StreakW'(1);
      end
    end
  end

  // SETTLE FLAGS
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      close_q       <= '0;
      settled_q     <= '0;
      count_q       <= '0;
      flag_count_q  <= '0;
      flag_window_q <= '0;
      streak_q      <= '0;
    end else begin
      for (int g = 0; g < NRX_GROUPS; g++) begin
        if (!run_i[g] || load_i[g]) begin
          close_q[g]       <= 1'b0;
          settled_q[g]     <= 1'b0;
          count_q[g]       <= '0;
          flag_count_q[g]  <= '0;
          flag_window_q[g] <= '0;
          streak_q[g]      <= '0;
        end else begin
          close_q[g] <= window_end[g];
          if (close_q[g]) begin
            streak_q[g]  <= streak_next[g];
            settled_q[g] <= window_good[g] && (streak_next[g] >= ctrl_i.settle_count);
          end
          for (int f = 0; f < Flags; f++) begin
            if (window_end[g]) begin
              flag_count_q[g][f]  <= '0;
              flag_window_q[g][f] <= flag_count_q[g][f] + CountW'(word_flags[f]);
            end else if (apply_i[g]) begin
              flag_count_q[g][f] <= flag_count_q[g][f] + CountW'(word_flags[f]);
            end
          end
          if (window_end[g]) begin
            count_q[g] <= '0;
          end else if (apply_i[g]) begin
            count_q[g] <= count_q[g] + CountW'(1);
          end
        end
      end
    end
  end

  // REFERENCE COPIES
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tap_ref_q    <= '0;
      level_ref_q  <= '0;
      target_ref_q <= '0;
    end else begin
      for (int t = 0; t < Taps; t++) begin
        if (load_i[tap_group(t, flat_i)]) begin
          tap_ref_q[t] <= active_i[t];
        end else if (close_q[tap_group(t, flat_i)]) begin
          tap_ref_q[t] <= tap_i[t];
        end
      end
      if (load_i[GroupTarget]) begin
        target_ref_q <= table_i.target;
      end else if (close_q[GroupTarget]) begin
        target_ref_q <= target_i;
      end
      for (int m = 0; m < NRX_LEVELS; m++) begin
        if (load_i[GroupLevels]) begin
          level_ref_q[m] <= table_i.level[m];
        end else if (close_q[GroupLevels]) begin
          level_ref_q[m] <= level_i[m];
        end
      end
    end
  end

  assign settled_o = settled_q;

  // ASSERTIONS
`ifndef SYNTHESIS
  for (genvar g = 0; g < NRX_GROUPS; g++) begin : gen_streak_check
    settled_with_streak_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni) settled_q[g] |-> streak_q[g] != '0)
    else $error("nrx_adapt_settle: group %0d settled without a good window in its streak", g);
  end
`endif

endmodule
