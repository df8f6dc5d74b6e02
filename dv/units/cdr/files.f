+incdir+${NRX_ROOT}/rtl
+incdir+${NRX_ROOT}/dv/units/cdr
${NRX_ROOT}/rtl/nrx_pkg.sv
${NRX_ROOT}/rtl/nrx_csa_pkg.sv
${NRX_ROOT}/rtl/nrx_csa_digits.sv
${NRX_ROOT}/rtl/nrx_csa_reduce.sv
${NRX_ROOT}/rtl/nrx_csa_sum.sv
${NRX_ROOT}/rtl/nrx_prefix_add.sv
${NRX_ROOT}/rtl/nrx_cdr_detector.sv
${NRX_ROOT}/rtl/nrx_cdr_filter.sv
${NRX_ROOT}/rtl/nrx_cdr_search.sv
${NRX_ROOT}/rtl/nrx_cdr_lock.sv
${NRX_ROOT}/rtl/nrx_cdr.sv
${NRX_ROOT}/dv/units/cdr/tb.sv
