// Latency check bound into every lane.
bind nrx_top nrx_latency_check #(
    .CFG(CFG)
) u_latency_check (
    .clk_i      (clk_i),
    .rst_ni     (rst_sync_n),
    .dp_rst_ni  (dp_rst_n),
    .adc_valid_i(adc_valid_i),
    .data_mode_i(demap_ctrl.data_mode),
    .pcs_valid_i(pcs_valid_o)
);
