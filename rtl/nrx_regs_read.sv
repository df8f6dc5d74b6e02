// Read data of the register block, selected by the decoded address of the transfer.
module nrx_regs_read
  import nrx_pkg::*;
  import nrx_regs_pkg::*;
#(
    parameter nrx_cfg_t CFG = NRX_CFG_LR
) (
    input  nrx_reg_decode_t                       decode_i,
    input  logic                                  dp_reset_i,
    input  logic             [       IrqBits-1:0] irq_status_i,
    input  logic             [       IrqBits-1:0] irq_enable_i,
    input  nrx_adcif_ctrl_t                       adcif_ctrl_i,
    input  nrx_adcif_stat_t                       adcif_stat_i,
    input  nrx_agc_ctrl_t                         agc_ctrl_i,
    input  nrx_agc_stat_t                         agc_stat_i,
    input  nrx_ffe_stat_t                         ffe_stat_i,
    input  nrx_adapt_ctrl_t                       adapt_ctrl_i,
    input  nrx_adapt_stat_t                       adapt_stat_i,
    input  nrx_levels_stat_t                      levels_stat_i,
    input  nrx_level_table_t                      table_i,
    input  nrx_dfe_ctrl_t                         dfe_ctrl_i,
    input  nrx_mlse_ctrl_t                        mlse_ctrl_i,
    input  nrx_cdr_ctrl_t                         cdr_ctrl_i,
    input  nrx_cdr_ctrl_t                         cdr_effective_i,
    input  nrx_cdr_stat_t                         cdr_stat_i,
    input  nrx_demap_ctrl_t                       demap_ctrl_i,
    input  nrx_mon_ctrl_t                         mon_ctrl_i,
    input  logic             [               1:0] hist_level_i,
    input  nrx_mon_stat_t                         mon_stat_i,
    input  nrx_seq_ctrl_t                         seq_ctrl_i,
    input  nrx_seq_cmd_t                          seq_cmd_i,
    input  nrx_seq_stat_t                         seq_stat_i,
    output logic             [NRX_APB_DATA_W-1:0] value_o
);

  localparam int unsigned DataW = NRX_APB_DATA_W;

  nrx_reg_e              kind;
  logic     [IndexW-1:0] index;
  logic     [       1:0] level_index;
  logic     [       3:0] reference_index;
  logic     [      47:0] power;

  assign kind            = decode_i.kind;
  assign index           = decode_i.index;
  assign level_index     = index[1:0];
  assign reference_index = index[3:0];

  // ARRAY ENTRIES
  // Arrays whose length is not a power of two are read through a mux of
  // constant indexes, so that no read can pass the end of the array. The
  // decode refuses every index beyond the count.
  logic [ NRX_CNT_W-1:0] count_entry;
  logic [ NRX_CNT_W-1:0] snap_entry;
  logic [NRX_COEF_W-1:0] shadow_entry;
  logic [NRX_COEF_W-1:0] active_entry;
  logic [NRX_COEF_W-1:0] tap_entry;
  logic [ NRX_LVL_W-1:0] threshold_entry;
  logic [ NRX_THR_W-1:0] spec_entry;
  logic [          15:0] timeout_entry;

  always_comb begin
    count_entry = '0;
    snap_entry  = '0;
    for (int c = 0; c < NRX_MON_COUNTERS; c++) begin
      if (32'(index) == c) begin
        count_entry = mon_stat_i.count[c];
        snap_entry  = mon_stat_i.snap[c];
      end
    end
  end

  always_comb begin
    shadow_entry = '0;
    active_entry = '0;
    tap_entry    = '0;
    for (int t = 0; t < NRX_MAX_TAPS; t++) begin
      if (32'(index) == t) begin
        shadow_entry = ffe_stat_i.shadow[t];
        active_entry = ffe_stat_i.active[t];
        tap_entry    = adapt_stat_i.tap[t];
      end
    end
  end

  // Speculative threshold i = 3h + m
  always_comb begin
    threshold_entry = '0;
    spec_entry      = '0;
    for (int m = 0; m < NRX_LEVELS - 1; m++) begin
      if (32'(index) == m) threshold_entry = levels_stat_i.threshold[m];
    end
    for (int h = 0; h < NRX_LEVELS; h++) begin
      for (int m = 0; m < NRX_LEVELS - 1; m++) begin
        if (32'(index) == (NRX_LEVELS - 1) * h + m) spec_entry = table_i.spec_threshold[h][m];
      end
    end
  end

  always_comb begin
    timeout_entry = '0;
    for (int s = 0; s < NRX_SEQ_STEPS; s++) begin
      if (32'(index) == s) timeout_entry = seq_ctrl_i.timeout[s];
    end
  end

  assign power = index[1] ? mon_stat_i.error_power : mon_stat_i.signal_power;

  // LANE, ADC INTERFACE, GAIN LOOP AND FFE
  logic [DataW-1:0] front_value;

  always_comb begin
    front_value = '0;
    case (kind)
      RegId:           front_value = {IdMagic, IdVersion};
      RegConfig0: begin
        front_value[0]     = CFG.build;
        front_value[5:4]   = 2'(CFG.afe_delay);
        front_value[15:8]  = 8'(CFG.par);
        front_value[20:16] = 5'(CFG.taps);
        front_value[23:21] = 3'(CFG.pre_taps);
        front_value[29:24] = 6'(CFG.sub_adcs);
      end
      RegConfig1: begin
        front_value[7:0]  = 8'(CFG.sub_block);
        front_value[15:8] = 8'(nrx_latency(CFG));
      end
      RegLaneCtrl:     front_value[0] = dp_reset_i;
      RegIrqStatus:    front_value[IrqBits-1:0] = irq_status_i;
      RegIrqEnable:    front_value[IrqBits-1:0] = irq_enable_i;
      RegCount:        front_value = count_entry;
      RegSnap:         front_value = snap_entry;
      RegAdcCtrl: begin
        front_value[0]     = adcif_ctrl_i.offset_freeze;
        front_value[1]     = adcif_ctrl_i.gain_freeze;
        front_value[2]     = adcif_ctrl_i.skew_freeze;
        front_value[11:8]  = adcif_ctrl_i.offset_step;
        front_value[15:12] = adcif_ctrl_i.gain_step;
        front_value[19:16] = adcif_ctrl_i.skew_step;
      end
      RegAdcSkew: begin
        for (int k = 0; k < 4; k++) begin
          if (4 * int'(index) + k < CFG.sub_adcs) begin
            front_value[8*k+:NRX_SKEW_W] = adcif_stat_i.skew[4*index+k];
          end
        end
      end
      RegAdcCorr: begin
        front_value[NRX_OFF_W-1:0]  = adcif_stat_i.offset[index[4:0]];
        front_value[16+:NRX_GAIN_W] = adcif_stat_i.gain[index[4:0]];
      end
      RegAgcCtrl: begin
        front_value[0]              = agc_ctrl_i.enable;
        front_value[1]              = agc_ctrl_i.vga_manual;
        front_value[2]              = agc_ctrl_i.ctle_manual;
        front_value[8+:NRX_VGA_W]   = agc_ctrl_i.vga_code;
        front_value[16+:NRX_CTLE_W] = agc_ctrl_i.ctle_code;
        front_value[27:24]          = agc_ctrl_i.window;
      end
      RegAgcGain: begin
        front_value[7:0]  = agc_ctrl_i.target;
        front_value[15:8] = agc_ctrl_i.clip_limit;
      end
      RegAgcDetect: begin
        front_value[7:0]  = agc_ctrl_i.detect_level;
        front_value[15:8] = agc_ctrl_i.loss_level;
      end
      RegAgcTime: begin
        front_value[15:0]  = agc_ctrl_i.detect_time;
        front_value[31:16] = agc_ctrl_i.loss_time;
      end
      RegAgcTable: begin
        for (int k = 0; k < NRX_CTLE_TABLE; k++) begin
          front_value[NRX_CTLE_W*k+:NRX_CTLE_W] = agc_ctrl_i.ctle_table[k];
        end
      end
      RegAgcCodes: begin
        front_value[NRX_VGA_W-1:0] = agc_stat_i.vga_code;
        front_value[8+:NRX_CTLE_W] = agc_stat_i.ctle_code;
      end
      RegAgcStatus: begin
        front_value[0]     = agc_stat_i.signal_detect;
        front_value[1]     = agc_stat_i.settled;
        front_value[2]     = agc_stat_i.clip_hold;
        front_value[31:16] = agc_stat_i.clips;
      end
      RegAgcAmplitude: front_value[15:0] = agc_stat_i.amplitude;
      RegFfeShadow:    front_value[NRX_COEF_W-1:0] = shadow_entry;
      RegFfeActive:    front_value[NRX_COEF_W-1:0] = active_entry;
      default:         front_value = '0;
    endcase
  end

  // ADAPTATION, LEVELS, MARGINS AND CLOCK RECOVERY
  logic [DataW-1:0] loop_value;

  always_comb begin
    loop_value = '0;
    case (kind)
      RegAdaptCtrl: begin
        loop_value[NRX_GROUPS-1:0] = adapt_ctrl_i.freeze;
        for (int g = 0; g < NRX_GROUPS; g++) loop_value[8+4*g+:4] = adapt_ctrl_i.step[g];
        loop_value[27:24] = adapt_ctrl_i.settle_window;
        loop_value[31:28] = adapt_ctrl_i.settle_limit;
      end
      RegAdaptInterval: loop_value[15:0] = adapt_ctrl_i.bank_interval;
      RegAdaptStatus: begin
        loop_value[NRX_GROUPS-1:0] = adapt_stat_i.running;
        loop_value[8+:NRX_GROUPS]  = adapt_stat_i.settled;
      end
      RegAdaptStart: begin
        loop_value[0]     = adapt_ctrl_i.blind;
        loop_value[7:4]   = adapt_ctrl_i.gear_step;
        loop_value[11:8]  = adapt_ctrl_i.gear_length;
        loop_value[15:12] = adapt_ctrl_i.data_step;
        loop_value[19:16] = adapt_ctrl_i.settle_count;
        loop_value[23:20] = adapt_ctrl_i.settle_errors;
      end
      RegAdaptLimits: begin
        loop_value[NRX_A_W-1:0]  = adapt_ctrl_i.target_min;
        loop_value[16+:NRX_A_W]  = adapt_ctrl_i.target_max;
      end
      RegAdaptTap:      loop_value[NRX_COEF_W-1:0] = tap_entry;
      RegAdaptLevel:    loop_value[NRX_LVL_W-1:0] = adapt_stat_i.level[level_index];
      RegAdaptTarget:   loop_value[NRX_A_W-1:0] = adapt_stat_i.target;
      RegLevel:         loop_value[NRX_LVL_W-1:0] = levels_stat_i.level[level_index];
      RegTarget:        loop_value[NRX_A_W-1:0] = levels_stat_i.target;
      RegThreshold:     loop_value[NRX_LVL_W-1:0] = threshold_entry;
      RegSpecThreshold: loop_value[NRX_THR_W-1:0] = spec_entry;
      RegReference: begin
        loop_value[NRX_THR_W-1:0] = table_i.reference[reference_index[3:2]][reference_index[1:0]];
      end
      RegMlseMargin:    loop_value[NRX_MARGIN_W-1:0] = mlse_ctrl_i.margin;
      RegDfeMargin:     loop_value[NRX_MARGIN_W-1:0] = dfe_ctrl_i.margin;
      RegCdrCtrl: begin
        loop_value[0]             = cdr_ctrl_i.manual;
        loop_value[1]             = cdr_ctrl_i.freeze;
        loop_value[2]             = cdr_ctrl_i.fast;
        loop_value[3]             = cdr_ctrl_i.integral_en;
        loop_value[4]             = cdr_ctrl_i.search;
        loop_value[5]             = cdr_ctrl_i.sweep;
        loop_value[6]             = cdr_ctrl_i.trust;
        loop_value[8+:NRX_CODE_W] = cdr_ctrl_i.manual_code;
        loop_value[19:16]         = cdr_ctrl_i.kp_fast;
        loop_value[23:20]         = cdr_ctrl_i.ki_fast;
        loop_value[27:24]         = cdr_ctrl_i.kp_slow;
        loop_value[31:28]         = cdr_ctrl_i.ki_slow;
      end
      RegCdrDensity: begin
        loop_value[7:0]   = cdr_ctrl_i.density_floor;
        loop_value[15:8]  = cdr_ctrl_i.lock_error;
        loop_value[19:16] = cdr_ctrl_i.gain_trim;
        loop_value[21:20] = cdr_ctrl_i.lead_fast;
        loop_value[23:22] = cdr_ctrl_i.lead_slow;
        loop_value[31:24] = cdr_ctrl_i.trust_limit;
      end
      RegCdrSearch: begin
        loop_value[15:0]  = cdr_ctrl_i.search_step;
        loop_value[31:16] = cdr_ctrl_i.search_dwell;
      end
      RegCdrLock:       loop_value[15:0] = cdr_ctrl_i.lock_limit;
      RegCdrFreqLoad:   loop_value[NRX_CDR_REG_W-1:0] = cdr_ctrl_i.freq_value;
      RegCdrStatus: begin
        loop_value[NRX_CODE_W-1:0] = cdr_stat_i.code;
        loop_value[8]              = cdr_stat_i.low_density;
        loop_value[9]              = cdr_stat_i.search_locked;
        loop_value[10]             = cdr_stat_i.phase_locked;
        loop_value[23:16]          = cdr_stat_i.word_failures;
      end
      RegCdrPhaseLock: begin
        loop_value[3:0]   = cdr_ctrl_i.phase_window;
        loop_value[31:16] = cdr_ctrl_i.phase_threshold;
      end
      RegCdrSearchBest: loop_value[23:0] = cdr_stat_i.search_best;
      RegCdrEffectiveTrim: loop_value[3:0] = cdr_effective_i.gain_trim;
      RegCdrPhase:      loop_value[NRX_CDR_REG_W-1:0] = cdr_stat_i.phase;
      RegCdrFreq:       loop_value[NRX_CDR_REG_W-1:0] = cdr_stat_i.freq;
      RegCdrEffective: begin
        loop_value[0]    = cdr_effective_i.manual;
        loop_value[1]    = cdr_effective_i.freeze;
        loop_value[2]    = cdr_effective_i.fast;
        loop_value[3]    = cdr_effective_i.integral_en;
        loop_value[4]    = cdr_effective_i.search;
        loop_value[5]    = cdr_effective_i.sweep;
        loop_value[6]    = cdr_effective_i.trust;
        loop_value[15:8] = cdr_effective_i.lock_error;
        loop_value[31:16] = cdr_effective_i.lock_limit;
      end
      default:          loop_value = '0;
    endcase
  end

  // DEMAP, MONITOR AND SEQUENCER
  logic [DataW-1:0] back_value;

  always_comb begin
    back_value = '0;
    case (kind)
      RegDemapCtrl: begin
        back_value[0] = demap_ctrl_i.precode_en;
        back_value[1] = demap_ctrl_i.data_mode;
      end
      RegMonCtrl: begin
        back_value[0]     = mon_ctrl_i.prbs_enable;
        back_value[1]     = mon_ctrl_i.prbs_invert;
        back_value[2]     = mon_ctrl_i.hist_enable;
        back_value[14:8]  = mon_ctrl_i.hist_slot;
        back_value[20:16] = mon_ctrl_i.snr_window;
        back_value[31:24] = mon_ctrl_i.eye_offset;
      end
      RegMonPoly:       back_value[NRX_PRBS_W-1:0] = mon_ctrl_i.prbs_poly;
      RegMonLock: begin
        back_value[7:0]  = mon_ctrl_i.lock_words;
        back_value[15:8] = mon_ctrl_i.unlock_errors;
      end
      RegMonStatus: begin
        back_value[0] = mon_stat_i.prbs_locked;
        back_value[1] = mon_stat_i.prbs_building;
        back_value[2] = mon_stat_i.hist_busy;
        back_value[3] = mon_stat_i.snr_running;
        back_value[4] = mon_stat_i.snr_done;
      end
      RegMonSaturated:  back_value[NRX_MON_COUNTERS-1:0] = mon_stat_i.saturated;
      RegMonWindow:     back_value[1:0] = hist_level_i;
      RegMonPower:      back_value = index[0] ? DataW'(power[47:32]) : power[31:0];
      RegSeqCtrl: begin
        back_value[0]               = seq_ctrl_i.enable;
        back_value[1]               = seq_ctrl_i.adapt_manual;
        back_value[3]               = seq_ctrl_i.adc_manual;
        back_value[4]               = seq_ctrl_i.preset_force;
        back_value[8+:NRX_PRESET_W] = seq_ctrl_i.preset;
      end
      RegSeqTimeout:    back_value[15:0] = timeout_entry;
      RegSeqAcqLimit:   back_value = seq_ctrl_i.acq_limit;
      RegSeqStatus: begin
        back_value[3:0]               = seq_stat_i.state;
        back_value[4]                 = seq_stat_i.failed;
        back_value[9:8]               = seq_stat_i.fail_cause;
        back_value[15:12]             = seq_stat_i.fail_state;
        back_value[16]                = seq_cmd_i.data_mode;
        back_value[17]                = seq_cmd_i.agc_run;
        back_value[18]                = seq_cmd_i.update_hold;
        back_value[20+:NRX_GROUPS]    = seq_cmd_i.adapt_freeze;
        back_value[24+:NRX_ADC_LOOPS] = seq_cmd_i.adc_freeze;
        back_value[28+:NRX_PRESET_W]  = seq_stat_i.preset;
      end
      RegSeqStepTimer:  back_value[15:0] = seq_stat_i.step_timer;
      RegSeqAcqTimer:   back_value = seq_stat_i.acq_timer;
      RegHistBin:       back_value[NRX_HIST_W-1:0] = mon_stat_i.hist_data;
      default:          back_value = '0;
    endcase
  end

  // Each kind lives in exactly one of the three muxes, the other two give 0
  assign value_o = front_value | loop_value | back_value;

  logic unused_inputs;

  assign unused_inputs = ^{seq_ctrl_i.restart, mon_ctrl_i.hist_clear, mon_ctrl_i.snr_start,
                           mon_stat_i.prbs_lost, mon_stat_i.saturate_event, seq_stat_i.fail_event, seq_stat_i.relock,
                           seq_stat_i.data_event,
                           cdr_stat_i.wrap, ffe_stat_i.swapped, adcif_ctrl_i.offset,
                           adcif_ctrl_i.gain, adcif_ctrl_i.offset_write, adcif_ctrl_i.gain_write,
                           cdr_ctrl_i.freq_write, cdr_ctrl_i.sweep, cdr_ctrl_i.trust,
                           cdr_stat_i.word_failures, cdr_effective_i, seq_cmd_i.preset, seq_cmd_i.data_step,
                           seq_cmd_i.agc_hold,
                           table_i.level, table_i.target, table_i.threshold};

endmodule
