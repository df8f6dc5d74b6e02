+incdir+${NRX_ROOT}/rtl
${NRX_ROOT}/rtl/nrx_pkg.sv
${NRX_ROOT}/rtl/nrx_demap.sv
${NRX_ROOT}/dv/units/demap/nrx_demap_bench.sv
${NRX_ROOT}/dv/units/demap/tb.sv
