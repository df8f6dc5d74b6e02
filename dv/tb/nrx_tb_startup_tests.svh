// Start-up scheme tests at the top level, included in nrx_tb.

// SCHEME REGISTER FIELDS
// States and fields of the sequencer of the start-up scheme, as the register
// map numbers them.
localparam int ST_IDLE = 0;
localparam int ST_DETECT = 1;
localparam int ST_GAIN = 2;
localparam int ST_PRESET = 3;
localparam int ST_FREQ = 4;
localparam int ST_PHASE = 5;
localparam int ST_ADAPT = 6;
localparam int ST_DATA = 7;
localparam int ST_FAIL = 8;
localparam int ST_COUNT = 9;
localparam int SEQ_PRESET_LSB = 28;  // seq.STATUS.PRESET, the chosen preset once the scan has ended
localparam int SCHEME_DATA_BOUND = 40000;  // words from the enable to data mode
localparam int SCHEME_MAIN_LIMIT = 511;
localparam int SCHEME_PRESET_WORDS = 64;
localparam int SCHEME_LEVEL[4] = '{-36, -12, 12, 36};

// Presets of the start-up model for this build's taps, from +presets=FILE:
// one preset a line, the target (x128) and then the taps
int scheme_preset_taps[4][$];
int scheme_preset_target[4];

task automatic scheme_read_presets();
  string path;
  int    fd;
  int    value;
  if (!$value$plusargs("presets=%s", path)) $fatal(1, "no +presets=FILE");
  fd = $fopen(path, "r");
  if (fd == 0) $fatal(1, "cannot open %s", path);
  for (int p = 0; p < 4; p++) begin
    if ($fscanf(fd, "%d", scheme_preset_target[p]) != 1) $fatal(1, "%s: no preset %0d", path, p);
    for (int unsigned t = 0; t < CFG.taps; t++) begin
      if ($fscanf(fd, "%d", value) != 1) $fatal(1, "%s: preset %0d has no tap %0d", path, p, t);
      scheme_preset_taps[p].push_back(value);
    end
  end
  $fclose(fd);
endtask

function automatic string scheme_state_name(int state);
  case (state)
    ST_IDLE: return "IDLE";
    ST_DETECT: return "DETECT";
    ST_GAIN: return "AGC";
    ST_PRESET: return "PRESET";
    ST_FREQ: return "FREQ";
    ST_PHASE: return "PHASE";
    ST_ADAPT: return "ADAPT";
    ST_DATA: return "DATA";
    ST_FAIL: return "FAIL";
    default: return $sformatf("state %0d", state);
  endcase
endfunction

// STATE POLLING
// Every read of seq.STATUS goes through scheme_poll, which logs each change
// of state with the preset field, keeps the first and last edge each state
// was read, and counts the returns to DETECT from a later state (relocks).
int          scheme_state = -1;
int          scheme_preset = -1;
longint      scheme_first[ST_COUNT];
longint      scheme_last[ST_COUNT];
int          scheme_relocks = 0;
int          scheme_preset_entries = 0;
longint      scheme_preset_enter = -1;  // first read of the last visit to PRESET
logic [31:0] scheme_status = '0;

task automatic scheme_poll_clear();
  scheme_state = -1;
  scheme_preset = -1;
  scheme_relocks = 0;
  scheme_preset_entries = 0;
  scheme_preset_enter = -1;
  for (int s = 0; s < ST_COUNT; s++) begin
    scheme_first[s] = -1;
    scheme_last[s]  = -1;
  end
endtask

