[tasks]
p8
p4

[options]
mode prove
depth 3

[engines]
smtbmc boolector

[script]
p8: read_slang -DSYNTHESIS -I. nrx_pkg.sv nrx_dfe_la.sv nrx_dfe_serial_ref.sv nrx_dfe_serial_fv.sv --top nrx_dfe_serial_fv -G PAR=8
p4: read_slang -DSYNTHESIS -I. nrx_pkg.sv nrx_dfe_la.sv nrx_dfe_serial_ref.sv nrx_dfe_serial_fv.sv --top nrx_dfe_serial_fv -G PAR=4
prep -top nrx_dfe_serial_fv

[files]
../../../rtl/nrx_pkg.sv
../../../rtl/nrx_typedef.svh
../../../rtl/nrx_dfe_la.sv
../../common/nrx_dfe_serial_ref.sv
nrx_dfe_serial_fv.sv
