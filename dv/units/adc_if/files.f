+incdir+../../../rtl
../../../rtl/nrx_pkg.sv
../../../rtl/nrx_csa_pkg.sv
../../../rtl/nrx_csa_digits.sv
../../../rtl/nrx_csa_reduce.sv
../../../rtl/nrx_csa_sum.sv
../../../rtl/nrx_adc_if_loop.sv
../../../rtl/nrx_adc_if.sv
tb.sv
