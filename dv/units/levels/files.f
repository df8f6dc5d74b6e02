+incdir+${NRX_ROOT}/rtl
${NRX_ROOT}/rtl/nrx_pkg.sv
${NRX_ROOT}/rtl/nrx_preset_pkg.sv
${NRX_ROOT}/rtl/nrx_levels.sv
${NRX_ROOT}/dv/units/levels/tb.sv
