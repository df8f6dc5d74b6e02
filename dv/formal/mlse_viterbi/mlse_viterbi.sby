# Every MLSE sub-block decision equals a serial Viterbi over the sub-block and
# its two neighbours, for free samples, references, margin and valid bits, at
# P = 4 with sub-block 2 and at P = 8 with sub-block 4. The proof has four
# parts for each size:
#   _branch  the branch lemma, by k-induction at depth 1 (smtbmc bitwuzla)
#   _reach   a valid decision leaves the MLSE within 13 steps from reset
#            (cover, smtbmc bitwuzla), so _base is not vacuous
#   _base    the decisions from reset, reset free after the first two edges,
#            by bounded model check to depth 14 (btor btormc)
#   _step    the decisions after 12 edges from any state with the reset free,
#            by bounded model check to depth 13 (btor btormc)
# _base and _step together are a k-induction at k = 12 whose step needs no
# hypothesis, so the decisions hold at every depth. The unit's own range
# assertions are not part of this proof.
#
# The first valid decision after reset leaves at step 12. The check's clocked
# assertion sees the values of a step at the edge that ends it, so _base needs
# depth 14 to check that decision (at depth 13 it checked none).
#
# Status: p4_s2_reach and p8_s4_reach pass (a valid decision at step 12).
# p4_s2_base at depth 14 proved every property through step 12 and left the
# decision of step 12 undecided after 20 minutes, and the step tasks stay
# undecided within the time bound of make formal. The equality of the segment
# trees and the serial Viterbi is a min-plus identity over free 8-bit metrics.
# One window at P = 4 as a combinational miter was left undecided by btormc
# after 15 minutes and by ABC after 10, and by ABC after 8 minutes with the
# metrics cut to 3 bits, so the decision tasks remain a known issue rather
# than a pass.

[tasks]
p4_s2_branch branch
p4_s2_reach reach
p4_s2_base base
p4_s2_step step
p8_s4_branch branch
p8_s4_reach reach
p8_s4_base base
p8_s4_step step

[options]
branch: mode prove
branch: depth 1
reach: mode cover
reach: depth 13
base: mode bmc
base: depth 14
step: mode bmc
step: depth 13

[engines]
branch: smtbmc bitwuzla
reach: smtbmc bitwuzla
base: btor btormc
step: btor btormc

[script]
p4_s2_branch: read_slang -D NRX_MLSE_BRANCH_LEMMA --top nrx_mlse_viterbi_top nrx_pkg.sv nrx_mlse_segment.sv nrx_mlse_window.sv nrx_mlse.sv nrx_mlse_viterbi_ref.sv nrx_mlse_viterbi_check.sv nrx_mlse_viterbi_top.sv
p8_s4_branch: read_slang -D NRX_MLSE_BRANCH_LEMMA -D NRX_PROOF_P8 --top nrx_mlse_viterbi_top nrx_pkg.sv nrx_mlse_segment.sv nrx_mlse_window.sv nrx_mlse.sv nrx_mlse_viterbi_ref.sv nrx_mlse_viterbi_check.sv nrx_mlse_viterbi_top.sv
p4_s2_reach: read_slang -D NRX_MLSE_REACH --top nrx_mlse_viterbi_top nrx_pkg.sv nrx_mlse_segment.sv nrx_mlse_window.sv nrx_mlse.sv nrx_mlse_viterbi_ref.sv nrx_mlse_viterbi_check.sv nrx_mlse_viterbi_top.sv
p8_s4_reach: read_slang -D NRX_MLSE_REACH -D NRX_PROOF_P8 --top nrx_mlse_viterbi_top nrx_pkg.sv nrx_mlse_segment.sv nrx_mlse_window.sv nrx_mlse.sv nrx_mlse_viterbi_ref.sv nrx_mlse_viterbi_check.sv nrx_mlse_viterbi_top.sv
p4_s2_base: read_slang --top nrx_mlse_viterbi_top nrx_pkg.sv nrx_mlse_segment.sv nrx_mlse_window.sv nrx_mlse.sv nrx_mlse_viterbi_ref.sv nrx_mlse_viterbi_check.sv nrx_mlse_viterbi_top.sv
p8_s4_base: read_slang -D NRX_PROOF_P8 --top nrx_mlse_viterbi_top nrx_pkg.sv nrx_mlse_segment.sv nrx_mlse_window.sv nrx_mlse.sv nrx_mlse_viterbi_ref.sv nrx_mlse_viterbi_check.sv nrx_mlse_viterbi_top.sv
p4_s2_step: read_slang -D NRX_MLSE_ANY_STATE --top nrx_mlse_viterbi_top nrx_pkg.sv nrx_mlse_segment.sv nrx_mlse_window.sv nrx_mlse.sv nrx_mlse_viterbi_ref.sv nrx_mlse_viterbi_check.sv nrx_mlse_viterbi_top.sv
p8_s4_step: read_slang -D NRX_MLSE_ANY_STATE -D NRX_PROOF_P8 --top nrx_mlse_viterbi_top nrx_pkg.sv nrx_mlse_segment.sv nrx_mlse_window.sv nrx_mlse.sv nrx_mlse_viterbi_ref.sv nrx_mlse_viterbi_check.sv nrx_mlse_viterbi_top.sv
prep -top nrx_mlse_viterbi_top
branch: chformal -remove t:$check a:src=*nrx_mlse_viterbi_top.sv* %d
step: chformal -remove t:$check a:src=*nrx_mlse_viterbi_top.sv* %d
base: chformal -remove t:$check a:src=*nrx_mlse_viterbi_* %d
reach: chformal -remove t:$check a:src=*nrx_mlse_viterbi_top.sv* %d

[files]
../../../rtl/nrx_pkg.sv
../../../rtl/nrx_typedef.svh
../../../rtl/nrx_mlse_segment.sv
../../../rtl/nrx_mlse_window.sv
../../../rtl/nrx_mlse.sv
nrx_mlse_viterbi_ref.sv
nrx_mlse_viterbi_check.sv
nrx_mlse_viterbi_top.sv
