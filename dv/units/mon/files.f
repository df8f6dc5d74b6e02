+incdir+${NRX_ROOT}/rtl
${NRX_ROOT}/rtl/nrx_pkg.sv
${NRX_ROOT}/dv/macros/fakeregfile_128x64.sv
${NRX_ROOT}/rtl/nrx_ram_1r1w.sv
${NRX_ROOT}/rtl/nrx_mon_count.sv
${NRX_ROOT}/rtl/nrx_mon_prbs.sv
${NRX_ROOT}/rtl/nrx_mon_hist.sv
${NRX_ROOT}/rtl/nrx_mon_snr.sv
${NRX_ROOT}/rtl/nrx_mon_eye.sv
${NRX_ROOT}/rtl/nrx_mon.sv
${NRX_ROOT}/dv/units/mon/tb.sv
