// Unit testbench of the gain loop against an edge-by-edge reference of its notes.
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
  localparam int ParLog = $clog2(Par);
  localparam int AfeDelay = 3;
  // The lossy section sums 8,192 samples a window at every P, as the reset
  // window does at P = 128.
  localparam int LossyWindow = 13 - ParLog;
  localparam int LossyWords = 1 << LossyWindow;
  // Sampled pulse of a 22 dB channel with its 45 GHz limit, one pre-cursor and
  // the cursor first. Its peaks reach 3.7 times the mean magnitude.
  localparam int PulseTaps = 16;
  localparam real Pulse[PulseTaps] = '{
      0.259,
      1.000,
      0.646,
      0.373,
      0.238,
      0.165,
      0.122,
      0.094,
      0.075,
      0.062,
      0.052,
      0.044,
      0.038,
      0.034,
      0.030,
      0.027
  };

  // Sections of the run, in cycles
  localparam int RandomEnd = 8000;
  localparam int LoopEnd = 14000;
  localparam int ClipEnd = 20000;
  localparam int InnerEnd = 26000;
  localparam int DetectEnd = 34000;
  // Second loss and a return whose words alternate with words between the
  // levels, with one low word early on, in cycles from InnerEnd
  localparam int QuietAt = 4400;
  localparam int PatternAt = 6600;
  localparam int PatternWords = 600;
  localparam int PatternRestart = 60;
  localparam int LossySettleEnd = DetectEnd + 80 * LossyWords;
  localparam int LossyOvershootEnd = LossySettleEnd + 55 * LossyWords;
  localparam int LossyEnd = LossyOvershootEnd + 50 * LossyWords;
  localparam int DataEnd = LossyEnd + 3000;
  localparam int Cycles = DataEnd;
  localparam int WatchdogCycles = Cycles + 1000;

  `NRX_TYPEDEF_ALL(CFG)

  // DESIGN
  logic                              clk = 1'b0;
  logic                              rst_n;
  logic                              dp_rst_n;
  nrx_sample_word_t                  adc;
  logic                              run;
  logic                              hold;
  logic                              data_mode;
  nrx_agc_ctrl_t                     ctrl;
  logic             [ NRX_VGA_W-1:0] vga_code;
  logic             [NRX_CTLE_W-1:0] ctle_code;
  nrx_agc_stat_t                     stat;

  nrx_agc #(
      .CFG   (CFG),
      .word_t(nrx_sample_word_t)
  ) u_dut (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .dp_rst_ni  (dp_rst_n),
      .adc_i      (adc),
      .run_i      (run),
      .hold_i     (hold),
      .data_mode_i(data_mode),
      .band_down_i(data_mode),
      .ctrl_i     (ctrl),
      .vga_code_o (vga_code),
      .ctle_code_o(ctle_code),
      .stat_o     (stat)
  );

  always #1 clk = !clk;

  // REFERENCE
  // Written from the unit notes. The state after each edge is computed from
  // the inputs and the state before it.
  typedef struct {
    bit valid;
    int amp;
    int clip;
  } ref_word_t;

  ref_word_t ref_stage                                                               [1:9];
  int        clip_only_downs = 0;  // steps down by the clip rule alone
  longint    ref_acc_amp;
  longint    ref_acc_clip;
  int        ref_count;
  longint    ref_total_amp;
  longint    ref_total_clip;
  int        ref_total_window;
  bit        ref_end;
  bit        ref_result_valid;
  int        ref_high_run;
  int        ref_low_run;
  bit        ref_sd;
  int        ref_amplitude;
  int        ref_clips;
  bit        ref_settled;
  bit        ref_skip;
  bit        ref_clip_hold;
  int        ref_clean;
  int        ref_excess;
  int        ref_vga;
  int        hold_blocks = 0;  // decided windows whose step up the clip hold blocked
  int        data_alarms = 0;  // decided data-mode windows over four times the clip limit
  int        data_clips_kept = 0;  // decided data-mode windows over the limit, not the alarm
  int        data_band_downs = 0;  // data-mode steps down above the band without the alarm
  int        idle_data_windows = 0;  // decided data-mode windows with the loop enabled, run low

  function automatic void ref_reset();
    for (int s = 1; s <= 9; s++) ref_stage[s] = '{valid: 0, amp: 0, clip: 0};
    ref_acc_amp = 0;
    ref_acc_clip = 0;
    ref_count = 0;
    ref_total_amp = 0;
    ref_total_clip = 0;
    ref_total_window = 0;
    ref_end = 0;
    ref_result_valid = 0;
    ref_high_run = 0;
    ref_low_run = 0;
    ref_sd = 0;
    ref_amplitude = 0;
    ref_clips = 0;
    ref_settled = 0;
    ref_skip = 0;
    ref_clip_hold = 0;
    ref_clean = 0;
    ref_excess = 0;
    ref_vga = 0;
  endfunction

  function automatic ref_word_t word_sums(nrx_sample_word_t word);
    ref_word_t result;
    result.valid = word.valid;
    result.amp   = 0;
    result.clip  = 0;
    for (int k = 0; k < Par; k++) begin
      int s;
      s = int'($signed(word.sample[k]));
      result.amp += (s < 0) ? -s : s;
      if (s == -128 || s == 127) result.clip++;
    end
    return result;
  endfunction

  function automatic bit ref_vga_manual(nrx_agc_ctrl_t c);
    return !c.enable || c.vga_manual;
  endfunction

  function automatic int ref_vga_out(nrx_agc_ctrl_t c);
    return ref_vga_manual(c) ? int'(c.vga_code) : ref_vga;
  endfunction

  function automatic int ref_ctle_out(nrx_agc_ctrl_t c);
    if (!c.enable || c.ctle_manual) return int'(c.ctle_code);
    return int'(c.ctle_table[ref_vga_out(c)/8]);
  endfunction

  // Window result of edge 11 from the totals held before the edge
  function automatic void ref_result(output int amplitude, output int clips);
    longint shifted;
    shifted = (ref_total_amp * 256) >> (ref_total_window + ParLog);
    amplitude = (shifted > 65535) ? 65535 : int'(shifted);
    clips = (ref_total_clip > 65535) ? 65535 : int'(ref_total_clip);
  endfunction

  // Clip excess of the window held before the edge
  function automatic int excess_sum(nrx_agc_ctrl_t c);
    int sum;
    sum = ref_excess + ref_clips - int'(c.clip_limit);
    return (sum < 0) ? 0 : sum;
  endfunction

  // Decision of edge 12 from the window result held before the edge. In data
  // mode the code steps only down, on the clip alarm (more than four times the
  // limit) or above the band.
  function automatic void ref_decision(nrx_agc_ctrl_t c, bit data, output bit down, output bit up);
    longint high;
    longint low;
    bit over;
    bit persists;
    bit alarm;
    high     = longint'(c.target) * 256 + longint'(c.target) * 8;
    low      = longint'(c.target) * 256 - longint'(c.target) * 8;
    over     = ref_clips > int'(c.clip_limit);
    persists = excess_sum(c) > 2 * int'(c.clip_limit);
    alarm    = ref_clips > 4 * int'(c.clip_limit);
    if (data) begin
      down = alarm || ref_amplitude > high;
      up   = 0;
    end else begin
      down = (over && persists) || ref_amplitude > high;
      up   = !over && !ref_clip_hold && (ref_amplitude < low);
    end
  endfunction


  function automatic void ref_edge(bit rst, bit dp, nrx_sample_word_t word, bit run_in, bit hold_in,
                                   bit data, nrx_agc_ctrl_t c);
    ref_word_t w9;
    int amplitude, clips;
    bit down, up;
    int next_vga;
    bit stepped;
    bit decided;
    bit runs;
    if (!rst) begin
      ref_reset();
      return;
    end
    w9 = ref_stage[9];

    // Edge 12: decision and code
    ref_decision(c, data, down, up);
    decided  = dp && ref_result_valid && !ref_skip;
    runs     = !ref_vga_manual(c) && run_in;
    next_vga = ref_vga;
    stepped  = 0;
    if (decided && runs && ref_clip_hold && !down &&
        ref_amplitude < int'(c.target) * 256 - int'(c.target) * 8)
      hold_blocks++;
    if (ref_vga_manual(c)) begin
      next_vga = c.vga_code;
    end else if (decided && run_in) begin
      if (down && ref_vga > 0) next_vga = ref_vga - 1;
      else if (!down && up && ref_vga < 63) next_vga = ref_vga + 1;
      stepped = (next_vga != ref_vga);
    end
    if (stepped && down && (ref_amplitude <= int'(c.target) * 264)) clip_only_downs++;
    if (decided && runs && data && ref_clips > int'(c.clip_limit)) begin
      if (ref_clips > 4 * int'(c.clip_limit)) data_alarms++;
      else data_clips_kept++;
    end
    if (stepped && data && ref_clips <= 4 * int'(c.clip_limit)) data_band_downs++;
    if (decided && !ref_vga_manual(c) && !run_in && data) idle_data_windows++;
    if (!dp) begin
      ref_settled = 0;
      ref_skip = 0;
    end else if (ref_result_valid) begin
      if (ref_skip) ref_skip = 0;
      else ref_settled = !(down && ref_vga != 0) && !(up && ref_vga != (1 << NRX_VGA_W) - 1);
      if (stepped) ref_skip = 1;
    end
    if (!runs) ref_settled = 0;
    if (!dp || !runs || data) ref_excess = 0;
    else if (decided) ref_excess = (down || up) ? 0 : excess_sum(c);
    if (!dp || !runs) begin
      ref_clip_hold = 0;
      ref_clean = 0;
    end else if (decided) begin
      if (ref_clips > int'(c.clip_limit)) begin
        ref_clip_hold = 1;
        ref_clean = 0;
      end else if (ref_clips != 0) begin
        ref_clean = 0;
      end else if (ref_clean == 7) begin
        ref_clip_hold = 0;
        ref_clean = 0;
      end else begin
        ref_clean++;
      end
    end
    ref_vga = next_vga;

    // Edge 11: window result
    ref_result(amplitude, clips);
    if (!dp) begin
      ref_amplitude = 0;
      ref_clips = 0;
      ref_result_valid = 0;
    end else begin
      if (ref_end) begin
        ref_amplitude = amplitude;
        ref_clips = clips;
      end
      ref_result_valid = ref_end;
    end

    // Edge 10: window and signal detect
    if (!dp) begin
      ref_acc_amp = 0;
      ref_acc_clip = 0;
      ref_count = 0;
      ref_end = 0;
      ref_high_run = 0;
      ref_low_run = 0;
      ref_sd = 0;
    end else begin
      bit counted;
      counted = w9.valid && !hold_in;
      ref_end = counted && (ref_count + 1 >= (1 << c.window));
      if (ref_end) begin
        ref_total_amp = ref_acc_amp + w9.amp;
        ref_total_clip = ref_acc_clip + w9.clip;
        ref_total_window = c.window;
        ref_acc_amp = 0;
        ref_acc_clip = 0;
        ref_count = 0;
      end else if (counted) begin
        ref_acc_amp += w9.amp;
        ref_acc_clip += w9.clip;
        ref_count++;
      end
      if (w9.valid) begin
        bit high_word, low_word, loss, detect;
        int loss_words;
        high_word = w9.amp >= int'(c.detect_level) * Par;
        low_word = w9.amp < int'(c.loss_level) * Par;
        if (high_word) ref_high_run = (ref_high_run == 65535) ? 65535 : ref_high_run + 1;
        else if (low_word) ref_high_run = 0;
        ref_low_run = low_word ? ((ref_low_run == 131071) ? 131071 : ref_low_run + 1) : 0;
        loss_words = (c.loss_time > 2048) ? int'(c.loss_time) : 2048;
        loss = low_word && (ref_low_run > loss_words);
        detect = high_word && (ref_high_run >= int'(c.detect_time));
        if (loss) ref_sd = 0;
        else if (detect) ref_sd = 1;
      end
    end

    // Edges 1 to 9
    for (int s = 9; s >= 2; s--) begin
      ref_stage[s] = ref_stage[s-1];
      ref_stage[s].valid = dp && ref_stage[s-1].valid;
    end
    ref_stage[1] = word_sums(word);
    ref_stage[1].valid = dp && word.valid;
  endfunction

  // STIMULUS
  int cycle = 0;
  int errors = 0;
  int checks = 0;
  int code_history[$];  // VGA code on the port, one entry per edge
  real base_level = 10.0;
  real noise = 1.0;
  // 0 random PAM4, 1 one inner level, 2 silent, 3 PAM4 through the pulse, 4 between the
  // detect levels, 5 quiet (0)
  int symbol_mode = 0;
  int forced_clips = 0;  // samples of every word driven to +127
  int line_history[PulseTaps];  // newest symbol first
  bit word_hold[$];  // hold wanted for the word registered at each edge

  function automatic real vga_gain(int code);
    return 10.0 ** (0.25 * real'(code) / 20.0);
  endfunction

  function automatic int clamp_sample(real value);
    int level;
    level = $rtoi((value >= 0.0) ? value + 0.5 : value - 0.5);
    if (level > 127) level = 127;
    if (level < -128) level = -128;
    return level;
  endfunction

  // Front-end model: the code on the port reaches the ADC after the front-end
  // delay. Each word holds every level equally often, so the mean magnitude of
  // a word does not depend on the draw.
  function automatic nrx_sample_word_t front_end_word();
    nrx_sample_word_t word;
    int applied;
    real gain;
    int symbols[Par];
    int between;
    between = (int'(ctrl.detect_level) + int'(ctrl.loss_level)) / 2;
    applied = (code_history.size() > AfeDelay) ? code_history[code_history.size()-1-AfeDelay] : 0;
    gain = vga_gain(applied);
    for (int k = 0; k < Par; k++) symbols[k] = 2 * (k % 4) - 3;
    symbols.shuffle();
    word.valid = 1'b1;
    for (int k = 0; k < Par; k++) begin
      real level;
      case (symbol_mode)
        0: level = real'(symbols[k]);
        1: level = 1.0;
        3: begin
          for (int j = PulseTaps - 1; j > 0; j--) line_history[j] = line_history[j-1];
          line_history[0] = 2 * $urandom_range(3) - 3;
          level = 0.0;
          for (int j = 0; j < PulseTaps; j++) level += Pulse[j] * real'(line_history[j]);
        end
        default: level = 0.0;
      endcase
      level = level * base_level * gain;
      if (symbol_mode != 2) level += noise * (real'($urandom_range(200)) / 100.0 - 1.0);
      word.sample[k] = 8'(clamp_sample(level));
      // Modes 4 and 5 still draw the noise, so the later sections keep their streams
      if (symbol_mode == 4) word.sample[k] = 8'((k % 2 != 0) ? -between : between);
      if (symbol_mode == 5) word.sample[k] = 8'd0;
      if (k < forced_clips) word.sample[k] = 8'sd127;
    end
    return word;
  endfunction

  function automatic nrx_sample_word_t random_word();
    nrx_sample_word_t word;
    int scale;
    word.valid = ($urandom_range(9) != 0);
    scale = $urandom_range(3);
    for (int k = 0; k < Par; k++) begin
      case (scale)
        0: word.sample[k] = 8'($urandom_range(6)) - 8'd3;
        1: word.sample[k] = 8'($urandom_range(255));
        2: word.sample[k] = ($urandom_range(1) != 0) ? 8'h7f : 8'h80;
        default: word.sample[k] = 8'($urandom_range(80)) - 8'd40;
      endcase
    end
    return word;
  endfunction

  function automatic nrx_agc_ctrl_t random_ctrl();
    nrx_agc_ctrl_t c;
    c.enable = ($urandom_range(4) != 0);
    c.vga_manual = ($urandom_range(4) == 0);
    c.ctle_manual = ($urandom_range(2) == 0);
    c.vga_code = 6'($urandom_range(63));
    c.ctle_code = 4'($urandom_range(15));
    for (int i = 0; i < NRX_CTLE_TABLE; i++) c.ctle_table[i] = 4'($urandom_range(15));
    c.target = 8'($urandom_range(120));
    c.window = 4'($urandom_range(5));
    c.clip_limit = 8'($urandom_range(20));
    c.detect_level = 8'($urandom_range(60));
    c.loss_level = 8'($urandom_range(60));
    c.detect_time = 16'($urandom_range(20));
    c.loss_time = 16'(($urandom_range(3) == 0) ? 2100 + $urandom_range(100) : $urandom_range(50));
    return c;
  endfunction

  function automatic nrx_agc_ctrl_t loop_ctrl();
    nrx_agc_ctrl_t c;
    c = '0;
    c.enable = 1'b1;
    c.vga_manual = 1'b0;
    c.ctle_manual = 1'b0;
    for (int i = 0; i < NRX_CTLE_TABLE; i++) c.ctle_table[i] = 4'(2 * i + 1);
    c.target = 8'd64;
    c.window = 4'd4;
    c.clip_limit = 8'd2;
    c.detect_level = 8'd10;
    c.loss_level = 8'd5;
    c.detect_time = 16'd50;
    c.loss_time = 16'd100;
    return c;
  endfunction

  // CHECK
  task automatic compare();
    int expected_vga, expected_ctle;
    checks++;
    expected_vga  = ref_vga_out(ctrl);
    expected_ctle = ref_ctle_out(ctrl);
    if (int'(vga_code) !== expected_vga || int'(ctle_code) !== expected_ctle ||
        int'(stat.vga_code) !== expected_vga || int'(stat.ctle_code) !== expected_ctle) begin
      errors++;
      if (errors < 20)
        $error(
            "cycle %0d: codes vga %0d ctle %0d, expected %0d %0d",
            cycle,
            vga_code,
            ctle_code,
            expected_vga,
            expected_ctle
        );
    end
    if (!rst_n) return;
    if (int'(stat.amplitude) !== ref_amplitude || int'(stat.clips) !== ref_clips ||
        stat.signal_detect !== ref_sd || stat.clip_hold !== ref_clip_hold ||
        stat.settled !== (ref_vga_manual(
            ctrl
        ) || ref_settled)) begin
      errors++;
      if (errors < 20)
        $error(
            "cycle %0d: amplitude %0d clips %0d sd %0d settled %0d, expected %0d %0d %0d %0d",
            cycle,
            stat.amplitude,
            stat.clips,
            stat.signal_detect,
            stat.settled,
            ref_amplitude,
            ref_clips,
            ref_sd,
            ref_vga_manual(
                ctrl
            ) || ref_settled
        );
    end
  endtask

  always @(posedge clk) begin
    ref_edge(rst_n, dp_rst_n, adc, run, hold, data_mode, ctrl);
    code_history.push_back(int'(vga_code));
  end

  // SCENARIO RECORDS
  int loop_steps_up = 0;
  bit loop_end_settled = 0;
  int loop_end_code = 0;
  int clip_steps_down = 0;
  int clip_recovered_at = -1;
  bit sd_dropped_in_clip = 0;
  int inner_code_moves_held = 0;
  bit sd_dropped_in_inner = 0;
  int inner_code_moves_free = 0;
  int loss_edge = -1;
  int silent_start = -1;
  int detect_edge = -1;
  int return_start = -1;
  int pattern_start = -1;
  int pattern_high = 0;  // high words driven since the last low word
  int pattern_expected = -1;
  int pattern_detect_edge = -1;
  bit pattern_sd_low = 0;
  int last_vga = 0;
  int lossy_first_hold = -1;
  int lossy_late_moves = 0;
  int lossy_held_ups = 0;
  int lossy_late_settled = 0;
  int overshoot_late_settled = 0;
  int lossy_code = -1;
  bit lossy_hold = 0;
  int lossy_clips = 0;
  int overshoot_steps_down = 0;
  int overshoot_late_moves = 0;
  int overshoot_code = -1;
  bit sd_dropped_in_lossy = 0;
  bit weak_released = 0;
  int weak_code = -1;
  int data_quiet_moves = 0;
  int data_burst_downs = 0;
  int data_ups = 0;
  int free_ups = 0;

  initial begin
    rst_n = 1'b0;
    dp_rst_n = 1'b0;
    run = 1'b0;
    hold = 1'b0;
    data_mode = 1'b0;
    ctrl = '0;
    adc = '0;
    ref_reset();
    repeat (3) @(negedge clk);

    for (cycle = 0; cycle < Cycles; cycle++) begin
      @(negedge clk);
      compare();

      // Scenario observations of the edge just taken
      if (cycle >= RandomEnd && cycle < LoopEnd && int'(vga_code) == last_vga + 1) loop_steps_up++;
      if (cycle == LoopEnd - 1) begin
        loop_end_settled = stat.settled;
        loop_end_code = int'(vga_code);
      end
      if (cycle >= LoopEnd + 200 && cycle < ClipEnd) begin
        if (int'(vga_code) == last_vga - 1) clip_steps_down++;
        if (!stat.signal_detect) sd_dropped_in_clip = 1;
        if (clip_recovered_at < 0 && cycle > LoopEnd + 400 && stat.settled &&
            stat.clips <= ctrl.clip_limit)
          clip_recovered_at = cycle;
      end
      if (cycle >= ClipEnd + 3000 && cycle < ClipEnd + 5000 + 12) begin
        if (int'(vga_code) != last_vga) inner_code_moves_held++;
        if (!stat.signal_detect) sd_dropped_in_inner = 1;
      end
      if (cycle >= ClipEnd + 5012 && cycle < InnerEnd && int'(vga_code) != last_vga)
        inner_code_moves_free++;
      if (cycle >= InnerEnd && loss_edge < 0 && silent_start >= 0 && !stat.signal_detect)
        loss_edge = cycle;
      if (cycle >= InnerEnd && return_start >= 0 && detect_edge < 0 && stat.signal_detect)
        detect_edge = cycle;
      if (cycle == InnerEnd + PatternAt) pattern_sd_low = !stat.signal_detect;
      if (pattern_start >= 0 && pattern_detect_edge < 0 && stat.signal_detect)
        pattern_detect_edge = cycle;
      if (cycle >= DetectEnd + 200) begin
        if (!stat.signal_detect) sd_dropped_in_lossy = 1;
        if (lossy_first_hold < 0 && stat.clip_hold) lossy_first_hold = cycle;
      end
      if (cycle >= LossySettleEnd - 30 * LossyWords && cycle < LossySettleEnd &&
          int'(vga_code) != last_vga)
        lossy_late_moves++;
      if (cycle >= LossySettleEnd - 30 * LossyWords && cycle < LossySettleEnd && stat.settled)
        lossy_late_settled++;
      if (lossy_first_hold >= 0 && cycle < LossySettleEnd && int'(vga_code) > last_vga)
        lossy_held_ups++;
      if (cycle >= LossyOvershootEnd - 10 * LossyWords && cycle < LossyOvershootEnd && stat.settled)
        overshoot_late_settled++;
      if (cycle == LossySettleEnd - 1) begin
        lossy_code  = int'(vga_code);
        lossy_hold  = stat.clip_hold;
        lossy_clips = int'(stat.clips);
      end
      if (cycle >= LossySettleEnd + 300 && cycle < LossyOvershootEnd &&
          int'(vga_code) == last_vga - 1)
        overshoot_steps_down++;
      if (cycle >= LossyOvershootEnd - 10 * LossyWords && cycle < LossyOvershootEnd &&
          int'(vga_code) != last_vga)
        overshoot_late_moves++;
      if (cycle == LossyOvershootEnd - 1) begin
        overshoot_code = int'(vga_code);
      end
      if (cycle >= LossyOvershootEnd && !stat.clip_hold) weak_released = 1;
      if (cycle == LossyEnd - 1) weak_code = int'(vga_code);
      if (cycle >= LossyEnd + 100 && cycle < LossyEnd + 1100 && int'(vga_code) != last_vga) begin
        data_quiet_moves++;
      end
      if (cycle >= LossyEnd + 1100 && cycle < LossyEnd + 1400 && int'(vga_code) == last_vga - 1) begin
        data_burst_downs++;
      end
      if (cycle >= LossyEnd + 40 && cycle < LossyEnd + 1400 && int'(vga_code) > last_vga) data_ups++;
      if (cycle >= LossyEnd + 1400 && int'(vga_code) == last_vga + 1) free_ups++;
      last_vga = int'(vga_code);

      // Inputs for the next edge
      rst_n = 1'b1;
      dp_rst_n = 1'b1;
      if (cycle < 40) begin
        // Manual codes in and out of reset
        rst_n = (cycle >= 10);
        dp_rst_n = (cycle >= 20);
        ctrl = random_ctrl();
        ctrl.enable = 1'b0;
        adc = random_word();
      end else if (cycle < RandomEnd) begin
        if (cycle % 97 == 0) ctrl = random_ctrl();
        if ($urandom_range(50) == 0) ctrl.vga_code = 6'($urandom_range(63));
        adc  = random_word();
        run  = ($urandom_range(7) != 0);
        hold = ($urandom_range(5) == 0);
        data_mode = (cycle % 1600) >= 1200;  // no draw, so later sections keep their streams
        if ($urandom_range(400) == 0) dp_rst_n = 1'b0;
        if ($urandom_range(2500) == 0) rst_n = 1'b0;
      end else if (cycle < LoopEnd) begin
        // Closed loop from a low gain to the target
        if (cycle == RandomEnd) begin
          data_mode = 1'b0;
          ctrl = loop_ctrl();
          ctrl.enable = 1'b0;
          ctrl.vga_code = 6'd0;
          base_level = 10.0;
          noise = 2.0;
          symbol_mode = 0;
        end
        if (cycle == RandomEnd + 20) ctrl = loop_ctrl();
        run  = 1'b1;
        hold = 1'b0;
        adc  = front_end_word();
      end else if (cycle < ClipEnd) begin
        // Overshoot: a manual code far above the target clips, then the loop takes over
        if (cycle == LoopEnd) begin
          ctrl.vga_manual = 1'b1;
          ctrl.vga_code   = 6'd63;
        end
        if (cycle == LoopEnd + 200) ctrl.vga_manual = 1'b0;
        adc = front_end_word();
      end else if (cycle < InnerEnd) begin
        // One inner level for 2,000 words, held as in data mode, then the same run free
        // The hold of a word reaches the unit with the word at edge 10, as the
        // sequencer gives it from the low-density flag.
        if (cycle == ClipEnd + 3000) symbol_mode = 1;
        word_hold.push_back(cycle >= ClipEnd + 3000 && cycle < ClipEnd + 5000);
        hold = (word_hold.size() > 9) ? word_hold[word_hold.size()-10] : 1'b0;
        if (cycle == ClipEnd + 5000) symbol_mode = 0;
        if (cycle == ClipEnd + 5012) symbol_mode = 1;
        if (cycle == ClipEnd + 5012 + 3000) symbol_mode = 0;
        adc = front_end_word();
      end else if (cycle < DetectEnd) begin
        // Silence longer than the loss minimum with a short loss time, then the signal returns
        if (cycle == InnerEnd) begin
          ctrl.loss_time   = 16'd100;
          ctrl.detect_time = 16'd300;
        end
        if (cycle == InnerEnd + 200) begin
          symbol_mode  = 2;
          silent_start = cycle;
        end
        if (cycle == InnerEnd + 4000) begin
          symbol_mode  = 0;
          return_start = cycle;
        end
        if (cycle == InnerEnd + QuietAt) symbol_mode = 5;
        if (cycle == InnerEnd + PatternAt) pattern_start = cycle;
        if (pattern_start >= 0 && cycle < pattern_start + PatternWords) begin
          int index;
          index = cycle - pattern_start;
          symbol_mode = (index == PatternRestart) ? 5 : (index % 3 == 2) ? 4 : 0;
          if (symbol_mode == 5) pattern_high = 0;
          if (symbol_mode == 0) pattern_high++;
          if (symbol_mode == 0 && pattern_high == int'(ctrl.detect_time)) pattern_expected = cycle + 10;
        end else if (pattern_start >= 0) begin
          symbol_mode = 0;
        end
        run = 1'b0;
        adc = front_end_word();
      end else if (cycle < LossyEnd) begin
        // A lossy line whose mean at the target would clip 10% of the samples:
        // the loop climbs from code 40 into clipping and must stay put, then
        // an overshoot from code 63 is stepped down to the same place, and a
        // signal 6 dB weaker releases the hold.
        if (cycle == DetectEnd) begin
          ctrl = loop_ctrl();
          ctrl.vga_manual = 1'b1;
          ctrl.vga_code = 6'd40;
          ctrl.window = 4'(LossyWindow);
          ctrl.clip_limit = 8'd16;
          symbol_mode = 3;
          base_level = 4.0;
          noise = 1.0;
        end
        if (cycle == DetectEnd + 2 * LossyWords) ctrl.vga_manual = 1'b0;
        if (cycle == LossySettleEnd) begin
          ctrl.vga_manual = 1'b1;
          ctrl.vga_code   = 6'd63;
        end
        if (cycle == LossySettleEnd + 300) ctrl.vga_manual = 1'b0;
        if (cycle == LossyOvershootEnd) base_level = 2.0;
        run = 1'b1;
        adc = front_end_word();
      end else begin
        // Data mode from code 40 on the clean line: the amplitude drops by
        // 3 dB without clipping and no code may move, nor with 32 clipped
        // samples a window against a limit of 16, then a clipping burst must
        // step the code down and never up. Out of data mode the loop climbs
        // again. The line under the forced clips is weaker still, because
        // their full-scale magnitudes would otherwise lift the window above
        // the band, which steps the code down in data mode.
        if (cycle == LossyEnd) begin
          ctrl = loop_ctrl();
          ctrl.vga_manual = 1'b1;
          ctrl.vga_code = 6'd40;
          symbol_mode = 0;
          base_level = 10.0;
          noise = 2.0;
          data_mode = 1'b1;
        end
        if (cycle == LossyEnd + 40) ctrl.vga_manual = 1'b0;
        if (cycle == LossyEnd + 100) base_level = 7.0;
        if (cycle == LossyEnd + 600) begin
          ctrl.clip_limit = 8'd16;
          forced_clips = 2;
          base_level = 4.0;
        end
        if (cycle == LossyEnd + 1100) begin
          ctrl.clip_limit = 8'd2;
          forced_clips = 0;
        end
        if (cycle == LossyEnd + 1100) base_level = 60.0;
        if (cycle == LossyEnd + 1400) begin
          base_level = 7.0;
          data_mode  = 1'b0;
        end
        run = 1'b1;
        adc = front_end_word();
      end
    end

    // Scenario checks
    if (loop_steps_up < 20) begin
      errors++;
      $error("closed loop: only %0d steps up from code 0", loop_steps_up);
    end
    // Mean magnitude 2 x 10 at code 0 and a target of 64 need about +10.1 dB,
    // code 40 or 41 at 0.25 dB a step.
    if (!loop_end_settled || loop_end_code < 38 || loop_end_code > 43) begin
      errors++;
      $error("closed loop: code %0d, settled %0d at the end", loop_end_code, loop_end_settled);
    end
    if (clip_only_downs == 0) begin
      errors++;
      $error("no step down by the clip rule alone was exercised");
    end
    if (clip_steps_down < 3) begin
      errors++;
      $error("overshoot: only %0d steps down from the clipping code", clip_steps_down);
    end
    if (clip_recovered_at < 0) begin
      errors++;
      $error("overshoot: the loop did not settle within the clip limit");
    end
    if (sd_dropped_in_clip) begin
      errors++;
      $error("overshoot: signal detect dropped");
    end
    if (inner_code_moves_held != 0 || sd_dropped_in_inner) begin
      errors++;
      $error("one inner level held: %0d code moves, signal detect dropped %0d",
             inner_code_moves_held, sd_dropped_in_inner);
    end
    if (inner_code_moves_free == 0) begin
      errors++;
      $error("one inner level not held: the code never moved, so the held case shows nothing");
    end
    // The first silent word is registered at edge silent_start+1 and reaches
    // edge 10 at silent_start+10. The 2,049th such word drops signal detect.
    if (loss_edge != silent_start + 10 + 2048) begin
      errors++;
      $error("loss of signal seen after edge %0d, expected %0d", loss_edge,
             silent_start + 10 + 2048);
    end
    if (detect_edge != return_start + 10 + 299) begin
      errors++;
      $error("signal detect seen after edge %0d, expected %0d", detect_edge,
             return_start + 10 + 299);
    end
    // A word between the levels keeps the high run and a low word restarts it
    if (!pattern_sd_low || pattern_expected < 0 || pattern_detect_edge != pattern_expected) begin
      errors++;
      $error("return between the levels: signal detect low before %0d, seen after edge %0d, expected %0d",
             pattern_sd_low, pattern_detect_edge, pattern_expected);
    end

    // At base level 4 the clipping starts near code 47 and the target needs
    // code 66, so the loop must hold just below the clipping code.
    if (lossy_first_hold < 0 || hold_blocks < 5) begin
      errors++;
      $error("lossy line: clip hold first at %0d, %0d steps up blocked", lossy_first_hold,
             hold_blocks);
    end
    // A limit cycle between two codes moves the code every second window, 15
    // times in 30 windows, and never reads settled. The hold allows a rare step
    // down on a window that clips by chance, and no step up.
    if (lossy_late_moves > 1 || lossy_held_ups != 0 || lossy_late_settled < 24 * LossyWords ||
        !lossy_hold ||
        lossy_clips > 16 || lossy_code < 42 || lossy_code > 50) begin
      errors++;
      $error(
          "lossy line: %0d code moves and %0d settled edges in the last 30 windows, %0d steps up after the hold, code %0d hold %0d clips %0d",
          lossy_late_moves, lossy_late_settled, lossy_held_ups, lossy_code, lossy_hold,
          lossy_clips);
    end
    if (overshoot_steps_down < 10 || overshoot_late_moves > 1 ||
        overshoot_late_settled < 8 * LossyWords || overshoot_code < lossy_code - 2 || overshoot_code > lossy_code + 2) begin
      errors++;
      $error(
          "lossy overshoot: %0d steps down, %0d moves and %0d settled edges in the last 10 windows, code %0d (before %0d)",
          overshoot_steps_down, overshoot_late_moves, overshoot_late_settled, overshoot_code,
          lossy_code);
    end
    if (sd_dropped_in_lossy) begin
      errors++;
      $error("lossy line: signal detect dropped");
    end
    if (!weak_released || weak_code < lossy_code + 10) begin
      errors++;
      $error("weaker lossy line: hold released %0d, code %0d against %0d before", weak_released,
             weak_code, lossy_code);
    end

    if (data_alarms == 0 || data_clips_kept == 0) begin
      errors++;
      $error("data mode: %0d windows over the clip alarm and %0d over the limit alone",
             data_alarms, data_clips_kept);
    end
    if (data_band_downs == 0) begin
      errors++;
      $error("data mode: no step down above the band without the clip alarm");
    end
    if (idle_data_windows == 0) begin
      errors++;
      $error("data mode: no window decided with the loop enabled and run low");
    end
    if (data_quiet_moves != 0 || data_burst_downs < 1 || data_ups != 0 || free_ups < 3) begin
      errors++;
      $error("data mode: %0d moves on the weaker line, %0d steps down in the clipping burst, %0d steps up; out of data mode %0d steps up",
             data_quiet_moves, data_burst_downs, data_ups, free_ups);
    end

    $display("agc tb P=%0d: %0d edges checked, %0d errors", Par, checks, errors);
    $display("  closed loop: %0d steps up; overshoot: %0d steps down, settled at cycle %0d",
             loop_steps_up, clip_steps_down, clip_recovered_at);
    $display("  inner level: %0d code moves held, %0d free; loss after %0d silent edges",
             inner_code_moves_held, inner_code_moves_free, loss_edge - silent_start);
    $display("  return between the levels: signal detect %0d edges after its start",
             pattern_detect_edge - pattern_start);
    $display(
        "  lossy line: code %0d, clip hold from cycle %0d, %0d steps up blocked, %0d moves in the last 30 windows; overshoot: %0d steps down to code %0d; weaker line: code %0d",
        lossy_code, lossy_first_hold, hold_blocks, lossy_late_moves, overshoot_steps_down,
        overshoot_code, weak_code);
    $display("  data mode: %0d moves on the weaker line, %0d steps down in the clipping burst, %0d steps up; out of data mode %0d steps up",
             data_quiet_moves, data_burst_downs, data_ups, free_ups);
    $display("  data mode: %0d windows over the clip alarm, %0d over the limit alone, %0d with run low, %0d steps down above the band alone",
             data_alarms, data_clips_kept, idle_data_windows, data_band_downs);
    if (errors == 0) $display("PASS");
    else $error("FAIL: %0d errors", errors);
    $finish;
  end

  initial begin
    #(2 * WatchdogCycles + 20);
    $error("watchdog: the run did not end within %0d cycles", WatchdogCycles);
    $finish;
  end

endmodule
