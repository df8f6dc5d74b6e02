// Startup and relock sequencer with a bounded acquisition.
module nrx_seq
  import nrx_pkg::*;
#(
    parameter nrx_cfg_t CFG = NRX_CFG_LR
) (
    input  logic                                 clk_i,
    input  logic                                 rst_ni,
    input  logic                                 dp_rst_ni,
    input  nrx_seq_ctrl_t                        ctrl_i,
    input  nrx_cdr_ctrl_t                        cdr_ctrl_i,
    input  logic                                 manual_data_mode_i,
    input  logic             [   NRX_GROUPS-1:0] adapt_freeze_i,
    input  logic             [NRX_ADC_LOOPS-1:0] adc_freeze_i,
    input  nrx_agc_stat_t                        agc_stat_i,
    input  nrx_cdr_stat_t                        cdr_stat_i,
    input  nrx_adapt_stat_t                      adapt_stat_i,
    input  nrx_level_table_t                     table_i,
    input  logic                                 low_density_i,
    output nrx_cdr_ctrl_t                        cdr_ctrl_o,
    output nrx_seq_cmd_t                         cmd_o,
    output nrx_seq_stat_t                        stat_o
);

  localparam int unsigned StepW = 16;
  localparam int unsigned AcqW = 32;
  localparam int unsigned SpacingW = NRX_LVL_W + 1;
  localparam logic [7:0] LockErrorReset = 8'd8;
  localparam logic [3:0] TrimReset = 4'd0;
  localparam logic [15:0] LockLimitReset = 16'd1536;
  localparam logic [SpacingW-1:0] SpacingReset = SpacingW'(64);
  localparam logic [NRX_GROUPS-1:0] FreezeAll = '1;
  localparam logic [NRX_GROUPS-1:0] FreezeNone = '0;

  if (!nrx_cfg_valid(CFG)) begin : g_cfg_check
    $error("nrx_seq: configuration fails nrx_cfg_valid");
  end

  // STATE
  nrx_seq_state_e             state_q;
  logic           [StepW-1:0] step_timer_q;
  logic           [ AcqW-1:0] acq_timer_q;
  logic                       rearm_q;
  nrx_seq_state_e             fail_state_q;
  nrx_seq_fail_e              fail_cause_q;
  logic                       fail_event_q;
  logic                       relock_q;
  logic                       data_event_q;

  logic                       signal;
  logic                       acquiring;
  logic                       timeout_on;
  logic                       step_done;
  nrx_seq_state_e             step_next;
  logic                       acq_expired;

  function automatic logic is_acquiring(nrx_seq_state_e state);
    return (state >= NRX_SEQ_DETECT) && (state <= NRX_SEQ_TARGET);
  endfunction

  assign signal = agc_stat_i.signal_detect;
  assign acquiring = is_acquiring(state_q);
  assign acq_expired = acq_timer_q >= ctrl_i.acq_limit;

  // MODES OF EACH STATE
  // The modes are registered from the next state and the next step timer, so
  // they reach the clock recovery's gain paths and the engine from flops.
  typedef struct packed {
    logic                  data_mode;
    logic                  agc_run;
    logic [NRX_GROUPS-1:0] adapt_freeze;
    logic                  adapt_blind;
    logic                  cdr_freeze;
    logic                  cdr_fast;
    logic                  cdr_integral;
    logic                  cdr_search;
    logic                  adc_offset_freeze;
    logic                  adc_skew_freeze;
  } modes_t;

  function automatic modes_t modes_of(nrx_seq_state_e state, logic aid);
    modes_t modes;
    modes = '{
        data_mode: 1'b0,
        agc_run: 1'b1,
        adapt_freeze: FreezeAll,
        adapt_blind: 1'b0,
        cdr_freeze: 1'b0,
        cdr_fast: 1'b0,
        cdr_integral: 1'b1,
        cdr_search: 1'b0,
        adc_offset_freeze: 1'b0,
        adc_skew_freeze: 1'b0
    };
    case (state)
      NRX_SEQ_AGC: begin
        modes.cdr_freeze      = 1'b1;
        modes.cdr_fast        = 1'b1;
        modes.cdr_integral    = 1'b0;
        modes.adc_skew_freeze = 1'b1;
      end
      NRX_SEQ_FREQ: begin
        modes.cdr_fast        = 1'b1;
        modes.cdr_integral    = 1'b0;
        modes.cdr_search      = 1'b1;
        modes.adc_skew_freeze = 1'b1;
      end
      NRX_SEQ_PHASE: begin
        modes.cdr_fast        = 1'b1;
        modes.adc_skew_freeze = 1'b1;
      end
      NRX_SEQ_FFE: begin
        modes.adapt_freeze = FreezeNone;
        modes.adapt_blind  = aid;
      end
      NRX_SEQ_LEVELS: begin
        modes.adapt_freeze = FreezeNone;
      end
      NRX_SEQ_TARGET: begin
        modes.adapt_freeze = FreezeNone;
      end
      NRX_SEQ_DATA: begin
        modes.adapt_freeze = FreezeNone;
        modes.data_mode    = 1'b1;
      end
      default: begin
        // IDLE, DETECT and FAIL hold the loops
        modes.agc_run           = 1'b0;
        modes.cdr_freeze        = 1'b1;
        modes.cdr_fast          = 1'b1;
        modes.cdr_integral      = 1'b0;
        modes.adc_offset_freeze = 1'b1;
        modes.adc_skew_freeze   = 1'b1;
      end
    endcase
    return modes;
  endfunction

  modes_t modes_d;
  modes_t modes_q;
  logic second_pass_q;  // the aid has run, and the search runs again
  logic research;

  // STEP TIMEOUT
  // Every step's timeout is compared with the timer in parallel, and the state
  // only selects the result, so the compare does not wait for the state
  // decode. Each entry is read at a constant index.
  logic [NRX_SEQ_STEPS-1:0] timeout_hit;

  always_comb begin
    for (int unsigned step = 0; step < NRX_SEQ_STEPS; step++) begin
      timeout_hit[step] = (ctrl_i.timeout[step] != '0) && (step_timer_q >= ctrl_i.timeout[step]);
    end
    timeout_on = 1'b0;
    for (int unsigned step = 0; step < NRX_SEQ_STEPS; step++) begin
      if (state_q == nrx_seq_state_e'(int'(NRX_SEQ_DETECT) + int'(step))) begin
        timeout_on = timeout_hit[step];
      end
    end
  end

  // STEP END CONDITIONS
  always_comb begin
    step_done = 1'b0;
    step_next = state_q;
    case (state_q)
      NRX_SEQ_DETECT: begin
        step_done = signal;
        step_next = NRX_SEQ_AGC;
      end
      NRX_SEQ_AGC: begin
        step_done = agc_stat_i.settled;
        step_next = NRX_SEQ_FREQ;
      end
      NRX_SEQ_FREQ: begin
        step_done = cdr_stat_i.search_locked;
        step_next = NRX_SEQ_PHASE;
      end
      NRX_SEQ_PHASE: begin
        step_done = cdr_stat_i.phase_locked;
        step_next = NRX_SEQ_FFE;
      end
      NRX_SEQ_FFE: begin
        step_done = (adapt_stat_i.settled[NRX_GROUP_FFE] && !modes_q.adapt_blind) ||
            adapt_freeze_i[NRX_GROUP_FFE];
        step_next = NRX_SEQ_LEVELS;
      end
      NRX_SEQ_LEVELS: begin
        step_done = adapt_stat_i.settled[NRX_GROUP_LEVELS] || adapt_freeze_i[NRX_GROUP_LEVELS];
        step_next = NRX_SEQ_TARGET;
      end
      NRX_SEQ_TARGET: begin
        step_done = adapt_stat_i.settled[NRX_GROUP_TARGET] || adapt_freeze_i[NRX_GROUP_TARGET];
        step_next = NRX_SEQ_DATA;
      end
      default: ;
    endcase
  end

  // TRANSITIONS
  nrx_seq_state_e             state_d;
  logic                       restart;
  logic                       enter;
  logic                       fail;
  nrx_seq_fail_e              cause;
  logic                       relock;
  logic                       acq_clear;
  logic           [StepW-1:0] step_timer_next;
  logic           [StepW-1:0] step_timer_d;
  logic           [ AcqW-1:0] acq_timer_next;

  assign restart = ctrl_i.enable && ctrl_i.restart;
  assign research = (state_q == NRX_SEQ_FFE) && !modes_q.adapt_blind && !second_pass_q &&
      (ctrl_i.blind_words != '0) && !adapt_freeze_i[NRX_GROUP_FFE];

  always_comb begin
    state_d   = state_q;
    fail      = 1'b0;
    cause     = NRX_FAIL_NONE;
    relock    = 1'b0;
    acq_clear = 1'b0;
    if (!ctrl_i.enable) begin
      state_d = NRX_SEQ_IDLE;
    end else if (restart) begin
      state_d   = NRX_SEQ_DETECT;
      acq_clear = 1'b1;
    end else begin
      case (state_q)
        NRX_SEQ_IDLE: begin
          state_d   = NRX_SEQ_DETECT;
          acq_clear = 1'b1;
        end
        NRX_SEQ_FAIL: begin
          if (signal && rearm_q) begin
            state_d   = NRX_SEQ_DETECT;
            acq_clear = 1'b1;
          end
        end
        NRX_SEQ_DATA: begin
          if (!signal) begin
            state_d = NRX_SEQ_DETECT;
            relock  = 1'b1;
          end
        end
        default: begin
          if (acq_expired) begin
            state_d = NRX_SEQ_FAIL;
            fail    = 1'b1;
            cause   = NRX_FAIL_LIMIT;
          end else if ((state_q != NRX_SEQ_DETECT) && !signal) begin
            state_d = NRX_SEQ_DETECT;
            relock  = 1'b1;
          end else if (research) begin
            // The aid has opened the eye, so the search runs again.
            state_d = NRX_SEQ_FREQ;
          end else if (step_done) begin
            state_d = step_next;
          end else if (timeout_on && (state_q == NRX_SEQ_PHASE)) begin
            // A phase timeout searches again rather than failing.
            state_d = NRX_SEQ_FREQ;
          end else if (timeout_on) begin
            state_d = NRX_SEQ_FAIL;
            fail    = 1'b1;
            cause   = NRX_FAIL_STEP;
          end
        end
      endcase
    end
    if ((state_d == NRX_SEQ_IDLE) || (state_d == NRX_SEQ_DATA)) begin
      acq_clear = 1'b1;
    end
  end

  assign enter = (state_d != state_q) || restart;

  // The timer counts every edge taken in an acquiring state, the failing edge
  // included, so the increment depends on registers alone and only the clear
  // waits for the next-state decision.
  assign acq_timer_next = (acq_timer_q == '1) ? acq_timer_q : acq_timer_q + 1'b1;

  assign step_timer_next = (step_timer_q == '1) ? step_timer_q : step_timer_q + StepW'(1);
  assign step_timer_d = (enter || (state_d == NRX_SEQ_IDLE)) ? '0 : step_timer_next;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q      <= NRX_SEQ_IDLE;
      step_timer_q <= '0;
      acq_timer_q  <= '0;
      rearm_q      <= 1'b0;
      fail_state_q <= NRX_SEQ_IDLE;
      fail_cause_q <= NRX_FAIL_NONE;
      fail_event_q <= 1'b0;
      relock_q     <= 1'b0;
      data_event_q <= 1'b0;
    end else if (!dp_rst_ni) begin
      state_q      <= NRX_SEQ_IDLE;
      step_timer_q <= '0;
      acq_timer_q  <= '0;
      rearm_q      <= 1'b0;
      fail_state_q <= NRX_SEQ_IDLE;
      fail_cause_q <= NRX_FAIL_NONE;
      fail_event_q <= 1'b0;
      relock_q     <= 1'b0;
      data_event_q <= 1'b0;
    end else begin
      state_q      <= state_d;
      step_timer_q <= step_timer_d;

      if (acq_clear) begin
        acq_timer_q <= '0;
      end else if (acquiring) begin
        acq_timer_q <= acq_timer_next;
      end

      rearm_q <= !signal || (rearm_q && (state_d == NRX_SEQ_FAIL));

      if (fail) begin
        fail_state_q <= state_q;
        fail_cause_q <= cause;
      end
      fail_event_q <= fail;
      relock_q     <= relock;
      data_event_q <= (state_d == NRX_SEQ_DATA) && (state_q != NRX_SEQ_DATA);
    end
  end

  // SECOND PASS
  logic eye_open;

  assign eye_open = cdr_stat_i.search_best <= 24'(cdr_ctrl_i.lock_limit);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      second_pass_q <= 1'b0;
    end else if (!dp_rst_ni) begin
      second_pass_q <= 1'b0;
    end else if ((state_d == NRX_SEQ_IDLE) || (state_d == NRX_SEQ_DETECT) ||
                 (state_d == NRX_SEQ_FAIL)) begin
      second_pass_q <= 1'b0;
    end else if ((state_q == NRX_SEQ_FFE) && (state_d == NRX_SEQ_FREQ)) begin
      second_pass_q <= 1'b1;
    end else if ((state_q == NRX_SEQ_FREQ) && (state_d == NRX_SEQ_PHASE) && eye_open) begin
      // An open eye at the first search needs no aid, and the aid would only
      // spread taps that already fit.
      second_pass_q <= 1'b1;
    end
  end

  // LEVEL SPACING
  // The spacing is registered, so its subtracts and minimum stay out of the
  // edge of the trim bounds.
  nrx_level_spacing_t                spacing;
  logic signed        [SpacingW-1:0] spacing_min;
  logic               [SpacingW-1:0] spacing_q;
  logic               [         7:0] lock_error;

  assign spacing = nrx_level_spacing(table_i.level);

  always_comb begin
    spacing_min = $signed(spacing.lower);
    if ($signed(spacing.inner) < spacing_min) begin
      spacing_min = $signed(spacing.inner);
    end
    if ($signed(spacing.upper) < spacing_min) begin
      spacing_min = $signed(spacing.upper);
    end
    if (spacing_min < 0) begin
      spacing_min = '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      spacing_q <= SpacingReset;
    end else begin
      spacing_q <= unsigned'(spacing_min);
    end
  end

  // LOCK ERROR
  assign lock_error = 8'((10'(spacing_q) * 10'd3) >> 3);

  // GAIN TRIM FROM THE LEVEL SPACING
  // The trim rounds 69120 / s^2 - 16 into 0..15. Each bound is the largest
  // spacing that still earns the next trim value, so the trim is a count of
  // constant compares.
  localparam int unsigned TrimSteps = 15;
  localparam logic [SpacingW-1:0] TrimBound[TrimSteps] = '{
      SpacingW'(64),
      SpacingW'(62),
      SpacingW'(61),
      SpacingW'(59),
      SpacingW'(58),
      SpacingW'(56),
      SpacingW'(55),
      SpacingW'(54),
      SpacingW'(53),
      SpacingW'(52),
      SpacingW'(51),
      SpacingW'(50),
      SpacingW'(49),
      SpacingW'(48),
      SpacingW'(47)
  };

  logic [3:0] trim;

  always_comb begin
    trim = '0;
    for (int t = 0; t < TrimSteps; t++) begin
      if (spacing_q <= TrimBound[t]) begin
        trim = trim + 4'd1;
      end
    end
  end

  // MODES REGISTER
  logic aid_d;

  // Both compares start from registers, and the state decision selects one.
  assign aid_d = !second_pass_q &&
      (enter ? (ctrl_i.blind_words != '0) : (step_timer_next < ctrl_i.blind_words));

  assign modes_d = dp_rst_ni ? modes_of(state_d, aid_d) : modes_of(NRX_SEQ_IDLE, 1'b0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      modes_q <= modes_of(NRX_SEQ_IDLE, 1'b0);
    end else begin
      modes_q <= modes_d;
    end
  end

  // CLOCK-RECOVERY DRIVE
  // The enable and trim selects are taken before the register, so the clock
  // recovery's gain paths start at a flop. A register field therefore reaches
  // the clock recovery one edge after it is written.
  typedef struct packed {
    logic        manual;
    logic        freeze;
    logic        fast;
    logic        integral_en;
    logic        search;
    logic [7:0]  lock_error;
    logic [15:0] lock_limit;
    logic [3:0]  gain_trim;
  } drive_t;

  localparam drive_t DriveReset = '{
      manual: 1'b0,
      freeze: 1'b0,
      fast: 1'b1,
      integral_en: 1'b0,
      search: 1'b0,
      lock_error: LockErrorReset,
      lock_limit: LockLimitReset,
      gain_trim: TrimReset
  };

  // A search that the aid will follow runs on the closed eye of the reset
  // taps, so it locks on the best point of its survey whatever its count.
  logic   aid_planned;
  drive_t field_drive;  // what a disabled sequencer passes
  drive_t drive_d;
  drive_t drive_q;

  assign aid_planned = (ctrl_i.blind_words != '0) && !adapt_freeze_i[NRX_GROUP_FFE];

  assign field_drive = '{
          manual: cdr_ctrl_i.manual,
          freeze: cdr_ctrl_i.freeze,
          fast: cdr_ctrl_i.fast,
          integral_en: cdr_ctrl_i.integral_en,
          search: cdr_ctrl_i.search,
          lock_error: cdr_ctrl_i.lock_error,
          lock_limit: cdr_ctrl_i.lock_limit,
          gain_trim: cdr_ctrl_i.gain_trim
      };

  always_comb begin
    drive_d = field_drive;
    if (ctrl_i.enable) begin
      drive_d.manual      = 1'b0;
      drive_d.freeze      = modes_d.cdr_freeze;
      drive_d.fast        = modes_d.cdr_fast;
      drive_d.integral_en = modes_d.cdr_integral;
      drive_d.search      = modes_d.cdr_search;
      drive_d.lock_error  = lock_error;
      if (aid_planned) begin
        drive_d.lock_limit = '1;
      end
      if (!ctrl_i.trim_manual) begin
        drive_d.gain_trim = trim;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      drive_q <= DriveReset;
    end else begin
      drive_q <= drive_d;
    end
  end

  // COMMANDS
  always_comb begin
    cdr_ctrl_o             = cdr_ctrl_i;
    cdr_ctrl_o.manual      = drive_q.manual;
    cdr_ctrl_o.freeze      = drive_q.freeze;
    cdr_ctrl_o.fast        = drive_q.fast;
    cdr_ctrl_o.integral_en = drive_q.integral_en;
    cdr_ctrl_o.search      = drive_q.search;
    cdr_ctrl_o.lock_error  = drive_q.lock_error;
    cdr_ctrl_o.lock_limit  = drive_q.lock_limit;
    cdr_ctrl_o.gain_trim   = drive_q.gain_trim;
    cmd_o                  = '0;
    cmd_o.adc_freeze       = adc_freeze_i;
    if (!ctrl_i.enable) begin
      cmd_o.data_mode    = manual_data_mode_i;
      cmd_o.agc_run      = ctrl_i.adapt_manual;
      cmd_o.adapt_freeze = ctrl_i.adapt_manual ? FreezeNone : FreezeAll;
    end else begin
      cmd_o.data_mode    = modes_q.data_mode;
      cmd_o.agc_run      = modes_q.agc_run;
      cmd_o.adapt_freeze = modes_q.adapt_freeze;
      cmd_o.adapt_blind  = modes_q.adapt_blind;
      cmd_o.update_hold  = modes_q.data_mode && low_density_i;
      // The sub-ADC gain loop holds an absolute mean magnitude, which moves
      // the lane's scale under the search and the adaptation while the lane
      // acquires, so its freeze stays with software.
      if (!ctrl_i.adc_manual) begin
        cmd_o.adc_freeze[NRX_ADC_OFFSET] = modes_q.adc_offset_freeze;
        cmd_o.adc_freeze[NRX_ADC_SKEW]   = modes_q.adc_skew_freeze;
      end
    end
  end

  // Only the flags, the lock and the levels are read from the status bundles.
  logic unused_inputs;

  assign unused_inputs = ^{agc_stat_i.vga_code, agc_stat_i.ctle_code, agc_stat_i.amplitude,
                           agc_stat_i.clips, agc_stat_i.clip_hold, cdr_stat_i.code, cdr_stat_i.phase, cdr_stat_i.freq,
                           cdr_stat_i.wrap, cdr_stat_i.low_density, cdr_stat_i.word_failures, adapt_stat_i.running,
                           adapt_stat_i.tap, adapt_stat_i.level, adapt_stat_i.target,
                           table_i.target, table_i.threshold, table_i.spec_threshold,
                           table_i.reference};

  // STATUS
  always_comb begin
    stat_o            = '0;
    stat_o.state      = state_q;
    stat_o.step_timer = step_timer_q;
    stat_o.acq_timer  = acq_timer_q;
    stat_o.fail_state = fail_state_q;
    stat_o.fail_cause = fail_cause_q;
    stat_o.failed     = (state_q == NRX_SEQ_FAIL);
    stat_o.fail_event = fail_event_q;
    stat_o.relock     = relock_q;
    stat_o.data_event = data_event_q;
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  state_legal_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) state_q <= NRX_SEQ_FAIL);

  fail_event_in_fail_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) fail_event_q |-> state_q == NRX_SEQ_FAIL);

  relock_to_detect_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) relock_q |-> state_q == NRX_SEQ_DETECT);

  data_mode_only_in_data_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ctrl_i.enable && cmd_o.data_mode |->
                   state_q == NRX_SEQ_DATA);

  fail_held_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !dp_rst_ni) state_q == NRX_SEQ_FAIL &&
                   ctrl_i.enable && !ctrl_i.restart && !(signal && rearm_q) |=> state_q == NRX_SEQ_FAIL);

  modes_follow_state_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) modes_q == modes_of(
      state_q, modes_q.adapt_blind
  ));

  no_aid_in_second_pass_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) second_pass_q |-> !modes_q.adapt_blind);

  aid_only_in_ffe_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) modes_q.adapt_blind |->
                   state_q == NRX_SEQ_FFE);

  disabled_passes_through_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !ctrl_i.enable |->
                   cmd_o.data_mode == manual_data_mode_i && cmd_o.agc_run == ctrl_i.adapt_manual &&
                   cmd_o.adapt_freeze == (ctrl_i.adapt_manual ? FreezeNone : FreezeAll) &&
                   !cmd_o.adapt_blind && !cmd_o.update_hold && cmd_o.adc_freeze == adc_freeze_i);

  adc_manual_passes_through_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ctrl_i.adc_manual |->
                   cmd_o.adc_freeze == adc_freeze_i);

  disabled_drive_follows_fields_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !ctrl_i.enable |=> drive_q == $past(
      field_drive
  ));
`endif

endmodule
