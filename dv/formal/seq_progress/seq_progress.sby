# The sequencer leaves acquisition for data mode or failure within the
# acquisition limit, with signal detect, the frequency and phase locks, every
# settled indication, the failure count, the software freezes, restart,
# enable, the datapath reset, the step timeouts, the forced preset and the
# manual fields free on every edge and the limit free within 0 to 8. In the
# same task, while disabled it freezes every group exactly when adapt-manual
# is 0, a preset load comes only while every group is frozen, and the sub-ADC
# freezes follow the state while enabled and the register bits while disabled
# or in adc-manual.
# k-induction with smtbmc bitwuzla at depth 12. The cover task reaches data
# mode, a failure at the full limit, a relock that keeps the timer, a return
# from failure, an acquisition that runs to the limit, a phase timeout back to
# the search, an AGC timeout on to the presets, a forced preset 3 loaded on
# the edge into FREQ, a load in PRESET, both freeze settings while disabled,
# and the sub-ADC freezes of PHASE and of adc-manual in data mode.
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
read_slang -DFORMAL -DSYNTHESIS -I rtl pkg/nrx_pkg.sv pkg/nrx_preset_pkg.sv rtl/nrx_seq.sv nrx_seq_progress_check.sv nrx_seq_progress_fv.sv --top nrx_seq_progress_fv
prep -top nrx_seq_progress_fv
async2sync

[files]
pkg/nrx_pkg.sv ../../../rtl/nrx_pkg.sv
pkg/nrx_preset_pkg.sv ../../../rtl/nrx_preset_pkg.sv
rtl/nrx_seq.sv ../../../rtl/nrx_seq.sv
nrx_seq_progress_check.sv
nrx_seq_progress_fv.sv
