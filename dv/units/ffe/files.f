+incdir+${NRX_ROOT}/rtl
${NRX_ROOT}/rtl/nrx_pkg.sv
${NRX_ROOT}/rtl/nrx_preset_pkg.sv
${NRX_ROOT}/rtl/nrx_ffe_slot.sv
${NRX_ROOT}/rtl/nrx_ffe.sv
${NRX_ROOT}/dv/formal/ffe_no_mix/nrx_ffe_no_mix_check.sv
${NRX_ROOT}/dv/units/ffe/tb_ffe_env.sv
${NRX_ROOT}/dv/units/ffe/tb.sv
