// Unit testbench of the sequencer against an edge-by-edge reference of its notes.
`timescale 1ns / 1ps

module tb;
  import nrx_pkg::*;

  localparam nrx_cfg_t CFG = NRX_CFG_LR_P8;
  localparam int RandomCycles = 60000;
  localparam int WatchdogCycles = 200000;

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
  nrx_level_table_t                  level_table;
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
      .table_i           (level_table),
      .low_density_i     (low_density),
      .cdr_ctrl_o        (cdr_ctrl_out),
      .cmd_o             (cmd),
      .stat_o            (stat)
  );

  always #1 clk = !clk;

  // REFERENCE
  // Written from the unit notes: the transition list in its order, the timer
  // rules, the table of what each state drives and the lock-error formula.
  typedef enum int {
    S_IDLE   = 0,
    S_DETECT = 1,
    S_AGC    = 2,
    S_FREQ   = 3,
    S_PHASE  = 4,
    S_FFE    = 5,
    S_LEVELS = 6,
    S_TARGET = 7,
    S_DATA   = 8,
    S_FAIL   = 9
  } ref_state_e;

  int     ref_state;
  longint ref_step_timer;
  longint ref_acq_timer;
  bit     ref_rearm;
  int     ref_fail_state;
  int     ref_fail_cause;  // 0 none, 1 step, 2 limit
  bit     ref_fail_event;
  bit     ref_relock;
  bit     ref_data_event;
  int     ref_lock_error;  // derived from the table before the edge
  int     ref_trim;
  int     ref_spacing;  // the spacing register
  nrx_cdr_ctrl_t ref_drive;  // the registered clock-recovery fields
  bit     ref_aid;  // start-up aid of the current cycle
  bit     ref_second;  // second pass after the aid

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
    ref_aid = 0;
    ref_second = 0;
    if (port) begin
      ref_lock_error = 24;
      ref_trim = 1;
      ref_spacing = 64;
      ref_drive = '0;
      ref_drive.fast = 1;
      ref_drive.lock_error = 8;
      ref_drive.lock_limit = 1536;
      ref_drive.gain_trim = 0;
    end
  endfunction

  function automatic bit acquiring(int state);
    return state >= S_DETECT && state <= S_TARGET;
  endfunction

  function automatic int spacing_of(nrx_level_table_t t);
    int spacing;
    spacing = 1000;
    for (int m = 0; m < 3; m++) begin
      int d;
      d = int'($signed(t.level[m+1])) - int'($signed(t.level[m]));
      if (d < spacing) spacing = d;
    end
    return (spacing < 0) ? 0 : spacing;
  endfunction

  function automatic int lock_error_of(int spacing);
    return (3 * spacing) / 8;
  endfunction

  // The trim rule in real arithmetic, rounded half up and clamped
  function automatic int trim_of(int spacing);
    real exact;
    int  rounded;
    if (spacing <= 0) return 15;
    exact   = 69120.0 / (real'(spacing) * real'(spacing)) - 16.0;
    rounded = int'($floor(exact + 0.5));
    if (rounded < 0) rounded = 0;
    if (rounded > 15) rounded = 15;
    return rounded;
  endfunction

  function automatic void ref_edge(bit rst, bit dp);
    int next;
    bit fail, relock, clear_acq, enter, done;
    int cause, timeout;
    bit sd;
    if (!rst) begin
      ref_reset(1);
      return;
    end
    // The derived values come from the spacing register before it loads
    ref_lock_error = lock_error_of(ref_spacing);
    ref_trim = trim_of(ref_spacing);
    ref_spacing = spacing_of(level_table);
    if (!dp) begin
      ref_reset(0);
      load_drive();
      return;
    end
    sd = agc_stat.signal_detect;
    next = ref_state;
    fail = 0;
    relock = 0;
    clear_acq = 0;
    cause = 0;
    timeout = acquiring(ref_state) ? int'(ctrl.timeout[ref_state-1]) : 0;
    case (ref_state)
      S_DETECT: done = sd;
      S_AGC: done = agc_stat.settled;
      S_FREQ: done = cdr_stat.search_locked;
      S_PHASE: done = cdr_stat.phase_locked;
      S_FFE: done = (adapt_stat.settled[NRX_GROUP_FFE] && !ref_aid) || adapt_freeze[NRX_GROUP_FFE];
      S_LEVELS: done = adapt_stat.settled[NRX_GROUP_LEVELS] || adapt_freeze[NRX_GROUP_LEVELS];
      S_TARGET: done = adapt_stat.settled[NRX_GROUP_TARGET] || adapt_freeze[NRX_GROUP_TARGET];
      default: done = 0;
    endcase
    // Rules 1 to 12 of the notes, first match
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
    end else if (ref_state == S_FFE && !ref_aid && !ref_second && ctrl.blind_words != 0 &&
                 !adapt_freeze[NRX_GROUP_FFE]) begin
      next = S_FREQ;
    end else if (done) begin
      next = ref_state + 1;
    end else if (ref_state == S_PHASE && timeout != 0 && ref_step_timer >= timeout) begin
      next = S_FREQ;
    end else if (timeout != 0 && ref_step_timer >= timeout) begin
      next  = S_FAIL;
      fail  = 1;
      cause = 1;
    end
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
    ref_aid = (next == S_FFE) && !ref_second && (ref_step_timer < longint'(ctrl.blind_words));
    if (next == S_IDLE || next == S_DETECT || next == S_FAIL) ref_second = 0;
    else if (ref_state == S_FFE && next == S_FREQ) ref_second = 1;
    else if (ref_state == S_FREQ && next == S_PHASE &&
             longint'(cdr_stat.search_best) <= longint'(cdr_ctrl_in.lock_limit))
      ref_second = 1;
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

  // The eight registered fields from the drive, the rest from the register fields of now
  function automatic nrx_cdr_ctrl_t expected_cdr_of();
    nrx_cdr_ctrl_t c;
    c = cdr_ctrl_in;
    c.manual = ref_drive.manual;
    c.freeze = ref_drive.freeze;
    c.fast = ref_drive.fast;
    c.integral_en = ref_drive.integral_en;
    c.search = ref_drive.search;
    c.lock_error = ref_drive.lock_error;
    c.lock_limit = ref_drive.lock_limit;
    c.gain_trim = ref_drive.gain_trim;
    return c;
  endfunction

  // What a state drives, from the table of the notes
  function automatic void ref_outputs(output nrx_cdr_ctrl_t c, output nrx_seq_cmd_t m);
    c = cdr_ctrl_in;
    m = '0;
    m.adc_freeze = adc_freeze;
    if (!ctrl.enable) begin
      m.data_mode = manual_data_mode;
      m.agc_run = ctrl.adapt_manual;
      m.adapt_freeze = ctrl.adapt_manual ? 3'b000 : 3'b111;
      return;
    end
    c.manual = 0;
    c.lock_error = 8'(ref_lock_error);
    if (!ctrl.trim_manual) c.gain_trim = 4'(ref_trim);
    if (ctrl.blind_words != 0 && !adapt_freeze[NRX_GROUP_FFE]) c.lock_limit = 16'hffff;
    // Sub-ADC loops: offset from AGC on, skew from FFE on, gain from software
    if (!ctrl.adc_manual) begin
      case (ref_state)
        S_AGC, S_FREQ, S_PHASE: {m.adc_freeze[2], m.adc_freeze[0]} = 2'b10;
        S_FFE, S_LEVELS, S_TARGET, S_DATA: {m.adc_freeze[2], m.adc_freeze[0]} = 2'b00;
        default: {m.adc_freeze[2], m.adc_freeze[0]} = 2'b11;
      endcase
    end
    case (ref_state)
      S_AGC: begin
        {m.data_mode, m.agc_run, m.adapt_freeze} = {1'b0, 1'b1, 3'b111};
        {c.freeze, c.fast, c.integral_en, c.search} = 4'b1100;
      end
      S_FREQ: begin
        {m.data_mode, m.agc_run, m.adapt_freeze} = {1'b0, 1'b1, 3'b111};
        {c.freeze, c.fast, c.integral_en, c.search} = 4'b0101;
      end
      S_PHASE: begin
        {m.data_mode, m.agc_run, m.adapt_freeze} = {1'b0, 1'b1, 3'b111};
        {c.freeze, c.fast, c.integral_en, c.search} = 4'b0110;
      end
      S_FFE, S_LEVELS, S_TARGET, S_DATA: begin
        m.data_mode = (ref_state == S_DATA);
        m.agc_run = 1;
        // Freeze bits by group index: FFE 0, TARGET 1, LEVELS 2
        m.adapt_freeze[NRX_GROUP_FFE] = 0;
        m.adapt_freeze[NRX_GROUP_TARGET] = 0;
        m.adapt_freeze[NRX_GROUP_LEVELS] = 0;
        m.adapt_blind = ref_aid;
        {c.freeze, c.fast, c.integral_en, c.search} = 4'b0010;
        m.update_hold = (ref_state == S_DATA) && low_density;
      end
      default: begin
        {m.data_mode, m.agc_run, m.adapt_freeze} = {1'b0, 1'b0, 3'b111};
        {c.freeze, c.fast, c.integral_en, c.search} = 4'b1100;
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
  int visits[10];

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
        stat.data_event !== ref_data_event) begin
      errors++;
      if (errors < 20)
        $error(
            "cycle %0d: state %0d step %0d acq %0d fail %0d/%0d/%0d event %0d relock %0d, expected %0d %0d %0d %0d/%0d/%0d %0d %0d",
            cycle,
            stat.state,
            stat.step_timer,
            stat.acq_timer,
            stat.failed,
            stat.fail_state,
            stat.fail_cause,
            stat.fail_event,
            stat.relock,
            ref_state,
            ref_step_timer,
            ref_acq_timer,
            ref_state == S_FAIL,
            ref_fail_state,
            ref_fail_cause,
            ref_fail_event,
            ref_relock
        );
    end
    visits[ref_state]++;
  endtask

  // One edge: inputs set before the call are taken at the edge, and the state
  // after it is compared with the reference.
  task automatic tick();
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
    cdr_stat = '0;
    adapt_stat = '0;
    adapt_freeze = '0;
    low_density = 1'b0;
  endfunction

  function automatic void random_table();
    int level[4];
    level[0] = -int'($urandom_range(128, 40));
    level[1] = -int'($urandom_range(40, 0));
    level[2] = int'($urandom_range(40, 0));
    level[3] = int'($urandom_range(127, 40));
    if ($urandom_range(9) == 0) level[2] = level[1] - int'($urandom_range(5));
    for (int m = 0; m < 4; m++) level_table.level[m] = NRX_LVL_W'(level[m]);
  endfunction

  function automatic void setup_timers(int unsigned limit, int unsigned step_timeout,
                                       int unsigned phase_timeout, int unsigned blind = 0);
    ctrl.enable = 1'b1;
    ctrl.acq_limit = limit;
    for (int i = 0; i < NRX_SEQ_STEPS; i++) ctrl.timeout[i] = 16'(step_timeout);
    ctrl.timeout[3]  = 16'(phase_timeout);
    ctrl.blind_words = 16'(blind);
  endfunction

  // Drives the indications of a lane that acquires: each step's condition
  // comes a few words after it was entered. The first search sees a closed
  // eye unless closed_eye is cleared.
  bit closed_eye = 1'b1;

  task automatic healthy_inputs(int delay);
    agc_stat.signal_detect = 1'b1;
    cdr_stat.search_best = closed_eye ? 24'hFFFFFF : 24'd0;
    agc_stat.settled = (stat.state == NRX_SEQ_AGC) && (stat.step_timer >= 16'(delay));
    cdr_stat.search_locked = (stat.state == NRX_SEQ_FREQ) && (stat.step_timer >= 16'(delay));
    cdr_stat.phase_locked = (stat.state == NRX_SEQ_PHASE) && (stat.step_timer >= 16'(delay));
    adapt_stat.settled = '0;
    if (stat.step_timer >= 16'(delay)) begin
      if (stat.state == NRX_SEQ_FFE) adapt_stat.settled[NRX_GROUP_FFE] = 1'b1;
      if (stat.state == NRX_SEQ_LEVELS) adapt_stat.settled[NRX_GROUP_LEVELS] = 1'b1;
      if (stat.state == NRX_SEQ_TARGET) adapt_stat.settled[NRX_GROUP_TARGET] = 1'b1;
    end
  endtask


  initial begin
    int start;
    int entered;
    int events_before;
    int aid_cycles;
    int ffe_cycles;
    int retries;
    rst_n = 1'b0;
    dp_rst_n = 1'b0;
    ctrl = '0;
    adc_freeze = 3'b111;
    cdr_ctrl_in = '0;
    manual_data_mode = 1'b0;
    quiet_inputs();
    level_table = '0;
    random_table();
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
      ctrl.trim_manual = 1'($urandom_range(1));
      random_table();
      tick();
    end
    ctrl.adapt_manual = 1'b0;
    ctrl.trim_manual  = 1'b0;

    // UNATTENDED STARTUP
    // The FFE group reports settled during the aid, which must not end the
    // step. The end of the aid returns to FREQ once, and the second FFE visit
    // has no aid.
    setup_timers(5000, 400, 30, 25);
    quiet_inputs();
    for (int i = 0; i < 50; i++) tick();
    fail_check(stat.state == NRX_SEQ_DETECT, "startup: waits in DETECT without a signal");
    start = cycle;
    aid_cycles = 0;
    ffe_cycles = 0;
    retries = 0;
    while (stat.state != NRX_SEQ_DATA && cycle < start + 2000) begin
      nrx_seq_state_e previous;
      healthy_inputs(7);
      low_density = 1'($urandom_range(1));
      previous = stat.state;
      tick();
      if (cmd.adapt_blind) aid_cycles++;
      if (stat.state == NRX_SEQ_FFE) ffe_cycles++;
      if (previous == NRX_SEQ_FFE && stat.state == NRX_SEQ_FREQ) retries++;
    end
    fail_check(stat.state == NRX_SEQ_DATA, "startup: data mode not reached");
    // 26 cycles of the first visit (the aid and the edge that leaves) and 8 of
    // the second (settled from a step timer of 7)
    fail_check(aid_cycles == 25 && ffe_cycles == 34 && retries == 1, $sformatf(
               "startup: aid on for %0d cycles, FFE for %0d, %0d returns to FREQ, expected 25, 34 and 1",
               aid_cycles,
               ffe_cycles,
               retries
               ));
    fail_check(
        cmd.data_mode && cmd.adapt_freeze == '0 && !cdr_ctrl_out.fast && cdr_ctrl_out.integral_en,
        "startup: data mode drives the wrong modes");
    fail_check(cmd.adc_freeze == 3'b010, "startup: sub-ADC offset or skew loop frozen in data mode");
    ctrl.adc_manual = 1'b1;
    tick();
    fail_check(cmd.adc_freeze == 3'b111, "adc_manual: the software freezes must decide");
    ctrl.adc_manual = 1'b0;

    // OPEN EYE AT THE FIRST SEARCH
    // A best count within the lock limit skips the aid and the second search.
    closed_eye = 1'b0;
    ctrl.restart = 1'b1;
    tick();
    start = cycle;
    aid_cycles = 0;
    ffe_cycles = 0;
    retries = 0;
    while (stat.state != NRX_SEQ_DATA && cycle < start + 2000) begin
      nrx_seq_state_e previous;
      healthy_inputs(7);
      previous = stat.state;
      tick();
      if (cmd.adapt_blind) aid_cycles++;
      if (stat.state == NRX_SEQ_FFE) ffe_cycles++;
      if (previous == NRX_SEQ_FFE && stat.state == NRX_SEQ_FREQ) retries++;
    end
    fail_check(stat.state == NRX_SEQ_DATA && aid_cycles == 0 && ffe_cycles == 8 && retries == 0,
               $sformatf("open eye: aid %0d cycles, FFE %0d, %0d returns, expected 0, 8 and 0",
                         aid_cycles, ffe_cycles, retries));
    closed_eye = 1'b1;
    for (int i = 0; i < 100; i++) begin
      healthy_inputs(7);
      low_density = 1'($urandom_range(1));
      tick();
      fail_check(cmd.update_hold == low_density, "data mode: update hold differs from the flag");
    end

    // A FROZEN GROUP'S STEP ENDS AT ONCE
    // Each group in turn is frozen by software and never settles, while the
    // other groups settle as usual.
    for (int g = 0; g < NRX_GROUPS; g++) begin
      nrx_seq_state_e frozen_state;
      frozen_state = (g == NRX_GROUP_FFE) ? NRX_SEQ_FFE :
          (g == NRX_GROUP_LEVELS) ? NRX_SEQ_LEVELS : NRX_SEQ_TARGET;
      ctrl.restart = 1'b1;
      tick();
      adapt_freeze = '0;
      adapt_freeze[g] = 1'b1;
      entered = -1;
      start = cycle;
      while (stat.state != NRX_SEQ_FAIL && stat.state != NRX_SEQ_DATA && cycle < start + 5000) begin
        healthy_inputs(5);
        adapt_stat.settled[g] = 1'b0;
        tick();
        if (stat.state == frozen_state && entered < 0) entered = cycle;
        if (entered >= 0 && cycle == entered + 1)
          fail_check(stat.state != frozen_state, $sformatf(
                     "frozen group %0d: its step lasted more than one edge", g));
      end
      fail_check(entered >= 0, $sformatf("frozen group %0d: its step was never entered", g));
      fail_check(stat.state == NRX_SEQ_DATA, $sformatf("frozen group %0d: data mode not reached", g
                 ));
    end
    adapt_freeze = '0;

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
    // Loss of signal does not leave the failure while the signal stays low
    agc_stat.signal_detect = 1'b0;
    repeat (300) tick();
    fail_check(stat.state == NRX_SEQ_FAIL, "intermittent: failure left without a new signal");

    // EXPIRY ON THE SAME EDGE AS LOSS OF SIGNAL
    setup_timers(400, 0, 1000);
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
    repeat (50) tick();
    agc_stat.signal_detect = 1'b0;
    tick();
    fail_check(stat.state == NRX_SEQ_DETECT && stat.relock, "loss and timeout: relock expected");

    // GAIN TRIM OF EVERY SPACING
    // Evenly spaced levels from -128 give every spacing from 0 to 85, and a
    // crossed pair gives a negative one. The trim of the clock-recovery notes
    // is 14 at a spacing of 48 and 1 at 64.
    setup_timers(100000, 0, 1000);
    quiet_inputs();
    for (int spacing = -3; spacing <= 85; spacing++) begin
      for (int m = 0; m < 4; m++) level_table.level[m] = NRX_LVL_W'(-128 + m * spacing + ((spacing < 0) ? 40 : 0));
      tick();
      tick();
      fail_check(cdr_ctrl_out.gain_trim == 4'(trim_of(spacing_of(level_table))), $sformatf(
                 "trim: %0d at spacing %0d, expected %0d", cdr_ctrl_out.gain_trim, spacing,
                 trim_of(spacing_of(level_table))));
      if (spacing == 48 || spacing == 64) begin
        fail_check(cdr_ctrl_out.gain_trim == ((spacing == 48) ? 4'd14 : 4'd1), $sformatf(
                   "trim: %0d at spacing %0d differs from the clock-recovery notes",
                   cdr_ctrl_out.gain_trim, spacing));
      end
    end
    // Software trim while enabled, and the adapt-manual field without effect
    ctrl.trim_manual  = 1'b1;
    ctrl.adapt_manual = 1'b1;
    cdr_ctrl_in.gain_trim = 4'd9;
    tick();
    fail_check(cdr_ctrl_out.gain_trim == 4'd9, "trim: register trim not used while trim_manual is set");
    fail_check(cmd.adapt_freeze == 3'b111, "adapt_manual: must not act while the sequencer is enabled");
    ctrl.trim_manual  = 1'b0;
    ctrl.adapt_manual = 1'b0;
    // A disabled sequencer holds every group unless adapt_manual is set
    ctrl.enable = 1'b0;
    tick();
    fail_check(cmd.adapt_freeze == 3'b111 && cdr_ctrl_out.gain_trim == 4'd9,
               "disabled: every group frozen and the register trim expected");
    ctrl.adapt_manual = 1'b1;
    tick();
    fail_check(cmd.adapt_freeze == 3'b000, "disabled with adapt_manual: no freeze expected");
    ctrl.adapt_manual = 1'b0;
    // Sub-ADC freezes: the software bits while disabled or with adc_manual
    adc_freeze = 3'b010;
    tick();
    fail_check(cmd.adc_freeze == 3'b010, "disabled: sub-ADC freezes differ from the software bits");
    random_table();

    // RANDOM TRAFFIC
    // Indications, freezes, restarts, enables, resets, tables and timer values
    // change at random, biased so that every state is visited.
    quiet_inputs();
    for (int i = 0; i < RandomCycles; i++) begin
      if (i % 2000 == 0) begin
        setup_timers($urandom_range(400, 0), $urandom_range(60, 0), $urandom_range(40, 0),
                     $urandom_range(30, 0));
        ctrl.enable = ($urandom_range(7) != 0);
      end
      if ($urandom_range(30) == 0) agc_stat.signal_detect = !agc_stat.signal_detect;
      if ($urandom_range(6) == 0) agc_stat.settled = 1'($urandom_range(1));
      if ($urandom_range(6) == 0) cdr_stat.search_locked = 1'($urandom_range(1));
      if ($urandom_range(6) == 0) cdr_stat.search_best = 24'($urandom_range(3000));
      if ($urandom_range(6) == 0) cdr_stat.phase_locked = 1'($urandom_range(1));
      if ($urandom_range(6) == 0) adapt_stat.settled = 3'($urandom_range(7));
      if ($urandom_range(40) == 0) adapt_freeze = 3'($urandom_range(7));
      if ($urandom_range(700) == 0) ctrl.restart = 1'b1;
      if ($urandom_range(3000) == 0) ctrl.enable = !ctrl.enable;
      if ($urandom_range(500) == 0) ctrl.adapt_manual = !ctrl.adapt_manual;
      if ($urandom_range(500) == 0) ctrl.trim_manual = !ctrl.trim_manual;
      if ($urandom_range(500) == 0) ctrl.adc_manual = !ctrl.adc_manual;
      if ($urandom_range(60) == 0) adc_freeze = 3'($urandom_range(7));
      if ($urandom_range(20) == 0)
        cdr_ctrl_in = nrx_cdr_ctrl_t'({$urandom, $urandom, $urandom, $urandom});
      if ($urandom_range(50) == 0) random_table();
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

    for (int s = 0; s < 10; s++) begin
      fail_check(visits[s] > 0, $sformatf("state %0d never visited", s));
    end
    $display("seq tb: %0d edges checked, %0d errors, %0d failures, %0d relocks", checks, errors,
             fail_events, relocks);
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
