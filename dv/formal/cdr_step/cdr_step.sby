# Code step limit, frequency range and wrap events of nrx_cdr at
# NRX_CFG_LL_P4, k-induction at depth 4 with smtbmc bitwuzla. The cover task
# reaches both wrap directions, a step of 4 each way and a wrap in sweep
# mode within 16 steps.
[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 4
cover: mode cover
cover: depth 16

[engines]
smtbmc bitwuzla

[script]
read_slang -DSYNTHESIS -I rtl pkg/nrx_pkg.sv rtl/nrx_csa_pkg.sv rtl/nrx_csa_digits.sv rtl/nrx_csa_reduce.sv rtl/nrx_csa_sum.sv rtl/nrx_prefix_add.sv rtl/nrx_cdr_detector.sv rtl/nrx_cdr_filter.sv rtl/nrx_cdr_search.sv rtl/nrx_cdr_lock.sv rtl/nrx_cdr.sv nrx_cdr_step_harness.sv --top nrx_cdr_step_harness
prep -top nrx_cdr_step_harness
async2sync

[files]
rtl/nrx_typedef.svh ../../../rtl/nrx_typedef.svh
pkg/nrx_pkg.sv ../../../rtl/nrx_pkg.sv
rtl/nrx_csa_pkg.sv ../../../rtl/nrx_csa_pkg.sv
rtl/nrx_csa_digits.sv ../../../rtl/nrx_csa_digits.sv
rtl/nrx_csa_reduce.sv ../../../rtl/nrx_csa_reduce.sv
rtl/nrx_csa_sum.sv ../../../rtl/nrx_csa_sum.sv
rtl/nrx_prefix_add.sv ../../../rtl/nrx_prefix_add.sv
rtl/nrx_cdr_detector.sv ../../../rtl/nrx_cdr_detector.sv
rtl/nrx_cdr_filter.sv ../../../rtl/nrx_cdr_filter.sv
rtl/nrx_cdr_search.sv ../../../rtl/nrx_cdr_search.sv
rtl/nrx_cdr_lock.sv ../../../rtl/nrx_cdr_lock.sv
rtl/nrx_cdr.sv ../../../rtl/nrx_cdr.sv
nrx_cdr_step_harness.sv nrx_cdr_step_harness.sv
