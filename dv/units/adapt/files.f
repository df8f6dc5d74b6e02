+incdir+${NRX_ROOT}/rtl
${NRX_ROOT}/rtl/nrx_pkg.sv
${NRX_ROOT}/rtl/nrx_preset_pkg.sv
${NRX_ROOT}/rtl/nrx_ffe_slot.sv
${NRX_ROOT}/rtl/nrx_ffe.sv
${NRX_ROOT}/rtl/nrx_levels.sv
${NRX_ROOT}/rtl/nrx_dfe_la.sv
${NRX_ROOT}/rtl/nrx_adapt_error.sv
${NRX_ROOT}/rtl/nrx_adapt_settle.sv
${NRX_ROOT}/rtl/nrx_adapt.sv
${NRX_ROOT}/dv/formal/ffe_no_mix/nrx_ffe_no_mix_check.sv
${NRX_ROOT}/dv/units/adapt/tb.sv
