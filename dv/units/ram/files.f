+incdir+${NRX_ROOT}/rtl
${NRX_ROOT}/dv/macros/fakeregfile_128x64.sv
${NRX_ROOT}/rtl/nrx_ram_1r1w.sv
${NRX_ROOT}/dv/units/ram/tb.sv
