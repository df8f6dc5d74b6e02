# The decision tasks prove by k-induction at depth 12 that every MLSE
# sub-block decision equals a serial Viterbi over the sub-block and its two
# neighbours (P = 4 with sub-block 2, P = 8 with sub-block 4; free samples,
# references, margin and valid bits, reset free after the first two edges).
# They assume the branch lemma, which the branch tasks prove for every input
# at depth 1.
[tasks]
p4_s2_branch
p4_s2
p8_s4_branch
p8_s4

[options]
mode prove
p4_s2_branch: depth 1
p8_s4_branch: depth 1
p4_s2: depth 12
p8_s4: depth 12

[engines]
smtbmc bitwuzla

[script]
p4_s2_branch: read_slang -D NRX_MLSE_BRANCH_LEMMA --top nrx_mlse_viterbi_top nrx_pkg.sv nrx_mlse_segment.sv nrx_mlse_window.sv nrx_mlse.sv nrx_mlse_viterbi_ref.sv nrx_mlse_viterbi_check.sv nrx_mlse_viterbi_top.sv
p4_s2: read_slang --top nrx_mlse_viterbi_top nrx_pkg.sv nrx_mlse_segment.sv nrx_mlse_window.sv nrx_mlse.sv nrx_mlse_viterbi_ref.sv nrx_mlse_viterbi_check.sv nrx_mlse_viterbi_top.sv
p8_s4_branch: read_slang -D NRX_MLSE_BRANCH_LEMMA -D NRX_PROOF_P8 --top nrx_mlse_viterbi_top nrx_pkg.sv nrx_mlse_segment.sv nrx_mlse_window.sv nrx_mlse.sv nrx_mlse_viterbi_ref.sv nrx_mlse_viterbi_check.sv nrx_mlse_viterbi_top.sv
p8_s4: read_slang -D NRX_PROOF_P8 --top nrx_mlse_viterbi_top nrx_pkg.sv nrx_mlse_segment.sv nrx_mlse_window.sv nrx_mlse.sv nrx_mlse_viterbi_ref.sv nrx_mlse_viterbi_check.sv nrx_mlse_viterbi_top.sv
prep -top nrx_mlse_viterbi_top
# The branch tasks check the lemma alone.
p4_s2_branch: chformal -remove t:$check a:src=*nrx_mlse_viterbi_top.sv* %d
p8_s4_branch: chformal -remove t:$check a:src=*nrx_mlse_viterbi_top.sv* %d

[files]
../../../rtl/nrx_pkg.sv
../../../rtl/nrx_typedef.svh
../../../rtl/nrx_mlse_segment.sv
../../../rtl/nrx_mlse_window.sv
../../../rtl/nrx_mlse.sv
nrx_mlse_viterbi_ref.sv
nrx_mlse_viterbi_check.sv
nrx_mlse_viterbi_top.sv
