+incdir+../../../rtl
../../../rtl/nrx_csa_pkg.sv
../../../rtl/nrx_csa_digits.sv
../../../rtl/nrx_csa_reduce.sv
../../../rtl/nrx_csa_sum.sv
tb_csa_case.sv
tb.sv
