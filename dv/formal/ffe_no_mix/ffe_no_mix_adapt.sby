# The FFE no-mix properties with the adaptation engine writing the shadow
# bank, at NRX_CFG_LL_P8 with smtbmc bitwuzla: bounded model check to depth 12
# and k-induction at depth 6.
[tasks]
bmc
prove

[options]
bmc: mode bmc
bmc: depth 12
prove: mode prove
prove: depth 6

[engines]
smtbmc bitwuzla

[script]
read_slang -DFORMAL -DSYNTHESIS -I rtl rtl/nrx_pkg.sv rtl/nrx_preset_pkg.sv rtl/nrx_ffe_slot.sv rtl/nrx_ffe.sv rtl/nrx_adapt_error.sv rtl/nrx_adapt_settle.sv rtl/nrx_adapt.sv nrx_ffe_no_mix_check.sv nrx_ffe_no_mix_adapt_fv.sv --top nrx_ffe_no_mix_adapt_fv
prep -top nrx_ffe_no_mix_adapt_fv
# As in the proof without the engine, the checker's sample registers are
# merged with every copy of the FFE's, which load the same inputs on every
# edge.
opt_merge -share_all
opt_clean

[files]
rtl/nrx_typedef.svh ../../../rtl/nrx_typedef.svh
rtl/nrx_pkg.sv ../../../rtl/nrx_pkg.sv
rtl/nrx_preset_pkg.sv ../../../rtl/nrx_preset_pkg.sv
rtl/nrx_ffe_slot.sv ../../../rtl/nrx_ffe_slot.sv
rtl/nrx_ffe.sv ../../../rtl/nrx_ffe.sv
rtl/nrx_adapt_error.sv ../../../rtl/nrx_adapt_error.sv
rtl/nrx_adapt_settle.sv ../../../rtl/nrx_adapt_settle.sv
rtl/nrx_adapt.sv ../../../rtl/nrx_adapt.sv
nrx_ffe_no_mix_check.sv
nrx_ffe_no_mix_adapt_fv.sv
