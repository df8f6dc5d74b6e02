+incdir+${NRX_ROOT}/rtl
${NRX_ROOT}/rtl/nrx_pkg.sv
${NRX_ROOT}/rtl/nrx_mlse_segment.sv
${NRX_ROOT}/rtl/nrx_mlse_window.sv
${NRX_ROOT}/rtl/nrx_mlse.sv
${NRX_ROOT}/dv/formal/mlse_viterbi/nrx_mlse_viterbi_ref.sv
${NRX_ROOT}/dv/formal/mlse_viterbi/nrx_mlse_viterbi_check.sv
${NRX_ROOT}/dv/units/mlse/nrx_mlse_reference.sv
${NRX_ROOT}/dv/units/mlse/tb.sv
