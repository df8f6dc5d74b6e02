// PAM4 receiver DSP lane, from the ADC word to the PCS word.
`include "nrx_typedef.svh"

module nrx_top
  import nrx_pkg::*;
#(
    parameter nrx_cfg_t CFG       = NRX_CFG_LR,
    parameter type      apb_req_t = nrx_apb_req_t,
    parameter type      apb_rsp_t = nrx_apb_rsp_t
) (
    input  logic                                        clk_i,
    input  logic                                        rst_ni,
    // ADC and front end
    input  logic                                        adc_valid_i,
    input  logic     [     CFG.par-1:0][ NRX_ADC_W-1:0] adc_data_i,
    output logic     [  NRX_CODE_W-1:0]                 interp_code_o,
    output logic     [   NRX_VGA_W-1:0]                 vga_code_o,
    output logic     [  NRX_CTLE_W-1:0]                 ctle_code_o,
    output logic     [CFG.sub_adcs-1:0][NRX_SKEW_W-1:0] skew_code_o,
    // PCS
    output logic                                        pcs_valid_o,
    output logic     [   2*CFG.par-1:0]                 pcs_data_o,
    output logic     [     CFG.par-1:0]                 pcs_flag_o,
    output logic                                        pcs_slip_o,
    output logic                                        pcs_slip_repeat_o,
    // Registers
    input  apb_req_t                                    apb_req_i,
    output apb_rsp_t                                    apb_rsp_o,
    output logic                                        irq_o
);

  `NRX_TYPEDEF_ALL(CFG)

  if (!nrx_cfg_valid(CFG)) begin : g_cfg_check
    $error("nrx_top: configuration fails nrx_cfg_valid");
  end

  localparam bit HasMlse = (CFG.build == NRX_BUILD_LR);

  // RESETS
  logic rst_sync_n;
  logic dp_reset_req;
  logic dp_rst_n;

  nrx_rst_sync u_rst_sync (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .rst_no(rst_sync_n)
  );

  // The datapath reset comes from a register so that it asserts and releases
  // on a clock edge. The synchronized port reset is ANDed in as well, so the
  // datapath is held in reset for as long as the port reset is low, whatever
  // state the register powers up in. Both inputs are flops of one clock and
  // the register is cleared by the same reset, so the AND cannot glitch.
  logic dp_rst_q;

  always_ff @(posedge clk_i or negedge rst_sync_n) begin
    if (!rst_sync_n) begin
      dp_rst_q <= 1'b0;
    end else begin
      dp_rst_q <= !dp_reset_req;
    end
  end

  assign dp_rst_n = dp_rst_q & rst_sync_n;

  // The engine decodes its run enables from a copy of its own, because the
  // shared datapath reset has thousands of loads and its delay left the
  // settle counts short of the cycle. The copy is cleared by the synchronized
  // reset, which holds every register of the engine too, so it equals
  // dp_rst_n on every edge and needs no AND. Keep it, or synthesis merges it
  // back into dp_rst_q.
  (* keep *)logic adapt_rst_q;

  always_ff @(posedge clk_i or negedge rst_sync_n) begin
    if (!rst_sync_n) begin
      adapt_rst_q <= 1'b0;
    end else begin
      adapt_rst_q <= !dp_reset_req;
    end
  end

  // REGISTERS
  nrx_adcif_ctrl_t                   adcif_ctrl;
  nrx_adcif_stat_t                   adcif_stat;
  nrx_agc_ctrl_t                     agc_ctrl;
  nrx_agc_stat_t                     agc_stat;
  nrx_ffe_ctrl_t                     ffe_ctrl;
  nrx_ffe_stat_t                     ffe_stat;
  nrx_adapt_ctrl_t                   adapt_ctrl;
  nrx_adapt_stat_t                   adapt_stat;
  logic             [NRX_GROUPS-1:0] adapt_owns;
  logic                              bank_owned;  // the FFE or the gain group owns the shadow bank
  nrx_levels_ctrl_t                  levels_ctrl;
  nrx_levels_stat_t                  levels_stat;
  nrx_level_table_t                  level_table;
  nrx_dfe_ctrl_t                     dfe_ctrl;
  nrx_mlse_ctrl_t                    mlse_ctrl;
  nrx_cdr_ctrl_t                     cdr_reg_ctrl;
  nrx_cdr_ctrl_t                     cdr_ctrl;
  nrx_cdr_stat_t                     cdr_stat;
  nrx_demap_ctrl_t                   demap_reg_ctrl;
  nrx_mon_ctrl_t                     mon_ctrl;
  nrx_mon_access_t                   mon_access;
  nrx_mon_stat_t                     mon_stat;
  nrx_seq_ctrl_t                     seq_ctrl;
  nrx_seq_cmd_t                      seq_cmd;
  nrx_seq_stat_t                     seq_stat;
  nrx_event_t                        events;

  nrx_regs #(
      .CFG      (CFG),
      .apb_req_t(apb_req_t),
      .apb_rsp_t(apb_rsp_t)
  ) u_regs (
      .clk_i          (clk_i),
      .rst_ni         (rst_sync_n),
      .dp_rst_ni      (dp_rst_n),
      .apb_req_i      (apb_req_i),
      .apb_rsp_o      (apb_rsp_o),
      .dp_reset_o     (dp_reset_req),
      .irq_o          (irq_o),
      .adcif_ctrl_o   (adcif_ctrl),
      .adcif_stat_i   (adcif_stat),
      .agc_ctrl_o     (agc_ctrl),
      .agc_stat_i     (agc_stat),
      .ffe_ctrl_o     (ffe_ctrl),
      .ffe_stat_i     (ffe_stat),
      .ffe_owned_i    (bank_owned),
      .adapt_ctrl_o   (adapt_ctrl),
      .adapt_stat_i   (adapt_stat),
      .levels_ctrl_o  (levels_ctrl),
      .levels_stat_i  (levels_stat),
      .levels_owned_i (adapt_owns[NRX_GROUP_LEVELS]),
      .target_owned_i (adapt_owns[NRX_GROUP_TARGET]),
      .table_i        (level_table),
      .dfe_ctrl_o     (dfe_ctrl),
      .mlse_ctrl_o    (mlse_ctrl),
      .cdr_ctrl_o     (cdr_reg_ctrl),
      .cdr_effective_i(cdr_ctrl),
      .cdr_stat_i     (cdr_stat),
      .demap_ctrl_o   (demap_reg_ctrl),
      .mon_ctrl_o     (mon_ctrl),
      .mon_access_o   (mon_access),
      .mon_stat_i     (mon_stat),
      .seq_ctrl_o     (seq_ctrl),
      .seq_cmd_i      (seq_cmd),
      .seq_stat_i     (seq_stat),
      .event_i        (events)
  );

  // SEQUENCER
  // While it is disabled it passes the register fields through, and software
  // drives the lane.
  logic [NRX_ADC_LOOPS-1:0] adc_software_freeze;

  assign adc_software_freeze[NRX_ADC_OFFSET] = adcif_ctrl.offset_freeze;
  assign adc_software_freeze[NRX_ADC_GAIN]   = adcif_ctrl.gain_freeze;
  assign adc_software_freeze[NRX_ADC_SKEW]   = adcif_ctrl.skew_freeze;

  nrx_seq #(
      .CFG(CFG)
  ) u_seq (
      .clk_i             (clk_i),
      .rst_ni            (rst_sync_n),
      .dp_rst_ni         (dp_rst_n),
      .ctrl_i            (seq_ctrl),
      .cdr_ctrl_i        (cdr_reg_ctrl),
      .manual_data_mode_i(demap_reg_ctrl.data_mode),
      .adapt_freeze_i    (adapt_ctrl.freeze),
      .adc_freeze_i      (adc_software_freeze),
      .agc_stat_i        (agc_stat),
      .cdr_stat_i        (cdr_stat),
      .adapt_stat_i      (adapt_stat),
      .low_density_i     (cdr_stat.low_density),
      .cdr_ctrl_o        (cdr_ctrl),
      .cmd_o             (seq_cmd),
      .stat_o            (seq_stat)
  );

  // GAIN LOOP AND FRONT-END CODES
  nrx_sample_word_t adc_word;

  assign adc_word.valid  = adc_valid_i;
  assign adc_word.sample = adc_data_i;

  nrx_agc #(
      .CFG   (CFG),
      .word_t(nrx_sample_word_t)
  ) u_agc (
      .clk_i      (clk_i),
      .rst_ni     (rst_sync_n),
      .dp_rst_ni  (dp_rst_n),
      .adc_i      (adc_word),
      .run_i      (seq_cmd.agc_run),
      .hold_i     (seq_cmd.update_hold),
      .data_mode_i(seq_cmd.agc_hold),
      .band_down_i(seq_cmd.data_mode),
      .ctrl_i     (agc_ctrl),
      .vga_code_o (vga_code_o),
      .ctle_code_o(ctle_code_o),
      .stat_o     (agc_stat)
  );

  // SUB-ADC CORRECTION
  // The loop freezes are those the sequencer passes on
  nrx_sample_word_t       x_word;
  logic             [7:0] clip_count;
  nrx_adcif_ctrl_t        adcif_loop_ctrl;

  always_comb begin
    adcif_loop_ctrl               = adcif_ctrl;
    adcif_loop_ctrl.offset_freeze = seq_cmd.adc_freeze[NRX_ADC_OFFSET];
    adcif_loop_ctrl.gain_freeze   = seq_cmd.adc_freeze[NRX_ADC_GAIN];
    adcif_loop_ctrl.skew_freeze   = seq_cmd.adc_freeze[NRX_ADC_SKEW];
  end

  nrx_adc_if #(
      .CFG   (CFG),
      .word_t(nrx_sample_word_t)
  ) u_adc_if (
      .clk_i      (clk_i),
      .rst_ni     (rst_sync_n),
      .dp_rst_ni  (dp_rst_n),
      .adc_i      (adc_word),
      .x_o        (x_word),
      .skew_code_o(skew_code_o),
      .clip_o     (clip_count),
      .ctrl_i     (adcif_loop_ctrl),
      .hold_i     (seq_cmd.update_hold),
      .stat_o     (adcif_stat)
  );

  // FFE
  nrx_eq_word_t  y_word;
  nrx_bank_req_t adapt_bank;

  nrx_ffe #(
      .CFG     (CFG),
      .x_word_t(nrx_sample_word_t),
      .y_word_t(nrx_eq_word_t)
  ) u_ffe (
      .clk_i       (clk_i),
      .rst_ni      (rst_sync_n),
      .dp_rst_ni   (dp_rst_n),
      .x_i         (x_word),
      .y_o         (y_word),
      .bank_apb_i  (ffe_ctrl.bank),
      .bank_adapt_i(adapt_bank),
      .adapt_owns_i(bank_owned),
      .preset_i    (seq_cmd.preset),
      .stat_o      (ffe_stat)
  );

  // LEVELS AND TABLES
  nrx_levels_ctrl_t adapt_levels;

  nrx_levels #(
      .CFG(CFG)
  ) u_levels (
      .clk_i   (clk_i),
      .rst_ni  (rst_sync_n),
      .apb_i   (levels_ctrl),
      .adapt_i (adapt_levels),
      .preset_i(seq_cmd.preset),
      .table_o (level_table),
      .stat_o  (levels_stat)
  );

  // LOOK-AHEAD DFE
  nrx_dec_word_t tentative;

  nrx_dfe_la #(
      .CFG       (CFG),
      .y_word_t  (nrx_eq_word_t),
      .dec_word_t(nrx_dec_word_t)
  ) u_dfe_la (
      .clk_i  (clk_i),
      .rst_ni (dp_rst_n),
      .y_i    (y_word),
      .table_i(level_table),
      .ctrl_i (dfe_ctrl),
      .dec_o  (tentative)
  );

  // ADAPTATION
  // The FFE or the gain group owns the shadow bank, and the phase tie takes
  // the sequencer's chosen preset.
  assign bank_owned = adapt_owns[NRX_GROUP_FFE] || adapt_owns[NRX_GROUP_GAIN];

  nrx_adapt #(
      .CFG       (CFG),
      .x_word_t  (nrx_sample_word_t),
      .y_word_t  (nrx_eq_word_t),
      .dec_word_t(nrx_dec_word_t)
  ) u_adapt (
      .clk_i        (clk_i),
      .rst_ni       (rst_sync_n),
      .dp_rst_ni    (adapt_rst_q),
      .x_i          (x_word),
      .y_i          (y_word),
      .dec_i        (tentative),
      .table_i      (level_table),
      .low_density_i(cdr_stat.low_density),
      .active_i     (ffe_stat.active),
      .ctrl_i       (adapt_ctrl),
      .seq_freeze_i (seq_cmd.adapt_freeze),
      .data_step_i  (seq_cmd.data_step),
      .preset_i     (seq_stat.preset),
      .bank_o       (adapt_bank),
      .levels_o     (adapt_levels),
      .owns_o       (adapt_owns),
      .stat_o       (adapt_stat)
  );

  // MLSE
  nrx_dec_word_t final_dec;

  if (HasMlse) begin : g_mlse
    nrx_mlse #(
        .CFG       (CFG),
        .y_word_t  (nrx_eq_word_t),
        .dec_word_t(nrx_dec_word_t)
    ) u_mlse (
        .clk_i  (clk_i),
        .rst_ni (dp_rst_n),
        .y_i    (y_word),
        .table_i(level_table),
        .ctrl_i (mlse_ctrl),
        .dec_o  (final_dec)
    );
  end else begin : g_dfe_final
    assign final_dec = tentative;
  end

  // CLOCK RECOVERY
  nrx_wrap_t wrap;

  nrx_cdr #(
      .CFG       (CFG),
      .y_word_t  (nrx_eq_word_t),
      .dec_word_t(nrx_dec_word_t)
  ) u_cdr (
      .clk_i    (clk_i),
      .rst_ni   (rst_sync_n),
      .dp_rst_ni(dp_rst_n),
      .y_i      (y_word),
      .dec_i    (tentative),
      .table_i  (level_table),
      .ctrl_i   (cdr_ctrl),
      .code_o   (interp_code_o),
      .wrap_o   (wrap),
      .stat_o   (cdr_stat)
  );

  // DEMAP AND PCS WORD
  nrx_demap_ctrl_t demap_ctrl;
  nrx_pcs_word_t   pcs_word;

  assign demap_ctrl.precode_en = demap_reg_ctrl.precode_en;
  assign demap_ctrl.data_mode  = seq_cmd.data_mode;

  nrx_demap #(
      .CFG       (CFG),
      .dec_word_t(nrx_dec_word_t),
      .pcs_word_t(nrx_pcs_word_t)
  ) u_demap (
      .clk_i (clk_i),
      .rst_ni(dp_rst_n),
      .dec_i (final_dec),
      .wrap_i(wrap),
      .ctrl_i(demap_ctrl),
      .pcs_o (pcs_word)
  );

  assign pcs_valid_o       = pcs_word.valid;
  assign pcs_data_o        = pcs_word.data;
  assign pcs_flag_o        = pcs_word.flag;
  assign pcs_slip_o        = pcs_word.slip;
  assign pcs_slip_repeat_o = pcs_word.slip_repeat;

  // EVENTS AND MONITOR
  always_comb begin
    events      = '0;
    events.clip = clip_count;
    events.swap = ffe_stat.swapped;
    events.wrap = wrap.event_valid;
    events.slip = pcs_word.valid && pcs_word.slip;
    events.flag = 8'(pcs_word.valid ? $countones(pcs_word.flag) : 0);
  end

  nrx_mon #(
      .CFG       (CFG),
      .y_word_t  (nrx_eq_word_t),
      .dec_word_t(nrx_dec_word_t),
      .pcs_word_t(nrx_pcs_word_t)
  ) u_mon (
      .clk_i    (clk_i),
      .rst_ni   (rst_sync_n),
      .dp_rst_ni(dp_rst_n),
      .y_i      (y_word),
      .dec_i    (tentative),
      .table_i  (level_table),
      .pcs_i    (pcs_word),
      .event_i  (events),
      .ctrl_i   (mon_ctrl),
      .access_i (mon_access),
      .stat_o   (mon_stat)
  );

  // ASSERTIONS
`ifndef SYNTHESIS
  control_outputs_known_a :
  assert property (@(posedge clk_i) disable iff (!rst_sync_n) !$isunknown(
      {
        interp_code_o,
        vga_code_o,
        ctle_code_o,
        pcs_valid_o,
        pcs_slip_o,
        pcs_slip_repeat_o,
        apb_rsp_o.pready,
        apb_rsp_o.pslverr,
        irq_o
      }
  ));

  // The antecedent samples the synchronized reset too, because the datapath
  // reset register sees the release one edge after the disable does.
  datapath_reset_follows_a :
  assert property (@(posedge clk_i) disable iff (!rst_sync_n) rst_sync_n && dp_reset_req |=> !dp_rst_n);

  datapath_reset_release_a :
  assert property (@(posedge clk_i) disable iff (!rst_sync_n) rst_sync_n && !dp_reset_req |=> dp_rst_n);

  adapt_reset_copy_a :
  assert property (@(posedge clk_i) disable iff (!rst_sync_n) adapt_rst_q == dp_rst_n);
`endif

endmodule
