// Shared configuration, widths and register bundles of the Navy-RXDSP lane.
package nrx_pkg;

  // BUILD KIND
  typedef enum logic [0:0] {
    NRX_BUILD_LR = 1'b0,  // long-reach: 24-tap FFE, MLSE to the PCS
    NRX_BUILD_LL = 1'b1   // low-latency: 12-tap FFE, look-ahead DFE to the PCS
  } nrx_build_e;

  // CONFIGURATION STRUCT
  typedef struct packed {
    nrx_build_e  build;
    int unsigned par;        // symbols per word (P)
    int unsigned sub_adcs;   // time-interleaved sub-ADCs
    int unsigned adc_w;      // ADC sample width
    int unsigned y_w;        // equalized sample width
    int unsigned coef_w;     // FFE coefficient width
    int unsigned taps;       // FFE taps
    int unsigned pre_taps;   // FFE pre-cursor taps
    int unsigned sub_block;  // MLSE sub-block length
    int unsigned afe_delay;  // words from a code change to the first ADC word sampled with it
  } nrx_cfg_t;

  // FIXED WIDTHS
  // The register map and the MLSE metric bound are derived from these, so every
  // configuration must carry the same values in its width fields.
  localparam int unsigned NRX_ADC_W = 8;
  localparam int unsigned NRX_X_W = 8;
  localparam int unsigned NRX_Y_W = 8;
  localparam int unsigned NRX_COEF_W = 10;
  localparam int unsigned NRX_COEF_FRAC = 8;
  localparam int unsigned NRX_LVL_W = 8;
  localparam int unsigned NRX_A_W = 9;  // a from -2 to 255/128
  localparam int unsigned NRX_A_FRAC = 7;
  localparam int unsigned NRX_THR_W = NRX_Y_W + 2;  // speculative thresholds and references
  localparam int unsigned NRX_BM_W = 8;  // saturated branch metric
  localparam int unsigned NRX_METRIC_W = 14;
  localparam int unsigned NRX_SYM_W = 2;
  localparam int unsigned NRX_CODE_W = 6;
  localparam int unsigned NRX_VGA_W = 6;
  localparam int unsigned NRX_CTLE_W = 4;
  localparam int unsigned NRX_SKEW_W = 6;
  localparam int unsigned NRX_OFF_W = 8;
  localparam int unsigned NRX_GAIN_W = 10;
  localparam int unsigned NRX_MARGIN_W = 10;
  localparam int unsigned NRX_CNT_W = 32;
  localparam int unsigned NRX_MAX_TAPS = 24;
  localparam int unsigned NRX_MAX_SUB_ADCS = 32;
  localparam int unsigned NRX_LEVELS = 4;
  localparam int unsigned NRX_MAX_AFE_DELAY = 3;

  // PIPELINE DEPTH
  // Edges from the ADC input register to the PCS output register. Neither
  // depends on P, so the small-P proof configurations keep the product's N.
  localparam int unsigned NRX_LATENCY_LR = 15;
  localparam int unsigned NRX_LATENCY_LL = 7;

  // SHIPPED AND PROOF CONFIGURATIONS
  localparam nrx_cfg_t NRX_CFG_LR = '{
      build: NRX_BUILD_LR,
      par: 128,
      sub_adcs: 32,
      adc_w: NRX_ADC_W,
      y_w: NRX_Y_W,
      coef_w: NRX_COEF_W,
      taps: 24,
      pre_taps: 3,
      sub_block: 16,
      afe_delay: 3
  };

  localparam nrx_cfg_t NRX_CFG_LL = '{
      build: NRX_BUILD_LL,
      par: 128,
      sub_adcs: 32,
      adc_w: NRX_ADC_W,
      y_w: NRX_Y_W,
      coef_w: NRX_COEF_W,
      taps: 12,
      pre_taps: 3,
      sub_block: 16,
      afe_delay: 3
  };

  localparam nrx_cfg_t NRX_CFG_LR_P8 = '{
      build: NRX_BUILD_LR,
      par: 8,
      sub_adcs: 4,
      adc_w: NRX_ADC_W,
      y_w: NRX_Y_W,
      coef_w: NRX_COEF_W,
      taps: 6,
      pre_taps: 1,
      sub_block: 4,
      afe_delay: 1
  };

  localparam nrx_cfg_t NRX_CFG_LL_P8 = '{
      build: NRX_BUILD_LL,
      par: 8,
      sub_adcs: 4,
      adc_w: NRX_ADC_W,
      y_w: NRX_Y_W,
      coef_w: NRX_COEF_W,
      taps: 4,
      pre_taps: 1,
      sub_block: 4,
      afe_delay: 0
  };

  localparam nrx_cfg_t NRX_CFG_LL_P4 = '{
      build: NRX_BUILD_LL,
      par: 4,
      sub_adcs: 2,
      adc_w: NRX_ADC_W,
      y_w: NRX_Y_W,
      coef_w: NRX_COEF_W,
      taps: 4,
      pre_taps: 1,
      sub_block: 4,
      afe_delay: 2
  };

  // DERIVED VALUES
  function automatic int unsigned nrx_latency(nrx_cfg_t cfg);
    return (cfg.build == NRX_BUILD_LR) ? NRX_LATENCY_LR : NRX_LATENCY_LL;
  endfunction

  function automatic int unsigned nrx_post_taps(nrx_cfg_t cfg);
    return cfg.taps - cfg.pre_taps - 1;
  endfunction

  function automatic int unsigned nrx_slip_delay(nrx_cfg_t cfg);
    return 1 + cfg.afe_delay + nrx_latency(cfg);
  endfunction

  // Every rule a configuration must meet; elaboration stops on the first failure.
  function automatic bit nrx_cfg_valid(nrx_cfg_t cfg);
    return (cfg.par >= 4) && (cfg.par <= 128) && ((cfg.par & (cfg.par - 1)) == 0) &&
        (cfg.sub_adcs >= 1) && (cfg.sub_adcs <= NRX_MAX_SUB_ADCS) &&
        (cfg.par % cfg.sub_adcs == 0) &&
        (cfg.sub_block >= 2) && (cfg.par % cfg.sub_block == 0) &&
        ((cfg.sub_block & (cfg.sub_block - 1)) == 0) &&
        (cfg.adc_w == NRX_ADC_W) && (cfg.y_w == NRX_Y_W) && (cfg.coef_w == NRX_COEF_W) &&
        (cfg.taps >= cfg.pre_taps + 2) && (cfg.taps <= NRX_MAX_TAPS) &&
        (cfg.pre_taps >= 1) && (nrx_post_taps(cfg) <= cfg.par) && (cfg.pre_taps <= cfg.par) &&
        (cfg.afe_delay <= NRX_MAX_AFE_DELAY);
  endfunction

  // APB4
  localparam int unsigned NRX_APB_ADDR_W = 12;
  localparam int unsigned NRX_APB_DATA_W = 32;

  typedef struct packed {
    logic                        psel;
    logic                        penable;
    logic                        pwrite;
    logic [NRX_APB_ADDR_W-1:0]   paddr;
    logic [2:0]                  pprot;
    logic [NRX_APB_DATA_W-1:0]   pwdata;
    logic [NRX_APB_DATA_W/8-1:0] pstrb;
  } nrx_apb_req_t;

  typedef struct packed {
    logic                      pready;
    logic [NRX_APB_DATA_W-1:0] prdata;
    logic                      pslverr;
  } nrx_apb_rsp_t;

  // SCALAR TYPES
  typedef logic signed [NRX_COEF_W-1:0] nrx_coef_t;
  typedef logic signed [NRX_LVL_W-1:0] nrx_level_t;
  typedef logic signed [NRX_A_W-1:0] nrx_target_t;
  typedef logic [NRX_CNT_W-1:0] nrx_count_t;

  // FFE bank write and swap request, from the registers or the adaptation engine
  typedef struct packed {
    logic                            write;  // one-cycle strobe
    logic [$clog2(NRX_MAX_TAPS)-1:0] tap;
    nrx_coef_t                       value;
    logic                            swap;   // one-cycle strobe
  } nrx_bank_req_t;

  // Level tables, switched together at one edge. spec_threshold[h][m] is
  // threshold m shifted by a.L(h); reference[i][j] is L(j) + a.L(i).
  typedef struct packed {
    logic [NRX_LEVELS-1:0][NRX_LVL_W-1:0]                 level;
    nrx_target_t                                          target;
    logic [NRX_LEVELS-2:0][NRX_LVL_W-1:0]                 threshold;
    logic [NRX_LEVELS-1:0][NRX_LEVELS-2:0][NRX_THR_W-1:0] spec_threshold;
    logic [NRX_LEVELS-1:0][NRX_LEVELS-1:0][NRX_THR_W-1:0] reference;
  } nrx_level_table_t;

  // Wrap event from the clock recovery to the slip delay line
  typedef struct packed {
    logic event_valid;
    logic repeat_dir;   // 1: carry, one symbol sampled twice; 0: borrow, one symbol dropped
  } nrx_wrap_t;

  // REGISTER BUNDLES
  // Register fields to each unit and status back to the registers. Per-tap and
  // per-sub-ADC arrays are sized for the largest configuration; a smaller
  // configuration uses the low entries and ties the rest to zero.

  typedef struct packed {
    logic precode_en;  // inverse 1/(1+D) mod 4 precoding
    logic data_mode;   // manual data mode until the sequencer drives it
  } nrx_demap_ctrl_t;

  localparam int unsigned NRX_ADC_LOOPS = 3;

  typedef enum int unsigned {
    NRX_ADC_OFFSET = 0,
    NRX_ADC_GAIN   = 1,
    NRX_ADC_SKEW   = 2
  } nrx_adc_loop_e;

  typedef struct packed {
    logic [NRX_MAX_SUB_ADCS-1:0][NRX_OFF_W-1:0]  offset;
    logic [NRX_MAX_SUB_ADCS-1:0][NRX_GAIN_W-1:0] gain;
    logic [NRX_MAX_SUB_ADCS-1:0]                 offset_write;   // strobes, one per sub-ADC
    logic [NRX_MAX_SUB_ADCS-1:0]                 gain_write;
    logic                                        offset_freeze;
    logic                                        gain_freeze;
    logic                                        skew_freeze;
    logic [3:0]                                  offset_step;
    logic [3:0]                                  gain_step;
    logic [3:0]                                  skew_step;
  } nrx_adcif_ctrl_t;

  typedef struct packed {
    logic [NRX_MAX_SUB_ADCS-1:0][NRX_OFF_W-1:0]  offset;
    logic [NRX_MAX_SUB_ADCS-1:0][NRX_GAIN_W-1:0] gain;
    logic [NRX_MAX_SUB_ADCS-1:0][NRX_SKEW_W-1:0] skew;
  } nrx_adcif_stat_t;

  typedef struct packed {nrx_bank_req_t bank;} nrx_ffe_ctrl_t;

  typedef struct packed {
    logic [NRX_MAX_TAPS-1:0][NRX_COEF_W-1:0] shadow;
    logic [NRX_MAX_TAPS-1:0][NRX_COEF_W-1:0] active;
    logic                                    swapped;  // the active bank loaded on this edge
  } nrx_ffe_stat_t;

  typedef struct packed {
    logic [NRX_LEVELS-1:0]                level_write;   // strobes
    logic                                 target_write;
    logic [NRX_LEVELS-1:0][NRX_LVL_W-1:0] level_value;   // value of each written level
    nrx_target_t                          target_value;
  } nrx_levels_ctrl_t;

  typedef struct packed {
    logic [NRX_LEVELS-1:0][NRX_LVL_W-1:0] level;
    nrx_target_t                          target;
    logic [NRX_LEVELS-2:0][NRX_LVL_W-1:0] threshold;
  } nrx_levels_stat_t;

  typedef struct packed {
    logic [NRX_MARGIN_W-1:0] margin;  // reliability distance to the threshold
  } nrx_dfe_ctrl_t;

  typedef struct packed {
    logic [NRX_MARGIN_W-1:0] margin;  // path-metric margin threshold
  } nrx_mlse_ctrl_t;

  // Clock recovery. Frequency and phase are in code steps with
  // NRX_CDR_FRAC_W fraction bits; the frequency is signed, in steps a word.
  localparam int unsigned NRX_CDR_FRAC_W = 16;
  localparam int unsigned NRX_CDR_REG_W = 24;  // phase, frequency and search step fields
  localparam int unsigned NRX_CDR_SWEEP_STEP = 3;  // code steps a word in sweep mode
  localparam int unsigned NRX_CDR_RANGE_PPM = 300;  // frequency clamp
  localparam int unsigned NRX_CDR_REST_PPM = 10;  // below it a code at the wrap holds there
  localparam int unsigned NRX_CDR_GRID_PPM = 50;  // reset spacing of the search grid

  // A line offset in ppm as a frequency in code steps a word. The steps a word
  // grow with the slots of a word, so the clamp and the grid are set from ppm
  // and hold the same line offsets in every configuration.
  function automatic int unsigned nrx_cdr_ppm(int unsigned par, int unsigned ppm);
    return int'((longint'(par) * longint'(ppm) * 64 * (longint'(1) << NRX_CDR_FRAC_W)) / 1000000);
  endfunction

  typedef struct packed {
    logic                     manual;         // code slews toward manual_code, loop held
    logic [NRX_CODE_W-1:0]    manual_code;
    logic                     freeze;         // detector gated, accumulator keeps the frequency
    logic                     fast;           // fast gain setting
    logic                     integral_en;    // integral path into the frequency accumulator
    logic [3:0]               kp_fast;        // proportional gain shift
    logic [3:0]               ki_fast;        // integral gain shift
    logic [3:0]               kp_slow;
    logic [3:0]               ki_slow;
    logic [1:0]               lead_fast;      // direct term 2^(lead - L) times the proportional, 0 off
    logic [1:0]               lead_slow;
    logic [3:0]               gain_trim;      // every gain times (16 + gain_trim) / 16
    logic [7:0]               density_floor;  // transitions per word below which the detector is gated
    logic                     freq_write;     // strobe: load freq_value into the frequency accumulator
    logic [NRX_CDR_REG_W-1:0] freq_value;
    logic                     search;         // frequency search mode
    logic                     sweep;          // code turned by NRX_CDR_SWEEP_STEP a word, loop held
    logic                     trust;          // integral path skips words over trust_limit unless leaning
    logic [15:0]              search_step;    // grid spacing, frequency LSB
    logic [15:0]              search_dwell;   // words per grid point
    logic [7:0]               lock_error;     // slicer error counted as a lock failure, y LSB
    logic [15:0]              lock_limit;     // a survey goes on to its best point at or below this count
    logic [7:0]               trust_limit;    // most slicer failures of a word the integral path takes
    logic [3:0]               phase_window;   // log2 of the words in a phase-lock window
    logic [15:0]              phase_threshold;  // mean proportional term a word below which the phase is locked
  } nrx_cdr_ctrl_t;

  typedef struct packed {
    logic [NRX_CODE_W-1:0]    code;
    logic [NRX_CDR_REG_W-1:0] phase;          // accumulator, code in bits 21:16
    logic [NRX_CDR_REG_W-1:0] freq;           // frequency accumulator, signed, steps a word
    logic                     wrap;           // a wrap on this edge
    logic                     low_density;
    logic                     search_locked;  // the search holds the best grid point of a sweep
    logic [23:0]              search_best;    // lowest failure count of the sweep
    logic                     phase_locked;   // the last phase-lock window passed
    logic [7:0]               word_failures;  // slicer failures of the last word
  } nrx_cdr_stat_t;

  // Event strobes and counts of one edge, for the saturating counters
  typedef struct packed {
    logic [7:0] clip;  // clipped samples in the word
    logic       swap;  // FFE bank swap
    logic       wrap;  // interpolator code wrap
    logic       slip;  // slip indicated on the PCS word
    logic [7:0] flag;  // reliability flags set in the PCS word
  } nrx_event_t;

  // ADAPTATION
  localparam int unsigned NRX_GROUPS = 4;
  localparam int unsigned NRX_SPACING = 24;  // design level spacing, y LSB

  typedef enum int unsigned {
    NRX_GROUP_FFE    = 0,  // FFE taps but the main cursor and the first pre-cursor
    NRX_GROUP_TARGET = 1,  // MLSE target (LR) or DFE tap (LL)
    NRX_GROUP_LEVELS = 2,  // the four level estimates
    NRX_GROUP_GAIN   = 3   // the main cursor and the tied first pre-cursor
  } nrx_group_e;

  localparam int unsigned NRX_ADAPT_FRAC = 15;  // accumulator fraction bits of every group

  typedef struct packed {
    logic [NRX_GROUPS-1:0]      freeze;         // software freeze per group
    logic [NRX_GROUPS-1:0][3:0] step;           // step size per group, a right shift
    logic [15:0]                bank_interval;  // words between bank writes of the engine
    logic [3:0]                 settle_window;  // log2 of the updates in a settle window
    logic [3:0]                 settle_limit;   // integer move in a window still counted as settled
    logic [3:0]                 settle_count;   // consecutive good windows for settled
    logic [3:0]                 settle_errors;  // large errors allowed in a window, a right shift of its length
    logic                       blind;          // start-up error rules
    logic [3:0]                 gear_step;      // step shift of the first FFE updates after a load
    logic [3:0]                 gear_length;    // log2 of the updates taken with gear_step, 0 off
    logic [3:0]                 data_step;      // step shift of the FFE group in the sequencer's data mode
    nrx_target_t                target_min;     // the target accumulator is held within these
    nrx_target_t                target_max;
  } nrx_adapt_ctrl_t;

  typedef struct packed {
    logic [NRX_GROUPS-1:0]                   running;  // effective freeze low
    logic [NRX_GROUPS-1:0]                   settled;  // group converged, for the sequencer
    logic [NRX_MAX_TAPS-1:0][NRX_COEF_W-1:0] tap;      // accumulator integer parts
    logic [NRX_LEVELS-1:0][NRX_LVL_W-1:0]    level;
    nrx_target_t                             target;
  } nrx_adapt_stat_t;

  // Spacings of neighbouring levels, exact in one bit more than a level
  typedef logic signed [NRX_LVL_W:0] nrx_spacing_t;

  typedef struct packed {
    nrx_spacing_t lower;  // L(1) - L(0)
    nrx_spacing_t inner;  // L(2) - L(1)
    nrx_spacing_t upper;  // L(3) - L(2)
  } nrx_level_spacing_t;

  function automatic nrx_level_spacing_t nrx_level_spacing(
      logic [NRX_LEVELS-1:0][NRX_LVL_W-1:0] level);
    nrx_level_spacing_t spacing;
    spacing.lower = nrx_spacing_t'($signed(level[1])) - nrx_spacing_t'($signed(level[0]));
    spacing.inner = nrx_spacing_t'($signed(level[2])) - nrx_spacing_t'($signed(level[1]));
    spacing.upper = nrx_spacing_t'($signed(level[3])) - nrx_spacing_t'($signed(level[2]));
    return spacing;
  endfunction

  // GAIN LOOP AND SIGNAL DETECT
  localparam int unsigned NRX_CTLE_TABLE = 8;  // CTLE table entries, by the VGA code's top bits

  typedef struct packed {
    logic                                       enable;       // gain loop runs
    logic                                       vga_manual;   // vga_code drives the port
    logic                                       ctle_manual;  // ctle_code drives the port
    logic [NRX_VGA_W-1:0]                       vga_code;
    logic [NRX_CTLE_W-1:0]                      ctle_code;
    logic [NRX_CTLE_TABLE-1:0][NRX_CTLE_W-1:0]  ctle_table;
    logic [7:0]                                 target;       // mean absolute sample, ADC LSB
    logic [3:0]                                 window;       // log2 of the words a measurement spans
    logic [7:0]                                 clip_limit;   // clipped samples a window that step the gain down
    logic [7:0]                                 detect_level; // signal-detect amplitude
    logic [7:0]                                 loss_level;   // loss-of-signal amplitude, below detect_level
    logic [15:0]                                detect_time;  // words above detect_level to assert signal detect
    logic [15:0]                                loss_time;    // words below loss_level to deassert it
  } nrx_agc_ctrl_t;

  typedef struct packed {
    logic [NRX_VGA_W-1:0]  vga_code;
    logic [NRX_CTLE_W-1:0] ctle_code;
    logic [15:0]           amplitude;      // last window mean absolute sample, 8 fraction bits
    logic [15:0]           clips;          // clipped samples in the last window
    logic                  signal_detect;
    logic                  settled;        // amplitude within the target band
    logic                  clip_hold;      // a window clipped, steps up blocked
  } nrx_agc_stat_t;

  // SEQUENCER
  typedef enum logic [3:0] {
    NRX_SEQ_IDLE   = 4'd0,
    NRX_SEQ_DETECT = 4'd1,
    NRX_SEQ_AGC    = 4'd2,
    NRX_SEQ_PRESET = 4'd3,
    NRX_SEQ_FREQ   = 4'd4,
    NRX_SEQ_PHASE  = 4'd5,
    NRX_SEQ_ADAPT  = 4'd6,
    NRX_SEQ_DATA   = 4'd7,
    NRX_SEQ_FAIL   = 4'd8
  } nrx_seq_state_e;

  localparam int unsigned NRX_SEQ_STEPS = 6;  // DETECT to ADAPT, each with its own timeout

  typedef enum logic [1:0] {
    NRX_FAIL_NONE  = 2'd0,
    NRX_FAIL_STEP  = 2'd1,  // a step timeout
    NRX_FAIL_LIMIT = 2'd2   // the acquisition limit
  } nrx_seq_fail_e;

  // FFE and target presets, tried in turn while the lane starts up
  localparam int unsigned NRX_PRESETS = 4;
  localparam int unsigned NRX_PRESET_W = 2;

  typedef struct packed {
    logic                    load;   // strobe: both banks and the target take preset index
    logic [NRX_PRESET_W-1:0] index;
    nrx_coef_t               main;   // main cursor of the load, scaled to the line
  } nrx_preset_cmd_t;

  typedef struct packed {
    logic                           enable;        // the sequencer drives modes, freezes and data mode
    logic                           restart;       // strobe: leave any state for DETECT, timer cleared
    logic [NRX_SEQ_STEPS-1:0][15:0] timeout;       // words allowed in each step
    logic [31:0]                    acq_limit;     // words from the start of acquisition to failure
    logic                           adapt_manual;  // disabled sequencer leaves the freezes to software
    logic                           adc_manual;    // enabled sequencer leaves the sub-ADC freezes to software
    logic                           preset_force;  // the preset step loads preset and skips the scan
    logic [NRX_PRESET_W-1:0]        preset;
  } nrx_seq_ctrl_t;

  // What the sequencer drives while it is enabled
  typedef struct packed {
    logic                     data_mode;
    logic                     data_step;    // the FFE group takes its data-mode step
    logic                     agc_run;
    logic                     agc_hold;     // the VGA steps only down, on the clip alarm
    logic [NRX_GROUPS-1:0]    adapt_freeze;
    logic                     update_hold;  // gain and sub-ADC updates held on this word
    logic [NRX_ADC_LOOPS-1:0] adc_freeze;   // sub-ADC loop freezes in use, by nrx_adc_loop_e
    nrx_preset_cmd_t          preset;
  } nrx_seq_cmd_t;

  typedef struct packed {
    nrx_seq_state_e          state;
    logic [15:0]             step_timer;
    logic [31:0]             acq_timer;
    nrx_seq_state_e          fail_state;  // state of the last failure
    nrx_seq_fail_e           fail_cause;
    logic                    failed;
    logic                    fail_event;  // strobe, to the interrupt
    logic                    relock;      // strobe: loss of signal started a relock
    logic                    data_event;  // strobe: data mode entered
    logic [NRX_PRESET_W-1:0] preset;      // preset of the last load
  } nrx_seq_stat_t;

  // MONITOR
  localparam int unsigned NRX_PRBS_W = 31;       // highest polynomial degree
  localparam int unsigned NRX_MON_COUNTERS = 9;  // bit, symbol, word errors, slips, flags, clips, swaps, wraps, eye
  localparam int unsigned NRX_HIST_BINS = 256;   // 4 levels of 64 bins
  localparam int unsigned NRX_HIST_W = 24;       // saturating bin count
  localparam int unsigned NRX_SNR_W = 48;        // saturating power sums

  typedef enum int unsigned {
    NRX_COUNT_BIT_ERR  = 0,
    NRX_COUNT_SYM_ERR  = 1,
    NRX_COUNT_WORD_ERR = 2,
    NRX_COUNT_SLIP     = 3,
    NRX_COUNT_FLAG     = 4,
    NRX_COUNT_CLIP     = 5,
    NRX_COUNT_SWAP     = 6,
    NRX_COUNT_WRAP     = 7,
    NRX_COUNT_EYE      = 8
  } nrx_count_e;

  typedef struct packed {
    logic                  prbs_enable;
    logic [NRX_PRBS_W-1:0] prbs_poly;     // bit e-1 set for each nonzero exponent e
    logic                  prbs_invert;
    logic [7:0]            lock_words;    // error-free words to lock
    logic [7:0]            unlock_errors; // bit errors in one word that drop lock
    logic                  hist_enable;
    logic [6:0]            hist_slot;     // slot sampled into the histograms
    logic                  hist_clear;    // strobe
    logic [4:0]            snr_window;    // log2 of the words summed
    logic                  snr_start;     // strobe
    logic signed [7:0]     eye_offset;    // reference slicer offset, y LSB
  } nrx_mon_ctrl_t;

  // Register-side accesses to the monitor, all one-cycle strobes
  typedef struct packed {
    logic [NRX_MON_COUNTERS-1:0]      read_clear;  // counter read on this edge, cleared behind it
    logic                             capture;     // copy every counter to its snapshot
    logic                             clear;       // clear every counter
    logic                             hist_read;   // read port taken, this word's sample skipped
    logic [$clog2(NRX_HIST_BINS)-1:0] hist_addr;
  } nrx_mon_access_t;

  typedef struct packed {
    logic [NRX_MON_COUNTERS-1:0][NRX_CNT_W-1:0] count;
    logic [NRX_MON_COUNTERS-1:0][NRX_CNT_W-1:0] snap;
    logic [NRX_MON_COUNTERS-1:0]                saturated;       // count is all ones
    logic                                       saturate_event;  // strobe: a counter saturated
    logic                                       prbs_locked;
    logic                                       prbs_lost;       // strobe: lock dropped
    logic                                       prbs_building;   // reference masks being built
    logic [NRX_HIST_W-1:0]                      hist_data;       // bin read one edge after hist_read
    logic                                       hist_busy;       // clear running
    logic [NRX_SNR_W-1:0]                       signal_power;
    logic [NRX_SNR_W-1:0]                       error_power;
    logic                                       snr_running;
    logic                                       snr_done;
  } nrx_mon_stat_t;

endpackage
