// Clock-recovery tests at the top level, included in nrx_tb.

// LINE MODEL
// Every stream word keeps the wrapped code that sampled it. Slot m of word n
// is sampled at receiver time n P + m + code/64 + skew UI, and the line time
// of that instant (channel ppm, phase steps, jitter) falls in the eye of one
// transmitted symbol. The line events come from the limits file written with
// the waveform.
localparam int unsigned CDR_DEPTH = 256;
localparam int unsigned CDR_SPAN = 64;  // slots either side of a slip in the error histogram
localparam real CDR_BAUD = 53.125e9;
localparam real CDR_PI = 3.14159265358979;

logic   [NRX_CODE_W-1:0] cdr_word_code          [CDR_DEPTH];
longint                  cdr_words = 0;
real                     cdr_ppm = 0.0;
int                      cdr_steps = 0;
real                     cdr_step_ui            [        8];
real                     cdr_step_amount        [        8];
real                     cdr_jitter_start = 0.0;
real                     cdr_jitter_pp = 0.0;
real                     cdr_jitter_freq = 0.0;

function automatic real cdr_line(real x);
  real u;
  u = x * (1.0 + cdr_ppm * 1.0e-6);
  for (int i = 0; i < cdr_steps; i++) begin
    if (x >= cdr_step_ui[i]) u += cdr_step_amount[i];
  end
  if (cdr_jitter_pp != 0.0 && x >= cdr_jitter_start) begin
    u += 0.5 * cdr_jitter_pp *
        $sin(2.0 * CDR_PI * cdr_jitter_freq * (x - cdr_jitter_start) / CDR_BAUD);
  end
  return u;
endfunction

// Sampling instant of slot m of a stream word, in receiver UI
function automatic real cdr_instant(longint word, int m, logic [NRX_CODE_W-1:0] code);
  return real'(word * P + m) + line_step_at(word) + real'(code) / POINTS_PER_UI + adc_skew_ui[m%S];
endfunction

function automatic longint cdr_symbol_at(longint word, int m, logic [NRX_CODE_W-1:0] code);
  return longint'($floor(cdr_line(cdr_instant(word, m, code)) + 0.5));
endfunction

// Offset of slot 0 of the word on the ADC port from its eye centre, in UI,
// positive when late
function automatic real cdr_offset_now();
  real u;
  u = cdr_line(cdr_instant(current_word, 0, code_history[D]));
  return u - $floor(u + 0.5);
endfunction

