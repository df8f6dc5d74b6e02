// Relock, gain, level and long-run tests of the lane on the line model, included in nrx_tb.

int lane_design_level[4];  // levels of the set-up file

// START-UP ON THE LINE
// The line and set-up of cdr_prep.py with the groups running unless the case
// freezes them. The front end takes the case's common offset and compression,
// and the programmed taps are scaled by tap_scale before the enable. The code
// is first moved to start_phase/16 UI from the eye centre, then the sequencer
// is enabled. Returns the edge of the enable and of the first read of DATA,
// or -1.
task automatic lane_start(output longint enable_edge, output longint data_edge);
  longint      acq_limit;
  longint      fail_edge;
  logic [31:0] value;
  logic [31:0] ctrl;
  real         scale;
  real         offset;
  int          delta;
  int          tap;
  int          phase16 = 0;

  cdr_start(longint'(limit("cycle_budget", 60000.0)));
  acq_limit = longint'(limit("acq_limit", 20000.0));

  for (int m = 0; m < 4; m++) read_signed($sformatf("levels.LEVEL[%0d]", m), 8, lane_design_level[m]);

  // front end
  for (int s = 0; s < S; s++) adc_offset_lsb[s] = limit("adc_common_offset_lsb", 0.0);
  adc_compression = limit("compression", 0.0);
  adc_compression_ref_lsb = limit("compression_ref_lsb", 96.0);
  if (adc_compression != 0.0 || limit("adc_common_offset_lsb", 0.0) != 0.0) begin
    $display("front end: common offset %0.1f LSB, compression %0.3f at %0.1f LSB",
             limit("adc_common_offset_lsb", 0.0), adc_compression, adc_compression_ref_lsb);
  end

  // scaled taps through the shadow bank
  scale = limit("tap_scale", 1.0);
  if (scale != 1.0) begin
    for (int unsigned t = 0; t < CFG.taps; t++) begin
      read_signed($sformatf("ffe.ACTIVE[%0d]", t), 10, tap);
      reg_write($sformatf("ffe.SHADOW[%0d]", t), 32'(int'($floor(scale * real'(tap) + 0.5))) & 32'h3FF);
    end
    reg_write("ffe.SWAP", 32'h1);
    lane_report_taps($sformatf("taps scaled by %0.3f", scale));
  end

  void'($value$plusargs("start_phase=%d", phase16));
  offset = cdr_offset_now();
  delta  = int'($floor((real'(phase16) / 16.0 - offset) * 64.0 + 0.5));
  if (delta > 31) delta -= 64;
  if (delta < -32) delta += 64;
  reg_write("cdr.CTRL", cdr_ctrl(1'b1, 1'b1, 1'b0, 1'b0, 6'(int'(interp_code) + delta)));
  repeat (2 * D + 24) @(posedge clk);

  value = '0;
  value[7:0] = 8'(int'(limit("detect_level", 8.0)));
  value[15:8] = 8'(int'(limit("loss_level", 4.0)));
  reg_write("agc.DETECT", value);
  reg_write("agc.TIME", 32'h0800_0040);
  // The reset grid of 50 ppm at P = 128 is 800 ppm at P = 8, where a 50 ppm
  // grid would hold 193 points, so the P = 8 cases search a single point and
  // leave the line's offset to the integral path.
  if (limit("search_step", -1.0) >= 0.0) begin
    reg_read("cdr.SEARCH", value);
    value[15:0] = 16'(int'(limit("search_step", 0.0)));
    reg_write("cdr.SEARCH", value);
  end
  reg_write("seq.TIMEOUT[0]", 32'h0);
  reg_write("seq.TIMEOUT[3]", 32'h0);
  reg_write("seq.ACQ_LIMIT", 32'(acq_limit));
  reg_write("lane.IRQ_ENABLE", 32'h1FFF);
  // The groups keep the steps, gear and settle error limit these start-ups
  // were tuned with: steps of 1/16 LSB for the FFE, target and level groups,
  // 1/8 LSB for the first 4,096 updates, and a sixteenth of a window's
  // updates. The gain group keeps its reset step.
  reg_read("adapt.CTRL", value);
  value[NRX_GROUPS-1:0] = NRX_GROUPS'(int'(limit("freeze", 0.0)));
  value[19:8] = 12'h444;
  reg_write("adapt.CTRL", value);
  reg_read("adapt.START", value);
  value[7:4] = 4'd3;
  value[11:8] = 4'd12;
  value[23:20] = 4'd4;
  reg_write("adapt.START", value);
  clear_irq();
  seq_seen_clear();

  // The gain group ties the first pre-cursor to the chosen preset, so a case
  // can load the preset of its own line instead of the scan's choice. The
  // scan scores the best word of 8 slots at P = 8, where preset 0 often ties.
  ctrl = 32'h1;
  if (limit("preset", -1.0) >= 0.0) begin
    ctrl[4] = 1'b1;
    ctrl[9:8] = 2'(int'(limit("preset", 0.0)));
  end
  software_taps_keep();
  timed_write("seq.CTRL", ctrl, enable_edge);
  software_taps_restore(acq_limit);
  seq_wait_outcome(edge_count + acq_limit + 200, data_edge, fail_edge);
  seq_check_grid_point();
  if (data_edge < 0) begin
    seq_report_lane("no data mode");
    fail($sformatf("no data mode within %0d words of the enable%s", acq_limit,
                   fail_edge >= 0 ? ", the lane failed" : ""));
    return;
  end
  $display("data mode after %0d words", data_edge - enable_edge);
endtask

task automatic lane_report_taps(string what);
  string text = "";
  int    tap;
  for (int unsigned t = 0; t < CFG.taps; t++) begin
    read_signed($sformatf("ffe.ACTIVE[%0d]", t), 10, tap);
    text = {text, $sformatf(" %0d", tap)};
  end
  $display("%s: taps%s", what, text);
endtask

task automatic lane_stop();
  cdr_monitor_on = 1'b0;
  adc_mode = 0;
endtask

// Silences the line from the next word on; returns the edge that registers
// the first silent word
task automatic lane_silence(output longint first_edge);
  @(negedge clk);
  #1;
  adc_silent = 1'b1;
  first_edge = edge_count + 1;
endtask

task automatic lane_signal_back();
  @(negedge clk);
  #1;
  adc_silent = 1'b0;
endtask

task automatic lane_freeze(logic [NRX_GROUPS-1:0] bits);
  logic [31:0] value;
  reg_read("adapt.CTRL", value);
  value[NRX_GROUPS-1:0] = bits;
  reg_write("adapt.CTRL", value);
endtask

// RELOCK
// In data mode the FFE and gain groups are frozen by software, since the
// engine owns the shadow bank while either runs. A changed bank is written to
// the shadow bank and the line goes silent. The swap is timed to act on the
// edge at which loss of signal relocks the lane, and the whole bank must be
// active after it. Every group is released and the signal returns; once the
// lane is in the adaptation step the line goes silent again, which must relock it
// from there. A case can freeze more groups over the first silence with
// silence_freeze. With the signal back the lane must reach data mode with the
// latency N from the line and no symbol error away from slips. The trace
// check then compares every word with the model, whose FFE takes a bank whole.
task automatic test_lane_relock(longint seed);
  longint      enable_edge;
  longint      data_edge;
  longint      fail_edge;
  longint      silent_edge;
  longint      relock_edge;
  longint      swap_edge;
  longint      done;
  longint      hold;
  logic [31:0] value;
  logic [31:0] swaps_before;
  logic [31:0] swaps_after;
  bit          err;
  int          bank         [$];
  int          tap;
  int          state;

  lane_start(enable_edge, data_edge);
  if (data_edge < 0) begin
    lane_stop();
    return;
  end
  hold = longint'(limit("hold_words", 2000.0));
  seq_line_check(hold, "first data mode", 1'b1);
  seq_report_lane("first data mode");

  // loss of signal in data mode, with a swap on the relock edge
  lane_freeze(NRX_GROUPS'(int'(limit("silence_freeze", 1.0)) | (1 << NRX_GROUP_FFE) | (1 << NRX_GROUP_GAIN)));
  wait_words(8);
  for (int unsigned t = 0; t < CFG.taps; t++) begin
    read_signed($sformatf("ffe.ACTIVE[%0d]", t), 10, tap);
    if (t == CFG.pre_taps + 1) tap += int'(limit("relock_tap_step", 8.0));
    bank.push_back(tap);
    reg_write($sformatf("ffe.SHADOW[%0d]", t), 32'(tap) & 32'h3FF);
  end
  reg_read("lane.SWAP_COUNT", swaps_before);  // read to clear
  clear_irq();
  lane_silence(silent_edge);
  relock_edge = silent_edge + 2048 + 10;
  wait_edge(relock_edge - 3);
  timed_write("ffe.SWAP", 32'h1, swap_edge);
  if (swap_edge + 1 != relock_edge) begin
    fail($sformatf("swap at edge %0d missed the relock edge %0d", swap_edge + 1, relock_edge));
  end
  wait_words(4);
  expect_reg("seq.STATUS", 32'h0000_001F, 32'h0000_0001, "relock from data mode");
  expect_reg("lane.IRQ_STATUS", 32'h0000_0080, 32'h0000_0080, "relock from data mode");
  reg_read("lane.SWAP_COUNT", swaps_after);
  if (swaps_after != 1) fail($sformatf("%0d swaps counted over the relock, expected the APB swap alone", swaps_after));
  for (int unsigned t = 0; t < CFG.taps; t++) begin
    read_signed($sformatf("ffe.ACTIVE[%0d]", t), 10, tap);
    if (tap != bank[t]) fail($sformatf("ACTIVE[%0d] reads %0d after the swap at the relock, shadow %0d", t, tap, bank[t]));
  end
  seq_report_lane("relock from data mode");

  // signal back, then loss of signal in the adaptation step
  lane_freeze('0);
  clear_irq();
  seq_seen_clear();
  lane_signal_back();
  software_taps_restore(longint'(limit("acq_limit", 20000.0)));
  seq_log = 1'b1;
  wait_state(NRX_SEQ_ADAPT, longint'(limit("acq_limit", 20000.0)), done);
  seq_log = 1'b0;
  if (done < 0) begin
    seq_report_lane("no adaptation step after the first relock");
    fail("the lane did not reach the adaptation step after the first relock");
    lane_stop();
    return;
  end
  lane_silence(silent_edge);
  state = int'(NRX_SEQ_ADAPT);
  while (state == int'(NRX_SEQ_ADAPT) && edge_count < silent_edge + 2048 + 400) begin
    apb_transfer(1'b0, reg_addr("seq.STATUS")[11:0], 32'h0, 4'h0, value, err, done);
    state = int'(value[3:0]);
  end
  $display("edge %0d: left the adaptation step for state %0d, %0d edges after the first silent word", done,
           state, done - silent_edge);
  if (state != int'(NRX_SEQ_DETECT)) begin
    fail($sformatf("the silent line in the adaptation step led to state %0d, not a relock", state));
  end
  expect_reg("lane.IRQ_STATUS", 32'h0000_00A0, 32'h0000_0080, "relock from the adaptation step");
  seq_report_lane("relock from the adaptation step");

  // signal back, data mode again
  clear_irq();
  seq_seen_clear();
  lane_signal_back();
  software_taps_restore(longint'(limit("acq_limit", 20000.0)));
  seq_wait_outcome(edge_count + longint'(limit("acq_limit", 20000.0)) + 200, data_edge, fail_edge);
  if (data_edge < 0) begin
    seq_report_lane("no data mode after the relocks");
    fail("no data mode after the relock from the adaptation step");
    lane_stop();
    return;
  end
  $display("data mode again after %0d words", data_edge - silent_edge);
  seq_line_check(hold, "data mode after the relocks", 1'b1);
  expect_reg("seq.STATUS", 32'h0000_001F, 32'h0000_0007, "data mode after the relocks");
  seq_report_lane("data mode after the relocks");
  lane_stop();
endtask

// FORCED VGA STEP
// In data mode software takes the VGA code on its manual path and moves it by
// one. The lane must stay in data mode with no symbol error away from slips.
task automatic test_lane_vga_step(longint seed);
  longint      enable_edge;
  longint      data_edge;
  logic [31:0] ctrl;
  int          code;
  lane_start(enable_edge, data_edge);
  if (data_edge < 0) begin
    lane_stop();
    return;
  end
  seq_line_check(longint'(limit("hold_words", 2000.0)), "before the VGA step", 1'b1);
  code = int'(vga_code);
  reg_read("agc.CTRL", ctrl);
  ctrl[1] = 1'b1;
  ctrl[13:8] = 6'(code + int'(limit("vga_step", 1.0)));
  clear_irq();
  reg_write("agc.CTRL", ctrl);
  wait_words(4);
  $display("VGA code %0d stepped to %0d by software", code, vga_code);
  if (int'(vga_code) != int'(ctrl[13:8])) fail($sformatf("VGA code %0d after the manual write of %0d", vga_code, ctrl[13:8]));
  seq_line_check(longint'(limit("hold_words", 2000.0)), "after the VGA step", 1'b1);
  expect_reg("seq.STATUS", 32'h0000_001F, 32'h0000_0007, "after the VGA step");
  expect_reg("lane.IRQ_STATUS", 32'h0000_10A0, 32'h0, "after the VGA step");
  seq_report_lane("after the VGA step");
  lane_stop();
endtask

// OFFSET AND COMPRESSION
// The front end adds a common offset and compresses the outer levels. The
// levels group learns them, and every threshold, speculative threshold and
// reference read back must follow the learned levels and target by the table
// formulas of the level unit. The groups are frozen by software before the
// reads so that the values stand still.
task automatic test_lane_levels(longint seed);
  longint enable_edge;
  longint data_edge;
  int     level        [4];
  int     target;
  int     product      [4];
  int     threshold    [3];
  int     value;
  int     mismatches;
  lane_start(enable_edge, data_edge);
  if (data_edge < 0) begin
    lane_stop();
    return;
  end
  seq_line_check(longint'(limit("hold_words", 2000.0)), "with offset and compression", 1'b1);
  lane_freeze('1);
  wait_words(8);
  for (int m = 0; m < 4; m++) read_signed($sformatf("levels.LEVEL[%0d]", m), 8, level[m]);
  read_signed("levels.TARGET", 9, target);
  for (int h = 0; h < 4; h++) product[h] = (target * level[h] + 64) >>> 7;
  mismatches = 0;
  for (int m = 0; m < 3; m++) begin
    threshold[m] = (level[m] + level[m+1]) >>> 1;
    read_signed($sformatf("levels.THRESHOLD[%0d]", m), 8, value);
    if (value != threshold[m]) begin
      mismatches++;
      fail($sformatf("THRESHOLD[%0d] reads %0d, the levels give %0d", m, value, threshold[m]));
    end
  end
  for (int h = 0; h < 4; h++) begin
    for (int m = 0; m < 3; m++) begin
      read_signed($sformatf("levels.SPEC_THRESHOLD[%0d]", 3 * h + m), 10, value);
      if (value != threshold[m] + product[h]) begin
        mismatches++;
        fail($sformatf("SPEC_THRESHOLD[%0d] reads %0d, the levels give %0d", 3 * h + m, value,
                       threshold[m] + product[h]));
      end
    end
    for (int j = 0; j < 4; j++) begin
      read_signed($sformatf("levels.REFERENCE[%0d]", 4 * h + j), 10, value);
      if (value != level[j] + product[h]) begin
        mismatches++;
        fail($sformatf("REFERENCE[%0d] reads %0d, the levels give %0d", 4 * h + j, value,
                       level[j] + product[h]));
      end
    end
  end
  $display("learned levels %0d %0d %0d %0d, target %0d, thresholds %0d %0d %0d, %0d of 31 table values differ",
           level[0], level[1], level[2], level[3], target, threshold[0], threshold[1], threshold[2],
           mismatches);
  $display("learned centre %0.1f (outer) and %0.1f (inner), outer to inner spacing %0.3f",
           real'(level[0] + level[3]) / 2.0, real'(level[1] + level[2]) / 2.0,
           real'(level[3] - level[0]) / (3.0 * real'(level[2] - level[1])));
  seq_report_lane("offset and compression");
  lane_stop();
endtask

// FROZEN SCALED TAPS
// The designed taps scaled by tap_scale, written by software with the FFE and
// gain groups frozen. The levels and target run and the levels own the scale,
// so the learned outer level spacing must carry the scale against the
// designed one, within level_scale_tol, and the lane must reach the case's
// symbol error rate.
task automatic test_lane_frozen_scale(longint seed);
  longint enable_edge;
  longint data_edge;
  int     level[4];
  real    ratio;
  real    scale;
  lane_start(enable_edge, data_edge);
  if (data_edge < 0) begin
    lane_stop();
    return;
  end
  seq_line_check(longint'(limit("hold_words", 2000.0)), "frozen scaled taps", 1'b1);
  for (int m = 0; m < 4; m++) read_signed($sformatf("levels.LEVEL[%0d]", m), 8, level[m]);
  scale = limit("tap_scale", 1.0);
  ratio = real'(level[3] - level[0]) / real'(lane_design_level[3] - lane_design_level[0]);
  $display("learned outer spacing %0d against %0d designed, ratio %0.3f for taps scaled by %0.3f",
           level[3] - level[0], lane_design_level[3] - lane_design_level[0], ratio, scale);
  if (ratio > scale + limit("level_scale_tol", 0.03) || ratio < scale - limit("level_scale_tol", 0.03)) begin
    fail($sformatf("the levels carry a scale of %0.3f, the taps %0.3f", ratio, scale));
  end
  seq_report_lane("frozen scaled taps");
  lane_stop();
endtask

// LONG DATA-MODE RUN
// The start-up runs with the groups the case freezes, and every group is
// released in data mode and runs for run_words words. The gain group adapts
// the main cursor as the lane's digital gain, so the main cursor may move but
// must stay the largest tap and on its own tap. The first pre-cursor follows
// the chosen preset's ratio to the main cursor. While the gain group runs the
// outer levels move by one common offset, so the outer span must stay 3D and
// the mean level spacing D. The mean of the frequency register must lie
// within max_freq_error_ppm of the line, and every slip must match a wrap of
// the code with its repeated or dropped symbol.
task automatic test_lane_long_run(longint seed);
  longint      enable_edge;
  longint      data_edge;
  longint      run;
  longint      samples;
  logic [31:0] value;
  real         freq_sum;
  real         mean;
  real         share;
  real         spacing_sum;
  real         phase;
  real         phase_sum;
  real         phase_low;
  real         phase_high;
  int          lag;
  int          tap;
  int          main_tap;
  int          pre_tap;
  int          main_low;
  int          main_high;
  int          preset;
  int          tie_main;
  int          tie_first;
  int          tie_error;
  int          spacing;
  int          level[4];
  int          span;
  int          largest;
  int          largest_index;
  int          off_main;
  int          off_tie;
  int          off_span;
  int          skewed;
  lane_start(enable_edge, data_edge);
  if (data_edge < 0) begin
    lane_stop();
    return;
  end
  run = longint'(limit("run_words", 50000.0));
  spacing = int'(limit("design_spacing", 24.0));
  reg_read("seq.STATUS", value);
  preset = int'(value[29:28]);
  tie_first = int'(nrx_preset_pkg::nrx_preset_tap(CFG, preset, CFG.pre_taps - 1));
  tie_main = int'(nrx_preset_pkg::nrx_preset_tap(CFG, preset, CFG.pre_taps));
  lane_freeze('0);
  wait_words(8);
  read_signed($sformatf("ffe.ACTIVE[%0d]", CFG.pre_taps), 10, main_tap);
  main_low = main_tap;
  main_high = main_tap;
  lane_report_taps("start of the long run");
  $display("long run: preset %0d, first pre-cursor tied at %0d : %0d to the main cursor, D = %0d",
           preset, tie_first, tie_main, spacing);
  if (limit("scan_preset", -1.0) >= 0.0 && preset != int'(limit("scan_preset", 0.0))) begin
    fail($sformatf("the scan chose preset %0d, not the line's preset %0d", preset,
                   int'(limit("scan_preset", 0.0))));
  end
  cdr_clear_counts();
  cdr_strict_from = cdr_last_word;
  cdr_lag_clear();
  cdr_lag_on = 1'b1;
  cdr_list_away = 1'b1;
  samples = 0;
  freq_sum = 0.0;
  spacing_sum = 0.0;
  off_main = 0;
  off_tie = 0;
  off_span = 0;
  skewed = 0;
  phase_sum = 0.0;
  phase_low = 1.0;
  phase_high = -1.0;
  while (cdr_last_word < cdr_strict_from + run && cdr_monitor_on) begin
    wait_words(longint'(limit("sample_words", 256.0)));
    reg_read("cdr.FREQ", value);
    freq_sum += cdr_freq_ppm(value);
    samples++;

    // sampling phase of the word's middle slot against the eye centre
    phase = cdr_line(cdr_instant(current_word, P / 2, code_history[D]));
    phase -= $floor(phase + 0.5);
    phase_sum += phase;
    if (phase < phase_low) phase_low = phase;
    if (phase > phase_high) phase_high = phase;

    // main cursor largest and on its tap
    largest = -1024;
    largest_index = -1;
    for (int unsigned t = 0; t < CFG.taps; t++) begin
      read_signed($sformatf("ffe.ACTIVE[%0d]", t), 10, tap);
      if (t == CFG.pre_taps) main_tap = tap;
      if (t == CFG.pre_taps - 1) pre_tap = tap;
      if (tap > largest) begin
        largest = tap;
        largest_index = int'(t);
      end
    end
    if (main_tap < main_low) main_low = main_tap;
    if (main_tap > main_high) main_high = main_tap;
    if (largest_index != int'(CFG.pre_taps)) begin
      off_main++;
      if (off_main <= 5) begin
        fail($sformatf("stream word %0d: the largest tap %0d is tap %0d, not the main cursor",
                       cdr_last_word, largest, largest_index));
      end
    end

    // The tie steps 1/8 LSB a word and the main cursor 1/32, so the integer
    // taps keep the preset's ratio within 2 LSB of the first pre-cursor.
    tie_error = tie_first * main_tap - tie_main * pre_tap;
    if (tie_error > 2 * tie_main || -tie_error > 2 * tie_main) begin
      off_tie++;
      if (off_tie <= 5) begin
        fail($sformatf("stream word %0d: first pre-cursor %0d off the preset's ratio to the main cursor %0d",
                       cdr_last_word, pre_tap, main_tap));
      end
    end

    // The levels are read one at a time, and the common offset of the outer
    // levels can cross an integer between the two reads, so a read span may
    // lie 1 LSB either side of the exact 3D.
    read_signed("levels.LEVEL[0]", 8, level[0]);
    read_signed("levels.LEVEL[3]", 8, level[3]);
    read_signed("levels.LEVEL[1]", 8, level[1]);
    read_signed("levels.LEVEL[2]", 8, level[2]);
    span = level[3] - level[0];
    spacing_sum += real'(span) / 3.0;
    if (span != 3 * spacing) skewed++;
    if (span > 3 * spacing + 1 || span < 3 * spacing - 1) begin
      off_span++;
      if (off_span <= 5) begin
        fail($sformatf("stream word %0d: levels %0d %0d %0d %0d, outer span %0d with the gain group running, 3D = %0d",
                       cdr_last_word, level[0], level[1], level[2], level[3], span, 3 * spacing));
      end
    end
  end
  mean = samples > 0 ? freq_sum / real'(samples) : 0.0;
  cdr_report("long run");
  cdr_lag_best(lag, share);
  $display("long run: %0d samples over %0d words, mean frequency %0.3f ppm for a line at %0.1f ppm",
           samples, run, mean, cdr_ppm);
  $display("long run: main cursor %0d to %0d, mean level spacing %0.3f (D = %0d), %0d spans read 1 LSB off 3D",
           main_low, main_high, samples > 0 ? spacing_sum / real'(samples) : 0.0, spacing, skewed);
  $display("long run: %0d samples with the main cursor not the largest, %0d off the tie, %0d off the span",
           off_main, off_tie, off_span);
  $display("long run: sampling phase of the middle slot %0.3f UI on average, %0.3f to %0.3f UI",
           samples > 0 ? phase_sum / real'(samples) : 0.0, phase_low, phase_high);
  $display("long run: latency from the line %0d edges (N = %0d), %0.4f of the slots match at it", lag, N, share);
  lane_report_taps("end of the long run");
  if (lag != N) fail($sformatf("latency %0d edges from the line, expected N = %0d", lag, N));
  if (samples == 0) fail("no sample in the long run");
  if (mean - cdr_ppm > limit("max_freq_error_ppm", 1.0) || cdr_ppm - mean > limit("max_freq_error_ppm", 1.0)) begin
    fail($sformatf("mean frequency %0.3f ppm, line %0.1f ppm", mean, cdr_ppm));
  end
  cdr_check_tracking();
  expect_reg("seq.STATUS", 32'h0000_001F, 32'h0000_0007, "after the long run");
  expect_reg("lane.IRQ_STATUS", 32'h0000_10A0, 32'h0, "after the long run");
  seq_report_lane("after the long run");
  cdr_list_away = 1'b0;
  lane_stop();
endtask

// TRUST-GATE TRAP
// In data mode software loads cdr.FREQ_LOAD with the line's frequency plus
// +trap_ppm. From ADAPT on the sequencer sets the trust gate, so once the
// offset moves the phase far enough that the words fail more than
// DENSITY.TRUST_LIMIT slots, the integral path skips them and cannot take the
// offset out. The phase-lock windows then fail their movement test and no
// tracking kick starts. The lane must still find the line within the bound,
// stay in data mode and decide its symbols.
//
// The bound is four phase-lock windows of 2^PHASE_LOCK.WINDOW words: the
// window already running at the load, one whole window that fails its
// movement test, one window for the way out, and one window of loop settling.
// At the design gains (proportional 0.051, integral 0.0016 a word per code
// step) the integral path settles with a time constant of about 40 words, so a
// window of 256 words covers six of them.
//
// cdr.FREQ is read every sample_words words and averaged over each window
// from the load on. A single read wanders by up to about 1.5 ppm on a lane that
// tracks, so the mean of every window that starts at or after the bound must
// be within freq_tol_ppm of the line. Every read of seq.STATUS must be DATA
// from the load on, and over hold_words words after the bound the PCS words
// must carry no symbol error away from slips, with every slip on its wrap.
task automatic lane_trap_sample(longint words, string what, output real mean, output real worst,
                                output real failures, output real over_share, output int others);
  logic [31:0] value;
  longint      stop;
  longint      reads = 0;
  longint      over = 0;
  real         offset;
  int          trust_limit;
  mean = 0.0;
  worst = 0.0;
  failures = 0.0;
  over_share = 0.0;
  others = 0;
  reg_read("cdr.DENSITY", value);
  trust_limit = int'(value[31:24]);
  stop = edge_count + words;
  while (edge_count < stop && cdr_monitor_on) begin
    wait_words(longint'(limit("sample_words", 16.0)));
    reg_read("seq.STATUS", value);
    if (int'(value[3:0]) != int'(NRX_SEQ_DATA)) others++;
    reg_read("cdr.FREQ", value);
    offset = cdr_freq_ppm(value) - cdr_ppm;
    mean += offset;
    if (offset > worst || -offset > worst) worst = offset < 0.0 ? -offset : offset;
    reg_read("cdr.STATUS", value);
    failures += real'(value[23:16]);
    if (int'(value[23:16]) > trust_limit) over++;
    reads++;
  end
  if (reads > 0) begin
    mean /= real'(reads);
    failures /= real'(reads);
    over_share = real'(over) / real'(reads);
  end
  $display("%s: cdr.FREQ %0.3f ppm from the line on average over %0d reads, at most %0.3f ppm, %0.1f word failures a read, %0d of %0d reads over the trust limit of %0d, %0d reads outside data mode",
           what, mean, reads, worst, failures, over, reads, trust_limit, others);
endtask

// MARGINAL EYE
// With every group frozen the shadow bank takes the active taps with
// eye_tap_step added to tap eye_tap (counted from the main cursor), and the
// lock error is set to eye_lock_error, so that words at the eye centre fail
// around DENSITY.TRUST_LIMIT slots. The groups must stay frozen, because the
// FFE group owns the shadow bank while it runs.
task automatic lane_trap_marginal_eye();
  logic [31:0] value;
  int          tap;
  int          index;
  reg_read("adapt.CTRL", value);
  if (value[NRX_GROUPS-1:0] != '1) begin
    fail($sformatf("adapt.CTRL freezes %b, the marginal eye needs every group frozen", value[NRX_GROUPS-1:0]));
  end
  index = int'(CFG.pre_taps) + int'(limit("eye_tap", 1.0));
  if (limit("eye_tap_step", 0.0) != 0.0) begin
    for (int unsigned t = 0; t < CFG.taps; t++) begin
      read_signed($sformatf("ffe.ACTIVE[%0d]", t), 10, tap);
      if (int'(t) == index) tap += int'(limit("eye_tap_step", 0.0));
      reg_write($sformatf("ffe.SHADOW[%0d]", t), 32'(tap) & 32'h3FF);
    end
    reg_write("ffe.SWAP", 32'h1);
  end
  if (limit("eye_lock_error", -1.0) >= 0.0) begin
    reg_read("cdr.DENSITY", value);
    value[15:8] = 8'(int'(limit("eye_lock_error", 0.0)));
    reg_write("cdr.DENSITY", value);
  end
  reg_read("cdr.DENSITY", value);
  lane_report_taps($sformatf("marginal eye, lock error %0d", value[15:8]));
  wait_words(longint'(limit("eye_settle_words", 1024.0)));
endtask

task automatic test_lane_trust_trap(longint seed);
  longint      enable_edge;
  longint      data_edge;
  longint      load_edge;
  longint      bound_edge;
  longint      stop;
  longint      window;
  longint      bound;
  longint      hold;
  longint      last_off = -1;  // first edge of the last window whose mean was off the line
  longint      next_report;
  logic [31:0] value;
  real         trap_ppm = 0.0;
  real         tol;
  real         mean;
  real         worst;
  real         failures;
  real         over_share;
  real         offset;
  real         worst_after = 0.0;
  real         window_offset = 0.0;
  real         window_failures = 0.0;
  real         hold_failures = 0.0;
  int          window_reads = 0;
  int          window_locked = 0;
  int          window_over = 0;
  int          hold_reads = 0;
  int          hold_over = 0;
  int          trust_limit;
  int          state;
  int          others = 0;
  bit          marginal;
  bit          holding = 1'b0;

  if (!$value$plusargs("trap_ppm=%f", trap_ppm)) $fatal(1, "no +trap_ppm=PPM");
  lane_start(enable_edge, data_edge);
  if (data_edge < 0) begin
    lane_stop();
    return;
  end

  // the limits are read by the start
  tol  = limit("freq_tol_ppm", 1.0);
  hold = longint'(limit("hold_words", 3000.0));
  marginal = limit("marginal_eye", 0.0) != 0.0;
  seq_report_lane("data mode");
  if (marginal) lane_trap_marginal_eye();
  reg_read("cdr.DENSITY", value);
  trust_limit = int'(value[31:24]);

  // on the line before the load
  lane_trap_sample(longint'(limit("before_words", 512.0)), "before the load", mean, worst, failures,
                   over_share, others);
  if (mean > tol || -mean > tol) begin
    fail($sformatf("before the load cdr.FREQ was %0.3f ppm off the line on average, not within %0.1f ppm",
                   mean, tol));
  end
  if (others != 0) fail($sformatf("%0d reads of seq.STATUS outside data mode before the load", others));
  others = 0;

  // A marginal eye has words over the trust limit, but fewer than half of them.
  if (marginal && (over_share < limit("eye_over_min", 0.05) || over_share > limit("eye_over_max", 0.5))) begin
    fail($sformatf("before the load %0.3f of the reads were over the trust limit, outside %0.2f to %0.2f, so the eye is not marginal",
                   over_share, limit("eye_over_min", 0.05), limit("eye_over_max", 0.5)));
  end

  reg_read("cdr.PHASE_LOCK", value);
  window = longint'(1) << value[3:0];
  bound = 4 * window;
  clear_irq();
  timed_write("cdr.FREQ_LOAD", cdr_freq_value(cdr_ppm + trap_ppm), load_edge);
  bound_edge = load_edge + bound;
  stop = bound_edge + hold;
  $display("edge %0d: cdr.FREQ_LOAD at %0.1f ppm, %0.1f ppm off the line at %0.1f ppm; bound %0d words (4 windows of %0d), hold %0d words",
           load_edge, cdr_ppm + trap_ppm, trap_ppm, cdr_ppm, bound, window, hold);

  // watch from the load to the end of the hold
  next_report = load_edge + window;
  while (edge_count < stop && cdr_monitor_on) begin
    if (!holding && edge_count >= bound_edge) begin
      holding = 1'b1;
      cdr_clear_counts();
      cdr_strict_from = cdr_last_word;
    end
    wait_words(longint'(limit("sample_words", 16.0)));
    reg_read("seq.STATUS", value);
    state = int'(value[3:0]);
    if (state != int'(NRX_SEQ_DATA)) begin
      others++;
      if (others <= 5) fail($sformatf("seq.STATUS.STATE reads %s %0d words after the load",
                                      scheme_state_name(state), edge_count - load_edge));
    end
    reg_read("cdr.FREQ", value);
    offset = cdr_freq_ppm(value) - cdr_ppm;
    reg_read("cdr.STATUS", value);
    window_offset += offset;
    window_failures += real'(value[23:16]);
    window_locked += int'(value[10]);
    window_over += int'(int'(value[23:16]) > trust_limit);
    window_reads++;
    if (holding) begin
      hold_failures += real'(value[23:16]);
      hold_over += int'(int'(value[23:16]) > trust_limit);
      hold_reads++;
    end
    if (edge_count >= next_report) begin
      offset = window_offset / real'(window_reads);
      if (offset > tol || -offset > tol) last_off = next_report - window;
      if (next_report - window >= bound_edge && (offset > worst_after || -offset > worst_after)) begin
        worst_after = offset < 0.0 ? -offset : offset;
      end
      $display("%0d words after the load: cdr.FREQ %0.3f ppm from the line on average, %0.1f word failures a read, %0d of %0d reads over the trust limit, %0d phase-locked, last cdr.STATUS %h",
               edge_count - load_edge, window_offset / real'(window_reads),
               window_failures / real'(window_reads), window_over, window_reads, window_locked, value);
      window_offset = 0.0;
      window_failures = 0.0;
      window_locked = 0;
      window_over = 0;
      window_reads = 0;
      next_report += window;
    end
  end

  // the part window at the end of the hold
  if (window_reads > 0) begin
    offset = window_offset / real'(window_reads);
    if (offset > tol || -offset > tol) last_off = next_report - window;
    if (offset > worst_after || -offset > worst_after) worst_after = offset < 0.0 ? -offset : offset;
    $display("%0d words after the load: cdr.FREQ %0.3f ppm from the line on average over the last %0d reads",
             edge_count - load_edge, offset, window_reads);
  end

  cdr_report("hold after the bound");
  if (last_off < 0) begin
    $display("the mean of cdr.FREQ within %0.1f ppm of the line in every window after the load", tol);
  end else begin
    $display("the last window whose mean of cdr.FREQ was more than %0.1f ppm off the line started %0d words after the load",
             tol, last_off - load_edge);
  end
  if (last_off >= bound_edge) begin
    fail($sformatf("the mean of cdr.FREQ off the line by more than %0.1f ppm in a window starting %0d words after the load, beyond the bound of %0d (at most %0.3f ppm off in a window after the bound)",
                   tol, last_off - load_edge, bound, worst_after));
  end
  if (others != 0) fail($sformatf("%0d reads of seq.STATUS outside data mode after the load", others));

  // A marginal eye makes symbol errors, for which no bound is given. The lane
  // is back on the eye centre when the mean word failures of the hold are no
  // higher than before the load, within failure_tol.
  if (marginal) begin
    hold_failures = hold_reads > 0 ? hold_failures / real'(hold_reads) : 0.0;
    $display("hold after the bound: %0.2f word failures a read over %0d reads, %0d over the trust limit, against %0.2f before the load",
             hold_failures, hold_reads, hold_over, failures);
    if (hold_reads == 0) fail("no read of cdr.STATUS in the hold");
    if (hold_failures > failures + limit("failure_tol", 1.0)) begin
      fail($sformatf("%0.2f word failures a read in the hold against %0.2f before the load, more than %0.1f higher",
                     hold_failures, failures, limit("failure_tol", 1.0)));
    end
  end
  cdr_check_tracking(!marginal);
  expect_reg("seq.STATUS", 32'h0000_001F, 32'h0000_0007, "after the hold");
  expect_reg("lane.IRQ_STATUS", 32'h0000_10A0, 32'h0, "after the hold");
  seq_report_lane("after the hold");
  lane_stop();
endtask

task automatic run_lane_test(string test, longint seed);
  case (test)
    "lane_relock": test_lane_relock(seed);
    "lane_vga_step": test_lane_vga_step(seed);
    "lane_levels": test_lane_levels(seed);
    "lane_frozen_scale": test_lane_frozen_scale(seed);
    "lane_long_run": test_lane_long_run(seed);
    "lane_trust_trap": test_lane_trust_trap(seed);
    default: $fatal(1, "unknown test %s", test);
  endcase
endtask
