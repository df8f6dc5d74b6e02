// Start-up and relock sequencer with a preset scan and a bounded acquisition.
module nrx_seq
  import nrx_pkg::*;
  import nrx_preset_pkg::*;
#(
    parameter nrx_cfg_t CFG = NRX_CFG_LR
) (
    input  logic                                clk_i,
    input  logic                                rst_ni,
    input  logic                                dp_rst_ni,
    input  nrx_seq_ctrl_t                       ctrl_i,
    input  nrx_cdr_ctrl_t                       cdr_ctrl_i,
    input  logic                                manual_data_mode_i,
    input  logic            [   NRX_GROUPS-1:0] adapt_freeze_i,
    input  logic            [NRX_ADC_LOOPS-1:0] adc_freeze_i,
    input  nrx_agc_stat_t                       agc_stat_i,
    input  nrx_cdr_stat_t                       cdr_stat_i,
    input  nrx_adapt_stat_t                     adapt_stat_i,
    input  logic                                low_density_i,
    output nrx_cdr_ctrl_t                       cdr_ctrl_o,
    output nrx_seq_cmd_t                        cmd_o,
    output nrx_seq_stat_t                       stat_o
);

  localparam int unsigned StepW = 16;
  localparam int unsigned AcqW = 32;
  localparam int unsigned FailW = 8;
  localparam logic [NRX_GROUPS-1:0] FreezeAll = '1;
  localparam logic [NRX_GROUPS-1:0] FreezeNone = '0;

  // PRESET SCAN
  // Preset p is loaded in the PRESET cycle with step timer 64p. The failure
  // count of the first word on its taps and target is seen LoadDelay cycles
  // later: the FFE and the target take the load at the end of that cycle, the
  // word's edge 3 is that edge, and its count leaves the clock recovery at its
  // edge 10. The first PresetSkip words of a preset are not scored, and neither
  // is a window that holds a word below the clock recovery's density floor.
  // A window is ScoreWords words of at least 32 slots in all, because the count
  // of a single word of 8 slots is 0 now and then on a closed eye and then ties
  // with the open eye of the right preset.
  localparam int unsigned PresetWords = 64;
  localparam int unsigned PresetSkip = 8;
  localparam int unsigned LoadDelay = 8;
  localparam int unsigned ScoreSlots = 32;
  localparam int unsigned ScoreWords = (CFG.par >= ScoreSlots) ? 1 : ScoreSlots / CFG.par;
  localparam int unsigned RunW = $clog2(ScoreWords + 1);
  localparam int unsigned WordW = $clog2(PresetWords);
  localparam int unsigned ScanW = WordW + NRX_PRESET_W;
  localparam int unsigned ScanWords = NRX_PRESETS * PresetWords;
  localparam int unsigned ScanLast = ScanWords + LoadDelay - 1;  // cycle of the last scored word

  if (!nrx_cfg_valid(CFG)) begin : g_cfg_check
    $error("nrx_seq: configuration fails nrx_cfg_valid");
  end

  if (NRX_PRESETS != (1 << NRX_PRESET_W)) begin : g_preset_check
    $error("nrx_seq: the preset index must count every preset");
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
  logic                       scan_done;

  function automatic logic is_acquiring(nrx_seq_state_e state);
    return (state >= NRX_SEQ_DETECT) && (state <= NRX_SEQ_ADAPT);
  endfunction

  assign signal = agc_stat_i.signal_detect;
  assign acquiring = is_acquiring(state_q);
  assign acq_expired = acq_timer_q >= ctrl_i.acq_limit;

  // MODES OF EACH STATE
  // The modes are registered from the next state, so they reach the clock
  // recovery's gain paths, the engine and the sub-ADC loops from flops. From
  // PRESET on the gain loop keeps to its data-mode rule (agc_hold), so a VGA
  // step cannot move the scale under the scan, the search or the adaptation.
  typedef struct packed {
    logic                  data_mode;
    logic                  agc_run;
    logic                  agc_hold;
    logic [NRX_GROUPS-1:0] adapt_freeze;
    logic                  cdr_freeze;
    logic                  cdr_fast;
    logic                  cdr_integral;
    logic                  cdr_search;
    logic                  cdr_sweep;
    logic                  cdr_trust;
    logic                  adc_offset_freeze;
    logic                  adc_gain_freeze;
    logic                  adc_skew_freeze;
  } modes_t;

  function automatic modes_t modes_of(nrx_seq_state_e state);
    modes_t modes;
    modes = '{
        data_mode: 1'b0,
        agc_run: 1'b1,
        agc_hold: 1'b1,
        adapt_freeze: FreezeAll,
        cdr_freeze: 1'b0,
        cdr_fast: 1'b1,
        cdr_integral: 1'b0,
        cdr_search: 1'b0,
        cdr_sweep: 1'b0,
        cdr_trust: 1'b0,
        adc_offset_freeze: 1'b0,
        adc_gain_freeze: 1'b0,
        adc_skew_freeze: 1'b1
    };
    case (state)
      NRX_SEQ_AGC: begin
        modes.agc_hold   = 1'b0;
        modes.cdr_freeze = 1'b1;
      end
      NRX_SEQ_PRESET: begin
        modes.cdr_freeze = 1'b1;
        modes.cdr_sweep  = 1'b1;
      end
      NRX_SEQ_FREQ: begin
        modes.cdr_search = 1'b1;
      end
      NRX_SEQ_PHASE: begin
        modes.cdr_integral = 1'b1;
      end
      NRX_SEQ_ADAPT, NRX_SEQ_DATA: begin
        modes.data_mode       = (state == NRX_SEQ_DATA);
        modes.adapt_freeze    = FreezeNone;
        modes.cdr_fast        = 1'b0;
        modes.cdr_integral    = 1'b1;
        modes.cdr_trust       = 1'b1;
        modes.adc_skew_freeze = 1'b0;
      end
      default: begin
        // IDLE, DETECT and FAIL hold the loops
        modes.agc_run           = 1'b0;
        modes.agc_hold          = 1'b0;
        modes.cdr_freeze        = 1'b1;
        modes.adc_offset_freeze = 1'b1;
        modes.adc_gain_freeze   = 1'b1;
      end
    endcase
    return modes;
  endfunction

  modes_t modes_d;
  modes_t modes_q;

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
  // Adaptation ends when every group has settled or is frozen by software.
  // The gain step also waits until the scaled main cursors hold a window
  // mean (scale_ready). After a datapath reset the mean is 0 until the gain
  // loop's first window, and a line that settles on that window would
  // otherwise load preset 0 with the table's main cursor.
  logic [NRX_GROUPS-1:0] group_done;
  logic                  scale_ready;
  logic                  agc_done;

  assign group_done = adapt_stat_i.settled | adapt_freeze_i;
  assign scan_done  = ctrl_i.preset_force || (step_timer_q == StepW'(ScanLast));
  assign agc_done   = agc_stat_i.settled && scale_ready;

  always_comb begin
    step_done = 1'b0;
    step_next = state_q;
    case (state_q)
      NRX_SEQ_DETECT: begin
        step_done = signal;
        step_next = NRX_SEQ_AGC;
      end
      NRX_SEQ_AGC: begin
        step_done = agc_done;
        step_next = NRX_SEQ_PRESET;
      end
      NRX_SEQ_PRESET: begin
        step_done = scan_done;
        step_next = NRX_SEQ_FREQ;
      end
      NRX_SEQ_FREQ: begin
        step_done = cdr_stat_i.search_locked;
        step_next = NRX_SEQ_PHASE;
      end
      NRX_SEQ_PHASE: begin
        step_done = cdr_stat_i.phase_locked;
        step_next = NRX_SEQ_ADAPT;
      end
      NRX_SEQ_ADAPT: begin
        step_done = &group_done;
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
          end else if (step_done) begin
            state_d = step_next;
          end else if (timeout_on && (state_q == NRX_SEQ_AGC)) begin
            // A gain loop that still steps at its timeout is left running.
            state_d = NRX_SEQ_PRESET;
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

  // PRESET SCORES
  // A preset scores the fewest failures of any one of its scored windows,
  // saturated at the top of the count, and the best score so far is replaced
  // only by a lower one, so the earlier preset wins a tie. A preset without a
  // dense window scores the most. The density flag leaves the clock recovery
  // at edge 9 and the failure count at edge 10, so the flag is registered once
  // here to meet its own word.
  localparam logic [FailW-1:0] FailTop = '1;

  logic [       ScanW-1:0] score_time;
  logic [       WordW-1:0] score_word;
  logic [NRX_PRESET_W-1:0] score_preset;
  logic                    score_on;
  logic                    score_dense;
  logic                    score_last;
  logic                    score_window;  // the window's words are all dense and of this preset
  logic                    low_word_q;  // the word of the failure count is below the floor
  logic [       FailW-1:0] failures;
  logic [       FailW-1:0] window_sum;
  logic [        RunW-1:0] run_d;
  logic [        RunW-1:0] run_q;  // dense words of the preset in a row, up to ScoreWords
  logic [       FailW-1:0] low_d;
  logic [       FailW-1:0] low_q;
  logic [       FailW-1:0] best_score_d;
  logic [       FailW-1:0] best_score_q;
  logic [NRX_PRESET_W-1:0] best_d;
  logic [NRX_PRESET_W-1:0] best_q;

  assign failures = cdr_stat_i.word_failures;
  assign score_time = step_timer_q[ScanW-1:0] - ScanW'(LoadDelay);
  assign score_word = score_time[WordW-1:0];
  assign score_preset = score_time[WordW+:NRX_PRESET_W];
  assign score_on = (state_q == NRX_SEQ_PRESET) && (step_timer_q >= StepW'(LoadDelay)) &&
      (step_timer_q <= StepW'(ScanLast)) && (score_word >= WordW'(PresetSkip));
  assign score_dense = score_on && !low_word_q;
  assign score_last = score_on && (score_word == WordW'(PresetWords - 1));

  // WINDOW SUM
  // The counts of the last ScoreWords - 1 words are kept, and a single-word
  // window is the count itself.
  if (ScoreWords > 1) begin : g_window
    logic [ScoreWords-2:0][FailW-1:0] history_q;
    logic [   FailW+RunW-1:0]         sum;

    always_comb begin
      sum = (FailW + RunW)'(failures);
      for (int unsigned k = 0; k < ScoreWords - 1; k++) begin
        sum = sum + (FailW + RunW)'(history_q[k]);
      end
      window_sum = (sum > (FailW + RunW)'(FailTop)) ? FailTop : sum[FailW-1:0];
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        history_q <= '0;
      end else if (!dp_rst_ni) begin
        history_q <= '0;
      end else if (score_on) begin
        history_q[0] <= failures;
        for (int unsigned k = 1; k < ScoreWords - 1; k++) begin
          history_q[k] <= history_q[k-1];
        end
      end
    end
  end else begin : g_word
    assign window_sum = failures;
  end

  always_comb begin
    if (!score_dense) begin
      run_d = '0;
    end else if (score_word == WordW'(PresetSkip)) begin
      run_d = RunW'(1);
    end else if (run_q == RunW'(ScoreWords)) begin
      run_d = run_q;
    end else begin
      run_d = run_q + RunW'(1);
    end
    score_window = score_dense && (run_d == RunW'(ScoreWords));

    low_d = low_q;
    if (score_on && (score_word == WordW'(PresetSkip))) begin
      low_d = score_window ? window_sum : FailTop;
    end else if (score_window && (window_sum < low_q)) begin
      low_d = window_sum;
    end
    best_score_d = best_score_q;
    best_d = best_q;
    if (score_last && ((score_preset == '0) || (low_d < best_score_q))) begin
      best_score_d = low_d;
      best_d = score_preset;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      low_word_q   <= 1'b0;
      run_q        <= '0;
      low_q        <= '0;
      best_score_q <= '0;
      best_q       <= '0;
    end else if (!dp_rst_ni) begin
      low_word_q   <= 1'b0;
      run_q        <= '0;
      low_q        <= '0;
      best_score_q <= '0;
      best_q       <= '0;
    end else begin
      low_word_q   <= low_density_i;
      run_q        <= score_on ? run_d : '0;
      low_q        <= low_d;
      best_score_q <= best_score_d;
      best_q       <= best_d;
    end
  end

  // PRESET SCALE
  // A preset's main cursor is the lane's digital gain, and the presets were
  // designed at the amplitude their own lines leave after the gain step. A
  // load therefore scales it by the preset's design amplitude over the mean
  // magnitude of the gain loop's last window, so the eye meets the grid
  // levels from the first word. A result within an eighth of the table's main
  // cursor keeps the table's, so the window's noise never moves the taps of a
  // line at its preset's own amplitude. A mean below 8 LSB has a reciprocal
  // of 0 and keeps the table's too, because the datapath reset clears the
  // mean until the first window. The multiply is split into two registered
  // partial products to fit the cycle, and every preset's main cursor is
  // registered, four edges behind the window, so a load only selects one.
  localparam int unsigned ScaleIndexW = 8;
  localparam int unsigned ScaleBand = 3;  // the table's main cursor over 8
  localparam int unsigned LowerW = NRX_RECIPROCAL_W / 2;  // reciprocal bits of the lower part
  localparam int unsigned ProductW = NRX_SCALE_W + NRX_RECIPROCAL_W;
  localparam int unsigned ScaledW = ProductW - NRX_RECIPROCAL_SHIFT;
  localparam logic [ScaledW-1:0] MainTop = ScaledW'((1 << (NRX_COEF_W - 1)) - 1);
  localparam logic [ProductW-1:0] ProductHalf = ProductW'(1) << (NRX_RECIPROCAL_SHIFT - 1);

  logic [     ScaleIndexW-1:0]                 scale_index;
  logic [NRX_RECIPROCAL_W-1:0]                 reciprocal_q;
  logic [     NRX_PRESETS-1:0][  ProductW-1:0] upper_q;  // scale times the upper bits
  logic [     NRX_PRESETS-1:0][  ProductW-1:0] lower_q;  // scale times the lower bits
  logic [     NRX_PRESETS-1:0][NRX_COEF_W-1:0] scaled_d;
  logic [     NRX_PRESETS-1:0][NRX_COEF_W-1:0] scaled_q;
  logic [     NRX_PRESETS-1:0][NRX_COEF_W-1:0] main_d;
  logic [     NRX_PRESETS-1:0][NRX_COEF_W-1:0] main_q;

  // A mean of 128 LSB or more reads as the top entry.
  assign scale_index = (agc_stat_i.amplitude[15] == 1'b1) ? '1 :
      agc_stat_i.amplitude[7+:ScaleIndexW];

  // SCALE READY
  // A load selects a main cursor formed from the amplitude sampled ScaleDelay
  // edges before it, so the main cursors hold a window mean once that many
  // edges in a row have sampled one. The amplitude is 0 only from a reset to
  // the gain loop's first window.
  localparam int unsigned ScaleDelay = 4;
  localparam int unsigned MeanAgeW = $clog2(ScaleDelay + 1);

  logic [MeanAgeW-1:0] mean_age_q;  // edges in a row that sampled a window mean, up to ScaleDelay

  assign scale_ready = mean_age_q == MeanAgeW'(ScaleDelay);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mean_age_q <= '0;
    end else if (!dp_rst_ni || (agc_stat_i.amplitude == '0)) begin
      mean_age_q <= '0;
    end else if (!scale_ready) begin
      mean_age_q <= mean_age_q + MeanAgeW'(1);
    end
  end

  // ROUNDING AND SATURATION
  always_comb begin
    for (int unsigned p = 0; p < NRX_PRESETS; p++) begin
      logic [ScaledW-1:0] scaled;
      scaled = ScaledW'(((upper_q[p] << LowerW) + lower_q[p] + ProductHalf) >>
                        NRX_RECIPROCAL_SHIFT);
      scaled_d[p] = (scaled > MainTop) ? NRX_COEF_W'(MainTop) : NRX_COEF_W'(scaled);
    end
  end

  // BAND AROUND THE TABLE
  always_comb begin
    for (int unsigned p = 0; p < NRX_PRESETS; p++) begin
      logic [NRX_COEF_W:0] table_main;
      logic [NRX_COEF_W:0] scaled;
      table_main = (NRX_COEF_W + 1)'(nrx_preset_tap(CFG, p, CFG.pre_taps));
      scaled = (NRX_COEF_W + 1)'(scaled_q[p]);
      if ((scaled == '0) || ((scaled + (table_main >> ScaleBand) >= table_main) &&
                             (scaled <= table_main + (table_main >> ScaleBand)))) begin
        main_d[p] = NRX_COEF_W'(table_main);
      end else begin
        main_d[p] = scaled_q[p];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reciprocal_q <= '0;
      upper_q      <= '0;
      lower_q      <= '0;
      scaled_q     <= '0;
      main_q       <= '0;
    end else if (!dp_rst_ni) begin
      reciprocal_q <= '0;
      upper_q      <= '0;
      lower_q      <= '0;
      scaled_q     <= '0;
      main_q       <= '0;
    end else begin
      reciprocal_q <= NRX_RECIPROCAL[scale_index];
      for (int unsigned p = 0; p < NRX_PRESETS; p++) begin
        upper_q[p] <= ProductW'(nrx_preset_scale(CFG, p)) *
            ProductW'(reciprocal_q[NRX_RECIPROCAL_W-1:LowerW]);
        lower_q[p] <= ProductW'(nrx_preset_scale(CFG, p)) * ProductW'(reciprocal_q[LowerW-1:0]);
      end
      scaled_q <= scaled_d;
      main_q   <= main_d;
    end
  end

  // PRESET LOADS
  // Presets 0 to 3 are loaded at the start of each 64-cycle slice of the scan,
  // and the best or the forced preset on the edge that leaves for FREQ. Every
  // group is frozen from DETECT to FREQ, so no load meets a running engine.
  nrx_preset_cmd_t preset_d;
  nrx_preset_cmd_t preset_q;
  logic [NRX_PRESET_W-1:0] preset_stat_q;

  always_comb begin
    preset_d = '0;
    if (dp_rst_ni && ctrl_i.enable) begin
      if ((state_q == NRX_SEQ_PRESET) && (state_d == NRX_SEQ_FREQ)) begin
        preset_d.load  = 1'b1;
        preset_d.index = ctrl_i.preset_force ? ctrl_i.preset : best_d;
      end else if ((state_d == NRX_SEQ_PRESET) && !ctrl_i.preset_force &&
                   (step_timer_d < StepW'(ScanWords)) && (step_timer_d[WordW-1:0] == '0)) begin
        preset_d.load  = 1'b1;
        preset_d.index = step_timer_d[WordW+:NRX_PRESET_W];
      end
    end
    preset_d.main = preset_d.load ? main_q[preset_d.index] : '0;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      preset_q      <= '0;
      preset_stat_q <= '0;
    end else begin
      preset_q <= preset_d;
      if (preset_d.load) begin
        preset_stat_q <= preset_d.index;
      end
    end
  end

  // MODES REGISTER
  assign modes_d = dp_rst_ni ? modes_of(state_d) : modes_of(NRX_SEQ_IDLE);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      modes_q <= modes_of(NRX_SEQ_IDLE);
    end else begin
      modes_q <= modes_d;
    end
  end

  // CLOCK-RECOVERY DRIVE
  // The enable select is taken before the register, so the clock recovery's
  // gain paths start at a flop. A register field therefore reaches the clock
  // recovery one edge after it is written.
  typedef struct packed {
    logic manual;
    logic freeze;
    logic fast;
    logic integral_en;
    logic search;
    logic sweep;
    logic trust;
  } drive_t;

  localparam drive_t DriveReset = '{
      manual: 1'b0,
      freeze: 1'b0,
      fast: 1'b1,
      integral_en: 1'b0,
      search: 1'b0,
      sweep: 1'b0,
      trust: 1'b0
  };

  drive_t field_drive;  // what a disabled sequencer passes
  drive_t drive_d;
  drive_t drive_q;

  assign field_drive = '{
          manual: cdr_ctrl_i.manual,
          freeze: cdr_ctrl_i.freeze,
          fast: cdr_ctrl_i.fast,
          integral_en: cdr_ctrl_i.integral_en,
          search: cdr_ctrl_i.search,
          sweep: cdr_ctrl_i.sweep,
          trust: cdr_ctrl_i.trust
      };

  always_comb begin
    drive_d = field_drive;
    if (ctrl_i.enable) begin
      drive_d = '{
          manual: 1'b0,
          freeze: modes_d.cdr_freeze,
          fast: modes_d.cdr_fast,
          integral_en: modes_d.cdr_integral,
          search: modes_d.cdr_search,
          sweep: modes_d.cdr_sweep,
          trust: modes_d.cdr_trust
      };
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
    cdr_ctrl_o.sweep       = drive_q.sweep;
    cdr_ctrl_o.trust       = drive_q.trust;
    cmd_o                  = '0;
    cmd_o.adc_freeze       = adc_freeze_i;
    if (!ctrl_i.enable) begin
      cmd_o.data_mode    = manual_data_mode_i;
      cmd_o.agc_run      = ctrl_i.adapt_manual;
      cmd_o.agc_hold     = manual_data_mode_i;
      cmd_o.adapt_freeze = ctrl_i.adapt_manual ? FreezeNone : FreezeAll;
    end else begin
      cmd_o.data_mode    = modes_q.data_mode;
      cmd_o.data_step    = modes_q.data_mode;
      cmd_o.agc_run      = modes_q.agc_run;
      cmd_o.agc_hold     = modes_q.agc_hold;
      cmd_o.adapt_freeze = modes_q.adapt_freeze;
      cmd_o.update_hold  = modes_q.data_mode && low_density_i;
      cmd_o.preset       = preset_q;
      if (!ctrl_i.adc_manual) begin
        cmd_o.adc_freeze[NRX_ADC_OFFSET] = modes_q.adc_offset_freeze;
        cmd_o.adc_freeze[NRX_ADC_GAIN]   = modes_q.adc_gain_freeze;
        cmd_o.adc_freeze[NRX_ADC_SKEW]   = modes_q.adc_skew_freeze;
      end
    end
  end

  // The status bundles give only the flags, the locks, the failures and the amplitude.
  logic unused_inputs;

  assign unused_inputs = ^{agc_stat_i.vga_code, agc_stat_i.ctle_code, agc_stat_i.amplitude[6:0],
                           agc_stat_i.clips, agc_stat_i.clip_hold, cdr_stat_i.code,
                           cdr_stat_i.phase, cdr_stat_i.freq, cdr_stat_i.wrap,
                           cdr_stat_i.low_density, cdr_stat_i.search_best,
                           adapt_stat_i.running, adapt_stat_i.tap, adapt_stat_i.level,
                           adapt_stat_i.target};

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
    stat_o.preset     = preset_stat_q;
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

  data_mode_holds_agc_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) cmd_o.data_mode |-> cmd_o.agc_hold);

  modes_follow_state_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) modes_q == modes_of(state_q));

  load_only_frozen_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) cmd_o.preset.load |->
                   cmd_o.adapt_freeze == FreezeAll &&
                   (state_q == NRX_SEQ_PRESET || state_q == NRX_SEQ_FREQ))
  else $error("nrx_seq: a preset load while an adaptation group may run");

  scan_ends_on_time_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !dp_rst_ni) state_q == NRX_SEQ_PRESET |->
                   step_timer_q <= StepW'(ScanLast));

  disabled_passes_through_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !ctrl_i.enable |->
                   cmd_o.data_mode == manual_data_mode_i && cmd_o.agc_hold == manual_data_mode_i &&
                   cmd_o.agc_run == ctrl_i.adapt_manual &&
                   cmd_o.adapt_freeze == (ctrl_i.adapt_manual ? FreezeNone : FreezeAll) &&
                   !cmd_o.update_hold && !cmd_o.preset.load && cmd_o.adc_freeze == adc_freeze_i);

  adc_manual_passes_through_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ctrl_i.adc_manual |->
                   cmd_o.adc_freeze == adc_freeze_i);

  disabled_drive_follows_fields_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !ctrl_i.enable |=> drive_q == $past(
      field_drive
  ));
`endif

endmodule
