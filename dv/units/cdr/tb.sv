// Unit testbench of the clock recovery against a word-level reference of its notes.
`timescale 1ns / 1ps
`include "nrx_typedef.svh"

module tb;
  import nrx_pkg::*;

`ifdef TB_FULL_WIDTH
  localparam nrx_cfg_t CFG = NRX_CFG_LR;
`else
  localparam nrx_cfg_t CFG = NRX_CFG_LR_P8;
`endif
  localparam int Par = CFG.par;
  localparam int Frac = NRX_CDR_FRAC_W;
  localparam int FreqMax = int'((longint'(Par) * 300 * 64 * 65536) / 1000000);  // 300 ppm
  localparam int FreqRest = int'((longint'(Par) * 10 * 64 * 65536) / 1000000);  // 10 ppm
  localparam int TermMax = 32767;  // proportional and direct terms saturate to 16 bits
  localparam int TermMin = -32768;
  localparam int TrimOffset = 4;  // every shift is the field plus 4
  localparam int PropLift = $clog2(128 / Par) / 2;  // taken off the proportional shift
  localparam int PhaseMod = 64 << Frac;
  localparam int Cycles = 24000;
  localparam int WatchdogCycles = Cycles + 1000;
  localparam int AfeDelay = 3;  // the product's external delay, for the loop figure

  `include "tb_cdr_dut.svh"

  // STIMULUS STORE
  // Word w is on y_i and table_i before edge w+1 and on dec_i before edge w+3.
  // Register fields and resets are stored by the edge that samples them.
  int            word_y        [    Cycles] [Par];
  int            word_sym      [    Cycles] [Par];
  bit            word_y_valid  [    Cycles];
  bit            word_dec_valid[    Cycles];
  int            word_ref      [    Cycles] [  4] [4];
  nrx_cdr_ctrl_t edge_ctrl     [Cycles + 8];
  bit            edge_rst      [Cycles + 8];
  bit            edge_dp_rst   [Cycles + 8];

  // Phases of the run, in cycles
  localparam int RandomEnd = 9000;
  localparam int LowDensityEnd = 12000;
  // The frequency alone moves the code while the words are gated, 115 wraps
  // over the section at the clamp of P = 128 and 7 at that of P = 8. The
  // section needs 40 wraps at P = 128 and a third of the clamp's below it.
  localparam int GatedWraps = int'(longint'(LowDensityEnd - RandomEnd) * FreqMax / PhaseMod);
  localparam int GatedWrapsMin = (Par == 128) ? 40 : GatedWraps / 3;
  localparam int ManualEnd = 14500;
  localparam int SearchEnd = 20150;
  localparam int LatencyStart = 20200;
  localparam int LatencyStep = 21200;

  // Searches: the grid of the test has 13 points (n = 6) of 64 edges. A
  // search locks after a survey of the 13 points and an approach to the best
  // point j, (13 + j + 1) dwells after its first edge.
  localparam int SearchStep = int'((longint'(Par) * 50 * 64 * 65536) / 1000000);  // 50 ppm
  localparam int SearchDwell = 64;
  localparam int GridPoints = 13;
  localparam int SweepEdges = GridPoints * SearchDwell;
  localparam int BestIndex = 8;  // the one clean point (-5s)
  localparam int TieFirst = 3;  // two clean points (+3s and -4s)
  localparam int TieSecond = 9;
  localparam int RetryIndex = 2;  // +2s
  localparam int BestDwells = GridPoints + BestIndex + 1;
  localparam int TieDwells = GridPoints + TieFirst + 1;
  // A survey over the limit, a survey and an approach that fails on a noisy
  // dwell and again after its kick, then a survey and an approach that fail
  // once and lock after the kick
  localparam int ApproachDwells = RetryIndex + 2;
  localparam int RetryDwells = 3 * GridPoints + 2 * ApproachDwells;
  localparam int KickEdges = 32;
  localparam int SweepBest = ManualEnd + 10;
  localparam int SweepTie = SweepBest + BestDwells * SearchDwell + 20;
  localparam int SweepRetry = SweepTie + TieDwells * SearchDwell + 20;
  localparam int SweepRetryEnd = SweepRetry + RetryDwells * SearchDwell + 20;

  function automatic int rand_range(int low, int high);
    return low + int'($urandom_range(high - low));
  endfunction

  function automatic void random_table(int word, int target_max);
    int level  [4];
    int a_level[4];
    int target;
    target   = rand_range(0, target_max);
    level[0] = -rand_range(70, 120);
    level[1] = -rand_range(15, 45);
    level[2] = rand_range(15, 45);
    level[3] = rand_range(70, 120);
    for (int i = 0; i < 4; i++) begin
      a_level[i] = (target * level[i] + 64) >>> 7;
    end
    for (int i = 0; i < 4; i++) begin
      for (int j = 0; j < 4; j++) begin
        word_ref[word][i][j] = level[j] + a_level[i];
      end
    end
  endfunction

  function automatic void copy_table(int word);
    for (int i = 0; i < 4; i++) begin
      for (int j = 0; j < 4; j++) begin
        word_ref[word][i][j] = word_ref[word-1][i][j];
      end
    end
  endfunction

  // Samples near the references, with a chosen noise
  function automatic void word_near_reference(int word, int noise);
    int previous;
    previous = (word > 0) ? word_sym[word-1][Par-1] : 0;
    for (int k = 0; k < Par; k++) begin
      int r;
      word_sym[word][k] = rand_range(0, 3);
      r = word_ref[word][previous][word_sym[word][k]];
      word_y[word][k] = r + rand_range(-noise, noise);
      if (word_y[word][k] > 127) word_y[word][k] = 127;
      if (word_y[word][k] < -128) word_y[word][k] = -128;
      previous = word_sym[word][k];
    end
  endfunction

  // Detector sum of one word after a valid word, for choosing a test pattern
  function automatic longint pattern_sum(int word);
    int previous;
    int r_before;
    int r;
    longint sum;
    previous = word_sym[word-1][Par-1];
    r_before = word_ref[word-1][word_sym[word-1][Par-2]][previous];
    sum = 0;
    for (int k = 0; k < Par; k++) begin
      r = word_ref[word][previous][word_sym[word][k]];
      if (k == 0) sum += longint'(word_y[word][0]) * r_before - longint'(word_y[word-1][Par-1]) * r;
      else sum += longint'(word_y[word][k]) * r_before - longint'(word_y[word][k-1]) * r;
      r_before = r;
      previous = word_sym[word][k];
    end
    return sum;
  endfunction

  // A full-scale word whose samples all push the detector sum one way: the
  // sample of slot k enters the sum with the weight r(k-1) - r(k+1).
  function automatic void extreme_word(int word, bit negative);
    int previous;
    int r[Par];
    int r_before;
    previous = word_sym[word-1][Par-1];
    r_before = word_ref[word-1][word_sym[word-1][Par-2]][previous];
    for (int k = 0; k < Par; k++) begin
      word_sym[word][k] = rand_range(0, 3);
      r[k] = word_ref[word][previous][word_sym[word][k]];
      previous = word_sym[word][k];
    end
    for (int k = 0; k < Par; k++) begin
      int weight;
      if (k == Par - 1) weight = r[k-1];
      else weight = ((k == 0) ? r_before : r[k-1]) - r[k+1];
      word_y[word][k] = ((weight > 0) != negative) ? 127 : -128;
    end
  endfunction

  // Dwell number at an edge of a search that started at edge start, or -1
  // outside it
  function automatic int search_dwell_number(int g, int start, int dwells);
    if (g <= start || g > start + dwells * SearchDwell) return -1;
    return (g - start - 1) / SearchDwell;
  endfunction

  // Noise of the word whose slicer errors reach the search at edge g
  function automatic int search_noise(int g);
    int k;
    k = search_dwell_number(g, SweepBest, BestDwells);
    if (k >= 0) return (k % GridPoints == BestIndex) ? 4 : 70;
    k = search_dwell_number(g, SweepTie, TieDwells);
    if (k >= 0) return (k % GridPoints == TieFirst || k % GridPoints == TieSecond) ? 4 : 70;
    k = search_dwell_number(g, SweepRetry, RetryDwells);
    if (k >= GridPoints && k < 2 * GridPoints) return (k - GridPoints == RetryIndex) ? 4 : 70;
    if (k >= 2 * GridPoints + ApproachDwells) begin
      k = k - 2 * GridPoints - ApproachDwells;
      return (k == RetryIndex || k == GridPoints + ApproachDwells - 1) ? 4 : 70;
    end
    return 70;
  endfunction

  function automatic void build_stimulus();
    nrx_cdr_ctrl_t c;
    c = '0;
    c.fast = 1'b1;
    c.kp_fast = 4'd2;
    c.ki_fast = 4'd6;
    c.kp_slow = 4'd2;
    c.ki_slow = 4'd7;
    c.lead_fast = 2'd2;
    c.lead_slow = 2'd2;
    c.gain_trim = 4'd1;
    c.density_floor = 8'd2;
    c.search_step = 16'(SearchStep);
    c.search_dwell = 16'(SearchDwell);
    c.phase_window = 4'd3;
    c.phase_threshold = 16'd2000;
    c.lock_error = 8'd24;
    c.lock_limit = 16'd40;

    for (int g = 0; g < Cycles + 8; g++) begin
      c.freq_write = 1'b0;
      edge_rst[g] = (g >= 3);
      edge_dp_rst[g] = (g >= 6);

      // Random traffic: gains, freeze, density floor, frequency writes and datapath resets
      if (g < RandomEnd) begin
        if (g % 150 == 0) begin
          c.fast = 1'($urandom_range(1));
          c.kp_fast = 4'($urandom_range(6));
          c.kp_slow = 4'($urandom_range(15));
          c.ki_fast = 4'($urandom_range(12));
          c.ki_slow = 4'($urandom_range(15));
          c.lead_fast = 2'($urandom_range(3));
          c.lead_slow = 2'($urandom_range(3));
          c.gain_trim = 4'($urandom_range(15));
          c.manual = ($urandom_range(9) == 0);
          c.manual_code = 6'($urandom_range(63));
          c.integral_en = ($urandom_range(3) != 0);
          c.freeze = ($urandom_range(7) == 0);
          c.density_floor = 8'($urandom_range(Par / 2));
          c.lock_error = 8'($urandom_range(60));
          c.phase_window = 4'($urandom_range(6));
          c.phase_threshold = 16'($urandom_range(20000));
          c.sweep = ($urandom_range(7) == 0);
          c.trust = 1'($urandom_range(1));
          c.trust_limit = 8'($urandom_range(Par));
          // Every sixth block fails every slot with the gate on and a window
          // bound of 0, so that every window sticks without a kick and two
          // leaning the same way release the gate.
          if (g % 900 == 450) begin
            c.trust = 1'b1;
            c.trust_limit = 8'd0;
            c.lock_error = 8'd0;
            c.phase_threshold = 16'd0;
          end
        end
        if ($urandom_range(199) == 0) begin
          c.freq_write = 1'b1;
          c.freq_value = 24'($signed(rand_range(-300000, 300000)));
        end
        // The last two blocks enter manual mode from a loop that holds a
        // direct term. No slot fails the lock error there, so no tracking
        // kick has cleared the held term.
        if (g >= RandomEnd - 300) begin
          c.manual = (g >= RandomEnd - 150);
          c.sweep = 1'b0;
          c.freeze = 1'b0;
          c.lead_fast = 2'd2;
          c.lead_slow = 2'd2;
          c.density_floor = 8'd1;
          c.lock_error = 8'd255;
        end
        if (g > 100 && $urandom_range(499) == 0) begin
          for (int j = g; j < g + 1 + int'($urandom_range(6)) && j < RandomEnd; j++) begin
            edge_dp_rst[j] = 1'b0;
          end
        end
      end

      // Low density: one level under a frequency offset
      if (g == RandomEnd) begin
        c.manual = 1'b0;
        c.sweep = 1'b0;
        c.trust = 1'b0;
        c.freeze = 1'b0;
        c.integral_en = 1'b1;
        c.fast = 1'b1;
        c.kp_fast = 4'd0;
        c.ki_fast = 4'd4;
        c.density_floor = 8'(Par / 4);
        c.freq_write = 1'b1;
        c.freq_value = 24'(FreqMax);
      end
      if (g == RandomEnd + 1500) begin
        c.freq_write = 1'b1;
        c.freq_value = 24'($signed(-FreqMax));
      end

      // Manual slew toward random codes
      if (g >= LowDensityEnd && g < ManualEnd) begin
        c.manual = 1'b1;
        if (g % 40 == 0) c.manual_code = 6'($urandom_range(63));
      end
      if (g == ManualEnd) begin
        c.manual = 1'b0;
        c.freq_write = 1'b1;
        c.freq_value = '0;
      end

      // Frequency search: a best point, a tie, and a sweep over the limit
      // followed by one that locks
      if (g == SweepBest || g == SweepTie || g == SweepRetry) begin
        c.search = 1'b1;
        c.lock_error = 8'd24;
        c.lock_limit = 16'd40;
      end
      if (g == SweepTie - 10 || g == SweepRetry - 10 || g == SweepRetryEnd) c.search = 1'b0;
      if (g == SearchEnd) begin
        c.search = 1'b0;
        c.integral_en = 1'b0;
        c.freeze = 1'b0;
      end

      // Latency: a quiet loop, then one word with a large detector output.
      // From an unscaled sum of 2^15 up both terms saturate, which moves the
      // code by almost a step at once. The code is first slewed to mid-range,
      // because beside the wrap at a frequency of 0 the wrap hold keeps it.
      if (g == LatencyStart) begin
        c.manual = 1'b1;
        c.manual_code = 6'd32;
        c.fast = 1'b1;
        c.kp_fast = 4'd0;
        c.lead_fast = 2'd3;
        c.integral_en = 1'b0;
        c.density_floor = 8'd0;
        c.freq_write = 1'b1;
        c.freq_value = '0;
        c.phase_window = 4'd3;
        c.phase_threshold = 16'd64;
      end
      if (g == LatencyStart + 200) c.manual = 1'b0;
      if (edge_dp_rst[g] && g >= RandomEnd && $urandom_range(999) == 0 && g < LatencyStart &&
          !(g >= ManualEnd && g < SearchEnd)) begin
        edge_dp_rst[g] = 1'b0;
      end
      edge_ctrl[g] = c;
    end

    for (int w = 0; w < Cycles; w++) begin
      // The search words keep every reference near the sample range, so
      // that only the noise makes slicer errors.
      if (w == 0 || w % 700 == 0) random_table(w, (w >= ManualEnd && w < SearchEnd) ? 20 : 100);
      else copy_table(w);
      word_y_valid[w]   = 1'b1;
      word_dec_valid[w] = 1'b1;

      if (w < RandomEnd) begin
        for (int k = 0; k < Par; k++) begin
          word_sym[w][k] = rand_range(0, 3);
          word_y[w][k]   = (w % 1000 < 500) ? rand_range(-128, 127) : rand_range(-20, 20);
        end
        if (w > 0 && $urandom_range(9) == 0) extreme_word(w, 1'($urandom_range(1)));
        word_y_valid[w]   = ($urandom_range(19) != 0);
        word_dec_valid[w] = ($urandom_range(29) != 0);
      end else if (w < LowDensityEnd) begin
        int level;
        level = (w % 2000 < 1000) ? 3 : 0;
        for (int k = 0; k < Par; k++) begin
          word_sym[w][k] = level;
          word_y[w][k]   = rand_range(-128, 127);
        end
        if (w % 97 == 0) word_sym[w][Par/2] = 1;
      end else if (w < ManualEnd) begin
        word_near_reference(w, 60);
      end else if (w < SearchEnd) begin
        word_near_reference(w, search_noise(w + 6));
      end else begin
        for (int k = 0; k < Par; k++) begin
          word_sym[w][k] = rand_range(0, 3);
          word_y[w][k]   = 0;
        end
        if (w == LatencyStep) begin
          extreme_word(w, 1'b0);
          if (pattern_sum(w) < 32768) $error("latency word sum %0d is below 32768", pattern_sum(w));
        end
      end
    end
  endfunction

  // REFERENCE
  // The clock recovery as its notes describe it, one word at a time: detector
  // at edge w+3, gains at edge w+4, accumulators at edge w+5.
  longint ref_sum          [Cycles];
  int     ref_toggles      [Cycles];
  int     ref_fails        [Cycles];
  bit     ref_valid8       [Cycles];
  int     ref_prop         [Cycles];
  int     ref_direct       [Cycles];
  int     ref_integ        [Cycles];
  bit     ref_valid9       [Cycles];
  bit     ref_live9        [Cycles];
  int     ref_fail_count   [Cycles];
  int     last_y;
  int     last_q;
  int     last_sym;
  bit     last_valid;
  longint theta;
  int     code_ref;
  int     held;
  int     freq;
  bit     wrap_valid;
  bit     wrap_repeat;
  bit     low_density_flag;
  bit     search_active;
  bit     search_locked;
  int     dwell;
  int     fail_total;
  int     grid_mag;
  bit     grid_neg;
  int     best_count;
  int     best_before;
  longint repeat_bound;
  int     best_mag;
  bit     best_neg;
  bit     search_approach;
  bit     search_retry;
  bit     grid_load;  // search frequency registered for the next edge
  int     grid_value;
  int     kick_edges;  // edges stepped by a search kick
  int     lock_count;
  longint lock_sum;
  bit     lock_live;
  bit     phase_locked;
  bit     lock_lean;  // two stuck windows in a row leaned the same way
  bit     lock_stuck;  // the last judged window leaned with the gate over its limit on every edge
  bit     lock_stuck_down;
  bit     lock_held;  // the gate was over its limit on every edge of the window so far
  bit     lock_total_held;
  bit     lock_judge;
  longint lock_fails;
  longint lock_fail_total;
  int     track_kick_left;  // tracking-kick edges still to come
  int     track_kicks;  // tracking kicks started
  int     track_kick_edges;  // edges stepped by tracking kicks
  longint lock_total;
  bit     lock_total_live;
  int     lock_passes;  // phase-lock windows that passed
  int     lock_misses;  // live windows over the bound
  int     lock_gated;  // windows failed by a word that was not live
  int     manual_held;  // manual edges that moved a held direct term into the phase
  int     word_failures;  // failure count of the word registered at edge 10
  int     sweep_edges;  // edges stepped by sweep mode
  int     sweep_held;  // sweep edges that moved a held direct term into the phase
  int     trust_skips;  // nonzero integral terms skipped by the trust gate
  int     trust_takes;  // nonzero integral terms taken with the trust gate on, within the limit
  int     trust_releases;  // nonzero integral terms over the limit taken after a leaning window
  int     lock_leans;  // judged windows that failed the movement test

  function automatic int saturate(longint value);
    if (value > TermMax) return TermMax;
    if (value < TermMin) return TermMin;
    return int'(value);
  endfunction

  function automatic int clamp(longint value, int limit);
    if (value > limit) return limit;
    if (value < -limit) return -limit;
    return int'(value);
  endfunction

  // Offset from the loop's code to the next code, with the wrap hysteresis of
  // one step for a resting code and the move limited to 4 steps
  function automatic int wrap_hold(int code, int raw, bit resting);
    int target;
    int step;
    if (resting && code <= 3 && raw >= 63) target = -code;
    else if (resting && code >= 60 && raw <= 0) target = 63 - code;
    else target = ((raw - code + 32) % 64 + 64) % 64 - 32;
    step = clamp(target, 4);
    return ((step - (raw - code) + 32) % 64 + 64) % 64 - 32;
  endfunction

  function automatic longint shift_floor(longint value, int shift);
    return value >>> shift;
  endfunction

  function automatic longint shift_round(longint value, int shift);
    if (shift == 0) return value;
    return (value + (longint'(1) <<< (shift - 1))) >>> shift;
  endfunction

  function automatic void reference_reset();
    theta = 0;
    code_ref = 0;
    held = 0;
    freq = 0;
    wrap_valid = 0;
    wrap_repeat = 0;
    low_density_flag = 0;
    last_valid = 0;
    last_sym = 0;
    search_active = 0;
    search_locked = 0;
    dwell = 0;
    fail_total = 0;
    grid_mag = 0;
    grid_neg = 0;
    best_count = 0;
    best_mag = 0;
    best_neg = 0;
    search_approach = 0;
    search_retry = 0;
    grid_load = 0;
    grid_value = 0;
    repeat_bound = 0;
    lock_count = 0;
    lock_sum = 0;
    lock_live = 1;
    lock_held = 1;
    lock_judge = 0;
    lock_fails = 0;
    track_kick_left = 0;
    phase_locked = 0;
    lock_lean = 0;
    lock_stuck = 0;
    lock_stuck_down = 0;
    word_failures = Par;
  endfunction

  // Phase-lock window and tracking kick at an edge 10, from the notes. fails
  // is the failure count that the search adds on the same edge.
  function automatic void phase_lock_edge(nrx_cdr_ctrl_t c, bit dp_run, int prop, bit live,
                                          int fails, bit held);
    longint sum;
    longint fail_sum;
    bit all_live;
    bit all_held;
    if (!dp_run || c.search || c.manual || c.freeze || c.sweep || track_kick_left > 0) begin
      lock_count = 0;
      lock_sum = 0;
      lock_fails = 0;
      lock_live = 1;
      lock_held = 1;
      lock_judge = 0;
      phase_locked = 0;
      lock_lean = 0;
      lock_stuck = 0;
      lock_stuck_down = 0;
      if (!dp_run || c.search || c.manual || c.freeze || c.sweep) track_kick_left = 0;
      else track_kick_left--;
      return;
    end
    if (lock_judge) begin
      longint magnitude;
      bit still;
      bit passed;
      bit kick;
      magnitude = (lock_total < 0) ? -lock_total : lock_total;
      still = magnitude < (longint'(c.phase_threshold) << c.phase_window);
      passed = lock_total_live && still;
      lock_lean = lock_total_held && !still && lock_stuck && ((lock_total < 0) == lock_stuck_down);
      lock_stuck = lock_total_held && !still;
      lock_stuck_down = lock_total < 0;
      if (lock_lean) lock_leans++;
      kick = passed && phase_locked && (lock_fail_total > ((longint'(Par) << c.phase_window) >> 3));
      phase_locked = passed && !kick;
      if (kick) begin
        track_kick_left = 32;
        track_kicks++;
      end
      if (phase_locked) lock_passes++;
      else if (lock_total_live) lock_misses++;
      else lock_gated++;
    end
    sum = lock_sum + prop;
    fail_sum = lock_fails + fails;
    all_live = lock_live && live;
    all_held = lock_held && held;
    if (lock_count == (1 << c.phase_window) - 1) begin
      lock_total = sum;
      lock_fail_total = fail_sum;
      lock_total_live = all_live;
      lock_total_held = all_held;
      lock_judge = 1;
      lock_count = 0;
      lock_sum = 0;
      lock_fails = 0;
      lock_live = 1;
      lock_held = 1;
    end else begin
      lock_count = (lock_count + 1) % 32768;
      lock_sum = sum;
      lock_fails = fail_sum;
      lock_live = all_live;
      lock_held = all_held;
      lock_judge = 0;
    end
  endfunction

  function automatic void reference_edge(int g);
    int w10;
    int w9;
    int w8;
    nrx_cdr_ctrl_t c;
    c   = edge_ctrl[g];
    w10 = g - 5;
    w9  = g - 4;
    w8  = g - 3;

    // Accumulators, edge w+5
    if (!edge_dp_rst[g]) begin
      wrap_valid = 0;
      search_active = 0;
      search_locked = 0;
      dwell = 0;
      fail_total = 0;
      grid_mag = 0;
      grid_neg = 0;
      repeat_bound = longint'(best_count) + (best_count >> 1) + (c.search_dwell >> 1);
      best_count = 0;
      best_mag = 0;
      best_neg = 0;
      search_approach = 0;
      search_retry = 0;
      grid_load = 0;
      word_failures = Par;
      phase_lock_edge(c, 0, 0, 0, 0, 0);
    end else begin
      longint add_a;
      longint add_b;
      int held_next;
      int code_next;
      int step;
      int prop;
      int direct;
      int integ;
      bit valid9;
      int fail_count;
      bit load;
      int load_value;
      bit tracking;
      bit leaning;
      bit over_limit;
      bit untrusted;
      prop = (w10 >= 0) ? ref_prop[w10] : 0;
      direct = (w10 >= 0) ? ref_direct[w10] : 0;
      integ = (w10 >= 0) ? ref_integ[w10] : 0;
      // The failure count of a word reaches the search one edge after its
      // proportional term.
      valid9 = (w10 >= 1) ? ref_valid9[w10-1] && edge_dp_rst[g-1] : 0;
      fail_count = (w10 >= 1) ? ref_fail_count[w10-1] : 0;
      tracking = (track_kick_left > 0);
      if (c.manual) begin
        int distance;
        distance  = ((int'(c.manual_code) - code_ref + 32) % 64 + 64) % 64 - 32;
        add_a     = longint'(clamp(distance, 4)) << Frac;
        add_b     = held;
        held_next = 0;
        if (held != 0) manual_held++;
      end else if (c.sweep) begin
        add_a     = longint'(NRX_CDR_SWEEP_STEP) << Frac;
        add_b     = held;
        held_next = 0;
        sweep_edges++;
        if (held != 0) sweep_held++;
      end else if (c.search && search_active && search_approach && search_retry &&
                   !search_locked && dwell < KickEdges) begin
        add_a     = (longint'(1) << Frac) + held;
        add_b     = freq;
        held_next = 0;
        kick_edges++;
      end else if (track_kick_left > 0) begin
        add_a     = (longint'(1) << Frac) + held;
        add_b     = freq;
        held_next = 0;
        track_kick_edges++;
      end else begin
        int raw;
        add_a     = prop;
        add_b     = freq;
        raw       = int'((((theta + add_a + add_b + direct) % PhaseMod + PhaseMod) % PhaseMod) >> Frac);
        held_next = direct + wrap_hold(code_ref, raw, freq > -FreqRest && freq < FreqRest) * (1 << Frac);
      end
      code_next = int'((((theta + add_a + add_b + held_next) % PhaseMod + PhaseMod) % PhaseMod) >> Frac);
      theta = ((theta + add_a + add_b) % PhaseMod + PhaseMod) % PhaseMod;
      held = held_next;
      step = (code_next - code_ref + 64) % 64;
      wrap_repeat = !(step >= 60 && code_next > code_ref);
      wrap_valid = (step >= 1 && step <= 4 && code_next < code_ref) || (step >= 60 && code_next > code_ref);
      code_ref = code_next;

      // Search and frequency. The trust gate reads the lean flag as it stood
      // before this edge's window test.
      leaning = lock_lean;
      over_limit = (w10 >= 0) && (ref_fail_count[w10] > int'(c.trust_limit));
      phase_lock_edge(c, 1, prop, (w10 >= 0) ? ref_live9[w10] : 0, valid9 ? fail_count : Par,
                      c.trust && over_limit);
      best_before = best_count;
      load = 0;
      load_value = 0;
      if (!c.search) begin
        search_active = 0;
        search_locked = 0;
        dwell = 0;
        fail_total = 0;
        grid_mag = 0;
        grid_neg = 0;
        best_count = 0;
        best_mag = 0;
        best_neg = 0;
        search_approach = 0;
        search_retry = 0;
      end else if (!search_active) begin
        search_active = 1;
        search_approach = 0;
        search_retry = 0;
        load = 1;
        load_value = 0;
        dwell = 0;
        fail_total = 0;
        grid_mag = 0;
        grid_neg = 0;
      end else if (!search_locked) begin
        int last_index;
        int add;
        int total;
        last_index = (c.search_dwell == 0) ? 0 : int'(c.search_dwell) - 1;
        add = 0;
        if (dwell >= int'(c.search_dwell) / 2) add = valid9 ? fail_count : Par;
        if (longint'(fail_total) + add > 24'hffffff) total = 24'hffffff;
        else total = fail_total + add;
        if (dwell >= last_index) begin
          bit last;
          bit next;
          int step;
          step = int'(c.search_step);
          last = (step == 0) || (grid_neg && grid_mag <= step);
          next = 0;
          if (!search_approach) begin
            if (grid_mag == 0 || total < best_count) begin
              best_count = total;
              best_mag = grid_mag;
              best_neg = grid_neg;
            end
            if (!last) begin
              next = 1;
            end else begin
              search_approach = (best_count <= int'(c.lock_limit));
              search_retry = 0;
              grid_mag = 0;
              grid_neg = 0;
              load = 1;
              load_value = 0;
            end
          end else if (grid_mag == best_mag && grid_neg == best_neg) begin
            // The repeated dwell is tested on the unsaturated sum, against
            // the bound registered on the edge before
            if (longint'(fail_total) + add <= repeat_bound) begin
              search_locked = 1;
            end else if (!search_retry) begin
              search_retry = 1;
            end else begin
              search_approach = 0;
              search_retry = 0;
              grid_mag = 0;
              grid_neg = 0;
              load = 1;
              load_value = 0;
            end
          end else if (!last) begin
            next = 1;
          end else begin
            search_approach = 0;
            search_retry = 0;
            grid_mag = 0;
            grid_neg = 0;
            load = 1;
            load_value = 0;
          end
          if (next) begin
            if (grid_mag == 0) begin
              grid_mag = step;
              grid_neg = 0;
            end else if (!grid_neg && grid_mag + step > FreqMax) begin
              grid_neg = 1;
            end else if (grid_neg) begin
              grid_mag = grid_mag - step;
            end else begin
              grid_mag = grid_mag + step;
            end
            load = 1;
            load_value = clamp(grid_neg ? -grid_mag : grid_mag, FreqMax);
          end
          dwell = 0;
          fail_total = 0;
        end else begin
          dwell++;
          fail_total = total;
        end
      end

      repeat_bound = longint'(best_before) + (best_before >> 1) + (c.search_dwell >> 1);

      // The search's frequency loads on the edge after its decision. The
      // trust gate reads the failures of the word whose integral term arrives.
      untrusted = c.trust && !leaning && over_limit;
      if (c.freq_write) begin
        freq = clamp(longint'($signed(c.freq_value)), FreqMax);
      end else if (c.search) begin
        if (grid_load) freq = grid_value;
      end else if (!tracking && !c.sweep && !untrusted) begin
        freq = clamp(longint'(freq) + integ, FreqMax);
        if (c.trust && over_limit && integ != 0) trust_releases++;
        else if (c.trust && integ != 0) trust_takes++;
      end else if (!tracking && !c.sweep && integ != 0) begin
        trust_skips++;
      end
      word_failures = (w10 >= 0 && ref_valid9[w10]) ? ref_fail_count[w10] : Par;
      grid_load  = load;
      grid_value = clamp(load_value, FreqMax);
    end

    // Gains, edge w+4
    if (w9 >= 0) begin
      if (!edge_dp_rst[g]) begin
        ref_prop[w9] = 0;
        ref_direct[w9] = 0;
        ref_integ[w9] = 0;
        ref_valid9[w9] = 0;
        ref_live9[w9] = 0;
        ref_fail_count[w9] = ref_fails[w9];
        low_density_flag = 0;
      end else begin
        bit low;
        bit gate;
        longint gated;
        int kp;
        int ki;
        int lead;
        low = ref_valid8[w9] && (ref_toggles[w9] < int'(c.density_floor));
        gate = !ref_valid8[w9] || low || c.freeze || c.manual || c.sweep;
        gated = gate ? 0 : ref_sum[w9];
        kp = c.fast ? int'(c.kp_fast) : int'(c.kp_slow);
        ki = c.fast ? int'(c.ki_fast) : int'(c.ki_slow);
        lead = c.fast ? int'(c.lead_fast) : int'(c.lead_slow);
        ref_prop[w9] = saturate(shift_floor(gated, kp + TrimOffset - PropLift));
        ref_direct[w9] = (lead == 0) ? 0 : saturate(shift_floor(gated, kp + TrimOffset - lead));
        ref_integ[w9] = (c.integral_en && !c.search) ? int'(shift_round(gated, ki + TrimOffset)) : 0;
        ref_valid9[w9] = ref_valid8[w9];
        ref_live9[w9] = !gate;
        ref_fail_count[w9] = ref_fails[w9];
        low_density_flag = low;
      end
    end

    // Detector, edge w+3
    if (w8 >= 0) begin
      int r[Par];
      int q[Par];
      int scale;
      int previous;
      longint sum;
      int toggles;
      int fails;
      bit valid;
      valid = word_y_valid[w8] && word_dec_valid[w8] && edge_dp_rst[w8+1] && edge_dp_rst[w8+2] &&
          edge_dp_rst[g];
      scale = 16 + int'(edge_ctrl[w8+2].gain_trim);
      sum = 0;
      toggles = 0;
      fails = 0;
      for (int k = 0; k < Par; k++) begin
        previous = (k == 0) ? last_sym : word_sym[w8][k-1];
        r[k] = word_ref[w8][previous][word_sym[w8][k]];
        q[k] = r[k] * scale;
        if (word_sym[w8][k] != previous && (k != 0 || last_valid)) toggles++;
        if ((word_y[w8][k] - r[k] > int'(c.lock_error)) ||
            (r[k] - word_y[w8][k] > int'(c.lock_error))) begin
          fails++;
        end
        if (k == 0) begin
          if (last_valid) sum += longint'(word_y[w8][0]) * last_q - longint'(last_y) * q[0];
        end else begin
          sum += longint'(word_y[w8][k]) * q[k-1] - longint'(word_y[w8][k-1]) * q[k];
        end
      end
      ref_sum[w8] = sum;
      ref_toggles[w8] = toggles;
      ref_fails[w8] = fails;
      ref_valid8[w8] = valid && edge_dp_rst[g];
      last_y = word_y[w8][Par-1];
      last_q = q[Par-1];
      if (!edge_dp_rst[g]) begin
        last_valid = 0;
        last_sym   = 0;
      end else begin
        last_valid = valid;
        if (valid) last_sym = word_sym[w8][Par-1];
      end
    end
  endfunction

  // CLOCK AND DRIVE
  int cycle;
  int errors;
  int checks;
  int wraps_repeat;
  int wraps_drop;
  int saturated_high;
  int saturated_low;
  int low_density_wraps;
  int manual_steps;
  int manual_max_step;
  int search_locks;
  int sweep_lock_edge[3];
  int sweep_lock_freq[3];
  int sweep_lock_best[3];
  int retry_restart_freq;
  int retry_restarts;
  bit retry_restart_locked;
  int phase_lock_rises;
  int phase_lock_falls;
  int latency_edge;
  int step_four;

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  task automatic drive(int g);
    int w;
    nrx_eq_word_t y_next;
    nrx_dec_word_t dec_next;
    w = g - 1;
    y_next = '0;
    if (w >= 0 && w < Cycles) begin
      y_next.valid = word_y_valid[w];
      for (int k = 0; k < Par; k++) y_next.sample[k] = NRX_Y_W'(word_y[w][k]);
      for (int i = 0; i < 4; i++) begin
        for (int j = 0; j < 4; j++) level_table.reference[i][j] = NRX_THR_W'(word_ref[w][i][j]);
      end
    end
    dec_next = '0;
    w = g - 3;
    if (w >= 0 && w < Cycles) begin
      dec_next.valid = word_dec_valid[w];
      for (int k = 0; k < Par; k++) dec_next.symbol[k] = NRX_SYM_W'(word_sym[w][k]);
    end
    y_word   = y_next;
    dec_word = dec_next;
    ctrl     = edge_ctrl[g];
    rst_n    = edge_rst[g];
    dp_rst_n = edge_dp_rst[g];
  endtask

  function automatic void check_edge(int g, logic [NRX_CODE_W-1:0] code_before);
    int expected_code;
    logic [NRX_CODE_W-1:0] step;
    checks++;
    expected_code = code_ref;
    if (code !== NRX_CODE_W'(expected_code) || stat.phase !== NRX_CDR_REG_W'(theta) || $signed(
            stat.freq
        ) != freq || wrap.event_valid !== wrap_valid ||
            (wrap_valid && wrap.repeat_dir !== wrap_repeat) ||
            stat.search_locked !== search_locked || stat.low_density !== low_density_flag ||
            stat.search_best !== 24'(best_count) || stat.phase_locked !== phase_locked ||
            stat.word_failures !== 8'(word_failures)) begin
      errors++;
      if (errors <= 10) begin
        $error(
            "edge %0d: code %0d phase %0d freq %0d wrap %b/%b locked %b low %b best %0d phase lock %b failures %0d, expected %0d %0d %0d %b/%b %b %b %0d %b %0d",
            g, code, stat.phase, $signed(stat.freq), wrap.event_valid, wrap.repeat_dir,
            stat.search_locked, stat.low_density, stat.search_best, stat.phase_locked,
            stat.word_failures, expected_code, theta, freq, wrap_valid, wrap_repeat, search_locked,
            low_density_flag, best_count, phase_locked, word_failures);
      end
    end

    // Step limit and wrap rule, from the code alone
    step = code - code_before;
    if (!(step <= 6'd4 || step >= 6'd60)) begin
      errors++;
      $error("edge %0d: code stepped from %0d to %0d", g, code_before, code);
    end
    if (wrap.event_valid !== (((step >= 6'd1 && step <= 6'd4) && code < code_before) ||
                              (step >= 6'd60 && code > code_before))) begin
      errors++;
      $error("edge %0d: wrap %b for code %0d to %0d", g, wrap.event_valid, code_before, code);
    end
    if (step == 6'd4 || step == 6'd60) step_four++;
  endfunction

  // The port reset must hold every output at the reference's reset state
  function automatic void check_reset(int g);
    checks++;
    if (code !== NRX_CODE_W'(code_ref) || stat.phase !== NRX_CDR_REG_W'(theta) || $signed(
            stat.freq
        ) !== freq || wrap.event_valid !== wrap_valid || stat.search_locked !== search_locked ||
            stat.search_best !== 24'(best_count) || stat.phase_locked !== phase_locked ||
            (!edge_dp_rst[g] && stat.low_density !== low_density_flag) ||
            (!edge_dp_rst[g] && stat.word_failures !== 8'(word_failures))) begin
      errors++;
      if (errors <= 10) begin
        $error("edge %0d in port reset: code %0d phase %0d freq %0d wrap %b locked %b low %b", g,
               code, stat.phase, $signed(stat.freq), wrap.event_valid, stat.search_locked,
               stat.low_density);
      end
    end
  endfunction

  initial begin
    logic [NRX_CODE_W-1:0] code_before;
    int code_at_step;
    bit phase_locked_before;
    phase_locked_before = 0;
    for (int i = 0; i < 3; i++) sweep_lock_edge[i] = -1;
    build_stimulus();
    reference_reset();
    errors = 0;
    checks = 0;
    latency_edge = -1;
    manual_max_step = 0;
    level_table = '0;
    drive(0);

    for (cycle = 1; cycle < Cycles; cycle++) begin
      code_before = code;
      @(posedge clk);
      #0.1;
      if (!edge_rst[cycle]) begin
        reference_reset();
        check_reset(cycle);
      end else begin
        reference_edge(cycle);
        if (edge_rst[cycle-1]) check_edge(cycle, code_before);
      end

      // Scenario counts
      if (wrap.event_valid && wrap.repeat_dir) wraps_repeat++;
      if (wrap.event_valid && !wrap.repeat_dir) wraps_drop++;
      if ($signed(stat.freq) == FreqMax) saturated_high++;
      if ($signed(stat.freq) == -FreqMax) saturated_low++;
      if (cycle >= RandomEnd && cycle < LowDensityEnd && wrap.event_valid) low_density_wraps++;
      if (cycle >= LowDensityEnd && cycle < ManualEnd && code != code_before) begin
        manual_steps++;
      end
      if (cycle > ManualEnd && cycle < SearchEnd && stat.search_locked) search_locks++;
      for (int i = 0; i < 3; i++) begin
        int start;
        start = (i == 0) ? SweepBest : (i == 1) ? SweepTie : SweepRetry;
        if (cycle >= start && cycle < start + RetryDwells * SearchDwell + 20 && stat.search_locked &&
            sweep_lock_edge[i] < 0) begin
          sweep_lock_edge[i] = cycle;
          sweep_lock_freq[i] = $signed(stat.freq);
          sweep_lock_best[i] = int'(stat.search_best);
        end
      end
      // The survey over the limit and the failed approach both return to +0,
      // which loads on the edge after the point ends
      if (cycle == SweepRetry + SweepEdges + 1 ||
          cycle == SweepRetry + (2 * GridPoints + ApproachDwells) * SearchDwell + 1) begin
        if ($signed(stat.freq) != 0 || stat.search_locked) begin
          retry_restart_freq   = $signed(stat.freq);
          retry_restart_locked = stat.search_locked;
        end
        retry_restarts++;
      end
      if (edge_rst[cycle] && edge_ctrl[cycle].search && stat.phase_locked) begin
        errors++;
        $error("edge %0d: phase lock reported with the search set", cycle);
      end
      if (stat.phase_locked && !phase_locked_before) phase_lock_rises++;
      if (!stat.phase_locked && phase_locked_before) phase_lock_falls++;
      phase_locked_before = stat.phase_locked;
      if (cycle == LatencyStep + 1) code_at_step = code;
      if (cycle > LatencyStep && cycle < LatencyStep + 20 && latency_edge < 0 &&
          code != code_before) begin
        latency_edge = cycle;
      end

      @(negedge clk);
      drive(cycle + 1);
    end

    // Scenario checks
    if (wraps_repeat == 0 || wraps_drop == 0) begin
      errors++;
      $error("wraps seen: %0d repeat, %0d drop; both directions must occur", wraps_repeat,
             wraps_drop);
    end
    if (saturated_high == 0 || saturated_low == 0) begin
      errors++;
      $error("frequency never reached both limits (%0d, %0d)", saturated_high, saturated_low);
    end
    if (low_density_wraps < GatedWrapsMin) begin
      errors++;
      $error("only %0d wraps in the one-level section", low_density_wraps);
    end
    if (manual_steps == 0) begin
      errors++;
      $error("manual mode never moved the code");
    end
    if (manual_held == 0) begin
      errors++;
      $error("manual mode never started with a direct term in the code");
    end
    if (search_locks == 0) begin
      errors++;
      $error("the frequency search never locked");
    end
    // Each sweep locks on the point that the stimulus kept clean, at the end
    // of its 13 points, or of the second sweep when the first is over the limit.
    for (int i = 0; i < 3; i++) begin
      int start;
      int index;
      int edge_expected;
      int freq_expected;
      start = (i == 0) ? SweepBest : (i == 1) ? SweepTie : SweepRetry;
      index = (i == 0) ? BestIndex : (i == 1) ? TieFirst : RetryIndex;
      edge_expected = start + ((i == 0) ? BestDwells : (i == 1) ? TieDwells : RetryDwells) *
          SearchDwell;
      freq_expected = (index <= GridPoints / 2) ? index * SearchStep :
          -(GridPoints - index) * SearchStep;
      if (sweep_lock_edge[i] != edge_expected || sweep_lock_freq[i] != freq_expected ||
          sweep_lock_best[i] != 0) begin
        errors++;
        $error("sweep %0d locked at edge %0d on frequency %0d with count %0d, expected edge %0d, frequency %0d (point %0d), count 0",
               i, sweep_lock_edge[i], sweep_lock_freq[i], sweep_lock_best[i], edge_expected,
               freq_expected, index);
      end
    end
    if (track_kicks == 0 || track_kick_edges == 0 || track_kick_edges > 32 * track_kicks) begin
      errors++;
      $error("%0d tracking kicks stepped %0d edges; at least one kick of at most 32 edges each must occur",
             track_kicks, track_kick_edges);
    end
    if (sweep_edges == 0 || sweep_held == 0) begin
      errors++;
      $error("%0d sweep edges, %0d of them from a held direct term; both must occur", sweep_edges,
             sweep_held);
    end
    if (trust_skips == 0 || trust_takes == 0 || trust_releases == 0) begin
      errors++;
      $error("the trust gate skipped %0d, took %0d and released %0d integral terms; each must occur",
             trust_skips, trust_takes, trust_releases);
    end
    if (kick_edges != 2 * KickEdges) begin
      errors++;
      $error("%0d edges stepped by search kicks, expected %0d", kick_edges, 2 * KickEdges);
    end
    if (retry_restart_freq != 0 || retry_restart_locked || retry_restarts != 2) begin
      errors++;
      $error("a survey over the limit or a failed approach left frequency %0d and lock %b (%0d checks), expected 0 and 0",
             retry_restart_freq, retry_restart_locked, retry_restarts);
    end
    if (lock_passes == 0 || lock_misses == 0 || lock_gated == 0 || phase_lock_rises == 0 ||
        phase_lock_falls == 0) begin
      errors++;
      $error("phase-lock windows: %0d passed, %0d over the bound, %0d gated, %0d rises, %0d falls; each must occur",
             lock_passes, lock_misses, lock_gated, phase_lock_rises, phase_lock_falls);
    end
    // The word on y_i before edge LatencyStep+1 was registered at the ADC at edge LatencyStep-4.
    if (latency_edge < 0) begin
      errors++;
      $error("no code change after the latency step");
    end else if (latency_edge - (LatencyStep - 4) + AfeDelay > 12) begin
      errors++;
      $error("loop latency %0d words exceeds 12", latency_edge - (LatencyStep - 4) + AfeDelay);
    end

    $display("cdr tb P=%0d: %0d edges checked, %0d tracking kicks over %0d edges, %0d errors", Par, checks,
             track_kicks, track_kick_edges, errors);
    $display("  wraps %0d repeat %0d drop, %0d in the one-level section, steps of 4: %0d",
             wraps_repeat, wraps_drop, low_density_wraps, step_four);
    $display("  sweep edges %0d (%0d from a held direct term); trust gate skipped %0d, took %0d and released %0d integral terms",
             sweep_edges, sweep_held, trust_skips, trust_takes, trust_releases);
    $display(
        "  frequency at +limit %0d edges, at -limit %0d edges; manual steps %0d, %0d from a held direct term; search locked %0d edges",
        saturated_high, saturated_low, manual_steps, manual_held, search_locks);
    $display("  searches locked at edges %0d, %0d, %0d (%0d edges a survey); phase-lock windows %0d passed, %0d over, %0d gated, %0d leaning",
             sweep_lock_edge[0], sweep_lock_edge[1], sweep_lock_edge[2], SweepEdges, lock_passes,
             lock_misses, lock_gated, lock_leans);
    $display(
        "  latency: code changed at edge %0d for the word registered at the ADC at edge %0d: %0d edges, %0d words with D = %0d (limit 12)",
        latency_edge, LatencyStep - 4, latency_edge - (LatencyStep - 4),
        latency_edge - (LatencyStep - 4) + AfeDelay, AfeDelay);
    if (errors == 0) $display("PASS");
    else $error("FAIL: %0d errors", errors);
    $finish;
  end

  initial begin
    #(2 * WatchdogCycles);
    $error("watchdog: the run did not end within %0d cycles", WatchdogCycles);
    $finish;
  end

endmodule
