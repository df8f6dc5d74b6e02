+incdir+${NRX_ROOT}/rtl
${NRX_ROOT}/rtl/nrx_pkg.sv
${NRX_ROOT}/rtl/nrx_rst_sync.sv
${NRX_ROOT}/rtl/nrx_regs.sv
${NRX_ROOT}/rtl/nrx_adc_if.sv
${NRX_ROOT}/rtl/nrx_ffe.sv
${NRX_ROOT}/rtl/nrx_levels.sv
${NRX_ROOT}/rtl/nrx_dfe_la.sv
${NRX_ROOT}/rtl/nrx_mlse.sv
${NRX_ROOT}/rtl/nrx_cdr.sv
${NRX_ROOT}/rtl/nrx_demap.sv
${NRX_ROOT}/rtl/nrx_top.sv