// One read of seq.STATUS; returns the state read and its completing edge
task automatic scheme_poll(output int state, output longint done);
  logic [31:0] value;
  bit          err;
  apb_transfer(1'b0, reg_addr("seq.STATUS")[11:0], 32'h0, 4'h0, value, err, done);
  if (err) begin
    fail("a read of seq.STATUS ended with PSLVERR");
    state = -1;
    return;
  end
  scheme_status = value;
  state = int'(value[3:0]);
  if (state != scheme_state) begin
    $display("edge %0d: seq.STATUS.STATE reads %s (seq.STATUS %h, preset %0d)", done,
             scheme_state_name(state), value, value[SEQ_PRESET_LSB+:2]);
    if (state == ST_DETECT && scheme_state > ST_DETECT && scheme_state != ST_FAIL) scheme_relocks++;
    if (state == ST_PRESET) begin
      scheme_preset_entries++;
      scheme_preset_enter = done;
    end
    if (scheme_state == ST_PRESET) scheme_preset = int'(value[SEQ_PRESET_LSB+:2]);
  end
  scheme_state = state;
  if (state >= 0 && state < ST_COUNT) begin
    if (scheme_first[state] < 0) scheme_first[state] = done;
    scheme_last[state] = done;
  end
endtask

// Polls until the state reads want, FAIL or the edge stop; returns the edge of
// the first read of want, or -1
task automatic scheme_wait(int want, longint stop, output longint seen);
  int     state;
  longint done;
  seen = -1;
  while (edge_count < stop) begin
    scheme_poll(state, done);
    if (state == want) begin
      seen = done;
      return;
    end
    if (state == ST_FAIL) return;
  end
endtask

// CODE STEP AND LINE PHASE
// Every edge the interpolator code may move by at most 4 steps. Every word on
// the line adds its offset from the line's symbol centre to an unwrapped
// phase against the line. An advance of the phase by more than scheme_kick_rise UI within
// 40 words is an escape kick, because the tracking loop moves the phase
// towards its settled phase, which the tests place on the other side. A kick
// is measured from the lowest phase of the 40 words before it to its peak,
// once the phase has not risen for 16 words. The phase settles where the FFE
// output has its best eye, which on a lossy line is not the line's symbol
// centre, so a slip is a move of the phase by more than 3/4 UI from where it
// started or from the last slip.
localparam int SCHEME_HISTORY = 64;
localparam int SCHEME_KICK_SPAN = 40;

bit     scheme_code_watch = 1'b0;
int     scheme_code_faults = 0;
logic [NRX_CODE_W-1:0] scheme_code_last = '0;
bit     scheme_phase_on = 1'b0;
longint scheme_phase_from = 0;
real    scheme_kick_rise = 0.2;
real    scheme_phase = 0.0;  // unwrapped, UI
real    scheme_offset_last = 0.0;
longint scheme_phase_word = -1;
real    scheme_phase_history[SCHEME_HISTORY];
longint scheme_phase_words = 0;
int     scheme_slips = 0;
real    scheme_slip_base = 0.0;
int     scheme_kicks = 0;
longint scheme_kick_word[$];
real    scheme_kick_size[$];
longint scheme_kick_open = -1;  // first word of a kick being measured
real    scheme_kick_base = 0.0;
real    scheme_kick_peak = 0.0;
longint scheme_kick_peak_word = -1;
longint scheme_kick_rearm = 0;  // the look-back of the next kick starts after the last one
real    scheme_offset_min = 0.0;
real    scheme_offset_max = 0.0;

// The phase starts again from the offset of stream word first_word
task automatic scheme_phase_restart(longint first_word);
  scheme_phase_from = first_word;
  scheme_phase_on = 1'b1;
  scheme_phase_word = -1;
  scheme_phase_words = 0;
  scheme_phase = 0.0;
  scheme_slips = 0;
  scheme_kicks = 0;
  scheme_kick_word.delete();
  scheme_kick_size.delete();
  scheme_kick_open = -1;
  scheme_kick_rearm = 0;
  scheme_offset_min = 0.5;
  scheme_offset_max = -0.5;
endtask

always @(posedge clk) begin
  logic signed [NRX_CODE_W-1:0] step;
  step = $signed(interp_code - scheme_code_last);
  if (scheme_code_watch && (step > 4 || step < -4)) begin
    scheme_code_faults++;
    if (scheme_code_faults <= 5) begin
      fail($sformatf("the interpolator code moved by %0d steps in one word (%0d to %0d)",
                     int'(step), scheme_code_last, interp_code));
    end
  end
  scheme_code_last <= interp_code;
end

always @(posedge clk) begin
  real offset;
  real delta;
  real lowest;
  if (scheme_phase_on && adc_mode == 2 && adc_valid === 1'b1 && current_word >= scheme_phase_from) begin
    offset = cdr_offset_now();
    if (scheme_phase_word < 0 || current_word != scheme_phase_word + 1) begin
      scheme_phase = offset;
      scheme_slip_base = offset;
      scheme_phase_words = 0;
    end else begin
      delta = offset - scheme_offset_last;
      delta = delta - $floor(delta + 0.5);
      scheme_phase += delta;
      if (scheme_phase - scheme_slip_base > 0.75 || scheme_phase - scheme_slip_base < -0.75) begin
        scheme_slips++;
        scheme_slip_base += (scheme_phase > scheme_slip_base) ? 1.0 : -1.0;
      end
    end
    scheme_offset_last = offset;
    scheme_phase_word = current_word;
    if (offset < scheme_offset_min) scheme_offset_min = offset;
    if (offset > scheme_offset_max) scheme_offset_max = offset;
    scheme_phase_history[scheme_phase_words%SCHEME_HISTORY] = scheme_phase;
    scheme_phase_words++;

    if (scheme_kick_open < 0 && scheme_phase_words > SCHEME_KICK_SPAN &&
        current_word >= scheme_kick_rearm) begin
      lowest = scheme_phase;
      for (int i = 1; i <= SCHEME_KICK_SPAN; i++) begin
        if (scheme_phase_history[(scheme_phase_words-1-i)%SCHEME_HISTORY] < lowest) begin
          lowest = scheme_phase_history[(scheme_phase_words-1-i)%SCHEME_HISTORY];
        end
      end
      if (scheme_phase - lowest > scheme_kick_rise) begin
        scheme_kick_open = current_word;
        scheme_kick_base = lowest;
        scheme_kick_peak = scheme_phase;
        scheme_kick_peak_word = current_word;
        for (int i = 1; i <= SCHEME_KICK_SPAN; i++) begin
          if (scheme_phase_history[(scheme_phase_words-1-i)%SCHEME_HISTORY] == lowest) begin
            scheme_kick_open = current_word - i;
          end
        end
      end
    end else if (scheme_kick_open >= 0) begin
      if (scheme_phase > scheme_kick_peak) begin
        scheme_kick_peak = scheme_phase;
        scheme_kick_peak_word = current_word;
      end
      if (current_word >= scheme_kick_open + SCHEME_KICK_SPAN &&
          current_word >= scheme_kick_peak_word + 16) begin
        scheme_kicks++;
        scheme_kick_word.push_back(scheme_kick_open);
        scheme_kick_size.push_back(scheme_kick_peak - scheme_kick_base);
        $display("stream word %0d: the phase advanced by %0.3f UI against the line within %0d words",
                 scheme_kick_open, scheme_kick_peak - scheme_kick_base, SCHEME_KICK_SPAN);
        scheme_kick_open = -1;
        scheme_kick_rearm = current_word + SCHEME_KICK_SPAN;
      end
    end
  end
end

// ENABLE ONLY ON A LINE
// The port reset is released when slot 0 of the word on the ADC port sits
// start_phase/16 UI from its eye centre at the reset code, and seq.CTRL = 1
// follows at once. At P = 8 the case may give the signal-detect levels and a
// search step, which are written before the enable. Returns the edge of the
// enable.
task automatic scheme_enable(longint extra_cycles, output longint enable_edge);
  longint      reset_edge;
  logic [31:0] value;
  real         offset;
  int          phase16 = 0;
  cdr_load(extra_cycles);
  void'($value$plusargs("start_phase=%d", phase16));
  port_reset_assert();
  repeat (4) @(posedge clk);
  cdr_rewind();
  repeat (HISTORY + 2) @(posedge clk);
  seq_wait_start_phase(phase16);
  port_reset_release(reset_edge);
  offset = cdr_offset_now();
  $display("port reset released at edge %0d on stream word %0d: slot 0 %0.4f UI from its eye centre (start phase %0d/16 UI, %0.0f ppm)",
           port_release_edge, current_word, offset, phase16, cdr_ppm);
  wait_edge(reset_edge + 1);
  scheme_case_setup();
  scheme_poll_clear();
  scheme_code_watch = 1'b1;
  timed_write("seq.CTRL", 32'h1, enable_edge);
  $display("enable at edge %0d, stream word %0d", enable_edge, current_word);
endtask

// The writes a P = 8 case needs before the enable
task automatic scheme_case_setup();
  logic [31:0] value;
  if (limit_value.exists("set_detect_level")) begin
    value = '0;
    value[7:0] = 8'(int'(limit("set_detect_level", 16.0)));
    value[15:8] = 8'(int'(limit("set_loss_level", 8.0)));
    reg_write("agc.DETECT", value);
    reg_write("agc.TIME", 32'h0800_0040);
  end
  if (limit_value.exists("search_step")) begin
    reg_read("cdr.SEARCH", value);
    value[15:0] = 16'(int'(limit("search_step", 0.0)));
    reg_write("cdr.SEARCH", value);
  end
endtask

// Polls until data mode within the data-mode bound of the enable. The lane
// must not fail on the way.
task automatic scheme_wait_data(longint enable_edge, output longint data_edge);
  longint stop = enable_edge + longint'(limit("data_bound", real'(SCHEME_DATA_BOUND))) + 256;
  scheme_wait(ST_DATA, stop, data_edge);
  if (data_edge < 0) begin
    seq_report_lane("no data mode");
    fail($sformatf("no data mode within %0d words of the enable (%s read last, seq.STATUS %h)",
                   stop - 256 - enable_edge, scheme_state_name(scheme_state), scheme_status));
    return;
  end
  $display("data mode read %0d words after the enable, preset %0d, %0d relocks", data_edge - enable_edge,
           scheme_status[SEQ_PRESET_LSB+:2], scheme_relocks);
endtask

task automatic scheme_stop();
  scheme_phase_on = 1'b0;
  scheme_code_watch = 1'b0;
  cdr_monitor_on = 1'b0;
  adc_mode = 0;
endtask

// Polls the state for the given words and fails on any read other than DATA
task automatic scheme_hold_data(longint words, string what);
  int     state;
  longint done;
  longint stop = edge_count + words;
  int     others = 0;
  while (edge_count < stop) begin
    scheme_poll(state, done);
    if (state != ST_DATA) others++;
  end
  if (others != 0) fail($sformatf("%s: %0d reads of seq.STATUS outside data mode", what, others));
endtask

// No relock, failure or signal loss since the interrupt status was cleared
task automatic scheme_expect_quiet(string what);
  expect_reg("lane.IRQ_STATUS", 32'h0000_10A0, 32'h0, what);
  if (scheme_relocks != 0) fail($sformatf("%s: %0d relocks", what, scheme_relocks));
endtask

function automatic int scheme_main_tap();
  return int'(CFG.pre_taps);
endfunction

// ONE LEVEL OVER THE PRESET SCAN
// Enable only on the line. When the sequencer is first read in PRESET the
// stream moves on to the case's run of one level (level_run0_word), so the
// run covers the scan from its first words. The scan must score only the
// words that carry data and choose the line's preset (case preset), and the
// lane must reach data mode with the latency N from the line and the case's
// symbol error rate away from slips.
task automatic test_startup_one_level_scan(longint seed);
  longint enable_edge;
  longint preset_edge;
  longint data_edge;
  longint run_word;
  longint run_length;
  int     want;
  scheme_enable(4000, enable_edge);
  run_word = longint'(limit("level_run0_word", -1.0));
  run_length = longint'(limit("level_run0_length", 0.0));
  want = int'(limit("preset", -1.0));
  if (run_word < 0 || want < 0) $fatal(1, "the case gives no level run or no preset");

  scheme_wait(ST_PRESET, enable_edge + SCHEME_DATA_BOUND, preset_edge);
  if (preset_edge < 0) begin
    seq_report_lane("no preset scan");
    fail($sformatf("the sequencer never read PRESET within %0d words of the enable (%s read last)",
                   SCHEME_DATA_BOUND, scheme_state_name(scheme_state)));
    scheme_stop();
    return;
  end
  if (next_stream_word > run_word) $fatal(1, "the scan started after the level run of the line");
  @(negedge clk);
  next_stream_word = run_word;
  $display("edge %0d: PRESET read at edge %0d, the stream moves on to the run of %0d words of one level at word %0d",
           edge_count, preset_edge, run_length, run_word);

  scheme_wait_data(enable_edge, data_edge);
  $display("scan: PRESET entered %0d times, first read at edge %0d, the last visit read from edge %0d to %0d, the run of one level from edge %0d to about %0d",
           scheme_preset_entries, scheme_first[ST_PRESET], scheme_preset_enter, scheme_last[ST_PRESET],
           preset_edge, preset_edge + run_length);
  if (scheme_preset != want) begin
    fail($sformatf("the scan chose preset %0d after the run of one level, the line's preset is %0d",
                   scheme_preset, want));
  end
  if (data_edge < 0) begin
    scheme_stop();
    return;
  end
  if (int'(scheme_status[SEQ_PRESET_LSB+:2]) != want) begin
    fail($sformatf("seq.STATUS.PRESET reads %0d in data mode, the line's preset is %0d",
                   scheme_status[SEQ_PRESET_LSB+:2], want));
  end
  seq_line_check(longint'(limit("hold_words", 2000.0)), "after data mode", 1'b1);
  scheme_hold_data(64, "held data mode");
  seq_report_lane("data mode");
  scheme_stop();
endtask

// OUTER LEVEL IN THE GAIN STEP
// Enable only on the line, taken to the end of the gain step, where the VGA
// code has settled. The port reset then starts the lane again from code 0,
// and once the gain step has brought the code within vga_tolerance + 1 of the
// settled code the stream moves on to the case's run of the outer level. Two
// starts on the same line settle up to two codes apart. From the run to data
// mode the VGA code must not fall by more than one code and not rise beyond
// vga_tolerance above the settled code, because words of one level carry no
// amplitude information. It must end within vga_tolerance of the settled
// code, and the lane must reach data mode within the data-mode bound with the
// latency N from the line.
task automatic test_startup_gain_outer(longint seed);
  longint enable_edge;
  longint preset_edge;
  longint gain_edge;
  longint data_edge;
  longint run_word;
  longint run_length;
  longint done;
  int     settled;
  int     start_code;
  int     tolerance;
  int     low;
  int     high;
  int     state;
  scheme_enable(4000, enable_edge);
  run_word = longint'(limit("level_run0_word", -1.0));
  run_length = longint'(limit("level_run0_length", 0.0));
  tolerance = int'(limit("vga_tolerance", 1.0));
  if (run_word < 0) $fatal(1, "the case gives no level run");

  // settled code of the first start
  scheme_wait(ST_PRESET, enable_edge + SCHEME_DATA_BOUND, preset_edge);
  if (preset_edge < 0) begin
    seq_report_lane("no end of the gain step");
    fail($sformatf("the first gain step never ended (%s read last)", scheme_state_name(scheme_state)));
    scheme_stop();
    return;
  end
  settled = int'(vga_code);
  $display("first start: the gain step ended, read at edge %0d, VGA code %0d", preset_edge, settled);

  // second start, with the run as the code comes within one of it
  scheme_code_watch = 1'b0;
  port_reset(4);
  scheme_case_setup();
  scheme_poll_clear();
  scheme_code_watch = 1'b1;
  timed_write("seq.CTRL", 32'h1, enable_edge);
  $display("second start: enable at edge %0d, stream word %0d", enable_edge, current_word);
  scheme_wait(ST_GAIN, enable_edge + SCHEME_DATA_BOUND, gain_edge);
  state = ST_GAIN;
  while (gain_edge >= 0 && state == ST_GAIN && int'(vga_code) < settled - tolerance - 1) begin
    scheme_poll(state, done);
  end
  if (gain_edge < 0 || state != ST_GAIN) begin
    seq_report_lane("second gain step");
    fail($sformatf("the second gain step ended (%s read) before the VGA code came within %0d of %0d",
                   scheme_state_name(scheme_state), tolerance + 1, settled));
    scheme_stop();
    return;
  end
  if (next_stream_word > run_word) $fatal(1, "the gain step came near its code after the level run of the line");
  @(negedge clk);
  next_stream_word = run_word;
  start_code = int'(vga_code);
  $display("edge %0d: VGA code %0d in the gain step, the stream moves on to the run of %0d words of the outer level at word %0d",
           edge_count, vga_code, run_length, run_word);

  // VGA code from the run to data mode
  low  = int'(vga_code);
  high = int'(vga_code);
  data_edge = -1;
  while (data_edge < 0 && edge_count < enable_edge + SCHEME_DATA_BOUND + 256) begin
    scheme_poll(state, done);
    if (int'(vga_code) < low) low = int'(vga_code);
    if (int'(vga_code) > high) high = int'(vga_code);
    if (state == ST_DATA) data_edge = done;
    if (state == ST_FAIL) break;
  end
  $display("VGA code %0d to %0d from the run to data mode, settled code %0d, now %0d, the gain step read until edge %0d",
           low, high, settled, vga_code, scheme_last[ST_GAIN]);
  if (low < start_code - 1 || high > settled + tolerance) begin
    fail($sformatf("the VGA code ran from %0d to %0d after the run of the outer level began at %0d, the first start settled at %0d",
                   low, high, start_code, settled));
  end
  if (int'(vga_code) < settled - tolerance || int'(vga_code) > settled + tolerance) begin
    fail($sformatf("the VGA code is %0d at the end, the first start settled at %0d +-%0d", vga_code,
                   settled, tolerance));
  end
  if (data_edge < 0) begin
    seq_report_lane("no data mode");
    fail($sformatf("no data mode within %0d words of the enable (%s read last)", SCHEME_DATA_BOUND,
                   scheme_state_name(scheme_state)));
    scheme_stop();
    return;
  end
  $display("data mode read %0d words after the enable, preset %0d", data_edge - enable_edge,
           scheme_status[SEQ_PRESET_LSB+:2]);
  seq_line_check(longint'(limit("hold_words", 1000.0)), "after data mode", 1'b1);
  scheme_hold_data(64, "held data mode");
  seq_report_lane("data mode");
  scheme_stop();
endtask

// FALSE-NULL ESCAPE
// Enable only on the line. After step_after_words words of data mode the line
// takes a phase step of step_ui UI, which leaves the sampling instant late
// and near the false null half a UI from the settled phase. The escape must
// kick the phase by half a UI against the line (within kick_tolerance_ui), the
// code must never move by more than 4 steps a word, and after recover_words
// the lane must still be in data mode with no relock, the phase within
// max_offset_ui of where it settled before the step, and the case's symbol
// error rate away from slips over hold_words.
task automatic test_startup_false_null(longint seed);
  longint enable_edge;
  longint data_edge;
  longint step_word;
  real    step;
  real    tolerance;
  real    offset;
  real    start_offset;
  scheme_enable(4000, enable_edge);
  scheme_wait_data(enable_edge, data_edge);
  if (data_edge < 0) begin
    scheme_stop();
    return;
  end
  wait_words(longint'(limit("step_after_words", 1024.0)));
  clear_irq();
  scheme_relocks = 0;
  step = limit("step_ui", 0.45);
  tolerance = limit("kick_tolerance_ui", 0.1);
  scheme_kick_rise = limit("kick_rise_ui", 0.2);
  start_offset = cdr_offset_now();
  step_word = next_stream_word + 1;
  line_step(step_word, step);
  scheme_phase_restart(step_word);
  $display("phase step of %0.3f UI from stream word %0d, line offset %0.3f UI before it", step,
           step_word, start_offset);
  scheme_hold_data(longint'(limit("recover_words", 4096.0)), "after the phase step");
  offset = cdr_offset_now();
  $display("after the step: %0d kicks, %0d slips, line offset %0.3f UI, %0.3f UI before the step",
           scheme_kicks, scheme_slips, offset, start_offset);
  if (scheme_kicks == 0) begin
    fail("no escape kick after the phase step, so the kick was not measured");
  end
  foreach (scheme_kick_size[i]) begin
    if (scheme_kick_size[i] < 0.5 - tolerance || scheme_kick_size[i] > 0.5 + tolerance) begin
      fail($sformatf("the kick from stream word %0d moved the phase by %0.3f UI against the line, not half a UI",
                     scheme_kick_word[i], scheme_kick_size[i]));
    end
  end
  offset = offset - start_offset;
  offset = offset - $floor(offset + 0.5);
  if (offset > limit("max_offset_ui", 0.125) || offset < -limit("max_offset_ui", 0.125)) begin
    fail($sformatf("the phase ends %0.3f UI from where it settled before the step", offset));
  end
  seq_line_check(longint'(limit("hold_words", 2000.0)), "after the escape", 1'b1);
  cdr_check_tracking();
  scheme_expect_quiet("after the escape");
  seq_report_lane("after the escape");
  scheme_stop();
endtask

// NOISE BURST
// Enable only on the line. After burst_after_words words of data mode the
// front end adds Gaussian noise to burst_words words, with a sigma chosen
// from the active taps so that the noise alone takes burst_share of the
// slots beyond the lock error of D/4 at the FFE output. A locked lane must not
// be kicked: no advance of the phase against the line by kick_rise_ui within
// 40 words, no relock, and after the burst no symbol error away from slips.
task automatic test_startup_noise_burst(longint seed);
  longint enable_edge;
  longint data_edge;
  longint first_word;
  real    energy;
  real    sigma_y;
  real    quantile;
  int     tap;
  scheme_enable(4000, enable_edge);
  scheme_wait_data(enable_edge, data_edge);
  if (data_edge < 0) begin
    scheme_stop();
    return;
  end
  wait_words(longint'(limit("burst_after_words", 1024.0)));
  clear_irq();
  scheme_relocks = 0;

  // noise at the ADC for the share of slots beyond D/4 at the FFE output
  energy = 0.0;
  for (int unsigned t = 0; t < CFG.taps; t++) begin
    read_signed($sformatf("ffe.ACTIVE[%0d]", t), 10, tap);
    energy += real'(tap * tap);
  end
  quantile = limit("burst_quantile", 0.6745);  // two-sided share of 0.5 beyond it
  sigma_y = (real'(SCHEME_LEVEL[2] - SCHEME_LEVEL[1]) / 4.0) / quantile;
  burst_sigma_lsb = sigma_y * 256.0 / $sqrt(energy);
  scheme_kick_rise = limit("kick_rise_ui", 0.2);
  scheme_phase_restart(next_stream_word);
  wait_words(SCHEME_KICK_SPAN + 2);
  first_word = next_stream_word + 1;
  burst_first_word = first_word;
  burst_last_word = first_word + longint'(limit("burst_words", 65.0)) - 1;
  $display("noise burst on stream words %0d to %0d, sigma %0.2f LSB at the ADC for %0.2f LSB at the FFE output (tap energy %0.0f)",
           burst_first_word, burst_last_word, burst_sigma_lsb, sigma_y, energy);
  scheme_hold_data(longint'(limit("recover_words", 2048.0)), "after the noise burst");
  $display("after the burst: %0d kicks, %0d slips, line offset %0.3f to %0.3f UI, now %0.3f UI",
           scheme_kicks, scheme_slips, scheme_offset_min, scheme_offset_max, cdr_offset_now());
  if (scheme_kicks != 0) fail($sformatf("the noise burst kicked the locked lane %0d times", scheme_kicks));
  if (scheme_slips != 0) fail($sformatf("the clock recovery slipped %0d times after the burst", scheme_slips));
  seq_line_check(longint'(limit("hold_words", 2000.0)), "after the noise burst", 1'b1);
  scheme_expect_quiet("after the noise burst");
  seq_report_lane("after the noise burst");
  scheme_stop();
endtask

// SETTLE AT LOW SNR
// Enable only on a line at the SNR of the case. The adaptation step must
// settle and the lane reach data mode within the data-mode bound, then hold
// it with the case's symbol error rate away from slips.
task automatic test_startup_settle(longint seed);
  longint enable_edge;
  longint data_edge;
  scheme_enable(4000, enable_edge);
  scheme_wait_data(enable_edge, data_edge);
  if (scheme_first[ST_ADAPT] >= 0) begin
    $display("ADAPT read from edge %0d to %0d (%0d words)", scheme_first[ST_ADAPT],
             scheme_last[ST_ADAPT], scheme_last[ST_ADAPT] - scheme_first[ST_ADAPT]);
  end
  if (data_edge < 0) begin
    scheme_stop();
    return;
  end
  clear_irq();
  seq_line_check(longint'(limit("hold_words", 2000.0)), "after data mode", 1'b1);
  scheme_hold_data(64, "held data mode");
  scheme_expect_quiet("held data mode");
  seq_report_lane("data mode");
  scheme_stop();
endtask

// REPEATED CLIP ALARMS
// Enable only on the line. In data mode the front-end gain rises by
// clip_gain for clip_words words, clip_bursts times, clip_gap words apart.
// Each burst clips enough samples of a window to raise the clip alarm, and
// the VGA steps down. The main cursor is read every sample_words words and
// must stay below 511, the lane must stay in data mode with no relock, and
// at least min_alarms VGA steps down must have been seen, so that the case
// really tests the room of the main cursor.
task automatic test_startup_clip_alarm(longint seed);
  longint      enable_edge;
  longint      data_edge;
  longint      stop;
  int          main_tap;
  int          highest;
  int          downs;
  int          ups;
  int          start_code;
  int          bursts;
  logic [ 5:0] last;
  scheme_enable(4000, enable_edge);
  scheme_wait_data(enable_edge, data_edge);
  if (data_edge < 0) begin
    scheme_stop();
    return;
  end
  wait_words(longint'(limit("settle_words", 2048.0)));
  clear_irq();
  scheme_relocks = 0;
  read_signed($sformatf("ffe.ACTIVE[%0d]", scheme_main_tap()), 10, main_tap);
  highest = main_tap;
  start_code = int'(vga_code);
  $display("data mode: main cursor %0d, VGA code %0d before the clip bursts", main_tap, start_code);
  downs = 0;
  ups = 0;
  last = vga_code;
  bursts = int'(limit("clip_bursts", 8.0));
  for (int b = 0; b < bursts; b++) begin
    for (int s = 0; s < S; s++) adc_gain[s] = limit("clip_gain", 2.0);
    stop = edge_count + longint'(limit("clip_words", 128.0));
    while (edge_count < stop) begin
      @(posedge clk);
      if (vga_code < last) downs++;
      if (vga_code > last) ups++;
      last = vga_code;
    end
    for (int s = 0; s < S; s++) adc_gain[s] = 1.0;
    stop = edge_count + longint'(limit("clip_gap", 1024.0));
    while (edge_count < stop) begin
      read_signed($sformatf("ffe.ACTIVE[%0d]", scheme_main_tap()), 10, main_tap);
      if (main_tap > highest) highest = main_tap;
      if (main_tap >= SCHEME_MAIN_LIMIT) begin
        fail($sformatf("burst %0d: the main cursor reached %0d", b, main_tap));
        break;
      end
      repeat (longint'(limit("sample_words", 32.0))) begin
        @(posedge clk);
        if (vga_code < last) downs++;
        if (vga_code > last) ups++;
        last = vga_code;
      end
    end
    $display("after clip burst %0d: VGA code %0d, main cursor %0d, %0d steps down and %0d up so far", b,
             vga_code, main_tap, downs, ups);
  end
  $display("clip bursts: VGA code %0d to %0d, %0d steps down, %0d up, highest main cursor %0d", start_code,
           vga_code, downs, ups, highest);
  if (downs < int'(limit("min_alarms", 5.0))) begin
    fail($sformatf("only %0d VGA steps down from %0d clip bursts, so the room of the main cursor was not tested",
                   downs, bursts));
  end
  scheme_hold_data(64, "after the clip bursts");
  scheme_expect_quiet("after the clip bursts");
  seq_report_lane("after the clip bursts");
  scheme_stop();
endtask

// PRESET LOAD AND APB SWAP ON ONE EDGE
// On the direct word source, with clean words at the reset levels times two,
// so that preset 0 slices them exactly. In the scan the load of preset 1 is
// found by reading a tap that preset 0 holds at another value (the main
// cursor is scaled to the line at each load), and the load of preset 2 is expected
// SCHEME_PRESET_WORDS edges later. A bank that no preset holds is written to
// the shadow bank, and an APB swap is timed to act on the expected load of
// preset 2, offset by seed mod 4 minus 2 edges, so that the seeds cover the
// two edges the read leaves open and one on either side. After the edge the
// outcome of Requests that meet must hold (the preset load is taken whole
// in both banks, target and levels, the main cursor equal in both banks and
// not the written one), the scan must end on preset 0 and the
// lane must reach data mode with the marker latency N.
task automatic test_startup_swap_at_preset(longint seed);
  longint      enable_edge;
  longint      preset_edge;
  longint      seen;
  longint      done;
  longint      expected;
  longint      swap_edge;
  logic [31:0] value;
  logic [31:0] previous;
  bit          err;
  int          tap;
  int          want;
  int          main_tap = scheme_main_tap();
  int          probe_tap;
  int          active_main;
  int          state;
  longint      data_edge;
  scheme_read_presets();
  probe_tap = -1;
  for (int t = CFG.taps - 1; t >= 0; t--) begin
    if (t != main_tap && scheme_preset_taps[1][t] != scheme_preset_taps[0][t]) probe_tap = t;
  end
  if (probe_tap < 0) begin
    $fatal(1, "presets 0 and 1 differ only in the main cursor, so the load of preset 1 cannot be seen");
  end
  src_state = 31'(seed * 7919 + 1);
  src_amp = 32;
  port_reset(4);
  src_start(SRC_PRBS);
  reg_write("agc.CTRL", 32'h0400_0001);  // loop on, window 16 words
  reg_write("agc.TIME", 32'h0800_0032);  // detect time 50, loss time 2048
  reg_write("cdr.SEARCH", 32'h0020_68DB);  // dwell of 32 words
  reg_write("seq.TIMEOUT[0]", 32'h0);
  reg_write("lane.IRQ_ENABLE", 32'h1FFF);
  clear_irq();
  scheme_poll_clear();
  timed_write("seq.CTRL", 32'h1, enable_edge);
  scheme_wait(ST_PRESET, enable_edge + 20000, preset_edge);
  if (preset_edge < 0) begin
    seq_report_lane("no preset scan");
    fail($sformatf("the sequencer never read PRESET (%s read last)", scheme_state_name(scheme_state)));
    manual_data_tail();
    return;
  end

  // the load of preset 1, from a tap of the active bank
  seen = -1;
  previous = '0;
  while (seen < 0 && edge_count < preset_edge + 4 * SCHEME_PRESET_WORDS) begin
    apb_transfer(1'b0, reg_addr($sformatf("ffe.ACTIVE[%0d]", probe_tap))[11:0], 32'h0, 4'h0, value,
                 err, done);
    if (sext(value, 10) == scheme_preset_taps[1][probe_tap]) seen = done;
    else previous = value;
  end
  if (seen < 0) begin
    fail($sformatf("tap %0d of preset 1 was never read in the scan", probe_tap));
    manual_data_tail();
    return;
  end
  // read at W, so the load acted at W-2 or W-1
  expected = seen - 2 + SCHEME_PRESET_WORDS;
  $display("preset 1 read at edge %0d (tap %0d %0d before), preset 2 expected at edge %0d or %0d",
           seen, probe_tap, sext(previous, 10), expected, expected + 1);

  // a bank that no preset holds
  for (int unsigned t = 0; t < CFG.taps; t++) begin
    reg_write($sformatf("ffe.SHADOW[%0d]", t), t == main_tap ? 32'd200 : 32'h0);
  end
  swap_edge = expected - 1 + (seed % 4);
  if (edge_count > swap_edge - 3) $fatal(1, "the shadow writes ran past the swap edge");
  wait_edge(swap_edge - 3);
  timed_write("ffe.SWAP", 32'h1, done);
  $display("APB swap acts at edge %0d (expected load of preset 2 at %0d or %0d)", done + 1, expected,
           expected + 1);
  if (done + 1 != swap_edge) fail($sformatf("the swap acted at %0d, not at %0d", done + 1, swap_edge));

  // both banks, the target and the levels hold preset 2, read after the later
  // of the two edges the load can take
  wait_edge(expected + 2);
  read_signed($sformatf("ffe.ACTIVE[%0d]", main_tap), 10, active_main);
  read_signed($sformatf("ffe.SHADOW[%0d]", main_tap), 10, tap);
  if (tap != active_main || active_main == 200) begin
    fail($sformatf("main cursor reads %0d active and %0d shadow after the swap met the load of preset 2",
                   active_main, tap));
  end
  for (int unsigned t = main_tap - 1; t <= main_tap + 2; t++) begin
    if (t == main_tap) continue;
    want = scheme_preset_taps[2][t];
    read_signed($sformatf("ffe.ACTIVE[%0d]", t), 10, tap);
    if (tap != want) fail($sformatf("ACTIVE[%0d] reads %0d after the swap met the load, preset 2 holds %0d", t, tap, want));
    read_signed($sformatf("ffe.SHADOW[%0d]", t), 10, tap);
    if (tap != want) fail($sformatf("SHADOW[%0d] reads %0d after the swap met the load, preset 2 holds %0d", t, tap, want));
  end
  read_signed("levels.TARGET", 9, tap);
  if (tap != scheme_preset_target[2]) fail($sformatf("TARGET reads %0d in preset 2, the preset holds %0d", tap, scheme_preset_target[2]));
  for (int m = 0; m < 4; m++) begin
    read_signed($sformatf("levels.LEVEL[%0d]", m), 8, tap);
    if (tap != SCHEME_LEVEL[m]) fail($sformatf("LEVEL[%0d] reads %0d in the scan, expected %0d", m, tap, SCHEME_LEVEL[m]));
  end
  if (edge_count >= expected + SCHEME_PRESET_WORDS) fail("the read-back ran into the load of preset 3");

  // the scan ends on preset 0, then data mode
  scheme_wait(ST_DATA, enable_edge + 20000, data_edge);
  if (scheme_preset != 0) fail($sformatf("the scan chose preset %0d on clean words, not preset 0", scheme_preset));
  if (data_edge < 0) begin
    seq_report_lane("no data mode");
    fail($sformatf("no data mode after the scan (%s read last)", scheme_state_name(scheme_state)));
    manual_data_tail();
    return;
  end
  wait_words(2 * N);
  if (pcs_valid !== 1'b1) fail("PCS valid is low in data mode");
  seq_report_lane("data mode");
  src_mode = SRC_OFF;
  adc_mode = 0;
  wait_words(N + 4);
  check_marker_latency(seed);
  scheme_poll(state, done);
  if (state != ST_DATA) fail($sformatf("%s read after the marker, not DATA", scheme_state_name(state)));
endtask

// LONG RUN
// Enable only on the line, then run_words words of data mode with every group
// running. The clock recovery must not slip or kick, the mean of cdr.FREQ must lie within max_freq_error_ppm of the
// line, the main cursor must stay the largest tap, and no symbol may be in
// error away from slips.
task automatic test_startup_long_run(longint seed);
  longint      enable_edge;
  longint      data_edge;
  longint      run;
  longint      samples;
  logic [31:0] value;
  real         freq_sum;
  real         mean;
  real         share;
  real         ratio_first;
  real         ratio_last;
  int          lag;
  int          tap;
  int          largest;
  int          largest_index;
  int          misplaced;
  int          main_tap = scheme_main_tap();
  int          pre_value;
  int          main_value;
  scheme_enable(4000, enable_edge);
  scheme_wait_data(enable_edge, data_edge);
  if (data_edge < 0) begin
    scheme_stop();
    return;
  end
  clear_irq();
  scheme_relocks = 0;
  run = longint'(limit("run_words", 50000.0));
  lane_report_taps("start of the long run");
  scheme_kick_rise = limit("kick_rise_ui", 0.2);
  scheme_phase_restart(next_stream_word);
  cdr_clear_counts();
  cdr_strict_from = cdr_last_word;
  cdr_lag_clear();
  cdr_lag_on = 1'b1;
  samples = 0;
  freq_sum = 0.0;
  misplaced = 0;
  ratio_first = 0.0;
  ratio_last = 0.0;
  while (cdr_last_word < cdr_strict_from + run && cdr_monitor_on) begin
    wait_words(longint'(limit("sample_words", 256.0)));
    reg_read("cdr.FREQ", value);
    freq_sum += cdr_freq_ppm(value);
    samples++;
    largest = -1024;
    largest_index = -1;
    for (int unsigned t = 0; t < CFG.taps; t++) begin
      read_signed($sformatf("ffe.ACTIVE[%0d]", t), 10, tap);
      if (t == main_tap - 1) pre_value = tap;
      if (t == main_tap) main_value = tap;
      if (tap > largest) begin
        largest = tap;
        largest_index = int'(t);
      end
    end
    if (samples == 1) ratio_first = real'(pre_value) / real'(main_value);
    ratio_last = real'(pre_value) / real'(main_value);
    if (largest_index != main_tap) begin
      misplaced++;
      if (misplaced <= 5) begin
        fail($sformatf("stream word %0d: the largest tap %0d is tap %0d, not the main cursor",
                       cdr_last_word, largest, largest_index));
      end
    end
  end
  mean = samples > 0 ? freq_sum / real'(samples) : 0.0;
  cdr_report("long run");
  cdr_lag_best(lag, share);
  $display("long run: %0d samples over %0d words, mean frequency %0.3f ppm for a line at %0.1f ppm, c(-1)/c(0) %0.4f at the start and %0.4f at the end",
           samples, run, mean, cdr_ppm, ratio_first, ratio_last);
  $display("long run: %0d slips, %0d kicks, line offset %0.3f to %0.3f UI", scheme_slips,
           scheme_kicks, scheme_offset_min, scheme_offset_max);
  $display("long run: latency from the line %0d edges (N = %0d), %0.4f of the slots match at it", lag,
           N, share);
  lane_report_taps("end of the long run");
  if (lag != N) fail($sformatf("latency %0d edges from the line, expected N = %0d", lag, N));
  if (samples == 0) fail("no sample in the long run");
  if (scheme_slips != 0) fail($sformatf("the clock recovery slipped %0d times", scheme_slips));
  if (scheme_kicks != 0) fail($sformatf("%0d kicks", scheme_kicks));
  if (mean - cdr_ppm > limit("max_freq_error_ppm", 1.0) || cdr_ppm - mean > limit("max_freq_error_ppm", 1.0)) begin
    fail($sformatf("mean frequency %0.3f ppm, line %0.1f ppm", mean, cdr_ppm));
  end
  cdr_check_tracking();
  scheme_hold_data(64, "after the long run");
  scheme_expect_quiet("after the long run");
  seq_report_lane("after the long run");
  scheme_stop();
endtask

// SCHEME FIGURES
// The loop's design gains a word per code step of error, the loop delay from
// a sampled word to the first word sampled with its correction (9 edges to
// the code, then the front-end delay, 13 words in the shipped builds), and
// the detector slope the gains are designed for
localparam real STARTUP_KP = 0.051;
localparam real STARTUP_KD = 0.20;
localparam int STARTUP_LOOP_WORDS = 10 + D;
localparam real STARTUP_SLOPE = 1950.0;
localparam int STARTUP_LOCK = -2;  // startup_poll stops at the phase lock
localparam int ADAPT_FREEZE_GAIN = 3;  // adapt.CTRL.FREEZE_GAIN

// STATE POLLING
// Every read of seq.STATUS logs a change of state with its edge and keeps the
// first and last edge of each state. The phase lock is the first read of a
// later step after PHASE (a PHASE timeout returns to FREQ), and cdr.FREQ is
// read on every entry into PHASE.
longint      startup_first    [16];
longint      startup_last     [16];
longint      startup_lock_edge = -1;
longint      startup_fail_edge = -1;
int          startup_prev = -1;
logic [31:0] startup_freq_at_phase = '0;

task automatic startup_clear();
  for (int s = 0; s < 16; s++) begin
    startup_first[s] = -1;
    startup_last[s]  = -1;
  end
  startup_lock_edge = -1;
  startup_fail_edge = -1;
  startup_prev = -1;
endtask

// Polls until until_state is read (or the phase lock, for STARTUP_LOCK), the
// lane fails or the edge stop; returns the completing edge of that read, or -1
task automatic startup_poll(int until_state, longint stop, output longint seen_edge);
  logic [31:0] value;
  bit          err;
  longint      done;
  int          state;
  seen_edge = -1;
  while (edge_count < stop) begin
    apb_transfer(1'b0, reg_addr("seq.STATUS")[11:0], 32'h0, 4'h0, value, err, done);
    if (err) begin
      fail("seq.STATUS read ended with PSLVERR");
      return;
    end
    state = int'(value[3:0]);
    if (state != startup_prev) begin
      $display("edge %0d: seq.STATUS.STATE reads %s", done, scheme_state_name(state));
      if (startup_prev == ST_PHASE && startup_lock_edge < 0 &&
          state != ST_FREQ && state != ST_DETECT &&
          state != ST_FAIL) begin
        startup_lock_edge = done;
      end
      if (state == ST_PHASE) begin
        reg_read("cdr.FREQ", startup_freq_at_phase);
        $display("edge %0d: PHASE entered at %0.1f ppm (line %0.1f ppm)", edge_count,
                 cdr_freq_ppm(startup_freq_at_phase), cdr_ppm);
      end
    end
    startup_prev = state;
    if (startup_first[state] < 0) startup_first[state] = done;
    startup_last[state] = done;
    if (state == until_state || (until_state == STARTUP_LOCK && startup_lock_edge >= 0)) begin
      seen_edge = done;
      return;
    end
    if (state == ST_FAIL) begin
      startup_fail_edge = done;
      return;
    end
  end
endtask

task automatic startup_report_states(longint from_edge);
  for (int s = 0; s < 16; s++) begin
    if (startup_first[s] >= 0) begin
      $display("state %s read from %0d to %0d words after edge %0d", scheme_state_name(s),
               startup_first[s] - from_edge, startup_last[s] - from_edge, from_edge);
    end
  end
endtask

// START-UP FROM THE ENABLE
// The port reset is released at the start phase and seq.CTRL = 1 is the only
// write before the lane is in data mode.
task automatic startup_enable(longint seed, output longint enable_edge);
  seq_release_on_line(seed, 4000);
  startup_clear();
  timed_write("seq.CTRL", 32'h1, enable_edge);
  $display("enable at edge %0d, stream word %0d", enable_edge, current_word);
endtask

// Data mode within data_bound words of from_edge, with room left in the
// waveform for the hold, and the phase lock within lock_bound words of it
// when check_lock is set; returns the edge of the first read of DATA, or -1
task automatic startup_acquire(longint from_edge, string what, bit check_lock,
                               output longint data_edge);
  logic [31:0] value;
  longint      stop;
  longint      room;
  longint      lock;
  stop = from_edge + longint'(limit("data_bound", 40000.0)) + 1;
  room = edge_count + cdr_words - current_word - longint'(limit("hold_words", 3000.0)) - 64;
  if (room < stop) stop = room;
  startup_poll(ST_DATA, stop, data_edge);
  startup_report_states(from_edge);
  if (check_lock) begin
    if (startup_lock_edge < 0) begin
      fail($sformatf("%s: no phase lock to measure, PHASE never ended in a later step", what));
    end else begin
      lock = startup_lock_edge - from_edge;
      $display("%s: phase lock after %0d words (bound %0d)", what, lock,
               longint'(limit("lock_bound", 20000.0)));
      if (lock > longint'(limit("lock_bound", 20000.0))) begin
        fail($sformatf("%s: phase lock after %0d words, above %0d", what, lock,
                       longint'(limit("lock_bound", 20000.0))));
      end
    end
  end
  if (data_edge < 0) begin
    seq_report_lane($sformatf("%s, no data mode", what));
    reg_read("agc.AMPLITUDE", value);
    $display("%s, no data mode: agc.AMPLITUDE %0.2f LSB", what, real'(value[15:0]) / 256.0);
    if (startup_fail_edge >= 0) begin
      fail($sformatf("%s: the lane failed, read %0d words after edge %0d", what,
                     startup_fail_edge - from_edge, from_edge));
    end else begin
      fail($sformatf("%s: no data mode within %0d words", what, stop - from_edge));
    end
    return;
  end
  $display("%s: data mode after %0d words (bound %0d)", what, data_edge - from_edge,
           longint'(limit("data_bound", 40000.0)));
endtask

// DATA-MODE HOLD
// Symbols, slips and latency of the PCS words against the line over the
// given words of data mode, and the mean of cdr.FREQ, read every
// freq_sample_words words, against the line's offset. Errors within a few
// slots of a slip are counted apart (architecture notes, clock recovery and
// slips).
task automatic startup_hold(longint words, string what);
  logic [31:0] value;
  longint      samples;
  real         sum;
  real         mean;
  real         share;
  int          lag;
  // the demapper's data mode reaches the PCS port a few edges after the state
  for (int i = 0; i < 4 * N && pcs_valid !== 1'b1; i++) @(posedge clk);
  if (pcs_valid !== 1'b1) fail($sformatf("%s: PCS valid low %0d edges into data mode", what, 4 * N));
  cdr_clear_counts();
  cdr_strict_from = cdr_last_word;
  cdr_lag_clear();
  cdr_lag_on = 1'b1;
  samples = 0;
  sum = 0.0;
  while (cdr_last_word < cdr_strict_from + words && cdr_monitor_on) begin
    wait_words(longint'(limit("freq_sample_words", 64.0)));
    reg_read("cdr.FREQ", value);
    sum += cdr_freq_ppm(value);
    samples++;
  end
  cdr_report(what);
  cdr_lag_best(lag, share);
  mean = samples > 0 ? sum / real'(samples) : 0.0;
  $display("%s: latency from the line %0d edges (N = %0d), %0.4f of the slots of %0d PCS words match at it",
           what, lag, N, share, cdr_lag_words);
  $display("%s: mean of cdr.FREQ %0.3f ppm over %0d reads, line %0.1f ppm", what, mean, samples,
           cdr_ppm);
  if (samples == 0 || cdr_symbols == 0 || cdr_lag_words == 0) begin
    fail($sformatf("%s: no PCS word or frequency read to judge", what));
    return;
  end
  if (lag != N) fail($sformatf("%s: latency %0d edges from the line, expected N = %0d", what, lag, N));
  if (mean - cdr_ppm > limit("freq_tol_ppm", 1.0) || cdr_ppm - mean > limit("freq_tol_ppm", 1.0)) begin
    fail($sformatf("%s: mean of cdr.FREQ %0.3f ppm, line %0.1f ppm", what, mean, cdr_ppm));
  end
  cdr_check_tracking();
  expect_reg("seq.STATUS", 32'h0000_001F, 32'(ST_DATA), what);
endtask

// ENABLE ONLY
// Data mode and the phase lock within the note's bounds, then the hold.
task automatic test_startup_enable_only(longint seed);
  longint enable_edge;
  longint data_edge;
  startup_enable(seed, enable_edge);
  startup_acquire(enable_edge, "start-up", 1'b1, data_edge);
  if (data_edge >= 0) begin
    startup_hold(longint'(limit("hold_words", 3000.0)), "data mode");
    seq_report_lane("data mode");
  end
  lane_stop();
endtask

// CLOSED EYE
// On a line whose eye the reset taps leave closed (the prep checks it), the
// lane must pass PRESET before the search, the search must hand PHASE the
// grid point nearest the line's offset, and PHASE must end in ADAPT within
// the acquisition bound. The lane then goes on to data mode and the hold,
// which also gives the trace check its PCS words.
task automatic test_startup_closed_eye(longint seed);
  longint      enable_edge;
  longint      lock_edge;
  longint      data_edge;
  logic [31:0] value;
  int          step;
  int          nearest;
  int          chosen;
  startup_enable(seed, enable_edge);
  $display("inner eye at the reset taps %0.3f of the cursor", limit("reset_eye_opening", 1.0));
  if (limit("reset_eye_opening", 1.0) >= 0.0) fail("the line's eye is open at the reset taps");
  startup_poll(STARTUP_LOCK, enable_edge + longint'(limit("lock_bound", 20000.0)) + 1, lock_edge);
  startup_report_states(enable_edge);
  if (lock_edge < 0) begin
    seq_report_lane("no phase lock");
    fail($sformatf("no phase lock within %0d words of the enable",
                   longint'(limit("lock_bound", 20000.0))));
    lane_stop();
    return;
  end
  $display("phase lock after %0d words", lock_edge - enable_edge);
  if (startup_first[ST_PRESET] < 0 ||
      startup_first[ST_PRESET] > startup_first[ST_FREQ]) begin
    fail("PRESET was not read before the first FREQ");
  end
  if (startup_prev != ST_ADAPT) begin
    fail($sformatf("PHASE ended in %s, not ADAPT", scheme_state_name(startup_prev)));
  end
  reg_read("cdr.SEARCH", value);
  step = int'(value[15:0]);
  if (step == 0) begin
    fail("cdr.SEARCH.STEP reads 0, no grid to judge");
  end else begin
    nearest = int'($floor(real'($signed(cdr_freq_value(cdr_ppm)[23:0])) / real'(step) + 0.5));
    chosen = int'($floor(real'($signed(startup_freq_at_phase[23:0])) / real'(step) + 0.5));
    $display("search handed PHASE grid point %0d (%0.1f ppm), nearest to the line %0d (%0.1f ppm)",
             chosen, cdr_freq_ppm(startup_freq_at_phase), nearest, cdr_ppm);
    if (chosen != nearest) begin
      fail($sformatf("the search handed PHASE grid point %0d, the line is nearest to %0d", chosen,
                     nearest));
    end
  end
  seq_report_lane("phase lock");
  startup_acquire(enable_edge, "start-up", 1'b0, data_edge);
  if (data_edge >= 0) begin
    startup_hold(longint'(limit("hold_words", 3000.0)), "data mode");
    seq_report_lane("data mode");
  end
  lane_stop();
endtask

// LOSS OF SIGNAL
// The relock is found by the RELOCK interrupt, the only one enabled: the
// sequencer's strobe sets the status bit at the edge after the relock, and
// irq_o is seen at the next edge.
bit     startup_irq_armed = 1'b0;
longint startup_irq_edge = -1;

always @(posedge clk) begin
  if (startup_irq_armed && irq === 1'b1 && startup_irq_edge < 0) startup_irq_edge = edge_count;
end

// Silences the line and waits for the relock, which must come within the
// loss time and a margin, from the state from_state, and lead to DETECT with
// no failure and RELOCK set. Without a swap seq.STATUS is polled meanwhile,
// and its last read of the state before the relock edge gives the state the
// lane left. With swap_after at 0 or more, an APB swap is timed to act
// swap_after edges after the first silent word instead. Returns the relock
// edge less the first silent edge, or -1.
task automatic startup_loss(string what, int from_state, longint swap_after,
                            output longint relock_after);
  logic [31:0] value;
  logic [31:0] status;
  bit          err;
  longint      done;
  longint      silent_edge;
  longint      swap_edge;
  longint      stop;
  longint      read_edge   [$];
  int          read_state  [$];
  int          prior;
  reg_read("agc.TIME", value);
  clear_irq();
  // armed away from the clearing edge, where irq_o still shows the old bit
  @(negedge clk);
  startup_irq_edge = -1;
  startup_irq_armed = 1'b1;
  lane_silence(silent_edge);
  if (swap_after >= 0) begin
    wait_edge(silent_edge + swap_after - 3);
    timed_write("ffe.SWAP", 32'h1, swap_edge);
    if (swap_edge + 1 != silent_edge + swap_after) begin
      fail($sformatf("%s: the swap acted at edge %0d, not %0d", what, swap_edge + 1,
                     silent_edge + swap_after));
    end
  end
  stop = silent_edge + longint'(value[31:16]) + 1024;
  while (startup_irq_edge < 0 && edge_count < stop) begin
    if (swap_after >= 0) begin
      @(posedge clk);
    end else begin
      apb_transfer(1'b0, reg_addr("seq.STATUS")[11:0], 32'h0, 4'h0, status, err, done);
      read_edge.push_back(done);
      read_state.push_back(int'(status[3:0]));
    end
  end
  startup_irq_armed = 1'b0;
  if (startup_irq_edge < 0) begin
    fail($sformatf("%s: no relock within %0d words of the first silent word (loss time %0d)", what,
                   stop - silent_edge, value[31:16]));
    relock_after = -1;
    return;
  end
  relock_after = startup_irq_edge - 2 - silent_edge;
  $display("%s: relock at edge %0d, %0d edges after the first silent word (loss time %0d)", what,
           startup_irq_edge - 2, relock_after, value[31:16]);
  if (swap_after < 0) begin
    // a read completing at W returns the state after W-1
    prior = -1;
    foreach (read_edge[i]) if (read_edge[i] <= startup_irq_edge - 2) prior = read_state[i];
    $display("%s: last state read before the relock %s", what, scheme_state_name(prior));
    if (prior != from_state) begin
      fail($sformatf("%s: the relock left %s, not %s", what, scheme_state_name(prior),
                     scheme_state_name(from_state)));
    end
  end
  expect_reg("seq.STATUS", 32'h0000_001F, 32'(ST_DETECT), what);
  expect_reg("lane.IRQ_STATUS", 32'h0000_00A0, 32'h0000_0080, what);
endtask

// The line goes silent in data mode and, with the signal back, in the ADAPT
// step. Each must relock to DETECT, and the lane must then reach data mode
// within the note's bound from the signal's return, with the latency N and no
// symbol error away from slips. A third silence in data mode carries an APB
// swap of a changed bank on the relock edge found by the first, with every
// group frozen by software, and the whole bank must be active after it.
task automatic test_startup_loss(longint seed);
  longint      enable_edge;
  longint      data_edge;
  longint      adapt_edge;
  longint      relock_after;
  longint      swap_after;
  longint      hold;
  logic [31:0] value;
  int          bank         [$];
  int          tap;
  hold = longint'(limit("hold_words", 1000.0));
  startup_enable(seed, enable_edge);
  startup_acquire(enable_edge, "start-up", 1'b1, data_edge);
  if (data_edge < 0) begin
    lane_stop();
    return;
  end
  startup_hold(hold, "first data mode");
  reg_write("lane.IRQ_ENABLE", 32'h0000_0080);

  // silence in data mode
  startup_loss("silence in data mode", ST_DATA, -1, swap_after);
  lane_signal_back();
  if (swap_after < 0) begin
    lane_stop();
    return;
  end

  // silence in ADAPT
  startup_clear();
  startup_poll(ST_ADAPT, edge_count + longint'(limit("data_bound", 40000.0)),
               adapt_edge);
  if (adapt_edge < 0) begin
    seq_report_lane("no ADAPT after the relock");
    fail("the lane did not reach ADAPT after the relock from data mode");
    lane_stop();
    return;
  end
  startup_loss("silence in ADAPT", ST_ADAPT, -1, relock_after);
  seq_report_lane("relock from ADAPT");
  startup_clear();
  lane_signal_back();
  startup_acquire(edge_count, "after the relock from ADAPT", 1'b0, data_edge);
  if (data_edge < 0) begin
    lane_stop();
    return;
  end
  startup_hold(hold, "data mode after the relocks");

  // silence in data mode with a swap on the relock edge
  reg_read("adapt.CTRL", value);
  value[2:0] = 3'b111;
  value[ADAPT_FREEZE_GAIN] = 1'b1;
  reg_write("adapt.CTRL", value);
  wait_words(8);
  for (int unsigned t = 0; t < CFG.taps; t++) begin
    read_signed($sformatf("ffe.ACTIVE[%0d]", t), 10, tap);
    if (t == CFG.pre_taps + 1) tap += 8;
    bank.push_back(tap);
    reg_write($sformatf("ffe.SHADOW[%0d]", t), 32'(tap) & 32'h3FF);
  end
  reg_read("lane.SWAP_COUNT", value);  // read to clear
  startup_loss("silence in data mode with a swap", ST_DATA, swap_after, relock_after);
  reg_read("lane.SWAP_COUNT", value);
  if (value != 1) fail($sformatf("%0d swaps counted over the relock, expected the APB swap alone", value));
  if (relock_after != swap_after) begin
    fail($sformatf("the relock came %0d edges after the first silent word, the first %0d", relock_after,
                   swap_after));
  end
  for (int unsigned t = 0; t < CFG.taps; t++) begin
    read_signed($sformatf("ffe.ACTIVE[%0d]", t), 10, tap);
    if (tap != bank[t]) begin
      fail($sformatf("ACTIVE[%0d] reads %0d after the swap on the relock edge, shadow %0d", t, tap,
                     bank[t]));
    end
  end
  lane_report_taps("after the swap on the relock edge");
  reg_read("adapt.CTRL", value);
  value[2:0] = 3'b000;
  value[ADAPT_FREEZE_GAIN] = 1'b0;
  reg_write("adapt.CTRL", value);
  startup_clear();
  lane_signal_back();
  startup_acquire(edge_count, "after the swap relock", 1'b0, data_edge);
  if (data_edge >= 0) begin
    startup_hold(hold, "data mode after the swap relock");
    seq_report_lane("data mode after the swap relock");
  end
  lane_stop();
endtask

// LOOP GAIN
// From the phase lock on, the line is moved by gain_step_ui and back every
// gain_step_words words. The sampling offset e of each word (its middle slot,
// in code steps, from the line) and the code change dc of each word are
// averaged over the steps, aligned on the step and signed by its direction,
// which cancels the line's drift and the code's rounding. The code change is
// regressed on the offset of the word that caused it, STARTUP_LOOP_WORDS
// earlier: dc(j + L) = f - (kp + kd) e(j) + kd e(j - 1). kp is the loop's
// proportional gain a word per code step, and kp + kd its first-word
// response. The direct term is often at its limit, so the loop's gain is
// taken from kp. The offset is taken against the first word's, because a lane
// that settles near the edge of the line's UI would otherwise wrap the steps.
bit     startup_gain_on = 1'b0;
longint startup_gain_first = -1;  // stream word of the first entry
real    startup_gain_base = 0.0;  // offset of the first entry from the line's centre, UI
real    startup_gain_offset[$];
longint startup_gain_code  [$];

always @(posedge clk) begin
  if (startup_gain_on && adc_valid === 1'b1 && current_word >= 0) begin
    real u;
    u = cdr_line(cdr_instant(current_word, P / 2, code_history[D]));
    u = u - $floor(u + 0.5);
    if (startup_gain_first < 0) begin
      startup_gain_first = current_word;
      startup_gain_base = u;
    end
    u = u - startup_gain_base;
    startup_gain_offset.push_back((u - $floor(u + 0.5)) * real'(POINTS_PER_UI));
    startup_gain_code.push_back(phase_history[D]);
  end
end

// Least squares of y on (1, x0, x1)
function automatic void startup_fit(real y[$], real x0[$], real x1[$], output real b[3],
                                    output bit ok);
  real a[3][4];
  real row[3];
  real scale;
  for (int i = 0; i < 3; i++) for (int j = 0; j < 4; j++) a[i][j] = 0.0;
  foreach (y[k]) begin
    row = '{1.0, x0[k], x1[k]};
    for (int i = 0; i < 3; i++) begin
      for (int j = 0; j < 3; j++) a[i][j] += row[i] * row[j];
      a[i][3] += row[i] * y[k];
    end
  end
  b  = '{0.0, 0.0, 0.0};
  ok = 1'b0;
  for (int i = 0; i < 3; i++) begin
    if (a[i][i] == 0.0) return;
    for (int k = i + 1; k < 3; k++) begin
      scale = a[k][i] / a[i][i];
      for (int j = i; j < 4; j++) a[k][j] -= scale * a[i][j];
    end
  end
  for (int i = 2; i >= 0; i--) begin
    b[i] = a[i][3];
    for (int j = i + 1; j < 3; j++) b[i] -= a[i][j] * b[j];
    b[i] /= a[i][i];
  end
  ok = y.size() > 8;
endfunction

// kp and kp + kd from steps first to last - 1 of the train starting at
// stream word start; step_codes is the mean offset of the first words after
// a step, which must show the step
task automatic startup_gain_fit(longint start, int first, int last, int spacing, output real kp,
                                output real response, output real step_codes, output bit ok);
  real    offset[];
  real    change[];
  real    y     [$];
  real    x0    [$];
  real    x1    [$];
  real    b     [3];
  real    sign;
  longint index;
  offset = new[spacing];
  change = new[spacing];
  for (int j = 0; j < spacing; j++) begin
    offset[j] = 0.0;
    change[j] = 0.0;
  end
  for (int k = first; k < last; k++) begin
    sign = k % 2 == 0 ? 1.0 : -1.0;
    for (int j = 0; j < spacing; j++) begin
      index = start + longint'(k) * spacing + j - startup_gain_first;
      offset[j] += sign * startup_gain_offset[index] / real'(last - first);
      change[j] += sign * real'(startup_gain_code[index] - startup_gain_code[index-1]) /
          real'(last - first);
    end
  end
  step_codes = 0.0;
  for (int j = 1; j < STARTUP_LOOP_WORDS; j++) step_codes += offset[j] / real'(STARTUP_LOOP_WORDS - 1);
  for (int j = 1; j + STARTUP_LOOP_WORDS < spacing; j++) begin
    y.push_back(change[j+STARTUP_LOOP_WORDS]);
    x0.push_back(offset[j]);
    x1.push_back(offset[j-1]);
  end
  startup_fit(y, x0, x1, b, ok);
  kp = -(b[1] + b[2]);
  response = -b[1];
endtask

task automatic test_startup_loop_gain(longint seed);
  longint enable_edge;
  longint lock_edge;
  longint data_edge;
  longint start;
  real    step;
  real    origin;
  real    kp;
  real    response;
  real    step_codes;
  real    half_kp   [2];
  real    unused;
  real    relative;
  bit     ok;
  bit     half_ok   [2];
  int     count;
  int     spacing;
  startup_enable(seed, enable_edge);
  startup_poll(STARTUP_LOCK, enable_edge + longint'(limit("lock_bound", 20000.0)) + 1, lock_edge);
  if (lock_edge < 0) begin
    startup_report_states(enable_edge);
    seq_report_lane("no phase lock");
    fail($sformatf("no phase lock within %0d words of the enable, no loop gain to measure",
                   longint'(limit("lock_bound", 20000.0))));
    lane_stop();
    return;
  end
  $display("phase lock after %0d words", lock_edge - enable_edge);

  // step train from the phase lock on, in an even count of steps
  step = limit("gain_step_ui", 1.5 / 64.0);
  count = 2 * int'(limit("gain_steps", 64.0) / 2.0);
  spacing = int'(limit("gain_step_words", 128.0));
  startup_gain_offset.delete();
  startup_gain_code.delete();
  startup_gain_first = -1;
  startup_gain_on = 1'b1;
  repeat (2) @(posedge clk);
  origin = line_step_at(next_stream_word);
  for (int i = 0; i < count; i++) begin
    @(negedge clk);
    #1;
    if (i == 0) start = next_stream_word;
    line_step(next_stream_word, origin + (i % 2 == 0 ? step : 0.0));
    repeat (spacing) @(posedge clk);
  end
  repeat (D + 2) @(posedge clk);
  startup_gain_on = 1'b0;
  startup_gain_fit(start, 0, count, spacing, kp, response, step_codes, ok);
  startup_gain_fit(start, 0, count / 2, spacing, half_kp[0], unused, unused, half_ok[0]);
  startup_gain_fit(start, count / 2, count, spacing, half_kp[1], unused, unused, half_ok[1]);
  relative = kp / STARTUP_KP;
  $display("lane sampling %0.3f UI from the line's centre at the first step", startup_gain_base);
  $display("loop gain from %0d steps of %0.4f UI: mean offset %0.2f code steps before the correction, proportional gain %0.4f a word per code step (halves %0.4f and %0.4f), first-word response %0.4f",
           count, step, step_codes, kp, half_kp[0], half_kp[1], response);
  $display("loop gain %0.3f of the design's proportional gain %0.3f, a detector slope of about %0.0f a word per code step against the design's %0.0f",
           relative, STARTUP_KP, relative * STARTUP_SLOPE, STARTUP_SLOPE);
  if (!ok || !half_ok[0] || !half_ok[1] || step_codes < 0.5 * step * POINTS_PER_UI ||
      step_codes > 1.5 * step * POINTS_PER_UI || kp <= 0.0 ||
      (half_kp[0] - half_kp[1]) ** 2 > 0.25 * kp * kp) begin
    fail($sformatf("the loop gain cannot be measured: proportional gain %0.4f, halves %0.4f and %0.4f, offset %0.2f code steps for a step of %0.2f",
                   kp, half_kp[0], half_kp[1], step_codes, step * POINTS_PER_UI));
  end else if (relative < 0.5 || relative > 2.0) begin
    fail($sformatf("loop gain %0.3f of the design's, outside the loop's margin of 2 to 1", relative));
  end

  startup_acquire(enable_edge, "start-up", 1'b0, data_edge);
  if (data_edge >= 0) seq_report_lane("data mode");
  lane_stop();
endtask

// LONG DATA-MODE RUN WITH THE TIE
// With every group running, run_words words of data mode. The first
// pre-cursor is tied to the main cursor by the ratio of the chosen preset,
// which seq.STATUS.PRESET gives, with the preset taps of the model. The tie
// must hold within one LSB of the first pre-cursor in every quarter of the
// run, and the ratio c(-1)/c(0) must not move by more than one such LSB
// between the first and the last quarter. The main cursor must be the largest
// tap at every read, every slip must match a wrap of the code with its
// repeated or dropped symbol, the latency must be N and the mean of cdr.FREQ
// within the note's tolerance of the line.
task automatic test_startup_tie_run(longint seed);
  longint      enable_edge;
  longint      data_edge;
  longint      run;
  longint      start;
  logic [31:0] value;
  int          preset;
  int          pre;
  int          main_tap;
  int          tap;
  int          largest;
  int          largest_index;
  int          off_tap;
  real         ratio;
  real         freq_sum;
  real         mean;
  real         share;
  int          lag;
  real         quarter_ratio   [4];
  real         quarter_tie     [4];
  real         quarter_main    [4];
  int          quarter_samples [4];
  int          q;
  startup_enable(seed, enable_edge);
  startup_acquire(enable_edge, "start-up", 1'b1, data_edge);
  if (data_edge < 0) begin
    lane_stop();
    return;
  end
  run = longint'(limit("run_words", 200000.0));
  scheme_read_presets();
  read_signed($sformatf("ffe.ACTIVE[%0d]", CFG.pre_taps - 1), 10, pre);
  read_signed($sformatf("ffe.ACTIVE[%0d]", CFG.pre_taps), 10, main_tap);
  reg_read("seq.STATUS", value);
  preset = int'(value[SEQ_PRESET_LSB+:2]);
  ratio = real'(scheme_preset_taps[preset][CFG.pre_taps-1]) /
      real'(scheme_preset_taps[preset][CFG.pre_taps]);
  $display("data mode: first pre-cursor %0d, main cursor %0d, the ratio of preset %0d (%0.4f)", pre,
           main_tap, preset, ratio);
  lane_report_taps("start of the long run");

  cdr_clear_counts();
  cdr_strict_from = cdr_last_word;
  start = cdr_last_word;
  cdr_lag_clear();
  cdr_lag_on = 1'b1;
  freq_sum = 0.0;
  off_tap = 0;
  for (int i = 0; i < 4; i++) begin
    quarter_ratio[i] = 0.0;
    quarter_tie[i] = 0.0;
    quarter_main[i] = 0.0;
    quarter_samples[i] = 0;
  end
  while (cdr_last_word < start + run && cdr_monitor_on) begin
    wait_words(longint'(limit("sample_words", 256.0)));
    q = int'(4 * (cdr_last_word - start) / run);
    if (q > 3) q = 3;
    reg_read("cdr.FREQ", value);
    freq_sum += cdr_freq_ppm(value);
    largest = -1;
    largest_index = -1;
    for (int unsigned t = 0; t < CFG.taps; t++) begin
      read_signed($sformatf("ffe.ACTIVE[%0d]", t), 10, tap);
      if (t == CFG.pre_taps - 1) pre = tap;
      if (t == CFG.pre_taps) main_tap = tap;
      if ((tap < 0 ? -tap : tap) > largest) begin
        largest = tap < 0 ? -tap : tap;
        largest_index = int'(t);
      end
    end
    if (largest_index != int'(CFG.pre_taps)) begin
      off_tap++;
      if (off_tap <= 5) begin
        fail($sformatf("stream word %0d: the largest tap is tap %0d (%0d), not the main cursor",
                       cdr_last_word, largest_index, largest));
      end
    end
    quarter_ratio[q] += real'(pre) / real'(main_tap);
    quarter_tie[q] += real'(pre) - ratio * real'(main_tap);
    quarter_main[q] += real'(main_tap);
    quarter_samples[q]++;
  end
  cdr_report("long run");
  cdr_lag_best(lag, share);
  lane_report_taps("end of the long run");
  for (int i = 0; i < 4; i++) begin
    if (quarter_samples[i] == 0) begin
      fail($sformatf("no tap read in quarter %0d of the run", i));
      lane_stop();
      return;
    end
    quarter_ratio[i] /= real'(quarter_samples[i]);
    quarter_tie[i] /= real'(quarter_samples[i]);
    quarter_main[i] /= real'(quarter_samples[i]);
    $display("quarter %0d: mean c(-1)/c(0) %0.5f, tie residual %0.3f LSB, main cursor %0.1f, %0d reads",
             i, quarter_ratio[i], quarter_tie[i], quarter_main[i], quarter_samples[i]);
    if (quarter_tie[i] > 1.0 || quarter_tie[i] < -1.0) begin
      fail($sformatf("quarter %0d: the first pre-cursor is %0.3f LSB off the tie of preset %0d", i,
                     quarter_tie[i], preset));
    end
  end
  mean = freq_sum / real'(quarter_samples[0] + quarter_samples[1] + quarter_samples[2] +
                          quarter_samples[3]);
  $display("long run: drift of c(-1)/c(0) %0.5f, one LSB of the first pre-cursor %0.5f",
           quarter_ratio[3] - quarter_ratio[0], 1.0 / quarter_main[3]);
  $display("long run: %0d words, mean of cdr.FREQ %0.3f ppm for a line at %0.1f ppm, latency %0d edges (N = %0d, %0.4f of the slots match), %0d reads with the main cursor off its tap",
           cdr_last_word - start, mean, cdr_ppm, lag, N, share, off_tap);
  if ((quarter_ratio[3] - quarter_ratio[0]) ** 2 > 1.0 / (quarter_main[3] * quarter_main[3])) begin
    fail($sformatf("c(-1)/c(0) drifted by %0.5f", quarter_ratio[3] - quarter_ratio[0]));
  end
  if (cdr_last_word < start + run) fail($sformatf("the run ended after %0d words", cdr_last_word - start));
  if (lag != N) fail($sformatf("latency %0d edges from the line, expected N = %0d", lag, N));
  if (mean - cdr_ppm > limit("freq_tol_ppm", 1.0) || cdr_ppm - mean > limit("freq_tol_ppm", 1.0)) begin
    fail($sformatf("mean of cdr.FREQ %0.3f ppm, line %0.1f ppm", mean, cdr_ppm));
  end
  if (cdr_slip_mismatches != 0) fail($sformatf("%0d slip mismatches", cdr_slip_mismatches));
  if (cdr_unflagged != 0) fail($sformatf("%0d lost or repeated symbols with no slip", cdr_unflagged));
  if (cdr_spurious != 0) fail($sformatf("%0d slips with no lost or repeated symbol", cdr_spurious));
  if (cdr_other_steps != 0) fail($sformatf("%0d symbol steps beyond one symbol", cdr_other_steps));
  if (cdr_wrap_symbol_mismatches != 0) begin
    fail($sformatf("%0d wraps without their repeat or drop", cdr_wrap_symbol_mismatches));
  end
  if (cdr_invalid_words != 0) fail($sformatf("%0d PCS words not valid", cdr_invalid_words));
  expect_reg("seq.STATUS", 32'h0000_001F, 32'(ST_DATA), "after the long run");
  seq_report_lane("after the long run");
  lane_stop();
endtask

task automatic run_startup_test(string test, longint seed);
  case (test)
    "startup_one_level_scan": test_startup_one_level_scan(seed);
    "startup_gain_outer": test_startup_gain_outer(seed);
    "startup_false_null": test_startup_false_null(seed);
    "startup_noise_burst": test_startup_noise_burst(seed);
    "startup_settle": test_startup_settle(seed);
    "startup_clip_alarm": test_startup_clip_alarm(seed);
    "startup_swap_at_preset": test_startup_swap_at_preset(seed);
    "startup_long_run": test_startup_long_run(seed);
    "startup_enable_only": test_startup_enable_only(seed);
    "startup_closed_eye": test_startup_closed_eye(seed);
    "startup_loss": test_startup_loss(seed);
    "startup_loop_gain": test_startup_loop_gain(seed);
    "startup_tie_run": test_startup_tie_run(seed);
    default: $fatal(1, "unknown test %s", test);
  endcase
endtask
