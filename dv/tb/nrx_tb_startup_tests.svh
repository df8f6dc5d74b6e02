// Start-up scheme tests on the line model, included in nrx_tb.

// SCHEME FIGURES
// The loop's design gains a word per code step of error, the loop delay from
// a sampled word to the first word sampled with its correction (9 edges to
// the code, then the front-end delay, 13 words in the shipped builds), and
// the detector slope the gains are designed for
localparam real STARTUP_KP = 0.051;
localparam real STARTUP_KD = 0.20;
localparam int STARTUP_LOOP_WORDS = 10 + D;
localparam real STARTUP_SLOPE = 3470.0;
localparam int STARTUP_PRESETS = 4;
localparam int STARTUP_LOCK = -2;  // startup_poll stops at the phase lock

// First pre-cursor and main cursor of each preset, as the note's table gives
// them
function automatic int startup_preset_tap(int preset, bit main);
  case (preset)
    0: return main ? 128 : 0;
    1: return main ? 173 : -11;
    2: return main ? 294 : -48;
    default: return main ? 450 : -100;
  endcase
endfunction

// REGISTER MAP OF THE SCHEME
// The state encoding of seq.STATUS.STATE and the bits of the fields the
// scheme adds come from the register tables through the limits file
// (state_NAME, field_NAME), which the prep script writes.
function automatic int startup_state(string name);
  if (!limit_value.exists({"state_", name})) begin
    $fatal(1, "seq.STATUS.STATE has no state %s in the register tables", name);
  end
  return int'(limit_value[{"state_", name}]);
endfunction

