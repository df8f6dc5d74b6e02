// Unit testbench of the sequencer against an edge-by-edge reference of its notes.
`timescale 1ns / 1ps

module tb;
  import nrx_pkg::*;
  import nrx_preset_pkg::*;

  localparam nrx_cfg_t CFG = NRX_CFG_LR_P8;
  localparam int RandomCycles = 60000;
  localparam int WatchdogCycles = 300000;
  localparam int PresetWords = 64;
  localparam int PresetSkip = 8;
  localparam int LoadDelay = 8;  // a load seen at step timer c shapes the count seen at c + 8
  localparam int ScanLast = NRX_PRESETS * PresetWords + LoadDelay - 1;
  localparam int ScoreWords = (CFG.par >= 32) ? 1 : 32 / CFG.par;  // words of a scored window
  localparam int ScaleDelay = 4;  // edges from a sampled window amplitude to a load that carries it
  localparam logic [NRX_GROUPS-1:0] AllGroups = '1;

  // DESIGN
  logic                              clk = 1'b0;
  logic                              rst_n;
  logic                              dp_rst_n;
  nrx_seq_ctrl_t                     ctrl;
  nrx_cdr_ctrl_t                     cdr_ctrl_in;
  logic                              manual_data_mode;
  logic             [NRX_GROUPS-1:0] adapt_freeze;
  logic                        [2:0] adc_freeze;  // offset, gain, skew from bit 0
  nrx_agc_stat_t                     agc_stat;
  nrx_cdr_stat_t                     cdr_stat;
  nrx_adapt_stat_t                   adapt_stat;
  logic                              low_density;
  nrx_cdr_ctrl_t                     cdr_ctrl_out;
  nrx_seq_cmd_t                      cmd;
  nrx_seq_stat_t                     stat;

  nrx_seq #(
      .CFG(CFG)
  ) u_dut (
      .clk_i             (clk),
      .rst_ni            (rst_n),
      .dp_rst_ni         (dp_rst_n),
      .ctrl_i            (ctrl),
      .cdr_ctrl_i        (cdr_ctrl_in),
      .manual_data_mode_i(manual_data_mode),
      .adapt_freeze_i    (adapt_freeze),
      .adc_freeze_i      (adc_freeze),
      .agc_stat_i        (agc_stat),
      .cdr_stat_i        (cdr_stat),
      .adapt_stat_i      (adapt_stat),
      .low_density_i     (low_density),
      .cdr_ctrl_o        (cdr_ctrl_out),
      .cmd_o             (cmd),
      .stat_o            (stat)
  );

  always #1 clk = !clk;

  // REFERENCE
  // Written from the unit notes: the transition list in its order, the timer
  // rules, the preset scan and the table of what each state drives.
  typedef enum int {
    S_IDLE   = 0,
    S_DETECT = 1,
    S_AGC    = 2,
    S_PRESET = 3,
    S_FREQ   = 4,
    S_PHASE  = 5,
    S_ADAPT  = 6,
    S_DATA   = 7,
    S_FAIL   = 8
  } ref_state_e;

  int            ref_state;
  longint        ref_step_timer;
  longint        ref_acq_timer;
  bit            ref_rearm;
  int            ref_fail_state;
  int            ref_fail_cause;  // 0 none, 1 step, 2 limit
  bit            ref_fail_event;
  bit            ref_relock;
  bit            ref_data_event;
  int            ref_low;  // fewest failures of the preset being scored
  bit            ref_low_word;  // the word of the failure count was below the density floor
  int            ref_run;  // dense words of the preset in a row
  int            ref_history[$];  // counts of the scored words, newest first
  int            ref_best_score;
  int            ref_best;
  bit            ref_load;  // preset load command of the current cycle
  int            ref_load_index;
  int            ref_preset;  // index of the last load
  longint        ref_reciprocal;  // 2^16 over the mean in half LSB, one edge behind the window
  longint        ref_product[NRX_PRESETS];  // scale times reciprocal of every preset
  longint        ref_scaled[NRX_PRESETS];  // scaled main cursor of every preset
  longint        ref_main[NRX_PRESETS];  // the same, or the table's within the band
  longint        ref_load_main;
  int            ref_mean_age;  // edges in a row that sampled a window mean, up to ScaleDelay
  nrx_cdr_ctrl_t ref_drive;  // the registered clock-recovery fields

  function automatic void ref_reset(bit port);
    ref_state = S_IDLE;
    ref_step_timer = 0;
    ref_acq_timer = 0;
    ref_rearm = 0;
    ref_fail_state = 0;
    ref_fail_cause = 0;
    ref_fail_event = 0;
    ref_relock = 0;
    ref_data_event = 0;
    ref_low = 0;
    ref_low_word = 0;
    ref_run = 0;
    ref_history = {};
    ref_best_score = 0;
    ref_best = 0;
    ref_load = 0;
    ref_load_index = 0;
    ref_load_main = 0;
    ref_reciprocal = 0;
    ref_mean_age = 0;
    foreach (ref_main[p]) ref_main[p] = 0;
    foreach (ref_scaled[p]) ref_scaled[p] = 0;
    foreach (ref_product[p]) ref_product[p] = 0;
    if (port) begin
      ref_preset = 0;
      ref_drive = '0;
      ref_drive.fast = 1;
    end
  endfunction

  function automatic bit acquiring(int state);
    return state >= S_DETECT && state <= S_ADAPT;
  endfunction

  // Scored word k of preset p is seen at step timer 64p + 8 + k, k from 8 to 63.
  // A window is the word and the ScoreWords - 1 words before it of the same
  // preset, scored when none was below the density floor, its sum saturated
  // at 255.
  function automatic void ref_score(int failures, bit low_word);
    int time_in, word, preset, total;
    bit window;
    time_in = int'(ref_step_timer) - LoadDelay;
    word = time_in % PresetWords;
    preset = time_in / PresetWords;
    if (ref_state != S_PRESET || ref_step_timer < LoadDelay || ref_step_timer > ScanLast ||
        word < PresetSkip) begin
      ref_run = 0;
      return;
    end
    if (low_word) ref_run = 0;
    else if (word == PresetSkip) ref_run = 1;
    else if (ref_run < ScoreWords) ref_run++;
    window = (ref_run == ScoreWords);
    total = failures;
    for (int k = 0; k < ScoreWords - 1 && k < ref_history.size(); k++) total += ref_history[k];
    if (total > 255) total = 255;
    ref_history.push_front(failures);
    if (ref_history.size() > ScoreWords) void'(ref_history.pop_back());
    if (word == PresetSkip) ref_low = window ? total : 255;
    else if (window && total < ref_low) ref_low = total;
    if (word == PresetWords - 1 && (preset == 0 || ref_low < ref_best_score)) begin
      ref_best_score = ref_low;
      ref_best = preset;
    end
  endfunction

  // The main cursor of a load is the preset's scale over twice the mean
  // magnitude of the gain loop's window, the mean taken in half LSB from 8
  // up to 127.5 LSB, rounded and held at the top tap value. Within an eighth
  // of the table's main cursor, or for a mean below 8 LSB, it is the table's.
  int scaled_mains = 0;  // main cursors formed outside the band
  int band_mains = 0;  // main cursors kept at the table's

  // Reciprocal of a window mean in half LSB, 0 below the floor of 8 LSB
  function automatic longint reciprocal_of(longint half);
    return (half < 16) ? 0 : (65536 + half / 2) / half;
  endfunction

  // Scaled main cursor of a product, rounded and saturated
  function automatic longint scaled_of(longint product);
    longint scaled = (product + 32768) / 65536;
    return (scaled > 511) ? 511 : scaled;
  endfunction

  function automatic void mains_edge(output longint previous[NRX_PRESETS]);
    longint half, table_main;
    previous = ref_main;
    foreach (ref_main[p]) begin
      table_main = longint'(nrx_preset_tap(CFG, p, CFG.pre_taps));
      if (ref_scaled[p] == 0 || (ref_scaled[p] >= table_main - table_main / 8 &&
                                 ref_scaled[p] <= table_main + table_main / 8)) begin
        ref_main[p] = table_main;
        band_mains++;
      end else begin
        ref_main[p] = ref_scaled[p];
        scaled_mains++;
      end
      ref_scaled[p] = scaled_of(ref_product[p]);
      ref_product[p] = longint'(nrx_preset_scale(CFG, p)) * ref_reciprocal;
    end
    half = longint'(agc_stat.amplitude) / 128;
    if (half > 255) half = 255;
    ref_reciprocal = reciprocal_of(half);
  endfunction

  function automatic void ref_edge(bit rst, bit dp);
    longint mains[NRX_PRESETS];
    int next;
    bit fail, relock, clear_acq, enter, done;
    int cause, timeout;
    bit sd;
    bit low_word;
    bit scale_ready;
    if (!rst) begin
      ref_reset(1);
      return;
    end
    if (!dp) begin
      ref_reset(0);
      load_drive();
      return;
    end
    mains_edge(mains);
    scale_ready = (ref_mean_age == ScaleDelay);
    if (agc_stat.amplitude == 0) ref_mean_age = 0;
    else if (ref_mean_age < ScaleDelay) ref_mean_age++;
    low_word = ref_low_word;
    ref_low_word = low_density;
    sd = agc_stat.signal_detect;
    next = ref_state;
    fail = 0;
    relock = 0;
    clear_acq = 0;
    cause = 0;
    timeout = acquiring(ref_state) ? int'(ctrl.timeout[ref_state-1]) : 0;
    case (ref_state)
      S_DETECT: done = sd;
      S_AGC: done = agc_stat.settled && scale_ready;
      S_PRESET: done = ctrl.preset_force || ref_step_timer == ScanLast;
      S_FREQ: done = cdr_stat.search_locked;
      S_PHASE: done = cdr_stat.phase_locked;
      S_ADAPT: done = (adapt_stat.settled | adapt_freeze) == AllGroups;
      default: done = 0;
    endcase
    // The rules of the notes, first match
    if (!ctrl.enable) begin
      next = S_IDLE;
    end else if (ctrl.restart) begin
      next = S_DETECT;
      clear_acq = 1;
    end else if (ref_state == S_IDLE) begin
      next = S_DETECT;
      clear_acq = 1;
    end else if (ref_state == S_FAIL) begin
      if (sd && ref_rearm) begin
        next = S_DETECT;
        clear_acq = 1;
      end
    end else if (ref_state == S_DATA) begin
      if (!sd) begin
        next   = S_DETECT;
        relock = 1;
      end
    end else if (ref_acq_timer >= longint'(ctrl.acq_limit)) begin
      next  = S_FAIL;
      fail  = 1;
      cause = 2;
    end else if (ref_state != S_DETECT && !sd) begin
      next   = S_DETECT;
      relock = 1;
    end else if (done) begin
      next = ref_state + 1;
    end else if (ref_state == S_AGC && timeout != 0 && ref_step_timer >= timeout) begin
      next = S_PRESET;
    end else if (ref_state == S_PHASE && timeout != 0 && ref_step_timer >= timeout) begin
      next = S_FREQ;
    end else if (timeout != 0 && ref_step_timer >= timeout) begin
      next  = S_FAIL;
      fail  = 1;
      cause = 1;
    end
    ref_score(int'(cdr_stat.word_failures), low_word);
    enter = (next != ref_state) || (ctrl.enable && ctrl.restart);
    if (next == S_IDLE || next == S_DATA) clear_acq = 1;
    // Timers
    if (enter || next == S_IDLE) ref_step_timer = 0;
    else if (ref_step_timer < 65535) ref_step_timer++;
    if (clear_acq) ref_acq_timer = 0;
    else if (acquiring(ref_state) && ref_acq_timer < 64'hffff_ffff) ref_acq_timer++;
    ref_rearm = !sd || (ref_rearm && next == S_FAIL);
    if (fail) begin
      ref_fail_state = ref_state;
      ref_fail_cause = cause;
    end
    ref_fail_event = fail;
    ref_relock = relock;
    ref_data_event = (next == S_DATA) && (ref_state != S_DATA);
    // Preset loads: one at the start of each slice of the scan, and the best
    // or forced one on the edge that leaves for FREQ
    ref_load = 0;
    if (ctrl.enable && ref_state == S_PRESET && next == S_FREQ) begin
      ref_load = 1;
      ref_load_index = ctrl.preset_force ? int'(ctrl.preset) : ref_best;
    end else if (ctrl.enable && next == S_PRESET && !ctrl.preset_force &&
                 ref_step_timer < NRX_PRESETS * PresetWords && ref_step_timer % PresetWords == 0) begin
      ref_load = 1;
      ref_load_index = int'(ref_step_timer) / PresetWords;
    end
    if (ref_load) begin
      ref_preset = ref_load_index;
      ref_load_main = mains[ref_load_index];
    end
    ref_state = next;
    load_drive();
  endfunction

  // The drive register loads what the table gives for the state after the edge
  function automatic void load_drive();
    nrx_cdr_ctrl_t c;
    nrx_seq_cmd_t  m;
    ref_outputs(c, m);
    ref_drive = c;
  endfunction

  // The seven registered fields from the drive, the rest from the register fields of now
  function automatic nrx_cdr_ctrl_t expected_cdr_of();
    nrx_cdr_ctrl_t c;
    c = cdr_ctrl_in;
    c.manual = ref_drive.manual;
    c.freeze = ref_drive.freeze;
    c.fast = ref_drive.fast;
    c.integral_en = ref_drive.integral_en;
    c.search = ref_drive.search;
    c.sweep = ref_drive.sweep;
    c.trust = ref_drive.trust;
    return c;
  endfunction

  // What a state drives, from the table of the notes
  function automatic void ref_outputs(output nrx_cdr_ctrl_t c, output nrx_seq_cmd_t m);
    c = cdr_ctrl_in;
    m = '0;
    m.adc_freeze = adc_freeze;
    if (!ctrl.enable) begin
      m.data_mode = manual_data_mode;
      m.agc_hold = manual_data_mode;
      m.agc_run = ctrl.adapt_manual;
      m.adapt_freeze = ctrl.adapt_manual ? '0 : AllGroups;
      return;
    end
    c.manual = 0;
    m.preset.load = ref_load;
    m.preset.index = ref_load ? NRX_PRESET_W'(ref_load_index) : '0;
    m.preset.main = ref_load ? NRX_COEF_W'(ref_load_main) : '0;
    // Sub-ADC loops: offset and gain from AGC on, skew from ADAPT on
    if (!ctrl.adc_manual) begin
      case (ref_state)
        S_AGC, S_PRESET, S_FREQ, S_PHASE: m.adc_freeze = 3'b100;
        S_ADAPT, S_DATA: m.adc_freeze = 3'b000;
        default: m.adc_freeze = 3'b111;
      endcase
    end
    // Gain loop on its data-mode rule from PRESET on
    m.agc_hold = ref_state >= S_PRESET && ref_state <= S_DATA;
    // data mode, gain loop, freezes; clock-recovery freeze, fast, integral,
    // search, sweep, trust
    case (ref_state)
      S_AGC: begin
        {m.data_mode, m.agc_run, m.adapt_freeze} = {1'b0, 1'b1, AllGroups};
        {c.freeze, c.fast, c.integral_en, c.search, c.sweep, c.trust} = 6'b110000;
      end
      S_PRESET: begin
        {m.data_mode, m.agc_run, m.adapt_freeze} = {1'b0, 1'b1, AllGroups};
        {c.freeze, c.fast, c.integral_en, c.search, c.sweep, c.trust} = 6'b110010;
      end
      S_FREQ: begin
        {m.data_mode, m.agc_run, m.adapt_freeze} = {1'b0, 1'b1, AllGroups};
        {c.freeze, c.fast, c.integral_en, c.search, c.sweep, c.trust} = 6'b010100;
      end
      S_PHASE: begin
        {m.data_mode, m.agc_run, m.adapt_freeze} = {1'b0, 1'b1, AllGroups};
        {c.freeze, c.fast, c.integral_en, c.search, c.sweep, c.trust} = 6'b011000;
      end
      S_ADAPT, S_DATA: begin
        m.data_mode = (ref_state == S_DATA);
        m.data_step = (ref_state == S_DATA);
        m.agc_run = 1;
        m.adapt_freeze = '0;
        {c.freeze, c.fast, c.integral_en, c.search, c.sweep, c.trust} = 6'b001001;
        m.update_hold = (ref_state == S_DATA) && low_density;
      end
      default: begin
        {m.data_mode, m.agc_run, m.adapt_freeze} = {1'b0, 1'b0, AllGroups};
        {c.freeze, c.fast, c.integral_en, c.search, c.sweep, c.trust} = 6'b110000;
      end
    endcase
  endfunction

  always @(posedge clk) ref_edge(rst_n, dp_rst_n);

  // CHECK
  int cycle = 0;
  int fail_events = 0;
  int relocks = 0;
  int errors = 0;
  int checks = 0;
  int loads = 0;
  int scaled_loads = 0;  // loads whose main cursor is neither 0 nor held at the top
  int visits[9];

  task automatic compare();
    nrx_cdr_ctrl_t expected_cdr;
    nrx_seq_cmd_t  expected_cmd;
    checks++;
    ref_outputs(expected_cdr, expected_cmd);
    expected_cdr = expected_cdr_of();
    if (cdr_ctrl_out !== expected_cdr || cmd !== expected_cmd) begin
      errors++;
      if (errors < 20)
        $error(
            "cycle %0d state %0d: cdr %h cmd %h, expected %h %h",
            cycle,
            ref_state,
            cdr_ctrl_out,
            cmd,
            expected_cdr,
            expected_cmd
        );
    end
    if (int'(stat.state) !== ref_state || longint'(stat.step_timer) !== ref_step_timer ||
        longint'(stat.acq_timer) !== ref_acq_timer || int'(stat.fail_state) !== ref_fail_state ||
        int'(stat.fail_cause) !== ref_fail_cause || stat.failed !== (ref_state == S_FAIL) ||
        stat.fail_event !== ref_fail_event || stat.relock !== ref_relock ||
        stat.data_event !== ref_data_event || int'(stat.preset) !== ref_preset) begin
      errors++;
      if (errors < 20)
        $error(
            "cycle %0d: state %0d step %0d acq %0d fail %0d/%0d/%0d event %0d relock %0d preset %0d, expected %0d %0d %0d %0d/%0d/%0d %0d %0d %0d",
            cycle,
            stat.state,
            stat.step_timer,
            stat.acq_timer,
            stat.failed,
            stat.fail_state,
            stat.fail_cause,
            stat.fail_event,
            stat.relock,
            stat.preset,
            ref_state,
            ref_step_timer,
            ref_acq_timer,
            ref_state == S_FAIL,
            ref_fail_state,
            ref_fail_cause,
            ref_fail_event,
            ref_relock,
            ref_preset
        );
    end
    visits[ref_state]++;
    if (cmd.preset.load) loads++;
    if (cmd.preset.load && cmd.preset.main > 0 && cmd.preset.main < 511) scaled_loads++;
  endtask

  // One edge: inputs set before the call are taken at the edge, and the state
  // after it is compared with the reference.
  // The gain loop's window moves the amplitude now and then, over the floor,
  // the lines the gain loop regulates, and the top of the table.
  int amplitude_changes = 0;
  bit amplitude_moves = 1'b1;

  task automatic tick();
    if (amplitude_moves && $urandom_range(63) == 0) begin
      amplitude_changes++;
      case ($urandom_range(3))
        0: agc_stat.amplitude = 16'($urandom_range(2047));
        1: agc_stat.amplitude = 16'($urandom_range(65535));
        default: agc_stat.amplitude = 16'($urandom_range(20 * 256, 70 * 256));
      endcase
    end
    @(negedge clk);
    cycle++;
    compare();
    if (stat.fail_event) fail_events++;
    if (stat.relock) relocks++;
    ctrl.restart = 1'b0;
  endtask

  function automatic void fail_check(bit ok, string what);
    if (!ok) begin
      errors++;
      $error("cycle %0d: %s", cycle, what);
    end
  endfunction

  // STIMULUS HELPERS
  function automatic void quiet_inputs();
    agc_stat = '0;
    agc_stat.amplitude = 16'(28 * 256);  // a window mean of a line the gain loop regulates
    cdr_stat = '0;
    adapt_stat = '0;
    adapt_freeze = '0;
    low_density = 1'b0;
  endfunction

  function automatic void setup_timers(int unsigned limit, int unsigned step_timeout,
                                       int unsigned phase_timeout);
    ctrl.enable = 1'b1;
    ctrl.acq_limit = limit;
    for (int i = 0; i < NRX_SEQ_STEPS; i++) ctrl.timeout[i] = 16'(step_timeout);
    ctrl.timeout[4] = 16'(phase_timeout);
  endfunction

  // Failure count of word k shaped by preset p, for the scan sections
  int failure_table[NRX_PRESETS][PresetWords];
  bit low_table[NRX_PRESETS][PresetWords];  // the word is below the density floor

  function automatic void random_failures(int low, int high);
    for (int p = 0; p < NRX_PRESETS; p++) begin
      for (int k = 0; k < PresetWords; k++) begin
        failure_table[p][k] = $urandom_range(high, low);
        low_table[p][k] = ($urandom_range(3) == 0);
      end
    end
  endfunction

  // A dense window of preset p from word first whose sum is total, all of it
  // in the first word
  function automatic void clean_window(int p, int first, int total);
    for (int k = first; k < first + ScoreWords; k++) begin
      failure_table[p][k] = (k == first) ? total : 0;
      low_table[p][k] = 0;
    end
  endfunction

  // The note's rule, applied to the whole table: fewest failures of a window
  // of ScoreWords dense words after the first eight, the sum saturated at
  // 255, 255 without such a window, the lowest score wins, the earlier on a tie.
  function automatic int chosen_preset();
    int best;
    int best_score;
    best = 0;
    best_score = 1 << 30;
    for (int p = 0; p < NRX_PRESETS; p++) begin
      int score;
      score = 255;
      for (int k = PresetSkip + ScoreWords - 1; k < PresetWords; k++) begin
        int  total;
        bit  dense;
        total = 0;
        dense = 1;
        for (int j = k - ScoreWords + 1; j <= k; j++) begin
          total += failure_table[p][j];
          dense &= !low_table[p][j];
        end
        if (total > 255) total = 255;
        if (dense && total < score) score = total;
      end
      if (score < best_score) begin
        best_score = score;
        best = p;
      end
    end
    return best;
  endfunction

  // Drives the indications of a lane that acquires: each step's condition
  // comes a few words after it was entered. In PRESET the failure count of
  // the word shaped by each loaded preset arrives LoadDelay cycles after the
  // load, and every other cycle sees 0, which would win if it were scored.
  // The word's density flag arrives one cycle before its count.
  task automatic healthy_inputs(int delay);
    int since;
    int since_low;
    agc_stat.signal_detect = 1'b1;
    agc_stat.settled = (stat.state == NRX_SEQ_AGC) && (stat.step_timer >= 16'(delay));
    cdr_stat.search_locked = (stat.state == NRX_SEQ_FREQ) && (stat.step_timer >= 16'(delay));
    cdr_stat.phase_locked = (stat.state == NRX_SEQ_PHASE) && (stat.step_timer >= 16'(delay));
    adapt_stat.settled = (stat.state == NRX_SEQ_ADAPT) && (stat.step_timer >= 16'(delay)) ?
        AllGroups : '0;
    cdr_stat.word_failures = '0;
    since = int'(stat.step_timer) - LoadDelay;
    if (stat.state == NRX_SEQ_PRESET && since >= 0 && since < NRX_PRESETS * PresetWords) begin
      cdr_stat.word_failures = 8'(failure_table[since/PresetWords][since%PresetWords]);
    end
    since_low = since + 1;
    if (stat.state == NRX_SEQ_PRESET && since_low >= 0 && since_low < NRX_PRESETS * PresetWords) begin
      low_density = low_table[since_low/PresetWords][since_low%PresetWords];
    end
  endtask

  // Runs a start-up from a restart to data mode and returns the preset loads seen
  task automatic start_up(output int load_count, output int last_load, output int preset_cycles);
    int start;
    ctrl.restart = 1'b1;
    tick();
    start = cycle;
    load_count = 0;
    last_load = -1;
    preset_cycles = 0;
    while (stat.state != NRX_SEQ_DATA && cycle < start + 3000) begin
      low_density = 1'($urandom_range(1));
      healthy_inputs(7);
      tick();
      if (stat.state == NRX_SEQ_PRESET) preset_cycles++;
      fail_check(cmd.agc_hold == (stat.state inside {[NRX_SEQ_PRESET : NRX_SEQ_DATA]}),
                 "start-up: the gain loop's data-mode rule outside PRESET to DATA");
      if (cmd.preset.load) begin
        load_count++;
        last_load = int'(cmd.preset.index);
        fail_check(cmd.adapt_freeze == AllGroups, "start-up: preset load while a group runs");
      end
    end
    fail_check(stat.state == NRX_SEQ_DATA, "start-up: data mode not reached");
  endtask

  initial begin
    int start;
    int entered;
    int events_before;
    int retries;
    int load_count;
    int last_load;
    int preset_cycles;
    int scans;
    rst_n = 1'b0;
    dp_rst_n = 1'b0;
    ctrl = '0;
    adc_freeze = 3'b111;
    cdr_ctrl_in = '0;
    manual_data_mode = 1'b0;
    quiet_inputs();
    ref_reset(1);
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    tick();
    dp_rst_n = 1'b1;
    tick();

    // Disabled: the register fields pass through
    for (int i = 0; i < 200; i++) begin
      cdr_ctrl_in = nrx_cdr_ctrl_t'({$urandom, $urandom, $urandom, $urandom});
      manual_data_mode = 1'($urandom_range(1));
      agc_stat.signal_detect = 1'($urandom_range(1));
      ctrl.adapt_manual = 1'($urandom_range(1));
      ctrl.preset_force = 1'($urandom_range(1));
      tick();
      fail_check(!cmd.preset.load, "disabled: preset load");
      fail_check(cmd.agc_hold == manual_data_mode,
                 "disabled: the gain loop's rule must follow the data-mode field");
    end
    ctrl.adapt_manual = 1'b0;
    ctrl.preset_force = 1'b0;

    // UNATTENDED START-UP WITH THE PRESET SCAN
    // The scan takes 264 cycles, loads presets 0 to 3 and then the one the
    // note's rule picks from the failure table. Random tables, a tie, a low
    // count in the skipped words, at both ends of the scored words and on a
    // low-density word, and a preset without a dense word.
    setup_timers(5000, 400, 30);
    quiet_inputs();
    for (int i = 0; i < 50; i++) tick();
    fail_check(stat.state == NRX_SEQ_DETECT, "start-up: waits in DETECT without a signal");
    scans = 0;
    for (int trial = 0; trial < 12; trial++) begin
      case (trial)
        0: random_failures(30, 30);  // every preset ties, so preset 0
        1: begin
          random_failures(20, 40);
          failure_table[2][3] = 0;  // skipped word
          clean_window(3, PresetWords - ScoreWords, 1);  // last scored window
        end
        2: begin
          random_failures(20, 40);
          clean_window(1, PresetSkip, 2);  // first scored window
          clean_window(2, PresetSkip, 2);  // a tie with a later preset
        end
        3: begin
          random_failures(20, 40);
          clean_window(1, 20, 0);  // a window with a low-density word is not scored
          low_table[1][20] = 1;
          clean_window(3, 40, 1);
        end
        4: begin
          random_failures(20, 40);
          for (int k = 0; k < PresetWords; k++) low_table[0][k] = 1;  // no dense word scores 255
        end
        default: random_failures(0, 128);
      endcase
      start_up(load_count, last_load, preset_cycles);
      scans++;
      fail_check(preset_cycles == ScanLast + 1, $sformatf(
                 "scan: PRESET lasted %0d cycles, expected %0d", preset_cycles, ScanLast + 1));
      fail_check(load_count == NRX_PRESETS + 1 && last_load == chosen_preset(), $sformatf(
                 "scan %0d: %0d loads, last %0d, expected %0d and preset %0d", trial, load_count,
                 last_load, NRX_PRESETS + 1, chosen_preset()));
      fail_check(int'(stat.preset) == chosen_preset(), "scan: status shows another preset");
    end
    fail_check(
        cmd.data_mode && cmd.adapt_freeze == '0 && !cdr_ctrl_out.fast &&
            cdr_ctrl_out.integral_en && cdr_ctrl_out.trust && !cdr_ctrl_out.sweep,
        "start-up: data mode drives the wrong modes");
    fail_check(cmd.adc_freeze == 3'b000, "start-up: a sub-ADC loop frozen in data mode");
    ctrl.adc_manual = 1'b1;
    tick();
    fail_check(cmd.adc_freeze == 3'b111, "adc_manual: the software freezes must decide");
    ctrl.adc_manual = 1'b0;
    for (int i = 0; i < 100; i++) begin
      healthy_inputs(7);
      low_density = 1'($urandom_range(1));
      tick();
      fail_check(cmd.update_hold == low_density, "data mode: update hold differs from the flag");
    end

    // FORCED PRESET
    // PRESET lasts one edge and the edge into FREQ loads the forced preset.
    for (int p = 0; p < NRX_PRESETS; p++) begin
      ctrl.preset_force = 1'b1;
      ctrl.preset = NRX_PRESET_W'(p);
      start_up(load_count, last_load, preset_cycles);
      fail_check(preset_cycles == 1 && load_count == 1 && last_load == p, $sformatf(
                 "forced preset %0d: PRESET %0d cycles, %0d loads, last %0d", p, preset_cycles,
                 load_count, last_load));
    end
    ctrl.preset_force = 1'b0;

    // A FROZEN GROUP'S SHARE OF ADAPT ENDS AT ONCE
    // With every group frozen by software ADAPT lasts one edge, and with one
    // group frozen the others must still settle.
    adapt_freeze = AllGroups;
    ctrl.preset_force = 1'b1;
    start = cycle;
    ctrl.restart = 1'b1;
    tick();
    entered = -1;
    while (stat.state != NRX_SEQ_DATA && cycle < start + 500) begin
      healthy_inputs(5);
      adapt_stat.settled = '0;
      tick();
      if (stat.state == NRX_SEQ_ADAPT && entered < 0) entered = cycle;
    end
    fail_check(entered >= 0 && stat.state == NRX_SEQ_DATA && cycle == entered + 1,
               "frozen groups: ADAPT must last one edge");
    for (int g = 0; g < NRX_GROUPS; g++) begin
      adapt_freeze = '0;
      adapt_freeze[g] = 1'b1;
      ctrl.restart = 1'b1;
      tick();
      start = cycle;
      while (stat.state != NRX_SEQ_ADAPT && cycle < start + 500) begin
        healthy_inputs(5);
        tick();
      end
      for (int i = 0; i < 20; i++) begin
        healthy_inputs(5);
        adapt_stat.settled = AllGroups;
        adapt_stat.settled[(g+1)%NRX_GROUPS] = 1'b0;
        adapt_stat.settled[g] = 1'b0;
        tick();
      end
      fail_check(stat.state == NRX_SEQ_ADAPT, $sformatf(
                 "frozen group %0d: ADAPT ended while another group had not settled", g));
      healthy_inputs(5);
      tick();
      tick();
      fail_check(stat.state == NRX_SEQ_DATA, $sformatf("frozen group %0d: data mode not reached", g
                 ));
    end
    adapt_freeze = '0;
    ctrl.preset_force = 1'b0;

    // AGC TIMEOUT GOES ON TO THE PRESETS
    setup_timers(5000, 40, 30);
    ctrl.restart = 1'b1;
    tick();
    start = cycle;
    entered = -1;
    while (stat.state != NRX_SEQ_PRESET && cycle < start + 500) begin
      healthy_inputs(5);
      agc_stat.settled = 1'b0;
      tick();
      if (stat.state == NRX_SEQ_AGC && entered < 0) entered = cycle;
    end
    fail_check(stat.state == NRX_SEQ_PRESET && cycle == entered + 41 && !stat.fail_event,
               $sformatf("AGC timeout: PRESET after %0d edges, expected 41", cycle - entered));

    // FIRST WINDOW AFTER A DATAPATH RESET
    // The gain loop's mean is 0 from the reset to its first window. A flat
    // line at code 0 settles on that window, whose amplitude comes one edge
    // ahead of the flag, so the gain step lasts ScaleDelay edges of the flag
    // and preset 0 is loaded with the main cursor of that mean by the rule of
    // the notes, not with the table's. With the mean in, a relock ends the
    // gain step on the first edge of the flag.
    begin
      int     mean_half;
      int     expected_main;
      int     table_main;
      int     flagged;
      int     preset0_main;
      amplitude_moves = 1'b0;
      setup_timers(5000, 400, 30);
      quiet_inputs();
      agc_stat.amplitude = '0;
      dp_rst_n = 1'b0;
      tick();
      dp_rst_n = 1'b1;
      agc_stat.signal_detect = 1'b1;
      start = cycle;
      while (stat.state != NRX_SEQ_AGC && cycle < start + 100) tick();
      repeat (6) tick();
      mean_half = 76;  // 38 LSB
      agc_stat.amplitude = 16'(mean_half * 128);
      tick();
      agc_stat.settled = 1'b1;
      flagged = 0;
      preset0_main = -1;
      while (stat.state == NRX_SEQ_AGC && flagged < 20) begin
        tick();
        flagged++;
        if (cmd.preset.load && cmd.preset.index == '0) preset0_main = int'(cmd.preset.main);
      end
      expected_main = int'(scaled_of(longint'(nrx_preset_scale(CFG, 0)) * reciprocal_of(mean_half)));
      table_main = int'(nrx_preset_tap(CFG, 0, CFG.pre_taps));
      fail_check(flagged == ScaleDelay && stat.state == NRX_SEQ_PRESET, $sformatf(
                 "first window: the gain step lasted %0d edges with the flag set, expected %0d",
                 flagged, ScaleDelay));
      fail_check(expected_main > table_main + table_main / 8, $sformatf(
                 "first window: a mean of %0d half LSB gives %0d, inside the band of %0d",
                 mean_half, expected_main, table_main));
      fail_check(preset0_main == expected_main, $sformatf(
                 "first window: preset 0 loaded with main cursor %0d, expected %0d (table %0d)",
                 preset0_main, expected_main, table_main));
      agc_stat.signal_detect = 1'b0;
      tick();
      agc_stat.signal_detect = 1'b1;
      tick();
      tick();
      fail_check(stat.state == NRX_SEQ_PRESET && cmd.preset.load && cmd.preset.index == '0,
                 "first window: with the mean in, the relock's gain step must end at once");
      agc_stat.settled = 1'b0;
      amplitude_moves = 1'b1;
    end

    // LATE TRANSMITTER
    // The signal stays off past the limit, then comes on, and the lane reaches
    // data mode without a reset or a restart.
    setup_timers(3000, 0, 30);
    quiet_inputs();
    ctrl.restart = 1'b1;
    tick();
    start = cycle;
    events_before = fail_events;
    while (stat.state != NRX_SEQ_FAIL && cycle < start + 5000) tick();
    fail_check(cycle == start + 3001, $sformatf(
               "late transmitter: failure %0d edges after the restart, expected 3001", cycle - start
               ));
    fail_check(stat.fail_cause == NRX_FAIL_LIMIT && stat.fail_state == NRX_SEQ_DETECT,
               "late transmitter: cause is not the limit in DETECT");
    repeat (500) tick();
    fail_check(stat.state == NRX_SEQ_FAIL, "late transmitter: failure not held");
    start = cycle;
    while (stat.state != NRX_SEQ_DATA && cycle < start + 3000) begin
      healthy_inputs(9);
      tick();
    end
    fail_check(stat.state == NRX_SEQ_DATA, "late transmitter: data mode not reached");
    fail_check(fail_events == events_before + 1, "late transmitter: one failure event expected");

    // INTERMITTENT SIGNAL
    // The signal drops and returns before each step ends; the relocks keep the
    // timer, so the lane fails at the limit with the interrupt.
    setup_timers(2000, 0, 30);
    quiet_inputs();
    ctrl.restart = 1'b1;
    tick();
    start = cycle;
    events_before = fail_events;
    while (stat.state != NRX_SEQ_FAIL && cycle < start + 4000) begin
      healthy_inputs(20);
      agc_stat.signal_detect = ((cycle - start) % 37) < 30;
      tick();
      fail_check(stat.state != NRX_SEQ_DATA, "intermittent: reached data mode");
    end
    fail_check(cycle == start + 2001, $sformatf(
               "intermittent: failure %0d edges after the restart, expected 2001", cycle - start));
    fail_check(stat.fail_cause == NRX_FAIL_LIMIT, "intermittent: cause is not the limit");
    fail_check(fail_events == events_before + 1, "intermittent: no failure event");
    agc_stat.signal_detect = 1'b0;
    repeat (300) tick();
    fail_check(stat.state == NRX_SEQ_FAIL, "intermittent: failure left without a new signal");

    // EXPIRY ON THE SAME EDGE AS LOSS OF SIGNAL
    setup_timers(400, 0, 1000);
    ctrl.preset_force = 1'b1;
    ctrl.restart = 1'b1;
    tick();
    start = cycle;
    while (cycle < start + 400) begin
      healthy_inputs(3);
      cdr_stat.phase_locked = 1'b0;
      tick();
    end
    fail_check(stat.state == NRX_SEQ_PHASE && stat.acq_timer == 32'd400,
               "same edge: PHASE with the timer at 400 expected");
    healthy_inputs(3);
    agc_stat.signal_detect = 1'b0;
    tick();
    fail_check(
        stat.state == NRX_SEQ_FAIL && stat.fail_cause == NRX_FAIL_LIMIT &&
                   stat.fail_event && !stat.relock,
        "same edge: expiry must win over the loss");
    ctrl.preset_force = 1'b0;

    // A signal that returns on the failing edge leaves the failure at the next edge
    setup_timers(100, 0, 1000);
    ctrl.restart = 1'b1;
    agc_stat.signal_detect = 1'b0;
    tick();
    repeat (100) tick();
    agc_stat.signal_detect = 1'b1;
    tick();
    fail_check(stat.state == NRX_SEQ_FAIL, "rise on the failing edge: failure expected first");
    tick();
    fail_check(stat.state == NRX_SEQ_DETECT && stat.acq_timer == 0,
               "rise on the failing edge: DETECT with the timer cleared expected");

    // PHASE TIMEOUT SEARCHES AGAIN
    // The phase never locks at the first two grid points: each PHASE visit
    // ends 41 edges after it was entered, back in FREQ, with no failure and
    // the acquisition timer still counting. The third visit locks.
    setup_timers(100000, 0, 40);
    quiet_inputs();
    random_failures(0, 128);
    ctrl.restart = 1'b1;
    tick();
    start = cycle;
    retries = 0;
    events_before = fail_events;
    entered = -1;
    while (stat.state != NRX_SEQ_DATA && stat.state != NRX_SEQ_FAIL && cycle < start + 3000) begin
      nrx_seq_state_e previous;
      healthy_inputs(6);
      if (retries < 2) cdr_stat.phase_locked = 1'b0;
      previous = stat.state;
      tick();
      if (stat.state == NRX_SEQ_PHASE && previous != NRX_SEQ_PHASE) entered = cycle;
      if (stat.state == NRX_SEQ_FREQ && previous == NRX_SEQ_PHASE) begin
        retries++;
        fail_check(cycle == entered + 41, $sformatf(
                   "phase timeout: PHASE left after %0d edges, expected 41", cycle - entered));
        fail_check(stat.acq_timer == 32'(cycle - start),
                   "phase timeout: acquisition timer cleared");
        fail_check(!cmd.preset.load, "phase timeout: a preset load on the return to FREQ");
      end
    end
    fail_check(
        retries == 2 && stat.state == NRX_SEQ_DATA && fail_events == events_before, $sformatf(
        "phase timeout: %0d retries, state %0d, expected 2 and data mode", retries, stat.state));

    // RESTART AND EXPIRY ON ONE EDGE
    setup_timers(200, 0, 1000);
    ctrl.restart = 1'b1;
    quiet_inputs();
    tick();
    repeat (200) tick();
    ctrl.restart = 1'b1;
    tick();
    fail_check(stat.state == NRX_SEQ_DETECT && stat.acq_timer == 0 && !stat.fail_event,
               "restart and expiry: the restart must win");

    // LOSS OF SIGNAL AND A STEP TIMEOUT ON ONE EDGE
    setup_timers(100000, 50, 1000);
    ctrl.restart = 1'b1;
    tick();
    agc_stat.signal_detect = 1'b1;
    tick();
    fail_check(stat.state == NRX_SEQ_AGC, "loss and timeout: AGC expected");
    agc_stat.settled = 1'b1;
    ctrl.preset_force = 1'b1;
    tick();
    tick();
    agc_stat.settled = 1'b0;
    fail_check(stat.state == NRX_SEQ_FREQ, "loss and timeout: FREQ expected");
    repeat (50) tick();
    agc_stat.signal_detect = 1'b0;
    tick();
    fail_check(stat.state == NRX_SEQ_DETECT && stat.relock && !stat.fail_event,
               "loss and timeout: relock expected");
    ctrl.preset_force = 1'b0;

    // LOSS OF SIGNAL IN THE SCAN
    // The scan is left on a relock, and the next one starts again from preset 0.
    setup_timers(100000, 0, 1000);
    random_failures(0, 128);
    ctrl.restart = 1'b1;
    tick();
    start = cycle;
    while (!(stat.state == NRX_SEQ_PRESET && stat.step_timer == 16'd100) && cycle < start + 500) begin
      healthy_inputs(3);
      tick();
    end
    agc_stat.signal_detect = 1'b0;
    tick();
    fail_check(stat.state == NRX_SEQ_DETECT && stat.relock && !cmd.preset.load,
               "scan relock: DETECT without a load expected");
    while (stat.state != NRX_SEQ_PRESET && cycle < start + 1000) begin
      healthy_inputs(3);
      tick();
    end
    fail_check(cmd.preset.load && cmd.preset.index == '0, "scan relock: preset 0 not loaded first");

    // Disabled sequencer holds every group unless adapt_manual is set
    ctrl.adapt_manual = 1'b1;
    tick();
    fail_check(cmd.adapt_freeze == AllGroups, "adapt_manual: must not act while enabled");
    ctrl.enable = 1'b0;
    tick();
    fail_check(cmd.adapt_freeze == '0, "disabled with adapt_manual: no freeze expected");
    ctrl.adapt_manual = 1'b0;
    tick();
    fail_check(cmd.adapt_freeze == AllGroups, "disabled: every group frozen expected");
    adc_freeze = 3'b010;
    tick();
    fail_check(cmd.adc_freeze == 3'b010, "disabled: sub-ADC freezes differ from the software bits");

    // RANDOM TRAFFIC
    // Indications, freezes, restarts, enables, resets, failure counts and
    // timer values change at random, biased so that every state is visited.
    quiet_inputs();
    for (int i = 0; i < RandomCycles; i++) begin
      if (i % 2000 == 0) begin
        setup_timers($urandom_range(600, 0), $urandom_range(60, 0), $urandom_range(40, 0));
        ctrl.timeout[2] = ($urandom_range(3) == 0) ? 16'($urandom_range(300)) : '0;
        ctrl.enable = ($urandom_range(7) != 0);
      end
      if ($urandom_range(40) == 0) agc_stat.signal_detect = !agc_stat.signal_detect;
      if ($urandom_range(6) == 0) agc_stat.settled = 1'($urandom_range(1));
      if ($urandom_range(6) == 0) cdr_stat.search_locked = 1'($urandom_range(1));
      if ($urandom_range(6) == 0) cdr_stat.phase_locked = 1'($urandom_range(1));
      if ($urandom_range(6) == 0) adapt_stat.settled = NRX_GROUPS'($urandom);
      if ($urandom_range(40) == 0) adapt_freeze = NRX_GROUPS'($urandom);
      cdr_stat.word_failures = 8'($urandom_range(128));
      if ($urandom_range(700) == 0) ctrl.restart = 1'b1;
      if ($urandom_range(3000) == 0) ctrl.enable = !ctrl.enable;
      if ($urandom_range(500) == 0) ctrl.adapt_manual = !ctrl.adapt_manual;
      if ($urandom_range(500) == 0) ctrl.adc_manual = !ctrl.adc_manual;
      if ($urandom_range(300) == 0) ctrl.preset_force = !ctrl.preset_force;
      if ($urandom_range(100) == 0) ctrl.preset = NRX_PRESET_W'($urandom);
      if ($urandom_range(60) == 0) adc_freeze = 3'($urandom_range(7));
      if ($urandom_range(20) == 0)
        cdr_ctrl_in = nrx_cdr_ctrl_t'({$urandom, $urandom, $urandom, $urandom});
      manual_data_mode = 1'($urandom_range(1));
      low_density = 1'($urandom_range(1));
      dp_rst_n = ($urandom_range(2500) != 0);
      if ($urandom_range(15000) == 0) begin
        rst_n = 1'b0;
        tick();
        rst_n = 1'b1;
      end
      tick();
    end

    for (int s = 0; s < 9; s++) begin
      fail_check(visits[s] > 0, $sformatf("state %0d never visited", s));
    end
    fail_check(scans == 12, "not every scan ran");
    fail_check(amplitude_changes > 0 && scaled_loads > 0, "no load scaled inside the tap range");
    fail_check(scaled_mains > 0 && band_mains > 0, "the band or the scaling never applied");
    $display("seq tb: %0d edges checked, %0d errors, %0d failures, %0d relocks, %0d preset loads",
             checks, errors, fail_events, relocks, loads);
    $display("  %0d amplitude changes, %0d loads scaled inside the tap range, %0d / %0d main cursors kept / scaled",
             amplitude_changes, scaled_loads, band_mains, scaled_mains);
    $display("  visits by state: %p", visits);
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
