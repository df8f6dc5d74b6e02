+incdir+${NRX_ROOT}/rtl
${NRX_ROOT}/rtl/nrx_pkg.sv
${NRX_ROOT}/rtl/nrx_dfe_la.sv
${NRX_ROOT}/dv/common/nrx_dfe_serial_ref.sv
${NRX_ROOT}/dv/common/nrx_dfe_la_serial_chk.sv
${NRX_ROOT}/dv/units/dfe_la/tb.sv
