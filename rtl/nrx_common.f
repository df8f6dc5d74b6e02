+incdir+.
nrx_pkg.sv
nrx_preset_pkg.sv
nrx_regs_pkg.sv
nrx_rst_sync.sv
nrx_regs_store.sv
nrx_regs_read.sv
nrx_regs.sv
nrx_csa_pkg.sv
nrx_csa_digits.sv
nrx_csa_reduce.sv
nrx_csa_sum.sv
nrx_prefix_add.sv
nrx_adc_if_loop.sv
nrx_adc_if.sv
nrx_ffe_slot.sv
nrx_ffe.sv
nrx_levels.sv
nrx_adapt_error.sv
nrx_adapt_settle.sv
nrx_adapt.sv
nrx_dfe_la.sv
nrx_mlse_segment.sv
nrx_mlse_window.sv
nrx_mlse.sv
nrx_cdr_detector.sv
nrx_cdr_filter.sv
nrx_cdr_search.sv
nrx_cdr_lock.sv
nrx_cdr.sv
nrx_agc.sv
nrx_seq.sv
nrx_demap.sv
nrx_ram_1r1w.sv
nrx_mon_count.sv
nrx_mon_prbs.sv
nrx_mon_hist.sv
nrx_mon_snr.sv
nrx_mon_eye.sv
nrx_mon.sv
nrx_top.sv
