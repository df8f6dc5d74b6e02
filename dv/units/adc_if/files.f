+incdir+../../../rtl
../../../rtl/nrx_pkg.sv
../../../rtl/nrx_adc_if.sv
tb.sv
