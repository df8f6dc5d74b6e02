[tasks]
p4_s2
p8_s4

[options]
mode bmc
p4_s2: depth 14
p8_s4: depth 14

[engines]
smtbmc yices

[script]
p4_s2: read_slang --top nrx_mlse_viterbi_top nrx_pkg.sv nrx_mlse_segment.sv nrx_mlse_window.sv nrx_mlse.sv nrx_mlse_viterbi_ref.sv nrx_mlse_viterbi_check.sv nrx_mlse_viterbi_top.sv
p8_s4: read_slang -D NRX_PROOF_P8 --top nrx_mlse_viterbi_top nrx_pkg.sv nrx_mlse_segment.sv nrx_mlse_window.sv nrx_mlse.sv nrx_mlse_viterbi_ref.sv nrx_mlse_viterbi_check.sv nrx_mlse_viterbi_top.sv
prep -top nrx_mlse_viterbi_top

[files]
../../../rtl/nrx_pkg.sv
../../../rtl/nrx_typedef.svh
../../../rtl/nrx_mlse_segment.sv
../../../rtl/nrx_mlse_window.sv
../../../rtl/nrx_mlse.sv
nrx_mlse_viterbi_ref.sv
nrx_mlse_viterbi_check.sv
nrx_mlse_viterbi_top.sv
