# Every MLSE sub-block decision equals a serial Viterbi over the sub-block and
# its two neighbours, for free samples, references, margin and valid bits, at
# P = 4 with sub-block 2 and at P = 8 with sub-block 4. The proof has three
# parts for each size:
#   _branch  the branch lemma, by k-induction at depth 1 (smtbmc bitwuzla)
#   _base    the decisions from reset, reset free after the first two edges,
#            by bounded model check to depth 13 (steps 0 to 12)
#   _step    the decisions after 12 edges from any state with the reset free,
#            by bounded model check to depth 13 (btor btormc)
# _base and _step together are a k-induction at k = 12 whose step needs no
# hypothesis, so the decisions hold at every depth. The unit's own range
# assertions are not part of this proof.
[tasks]
p4_s2_branch branch
p4_s2_base base
p4_s2_step step
p8_s4_branch branch
p8_s4_base base
p8_s4_step step

[options]
branch: mode prove
branch: depth 1
base: mode bmc
base: depth 13
step: mode bmc
step: depth 13

[engines]
branch: smtbmc bitwuzla
base: btor btormc
step: btor btormc

[script]
p4_s2_branch: read_slang -D NRX_MLSE_BRANCH_LEMMA --top nrx_mlse_viterbi_top nrx_pkg.sv nrx_mlse_segment.sv nrx_mlse_window.sv nrx_mlse.sv nrx_mlse_viterbi_ref.sv nrx_mlse_viterbi_check.sv nrx_mlse_viterbi_top.sv
p8_s4_branch: read_slang -D NRX_MLSE_BRANCH_LEMMA -D NRX_PROOF_P8 --top nrx_mlse_viterbi_top nrx_pkg.sv nrx_mlse_segment.sv nrx_mlse_window.sv nrx_mlse.sv nrx_mlse_viterbi_ref.sv nrx_mlse_viterbi_check.sv nrx_mlse_viterbi_top.sv
p4_s2_base: read_slang --top nrx_mlse_viterbi_top nrx_pkg.sv nrx_mlse_segment.sv nrx_mlse_window.sv nrx_mlse.sv nrx_mlse_viterbi_ref.sv nrx_mlse_viterbi_check.sv nrx_mlse_viterbi_top.sv
p8_s4_base: read_slang -D NRX_PROOF_P8 --top nrx_mlse_viterbi_top nrx_pkg.sv nrx_mlse_segment.sv nrx_mlse_window.sv nrx_mlse.sv nrx_mlse_viterbi_ref.sv nrx_mlse_viterbi_check.sv nrx_mlse_viterbi_top.sv
p4_s2_step: read_slang -D NRX_MLSE_ANY_STATE --top nrx_mlse_viterbi_top nrx_pkg.sv nrx_mlse_segment.sv nrx_mlse_window.sv nrx_mlse.sv nrx_mlse_viterbi_ref.sv nrx_mlse_viterbi_check.sv nrx_mlse_viterbi_top.sv
p8_s4_step: read_slang -D NRX_MLSE_ANY_STATE -D NRX_PROOF_P8 --top nrx_mlse_viterbi_top nrx_pkg.sv nrx_mlse_segment.sv nrx_mlse_window.sv nrx_mlse.sv nrx_mlse_viterbi_ref.sv nrx_mlse_viterbi_check.sv nrx_mlse_viterbi_top.sv
prep -top nrx_mlse_viterbi_top
branch: chformal -remove t:$check a:src=*nrx_mlse_viterbi_top.sv* %d
step: chformal -remove t:$check a:src=*nrx_mlse_viterbi_top.sv* %d
base: chformal -remove t:$check a:src=*nrx_mlse_viterbi_* %d

[files]
../../../rtl/nrx_pkg.sv
../../../rtl/nrx_typedef.svh
../../../rtl/nrx_mlse_segment.sv
../../../rtl/nrx_mlse_window.sv
../../../rtl/nrx_mlse.sv
nrx_mlse_viterbi_ref.sv
nrx_mlse_viterbi_check.sv
nrx_mlse_viterbi_top.sv
