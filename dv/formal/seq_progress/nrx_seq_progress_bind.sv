// Progress, freeze and preset-load checks bound into every sequencer.
bind nrx_seq nrx_seq_progress_check u_progress_check (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .dp_rst_ni     (dp_rst_ni),
    .enable_i      (ctrl_i.enable),
    .restart_i     (ctrl_i.restart),
    .adapt_manual_i(ctrl_i.adapt_manual),
    .adc_manual_i  (ctrl_i.adc_manual),
    .acq_limit_i   (ctrl_i.acq_limit),
    .state_i       (state_q),
    .adapt_freeze_i(cmd_o.adapt_freeze),
    .agc_run_i     (cmd_o.agc_run),
    .adc_software_i(adc_freeze_i),
    .adc_freeze_i  (cmd_o.adc_freeze),
    .preset_load_i (cmd_o.preset.load)
);
