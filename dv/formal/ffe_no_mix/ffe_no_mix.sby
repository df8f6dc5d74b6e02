# No FFE word is equalized with a mix of the two banks, at NRX_CFG_LL_P8 with
# smtbmc bitwuzla: bounded model check to depth 10 and k-induction at depth 6.
[tasks]
bmc
prove

[options]
bmc: mode bmc
bmc: depth 10
prove: mode prove
prove: depth 6

[engines]
smtbmc bitwuzla

[script]
read_slang -DFORMAL -DSYNTHESIS -I rtl rtl/nrx_pkg.sv rtl/nrx_preset_pkg.sv rtl/nrx_ffe_slot.sv rtl/nrx_ffe.sv nrx_ffe_no_mix_check.sv nrx_ffe_no_mix_fv.sv --top nrx_ffe_no_mix_fv
prep -top nrx_ffe_no_mix_fv
# The harness copies of the sample registers load the same inputs as every
# copy the design keeps of them. Merging them all lets the solver see the
# products as one term. No copy is read before the first edge after reset, so
# the merge removes no reachable behaviour.
opt_merge -share_all
opt_clean

[files]
rtl/nrx_typedef.svh ../../../rtl/nrx_typedef.svh
rtl/nrx_pkg.sv ../../../rtl/nrx_pkg.sv
rtl/nrx_preset_pkg.sv ../../../rtl/nrx_preset_pkg.sv
rtl/nrx_ffe_slot.sv ../../../rtl/nrx_ffe_slot.sv
rtl/nrx_ffe.sv ../../../rtl/nrx_ffe.sv
nrx_ffe_no_mix_check.sv
nrx_ffe_no_mix_fv.sv
