+incdir+${NRX_ROOT}/rtl
${NRX_ROOT}/rtl/nrx_pkg.sv
${NRX_ROOT}/rtl/nrx_preset_pkg.sv
${NRX_ROOT}/rtl/nrx_seq.sv
${NRX_ROOT}/dv/formal/seq_progress/nrx_seq_progress_check.sv
${NRX_ROOT}/dv/formal/seq_progress/nrx_seq_progress_bind.sv
${NRX_ROOT}/dv/units/seq/tb.sv
