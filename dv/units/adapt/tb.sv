// Adaptation engine unit testbench: reference model of the engine, random, closed-loop and directed runs.
`include "nrx_typedef.svh"

module tb;
  import nrx_pkg::*;
  import nrx_preset_pkg::*;

`ifdef NRX_ADAPT_TB_P128
  localparam nrx_cfg_t CFG = NRX_CFG_LR;
`elsif NRX_ADAPT_TB_P128_LL
  localparam nrx_cfg_t CFG = NRX_CFG_LL;
`elsif NRX_ADAPT_TB_LL
  localparam nrx_cfg_t CFG = NRX_CFG_LL_P8;
`elsif NRX_ADAPT_TB_P4
  localparam nrx_cfg_t CFG = NRX_CFG_LL_P4;
`else
  localparam nrx_cfg_t CFG = NRX_CFG_LR_P8;
`endif

  localparam int P = CFG.par;
  localparam int Taps = CFG.taps;
  localparam int Pre = CFG.pre_taps;
  localparam int Post = Taps - 1 - Pre;
  localparam int M = Taps - 2;
  localparam int FracBits = 15;
  localparam int Hist = 16;
  localparam int Watchdog = 400000;
  localparam int Ffe = 0;
  localparam int Target = 1;
  localparam int Lvl = 2;
  localparam int Gain = 3;
  localparam int Groups = 4;
  localparam int Spacing = 24;

  `NRX_TYPEDEF_ALL(CFG)

  // DESIGN AND LANE NEIGHBOURS
  logic                                                clk = 1'b0;
  logic                                                rst_n;
  logic                                                dp_rst_n;
  nrx_sample_word_t                                    x_word;
  nrx_eq_word_t                                        rand_y;
  nrx_dec_word_t                                       rand_dec;
  nrx_level_table_t                                    rand_table;
  logic             [NRX_MAX_TAPS-1:0][NRX_COEF_W-1:0] rand_active;
  logic                                                low_density;
  nrx_adapt_ctrl_t                                     ctrl;
  logic             [  NRX_GROUPS-1:0]                 seq_freeze;
  logic                                                data_step;  // the sequencer's data mode
  logic             [NRX_PRESET_W-1:0]                 preset;
  nrx_bank_req_t                                       bank_adapt;
  nrx_levels_ctrl_t                                    levels_adapt;
  logic             [  NRX_GROUPS-1:0]                 owns;
  nrx_adapt_stat_t                                     stat;

  nrx_eq_word_t                                        y_in;
  nrx_dec_word_t                                       dec_in;
  nrx_level_table_t                                    table_in;
  logic             [NRX_MAX_TAPS-1:0][NRX_COEF_W-1:0] active_in;

  nrx_eq_word_t                                        ffe_y;
  nrx_ffe_stat_t                                       ffe_stat;
  nrx_bank_req_t                                       bank_apb;
  nrx_levels_ctrl_t                                    levels_apb;
  nrx_level_table_t                                    level_table;
  nrx_levels_stat_t                                    levels_stat;
  nrx_dec_word_t                                       dfe_dec;
  nrx_dfe_ctrl_t                                       dfe_ctrl;

  bit                                                  closed_loop;
  logic                                                bank_owned;

  always #2 clk = !clk;

  assign bank_owned = owns[NRX_GROUP_FFE] || owns[NRX_GROUP_GAIN];

  assign y_in      = closed_loop ? ffe_y : rand_y;
  assign dec_in    = closed_loop ? dfe_dec : rand_dec;
  assign table_in  = closed_loop ? level_table : rand_table;
  assign active_in = closed_loop ? ffe_stat.active : rand_active;

  nrx_adapt #(
      .CFG       (CFG),
      .x_word_t  (nrx_sample_word_t),
      .y_word_t  (nrx_eq_word_t),
      .dec_word_t(nrx_dec_word_t)
  ) u_dut (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .dp_rst_ni    (dp_rst_n),
      .x_i          (x_word),
      .y_i          (y_in),
      .dec_i        (dec_in),
      .table_i      (table_in),
      .low_density_i(low_density),
      .active_i     (active_in),
      .ctrl_i       (ctrl),
      .seq_freeze_i (seq_freeze),
      .data_step_i  (data_step),
      .preset_i     (preset),
      .bank_o       (bank_adapt),
      .levels_o     (levels_adapt),
      .owns_o       (owns),
      .stat_o       (stat)
  );

  nrx_ffe #(
      .CFG     (CFG),
      .x_word_t(nrx_sample_word_t),
      .y_word_t(nrx_eq_word_t)
  ) u_ffe (
      .clk_i       (clk),
      .rst_ni      (rst_n),
      .dp_rst_ni   (dp_rst_n),
      .x_i         (x_word),
      .y_o         (ffe_y),
      .bank_apb_i  (bank_apb),
      .bank_adapt_i(bank_adapt),
      .adapt_owns_i(bank_owned),
      .preset_i    ('0),
      .stat_o      (ffe_stat)
  );

  // Every FFE word against the bank that the requests built, as in the proof.
  nrx_ffe_no_mix_check #(
      .CFG(CFG)
  ) u_no_mix (
      .clk_i       (clk),
      .rst_ni      (rst_n),
      .dp_rst_ni   (dp_rst_n),
      .x_valid_i   (x_word.valid),
      .x_sample_i  (x_word.sample),
      .bank_apb_i  (bank_apb),
      .bank_adapt_i(bank_adapt),
      .adapt_owns_i(bank_owned),
      .preset_i    ('0),
      .y_valid_i   (ffe_y.valid),
      .y_sample_i  (ffe_y.sample),
      .stat_i      (ffe_stat)
  );

  nrx_levels #(
      .CFG(CFG)
  ) u_levels (
      .clk_i   (clk),
      .rst_ni  (rst_n),
      .apb_i   (levels_apb),
      .adapt_i (levels_adapt),
      .preset_i('0),
      .table_o (level_table),
      .stat_o  (levels_stat)
  );

  nrx_dfe_la #(
      .CFG       (CFG),
      .y_word_t  (nrx_eq_word_t),
      .dec_word_t(nrx_dec_word_t)
  ) u_dfe (
      .clk_i  (clk),
      .rst_ni (dp_rst_n),
      .y_i    (ffe_y),
      .table_i(level_table),
      .ctrl_i (dfe_ctrl),
      .dec_o  (dfe_dec)
  );

  // REFERENCE MODEL
  // Written from the unit note. Every input is recorded by the edge it sits
  // before, and the model computes the state after each edge from them.
  typedef struct {
    bit valid;
    int sample[P];
  } xword_t;

  typedef struct {
    bit valid;
    int symbol[P];
  } dword_t;

  typedef struct {
    int level[4];
    int target;
    int threshold[3];
    int reference[4][4];
  } table_t;

  xword_t h_x              [Hist];
  int     h_y              [Hist] [     P];
  dword_t h_dec            [Hist];
  table_t h_table          [Hist];
  int     h_slot           [Hist];
  int     h_turn           [Hist];
  int     h_seed           [Hist];
  int     h_step           [Hist] [Groups];
  bit     h_blind          [Hist];
  bit     h_couple         [Hist];
  bit     h_gear           [Hist];

  int     model_edge;  // number of the edge being modelled
  int     slot_count;
  int     turn_count;
  int     seed;

  // engine state after the last edge
  bit     m_owns           [Groups];
  bit     m_loaded         [Groups];
  int     m_run_edges      [Groups];
  longint m_tap            [  Taps];
  longint m_target;
  longint m_level          [     4];
  int     m_tie;  // sign of the phase tie, registered from the taps
  int     m_post_tie;  // sign of preset 0's first post-cursor tie
  bit     m_flat;  // preset 0's rules in force at this edge
  bit     m_burst_post;  // the burst takes the first post-cursor as the gain group's
  int     m_timer;
  int     m_burst;  // tap presented after the last edge, -1 for none
  bit     m_burst_ffe;  // the burst copied the FFE group's accumulators
  bit     m_burst_gain;  // and the gain group's
  bit     m_burst_full;  // the burst presents every tap, after a cut
  bit     m_restore;  // a burst was cut since the last swap
  bit     m_swap;  // the FFE took the engine's swap at the last edge
  int     m_whole          [  Taps];  // active bank of the last whole burst, engine writes alone
  logic   swap_taken;  // the engine's swap as the FFE took it at the last edge
  int     m_copy           [  Taps];
  int     m_count          [Groups];
  int     m_held_window;  // settle_window before the last edge
  int     m_held_errors;  // settle_errors before the last edge
  bit     m_held_valid;
  int     m_large_count    [Groups];
  int     m_large_window   [Groups];
  int     m_flip_count     [Groups];
  int     m_flip_window    [Groups];
  int     m_decision_count [Groups] [     4];
  int     m_decision_window[Groups] [     4];
  int     m_streak         [Groups];
  int     m_gear_count;
  bit     m_close          [Groups];
  bit     m_settled        [Groups];
  int     m_tap_ref        [  Taps];
  int     m_level_ref      [     4];
  int     m_target_ref;
  bit     m_level_write    [     4];
  int     m_level_value    [     4];
  bit     m_target_write;
  int     m_target_value;

  // coverage
  int     cov_load         [Groups];
  int     cov_apply        [Groups];
  int     cov_held_low_density;
  int     cov_burst_start;
  int     cov_burst_swap;
  int     cov_burst_cut;
  int     cov_swap_dropped;
  int     cov_burst_full;
  int     cov_burst_masked;
  int     cov_tap_sat_high;
  int     cov_tap_sat_low;
  int     cov_level_sat;
  int     cov_pair_move;
  int     cov_pair_held;
  int     cov_tie_move;
  int     cov_post_tie_move;
  int     cov_data_step_edges;
  int     cov_flat_edges;
  int     cov_flat_target_held;
  int     cov_target_clamp;
  int     cov_settled_rise;
  int     cov_settled_fall;
  int     cov_slot0;
  int     cov_blind_apply  [Groups];
  int     cov_gear_apply;
  int     cov_gear_end;
  int     cov_large_fail;
  int     cov_streak_wait;
  int     cov_uneven_fail;
  int     cov_decision_fail;
  int     cov_share_fail;
  int     cov_span_fail;
  int     cov_eye_pass;
  int     flat_gain_closes;  // gain window ends under preset 0
  bit     flat_gain_first;  // settled after the first of them
  int     flat_gain_post_ref;  // post-cursor reference read at the first of them

  function automatic int at(int edge_number);
    return ((edge_number % Hist) + Hist) % Hist;
  endfunction

  function automatic int sgn(longint value);
    return (value > 0) ? 1 : ((value < 0) ? -1 : 0);
  endfunction

  function automatic longint floor_int(longint acc);
    return acc >>> FracBits;
  endfunction

  function automatic longint saturate(longint value, int width);
    longint top;
    longint bottom;
    top = (longint'(1) <<< (width - 1)) - 1;
    bottom = -(longint'(1) <<< (width - 1));
    if (value > top) return top;
    if (value < bottom) return bottom;
    return value;
  endfunction

  function automatic bit gain_tap(int t, bit post);
    return (t == Pre) || (t == Pre - 1) || (post && t == Pre + 1);
  endfunction

  function automatic bit held_tap(int t);
    return gain_tap(t, m_flat);
  endfunction

  function automatic int group_of_tap(int t);
    return held_tap(t) ? Gain : Ffe;
  endfunction

  function automatic bit burst_writes(int t);
    return gain_tap(t, m_burst_post) ? m_burst_gain : m_burst_ffe;
  endfunction

  // the burst's tap is the last it presents
  function automatic bit burst_last();
    if (m_burst_full) return m_burst == Taps - 1;
    for (int t = m_burst + 1; t < Taps; t++) begin
      if (burst_writes(t)) return 0;
    end
    return 1;
  endfunction

  function automatic int burst_next();
    int t;
    t = m_burst + 1;
    while (!m_burst_full && !burst_writes(t)) t++;
    return t;
  endfunction

  // first pre-cursor and main cursor of the presets, from the generated preset table
  function automatic int preset_value(int index, bit main);
    return int'(nrx_preset_tap(CFG, index, main ? Pre : Pre - 1));
  endfunction

  function automatic int adapted_tap(int i);
    int count;
    count = 0;
    for (int t = 0; t < Taps; t++) begin
      if (!held_tap(t)) begin
        if (count == i) return t;
        count++;
      end
    end
    return -1;
  endfunction

  function automatic int signed_field(logic [31:0] bits, int width);
    return int'($signed(bits << (32 - width))) >>> (32 - width);
  endfunction

  // every spacing of the levels positive and at least half of every other one
  function automatic bit levels_even(int level[4]);
    int spacing[3];
    for (int m = 0; m < 3; m++) spacing[m] = level[m+1] - level[m];
    for (int i = 0; i < 3; i++) begin
      if (spacing[i] <= 0) return 0;
      for (int j = 0; j < 3; j++) begin
        if (i != j && 2 * spacing[i] < spacing[j]) return 0;
      end
    end
    return 1;
  endfunction

  task automatic model_reset();
    m_held_valid = 0;
    for (int g = 0; g < Groups; g++) begin
      m_owns[g] = 0;
      m_loaded[g] = 0;
      m_run_edges[g] = 0;
      m_count[g] = 0;
      m_close[g] = 0;
      m_settled[g] = 0;
      m_large_count[g] = 0;
      m_large_window[g] = 0;
      m_flip_count[g] = 0;
      m_flip_window[g] = 0;
      for (int m = 0; m < 4; m++) begin
        m_decision_count[g][m]  = 0;
        m_decision_window[g][m] = 0;
      end
      m_streak[g] = 0;
    end
    m_gear_count = 0;
    for (int t = 0; t < Taps; t++) begin
      m_tap[t] = 0;
      m_tap_ref[t] = 0;
      m_copy[t] = 0;
    end
    m_target   = 0;
    m_level[0] = -36 * 32768;
    m_level[1] = -12 * 32768;
    m_level[2] = 12 * 32768;
    m_level[3] = 36 * 32768;
    for (int m = 0; m < 4; m++) m_level_ref[m] = 0;
    m_target_ref = 0;
    m_tie = 0;
    m_post_tie = 0;
    m_flat = 0;
    m_burst_post = 0;
    m_timer = 0;
    m_burst = -1;
    m_swap = 0;
    m_burst_full = 0;
    m_restore = 0;
    m_burst_ffe = 0;
    m_burst_gain = 0;
    for (int m = 0; m < 4; m++) begin
      m_level_write[m] = 0;
      m_level_value[m] = 0;
    end
    m_target_write = 0;
    m_target_value = 0;
  endtask

  // Records the inputs presented before edge E = model_edge and steps the model.
  task automatic model_step();
    int     e;
    bit     run        [Groups];
    bit     load       [Groups];
    bit     live       [Groups];
    bit     apply      [Groups];
    bit     word_valid;
    int     slot;
    int     turn;
    int     d0;
    int     d1;
    int     error;
    int     error_sign;
    int     level_sign;
    int     x_sign     [  Taps];
    bit     blind;
    bit     couple;
    bit     large_error;
    bit     flip;
    int     blind_value;
    int     sato_sign;
    int     gain_sign;
    int     level_index;
    longint step       [Groups];
    bit     start;
    int     interval;
    int     tie_used;
    int     post_tie_used;
    longint tap_before [  Taps];
    bit     still      [Groups];

    e = model_edge;

    // RECORD
    h_x[at(e)].valid = x_word.valid;
    for (int k = 0; k < P; k++) h_x[at(e)].sample[k] = int'($signed(x_word.sample[k]));
    for (int k = 0; k < P; k++) h_y[at(e)][k] = int'($signed(y_in.sample[k]));
    h_dec[at(e)].valid = dec_in.valid;
    for (int k = 0; k < P; k++) h_dec[at(e)].symbol[k] = int'(dec_in.symbol[k]);
    for (int m = 0; m < 4; m++) h_table[at(e)].level[m] = int'($signed(table_in.level[m]));
    h_table[at(e)].target = int'($signed(table_in.target));
    for (int m = 0; m < 3; m++) h_table[at(e)].threshold[m] = int'($signed(table_in.threshold[m]));
    for (int i = 0; i < 4; i++) begin
      for (int j = 0; j < 4; j++) begin
        h_table[at(e)].reference[i][j] = int'($signed(table_in.reference[i][j]));
      end
    end

    // the FFE group's gear picks its step from the count held before this edge
    h_gear[at(e)] = (ctrl.gear_length != 0) && (m_gear_count < (1 << int'(ctrl.gear_length)));
    for (int g = 0; g < Groups; g++) h_step[at(e)][g] = int'(ctrl.step[g]);
    if (h_gear[at(e)]) h_step[at(e)][Ffe] = int'(ctrl.gear_step);
    else if (data_step) h_step[at(e)][Ffe] = int'(ctrl.data_step);
    if (data_step && !h_gear[at(e)]) cov_data_step_edges++;
    h_blind[at(e)]  = ctrl.blind;
    h_couple[at(e)] = dp_rst_n && !ctrl.freeze[Gain] && !seq_freeze[Gain];

    // slot and turn counters, held at 0 in the datapath reset
    h_slot[at(e)] = dp_rst_n ? slot_count : 0;
    h_turn[at(e)] = dp_rst_n ? turn_count : 0;
    slot_count = dp_rst_n ? (slot_count + 1) % P : 0;
    turn_count = dp_rst_n ? (turn_count + 1) % 3 : 0;

    // seed for a decision word presented before this edge
    h_seed[at(e)] = dp_rst_n ? seed : 0;
    if (!dp_rst_n) begin
      seed = 0;
    end else if (dec_in.valid) begin
      seed = int'(dec_in.symbol[P-1]);
    end

    model_edge++;

    if (!rst_n) begin
      model_reset();
      return;
    end

    // WORD AT ITS EDGE 10
    slot = h_slot[at(e-6)];
    turn = h_turn[at(e-6)];
    word_valid = h_dec[at(e-2)].valid;
    d1 = h_dec[at(e-2)].symbol[slot];
    d0 = (slot == 0) ? h_seed[at(e-2)] : h_dec[at(e-2)].symbol[slot-1];
    error = h_y[at(e-4)][slot] - h_table[at(e-1)].reference[d0][d1];
    error_sign = sgn(error);
    level_sign = sgn(h_table[at(e-1)].level[d0]);
    blind = h_blind[at(e-1)];
    couple = h_couple[at(e-1)];
    large_error = 4 * ((error < 0) ? -error : error) >
        (h_table[at(e-1)].level[2] - h_table[at(e-1)].level[1]);
    flip = (d1 >= 2) != (d0 >= 2);
    blind_value = error + h_table[at(e-1)].level[d1];
    sato_sign = sgn(blind_value - ((blind_value < 0) ? h_table[at(e-1)].threshold[0] :
                                   h_table[at(e-1)].threshold[2]));
    gain_sign = (d1 >= 2) ? error_sign : -error_sign;
    level_index = slot % 4;
    for (int t = 0; t < Taps; t++) begin
      int index;
      int value;
      index = slot + Pre - t;
      if (index < 0) begin
        value = h_x[at(e-8)].valid ? h_x[at(e-8)].sample[P+index] : 0;
      end else if (index >= P) begin
        value = h_x[at(e-6)].valid ? h_x[at(e-6)].sample[index-P] : 0;
      end else begin
        value = h_x[at(e-7)].valid ? h_x[at(e-7)].sample[index] : 0;
      end
      x_sign[t] = sgn(value);
    end

    // RUN, LOAD AND UPDATE
    // The gain group takes the FFE group's turns.
    for (int g = 0; g < Groups; g++) begin
      int group_turn;
      group_turn = (g == Gain) ? Ffe : g;
      run[g] = dp_rst_n && !ctrl.freeze[g] && !seq_freeze[g];
      live[g] = run[g] && m_loaded[g];
      step[g] = longint'(1) <<< (FracBits - h_step[at(e-1)][g]);
      m_run_edges[g] = run[g] ? m_run_edges[g] + 1 : 0;
      load[g] = run[g] && !m_loaded[g] && (m_run_edges[g] == 5);
      apply[g] = word_valid && !low_density && (turn == group_turn) && m_loaded[g] && run[g] &&
          !(blind && g == Target) && !(blind && couple && g == Lvl);
      if (word_valid && low_density && turn == group_turn && m_loaded[g] && run[g])
        cov_held_low_density++;
      if (load[g]) cov_load[g]++;
      if (apply[g]) cov_apply[g]++;
      if (apply[g] && blind) cov_blind_apply[g]++;
    end
    if (apply[Ffe] && h_gear[at(e-1)]) cov_gear_apply++;
    if (apply[Ffe] && slot == 0) cov_slot0++;

    for (int t = 0; t < Taps; t++) tap_before[t] = m_tap[t];

    // preset 0 ties the first post-cursor and holds the target while the gain group runs
    m_flat = run[Gain] && preset == 0;
    if (m_flat) cov_flat_edges++;

    // the tie registered at the last edge steps the first pre-cursor at this one
    tie_used = m_tie;
    m_tie = sgn(longint'(preset_value(int'(preset), 0)) * floor_int(m_tap[Pre]) -
                longint'(preset_value(int'(preset), 1)) * floor_int(m_tap[Pre-1]));
    post_tie_used = m_post_tie;
    m_post_tie = sgn(longint'(nrx_preset_tap(CFG, 0, Pre + 1)) * floor_int(m_tap[Pre]) -
                     longint'(nrx_preset_tap(CFG, 0, Pre)) * floor_int(m_tap[Pre+1]));

    for (int t = 0; t < Taps; t++) begin
      int g;
      g = group_of_tap(t);
      if (load[g]) begin
        m_tap[t] = longint'($signed(active_in[t])) * 32768;
      end else if (apply[g]) begin
        longint sum;
        if (t == Pre - 1) begin
          sum = m_tap[t] + longint'(tie_used) * 4096;
          if (tie_used != 0) cov_tie_move++;
        end else if (t == Pre + 1 && m_flat) begin
          sum = m_tap[t] + longint'(post_tie_used) * 4096;
          if (post_tie_used != 0) cov_post_tie_move++;
        end else begin
          sum = m_tap[t] - longint'((blind ? sato_sign : error_sign) * x_sign[t]) * step[g];
        end
        m_tap[t] = saturate(sum, NRX_COEF_W + FracBits);
        if (m_tap[t] != sum && sum > 0) cov_tap_sat_high++;
        if (m_tap[t] != sum && sum < 0) cov_tap_sat_low++;
      end
    end

    if ($test$plusargs("debug") && (apply[Target] || load[Target])) begin
      $display(
          "model edge %0d: slot %0d d0 %0d d1 %0d y %0d r %0d e %0d lsign %0d load %0d target %0d",
          e, slot, d0, d1, h_y[at(e-4)][slot], h_table[at(e-1)].reference[d0][d1], error,
          level_sign, load[Target], m_target);
    end
    if (load[Target]) begin
      m_target = longint'(h_table[at(e)].target) * 32768;
    end else if (apply[Target] && !m_flat) begin
      longint sum;
      longint low;
      longint high;
      sum  = m_target + longint'(error_sign * level_sign) * step[Target];
      low  = longint'(signed_field(32'(ctrl.target_min), NRX_A_W)) * 32768;
      high = longint'(signed_field(32'(ctrl.target_max), NRX_A_W)) * 32768;
      m_target = (sum < low) ? low : ((sum > high) ? high : sum);
      if (m_target != sum) cov_target_clamp++;
    end

    for (int m = 0; m < 4; m++) begin
      m_level_write[m] = 0;
      m_level_value[m] = 0;
    end
    if (load[Lvl]) begin
      for (int m = 0; m < 4; m++) m_level[m] = longint'(h_table[at(e)].level[m]) * 32768;
    end else if (apply[Lvl] && blind) begin
      for (int m = 0; m < 4; m++) begin
        longint sum;
        sum = m_level[m] + longint'(gain_sign * ((m >= 2) ? 1 : -1) *
                                    ((m == 0 || m == 3) ? 3 : 1)) * step[Lvl];
        m_level[m] = saturate(sum, NRX_LVL_W + FracBits);
        if (m_level[m] != sum) cov_level_sat++;
      end
      m_level_write[level_index] = 1;
    end else if (apply[Lvl] && couple && (d1 == 0 || d1 == 3)) begin
      // both outer levels move, or neither when one of them would saturate
      longint low;
      longint high;
      low  = m_level[0] + longint'(error_sign) * step[Lvl];
      high = m_level[3] + longint'(error_sign) * step[Lvl];
      if (saturate(low, NRX_LVL_W + FracBits) == low &&
          saturate(high, NRX_LVL_W + FracBits) == high) begin
        m_level[0] = low;
        m_level[3] = high;
        if (error_sign != 0) cov_pair_move++;
      end else begin
        cov_pair_held++;
      end
      m_level_write[0] = 1;
      m_level_write[3] = 1;
    end else if (apply[Lvl]) begin
      longint sum;
      sum = m_level[d1] + longint'(error_sign) * step[Lvl];
      m_level[d1] = saturate(sum, NRX_LVL_W + FracBits);
      if (m_level[d1] != sum) cov_level_sat++;
      m_level_write[d1] = 1;
    end

    // LEVEL AND TARGET WRITES
    for (int m = 0; m < 4; m++) begin
      if (m_level_write[m]) m_level_value[m] = int'(floor_int(m_level[m]));
    end
    m_target_write = apply[Target] && !m_flat;
    m_target_value = m_target_write ? int'(floor_int(m_target)) : 0;
    if (apply[Target] && m_flat) cov_flat_target_held++;

    // BANK BURSTS
    // The FFE and gain groups share them. A burst writes the taps of the
    // groups loaded at its start in tap order, and a load of either group,
    // or a stop of a group it writes, ends it. The swap presented before that
    // edge is not taken. After a cut the next burst writes every tap, those
    // of the other groups with their active values.
    begin
      int length;
      bit ended;
      bit full;
      // the longest burst of the live groups, whichever taps preset 0 gives the gain group
      length = (live[Ffe] ? M : 0) + (live[Gain] ? 3 : 0);
      if (length > Taps || m_restore || (m_burst >= 0 && m_burst_full)) length = Taps;
      interval = (int'(ctrl.bank_interval) > length) ? int'(ctrl.bank_interval) : length;
      start = (live[Ffe] || live[Gain]) && (m_timer >= interval - 1);
      ended = !(run[Ffe] || run[Gain]) || load[Ffe] || load[Gain] ||
          (m_burst >= 0 && ((m_burst_ffe && !run[Ffe]) || (m_burst_gain && !run[Gain])));
      m_swap = m_burst >= 0 && burst_last() && !ended;
      if (m_swap) begin
        cov_burst_swap++;
        for (int t = 0; t < Taps; t++) begin
          if (burst_writes(t)) m_whole[t] = m_copy[t];
        end
      end
      if (m_burst >= 0 && burst_last() && ended) cov_swap_dropped++;
      full = m_restore;
      if (m_burst >= 0 && ended) m_restore = 1;
      else if (m_swap) m_restore = 0;
      if (ended) begin
        if (m_burst >= 0) cov_burst_cut++;
        m_burst = -1;
      end else if (start) begin
        if (m_burst >= 0 && !burst_last()) begin
          $error("tb model: burst start inside a burst, at tap %0d of %0s burst, interval %0d", m_burst,
                 m_burst_full ? "a full" : "a", interval);
        end
        m_burst_ffe  = live[Ffe];
        m_burst_gain = live[Gain];
        m_burst_post = m_flat;
        m_burst_full = full;
        for (int t = 0; t < Taps; t++) begin
          m_copy[t] = burst_writes(t) ? int'(floor_int(tap_before[t])) :
              int'($signed(active_in[t]));
        end
        m_burst = -1;
        for (int t = Taps - 1; t >= 0; t--) begin
          if (full || burst_writes(t)) m_burst = t;
        end
        cov_burst_start++;
        if (full) cov_burst_full++;
        if (m_burst_ffe != m_burst_gain) cov_burst_masked++;
      end else if (m_burst >= 0) begin
        m_burst = burst_last() ? -1 : burst_next();
      end
      if (!(run[Ffe] || run[Gain]) || load[Ffe] || load[Gain] || (start && !ended)) begin
        m_timer = 0;
      end else if ((live[Ffe] || live[Gain]) && m_timer < 65535) begin
        m_timer++;
      end
    end

    // SETTLE WINDOWS
    // the engine registers its window bounds one edge ahead of their use
    if (!m_held_valid) begin
      m_held_window = int'(ctrl.settle_window);
      m_held_errors = int'(ctrl.settle_errors);
    end
    for (int g = 0; g < Groups; g++) still[g] = 1;
    for (int t = 0; t < Taps; t++) begin
      int move;
      move = int'(floor_int(tap_before[t])) - m_tap_ref[t];
      if (move > int'(ctrl.settle_limit) || move < -int'(ctrl.settle_limit))
        still[group_of_tap(t)] = 0;
    end
    begin
      int move;
      move = int'(floor_int(m_target)) - m_target_ref;
      still[Target] = !(move > int'(ctrl.settle_limit) || move < -int'(ctrl.settle_limit));
    end
    for (int m = 0; m < 4; m++) begin
      int move;
      move = int'(floor_int(m_level[m])) - m_level_ref[m];
      if (move > int'(ctrl.settle_limit) || move < -int'(ctrl.settle_limit)) still[Lvl] = 0;
    end
    for (int g = 0; g < Groups; g++) begin
      if (!run[g] || load[g]) begin
        m_count[g]   = 0;
        m_close[g]   = 0;
        m_settled[g] = 0;
        m_large_count[g] = 0;
        m_large_window[g] = 0;
        m_flip_count[g] = 0;
        m_flip_window[g] = 0;
        for (int m = 0; m < 4; m++) begin
          m_decision_count[g][m]  = 0;
          m_decision_window[g][m] = 0;
        end
        m_streak[g] = 0;
        if (g == Ffe) m_gear_count = 0;
        if (load[g]) begin
          for (int t = 0; t < Taps; t++) begin
            if (group_of_tap(t) == g) m_tap_ref[t] = int'(floor_int(m_tap[t]));
          end
          if (g == Target) m_target_ref = int'(floor_int(m_target));
          if (g == Lvl) for (int m = 0; m < 4; m++) m_level_ref[m] = int'(floor_int(m_level[m]));
        end
      end else begin
        if (m_close[g]) begin
          bit good;
          bit settled;
          bit mixed;
          bit shares;
          bit span;
          bit below;
          bit even;
          bit eye;
          int limit;
          int size;
          int outer;
          int lv[4];
          lv = h_table[at(e)].level;
          size = 1 << m_held_window;
          limit = size >> m_held_errors;
          outer = m_decision_window[g][0] + m_decision_window[g][3];
          // outer decisions and polarity changes from a quarter to three quarters
          mixed = outer >= size / 4 && outer <= size - size / 4 &&
              m_flip_window[g] >= size / 4 && m_flip_window[g] <= size - size / 4;
          // every level 15% to 35% of the decisions
          shares = 1;
          for (int m = 0; m < 4; m++) begin
            if (real'(m_decision_window[g][m]) < 0.15 * real'(size) ||
                real'(m_decision_window[g][m]) > 0.35 * real'(size))
              shares = 0;
          end
          // the outer span within D/8 of 3D while the gain group owns the scale
          span = !run[Gain] || ((lv[3] - lv[0] - 3 * Spacing <= Spacing / 8) &&
                                (3 * Spacing - (lv[3] - lv[0]) <= Spacing / 8));
          below = h_table[at(e)].target < signed_field(32'(ctrl.target_max), NRX_A_W);
          even = levels_even(lv);
          eye = m_large_window[g] <= limit && even && span && below;
          good = still[g] && (m_held_errors == 0 || (eye && mixed && shares));
          if (still[g] && m_held_errors != 0) begin
            if (m_large_window[g] <= limit && !even) cov_uneven_fail++;
            if (m_large_window[g] <= limit && even && !span) cov_span_fail++;
            if (eye && !mixed) cov_decision_fail++;
            if (eye && mixed && !shares) cov_share_fail++;
          end
          if (still[g] && !good) cov_large_fail++;
          m_streak[g] = good ? ((m_streak[g] < 15) ? m_streak[g] + 1 : 15) : 0;
          settled = good && (m_streak[g] >= int'(ctrl.settle_count));
          if (good && !settled) cov_streak_wait++;
          if (good && m_held_errors != 0) cov_eye_pass++;
          if (settled && !m_settled[g]) cov_settled_rise++;
          if (!settled && m_settled[g]) cov_settled_fall++;
          m_settled[g] = settled;
          if (g == Gain && m_flat) begin
            if (flat_gain_closes == 0) begin
              flat_gain_first = settled;
              flat_gain_post_ref = m_tap_ref[Pre+1];
            end
            flat_gain_closes++;
          end
          for (int t = 0; t < Taps; t++) begin
            if (group_of_tap(t) == g) m_tap_ref[t] = int'(floor_int(m_tap[t]));
          end
          if (g == Target) m_target_ref = int'(floor_int(m_target));
          if (g == Lvl) for (int m = 0; m < 4; m++) m_level_ref[m] = int'(floor_int(m_level[m]));
        end
        m_close[g] = 0;
        if (apply[g]) begin
          m_large_count[g] += int'(large_error);
          m_flip_count[g] += int'(flip);
          m_decision_count[g][d1]++;
          if (m_count[g] >= (1 << m_held_window) - 1) begin
            m_count[g] = 0;
            m_close[g] = 1;
            m_large_window[g] = m_large_count[g];
            m_large_count[g] = 0;
            m_flip_window[g] = m_flip_count[g];
            m_flip_count[g] = 0;
            for (int m = 0; m < 4; m++) begin
              m_decision_window[g][m] = m_decision_count[g][m];
              m_decision_count[g][m]  = 0;
            end
          end else begin
            m_count[g]++;
          end
          if (g == Ffe && m_gear_count < 32768) begin
            m_gear_count++;
            if (ctrl.gear_length != 0 && m_gear_count == (1 << int'(ctrl.gear_length)))
              cov_gear_end++;
          end
        end
      end
    end

    m_held_window = int'(ctrl.settle_window);
    m_held_errors = int'(ctrl.settle_errors);
    m_held_valid  = 1;

    for (int g = 0; g < Groups; g++) begin
      m_owns[g]   = run[g];
      m_loaded[g] = run[g] && (m_loaded[g] || load[g]);
    end
  endtask

  // CHECKS
  int errors;
  int cycle;
  int checks;

  task automatic fail(string what);
    errors++;
    if (errors < 30) $error("tb adapt cycle %0d: %s", cycle, what);
  endtask

  task automatic check_outputs();
    checks++;
    for (int g = 0; g < Groups; g++) begin
      if (owns[g] !== m_owns[g])
        fail($sformatf("owns_o[%0d] is %b, expected %b", g, owns[g], m_owns[g]));
      if (stat.running[g] !== m_owns[g]) fail($sformatf("running[%0d]", g));
      if (stat.settled[g] !== m_settled[g]) begin
        fail($sformatf("settled[%0d] is %b, expected %b", g, stat.settled[g], m_settled[g]));
      end
    end
    for (int t = 0; t < NRX_MAX_TAPS; t++) begin
      int want;
      want = (t < Taps) ? int'(floor_int(m_tap[t])) : 0;
      if (signed_field(32'(stat.tap[t]), NRX_COEF_W) !== want) begin
        fail($sformatf(
             "tap %0d is %0d, expected %0d", t, signed_field(32'(stat.tap[t]), NRX_COEF_W), want));
      end
    end
    for (int m = 0; m < 4; m++) begin
      if (signed_field(32'(stat.level[m]), NRX_LVL_W) !== int'(floor_int(m_level[m]))) begin
        fail($sformatf(
             "level %0d is %0d, expected %0d",
             m,
             signed_field(
                 32'(stat.level[m]), NRX_LVL_W
             ),
             floor_int(
                 m_level[m]
             )
             ));
      end
    end
    if (signed_field(32'(stat.target), NRX_A_W) !== int'(floor_int(m_target))) begin
      fail($sformatf(
           "target is %0d, expected %0d",
           signed_field(
               32'(stat.target), NRX_A_W
           ),
           floor_int(
               m_target
           )
           ));
    end

    // bank request, a tap written only while its group is loaded
    if (m_burst >= 0) begin
      if (bank_adapt.write !== 1'b1) fail("bank write missing");
      if (int'(bank_adapt.tap) !== m_burst) begin
        fail($sformatf("bank tap %0d, expected %0d", bank_adapt.tap, m_burst));
      end
      if (signed_field(32'(bank_adapt.value), NRX_COEF_W) !== m_copy[m_burst]) begin
        fail($sformatf(
             "bank value %0d, expected %0d",
             signed_field(
                 32'(bank_adapt.value), NRX_COEF_W
             ),
             m_copy[m_burst]
             ));
      end
    end else if (bank_adapt !== '0) begin
      fail("bank request without a burst");
    end

    if (swap_taken !== m_swap) begin
      fail($sformatf("engine swap taken at the last edge is %b, expected %b", swap_taken, m_swap));
    end

    // level and target writes
    for (int m = 0; m < 4; m++) begin
      if (levels_adapt.level_write[m] !== m_level_write[m]) fail($sformatf("level_write[%0d]", m));
      if (signed_field(32'(levels_adapt.level_value[m]), NRX_LVL_W) !== m_level_value[m]) begin
        fail($sformatf(
             "level_value[%0d] %0d, expected %0d",
             m,
             signed_field(
                 32'(levels_adapt.level_value[m]), NRX_LVL_W
             ),
             m_level_value[m]
             ));
      end
    end
    if (levels_adapt.target_write !== m_target_write) fail("target_write");
    if (signed_field(32'(levels_adapt.target_value), NRX_A_W) !== m_target_value) begin
      fail($sformatf(
           "target_value %0d, expected %0d",
           signed_field(
               32'(levels_adapt.target_value), NRX_A_W
           ),
           m_target_value
           ));
    end
  endtask

  // STIMULUS HELPERS
  int quiet;  // words left in which the lane keeps its valid bits low after a datapath reset

  function automatic logic [NRX_X_W-1:0] random_sample();
    if ($urandom_range(9) == 0) return '0;
    return NRX_X_W'($urandom);
  endfunction

  function automatic logic [NRX_COEF_W-1:0] random_coef();
    case ($urandom_range(
        7
    ))
      0: return 10'h1ff;
      1: return 10'h200;
      2: return 10'h1fe;
      3: return 10'h201;
      default: return NRX_COEF_W'($urandom);
    endcase
  endfunction

  task automatic random_table();
    for (int m = 0; m < 4; m++) begin
      case ($urandom_range(
          7
      ))
        0: rand_table.level[m] = '0;
        1: rand_table.level[m] = 8'h7f;
        2: rand_table.level[m] = 8'h80;
        default: rand_table.level[m] = NRX_LVL_W'($urandom);
      endcase
    end
    case ($urandom_range(
        5
    ))
      0: rand_table.target = nrx_target_t'(255);
      1: rand_table.target = nrx_target_t'(-256);
      default: rand_table.target = nrx_target_t'($urandom);
    endcase
    for (int i = 0; i < 4; i++) begin
      for (int j = 0; j < 4; j++) begin
        rand_table.reference[i][j] = NRX_THR_W'($urandom);
      end
    end
    for (int m = 0; m < 3; m++) rand_table.threshold[m] = NRX_LVL_W'($urandom);
    // an evenly spread level set now and then, for the settle rule's shape test
    if ($urandom_range(2) == 0) begin
      int k;
      k = $urandom_range(1, 42);
      for (int m = 0; m < 4; m++) begin
        rand_table.level[m] = NRX_LVL_W'((2 * m - 3) * k + $urandom_range(2) - 1);
      end
    end
  endtask

  // Drives the inputs of one random cycle. The lane's valid bits are low in
  // a datapath reset and for the words that follow it, as nrx_top gives them.
  // A word's decisions follow its y by two cycles, so they are drawn two
  // cycles ahead.
  typedef enum int {
    StimRandom,
    StimAlternate,  // decisions alternate on the inner levels and fit y
    StimClean       // random decisions that y fits, on levels of the design span
  } stim_e;

  stim_e         stim_mode;
  nrx_dec_word_t dec_ahead [2];  // decisions presented one and two cycles on

  task automatic drive_random();
    bit            lane_on;
    nrx_dec_word_t drawn;
    lane_on = dp_rst_n && (quiet == 0);
    x_word.valid = lane_on && ($urandom_range(9) != 0);
    for (int k = 0; k < P; k++) x_word.sample[k] = random_sample();
    rand_y.valid = lane_on;
    // Now and then a run of the wrong eye that only the settle rule's decision
    // tests reject (the decisions alternate on levels 1 and 2, y is the
    // reference of each pair, and the table holds evenly spread levels), or
    // of a clean eye on the design span that passes every test.
    if ($urandom_range((stim_mode == StimClean) ? 1999 : 499) == 0) begin
      stim_mode = (stim_mode != StimRandom) ? StimRandom :
          (($urandom_range(1) == 0) ? StimAlternate : StimClean);
      if (stim_mode != StimRandom) begin
        int k;
        k = (stim_mode == StimClean) ? Spacing / 2 : $urandom_range(1, 42);
        for (int m = 0; m < 4; m++) rand_table.level[m] = NRX_LVL_W'((2 * m - 3) * k);
      end
      // the clean eye comes with settle fields that test it
      if (stim_mode == StimClean) begin
        rand_table.target = '0;
        for (int i = 0; i < 4; i++) begin
          for (int j = 0; j < 4; j++) rand_table.reference[i][j] = NRX_THR_W'((2 * j - 3) * Spacing / 2);
        end
        for (int m = 0; m < 3; m++) rand_table.threshold[m] = NRX_LVL_W'((m - 1) * Spacing);
        ctrl.target_max = NRX_A_W'(112);
        ctrl.settle_window = 4'($urandom_range(4, 5));
        if (ctrl.settle_errors == 0) ctrl.settle_errors = 4'd2;
      end
    end
    drawn.valid = lane_on && (stim_mode == StimClean || $urandom_range(7) != 0);
    for (int k = 0; k < P; k++) begin
      drawn.symbol[k] = (stim_mode == StimAlternate) ? NRX_SYM_W'(1 + k % 2) : NRX_SYM_W'($urandom);
    end
    drawn.flag = '0;
    for (int k = 0; k < P; k++) begin
      // small values make the error sign zero now and then
      rand_y.sample[k] = ($urandom_range(3) == 0) ? rand_table.reference[0][0][7:0] :
          NRX_Y_W'($urandom);
      if (stim_mode == StimAlternate) rand_y.sample[k] = rand_table.reference[2-k%2][1+k%2][7:0];
      if (stim_mode == StimClean) begin
        int previous;
        previous = (k == 0) ? int'(dec_ahead[1].symbol[P-1]) : int'(drawn.symbol[k-1]);
        rand_y.sample[k] = rand_table.reference[previous][drawn.symbol[k]][7:0];
      end
    end
    rand_dec = dec_ahead[0];
    dec_ahead[0] = dec_ahead[1];
    dec_ahead[1] = drawn;
    if ($urandom_range(4) == 0 && stim_mode == StimRandom) random_table();
    if ($urandom_range(19) == 0) begin
      for (int t = 0; t < NRX_MAX_TAPS; t++) rand_active[t] = random_coef();
    end
    low_density = ($urandom_range(6) == 0);
    for (int g = 0; g < Groups; g++) begin
      if ($urandom_range(59) == 0) ctrl.freeze[g] = !ctrl.freeze[g];
      if ($urandom_range(89) == 0) seq_freeze[g] = !seq_freeze[g];
      if ($urandom_range(299) == 0) ctrl.step[g] = 4'($urandom_range(15));
      if ($urandom_range(899) == 0) ctrl.step[g] = 4'd0;
    end
    if ($urandom_range(199) == 0) ctrl.bank_interval = 16'($urandom_range(3 * Taps));
    if ($urandom_range(199) == 0) preset = NRX_PRESET_W'($urandom_range(NRX_PRESETS - 1));
    // the sequencer's data mode on a fixed schedule, which leaves the draws in order
    data_step = (cycle % 1500) >= 900;
    if (cycle % 2300 == 0) ctrl.data_step = 4'((cycle / 2300) % 16);
    if ($urandom_range(299) == 0) begin
      int low;
      low = $urandom_range(64) - 64;
      ctrl.target_min = NRX_A_W'(low);
      ctrl.target_max = NRX_A_W'(low + $urandom_range(127));
    end
    if ($urandom_range(199) == 0) ctrl.settle_window = 4'($urandom_range(6));
    if ($urandom_range(199) == 0) ctrl.settle_limit = 4'($urandom_range(3));
    if ($urandom_range(199) == 0) ctrl.settle_count = 4'($urandom_range(3));
    if ($urandom_range(199) == 0) ctrl.settle_errors = 4'($urandom_range(5));
    if ($urandom_range(149) == 0) ctrl.blind = !ctrl.blind;
    if ($urandom_range(299) == 0) ctrl.gear_step = 4'($urandom_range(15));
    if ($urandom_range(299) == 0) ctrl.gear_length = 4'($urandom_range(6));
  endtask

  // CLOSED LOOP
  // PAM4 through an ISI channel with white noise, made here. channel[lead] is
  // the cursor and the taps before it are pre-cursors. The default channel is
  // short, and the low-latency proof size, with two post-cursor taps, gets a
  // shorter one. +channel=12, 22 or 30 takes the symbol-spaced pulse of the
  // lane's channel model at that loss instead, normalized to its cursor.
  localparam int ChannelTaps = 16;
  real channel[ChannelTaps];
  int lead;
  real amplitude;
  real noise_sigma = 1.0;
  int line[ChannelTaps];  // last symbols on the line, newest first

  task automatic pick_channel();
    int loss;
    real short_channel[4];
    real loss12[ChannelTaps] = '{
        0.1,
        1.0,
        0.371,
        0.153,
        0.084,
        0.053,
        0.037,
        0.028,
        0.022,
        0.017,
        0.014,
        0.012,
        0.01,
        0.009,
        0.0,
        0.0
    };
    real loss22[ChannelTaps] = '{
        0.278,
        1.0,
        0.647,
        0.365,
        0.228,
        0.155,
        0.112,
        0.086,
        0.068,
        0.055,
        0.046,
        0.039,
        0.033,
        0.029,
        0.0,
        0.0
    };
    real loss30[ChannelTaps] = '{
        0.009,
        0.486,
        1.0,
        0.776,
        0.522,
        0.361,
        0.261,
        0.197,
        0.154,
        0.124,
        0.102,
        0.086,
        0.074,
        0.064,
        0.056,
        0.0
    };
    for (int j = 0; j < ChannelTaps; j++) channel[j] = 0.0;
    if (!$value$plusargs("channel=%d", loss)) loss = 0;
    case (loss)
      12: begin
        channel = loss12;
        lead = 1;
        amplitude = 20.0;
      end
      22: begin
        channel = loss22;
        lead = 1;
        amplitude = 13.0;
      end
      30: begin
        channel = loss30;
        lead = 2;
        amplitude = 9.0;
      end
      default: begin
        short_channel = (Post >= 3) ? '{1.0, 0.45, 0.2, 0.1} : '{1.0, 0.45, 0.1, 0.0};
        for (int j = 0; j < 4; j++) channel[j] = short_channel[j];
        lead = 0;
        amplitude = (Post >= 3) ? 22.0 : 26.0;
      end
    endcase
  endtask

  int sent[$];  // symbols of every valid word driven, in order
  int symbol_errors;
  int symbols_compared;
  bit count_errors;
  // settle monitor of the convergence run, by blocks of BlockWords words
  localparam int BlockWords = 1000;
  bit monitor_on;
  bit aid_counting;
  int aid_errors;
  int block_words;
  int block_errors;
  bit block_settled[Groups];
  int block_number;
  int settled_in_drift;
  int drift_blocks;
  int first_settled[Groups];
  bit gain_run;  // the gain group runs in the closed loop
  int preset_index;  // preset of the phase tie in the closed loop
  int y_queue[$];  // equalized samples of every valid FFE word, in order
  int last_decision;
  int last_sent;
  real error_power;
  // neighbouring decisions and symbols sent, as centred levels -3 to 3
  longint decision_product;
  longint sent_product;
  longint outer_decisions;

  function automatic real gaussian();
    real u1;
    real u2;
    u1 = (real'($urandom_range(1000000)) + 1.0) / 1000002.0;
    u2 = real'($urandom_range(1000000)) / 1000000.0;
    return $sqrt(-2.0 * $ln(u1)) * $cos(6.283185307179586 * u2);
  endfunction

  task automatic drive_channel();
    x_word.valid = dp_rst_n;
    for (int k = 0; k < P; k++) begin
      real value;
      int  level;
      level = $urandom_range(3);
      for (int j = ChannelTaps - 1; j > 0; j--) line[j] = line[j-1];
      line[0] = 2 * level - 3;
      value   = 0.0;
      for (int j = 0; j < ChannelTaps; j++) value += amplitude * channel[j] * real'(line[j]);
      value += noise_sigma * gaussian();
      value = (value < 0.0) ? -$floor(-value + 0.5) : $floor(value + 0.5);
      if (value > 127.0) value = 127.0;
      if (value < -128.0) value = -128.0;
      x_word.sample[k] = NRX_X_W'(int'(value));
      // the sample carries the symbol sent lead slots earlier at its cursor
      if (dp_rst_n) sent.push_back((line[lead] + 3) / 2);
    end
    low_density = 1'b0;
  endtask

  // Decisions against the symbols sent, and the error against the target
  // values of the decisions with the table in use.
  task automatic compare_decisions();
    if (ffe_y.valid === 1'b1) begin
      for (int k = 0; k < P; k++) y_queue.push_back(int'($signed(ffe_y.sample[k])));
    end
    if (dfe_dec.valid === 1'b1) begin
      for (int k = 0; k < P; k++) begin
        int want;
        int y;
        int decision;
        want = sent.pop_front();
        y = y_queue.pop_front();
        decision = int'(dfe_dec.symbol[k]);
        if (decision != want) block_errors++;
        if (decision != want && aid_counting) aid_errors++;
        if (count_errors) begin
          symbols_compared++;
          if (decision != want) symbol_errors++;
          decision_product += longint'((2 * decision - 3) * (2 * last_decision - 3));
          sent_product += longint'((2 * want - 3) * (2 * last_sent - 3));
          if (decision == 0 || decision == 3) outer_decisions++;
          error_power += real'((y - int'($signed(
              level_table.reference[last_decision][decision]
          ))) ** 2);
        end
        last_decision = decision;
        last_sent = want;
      end
    end
  endtask

  // EMULATED REGISTER BLOCK
  // An APB write completing at the next edge W is refused when the group owns
  // its values before W, and otherwise strobes the unit after W.
  nrx_bank_req_t    next_bank_apb;
  nrx_levels_ctrl_t next_levels_apb;
  int               refused         [Groups];

  // The FFE and gain groups share the bank, so either refuses a tap write.
  function automatic bit apb_write_tap(int t, int value);
    if (bank_owned) begin
      refused[Ffe]++;
      return 0;
    end
    next_bank_apb.write = 1'b1;
    next_bank_apb.tap   = 5'(t);
    next_bank_apb.value = NRX_COEF_W'(value);
    return 1;
  endfunction

  function automatic void apb_swap();
    next_bank_apb.swap = 1'b1;
  endfunction

  function automatic bit apb_write_level(int m, int value);
    if (owns[NRX_GROUP_LEVELS]) begin
      refused[Lvl]++;
      return 0;
    end
    next_levels_apb.level_write[m] = 1'b1;
    next_levels_apb.level_value = {NRX_LEVELS{NRX_LVL_W'(value)}};
    return 1;
  endfunction

  function automatic bit apb_write_target(int value);
    if (owns[NRX_GROUP_TARGET]) begin
      refused[Target]++;
      return 0;
    end
    next_levels_apb.target_write = 1'b1;
    next_levels_apb.target_value = NRX_A_W'(value);
    return 1;
  endfunction

  // A block whose symbol error rate is above 1e-3 belongs to the drift phase,
  // and no group may report settled in it.
  task automatic monitor_block();
    block_words++;
    for (int g = 0; g < Groups; g++) begin
      if (stat.settled[g] === 1'b1) begin
        block_settled[g] = 1'b1;
        if (first_settled[g] < 0) first_settled[g] = block_number * BlockWords + block_words;
      end
    end
    if (block_words == BlockWords) begin
      bit drift;
      drift = block_errors > BlockWords * P / 1000;
      $display("tb adapt block %0d: %0d symbol errors, settled %0d%0d%0d%0d, levels %0d %0d %0d %0d, a = %0d/128%s",
               block_number, block_errors, block_settled[0], block_settled[1], block_settled[2],
               block_settled[3],
               signed_field(32'(stat.level[0]), NRX_LVL_W), signed_field(32'(stat.level[1]), NRX_LVL_W),
               signed_field(32'(stat.level[2]), NRX_LVL_W), signed_field(32'(stat.level[3]), NRX_LVL_W),
               signed_field(32'(stat.target), NRX_A_W), ctrl.blind ? ", start-up" : "");
      if (drift) drift_blocks++;
      for (int g = 0; g < Groups; g++) begin
        if (drift && block_settled[g]) settled_in_drift++;
        block_settled[g] = 1'b0;
      end
      block_errors = 0;
      block_words = 0;
      block_number++;
    end
  endtask

  // One cycle: model the coming edge from the inputs as driven, then check
  // the design after it and drive the defaults of the next cycle. Callers
  // change inputs between two calls, before the edge they act on.
  bit join_swap;
  int joined;

  // The engine's swap is sampled at the edge, as the FFE takes it, because a
  // freeze driven in the cycle of the last write drops it. A sampling process
  // of its own would shift the seeds of the random runs.
  task automatic tick(bit random_inputs);
    model_step();
    @(posedge clk);
    swap_taken = bank_adapt.swap;
    @(negedge clk);
    cycle++;
    if (cycle > Watchdog) begin
      $error("tb adapt: watchdog after %0d cycles", cycle);
      $finish;
    end
    check_outputs();
    if (closed_loop) compare_decisions();
    if (monitor_on) monitor_block();
    bank_apb = next_bank_apb;
    levels_apb = next_levels_apb;
    next_bank_apb = '0;
    next_levels_apb = '0;
    if (join_swap && bank_adapt.swap === 1'b1) begin
      bank_apb.swap = 1'b1;
      join_swap = 1'b0;
      joined++;
    end
    if (quiet > 0 && dp_rst_n) quiet--;
    if (random_inputs) drive_random();
    else drive_channel();
    // let the input muxes settle before the model reads them
    #1;
  endtask

  task automatic wait_cycles(int count, bit random_inputs);
    repeat (count) tick(random_inputs);
  endtask

  task automatic port_reset(bit random_inputs);
    rst_n = 1'b0;
    dp_rst_n = 1'b0;
    quiet = 12;
    wait_cycles(3, random_inputs);
    rst_n = 1'b1;
    wait_cycles(1, random_inputs);
    dp_rst_n = 1'b1;
  endtask

  // RANDOM RUN
  task automatic run_random(int cycles);
    int dp_reset_left;
    dp_reset_left = 0;
    for (int c = 0; c < cycles; c++) begin
      if (c == cycles / 2) begin
        port_reset(1'b1);
      end
      if (dp_reset_left > 0) begin
        dp_reset_left--;
        if (dp_reset_left == 0) dp_rst_n = 1'b1;
      end else if ($urandom_range(1999) == 0) begin
        dp_rst_n = 1'b0;
        dp_reset_left = $urandom_range(2, 5);
        quiet = 12;
      end
      tick(1'b1);
    end

    // The outer pair needs a saturated level beside a coupled update, which
    // some random streams reach late, so the run goes on for up to as many
    // cycles again until it has both.
    if (cov_pair_move < 20 || cov_pair_held == 0) dp_rst_n = 1'b1;
    for (int c = 0; c < cycles && (cov_pair_move < 20 || cov_pair_held == 0); c++) begin
      tick(1'b1);
    end
    for (int g = 0; g < Groups; g++) begin
      if (cov_load[g] < 3) fail($sformatf("group %0d loaded only %0d times", g, cov_load[g]));
      if (cov_apply[g] < 100)
        fail($sformatf("group %0d applied only %0d updates", g, cov_apply[g]));
    end
    if (cov_held_low_density == 0) fail("no update held on a low-density word");
    if (cov_burst_swap < 3) fail("fewer than three complete bursts");
    if (cov_burst_cut == 0) fail("no burst cut by a freeze");
    if (cov_burst_full == 0 || cov_swap_dropped == 0)
      fail("no burst of every tap after a cut, or no swap dropped by a freeze at the last write");
    if (cov_tap_sat_high == 0 || cov_tap_sat_low == 0) fail("tap saturation not reached");
    if (cov_level_sat == 0) fail("level saturation not reached");
    if (cov_target_clamp == 0) fail("target limits not reached");
    if (cov_tie_move < 100) fail("too few steps of the phase tie");
    if (cov_post_tie_move < 10 || cov_flat_target_held == 0)
      fail("too few steps of preset 0's post-cursor tie, or no target turn held");
    if (cov_data_step_edges < 100) fail("too few edges with the data-mode step");
    if (cov_pair_move < 20 || cov_pair_held == 0)
      fail("too few coupled moves of the outer levels, or none held at saturation");
    if (cov_burst_masked == 0) fail("no burst of one tap group alone");
    if (cov_settled_rise == 0 || cov_settled_fall == 0) fail("settled never rose and fell");
    if (cov_slot0 == 0) fail("slot 0 never adapted the taps");
    if (cov_blind_apply[Ffe] < 100 || cov_blind_apply[Lvl] < 100)
      fail("too few start-up updates of the taps or the levels");
    if (cov_blind_apply[Target] != 0) fail("target update applied in start-up mode");
    if (cov_gear_apply < 100 || cov_gear_end == 0) fail("gear not used or never ended");
    if (cov_large_fail == 0) fail("no window failed on its large errors alone");
    if (cov_streak_wait == 0) fail("no good window waited for its streak");
    if (cov_uneven_fail == 0) fail("no window failed on uneven levels alone");
    if (cov_decision_fail == 0) fail("no window failed on its decisions alone");
    if (cov_share_fail == 0) fail("no window failed on its level shares alone");
    if (cov_span_fail == 0) fail("no window failed on the outer span alone");
    if (cov_eye_pass == 0) fail("no good window passed the large-error and level tests");
    $display(
        "tb adapt random: loads %0d/%0d/%0d/%0d, updates %0d/%0d/%0d/%0d, bursts %0d (%0d swaps, %0d cut, %0d of one group, %0d of every tap after a cut, %0d swaps dropped)",
        cov_load[0], cov_load[1], cov_load[2], cov_load[3], cov_apply[0], cov_apply[1],
        cov_apply[2], cov_apply[3], cov_burst_start, cov_burst_swap, cov_burst_cut,
        cov_burst_masked, cov_burst_full, cov_swap_dropped);
    $display(
        "tb adapt random: saturation tap %0d/%0d level %0d, target clamps %0d, settled %0d up %0d down, %0d held",
        cov_tap_sat_high, cov_tap_sat_low, cov_level_sat, cov_target_clamp, cov_settled_rise,
        cov_settled_fall, cov_held_low_density);
    $display("tb adapt random: tie steps %0d, outer pair moves %0d (%0d held), share windows %0d, span windows %0d",
             cov_tie_move, cov_pair_move, cov_pair_held, cov_share_fail, cov_span_fail);
    $display("tb adapt random: preset 0 edges %0d, post-cursor tie steps %0d, held target turns %0d, data-mode step edges %0d",
             cov_flat_edges, cov_post_tie_move, cov_flat_target_held, cov_data_step_edges);
    $display(
        "tb adapt random: start-up updates %0d/%0d, gear updates %0d (%0d ends), large-error windows %0d, uneven-level windows %0d, decision windows %0d, eye passes %0d, streak waits %0d",
        cov_blind_apply[Ffe], cov_blind_apply[Lvl], cov_gear_apply, cov_gear_end, cov_large_fail,
        cov_uneven_fail, cov_decision_fail, cov_eye_pass, cov_streak_wait);
  endtask

  // CONVERGENCE RUN
  // The lane first runs frozen at the reset coefficients, which leave this
  // channel with symbol errors, and then adapts every group from them. With
  // +startup=N the first N words run in start-up mode, as the sequencer's
  // start-up step would. Every group must report settled by the end, and none
  // may report it in a block of the drift phase.
  task automatic run_converge(int words, int settle_words);
    int  frozen_errors;
    int  first_pre;
    int  main_cursor;
    int  startup_words;
    int  target0;
    int  outer0;
    int  gear_value;  // also carries the settle fields given on the command line
    int  aid_open_words;
    real rms;

    // The reset bank is preset 0 with a main cursor of 128, and these runs
    // were designed from a unity main cursor, so it is written first.
    void'(apb_write_tap(Pre, 256));
    wait_cycles(1, 1'b0);
    apb_swap();
    wait_cycles(4, 1'b0);
    count_errors = 1'b1;
    wait_cycles(settle_words, 1'b0);
    count_errors  = 1'b0;
    frozen_errors = symbol_errors;
    $display(
        "tb adapt converge: %0d symbol errors in %0d symbols at the reset coefficients, error rms %0.2f LSB",
        frozen_errors, symbols_compared, $sqrt(error_power / real'(symbols_compared)));
    if (frozen_errors == 0) fail("the channel needs no adaptation");
    symbol_errors = 0;
    symbols_compared = 0;
    error_power = 0.0;
    decision_product = 0;
    sent_product = 0;
    outer_decisions = 0;

    // The gain group runs only with +gain, so elsewhere the first pre-cursor
    // tap is held and a channel with a large one gets it programmed, as
    // software would.
    if ($value$plusargs("first_pre=%d", first_pre)) begin
      void'(apb_write_tap(Pre - 1, first_pre));
      wait_cycles(1, 1'b0);
      apb_swap();
      wait_cycles(4, 1'b0);
    end
    // A main cursor below 256 keeps a design whose post-cursor taps clip at
    // 256 within the tap range.
    if ($value$plusargs("main=%d", main_cursor)) begin
      void'(apb_write_tap(Pre, main_cursor));
      wait_cycles(1, 1'b0);
      apb_swap();
      wait_cycles(4, 1'b0);
    end
    if (!$value$plusargs("startup=%d", startup_words)) startup_words = 0;
    // start values of the target and the levels, as software may program them
    if ($value$plusargs("target0=%d", target0)) begin
      void'(apb_write_target(target0));
      wait_cycles(4, 1'b0);
    end
    if ($value$plusargs("outer0=%d", outer0)) begin
      for (int m = 0; m < 4; m++) begin
        void'(apb_write_level(m, ((m >= 2) ? 1 : -1) * ((m == 0 || m == 3) ? outer0 : outer0 / 3)));
        wait_cycles(1, 1'b0);
      end
      wait_cycles(4, 1'b0);
    end

    ctrl.step = {4'd5, 4'd4, 4'd4, 4'd4};
    ctrl.bank_interval = 16'd32;
    ctrl.settle_window = 4'd8;
    ctrl.settle_limit = 4'd2;
    ctrl.settle_count = 4'd4;
    ctrl.settle_errors = 4'd4;
    if ($value$plusargs("settle_count=%d", gear_value)) ctrl.settle_count = 4'(gear_value);
    if ($value$plusargs("settle_errors=%d", gear_value)) ctrl.settle_errors = 4'(gear_value);
    if ($value$plusargs("gear_step=%d", gear_value)) ctrl.gear_step = 4'(gear_value);
    if ($value$plusargs("gear_length=%d", gear_value)) ctrl.gear_length = 4'(gear_value);
    ctrl.blind = startup_words > 0;
    monitor_on = 1'b1;
    if ($test$plusargs("sequencer")) begin
      int used;
      // the sequencer's order: start-up with the taps and the levels, then
      // the taps (the levels too with +levels_run), the levels and the
      // target, each until it settled or for at most 15,000 words
      ctrl.freeze = {!gain_run, $test$plusargs("startup_hold_levels") ? 3'b110 : 3'b010};
      wait_cycles(startup_words, 1'b0);
      ctrl.blind  = 1'b0;
      ctrl.freeze = {!gain_run, $test$plusargs("levels_run") ? 3'b010 : 3'b110};
      used = startup_words;
      for (int i = 0; i < 3; i++) begin
        int g;
        int waited;
        g = (i == 0) ? Ffe : ((i == 1) ? Lvl : Target);
        ctrl.freeze[g] = 1'b0;
        waited = 0;
        while (stat.settled[g] !== 1'b1 && waited < 15000) begin
          tick(1'b0);
          waited++;
        end
        used += waited;
        $display("tb adapt converge: group %0d settled after %0d words of its step%s", g, waited,
                 (stat.settled[g] === 1'b1) ? "" : " (step timeout)");
      end
      ctrl.freeze = {!gain_run, 3'b000};
      if (used < words * 3 / 4) wait_cycles(words * 3 / 4 - used, 1'b0);
    end else begin
      ctrl.freeze = {!gain_run, 3'b000};
      wait_cycles(startup_words, 1'b0);
      ctrl.blind = 1'b0;
      wait_cycles(words * 3 / 4 - startup_words, 1'b0);
    end
    // With +aid_open=N the converged lane runs N more words in start-up mode,
    // which must not close its eye: no block of the window may reach the
    // drift phase's symbol error rate.
    if (!$value$plusargs("aid_open=%d", aid_open_words)) aid_open_words = 0;
    if (aid_open_words > 0) begin
      int drift_before;
      drift_before = drift_blocks;
      aid_counting = 1'b1;
      ctrl.blind = 1'b1;
      wait_cycles(aid_open_words, 1'b0);
      ctrl.blind = 1'b0;
      aid_counting = 1'b0;
      $display(
          "tb adapt converge: %0d symbol errors in %0d words of start-up mode on the open eye, %0d drift blocks",
          aid_errors, aid_open_words, drift_blocks - drift_before);
      if (drift_blocks != drift_before) fail("start-up mode closed the open eye");
    end
    ctrl.step = {4'd7, 4'd6, 4'd7, 4'd7};
    wait_cycles(words / 4 - settle_words - aid_open_words, 1'b0);
    count_errors = 1'b1;
    wait_cycles(settle_words, 1'b0);
    count_errors = 1'b0;
    monitor_on = 1'b0;
    rms = $sqrt(error_power / real'(symbols_compared));
    $display("tb adapt converge: a = %0d/128, levels %0d %0d %0d %0d", signed_field(
             32'(stat.target), NRX_A_W), signed_field(32'(stat.level[0]), NRX_LVL_W), signed_field(
             32'(stat.level[1]), NRX_LVL_W), signed_field(32'(stat.level[2]), NRX_LVL_W),
             signed_field(32'(stat.level[3]), NRX_LVL_W));
    for (int t = 0; t < Taps; t++) begin
      $display("tb adapt converge: tap %0d = %0d", t, signed_field(32'(ffe_stat.active[t]),
                                                                   NRX_COEF_W));
    end
    $display("tb adapt converge: %0d symbol errors in %0d symbols, error rms %0.2f LSB",
             symbol_errors, symbols_compared, rms);
    $display("tb adapt converge: neighbouring decisions' product %0.3f (symbols sent %0.3f), outer decisions %0.3f",
             real'(decision_product) / real'(symbols_compared),
             real'(sent_product) / real'(symbols_compared),
             real'(outer_decisions) / real'(symbols_compared));
    $display("tb adapt converge: first settled after %0d / %0d / %0d / %0d words (FFE, target, levels, gain), %0d settled blocks in the drift phase",
             first_settled[Ffe], first_settled[Target], first_settled[Lvl], first_settled[Gain],
             settled_in_drift);
    if (symbols_compared < settle_words * P / 2) fail("too few symbols compared");
    // With +expect_wrong_eye the lane is known to end on a wrong eye, on which
    // no group may ever report settled.
    if ($test$plusargs("expect_wrong_eye")) begin
      if (symbol_errors * 10 < symbols_compared) fail("the lane did not end on a wrong eye");
      if (settled_in_drift != 0) fail($sformatf("%0d settled blocks on the wrong eye", settled_in_drift));
      for (int g = 0; g < Groups; g++) begin
        if (first_settled[g] >= 0) fail($sformatf("group %0d settled on the wrong eye", g));
      end
      return;
    end
    if (symbol_errors != 0) fail($sformatf("%0d symbol errors after convergence", symbol_errors));
    // three times the channel noise, well inside half the level spacing
    if (rms > 3.0 * noise_sigma) fail($sformatf("error rms %0.2f LSB after convergence", rms));
    // With the plain movement rule (+expect_drift_settle and settle_count 1,
    // settle_errors 0) the drift check must fire, which shows that it can.
    if ($test$plusargs("expect_drift_settle")) begin
      if (settled_in_drift == 0) fail("no settled block in the drift phase with the plain movement rule");
    end else if (settled_in_drift != 0) begin
      fail($sformatf("%0d settled blocks in the drift phase", settled_in_drift));
    end
    for (int g = 0; g < (gain_run ? Groups : Gain); g++) begin
      if (stat.settled[g] !== 1'b1) fail($sformatf("group %0d not settled at the end", g));
    end
    // with the gain group running the outer levels keep their span
    if (gain_run) begin
      int span;
      span = signed_field(32'(stat.level[3]), NRX_LVL_W) - signed_field(32'(stat.level[0]), NRX_LVL_W);
      $display("tb adapt converge: main cursor %0d, first pre-cursor %0d, outer span %0d",
               signed_field(32'(stat.tap[Pre]), NRX_COEF_W),
               signed_field(32'(stat.tap[Pre-1]), NRX_COEF_W), span);
      if (span != 3 * Spacing) fail($sformatf("outer span %0d with the gain group running", span));
    end
  endtask

  // TRACKING RUN
  // The lane starts from the floating-point model's design for the channel
  // (taps, levels and target typed in from its joint design at 12 LSB, the
  // levels scaled to this amplitude), runs frozen, then adapts every group.
  // Adaptation must not make the error rms or the symbol errors worse.
  task automatic run_track(int windows, int window_words);
    int design_taps[24];
    int design_levels[4];
    int design_target;
    int loss;
    int frozen_errors;
    real frozen_rms;
    int last_errors;
    real last_rms;
    bit ok;

    if (!$value$plusargs("channel=%d", loss)) loss = 0;
    if (loss == 30) begin
      design_taps = '{
          -31,
          91,
          -166,
          241,
          511,
          -511,
          70,
          0,
          -21,
          7,
          -12,
          4,
          -7,
          1,
          -4,
          0,
          -2,
          -1,
          -1,
          -1,
          0,
          -2,
          1,
          -3
      };
      design_levels = '{-41, -14, 14, 41};
      design_target = 127;
    end else begin
      design_taps = '{
          -7,
          27,
          -84,
          256,
          39,
          -104,
          7,
          -6,
          -3,
          -2,
          -2,
          -1,
          -1,
          -1,
          -1,
          -1,
          -1,
          -1,
          -1,
          -1,
          0,
          -1,
          0,
          -1
      };
      design_levels = '{-34, -11, 11, 34};
      design_target = 86;
    end
    if (Taps != 24 || loss == 0) fail("the tracking run needs the long-reach taps and +channel");
    for (int t = 0; t < Taps; t++) begin
      ok = apb_write_tap(t, design_taps[t]);
      wait_cycles(1, 1'b0);
    end
    apb_swap();
    wait_cycles(1, 1'b0);
    for (int m = 0; m < 4; m++) begin
      ok = apb_write_level(m, design_levels[m]);
      wait_cycles(1, 1'b0);
    end
    ok = apb_write_target(design_target);
    wait_cycles(5, 1'b0);

    symbol_errors = 0;
    symbols_compared = 0;
    error_power = 0.0;
    decision_product = 0;
    sent_product = 0;
    outer_decisions = 0;
    count_errors = 1'b1;
    wait_cycles(window_words, 1'b0);
    count_errors = 1'b0;
    frozen_errors = symbol_errors;
    frozen_rms = $sqrt(error_power / real'(symbols_compared));
    $display("tb adapt track: %0d symbol errors in %0d symbols at the design, error rms %0.2f LSB",
             frozen_errors, symbols_compared, frozen_rms);

    ctrl.step = {4'd8, 4'd8, 4'd8, 4'd8};
    ctrl.bank_interval = 16'd64;
    ctrl.freeze = 4'b1000;
    for (int w = 0; w < windows; w++) begin
      symbol_errors = 0;
      symbols_compared = 0;
      error_power = 0.0;
      decision_product = 0;
      sent_product = 0;
      outer_decisions = 0;
      count_errors = 1'b1;
      wait_cycles(window_words, 1'b0);
      count_errors = 1'b0;
      last_errors = symbol_errors;
      last_rms = $sqrt(error_power / real'(symbols_compared));
      $display("tb adapt track: window %0d, %0d symbol errors, error rms %0.2f LSB, a = %0d/128",
               w, last_errors, last_rms, signed_field(32'(stat.target), NRX_A_W));
    end
    if (last_rms > frozen_rms)
      fail($sformatf("error rms grew from %0.2f to %0.2f LSB", frozen_rms, last_rms));
    if (last_errors > frozen_errors) begin
      fail($sformatf("symbol errors grew from %0d to %0d", frozen_errors, last_errors));
    end
  endtask

  // DIRECTED CASES
  task automatic run_directed();
    int wanted[NRX_MAX_TAPS];
    int written;
    int seen_swaps;
    int same_edge;
    int held_main;
    int held_pre;
    int level_before;
    int target_before;
    int edge_level;
    bit ok;

    // the gain group's taps get values of their own while everything is frozen
    held_main = 250;
    held_pre = -9;
    ok = apb_write_tap(Pre, held_main);
    wait_cycles(1, 1'b0);
    ok = apb_write_tap(Pre - 1, held_pre);
    wait_cycles(1, 1'b0);
    apb_swap();
    wait_cycles(4, 1'b0);
    if (int'($signed(ffe_stat.active[Pre])) != held_main) fail("main cursor write not taken");

    // run every group but the gain group so the accumulators move away from
    // the bank and table
    ctrl.step = {4'd3, 4'd3, 4'd3, 4'd3};
    ctrl.bank_interval = 16'(Taps);
    ctrl.freeze = 4'b1000;
    wait_cycles(3000, 1'b0);

    // OWNERSHIP: every group refuses register writes while it runs
    for (int g = 0; g < 3; g++) refused[g] = 0;
    ok = apb_write_tap(Pre + 1, 99);
    if (ok) fail("tap write accepted while the FFE group runs");
    ok = apb_write_level(1, 77);
    if (ok) fail("level write accepted while the level group runs");
    ok = apb_write_target(111);
    if (ok) fail("target write accepted while the target group runs");
    // the FFE ignores a strobe that reaches it while owned
    next_bank_apb.write = 1'b1;
    next_bank_apb.tap   = 5'(Pre);
    next_bank_apb.value = 10'h155;
    wait_cycles(3, 1'b0);
    if (int'($signed(ffe_stat.shadow[Pre])) != held_main)
      fail("owned shadow bank took a register write");
    for (int g = 0; g < 3; g++) begin
      if (refused[g] != 1) fail($sformatf("group %0d refused %0d writes", g, refused[g]));
    end

    // SAME-EDGE SWAP: a register swap on the edge of the engine's swap
    join_swap = 1'b1;
    joined = 0;
    for (int c = 0; c < 4 * Taps + 8 && joined == 0; c++) tick(1'b0);
    if (joined == 0) fail("no engine swap seen for the shared-edge case");
    tick(1'b0);
    if (ffe_stat.swapped !== 1'b1) fail("no swap on the shared edge");
    if (ffe_stat.active[Taps-1:0] !== ffe_stat.shadow[Taps-1:0]) begin
      fail("active bank differs from the shadow bank after the shared swap");
    end
    tick(1'b0);
    if (ffe_stat.swapped !== 1'b0) fail("second swap pulse after the shared edge");
    same_edge   = joined;

    // UNFREEZE WITH NO STEP
    ctrl.freeze = '1;
    wait_cycles(3, 1'b0);
    // software sets values well away from the frozen accumulators
    for (int i = 0; i < M; i++) begin
      int t;
      t = adapted_tap(i);
      wanted[t] = int'($signed(stat.tap[t])) + ((i % 2 == 0) ? 40 : -40);
      if (wanted[t] > 511) wanted[t] -= 80;
      if (wanted[t] < -512) wanted[t] += 80;
      ok = apb_write_tap(t, wanted[t]);
      if (!ok) fail("tap write refused while frozen");
      wait_cycles(1, 1'b0);
    end
    apb_swap();
    level_before = int'($signed(stat.level[2])) + 30;
    if (level_before > 127) level_before -= 60;
    ok = apb_write_level(2, level_before);
    wait_cycles(1, 1'b0);
    target_before = int'($signed(stat.target)) - 25;
    ok = apb_write_target(target_before);
    wait_cycles(1, 1'b0);
    ctrl.step = {4'd12, 4'd12, 4'd12, 4'd12};
    ctrl.bank_interval = 16'(Taps);
    // unfreeze with a register write completing on the edge ownership rises
    ctrl.freeze = 4'b1000;
    edge_level = int'($signed(levels_stat.level[1])) + 3;
    ok = apb_write_level(1, edge_level);
    if (!ok) fail("level write on the ownership edge refused");
    written = 0;
    for (int c = 0; c < 400; c++) begin
      tick(1'b0);
      if (c == 6) begin
        int value;
        value = int'($signed(stat.level[1]));
        if (value - edge_level > 1 || edge_level - value > 1) begin
          fail($sformatf(
               "level 1 loaded as %0d, written %0d on the ownership edge", value, edge_level));
        end
      end
      if (bank_adapt.write === 1'b1) begin
        int t;
        int value;
        t = int'(bank_adapt.tap);
        value = int'($signed(bank_adapt.value));
        if (held_tap(t)) begin
          // the frozen gain group's taps are rewritten with their active values
          if (value != int'($signed(ffe_stat.active[t]))) begin
            fail($sformatf("tap %0d of the frozen gain group written as %0d", t, value));
          end
        end else if (value - wanted[t] > 1 || wanted[t] - value > 1) begin
          fail($sformatf("tap %0d stepped from %0d to %0d on unfreeze", t, wanted[t], value));
        end
        written++;
      end
      if (levels_adapt.level_write[2] === 1'b1) begin
        int value;
        value = int'($signed(levels_adapt.level_value[2]));
        if (value - level_before > 1 || level_before - value > 1) begin
          fail($sformatf("level 2 stepped from %0d to %0d on unfreeze", level_before, value));
        end
      end
      if (levels_adapt.target_write === 1'b1) begin
        int value;
        value = int'($signed(levels_adapt.target_value));
        if (value - target_before > 1 || target_before - value > 1) begin
          fail($sformatf("target stepped from %0d to %0d on unfreeze", target_before, value));
        end
      end
    end
    if (written < M) fail("no complete burst after the unfreeze");

    // GAIN TAPS: the engine never wrote them while the gain group was frozen
    if (int'($signed(
            ffe_stat.shadow[Pre]
        )) != held_main || int'($signed(
            ffe_stat.active[Pre]
        )) != held_main) begin
      fail("main cursor changed while the engine ran");
    end
    if (int'($signed(
            ffe_stat.shadow[Pre-1]
        )) != held_pre || int'($signed(
            ffe_stat.active[Pre-1]
        )) != held_pre) begin
      fail("first pre-cursor tap changed while the engine ran");
    end
    $display("tb adapt directed: refused %0d/%0d/%0d, shared swap %0d, %0d writes after unfreeze",
             refused[0], refused[1], refused[2], same_edge, written);
  endtask

  // FREEZE DURING A BURST
  // Both tap groups run, and one or both of them freeze in the cycle in which
  // the engine presents write k of a burst, for every k. The freeze comes
  // from the register field on even k and from the sequencer on odd k. No
  // swap may be taken from the freeze edge to the end of that burst, and
  // after every edge the active bank must hold the last bank that a whole
  // burst built: the copied taps of that burst and, for the groups it did
  // not copy, the taps of the bank before it.
  task automatic track_active();
    for (int t = 0; t < Taps; t++) begin
      if (int'($signed(ffe_stat.active[t])) != m_whole[t]) begin
        fail($sformatf("active tap %0d is %0d, expected %0d from the last whole burst", t,
                       int'($signed(ffe_stat.active[t])), m_whole[t]));
      end
    end
  endtask

  task automatic run_freeze_burst();
    logic [Groups-1:0] stopped[3];
    int freezes;
    int dropped_last;
    int later_swaps;

    stopped[0] = 4'b1001;
    stopped[1] = 4'b0001;
    stopped[2] = 4'b1000;
    freezes = 0;
    dropped_last = 0;
    later_swaps = 0;
    ctrl.step = {4'd3, 4'd3, 4'd3, 4'd3};
    ctrl.bank_interval = 16'(Taps + 5);
    for (int t = 0; t < Taps; t++) m_whole[t] = int'($signed(ffe_stat.active[t]));

    for (int set = 0; set < 3; set++) begin
      for (int k = 0; k < Taps; k++) begin
        int  waited;
        int  left;
        bit  last_write;

        // both tap groups run and a whole burst has been taken
        ctrl.freeze = 4'b0110;
        seq_freeze  = '0;
        waited = 0;
        do begin
          tick(1'b0);
          track_active();
          waited++;
        end while (swap_taken !== 1'b1 && waited < 400);
        if (waited >= 400) fail("no swap before the freeze");

        // freeze in the cycle of write k of the next burst
        waited = 0;
        while (!(bank_adapt.write === 1'b1 && int'(bank_adapt.tap) == k) && waited < 400) begin
          tick(1'b0);
          track_active();
          waited++;
        end
        if (waited >= 400) begin
          fail($sformatf("write %0d of a burst never presented", k));
          continue;
        end
        if (!(m_burst_ffe && m_burst_gain)) fail("the burst does not copy both tap groups");
        last_write = bank_adapt.swap === 1'b1;
        if (last_write != (k == Taps - 1)) fail($sformatf("swap presented with write %0d", k));
        if (k % 2 == 0) ctrl.freeze = ctrl.freeze | stopped[set];
        else seq_freeze = stopped[set];
        freezes++;

        // no swap up to the end of the burst
        left = Taps - k;
        for (int c = 0; c < left; c++) begin
          tick(1'b0);
          if (swap_taken === 1'b1) begin
            fail($sformatf("swap taken %0d edges after a freeze at write %0d of stopped set %b", c,
                           k, stopped[set]));
          end
          track_active();
        end
        if (last_write) dropped_last++;

        // the group left running keeps bursting on the bank before the cut
        for (int c = 0; c < 3 * (Taps + 5); c++) begin
          tick(1'b0);
          if (swap_taken === 1'b1) later_swaps++;
          track_active();
        end
      end
    end
    if (freezes != 3 * Taps) fail($sformatf("%0d freezes, expected %0d", freezes, 3 * Taps));
    if (dropped_last != 3) fail("the freeze at the last write was not reached for every set");
    if (later_swaps == 0) fail("no swap of a group left running after a cut");
    if (cov_burst_full == 0) fail("no burst of every tap after a cut");
    $display("tb adapt freeze_burst: %0d freezes, %0d at the last write, %0d swaps after a cut, %0d dropped swaps and %0d bursts of every tap in the model",
             freezes, dropped_last, later_swaps, cov_swap_dropped, cov_burst_full);
  endtask

  // CUT AND THE BANK TIMER
  // With bank_interval 0 and both tap groups live, I = T and every burst
  // writes all T taps. One group stops in the cycle of write k, for every k,
  // so the burst that started at B is cut at E = B+k+1. A cut neither clears
  // nor holds the timer, and no burst starts at E, so by the unit note's
  // timer rule the next burst starts at max(B+T, E+1), writes all T taps
  // from tap 0 and swaps T edges later. The sets cut a burst that follows
  // another whole one and a burst of every tap after a cut, and stop the
  // FFE or the gain group, from the register field on even k and from the
  // sequencer on odd k.
  task automatic run_cut_timer();
    int cuts;
    int late_starts;
    int wrong_swaps;

    cuts = 0;
    late_starts = 0;
    wrong_swaps = 0;
    ctrl.step = {4'd3, 4'd3, 4'd3, 4'd3};
    ctrl.bank_interval = 16'd0;
    for (int set = 0; set < 4; set++) begin
      int stopped;
      stopped = (set % 2 == 0) ? Ffe : Gain;
      for (int k = 0; k < Taps; k++) begin
        int waited;
        int start_edge;
        int cut_edge;
        int expect_start;
        int expect_swap;
        int seen_start;
        int seen_swap;
        int first_tap;

        // write k of a burst of both tap groups, of every tap for the later sets
        ctrl.freeze = '0;
        seq_freeze  = '0;
        waited = 0;
        do begin
          tick(1'b0);
          waited++;
        end while (!(bank_adapt.write === 1'b1 && int'(bank_adapt.tap) == k && m_burst_ffe &&
                     m_burst_gain && m_burst_full == (set >= 2)) && waited < 400);
        if (waited >= 400) begin
          fail($sformatf("set %0d: write %0d of a burst of both groups never presented", set, k));
          continue;
        end
        start_edge = cycle - k;
        cut_edge = start_edge + k + 1;
        expect_start = (start_edge + Taps > cut_edge + 1) ? start_edge + Taps : cut_edge + 1;
        expect_swap = expect_start + Taps;
        if (k % 2 == 0) ctrl.freeze[stopped] = 1'b1;
        else seq_freeze[stopped] = 1'b1;
        cuts++;

        seen_start = -1;
        seen_swap = -1;
        first_tap = -1;
        while (cycle < expect_swap + 2 * Taps && (seen_start < 0 || seen_swap < 0)) begin
          tick(1'b0);
          if (seen_start < 0 && bank_adapt.write === 1'b1 && cycle >= cut_edge) begin
            seen_start = cycle;
            first_tap = int'(bank_adapt.tap);
          end
          if (seen_swap < 0 && swap_taken === 1'b1) seen_swap = cycle;
        end
        if (seen_start != expect_start || first_tap != 0) begin
          late_starts++;
          fail($sformatf(
               "set %0d, cut at write %0d: burst B %0d cut at %0d, next burst starts at %0d from tap %0d, expected %0d from tap 0",
               set, k, start_edge, cut_edge, seen_start, first_tap, expect_start));
        end
        if (seen_swap != expect_swap) begin
          wrong_swaps++;
          fail($sformatf("set %0d, cut at write %0d: swap taken at %0d, expected %0d", set, k,
                         seen_swap, expect_swap));
        end
      end
    end
    if (cuts != 4 * Taps) fail($sformatf("%0d cuts, expected %0d", cuts, 4 * Taps));
    $display("tb adapt cut_timer: %0d cuts, %0d next bursts off the timer rule, %0d swaps off it",
             cuts, late_starts, wrong_swaps);
  endtask

  // RESET REFERENCE COPY
  // The FFE group stays frozen from the port reset, so its taps keep the
  // reset value of their reference copy. The gain group loads on preset 1
  // and settles, then preset 0 gives it the first post-cursor, and its next
  // window end reads that tap's reset copy. The words carry no error, so the
  // main cursor holds and only the phase ties move the taps.
  task automatic run_reset_ref();
    int waited;
    int switch_edge;
    int held_edges;

    preset = NRX_PRESET_W'(1);
    for (int t = 0; t < NRX_MAX_TAPS; t++) begin
      rand_active[t] = (t < Taps) ? nrx_preset_tap(CFG, 1, t) : '0;
    end
    for (int m = 0; m < 4; m++) rand_table.level[m] = NRX_LVL_W'((2 * m - 3) * Spacing / 2);
    for (int m = 0; m < 3; m++) rand_table.threshold[m] = NRX_LVL_W'((m - 1) * Spacing);
    for (int i = 0; i < 4; i++) begin
      for (int j = 0; j < 4; j++) rand_table.reference[i][j] = '0;
    end
    rand_table.target = '0;
    rand_y.valid = 1'b1;
    rand_y.sample = '0;
    rand_dec.valid = 1'b1;
    rand_dec.flag = '0;
    for (int k = 0; k < P; k++) rand_dec.symbol[k] = NRX_SYM_W'(k % 4);
    ctrl.step = {4'd8, 4'd8, 4'd8, 4'd8};
    ctrl.settle_window = 4'd2;
    ctrl.settle_limit = 4'd1;
    ctrl.settle_count = 4'd1;
    ctrl.settle_errors = 4'd0;

    // gain group alone on preset 1
    ctrl.freeze = 4'b0111;
    waited = 0;
    while (!(m_loaded[Gain] && m_settled[Gain]) && waited < 2000) begin
      tick(1'b0);
      waited++;
    end
    if (waited >= 2000) fail("the gain group did not settle on preset 1");

    // preset 0 with no movement allowed
    preset = '0;
    ctrl.settle_limit = 4'd0;
    switch_edge = cycle;
    held_edges = 0;
    waited = 0;
    while (flat_gain_closes == 0 && waited < 200) begin
      tick(1'b0);
      if (m_settled[Gain] && stat.settled[Gain] === 1'b1) held_edges++;
      waited++;
    end
    wait_cycles(40, 1'b0);

    if (cov_load[Ffe] != 0) fail("the FFE group loaded, so no reset copy is read");
    if (flat_gain_closes == 0) fail("no window end of the gain group on preset 0");
    if (flat_gain_post_ref != 0)
      fail($sformatf("post-cursor reference %0d at the first window end", flat_gain_post_ref));
    if (!flat_gain_first) fail("the model clears the gain group's settled flag on preset 0");
    $display(
        "tb adapt reset_ref: preset 0 from cycle %0d, %0d gain window ends on it, settled %0d after the first, held on %0d edges up to it",
        switch_edge, flat_gain_closes, flat_gain_first, held_edges);
  endtask

  // MAIN
  initial begin
    string mode;
    if (!$value$plusargs("mode=%s", mode)) mode = "random";
    closed_loop = (mode != "random" && mode != "reset_ref");
    errors = 0;
    cycle = 0;
    checks = 0;
    model_edge = 0;
    slot_count = 0;
    turn_count = 0;
    seed = 0;
    quiet = 0;
    symbol_errors = 0;
    symbols_compared = 0;
    count_errors = 0;
    monitor_on = 0;
    aid_counting = 0;
    aid_errors = 0;
    block_words = 0;
    block_errors = 0;
    block_number = 0;
    settled_in_drift = 0;
    drift_blocks = 0;
    for (int g = 0; g < Groups; g++) begin
      block_settled[g] = 0;
      first_settled[g] = -1;
    end
    gain_run = $test$plusargs("gain");
    preset = '0;
    if ($value$plusargs("preset=%d", preset_index)) preset = NRX_PRESET_W'(preset_index);
    last_decision = 0;
    last_sent = 0;
    error_power = 0.0;
    decision_product = 0;
    sent_product = 0;
    outer_decisions = 0;
    for (int j = 0; j < ChannelTaps; j++) line[j] = 0;
    pick_channel();
    for (int g = 0; g < Groups; g++) begin
      cov_load[g]  = 0;
      cov_apply[g] = 0;
      cov_blind_apply[g] = 0;
      refused[g]   = 0;
    end
    cov_burst_masked = 0;
    cov_swap_dropped = 0;
    cov_burst_full = 0;
    cov_pair_move = 0;
    cov_pair_held = 0;
    cov_tie_move = 0;
    cov_post_tie_move = 0;
    cov_data_step_edges = 0;
    cov_flat_edges = 0;
    cov_flat_target_held = 0;
    cov_target_clamp = 0;
    cov_share_fail = 0;
    cov_span_fail = 0;
    cov_gear_apply = 0;
    cov_gear_end = 0;
    cov_large_fail = 0;
    cov_streak_wait = 0;
    cov_uneven_fail = 0;
    cov_decision_fail = 0;
    cov_eye_pass = 0;
    flat_gain_closes = 0;
    flat_gain_first = 0;
    flat_gain_post_ref = 0;
    for (int e = 0; e < Hist; e++) begin
      h_x[e].valid = 0;
      h_dec[e].valid = 0;
      h_slot[e] = 0;
      h_turn[e] = 0;
      h_seed[e] = 0;
      for (int g = 0; g < Groups; g++) h_step[e][g] = 0;
      h_gear[e] = 0;
      h_blind[e] = 0;
      h_couple[e] = 0;
      for (int k = 0; k < P; k++) begin
        h_x[e].sample[k] = 0;
        h_y[e][k] = 0;
        h_dec[e].symbol[k] = 0;
      end
      for (int i = 0; i < 4; i++) begin
        h_table[e].level[i] = 0;
        for (int j = 0; j < 4; j++) h_table[e].reference[i][j] = 0;
      end
      h_table[e].target = 0;
      for (int m = 0; m < 3; m++) h_table[e].threshold[m] = 0;
    end
    model_reset();

    rst_n = 1'b0;
    dp_rst_n = 1'b0;
    x_word = '0;
    rand_y = '0;
    rand_dec = '0;
    rand_table = '0;
    rand_active = '0;
    low_density = 1'b0;
    ctrl = '0;
    ctrl.freeze = '1;
    ctrl.step = {4'd8, 4'd8, 4'd8, 4'd8};
    ctrl.target_min = -NRX_A_W'(256);
    ctrl.target_max = NRX_A_W'(255);
    ctrl.bank_interval = 16'd8;
    ctrl.settle_window = 4'd2;
    ctrl.settle_limit = 4'd1;
    ctrl.settle_count = 4'd1;
    ctrl.settle_errors = 4'd0;
    ctrl.blind = 1'b0;
    ctrl.gear_step = 4'd4;
    ctrl.gear_length = 4'd0;
    ctrl.data_step = 4'd6;
    seq_freeze = '0;
    data_step = 1'b0;
    join_swap = 1'b0;
    joined = 0;
    stim_mode = StimRandom;
    dec_ahead[0] = '0;
    dec_ahead[1] = '0;
    bank_apb = '0;
    levels_apb = '0;
    next_bank_apb = '0;
    next_levels_apb = '0;
    dfe_ctrl = '0;
    random_table();

    port_reset(mode == "random");
    if (mode == "random") begin
      run_random(60000);
    end else if (mode == "converge") begin
      wait_cycles(20, 1'b0);
      run_converge(80000, 5000);
    end else if (mode == "track") begin
      wait_cycles(20, 1'b0);
      run_track(6, 3000);
    end else if (mode == "directed") begin
      wait_cycles(20, 1'b0);
      run_directed();
    end else if (mode == "freeze_burst") begin
      wait_cycles(20, 1'b0);
      run_freeze_burst();
    end else if (mode == "cut_timer") begin
      wait_cycles(20, 1'b0);
      run_cut_timer();
    end else if (mode == "reset_ref") begin
      wait_cycles(20, 1'b0);
      run_reset_ref();
    end else begin
      fail($sformatf("unknown mode %s", mode));
    end

    $display("tb adapt %s: P=%0d taps=%0d, %0d cycles, %0d checks, %0d errors", mode, P, Taps,
             cycle, checks, errors);
    if (errors != 0) begin
      $error("tb adapt: FAILED");
    end else begin
      $display("tb adapt: PASSED");
    end
    $finish;
  end

endmodule