// +1 for a carry, -1 for a borrow and 0 for none between the codes of two
// consecutive words, taking the step the short way round
function automatic int cdr_wrap_of(logic [NRX_CODE_W-1:0] old_code,
                                   logic [NRX_CODE_W-1:0] new_code);
  int step;
  step = int'($signed(NRX_CODE_W'(new_code - old_code)));
  if (int'(old_code) + step > 63) return 1;
  if (int'(old_code) + step < 0) return -1;
  return 0;
endfunction

// PCS MONITOR
bit cdr_monitor_on = 1'b0;
bit cdr_strict = 1'b0;  // slips, symbols and continuity are failures
longint cdr_strict_from = 0;  // first stream word under the strict checks
int cdr_window = 4;  // slots either side of a slip whose errors are counted apart
longint cdr_last_word = -1;  // source word of the last PCS word seen
int cdr_word_errors[CDR_DEPTH];
longint cdr_prev_symbol = 0;
longint cdr_prev_slot = -2;
logic [P-1:0] cdr_prev_error_map = '0;
longint cdr_wraps = 0;  // wraps applied by the interpolator
longint cdr_carries = 0;
longint cdr_slips_seen = 0;
longint cdr_slips_repeat = 0;
longint cdr_slip_mismatches = 0;  // slip flag or direction against the wrap
longint cdr_repeats = 0;  // symbols sampled twice
longint cdr_drops = 0;  // symbols never sampled
longint cdr_other_steps = 0;  // symbol steps other than 0, 1 and 2
longint cdr_unflagged = 0;  // lost or repeated symbols with no slip of that direction
longint cdr_spurious = 0;  // slips with no lost or repeated symbol of that direction
longint cdr_wrap_symbol_mismatches = 0;  // carry not a repeat, or borrow not a drop
longint cdr_invalid_words = 0;
longint cdr_symbols = 0;
longint cdr_symbol_errors = 0;
longint cdr_window_errors = 0;
longint cdr_bit_errors = 0;
longint cdr_slip_histogram[2*CDR_SPAN];  // errors by slot offset from a slip
int cdr_errors_shown = 0;
bit cdr_list_away = 1'b0;  // list the errors away from slips
int cdr_away_shown = 0;
longint cdr_prev_word = -1;
bit cdr_prev_boundary = 1'b0;
logic [2*P-1:0] cdr_prev_data = '0;

task automatic cdr_clear_counts();
  cdr_wraps = 0;
  cdr_carries = 0;
  cdr_slips_seen = 0;
  cdr_slips_repeat = 0;
  cdr_slip_mismatches = 0;
  cdr_repeats = 0;
  cdr_drops = 0;
  cdr_other_steps = 0;
  cdr_unflagged = 0;
  cdr_spurious = 0;
  cdr_wrap_symbol_mismatches = 0;
  cdr_invalid_words = 0;
  cdr_symbols = 0;
  cdr_symbol_errors = 0;
  cdr_window_errors = 0;
  cdr_bit_errors = 0;
  cdr_away_shown = 0;
  for (int i = 0; i < 2 * CDR_SPAN; i++) cdr_slip_histogram[i] = 0;
endtask

function automatic void cdr_show_away(longint word, int m, logic [NRX_CODE_W-1:0] code, logic [1:0] got);
  real    u;
  longint symbol;
  int     level;
  u = cdr_line(cdr_instant(word, m, code));
  symbol = longint'($floor(u + 0.5));
  level = 2 * int'(symbols.level(symbol)) - 3;
  $display("symbol error away from slips: stream word %0d slot %0d (line symbol %0d), level %0d, phase %0.3f UI, code %0d, PCS %b, line %b",
           word, m, symbol, level, u - real'(symbol), code, got, bits_of_gray(symbols.level(symbol)));
endfunction

// One PCS word against the line. The symbol a slot carries comes from its
// sampling instant. The slips alone say which symbol follows the last one
// (the next, the same one for a repeat, one further for a drop), and any
// difference from the sampled symbol is an unflagged or a spurious slip.
task automatic cdr_check_pcs();
  longint                  word;
  logic   [NRX_CODE_W-1:0] code;
  int                      wrap;
  bit                      counted;
  bit                      strict;
  bit                      slip;
  bit                      boundary;
  longint                  slot;
  longint                  symbol;
  longint                  expected;
  longint                  step;
  int                      errors;
  logic   [         P-1:0] error_map;
  logic   [           1:0] got;
  logic   [           1:0] want;

  word = adc_word_at_edge[(edge_count-1-N)%LOG_DEPTH];
  if (word < 0) return;
  code = cdr_word_code[word%CDR_DEPTH];
  wrap = (word > 0) ? cdr_wrap_of(cdr_word_code[(word-1)%CDR_DEPTH], code) : 0;
  counted = word > cdr_strict_from;
  strict = cdr_strict && counted;
  slip = pcs_slip === 1'b1;

  // Slip indication against the wrap the interpolator applied
  if (counted) begin
    if (wrap != 0) cdr_wraps++;
    if (wrap > 0) cdr_carries++;
    if (slip) cdr_slips_seen++;
    if (slip && pcs_slip_repeat === 1'b1) cdr_slips_repeat++;
    if (slip != (wrap != 0) || (slip && pcs_slip_repeat !== (wrap > 0))) begin
      cdr_slip_mismatches++;
      if (strict && cdr_slip_mismatches <= 10) begin
        fail($sformatf(
             "PCS word of stream word %0d: slip %b repeat %b, the interpolator applied %s",
             word,
             pcs_slip,
             pcs_slip_repeat,
             wrap > 0 ? "a carry" : (wrap < 0 ? "a borrow" : "no wrap")
             ));
      end
    end
  end

  if (pcs_valid !== 1'b1) begin
    if (counted) cdr_invalid_words++;
    if (strict) fail($sformatf("PCS word of stream word %0d not valid", word));
    cdr_prev_slot = -2;
    cdr_prev_error_map = '0;
    cdr_word_errors[word%CDR_DEPTH] = P;
    cdr_last_word = word;
    return;
  end

  // Symbols against the ones the slips place them on
  errors = 0;
  error_map = '0;
  boundary = slip || wrap != 0;
  for (int m = 0; m < P; m++) begin
    slot   = word * P + m;
    symbol = cdr_symbol_at(word, m, code);
    if (symbol < 0 || symbol >= symbols.count()) begin
      cdr_prev_slot = -2;
      continue;
    end
    if (cdr_prev_slot == slot - 1 && counted) begin
      step = symbol - cdr_prev_symbol;
      expected = cdr_prev_symbol + 1;
      if (m == 0 && slip)
        expected = (pcs_slip_repeat === 1'b1) ? cdr_prev_symbol : cdr_prev_symbol + 2;
      if (step == 0) cdr_repeats++;
      else if (step == 2) cdr_drops++;
      else if (step != 1) cdr_other_steps++;
      if (step != 1 && m == 0) boundary = 1'b1;
      if (m == 0 && wrap != 0 && step != ((wrap > 0) ? 0 : 2)) cdr_wrap_symbol_mismatches++;
      if (symbol != expected) begin
        if (m == 0 && slip) cdr_spurious++;
        if (step != 1) cdr_unflagged++;
        if (strict && cdr_unflagged + cdr_spurious <= 10) begin
          fail($sformatf(
               "stream slot %0d: sampled symbol %0d after %0d, the slips place symbol %0d",
               slot,
               symbol,
               cdr_prev_symbol,
               expected
               ));
        end
      end
    end
    cdr_prev_symbol = symbol;
    cdr_prev_slot = slot;
    got = pcs_data[2*m+:2];
    want = bits_of_gray(symbols.level(symbol));
    if (counted) cdr_symbols++;
    if (got !== want) begin
      errors++;
      error_map[m] = 1'b1;
      if (counted) begin
        cdr_symbol_errors++;
        cdr_bit_errors += $countones(got ^ want);
      end
      if (strict && cdr_errors_shown < 10) begin
        cdr_errors_shown++;
        $display("symbol error: stream word %0d slot %0d (line symbol %0d), PCS %b, line %b%s",
                 word, m, symbol, got, want, boundary ? ", slip word" : "");
      end
    end
  end

  // Errors next to a slip, on both sides of slot 0, and the previous word's
  // errors away from them listed with the line level and sampling phase
  if (counted) begin
    for (int m = 0; m < P; m++) begin
      if (cdr_list_away && cdr_prev_error_map[m] && !(cdr_prev_boundary && m < cdr_window)
          && !(boundary && m >= P - cdr_window) && cdr_away_shown < 40) begin
        cdr_away_shown++;
        cdr_show_away(cdr_prev_word, m, cdr_word_code[cdr_prev_word%CDR_DEPTH], cdr_prev_data[2*m+:2]);
      end
    end
    for (int m = 0; m < P; m++) begin
      if (error_map[m] && boundary && m < cdr_window) cdr_window_errors++;
      if (cdr_prev_error_map[m] && boundary && m >= P - cdr_window) cdr_window_errors++;
      if (error_map[m] && boundary && m < CDR_SPAN) cdr_slip_histogram[CDR_SPAN+m]++;
      if (cdr_prev_error_map[m] && boundary && m >= P - CDR_SPAN) begin
        cdr_slip_histogram[CDR_SPAN+m-P]++;
      end
    end
  end
  cdr_prev_error_map = error_map;
  cdr_prev_word = word;
  cdr_prev_boundary = boundary;
  cdr_prev_data = pcs_data;
  cdr_word_errors[word%CDR_DEPTH] = errors;
  cdr_last_word = word;
endtask

// LATENCY FROM THE LINE
// The random data serves as the marker: each valid PCS word is compared with
// the stream words registered CDR_LAG_LOW to CDR_LAG_LOW + CDR_LAGS - 1 edges
// before it, and the lag whose slots match the line best is the latency.
localparam int CDR_LAG_LOW = 2;
localparam int CDR_LAGS = 2 * N;

bit     cdr_lag_on = 1'b0;
longint cdr_lag_words = 0;
longint cdr_lag_matches[CDR_LAGS];

task automatic cdr_lag_clear();
  cdr_lag_words = 0;
  for (int i = 0; i < CDR_LAGS; i++) cdr_lag_matches[i] = 0;
endtask

task automatic cdr_lag_scan();
  longint                  word;
  logic   [NRX_CODE_W-1:0] code;
  longint                  symbol;
  if (pcs_valid !== 1'b1) return;
  cdr_lag_words++;
  if (cdr_lag_words >= 64) cdr_lag_on = 1'b0;
  for (int i = 0; i < CDR_LAGS; i++) begin
    word = adc_word_at_edge[(edge_count-1-CDR_LAG_LOW-i)%LOG_DEPTH];
    if (word < 0) continue;
    code = cdr_word_code[word%CDR_DEPTH];
    for (int m = 0; m < P; m++) begin
      symbol = cdr_symbol_at(word, m, code);
      if (symbol < 0 || symbol >= symbols.count()) continue;
      if (pcs_data[2*m+:2] === bits_of_gray(symbols.level(symbol))) cdr_lag_matches[i]++;
    end
  end
endtask

// The lag with the most matching slots, and its share of the slots
task automatic cdr_lag_best(output int lag, output real share);
  int best = 0;
  for (int i = 1; i < CDR_LAGS; i++) begin
    if (cdr_lag_matches[i] > cdr_lag_matches[best]) best = i;
  end
  lag = CDR_LAG_LOW + best;
  share = cdr_lag_words == 0 ? 0.0 : real'(cdr_lag_matches[best]) / real'(cdr_lag_words * P);
endtask

always @(posedge clk) begin
  if (adc_valid === 1'b1 && current_word >= 0) begin
    cdr_word_code[current_word%CDR_DEPTH] <= code_history[D];
  end
  if (cdr_monitor_on) begin
    if (cdr_lag_on) cdr_lag_scan();
    cdr_check_pcs();
    if (adc_mode == 2 && next_stream_word >= cdr_words) begin
      fail($sformatf("the test ran past the %0d words of the waveform", cdr_words));
      adc_mode = 0;
      cdr_monitor_on = 1'b0;
    end
  end
end

// PHASE TRACE
// With +phase_trace=FILE every word on the ADC port writes its stream index,
// the code that sampled it, its offset from the eye centre and the injected
// jitter, for the loop's measured transfer.
int cdr_trace_fd = 0;

// TRACKING ERROR
// Between cdr_fit_from and cdr_fit_to every word adds its offset times the
// sine and cosine of the jitter phase, which gives the tracking error at the
// jitter frequency over whole periods.
longint cdr_fit_from = -1;
longint cdr_fit_to = -1;
longint cdr_fit_words = 0;
real cdr_fit_sin = 0.0;
real cdr_fit_cos = 0.0;
real cdr_fit_sum = 0.0;
real cdr_fit_min = 0.0;
real cdr_fit_max = 0.0;

always @(posedge clk) begin
  if (cdr_monitor_on && adc_valid === 1'b1 && current_word >= 0) begin
    real jitter;
    real x;
    real angle;
    real offset;
    x = real'(current_word * P);
    angle = 2.0 * CDR_PI * cdr_jitter_freq * (x - cdr_jitter_start) / CDR_BAUD;
    jitter = 0.0;
    if (cdr_jitter_pp != 0.0 && x >= cdr_jitter_start) jitter = 0.5 * cdr_jitter_pp * $sin(angle);
    offset = cdr_offset_now();
    if (cdr_trace_fd != 0) begin
      $fdisplay(cdr_trace_fd, "%0d %0d %0.5f %0.5f", current_word, code_history[D], offset, jitter);
    end
    if (current_word >= cdr_fit_from && current_word < cdr_fit_to) begin
      if (cdr_fit_words == 0 || offset < cdr_fit_min) cdr_fit_min = offset;
      if (cdr_fit_words == 0 || offset > cdr_fit_max) cdr_fit_max = offset;
      cdr_fit_words++;
      cdr_fit_sin += offset * $sin(angle);
      cdr_fit_cos += offset * $cos(angle);
      cdr_fit_sum += offset;
    end
  end
end

// SET-UP AND LOOP CONTROL
// The loop gains follow the level spacing s as a sequencer sets them:
// (16 + trim) x 2^-kp = 7.5 x (48 / s)^2, with ki = kp + 5 and a lead of 2 in
// both settings.
int cdr_kp = 2;
int cdr_trim = 1;
int cdr_lead = 2;

function automatic void cdr_set_gains(real spacing);
  real target;
  int  factor;
  target = 7.5 * (48.0 / spacing) * (48.0 / spacing);
  cdr_kp = 0;
  while (target * real'(1 << cdr_kp) < 15.5 && cdr_kp < 10) cdr_kp++;
  factor = int'($floor(target * real'(1 << cdr_kp) + 0.5));
  if (factor > 31) factor = 31;
  if (factor < 16) factor = 16;
  cdr_trim = factor - 16;
endfunction

function automatic logic [31:0] cdr_ctrl(bit manual, bit fast, bit integral, bit search,
                                         logic [5:0] code);
  logic [31:0] value;
  value = '0;
  value[19:16] = 4'(cdr_kp);
  value[23:20] = 4'(cdr_kp + 5);
  value[27:24] = 4'(cdr_kp);
  value[31:28] = 4'(cdr_kp + 5);
  value[0] = manual;
  value[2] = fast;
  value[3] = integral;
  value[4] = search;
  value[13:8] = code;
  return value;
endfunction

// DENSITY with the trim and leads of the gain setting and the given lock error
function automatic logic [31:0] cdr_density(logic [7:0] lock_error);
  logic [31:0] value;
  value = regs[find_reg(regs, "cdr.DENSITY")].reset;
  value[15:8] = lock_error;
  value[19:16] = 4'(cdr_trim);
  value[21:20] = 2'(cdr_lead);
  value[23:22] = 2'(cdr_lead);
  return value;
endfunction

// A fast line (positive ppm) needs an earlier instant every word, so the
// code falls.
function automatic logic [31:0] cdr_freq_value(real ppm);
  real steps;
  real limit;
  limit = $floor(300.0e-6 * P * POINTS_PER_UI * 65536.0);
  steps = -ppm * 1.0e-6 * P * POINTS_PER_UI * 65536.0;
  if (steps > limit) steps = limit;
  if (steps < -limit) steps = -limit;
  return 32'(longint'($floor(steps + 0.5))) & 32'h00FF_FFFF;
endfunction

// Line offset in ppm that a frequency register value tracks
function automatic real cdr_freq_ppm(logic [31:0] value);
  return -real'($signed(value[23:0])) / (P * POINTS_PER_UI * 65536.0e-6);
endfunction

// Loads the waveform, the symbols and the limits of the line
task automatic cdr_load(longint extra_cycles);
  string path;
  if (!$value$plusargs("wave=%s", path)) $fatal(1, "no +wave=FILE");
  wave = new(path, counts_per_lsb);
  if (!$value$plusargs("symbols=%s", path)) $fatal(1, "no +symbols=FILE");
  symbols = new(path);
  if (!$value$plusargs("limits=%s", path)) $fatal(1, "no +limits=FILE");
  read_limits(path);
  cdr_words = longint'(limit("words", 0.0));
  cdr_ppm   = limit("ppm", 0.0);
  cdr_steps = int'(limit("steps", 0.0));
  for (int i = 0; i < cdr_steps; i++) begin
    cdr_step_ui[i] = limit($sformatf("step%0d_ui", i), 0.0);
    cdr_step_amount[i] = limit($sformatf("step%0d_amount", i), 0.0);
  end
  cdr_jitter_pp = limit("jitter_ui_pp", 0.0);
  cdr_jitter_freq = limit("jitter_freq_hz", 0.0);
  cdr_jitter_start = limit("jitter_start_ui", 0.0);
  cdr_window = int'(limit("slip_window", 4.0));
  if ($value$plusargs("phase_trace=%s", path)) cdr_trace_fd = $fopen(path, "w");
  max_cycles = cdr_words + extra_cycles;
endtask

// Loads the line, sets the lane up with the code held, and starts the stream
// at word 0
task automatic cdr_start(longint extra_cycles);
  string path;
  cdr_load(extra_cycles);
  port_reset(4);
  if (!$value$plusargs("setup=%s", path)) $fatal(1, "no +setup=FILE");
  run_setup_file(path);
  cdr_set_gains(limit("level_spacing", 64.0));
  // the loop study overrides the rule with plusargs
  void'($value$plusargs("cdr_trim=%d", cdr_trim));
  void'($value$plusargs("cdr_kp=%d", cdr_kp));
  void'($value$plusargs("cdr_lead=%d", cdr_lead));
  $display("loop gains for a level spacing of %0d: trim %0d, kp %0d, ki %0d, lead %0d",
           int'(limit("level_spacing", 64.0)), cdr_trim, cdr_kp, cdr_kp + 5, cdr_lead);
  // the lock error of a quarter of the level spacing, which the tracking kick
  // counts failures against
  reg_write("cdr.DENSITY", cdr_density(8'(int'(limit("level_spacing", 64.0)) / 4)));
  reg_write("cdr.CTRL", cdr_ctrl(1'b1, 1'b1, 1'b0, 1'b0, 6'd0));
  repeat (16) @(posedge clk);
  cdr_rewind();
endtask

// Restarts the stream at word 0 with the code held, so that one waveform
// serves several acquisitions
task automatic cdr_rewind();
  @(posedge clk);
  cdr_monitor_on = 1'b0;
  resync_code();
  for (int i = 0; i < CDR_DEPTH; i++) cdr_word_code[i] = interp_code;
  cdr_prev_slot = -2;
  cdr_prev_error_map = '0;
  cdr_last_word = -1;
  next_stream_word = 0;
  adc_mode = 2;
  cdr_monitor_on = 1'b1;
endtask

task automatic cdr_wait_word(longint word);
  while (cdr_last_word < word && cdr_monitor_on) @(posedge clk);
endtask

task automatic cdr_report(string label);
  string histogram;
  $display(
      "%s: words %0d, symbols %0d, symbol errors %0d (%0d within %0d slots of a slip), bit errors %0d, invalid words %0d",
      label, cdr_symbols / P, cdr_symbols, cdr_symbol_errors, cdr_window_errors, cdr_window,
      cdr_bit_errors, cdr_invalid_words);
  $display("%s: wraps applied %0d (%0d carries), slips seen %0d (%0d repeat), slip mismatches %0d",
           label, cdr_wraps, cdr_carries, cdr_slips_seen, cdr_slips_repeat, cdr_slip_mismatches);
  $display(
      "%s: repeated symbols %0d, dropped symbols %0d, other steps %0d, unflagged %0d, spurious slips %0d, wraps not matching their symbol step %0d",
      label, cdr_repeats, cdr_drops, cdr_other_steps, cdr_unflagged, cdr_spurious,
      cdr_wrap_symbol_mismatches);
  histogram = "";
  for (int i = 0; i < 2 * CDR_SPAN; i++) begin
    if (cdr_slip_histogram[i] != 0) begin
      histogram = {histogram, $sformatf(" %0d:%0d", i - int'(CDR_SPAN), cdr_slip_histogram[i])};
    end
  end
  $display("%s: errors by slot offset from slot 0 of a slip word:%s", label,
           histogram == "" ? " none" : histogram);
endtask

// Failures common to the tracking tests. Without count_errors the symbol
// errors away from slips are reported but not judged.
task automatic cdr_check_tracking(bit count_errors = 1'b1);
  if (cdr_slip_mismatches != 0) fail($sformatf("%0d slip mismatches", cdr_slip_mismatches));
  if (cdr_unflagged != 0)
    fail($sformatf("%0d lost or repeated symbols with no slip", cdr_unflagged));
  if (cdr_spurious != 0) fail($sformatf("%0d slips with no lost or repeated symbol", cdr_spurious));
  if (cdr_other_steps != 0) fail($sformatf("%0d symbol steps beyond one symbol", cdr_other_steps));
  if (cdr_wrap_symbol_mismatches != 0) begin
    fail($sformatf("%0d wraps without their repeat or drop", cdr_wrap_symbol_mismatches));
  end
  if (cdr_invalid_words != 0) fail($sformatf("%0d PCS words not valid", cdr_invalid_words));
  if (count_errors && cdr_symbol_errors - cdr_window_errors > longint'(limit("max_errors", 0.0))) begin
    fail($sformatf("%0d symbol errors away from slips", cdr_symbol_errors - cdr_window_errors));
  end
endtask

// Tracking from a loaded frequency, used where acquisition is not under test.
// With release_at_rewind the stream restarts as the code starts moving, so the
// loop starts near the eye centre. Without it the line drifts for the few
// words of the register writes and the loop delay first.
task automatic cdr_track_from_frequency(real ppm, longint settle_words);
  longint release_word;
  reg_write("cdr.FREQ_LOAD", cdr_freq_value(ppm));
  reg_write("cdr.CTRL", cdr_ctrl(1'b0, 1'b0, 1'b1, 1'b0, 6'd0));
  if (limit("release_at_rewind", 0.0) != 0.0) cdr_rewind();
  release_word = current_word;
  $display("loop released at stream word %0d, eye offset %0.3f UI", release_word,
           cdr_offset_now());
  // the first word sampled with a correction
  repeat (D + 10) @(posedge clk);
  $display("first corrected word %0d, eye offset %0.3f UI", current_word, cdr_offset_now());
  cdr_wait_word(cdr_last_word + settle_words);
  $display("settled at stream word %0d, eye offset %0.3f UI", current_word, cdr_offset_now());
endtask

// ACQUISITION
// Each start holds the code, rewinds the stream, waits for the eye to drift
// to the start phase and then runs the search and tracking as the sequencer
// would. Lock is the first word from which every block of 16 PCS words has a
// symbol error rate below lock_ser, held for hold_words words and for at
// least half of them with the search done and the integral path on.
task automatic test_cdr_acquire(longint seed);
  int            starts;
  int            first_start;
  int            start_count;
  longint        hold;
  longint        budget;
  real           lock_ser;
  real           target;
  real           offset;
  longint        release_word;
  longint        switch_word;
  longint        clean_since;
  longint        block_errors;
  longint        next_word;
  longint        lock_words   [$];
  longint        worst;
  logic   [31:0] status;
  int            delta;
  int            waited;
  bit            locked;
  real           search_ppm;

  cdr_start(longint'(limit("cycle_budget", 2.0e6)));
  starts = int'(limit("starts", 16.0));
  // a line can take a share of the start phases, so that the shares run in parallel
  first_start = 0;
  start_count = starts;
  void'($value$plusargs("first_start=%d", first_start));
  void'($value$plusargs("start_count=%d", start_count));
  hold = longint'(limit("hold_words", 1000.0));
  budget = longint'(limit("lock_budget", 20000.0));
  lock_ser = limit("lock_ser", 1.0e-3);
  worst = 0;

  // The slicer error of a wrong decision stays below half the level spacing,
  // so the search counts errors above a quarter of it, as a sequencer would
  // set it for the levels it wrote.
  status = cdr_density(8'(int'(limit("level_spacing", 64.0)) / 4));
  reg_write("cdr.DENSITY", status);
  $display("search lock error %0d for a level spacing of %0d", status[15:8], int'(limit(
           "level_spacing", 64.0)));

  for (int start = first_start; start < first_start + start_count; start++) begin
    // hold the code and the frequency, then restart the stream
    reg_write("cdr.CTRL", cdr_ctrl(1'b1, 1'b1, 1'b0, 1'b0, interp_code));
    reg_write("cdr.FREQ_LOAD", 32'h0);
    repeat (2 * D + 4) @(posedge clk);
    cdr_rewind();
    cdr_wait_word(4);

    // move the instant near the start phase, then let the line drift onto it
    target = -0.5 + (real'(start) + 0.5) / real'(starts);
    offset = cdr_offset_now();
    delta  = int'($floor((target - offset) * 64.0 + 0.5));
    if (delta > 31) delta -= 64;
    if (delta < -32) delta += 64;
    reg_write("cdr.CTRL", cdr_ctrl(1'b1, 1'b1, 1'b0, 1'b0, 6'(int'(interp_code) + delta)));
    repeat (2 * D + 24) @(posedge clk);
    waited = 0;
    forever begin
      offset = cdr_offset_now();
      if (((offset > target) ? offset - target : target - offset) <= 0.5 / real'(starts) || waited > 400) break;
      @(posedge clk);
      waited++;
    end

    // search, then tracking with the integral path
    reg_write("cdr.CTRL", cdr_ctrl(1'b0, 1'b1, 1'b0, 1'b1, 6'd0));
    release_word = current_word;
    switch_word = -1;
    search_ppm = 0.0;
    clean_since = -1;
    block_errors = 0;
    next_word = release_word;
    locked = 1'b0;
    while (!locked && cdr_monitor_on) begin
      repeat (8) @(posedge clk);
      if (switch_word < 0) begin
        reg_read("cdr.STATUS", status);
        if (status[9]) begin
          reg_write("cdr.CTRL", cdr_ctrl(1'b0, 1'b0, 1'b1, 1'b0, 6'd0));
          switch_word = current_word;
          reg_read("cdr.FREQ", status);
          search_ppm = cdr_freq_ppm(status);
        end
      end
      while (next_word <= cdr_last_word) begin
        block_errors += cdr_word_errors[next_word%CDR_DEPTH];
        if ((next_word - release_word) % 16 == 15) begin
          if (real'(block_errors) >= lock_ser * 16.0 * P) clean_since = -1;
          else if (clean_since < 0) clean_since = next_word - 15;
          block_errors = 0;
        end
        if (clean_since >= 0 && switch_word >= 0 && next_word - clean_since >= hold &&
            next_word - switch_word >= hold / 2) begin
          locked = 1'b1;
          break;
        end
        next_word++;
      end
      if (!locked && cdr_last_word - release_word > budget + hold) break;
    end
    if (!locked) begin
      reg_read("cdr.FREQ", status);
      block_errors = 0;
      for (int w = 0; w < 128; w++) block_errors += cdr_word_errors[(cdr_last_word-w)%CDR_DEPTH];
      fail($sformatf(
           "start %0d at %0.3f UI (%0.0f ppm): no lock within %0d words (search %s at %0.1f ppm, frequency now %0.1f ppm), SER %0.3f over the last 128 words, eye offset %0.3f UI",
           start,
           offset,
           cdr_ppm,
           budget,
           switch_word >= 0 ? "passed" : "never passed",
           search_ppm,
           cdr_freq_ppm(
               status
           ),
           real'(block_errors) / (128.0 * P),
           cdr_offset_now()
           ));
      lock_words.push_back(-1);
      continue;
    end
    lock_words.push_back(clean_since - release_word);
    if (clean_since - release_word > worst) worst = clean_since - release_word;
    if (clean_since - release_word > budget) begin
      fail($sformatf(
           "start %0d: lock after %0d words, above %0d", start, clean_since - release_word, budget
           ));
    end
    $display(
        "start %0d: phase %0.3f UI, search passed after %0d words at %0.1f ppm, lock after %0d words",
        start, offset, switch_word - release_word, search_ppm, clean_since - release_word);
  end
  $display("acquisition at %0.0f ppm: starts %0d to %0d of %0d, worst lock %0d words against %0d",
           cdr_ppm, first_start, first_start + start_count - 1, starts, worst, budget);
endtask

// GATED SEARCH
// The search runs with the detector gated, so the code moves by the frequency
// and by the kick alone. The grid step is the line's frequency, or its half
// where that does not fit the 16-bit step, and the dwell takes every point off
// the line through whole UI. The search therefore sits on the line's point
// where the first point, at a held code, left it, and manual mode moves the
// code within that point so that this is the eye centre. The survey then
// chooses the line's point, and the approach reaches it after 2n + 1 + j
// dwells for a point of index j in the grid of 2n + 1 points.
longint gated_dwell = 0;
longint gated_edge = 0;  // edge of the write that starts the search
longint gated_line_value = 0;
longint gated_best_index = 0;
longint gated_points = 0;  // n, the points of one sign
real    gated_drift = 0.0;  // code steps a word of the line against a held code

task automatic cdr_gated_search();
  longint step;
  longint parts;
  real    turns;
  real    centre;
  int     shift;

  gated_dwell = longint'(limit("search_dwell", 625.0));
  gated_drift = real'(P) * POINTS_PER_UI * cdr_ppm * 1.0e-6;
  gated_line_value = longint'($signed(cdr_freq_value(cdr_ppm)[23:0]));
  step = gated_line_value < 0 ? -gated_line_value : gated_line_value;
  parts = 1;
  while (step / parts > 65535 || step % parts != 0) parts++;
  step = step / parts;
  turns = real'(gated_dwell) * gated_drift / real'(parts) / POINTS_PER_UI;
  if (turns - $floor(turns + 0.5) > 1.0e-6 || $floor(turns + 0.5) - turns > 1.0e-6) begin
    $fatal(1, "a dwell of %0d words moves a grid step by %0.4f UI, not a whole number", gated_dwell,
           turns);
  end
  gated_points = longint'($floor(300.0e-6 * P * POINTS_PER_UI * 65536.0)) / step;
  gated_best_index = gated_line_value > 0 ? parts : gated_points + parts;
  reg_write("cdr.SEARCH", {16'(gated_dwell), 16'(step)});
  reg_write("cdr.LOCK", 32'h0000_FFFF);

  cdr_rewind();
  timed_write("cdr.CTRL", cdr_ctrl(1'b0, 1'b1, 1'b0, 1'b1, 6'd0) | 32'h2, gated_edge);
  $display("search from stream word %0d at eye offset %0.3f UI, grid step %0d to +-%0d, dwell %0d words",
           current_word, cdr_offset_now(), step, gated_points * step, gated_dwell);

  // The first point holds the code, and its last held word is registered
  // about dwell + 3 + D edges after the search starts (D the front-end delay).
  wait_edge(gated_edge + gated_dwell / 2);
  centre = cdr_offset_now() +
      gated_drift / POINTS_PER_UI * real'(gated_edge + gated_dwell + 3 + D - edge_count);
  shift = -int'($floor(centre * POINTS_PER_UI + 0.5));
  shift = ((shift % 64) + 64 + 32) % 64 - 32;
  reg_write("cdr.CTRL", cdr_ctrl(1'b1, 1'b1, 1'b0, 1'b1, 6'(int'(interp_code) + shift)) | 32'h2);
  wait_words(16);
  reg_write("cdr.CTRL", cdr_ctrl(1'b0, 1'b1, 1'b0, 1'b1, 6'd0) | 32'h2);
  $display("code moved by %0d steps in the first point, whose end was to fall %0.3f UI from the eye centre",
           shift, centre - $floor(centre + 0.5));
endtask

// Edge in the given dwell of the approach's dwell on the line's point, 0 for
// its first edge
function automatic longint gated_approach_edge(longint offset);
  return gated_edge + (2 * gated_points + 1 + gated_best_index) * gated_dwell + offset;
endfunction

// RETRY KICK AGAINST THE LINE
// The gated search, with a lock error of 0 written once the approach has
// begun, so that the approach's dwell on the line's point fails and the search
// kicks and dwells there once more. The kick takes at most the first 32 edges
// of the retry dwell. The phase register is read 24 edges before that dwell
// and 56 edges into it, and between the reads the instant must move against
// the line by half a UI. The grid point is the line's offset in code steps a
// word, which is 1 + ppm times the rate that holds the instant on the line, so
// over the 80 edges it moves the instant by 0.03 step at P = 128. The
// tolerance of 1/16 step covers that and stays far below the 0.8 step that
// 8 words of a 200 ppm line give at P = 8.
task automatic test_cdr_retry_kick(longint seed);
  longint      first_edge;
  longint      second_edge;
  longint      first_unwrapped;
  longint      second_unwrapped;
  longint      wraps;
  longint      big_steps;
  real         measured;
  real         moved;
  real         tolerance;
  logic [31:0] value;
  logic [31:0] first_phase;
  logic [31:0] second_phase;
  logic [ 5:0] code_before;
  bit          err;

  cdr_start(longint'(limit("cycle_budget", 4000.0)));
  tolerance = limit("kick_tolerance_steps", 0.0625);
  cdr_gated_search();

  // the approach's dwell on the line's point fails
  wait_edge(gated_edge + (2 * gated_points + 1) * gated_dwell + gated_dwell / 2);
  reg_write("cdr.DENSITY", cdr_density(8'd0));
  wait_edge(gated_approach_edge(gated_dwell - 26));
  apb_transfer(1'b0, reg_addr("cdr.PHASE")[11:0], 32'h0, 4'h0, first_phase, err, first_edge);
  first_unwrapped = phase_now;
  if (err) fail("the read of cdr.PHASE ended with PSLVERR");
  reg_read("cdr.FREQ", value);
  if (longint'($signed(value[23:0])) != gated_line_value) begin
    fail($sformatf("the approach dwells at frequency %0d, not on the line's point %0d",
                   $signed(value[23:0]), gated_line_value));
    return;
  end
  reg_read("cdr.SEARCH_BEST", value);
  $display("approach on the line's point %0d, survey's best count %0d", gated_line_value,
           value[23:0]);

  // every code change within the step limit through the kick
  big_steps = 0;
  code_before = interp_code;
  while (edge_count < gated_approach_edge(gated_dwell + 54)) begin
    @(posedge clk);
    if ($signed(6'(interp_code - code_before)) > 4 || $signed(6'(interp_code - code_before)) < -4) begin
      big_steps++;
    end
    code_before = interp_code;
  end
  apb_transfer(1'b0, reg_addr("cdr.PHASE")[11:0], 32'h0, 4'h0, second_phase, err, second_edge);
  second_unwrapped = phase_now;
  if (err) fail("the read of cdr.PHASE ended with PSLVERR");
  reg_read("cdr.STATUS", value);
  if (value[9]) fail("the search locked on the approach instead of kicking");
  reg_read("cdr.FREQ", value);
  if (longint'($signed(value[23:0])) != gated_line_value) begin
    fail("the search left the line's point before the retry dwell ended");
  end

  // movement of the instant against the line between the reads
  measured = real'(longint'(second_phase[21:0]) - longint'(first_phase[21:0])) / 65536.0;
  wraps = longint'($floor((real'(second_unwrapped - first_unwrapped) - measured) / 64.0 + 0.5));
  measured += 64.0 * real'(wraps);
  moved = measured * (1.0 + cdr_ppm * 1.0e-6) + real'(second_edge - first_edge) * gated_drift;
  $display(
      "retry kick at %0.0f ppm: phase read at edges %0d and %0d, code moved %0.4f steps, the line %0.4f, the instant %0.4f steps against the line (expected 32 within %0.4f)",
      cdr_ppm, first_edge, second_edge, measured, real'(second_edge - first_edge) * gated_drift,
      moved, tolerance);
  if (big_steps != 0) fail($sformatf("%0d code changes above 4 steps a word", big_steps));
  if (moved > 32.0 + tolerance || moved < 32.0 - tolerance) begin
    fail($sformatf("the retry kick moved the instant %0.3f steps (%0.3f UI) against the line, not 32",
                   moved, moved / POINTS_PER_UI));
  end

  // the retry dwell fails too and the search starts again
  wait_edge(gated_approach_edge(2 * gated_dwell + gated_dwell / 2));
  reg_read("cdr.FREQ", value);
  if (value[23:0] != 24'h0) fail("the search did not start again after the failed retry dwell");
  cdr_monitor_on = 1'b0;
  adc_mode = 0;
endtask

// ACQUISITION FROM THE FALSE NULL
// The gated search, and from the start of the approach's dwell on the line's
// point manual mode puts the instant false_null_ui from the eye centre. The
// loop is then closed with the search still on, so the approach's dwell
// counts from the detector's false null and must fail, and the retry kick must
// take the loop to the eye centre, so that the search locks at the end of the
// retry dwell. After the search locks, the loop tracks with the integral path
// as the sequencer would run it. Lock is the first word from which every block
// of 16 PCS words has a symbol error rate below lock_ser for hold_words words,
// within lock_budget words of the search's start, and the following data must
// have no symbol error away from slips.
task automatic test_cdr_false_null_acquire(longint seed);
  longint      budget;
  longint      hold;
  longint      start_word;
  longint      release_word;
  longint      switch_word;
  longint      clean_since;
  longint      block_errors;
  longint      next_word;
  longint      kick_edge;
  longint      switch_edge;
  real         lock_ser;
  real         target;
  real         offset;
  real         kick_offset;
  int          shift;
  bit          locked;
  logic [31:0] status;

  cdr_start(longint'(limit("cycle_budget", 4000.0)));
  budget = longint'(limit("lock_budget", 20000.0));
  hold = longint'(limit("hold_words", 1000.0));
  lock_ser = limit("lock_ser", 1.0e-3);
  target = limit("false_null_ui", 0.5);
  cdr_gated_search();
  start_word = cdr_last_word;

  // The instant to the false null, then the loop closed. The frequency holds
  // the instant on the line until manual mode takes the code, which it holds
  // for the 10 edges up to the release while the line drifts.
  wait_edge(gated_approach_edge(16));
  offset = cdr_offset_now() + gated_drift / POINTS_PER_UI * 10.0;
  shift = int'($floor((target - offset) * POINTS_PER_UI + 0.5));
  shift = ((shift % 64) + 64 + 32) % 64 - 32;
  reg_write("cdr.CTRL", cdr_ctrl(1'b1, 1'b1, 1'b0, 1'b1, 6'(int'(interp_code) + shift)));
  repeat (8) @(posedge clk);
  reg_write("cdr.CTRL", cdr_ctrl(1'b0, 1'b1, 1'b0, 1'b1, 6'd0));
  wait_words(D + 2);
  release_word = current_word;
  $display("approach on the line's point: loop closed at stream word %0d, eye offset %0.3f UI",
           release_word, cdr_offset_now());

  // where the loop rests before the kick, which starts with the retry dwell
  kick_edge = gated_approach_edge(gated_dwell + 1);
  wait_edge(kick_edge - 8);
  kick_offset = cdr_offset_now();
  $display("eye offset %0.3f UI at the end of the approach's dwell", kick_offset);

  // the search, then tracking with the integral path
  switch_word = -1;
  clean_since = -1;
  block_errors = 0;
  next_word = cdr_last_word + 1;
  locked = 1'b0;
  while (!locked && cdr_monitor_on) begin
    repeat (8) @(posedge clk);
    if (switch_word < 0) begin
      reg_read("cdr.STATUS", status);
      if (status[9]) begin
        switch_edge = edge_count;
        reg_write("cdr.CTRL", cdr_ctrl(1'b0, 1'b0, 1'b1, 1'b0, 6'd0));
        switch_word = current_word;
        $display("search locked, read at edge %0d, %0d edges after the start of the retry dwell, tracking from stream word %0d at eye offset %0.3f UI",
                 switch_edge, switch_edge - kick_edge, switch_word, cdr_offset_now());
      end
    end
    while (next_word <= cdr_last_word) begin
      block_errors += cdr_word_errors[next_word%CDR_DEPTH];
      if ((next_word - start_word) % 16 == 15) begin
        if (real'(block_errors) >= lock_ser * 16.0 * P) clean_since = -1;
        else if (clean_since < 0) clean_since = next_word - 15;
        block_errors = 0;
      end
      if (clean_since >= 0 && switch_word >= 0 && next_word - clean_since >= hold &&
          next_word - switch_word >= hold / 2) begin
        locked = 1'b1;
        break;
      end
      next_word++;
    end
    if (!locked && cdr_last_word - start_word > budget + hold) break;
  end
  if (!locked) begin
    reg_read("cdr.FREQ", status);
    fail($sformatf(
         "no lock within %0d words of the search's start at %0.0f ppm (search %s, frequency %0.1f ppm, eye offset %0.3f UI, %0.3f before the kick)",
         budget, cdr_ppm, switch_word >= 0 ? "locked" : "never locked", cdr_freq_ppm(status),
         cdr_offset_now(), kick_offset));
    cdr_monitor_on = 1'b0;
    adc_mode = 0;
    return;
  end
  $display("false null at %0.0f ppm: lock after %0d words of the search's start (bound %0d), search locked after %0d",
           cdr_ppm, clean_since - start_word, budget, switch_word - start_word);
  if (switch_edge < gated_approach_edge(gated_dwell + 40)) begin
    fail($sformatf("the approach's dwell locked from %0.3f UI, so no retry was tested", kick_offset));
  end else if (switch_edge > gated_approach_edge(2 * gated_dwell + 40)) begin
    fail($sformatf("the retry dwell after the kick did not lock, the search locked %0d edges after the kick",
                   switch_edge - kick_edge));
  end
  if (clean_since - start_word > budget) begin
    fail($sformatf("lock after %0d words, above %0d", clean_since - start_word, budget));
  end

  // the data that follows
  cdr_clear_counts();
  cdr_strict_from = cdr_last_word;
  cdr_strict = 1'b1;
  cdr_wait_word(cdr_strict_from + longint'(limit("data_words", 2000.0)));
  cdr_strict = 1'b0;
  cdr_report("after lock");
  cdr_check_tracking();
  cdr_monitor_on = 1'b0;
  adc_mode = 0;
endtask

// BEST GRID POINT
// Software runs the frequency search alone on the line, with the code held at
// its start until the search sets the frequency, a lock error of a quarter of
// the programmed level spacing and the reset grid, dwell and limit. When the search holds a grid point, the frequency must be exactly
// that grid value, and the point must be the one nearest the line's offset.
task automatic test_cdr_search_grid(longint seed);
  logic [31:0] status;
  logic [31:0] value;
  int          step;
  int          spacing;
  real         line;
  int          nearest;
  int          chosen;
  longint      release_word;
  longint      budget;
  bit          locked;
  cdr_start(longint'(limit("cycle_budget", 30000.0)));
  budget = longint'(limit("search_budget", 12000.0));
  spacing = int'(limit("level_spacing", 64.0));
  reg_write("cdr.DENSITY", cdr_density(8'(spacing / 4)));
  reg_read("cdr.SEARCH", value);
  step = int'(value[15:0]);
  line = real'($signed(cdr_freq_value(cdr_ppm)[23:0]));
  nearest = int'($floor(line / real'(step) + 0.5));

  reg_write("cdr.CTRL", cdr_ctrl(1'b0, 1'b1, 1'b0, 1'b1, 6'd0));
  release_word = current_word;
  locked = 1'b0;
  while (!locked && current_word - release_word < budget) begin
    reg_read("cdr.STATUS", status);
    locked = status[9];
  end
  if (!locked) begin
    reg_read("cdr.FREQ", value);
    fail($sformatf("the search held no grid point within %0d words (frequency %0.1f ppm)", budget,
                   cdr_freq_ppm(value)));
    return;
  end
  reg_read("cdr.FREQ", value);
  chosen = int'($floor(real'($signed(value[23:0])) / real'(step) + 0.5));
  $display("search locked after %0d words at grid point %0d (%0.1f ppm), the line at %0.1f ppm is nearest to point %0d",
           current_word - release_word, chosen, cdr_freq_ppm(value), cdr_ppm, nearest);
  if (int'($signed(value[23:0])) != chosen * step) begin
    fail($sformatf("frequency %0d is not a grid value (step %0d)", $signed(value[23:0]), step));
  end
  if (chosen != nearest) begin
    fail($sformatf("the search chose grid point %0d, the line's offset is nearest to %0d", chosen,
                   nearest));
  end
  // the frequency holds while the search holds its point
  wait_words(64);
  reg_read("cdr.FREQ", status);
  if (status[23:0] !== value[23:0]) fail("the frequency moved while the search held its point");
  cdr_monitor_on = 1'b0;
  adc_mode = 0;
endtask

// WRAPS WHILE TRACKING
// The loop tracks a frequency offset from a loaded frequency. Every wrap the
// interpolator applied must come out as exactly one slip on the PCS word whose
// slot 0 was the first symbol sampled with the new code, in its direction.
// Every repeated or dropped symbol must sit behind such a slip, and the PCS
// symbols placed by the slips must equal the line's.
task automatic test_cdr_wrap(longint seed);
  longint settle;
  longint run;
  longint wraps_read;
  longint slips_read;
  real end_offset;
  logic [31:0] value;

  cdr_start(longint'(limit("cycle_budget", 20000.0)));
  settle = longint'(limit("settle_words", 400.0));
  run = longint'(limit("run_words", 2000.0));
  cdr_track_from_frequency(cdr_ppm, settle);
  reg_read("cdr.FREQ", value);
  $display("wrap: frequency register %0d after settling, %0d loaded for %0.0f ppm",
           $signed(value[23:0]), $signed(cdr_freq_value(cdr_ppm) [23:0]), cdr_ppm);
  reg_write("lane.SNAPSHOT", 32'h2);
  reg_write("lane.SNAPSHOT", 32'h1);
  reg_read("lane.WRAP_SNAP", value);
  wraps_read = value;
  reg_read("lane.SLIP_SNAP", value);
  slips_read = value;

  cdr_clear_counts();
  cdr_strict_from = cdr_last_word;
  cdr_strict = 1'b1;
  cdr_wait_word(cdr_strict_from + run);
  cdr_strict = 1'b0;
  cdr_report("wrap");
  if (cdr_wraps < longint'(limit("min_wraps", 4.0))) begin
    fail($sformatf("only %0d wraps in %0d words", cdr_wraps, run));
  end
  if (cdr_ppm != 0.0 && (cdr_carries != 0) != (cdr_ppm < 0.0)) begin
    fail($sformatf("%0d carries of %0d wraps at %0.0f ppm", cdr_carries, cdr_wraps, cdr_ppm));
  end
  end_offset = cdr_offset_now();
  $display("wrap: eye offset %0.3f UI at the end", end_offset);
  if (limit("max_end_offset_ui", 0.0) > 0.0 &&
      (end_offset > limit("max_end_offset_ui", 0.0) || -end_offset > limit("max_end_offset_ui", 0.0)))
      begin
    fail($sformatf("the loop ends %0.3f UI from the eye centre", end_offset));
  end
  cdr_check_tracking();
endtask

// ONE LEVEL
// After lock the line carries one level for a run of words. The detector is
// gated, but the code must keep moving with the frequency, so no symbol is
// lost or repeated without a slip and the data after the run is clean. The
// phase drifts over the run by the frequency error it starts with, so the
// frequency and the eye offset at both ends of the run are reported.
task automatic test_cdr_one_level(longint seed);
  longint run_word;
  longint run_length;
  longint code_moves;
  logic [5:0] code_before;
  logic [31:0] value;
  real offset;

  cdr_start(longint'(limit("cycle_budget", 20000.0)));
  run_word   = longint'(limit("level_run0_word", 0.0));
  run_length = longint'(limit("level_run0_length", 0.0));
  cdr_track_from_frequency(cdr_ppm, longint'(limit("settle_words", 400.0)));
  if (cdr_last_word >= run_word - 50) fail("the level run starts before the loop settled");
  cdr_clear_counts();
  cdr_strict_from = cdr_last_word;
  cdr_strict = 1'b1;

  // frequency and eye offset as the run reaches the ADC port
  while (current_word < run_word && cdr_monitor_on) @(posedge clk);
  offset = cdr_offset_now();
  reg_read("cdr.FREQ", value);
  $display(
      "one level: run starts at stream word %0d, frequency %0.3f ppm for a line at %0.1f ppm, eye offset %0.3f UI",
      run_word, cdr_freq_ppm(value), cdr_ppm, offset);

  // the code must move through the run
  cdr_wait_word(run_word + 20);
  code_before = interp_code;
  code_moves  = 0;
  while (cdr_last_word < run_word + run_length - 20 && cdr_monitor_on) begin
    @(posedge clk);
    if (interp_code !== code_before) code_moves++;
    code_before = interp_code;
  end
  while (current_word < run_word + run_length - 1 && cdr_monitor_on) @(posedge clk);
  $display("one level: last word of the run at eye offset %0.3f UI", cdr_offset_now());
  cdr_wait_word(run_word + run_length + longint'(limit("after_words", 300.0)));
  cdr_strict = 1'b0;
  cdr_report("one level");
  $display("one level: the code changed on %0d edges during the run of %0d words", code_moves,
           run_length);
  if (code_moves < run_length / 2) fail($sformatf("the code moved on only %0d edges", code_moves));
  cdr_check_tracking();
endtask

// STAY PUT AT A 1+aD TARGET
// From the code held at 0 and no frequency, the loop tracks a clean channel
// equalized to a target of at least 0.5. The phase, frequency and target
// registers are sampled through the run and must stay within the stated
// bounds. The target belongs to APB, so it must keep the value written. At
// 0 ppm the code can cross the wrap, so errors next to a slip are counted
// apart as in the other tracking tests.
task automatic test_cdr_target(longint seed);
  longint        settle;
  longint        run;
  longint        phase_min;
  longint        phase_max;
  longint        freq_min;
  longint        freq_max;
  longint        freq;
  longint        unwrapped;
  longint        target_start;
  longint        target_min;
  longint        target_max;
  longint        target;
  logic   [31:0] value;
  int            samples;

  cdr_start(longint'(limit("cycle_budget", 20000.0)));
  settle = longint'(limit("settle_words", 1000.0));
  run = longint'(limit("run_words", 10000.0));
  reg_read("levels.TARGET", value);
  target_start = longint'($signed(value[7:0]));
  target_min   = target_start;
  target_max   = target_start;
  $display("target register %0d (a = %0.3f), %0d written", target_start,
           real'(target_start) / 128.0, longint'(limit("target", 0.0)));
  if (target_start != longint'(limit("target", 0.0))) fail("target register not the value written");
  if (target_start < 64) fail("target register below 64");
  reg_write("cdr.CTRL", cdr_ctrl(1'b0, 1'b0, 1'b1, 1'b0, 6'd0));
  cdr_wait_word(settle);
  cdr_clear_counts();
  cdr_strict_from = cdr_last_word;
  cdr_strict = 1'b1;
  phase_min = phase_now;
  phase_max = phase_now;
  freq_min = 1 << 30;
  freq_max = -(1 << 30);
  samples = 0;
  while (cdr_last_word < settle + run && cdr_monitor_on) begin
    repeat (64) @(posedge clk);
    reg_read("cdr.FREQ", value);
    freq = longint'($signed(value[23:0]));
    if (freq < freq_min) freq_min = freq;
    if (freq > freq_max) freq_max = freq;
    unwrapped = phase_now;
    if (unwrapped < phase_min) phase_min = unwrapped;
    if (unwrapped > phase_max) phase_max = unwrapped;
    reg_read("levels.TARGET", value);
    target = longint'($signed(value[7:0]));
    if (target < target_min) target_min = target;
    if (target > target_max) target_max = target;
    samples++;
  end
  cdr_strict = 1'b0;
  cdr_report("target");
  $display("target: target register %0d to %0d over the run", target_min, target_max);
  if (target_min != target_start || target_max != target_start) begin
    fail($sformatf(
         "the target register moved from %0d to between %0d and %0d",
         target_start,
         target_min,
         target_max
         ));
  end
  $display(
      "target: %0d samples over %0d words, code (unwrapped) %0d to %0d, frequency %0d to %0d (%0.2f to %0.2f ppm)",
      samples, run, phase_min, phase_max, freq_min, freq_max,
      real'(freq_min) / (P * POINTS_PER_UI * 65536.0e-6),
      real'(freq_max) / (P * POINTS_PER_UI * 65536.0e-6));
  if (phase_max - phase_min > longint'(limit("max_code_wander", 16.0))) begin
    fail($sformatf("the code wandered over %0d steps", phase_max - phase_min));
  end
  if (real'(freq_max) / (P * POINTS_PER_UI * 65536.0e-6) > limit(
          "max_freq_ppm", 10.0
      ) || real'(freq_min) / (P * POINTS_PER_UI * 65536.0e-6) < -limit(
          "max_freq_ppm", 10.0
      )) begin
    fail("the frequency left its bound");
  end
  cdr_check_tracking();
endtask

// LOOP LATENCY
// The waveform carries phase steps in front of known stream words. For each
// one the edge that registered the stepped word and the first edge that loads
// a code moved in the direction of the correction are found, with a quiet
// stretch before the step so that the change belongs to it.
task automatic test_cdr_loop_latency(longint seed);
  longint       step_word;
  longint       input_edge;
  longint       code_edge;
  longint       latency;
  longint       best;
  int           quiet;
  int           direction;
  int           used;
  logic   [5:0] previous;

  cdr_start(longint'(limit("cycle_budget", 20000.0)));
  reg_write("cdr.CTRL", cdr_ctrl(1'b0, 1'b0, 1'b0, 1'b0, 6'd0));
  best = 1 << 30;
  used = 0;
  for (int i = 0; i < cdr_steps; i++) begin
    step_word = longint'($floor((cdr_step_ui[i] + 0.5) / P + 0.5));
    direction = (cdr_step_amount[i] > 0.0) ? -1 : 1;  // a forward step leaves the instant late
    while (current_word < step_word - 40 && cdr_monitor_on) @(posedge clk);
    quiet = 0;
    input_edge = -1;
    code_edge = -1;
    previous = interp_code;
    while (cdr_monitor_on && code_edge < 0) begin
      @(posedge clk);
      // interp_code now shows the value loaded at the last edge
      if (interp_code !== previous) begin
        if ($signed(6'(interp_code - previous)) * direction > 0) begin
          if (input_edge >= 0) code_edge = edge_count - 1;
          else quiet = 0;
        end
      end else if (input_edge < 0) begin
        quiet++;
      end
      previous = interp_code;
      if (input_edge < 0 && adc_valid === 1'b1 && current_word == step_word) begin
        input_edge = edge_count;
      end
      if (input_edge >= 0 && edge_count > input_edge + 80) break;
    end
    if (code_edge < 0) begin
      fail($sformatf("step %0d at word %0d: no code change within 80 edges", i, step_word));
      continue;
    end
    latency = code_edge - input_edge;
    $display(
        "step %0d at word %0d (%0.2f UI): input edge %0d, code loaded at edge %0d, %0d edges, quiet %0d edges before",
        i, step_word, cdr_step_amount[i], input_edge, code_edge, latency, quiet);
    if (quiet >= 16) begin
      used++;
      if (latency < best) best = latency;
    end
  end
  if (used < 2) fail($sformatf("only %0d steps had a quiet code before them", used));
  else begin
    $display(
        "loop latency %0d edges from the ADC input edge to the code register, plus D = %0d: %0d words against 12",
        best, D, best + D);
    if (best + D > 12) fail($sformatf("loop latency %0d words above 12", best + D));
  end
endtask

// JITTER TOLERANCE
// One channel, tracked from word 0; the jitter switches on at a known word.
// The bit error rate with jitter is compared with the one before it.
task automatic test_cdr_jitter(longint seed);
  longint settle;
  longint jitter_word;
  longint last_word;
  longint clean_bits;
  longint clean_errors;
  real    clean_ber;
  real    jitter_ber;
  real    period;
  real    transfer;

  cdr_start(longint'(limit("cycle_budget", 20000.0)));
  settle = longint'(limit("settle_words", 1000.0));
  jitter_word = longint'($floor(cdr_jitter_start / P + 0.5));
  last_word = longint'(limit("last_word", real'(cdr_words - 40)));
  reg_write("cdr.CTRL", cdr_ctrl(1'b0, 1'b0, 1'b1, 1'b0, 6'd0));
  cdr_wait_word(settle);
  cdr_clear_counts();
  cdr_strict_from = cdr_last_word;
  cdr_wait_word(jitter_word);
  clean_bits   = 2 * cdr_symbols;
  clean_errors = cdr_bit_errors;
  cdr_report("jitter-free");
  cdr_clear_counts();
  cdr_strict_from = jitter_word + longint'(limit("jitter_settle_words", 100.0));
  period = CDR_BAUD / cdr_jitter_freq / real'(P);
  cdr_fit_from = jitter_word + longint'(limit("fit_settle_words", 300.0));
  cdr_fit_to = cdr_fit_from + longint'($floor($floor(real'(last_word - cdr_fit_from) / period) *
                                              period + 0.5));
  cdr_wait_word(last_word);
  cdr_report("jitter");
  transfer = 2.0 * $sqrt(cdr_fit_sin * cdr_fit_sin + cdr_fit_cos * cdr_fit_cos) /
      real'(cdr_fit_words) / (0.5 * cdr_jitter_pp);
  $display(
      "tracking error at %0.2f MHz: %0.3f of the jitter amplitude over %0d words (%0.1f periods), offset %0.3f to %0.3f UI (%0.3f UI pp), mean %0.4f UI",
      cdr_jitter_freq / 1.0e6, transfer, cdr_fit_words, real'(cdr_fit_words) / period, cdr_fit_min,
      cdr_fit_max, cdr_fit_max - cdr_fit_min, cdr_fit_sum / real'(cdr_fit_words));
  if (real'(cdr_fit_words) < period) fail("the tracking error spans less than one jitter period");
  if (transfer > limit("max_transfer", 1.0e9)) begin
    fail($sformatf("tracking error %0.3f above the loop model's bound %0.3f", transfer, limit(
         "max_transfer", 1.0e9)));
  end
  clean_ber  = real'(clean_errors) / real'(clean_bits);
  jitter_ber = real'(cdr_bit_errors) / real'(2 * cdr_symbols);
  $display(
      "jitter %0.2f UI pp at %0.1f MHz: BER %e against %e jitter-free (%0d and %0d bit errors), ratio %0.2f against 2",
      cdr_jitter_pp, cdr_jitter_freq / 1.0e6, jitter_ber, clean_ber, cdr_bit_errors, clean_errors,
      clean_errors > 0 ? jitter_ber / clean_ber : 0.0);
  // Runs that only measure the transfer away from the target frequencies do
  // not judge the ratio.
  if (limit("judge_ber", 1.0) != 0.0) begin
    if (clean_errors < longint'(limit("min_errors", 100.0))) begin
      fail($sformatf("%0d jitter-free bit errors are too few to judge the ratio", clean_errors));
    end else if (clean_ber < limit("level_ber_min", 0.0) || clean_ber > limit("level_ber_max", 1.0)) begin
      fail($sformatf("jitter-free BER %e outside the specified level, %e to %e", clean_ber, limit(
           "level_ber_min", 0.0), limit("level_ber_max", 1.0)));
    end else if (jitter_ber > 2.0 * clean_ber) begin
      fail($sformatf("BER with jitter %e is above twice the jitter-free %e", jitter_ber, clean_ber));
    end
  end
endtask

// WRAPS FROM A MANUAL SLEW
// With the loop held, the code slews up and then down across several UI
// boundaries, and every wrap must land on the right PCS word for this
// configuration's front-end delay, and its boundary must show the repeat or
// drop. The other symbols are not checked because the instant crosses the
// eye edges, and the code is 0 at the eye centre, so the wraps fall near it.
task automatic test_cdr_slew_wraps(longint seed);
  longint wraps;
  int     sweeps;
  cdr_start(longint'(limit("cycle_budget", 20000.0)));
  sweeps = int'(limit("sweeps", 3.0));
  cdr_wait_word(8);
  cdr_clear_counts();
  cdr_strict_from = cdr_last_word;
  for (int direction = 1; direction >= -1; direction -= 2) begin
    for (int i = 0; i < sweeps * 64 / 8; i++) begin
      reg_write("cdr.CTRL", cdr_ctrl(1'b1, 1'b1, 1'b0, 1'b0, 6'(int'(interp_code) + 16 * direction)
                ));
      repeat (4) @(posedge clk);
    end
  end
  cdr_wait_word(current_word + 4);
  cdr_report("slew");
  if (cdr_wraps < 2 * sweeps - 1) fail($sformatf("only %0d wraps", cdr_wraps));
  if (cdr_carries == 0 || cdr_carries == cdr_wraps)
    fail("the slew did not wrap in both directions");
  if (cdr_slip_mismatches != 0) fail($sformatf("%0d slip mismatches", cdr_slip_mismatches));
  if (cdr_spurious != 0) fail($sformatf("%0d slips with no lost or repeated symbol", cdr_spurious));
  if (cdr_wrap_symbol_mismatches != 0) begin
    fail($sformatf("%0d wraps without their repeat or drop", cdr_wrap_symbol_mismatches));
  end
endtask

// SWEEP AND TRUST GATE
// From a loop that tracks the line, a lock error of 0 fails almost every slot,
// so with the trust gate on and a limit of 0 the integral path must skip every
// word and the frequency hold, while a limit above P takes every word again.
// The phase-lock window is stretched first so that no tracking kick starts.
// The sweep then turns the code by exactly +3 a word with the frequency held.
// The status reads carry the word's failure count, which the trace compares
// with the model.
task automatic test_cdr_sweep_trust(longint seed);
  logic [31:0] value;
  logic [31:0] ctrl;
  logic [31:0] density;
  logic [31:0] freq_before;
  logic [ 5:0] code_before;
  int          words;
  int          fewest;
  int          steps_wrong;

  cdr_start(longint'(limit("cycle_budget", 20000.0)));
  cdr_track_from_frequency(cdr_ppm, longint'(limit("settle_words", 400.0)));
  words = int'(limit("phase_words", 200.0));
  reg_write("cdr.PHASE_LOCK", 32'h0400_000F);
  ctrl = cdr_ctrl(1'b0, 1'b0, 1'b1, 1'b0, 6'd0);
  density = cdr_density(8'(int'(limit("level_spacing", 64.0)) / 4));

  // every word over the limit
  reg_write("cdr.DENSITY", {8'd0, density[23:16], 8'd0, density[7:0]});
  reg_write("cdr.CTRL", ctrl | 32'h40);
  repeat (16) @(posedge clk);
  reg_read("cdr.FREQ", freq_before);
  fewest = P;
  for (int i = 0; i < words / 8; i++) begin
    reg_read("cdr.STATUS", value);
    if (int'(value[23:16]) < fewest) fewest = int'(value[23:16]);
    repeat (4) @(posedge clk);
  end
  reg_read("cdr.FREQ", value);
  $display("trust, limit 0: frequency %0d before and %0d after %0d words, fewest failures read %0d",
           $signed(freq_before[23:0]), $signed(value[23:0]), words, fewest);
  if (value != freq_before) fail("the trust gate took an integral term over its limit");
  if (fewest == 0) fail("a word read no slicer failure with a lock error of 0");

  // every word within the limit
  reg_write("cdr.DENSITY", {8'd255, density[23:16], 8'd0, density[7:0]});
  repeat (words) @(posedge clk);
  reg_read("cdr.FREQ", value);
  $display("trust, limit 255: frequency %0d after %0d words", $signed(value[23:0]), words);
  if (value == freq_before) fail("the integral path held the frequency with every word trusted");

  // sweep
  reg_write("cdr.DENSITY", density);
  reg_write("cdr.CTRL", ctrl | 32'h60);
  reg_read("cdr.FREQ", freq_before);
  @(negedge clk);
  steps_wrong = 0;
  code_before = interp_code;
  for (int i = 0; i < words; i++) begin
    @(negedge clk);
    if (6'(interp_code - code_before) != 6'(NRX_CDR_SWEEP_STEP)) steps_wrong++;
    code_before = interp_code;
  end
  reg_read("cdr.FREQ", value);
  reg_write("cdr.CTRL", ctrl);
  $display("sweep: %0d of %0d words did not step the code by %0d, frequency %0d before and %0d after",
           steps_wrong, words, NRX_CDR_SWEEP_STEP, $signed(freq_before[23:0]), $signed(value[23:0]));
  if (steps_wrong != 0) fail($sformatf("%0d sweep words off the step", steps_wrong));
  if (value != freq_before) fail("the frequency moved in sweep mode");
  repeat (64) @(posedge clk);
endtask
