# A word taken by the ADC input register leaves as a PCS word exactly N edges
# later, and no other PCS word leaves, with every input, the port reset, the
# datapath reset and the data mode free on every edge. k-induction with smtbmc
# bitwuzla at NRX_CFG_LL_P4 (N = 7, depth 10) and NRX_CFG_LR_P8 (N = 15,
# depth 18). The cover tasks reach a delivered word and a word lost to a reset.
[tasks]
ll_p4 ll prove
lr_p8 lr prove
ll_p4_cover ll cover
lr_p8_cover lr cover

[options]
prove: mode prove
cover: mode cover
ll: depth 10
lr: depth 18

[engines]
smtbmc bitwuzla

[script]
ll: read_slang -DFORMAL -DSYNTHESIS -I rtl -F rtl/nrx_common.f macros/fakeregfile_128x64.sv nrx_latency_check.sv nrx_latency_fv.sv --top nrx_latency_fv -G CFG=NRX_CFG_LL_P4
lr: read_slang -DFORMAL -DSYNTHESIS -I rtl -F rtl/nrx_common.f macros/fakeregfile_128x64.sv nrx_latency_check.sv nrx_latency_fv.sv --top nrx_latency_fv -G CFG=NRX_CFG_LR_P8
prep -top nrx_latency_fv
flatten

# Only the latency check is proved here. The unit assertions that SYNTHESIS
# does not remove (the MLSE ranges) belong to the unit proofs.
select -set latency_checks t:$check a:src=*nrx_latency_check* %i
chformal -remove t:$check @latency_checks %d

# The datapath reset request and the demap controls are cut loose from the
# register block, so the proof covers every sequence of them and not only the
# ones a bus can produce.
cutpoint w:u_top.dp_reset_req w:u_top.demap_ctrl

# The datapath loops keep themselves alive in opt_clean, so everything outside
# the input cone of the check is deleted explicitly.
delete t:* t:$check %ci* %d
opt_clean -purge

[files]
rtl ../../../rtl
macros ../../macros
nrx_latency_check.sv
nrx_latency_fv.sv
