// Control fields of the register block and the strobes that its writes send to the units.
module nrx_regs_store
  import nrx_pkg::*;
  import nrx_regs_pkg::*;
#(
    parameter nrx_cfg_t CFG = NRX_CFG_LR
) (
    input logic clk_i,
    input logic rst_ni,
    input logic write_en_i,  // accepted write completing at this edge
    input nrx_reg_decode_t decode_i,
    input logic [NRX_APB_DATA_W/8-1:0] strobe_i,
    input logic [NRX_APB_DATA_W-1:0] value_i,  // pwdata merged with the read value
    input logic [NRX_APB_DATA_W-1:0] pulse_i,  // pwdata on strobed byte lanes
    output nrx_adcif_ctrl_t adcif_ctrl_o,
    output nrx_agc_ctrl_t agc_ctrl_o,
    output nrx_ffe_ctrl_t ffe_ctrl_o,
    output nrx_adapt_ctrl_t adapt_ctrl_o,
    output nrx_levels_ctrl_t levels_ctrl_o,
    output nrx_dfe_ctrl_t dfe_ctrl_o,
    output nrx_mlse_ctrl_t mlse_ctrl_o,
    output nrx_cdr_ctrl_t cdr_ctrl_o,
    output nrx_demap_ctrl_t demap_ctrl_o,
    output nrx_mon_ctrl_t mon_ctrl_o,
    output logic [1:0] hist_level_o,
    output nrx_seq_ctrl_t seq_ctrl_o
);

  nrx_reg_e                      kind;
  logic     [        IndexW-1:0] index;
  logic     [NRX_APB_DATA_W-1:0] value;

  assign kind  = decode_i.kind;
  assign index = decode_i.index;
  assign value = value_i;

  function automatic logic written(logic write_en, nrx_reg_e current, nrx_reg_e target);
    return write_en && current == target;
  endfunction

  // ADC INTERFACE
  // The sub-ADC gain loops regulate to the amplitude target of the gain loop
  nrx_agc_ctrl_t                        agc_ctrl_q;
  logic                                 offset_freeze_q;
  logic                                 gain_freeze_q;
  logic                                 skew_freeze_q;
  logic          [                 3:0] offset_step_q;
  logic          [                 3:0] gain_step_q;
  logic          [                 3:0] skew_step_q;
  logic          [NRX_MAX_SUB_ADCS-1:0] offset_write_q;
  logic          [NRX_MAX_SUB_ADCS-1:0] gain_write_q;
  logic          [       NRX_OFF_W-1:0] offset_value_q;
  logic          [      NRX_GAIN_W-1:0] gain_value_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      offset_freeze_q <= 1'b1;
      gain_freeze_q   <= 1'b1;
      skew_freeze_q   <= 1'b1;
      offset_step_q   <= 4'd10;
      gain_step_q     <= 4'd10;
      skew_step_q     <= 4'd10;
      offset_write_q  <= '0;
      gain_write_q    <= '0;
      offset_value_q  <= '0;
      gain_value_q    <= NRX_GAIN_W'(512);
    end else begin
      offset_write_q <= '0;
      gain_write_q   <= '0;
      if (written(write_en_i, kind, RegAdcCtrl)) begin
        offset_freeze_q <= value[0];
        gain_freeze_q   <= value[1];
        skew_freeze_q   <= value[2];
        offset_step_q   <= value[11:8];
        gain_step_q     <= value[15:12];
        skew_step_q     <= value[19:16];
      end
      if (written(write_en_i, kind, RegAdcCorr)) begin
        if (strobe_i[0]) begin
          offset_write_q[index[4:0]] <= 1'b1;
          offset_value_q             <= value[NRX_OFF_W-1:0];
        end
        if (|strobe_i[3:2]) begin
          gain_write_q[index[4:0]] <= 1'b1;
          gain_value_q             <= value[16+:NRX_GAIN_W];
        end
      end
    end
  end

  // One value register serves every sub-ADC, because only the strobed one loads it
  always_comb begin
    adcif_ctrl_o = '0;
    for (int j = 0; j < NRX_MAX_SUB_ADCS; j++) begin
      adcif_ctrl_o.offset[j] = offset_value_q;
      adcif_ctrl_o.gain[j]   = gain_value_q;
    end
    adcif_ctrl_o.offset_write  = offset_write_q;
    adcif_ctrl_o.gain_write    = gain_write_q;
    adcif_ctrl_o.offset_freeze = offset_freeze_q;
    adcif_ctrl_o.gain_freeze   = gain_freeze_q;
    adcif_ctrl_o.skew_freeze   = skew_freeze_q;
    adcif_ctrl_o.offset_step   = offset_step_q;
    adcif_ctrl_o.gain_step     = gain_step_q;
    adcif_ctrl_o.skew_step     = skew_step_q;
  end

  // GAIN LOOP

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      agc_ctrl_q              <= '0;
      agc_ctrl_q.enable       <= 1'b1;
      agc_ctrl_q.ctle_manual  <= 1'b1;
      agc_ctrl_q.window       <= 4'd6;
      agc_ctrl_q.target       <= 8'd28;
      agc_ctrl_q.clip_limit   <= 8'd16;
      agc_ctrl_q.detect_level <= 8'd16;
      agc_ctrl_q.loss_level   <= 8'd8;
      agc_ctrl_q.detect_time  <= 16'd256;
      agc_ctrl_q.loss_time    <= 16'd4096;
    end else begin
      if (written(write_en_i, kind, RegAgcCtrl)) begin
        agc_ctrl_q.enable      <= value[0];
        agc_ctrl_q.vga_manual  <= value[1];
        agc_ctrl_q.ctle_manual <= value[2];
        agc_ctrl_q.vga_code    <= value[8+:NRX_VGA_W];
        agc_ctrl_q.ctle_code   <= value[16+:NRX_CTLE_W];
        agc_ctrl_q.window      <= value[27:24];
      end
      if (written(write_en_i, kind, RegAgcGain)) begin
        agc_ctrl_q.target     <= value[7:0];
        agc_ctrl_q.clip_limit <= value[15:8];
      end
      if (written(write_en_i, kind, RegAgcDetect)) begin
        agc_ctrl_q.detect_level <= value[7:0];
        agc_ctrl_q.loss_level   <= value[15:8];
      end
      if (written(write_en_i, kind, RegAgcTime)) begin
        agc_ctrl_q.detect_time <= value[15:0];
        agc_ctrl_q.loss_time   <= value[31:16];
      end
      if (written(write_en_i, kind, RegAgcTable)) begin
        for (int k = 0; k < NRX_CTLE_TABLE; k++) begin
          agc_ctrl_q.ctle_table[k] <= value[NRX_CTLE_W*k+:NRX_CTLE_W];
        end
      end
    end
  end

  assign agc_ctrl_o = agc_ctrl_q;

  // FFE BANK
  nrx_bank_req_t bank_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bank_q <= '0;
    end else begin
      bank_q.write <= 1'b0;
      bank_q.swap  <= 1'b0;
      if (written(write_en_i, kind, RegFfeShadow) && |strobe_i[1:0]) begin
        bank_q.write <= 1'b1;
        bank_q.tap   <= index[$clog2(NRX_MAX_TAPS)-1:0];
        bank_q.value <= value[NRX_COEF_W-1:0];
      end
      if (written(write_en_i, kind, RegFfeSwap) && pulse_i[0]) bank_q.swap <= 1'b1;
    end
  end

  assign ffe_ctrl_o.bank = bank_q;

  // ADAPTATION
  nrx_adapt_ctrl_t adapt_ctrl_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      adapt_ctrl_q.freeze                 <= '0;
      adapt_ctrl_q.step                   <= '0;
      adapt_ctrl_q.step[NRX_GROUP_FFE]    <= 4'd4;
      adapt_ctrl_q.step[NRX_GROUP_TARGET] <= 4'd11;
      adapt_ctrl_q.step[NRX_GROUP_LEVELS] <= 4'd5;
      adapt_ctrl_q.step[NRX_GROUP_GAIN]   <= 4'd5;
      adapt_ctrl_q.bank_interval          <= 16'd256;
      adapt_ctrl_q.settle_window          <= 4'd8;
      adapt_ctrl_q.settle_limit           <= 4'd2;
      adapt_ctrl_q.settle_count           <= 4'd4;
      adapt_ctrl_q.settle_errors          <= 4'd6;
      adapt_ctrl_q.blind                  <= 1'b0;
      adapt_ctrl_q.gear_step              <= 4'd2;
      adapt_ctrl_q.gear_length            <= 4'd11;
      adapt_ctrl_q.data_step              <= 4'd6;
      adapt_ctrl_q.target_min             <= -NRX_A_W'(32);
      adapt_ctrl_q.target_max             <= NRX_A_W'(112);
    end else begin
      if (written(write_en_i, kind, RegAdaptCtrl)) begin
        adapt_ctrl_q.freeze <= value[NRX_GROUPS-1:0];
        for (int g = 0; g < NRX_GROUPS; g++) adapt_ctrl_q.step[g] <= value[8+4*g+:4];
        adapt_ctrl_q.settle_window <= value[27:24];
        adapt_ctrl_q.settle_limit  <= value[31:28];
      end
      if (written(write_en_i, kind, RegAdaptInterval)) adapt_ctrl_q.bank_interval <= value[15:0];
      if (written(write_en_i, kind, RegAdaptStart)) begin
        adapt_ctrl_q.blind         <= value[0];
        adapt_ctrl_q.gear_step     <= value[7:4];
        adapt_ctrl_q.gear_length   <= value[11:8];
        adapt_ctrl_q.data_step     <= value[15:12];
        adapt_ctrl_q.settle_count  <= value[19:16];
        adapt_ctrl_q.settle_errors <= value[23:20];
      end
      if (written(write_en_i, kind, RegAdaptLimits)) begin
        adapt_ctrl_q.target_min <= value[NRX_A_W-1:0];
        adapt_ctrl_q.target_max <= value[16+:NRX_A_W];
      end
    end
  end

  assign adapt_ctrl_o = adapt_ctrl_q;

  // LEVELS AND TARGET
  nrx_levels_ctrl_t levels_ctrl_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      levels_ctrl_q <= '0;
    end else begin
      levels_ctrl_q.level_write  <= '0;
      levels_ctrl_q.target_write <= 1'b0;
      if (written(write_en_i, kind, RegLevel) && strobe_i[0]) begin
        levels_ctrl_q.level_write[index[1:0]] <= 1'b1;
        levels_ctrl_q.level_value             <= {NRX_LEVELS{value[NRX_LVL_W-1:0]}};
      end
      if (written(write_en_i, kind, RegTarget) && |strobe_i[1:0]) begin
        levels_ctrl_q.target_write <= 1'b1;
        levels_ctrl_q.target_value <= value[NRX_A_W-1:0];
      end
    end
  end

  assign levels_ctrl_o = levels_ctrl_q;

  // RELIABILITY MARGINS
  nrx_dfe_ctrl_t  dfe_ctrl_q;
  nrx_mlse_ctrl_t mlse_ctrl_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dfe_ctrl_q  <= '{margin: NRX_MARGIN_W'(0)};
      mlse_ctrl_q <= '{margin: NRX_MARGIN_W'(8)};
    end else begin
      if (written(write_en_i, kind, RegDfeMargin)) dfe_ctrl_q.margin <= value[NRX_MARGIN_W-1:0];
      if (written(write_en_i, kind, RegMlseMargin)) mlse_ctrl_q.margin <= value[NRX_MARGIN_W-1:0];
    end
  end

  assign dfe_ctrl_o  = dfe_ctrl_q;
  assign mlse_ctrl_o = mlse_ctrl_q;

  // CLOCK RECOVERY
  // The reset density floor is one eighth of the slots, so that a word of a
  // small configuration can still pass it.
  localparam logic [7:0] DensityFloorReset = 8'(CFG.par / 8);
  localparam logic [7:0] TrustLimitReset = 8'(CFG.par / 16);
  localparam logic [15:0] SearchStepReset = 16'(nrx_cdr_ppm(CFG.par, NRX_CDR_GRID_PPM));

  nrx_cdr_ctrl_t cdr_ctrl_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cdr_ctrl_q               <= '0;
      cdr_ctrl_q.fast          <= 1'b1;
      cdr_ctrl_q.kp_fast       <= 4'd0;
      cdr_ctrl_q.ki_fast       <= 4'd5;
      cdr_ctrl_q.kp_slow       <= 4'd0;
      cdr_ctrl_q.ki_slow       <= 4'd5;
      cdr_ctrl_q.lead_fast     <= 2'd2;
      cdr_ctrl_q.lead_slow     <= 2'd2;
      cdr_ctrl_q.gain_trim     <= 4'd12;
      cdr_ctrl_q.density_floor <= DensityFloorReset;
      cdr_ctrl_q.lock_error    <= 8'd6;
      cdr_ctrl_q.trust_limit   <= TrustLimitReset;
      cdr_ctrl_q.search_step   <= SearchStepReset;
      cdr_ctrl_q.search_dwell  <= 16'd384;
      cdr_ctrl_q.lock_limit    <= 16'd1536;
      // The mutant table quotes the lines above by their text, so these stay out
      // of the formatter's alignment
      // verilog_format: off
      cdr_ctrl_q.phase_window <= 4'd8;
      cdr_ctrl_q.phase_threshold <= 16'd1024;
      // verilog_format: on
    end else begin
      cdr_ctrl_q.freq_write <= 1'b0;
      if (written(write_en_i, kind, RegCdrCtrl)) begin
        cdr_ctrl_q.manual      <= value[0];
        cdr_ctrl_q.freeze      <= value[1];
        cdr_ctrl_q.fast        <= value[2];
        cdr_ctrl_q.integral_en <= value[3];
        cdr_ctrl_q.search      <= value[4];
        cdr_ctrl_q.sweep       <= value[5];
        cdr_ctrl_q.trust       <= value[6];
        cdr_ctrl_q.manual_code <= value[8+:NRX_CODE_W];
        cdr_ctrl_q.kp_fast     <= value[19:16];
        cdr_ctrl_q.ki_fast     <= value[23:20];
        cdr_ctrl_q.kp_slow     <= value[27:24];
        cdr_ctrl_q.ki_slow     <= value[31:28];
      end
      if (written(write_en_i, kind, RegCdrDensity)) begin
        cdr_ctrl_q.density_floor <= value[7:0];
        cdr_ctrl_q.lock_error    <= value[15:8];
        cdr_ctrl_q.gain_trim     <= value[19:16];
        cdr_ctrl_q.lead_fast     <= value[21:20];
        cdr_ctrl_q.lead_slow     <= value[23:22];
        cdr_ctrl_q.trust_limit   <= value[31:24];
      end
      if (written(write_en_i, kind, RegCdrSearch)) begin
        cdr_ctrl_q.search_step  <= value[15:0];
        cdr_ctrl_q.search_dwell <= value[31:16];
      end
      if (written(write_en_i, kind, RegCdrLock)) cdr_ctrl_q.lock_limit <= value[15:0];
      if (written(write_en_i, kind, RegCdrPhaseLock)) begin
        cdr_ctrl_q.phase_window    <= value[3:0];
        cdr_ctrl_q.phase_threshold <= value[31:16];
      end
      if (written(write_en_i, kind, RegCdrFreqLoad) && |strobe_i[2:0]) begin
        cdr_ctrl_q.freq_write <= 1'b1;
        cdr_ctrl_q.freq_value <= value[NRX_CDR_REG_W-1:0];
      end
    end
  end

  assign cdr_ctrl_o = cdr_ctrl_q;

  // DEMAP
  nrx_demap_ctrl_t demap_ctrl_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      demap_ctrl_q <= '0;
    end else if (written(write_en_i, kind, RegDemapCtrl)) begin
      demap_ctrl_q.precode_en <= value[0];
      demap_ctrl_q.data_mode  <= value[1];
    end
  end

  assign demap_ctrl_o = demap_ctrl_q;

  // MONITOR
  nrx_mon_ctrl_t       mon_ctrl_q;
  logic          [1:0] hist_level_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mon_ctrl_q               <= '0;
      mon_ctrl_q.prbs_poly     <= NRX_PRBS_W'(32'h4800_0000);
      mon_ctrl_q.lock_words    <= 8'd4;
      mon_ctrl_q.unlock_errors <= 8'd32;
      mon_ctrl_q.snr_window    <= 5'd10;
      hist_level_q             <= '0;
    end else begin
      mon_ctrl_q.hist_clear <= 1'b0;
      mon_ctrl_q.snr_start  <= 1'b0;
      if (written(write_en_i, kind, RegMonCtrl)) begin
        mon_ctrl_q.prbs_enable <= value[0];
        mon_ctrl_q.prbs_invert <= value[1];
        mon_ctrl_q.hist_enable <= value[2];
        mon_ctrl_q.hist_slot   <= value[14:8];
        mon_ctrl_q.snr_window  <= value[20:16];
        mon_ctrl_q.eye_offset  <= value[31:24];
      end
      if (written(write_en_i, kind, RegMonPoly)) mon_ctrl_q.prbs_poly <= value[NRX_PRBS_W-1:0];
      if (written(write_en_i, kind, RegMonLock)) begin
        mon_ctrl_q.lock_words    <= value[7:0];
        mon_ctrl_q.unlock_errors <= value[15:8];
      end
      if (written(write_en_i, kind, RegMonCmd)) begin
        mon_ctrl_q.hist_clear <= pulse_i[0];
        mon_ctrl_q.snr_start  <= pulse_i[1];
      end
      if (written(write_en_i, kind, RegMonWindow)) hist_level_q <= value[1:0];
    end
  end

  assign mon_ctrl_o   = mon_ctrl_q;
  assign hist_level_o = hist_level_q;

  // SEQUENCER
  localparam logic [NRX_SEQ_STEPS-1:0][15:0] TimeoutReset = {
    16'd24576, 16'd4096, 16'd19968, 16'd1024, 16'd8192, 16'd16384
  };

  nrx_seq_ctrl_t seq_ctrl_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      seq_ctrl_q.enable       <= 1'b0;
      seq_ctrl_q.restart      <= 1'b0;
      seq_ctrl_q.timeout      <= TimeoutReset;
      seq_ctrl_q.acq_limit    <= 32'd40000;
      seq_ctrl_q.adapt_manual <= 1'b0;
      seq_ctrl_q.adc_manual   <= 1'b0;
      seq_ctrl_q.preset_force <= 1'b0;
      seq_ctrl_q.preset       <= '0;
    end else begin
      seq_ctrl_q.restart <= 1'b0;
      if (written(write_en_i, kind, RegSeqCtrl)) begin
        seq_ctrl_q.enable       <= value[0];
        seq_ctrl_q.adapt_manual <= value[1];
        seq_ctrl_q.adc_manual   <= value[3];
        seq_ctrl_q.preset_force <= value[4];
        seq_ctrl_q.preset       <= value[8+:NRX_PRESET_W];
      end
      if (written(write_en_i, kind, RegSeqRestart)) seq_ctrl_q.restart <= pulse_i[0];
      if (written(write_en_i, kind, RegSeqTimeout)) begin
        seq_ctrl_q.timeout[index[2:0]] <= value[15:0];
      end
      if (written(write_en_i, kind, RegSeqAcqLimit)) seq_ctrl_q.acq_limit <= value;
    end
  end

  assign seq_ctrl_o = seq_ctrl_q;

  // Only the W1P bits of the swap, command and restart registers take pulses
  logic unused_pulse;

  assign unused_pulse = ^pulse_i[NRX_APB_DATA_W-1:2];

  // ASSERTIONS
`ifndef SYNTHESIS
  logic any_strobe;

  assign any_strobe = |offset_write_q || |gain_write_q || bank_q.write || bank_q.swap ||
      |levels_ctrl_q.level_write || levels_ctrl_q.target_write || cdr_ctrl_q.freq_write ||
      mon_ctrl_q.hist_clear || mon_ctrl_q.snr_start || seq_ctrl_q.restart;

  // Checked between edges on sampled values, so that a reset falling on the
  // falling edge itself is checked at the next one, after the flops cleared
  a_no_strobe_in_reset :
  assert property (@(negedge clk_i) !rst_ni |-> !any_strobe)
  else $error("nrx_regs_store: strobe during reset");

  a_strobe_from_write :
  assert property (@(posedge clk_i) disable iff (!rst_ni) any_strobe |-> $past(write_en_i))
  else $error("nrx_regs_store: strobe without an accepted write");

  a_strobe_one_cycle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) any_strobe |=> !any_strobe)
  else $error("nrx_regs_store: strobe longer than one cycle");

  a_timeout_index :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      write_en_i && kind == RegSeqTimeout |-> 32'(index) < NRX_SEQ_STEPS)
  else $error("nrx_regs_store: timeout index beyond the steps");
`endif

endmodule
