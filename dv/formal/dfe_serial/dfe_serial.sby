[tasks]
p8
p4
p8_slot
p4_slot

# The main tasks prove the decisions, flags, valid and seed of nrx_dfe_la
# equal to a serial DFE by k-induction at depth 2 (P = 8 and P = 4, free words,
# thresholds, margin, valid bits and reset after the first edge). They assume
# the slot lemma, which the slot tasks prove for every input at depth 1.
[options]
mode prove
depth 2
p8_slot: depth 1
p4_slot: depth 1

[engines]
smtbmc bitwuzla

[script]
p8: read_slang -DSYNTHESIS -I. nrx_pkg.sv nrx_dfe_la.sv nrx_dfe_serial_ref.sv nrx_dfe_serial_fv.sv --top nrx_dfe_serial_fv -G PAR=8
p4: read_slang -DSYNTHESIS -I. nrx_pkg.sv nrx_dfe_la.sv nrx_dfe_serial_ref.sv nrx_dfe_serial_fv.sv --top nrx_dfe_serial_fv -G PAR=4
p8_slot: read_slang -DSYNTHESIS -DNRX_DFE_SLOT_LEMMA -I. nrx_pkg.sv nrx_dfe_la.sv nrx_dfe_serial_ref.sv nrx_dfe_serial_fv.sv --top nrx_dfe_serial_fv -G PAR=8
p4_slot: read_slang -DSYNTHESIS -DNRX_DFE_SLOT_LEMMA -I. nrx_pkg.sv nrx_dfe_la.sv nrx_dfe_serial_ref.sv nrx_dfe_serial_fv.sv --top nrx_dfe_serial_fv -G PAR=4
prep -top nrx_dfe_serial_fv

[files]
../../../rtl/nrx_pkg.sv
../../../rtl/nrx_typedef.svh
../../../rtl/nrx_dfe_la.sv
../../common/nrx_dfe_serial_ref.sv
nrx_dfe_serial_fv.sv
