+incdir+${NRX_ROOT}/rtl
${NRX_ROOT}/rtl/nrx_pkg.sv
${NRX_ROOT}/rtl/nrx_agc.sv
${NRX_ROOT}/dv/units/agc/tb.sv