function automatic string startup_state_name(int state);
  foreach (limit_value[key]) begin
    if (key.len() > 6 && key.substr(0, 5) == "state_" && int'(limit_value[key]) == state) begin
      return key.substr(6, key.len() - 1);
    end
  end
  return $sformatf("%0d", state);
endfunction

function automatic int startup_field_bit(string name);
  if (!limit_value.exists({"field_", name})) begin
    $fatal(1, "the register tables have no field for %s", name);
  end
  return int'(limit_value[{"field_", name}]);
endfunction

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
      $display("edge %0d: seq.STATUS.STATE reads %s", done, startup_state_name(state));
      if (startup_prev == startup_state("PHASE") && startup_lock_edge < 0 &&
          state != startup_state("FREQ") && state != startup_state("DETECT") &&
          state != startup_state("FAIL")) begin
        startup_lock_edge = done;
      end
      if (state == startup_state("PHASE")) begin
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
    if (state == startup_state("FAIL")) begin
      startup_fail_edge = done;
      return;
    end
  end
endtask

task automatic startup_report_states(longint from_edge);
  for (int s = 0; s < 16; s++) begin
    if (startup_first[s] >= 0) begin
      $display("state %s read from %0d to %0d words after edge %0d", startup_state_name(s),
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
  startup_poll(startup_state("DATA"), stop, data_edge);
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
  expect_reg("seq.STATUS", 32'h0000_001F, 32'(startup_state("DATA")), what);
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
// the acquisition bound.
task automatic test_startup_closed_eye(longint seed);
  longint      enable_edge;
  longint      lock_edge;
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
  if (startup_first[startup_state("PRESET")] < 0 ||
      startup_first[startup_state("PRESET")] > startup_first[startup_state("FREQ")]) begin
    fail("PRESET was not read before the first FREQ");
  end
  if (startup_prev != startup_state("ADAPT")) begin
    fail($sformatf("PHASE ended in %s, not ADAPT", startup_state_name(startup_prev)));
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
    $display("%s: last state read before the relock %s", what, startup_state_name(prior));
    if (prior != from_state) begin
      fail($sformatf("%s: the relock left %s, not %s", what, startup_state_name(prior),
                     startup_state_name(from_state)));
    end
  end
  expect_reg("seq.STATUS", 32'h0000_001F, 32'(startup_state("DETECT")), what);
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
  startup_loss("silence in data mode", startup_state("DATA"), -1, swap_after);
  lane_signal_back();
  if (swap_after < 0) begin
    lane_stop();
    return;
  end

  // silence in ADAPT
  startup_clear();
  startup_poll(startup_state("ADAPT"), edge_count + longint'(limit("data_bound", 40000.0)),
               adapt_edge);
  if (adapt_edge < 0) begin
    seq_report_lane("no ADAPT after the relock");
    fail("the lane did not reach ADAPT after the relock from data mode");
    lane_stop();
    return;
  end
  startup_loss("silence in ADAPT", startup_state("ADAPT"), -1, relock_after);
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
  value[startup_field_bit("gain_freeze")] = 1'b1;
  reg_write("adapt.CTRL", value);
  wait_words(8);
  for (int unsigned t = 0; t < CFG.taps; t++) begin
    read_signed($sformatf("ffe.ACTIVE[%0d]", t), 10, tap);
    if (t == CFG.pre_taps + 1) tap += 8;
    bank.push_back(tap);
    reg_write($sformatf("ffe.SHADOW[%0d]", t), 32'(tap) & 32'h3FF);
  end
  reg_read("lane.SWAP_COUNT", value);  // read to clear
  startup_loss("silence in data mode with a swap", startup_state("DATA"), swap_after, relock_after);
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
  value[startup_field_bit("gain_freeze")] = 1'b0;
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
// taken from kp.
bit     startup_gain_on = 1'b0;
longint startup_gain_first = -1;  // stream word of the first entry
real    startup_gain_offset[$];
longint startup_gain_code  [$];

always @(posedge clk) begin
  if (startup_gain_on && adc_valid === 1'b1 && current_word >= 0) begin
    real u;
    if (startup_gain_first < 0) startup_gain_first = current_word;
    u = cdr_line(cdr_instant(current_word, P / 2, code_history[D]));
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
  for (int i = 0; i < count; i++) begin
    @(negedge clk);
    #1;
    if (i == 0) start = next_stream_word;
    shift_word.push_back(next_stream_word);
    shift_ui.push_back(i % 2 == 0 ? step : 0.0);
    repeat (spacing) @(posedge clk);
  end
  repeat (D + 2) @(posedge clk);
  startup_gain_on = 1'b0;
  startup_gain_fit(start, 0, count, spacing, kp, response, step_codes, ok);
  startup_gain_fit(start, 0, count / 2, spacing, half_kp[0], unused, unused, half_ok[0]);
  startup_gain_fit(start, count / 2, count, spacing, half_kp[1], unused, unused, half_ok[1]);
  relative = kp / STARTUP_KP;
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

// LONG DATA-MODE RUN
// With every group running, run_words words of data mode. The first
// pre-cursor is tied to the main cursor by the ratio of the chosen preset,
// which is the preset whose ratio is nearest the lane's at data mode. The tie
// must hold within one LSB of the first pre-cursor in every quarter of the
// run, and the ratio c(-1)/c(0) must not move by more than one such LSB
// between the first and the last quarter. The main cursor must be the largest
// tap at every read, every slip must match a wrap of the code with its
// repeated or dropped symbol, the latency must be N and the mean of cdr.FREQ
// within the note's tolerance of the line.
task automatic test_startup_long_run(longint seed);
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
  real         best;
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
  read_signed($sformatf("ffe.ACTIVE[%0d]", CFG.pre_taps - 1), 10, pre);
  read_signed($sformatf("ffe.ACTIVE[%0d]", CFG.pre_taps), 10, main_tap);
  preset = 0;
  best = 1.0e9;
  for (int k = 0; k < STARTUP_PRESETS; k++) begin
    ratio = real'(startup_preset_tap(k, 1'b0)) / real'(startup_preset_tap(k, 1'b1));
    if ((real'(pre) / real'(main_tap) - ratio) ** 2 < best) begin
      best = (real'(pre) / real'(main_tap) - ratio) ** 2;
      preset = k;
    end
  end
  ratio = real'(startup_preset_tap(preset, 1'b0)) / real'(startup_preset_tap(preset, 1'b1));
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
  expect_reg("seq.STATUS", 32'h0000_001F, 32'(startup_state("DATA")), "after the long run");
  seq_report_lane("after the long run");
  lane_stop();
endtask

task automatic run_startup_test(string test, longint seed);
  case (test)
    "startup_enable_only": test_startup_enable_only(seed);
    "startup_closed_eye": test_startup_closed_eye(seed);
    "startup_loss": test_startup_loss(seed);
    "startup_loop_gain": test_startup_loop_gain(seed);
    "startup_long_run": test_startup_long_run(seed);
    default: $fatal(1, "unknown test %s", test);
  endcase
endtask
