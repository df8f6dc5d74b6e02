# The sequencer leaves acquisition for data mode or failure within the
# acquisition limit, with signal detect, the frequency and phase locks, every
# settled indication, the software freezes, restart, enable, the datapath
# reset, the step timeouts, the aid length, the levels and the manual fields
# free on every edge and the limit free within 0 to 8. In the same task, while
# disabled it freezes every group exactly when adapt-manual is 0, and the gain
# trim it drives is the register's while disabled or in trim-manual and
# otherwise the rounded rule of the level spacing of the edge before, and
# the sub-ADC freezes follow the state while enabled and the register bits
# while disabled or in adc-manual.
# k-induction with smtbmc bitwuzla at depth 12. The cover task reaches data
# mode, a failure at the full limit, a relock that keeps the timer, a return
# from failure, an acquisition that runs to the limit, a phase timeout back to
# the search, the search again at the end of the aid, both freeze settings
# while disabled, the derived trims 0, 7 and 15, and the sub-ADC freezes of
# PHASE and of adc-manual in data mode.
[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 12
cover: mode cover
cover: depth 20

[engines]
smtbmc bitwuzla

[script]
read_slang -DFORMAL -DSYNTHESIS -I rtl pkg/nrx_pkg.sv rtl/nrx_seq.sv nrx_seq_progress_check.sv nrx_seq_progress_fv.sv --top nrx_seq_progress_fv
prep -top nrx_seq_progress_fv
async2sync

[files]
pkg/nrx_pkg.sv ../../../rtl/nrx_pkg.sv
rtl/nrx_seq.sv ../../../rtl/nrx_seq.sv
nrx_seq_progress_check.sv
nrx_seq_progress_fv.sv
