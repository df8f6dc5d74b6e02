// Progress check bound into every sequencer.
bind nrx_seq nrx_seq_progress_check u_progress_check (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .dp_rst_ni  (dp_rst_ni),
    .restart_i  (ctrl_i.restart),
    .acq_limit_i(ctrl_i.acq_limit),
    .state_i    (state_q)
);
