# Every MLSE sub-block decision equals a serial Viterbi over the sub-block and
# its two neighbours, for free samples, references, margin and valid bits.
# Configuration: P = 4 and P = 8, sub-block 2, the full 8-bit branch metrics
# and 14-bit window metrics. The lemmas are about one window and serve both
# sizes. The proof has three layers.
#
# _branch: the branch metrics of the MLSE equal the check's (k-induction,
# depth 1, smtbmc bitwuzla).
#
# Lemmas, on one window with free metrics and a free path (BMC at depth 1,
# smtbmc yices). nrx_mlse_viterbi_tree computes the window as the RTL does.
#   _serial_bound0 to 5: after slot t every path costs at least the survivor
#     of its end state and, on a tie, has a key not below the survivor's.
#     Each assumes the slot before.
#   _serial_exact0 to 5: each survivor extends the survivor of its
#     predecessor by one branch and adds that branch to its metric.
#   _serial_cost0 to 5: a path that agrees with the survivor of its state
#     costs the survivor's metric. Each assumes the slot before.
#   _serial_final, _serial_witness: the same for the chosen end state.
#   _alpha, _own, _beta, _pair, _regroup, _part_bound, then _tree_bound:
#     every path costs at least the tree's best pair and, on a tie, has a
#     key not below the tree's.
#   _pair_scan0 to 15: a scan over the pair sums finds a pair that wins the
#     selection among the pairs seen so far, each assuming the one before,
#     so the selection always has a winner. _pair_case0 to 15 give the
#     selection for each pair at which the scan can end.
#   _warm_witness, _own_witness, _trace_witness, _pair_witness, then
#     _tree_witness: a path through the tree's decisions reaches that cost.
#   _decision: from these, the tree's decisions are the serial Viterbi's.
# _pair, _pair_scan, _pair_case and _pair_witness cut the 16 pair sums
# loose, because they are about the selection alone.
#
# Pipeline, with the branch lemma and _decision assumed (smtbmc bitwuzla).
# The design's branch register input is cut loose and the branch lemma ties
# it to the check's metrics, so the solver sees one set of metric terms.
#   _base: from reset, BMC to depth 14, which checks the first valid
#     decisions (step 12 and 13).
#   _step: from any state with the reset free, BMC to depth 13 with the
#     check at step 12. A decision there reads only registers loaded from
#     the inputs of those steps, so _step covers every reachable state from
#     step 12 on and _base the steps before.
#
# Covers: _reach, a valid decision with a symbol other than 0 from reset
# with both lemmas assumed (depth 13), and _tie, under the assumptions of
# _decision, a second best path whose key differs from the survivor's, so
# the tie order is exercised. The unit's own range assertions are not part
# of this proof. The tree lemmas are written for a sub-block of 2, so the
# sub-block of 4 of NRX_CFG_LR_P8 is not proved.

[tasks]
p4_s2_branch branch
p4_s2_reach reach
p4_s2_base base
p4_s2_step step
p8_s2_branch branch
p8_s2_reach reach
p8_s2_base base
p8_s2_step step
s2_serial_bound0 lemma
s2_serial_bound1 lemma
s2_serial_bound2 lemma
s2_serial_bound3 lemma
s2_serial_bound4 lemma
s2_serial_bound5 lemma
s2_serial_exact0 lemma
s2_serial_exact1 lemma
s2_serial_exact2 lemma
s2_serial_exact3 lemma
s2_serial_exact4 lemma
s2_serial_exact5 lemma
s2_serial_cost0 lemma
s2_serial_cost1 lemma
s2_serial_cost2 lemma
s2_serial_cost3 lemma
s2_serial_cost4 lemma
s2_serial_cost5 lemma
s2_serial_final lemma
s2_serial_witness lemma
s2_alpha lemma
s2_own lemma
s2_beta lemma
s2_pair lemma select
s2_regroup lemma
s2_part_bound lemma
s2_tree_bound lemma
s2_warm_witness lemma
s2_own_witness lemma
s2_trace_witness lemma
s2_pair_scan0 lemma select
s2_pair_scan1 lemma select
s2_pair_scan2 lemma select
s2_pair_scan3 lemma select
s2_pair_scan4 lemma select
s2_pair_scan5 lemma select
s2_pair_scan6 lemma select
s2_pair_scan7 lemma select
s2_pair_scan8 lemma select
s2_pair_scan9 lemma select
s2_pair_scan10 lemma select
s2_pair_scan11 lemma select
s2_pair_scan12 lemma select
s2_pair_scan13 lemma select
s2_pair_scan14 lemma select
s2_pair_scan15 lemma select
s2_pair_case0 lemma select
s2_pair_case1 lemma select
s2_pair_case2 lemma select
s2_pair_case3 lemma select
s2_pair_case4 lemma select
s2_pair_case5 lemma select
s2_pair_case6 lemma select
s2_pair_case7 lemma select
s2_pair_case8 lemma select
s2_pair_case9 lemma select
s2_pair_case10 lemma select
s2_pair_case11 lemma select
s2_pair_case12 lemma select
s2_pair_case13 lemma select
s2_pair_case14 lemma select
s2_pair_case15 lemma select
s2_pair_witness lemma select
s2_tree_witness lemma
s2_decision lemma
s2_tie tie

[options]
branch: mode prove
branch: depth 1
reach: mode cover
reach: depth 13
base: mode bmc
base: depth 14
step: mode bmc
step: depth 13
lemma: mode bmc
lemma: depth 1
tie: mode cover
tie: depth 1

[engines]
branch: smtbmc bitwuzla
reach: smtbmc bitwuzla
base: smtbmc bitwuzla
step: smtbmc bitwuzla
lemma: smtbmc yices
tie: smtbmc yices

[script]
p4_s2_branch: read_slang -D NRX_MLSE_BRANCH_LEMMA --top nrx_mlse_viterbi_top nrx_pkg.sv nrx_mlse_segment.sv nrx_mlse_window.sv nrx_mlse.sv nrx_mlse_viterbi_ref.sv nrx_mlse_viterbi_tree.sv nrx_mlse_viterbi_check.sv nrx_mlse_viterbi_top.sv
p4_s2_reach: read_slang -D NRX_MLSE_REACH --top nrx_mlse_viterbi_top nrx_pkg.sv nrx_mlse_segment.sv nrx_mlse_window.sv nrx_mlse.sv nrx_mlse_viterbi_ref.sv nrx_mlse_viterbi_tree.sv nrx_mlse_viterbi_check.sv nrx_mlse_viterbi_top.sv
p4_s2_base: read_slang --top nrx_mlse_viterbi_top nrx_pkg.sv nrx_mlse_segment.sv nrx_mlse_window.sv nrx_mlse.sv nrx_mlse_viterbi_ref.sv nrx_mlse_viterbi_tree.sv nrx_mlse_viterbi_check.sv nrx_mlse_viterbi_top.sv
p4_s2_step: read_slang -D NRX_MLSE_ANY_STATE --top nrx_mlse_viterbi_top nrx_pkg.sv nrx_mlse_segment.sv nrx_mlse_window.sv nrx_mlse.sv nrx_mlse_viterbi_ref.sv nrx_mlse_viterbi_tree.sv nrx_mlse_viterbi_check.sv nrx_mlse_viterbi_top.sv
p8_s2_branch: read_slang -D NRX_MLSE_BRANCH_LEMMA -G Par=8 --top nrx_mlse_viterbi_top nrx_pkg.sv nrx_mlse_segment.sv nrx_mlse_window.sv nrx_mlse.sv nrx_mlse_viterbi_ref.sv nrx_mlse_viterbi_tree.sv nrx_mlse_viterbi_check.sv nrx_mlse_viterbi_top.sv
p8_s2_reach: read_slang -D NRX_MLSE_REACH -G Par=8 --top nrx_mlse_viterbi_top nrx_pkg.sv nrx_mlse_segment.sv nrx_mlse_window.sv nrx_mlse.sv nrx_mlse_viterbi_ref.sv nrx_mlse_viterbi_tree.sv nrx_mlse_viterbi_check.sv nrx_mlse_viterbi_top.sv
p8_s2_base: read_slang -G Par=8 --top nrx_mlse_viterbi_top nrx_pkg.sv nrx_mlse_segment.sv nrx_mlse_window.sv nrx_mlse.sv nrx_mlse_viterbi_ref.sv nrx_mlse_viterbi_tree.sv nrx_mlse_viterbi_check.sv nrx_mlse_viterbi_top.sv
p8_s2_step: read_slang -D NRX_MLSE_ANY_STATE -G Par=8 --top nrx_mlse_viterbi_top nrx_pkg.sv nrx_mlse_segment.sv nrx_mlse_window.sv nrx_mlse.sv nrx_mlse_viterbi_ref.sv nrx_mlse_viterbi_tree.sv nrx_mlse_viterbi_check.sv nrx_mlse_viterbi_top.sv
s2_serial_bound0: read_slang -G Lemma=0 --top nrx_mlse_viterbi_lemma nrx_mlse_viterbi_ref.sv nrx_mlse_viterbi_tree.sv nrx_mlse_viterbi_lemma.sv
s2_serial_bound1: read_slang -G Lemma=1 --top nrx_mlse_viterbi_lemma nrx_mlse_viterbi_ref.sv nrx_mlse_viterbi_tree.sv nrx_mlse_viterbi_lemma.sv
s2_serial_bound2: read_slang -G Lemma=2 --top nrx_mlse_viterbi_lemma nrx_mlse_viterbi_ref.sv nrx_mlse_viterbi_tree.sv nrx_mlse_viterbi_lemma.sv
s2_serial_bound3: read_slang -G Lemma=3 --top nrx_mlse_viterbi_lemma nrx_mlse_viterbi_ref.sv nrx_mlse_viterbi_tree.sv nrx_mlse_viterbi_lemma.sv
s2_serial_bound4: read_slang -G Lemma=4 --top nrx_mlse_viterbi_lemma nrx_mlse_viterbi_ref.sv nrx_mlse_viterbi_tree.sv nrx_mlse_viterbi_lemma.sv
s2_serial_bound5: read_slang -G Lemma=5 --top nrx_mlse_viterbi_lemma nrx_mlse_viterbi_ref.sv nrx_mlse_viterbi_tree.sv nrx_mlse_viterbi_lemma.sv
s2_serial_exact0: read_slang -G Lemma=100 --top nrx_mlse_viterbi_lemma nrx_mlse_viterbi_ref.sv nrx_mlse_viterbi_tree.sv nrx_mlse_viterbi_lemma.sv
s2_serial_exact1: read_slang -G Lemma=101 --top nrx_mlse_viterbi_lemma nrx_mlse_viterbi_ref.sv nrx_mlse_viterbi_tree.sv nrx_mlse_viterbi_lemma.sv
s2_serial_exact2: read_slang -G Lemma=102 --top nrx_mlse_viterbi_lemma nrx_mlse_viterbi_ref.sv nrx_mlse_viterbi_tree.sv nrx_mlse_viterbi_lemma.sv
s2_serial_exact3: read_slang -G Lemma=103 --top nrx_mlse_viterbi_lemma nrx_mlse_viterbi_ref.sv nrx_mlse_viterbi_tree.sv nrx_mlse_viterbi_lemma.sv
s2_serial_exact4: read_slang -G Lemma=104 --top nrx_mlse_viterbi_lemma nrx_mlse_viterbi_ref.sv nrx_mlse_viterbi_tree.sv nrx_mlse_viterbi_lemma.sv
s2_serial_exact5: read_slang -G Lemma=105 --top nrx_mlse_viterbi_lemma nrx_mlse_viterbi_ref.sv nrx_mlse_viterbi_tree.sv nrx_mlse_viterbi_lemma.sv
s2_serial_cost0: read_slang -G Lemma=500 --top nrx_mlse_viterbi_lemma nrx_mlse_viterbi_ref.sv nrx_mlse_viterbi_tree.sv nrx_mlse_viterbi_lemma.sv
s2_serial_cost1: read_slang -G Lemma=501 --top nrx_mlse_viterbi_lemma nrx_mlse_viterbi_ref.sv nrx_mlse_viterbi_tree.sv nrx_mlse_viterbi_lemma.sv
s2_serial_cost2: read_slang -G Lemma=502 --top nrx_mlse_viterbi_lemma nrx_mlse_viterbi_ref.sv nrx_mlse_viterbi_tree.sv nrx_mlse_viterbi_lemma.sv
s2_serial_cost3: read_slang -G Lemma=503 --top nrx_mlse_viterbi_lemma nrx_mlse_viterbi_ref.sv nrx_mlse_viterbi_tree.sv nrx_mlse_viterbi_lemma.sv
s2_serial_cost4: read_slang -G Lemma=504 --top nrx_mlse_viterbi_lemma nrx_mlse_viterbi_ref.sv nrx_mlse_viterbi_tree.sv nrx_mlse_viterbi_lemma.sv
s2_serial_cost5: read_slang -G Lemma=505 --top nrx_mlse_viterbi_lemma nrx_mlse_viterbi_ref.sv nrx_mlse_viterbi_tree.sv nrx_mlse_viterbi_lemma.sv
s2_serial_final: read_slang -G Lemma=200 --top nrx_mlse_viterbi_lemma nrx_mlse_viterbi_ref.sv nrx_mlse_viterbi_tree.sv nrx_mlse_viterbi_lemma.sv
s2_serial_witness: read_slang -G Lemma=212 --top nrx_mlse_viterbi_lemma nrx_mlse_viterbi_ref.sv nrx_mlse_viterbi_tree.sv nrx_mlse_viterbi_lemma.sv
s2_alpha: read_slang -G Lemma=201 --top nrx_mlse_viterbi_lemma nrx_mlse_viterbi_ref.sv nrx_mlse_viterbi_tree.sv nrx_mlse_viterbi_lemma.sv
s2_own: read_slang -G Lemma=202 --top nrx_mlse_viterbi_lemma nrx_mlse_viterbi_ref.sv nrx_mlse_viterbi_tree.sv nrx_mlse_viterbi_lemma.sv
s2_beta: read_slang -G Lemma=203 --top nrx_mlse_viterbi_lemma nrx_mlse_viterbi_ref.sv nrx_mlse_viterbi_tree.sv nrx_mlse_viterbi_lemma.sv
s2_pair: read_slang -G Lemma=204 --top nrx_mlse_viterbi_lemma nrx_mlse_viterbi_ref.sv nrx_mlse_viterbi_tree.sv nrx_mlse_viterbi_lemma.sv
s2_regroup: read_slang -G Lemma=600 --top nrx_mlse_viterbi_lemma nrx_mlse_viterbi_ref.sv nrx_mlse_viterbi_tree.sv nrx_mlse_viterbi_lemma.sv
s2_part_bound: read_slang -G Lemma=601 --top nrx_mlse_viterbi_lemma nrx_mlse_viterbi_ref.sv nrx_mlse_viterbi_tree.sv nrx_mlse_viterbi_lemma.sv
s2_tree_bound: read_slang -G Lemma=205 --top nrx_mlse_viterbi_lemma nrx_mlse_viterbi_ref.sv nrx_mlse_viterbi_tree.sv nrx_mlse_viterbi_lemma.sv
s2_warm_witness: read_slang -G Lemma=208 --top nrx_mlse_viterbi_lemma nrx_mlse_viterbi_ref.sv nrx_mlse_viterbi_tree.sv nrx_mlse_viterbi_lemma.sv
s2_own_witness: read_slang -G Lemma=209 --top nrx_mlse_viterbi_lemma nrx_mlse_viterbi_ref.sv nrx_mlse_viterbi_tree.sv nrx_mlse_viterbi_lemma.sv
s2_trace_witness: read_slang -G Lemma=210 --top nrx_mlse_viterbi_lemma nrx_mlse_viterbi_ref.sv nrx_mlse_viterbi_tree.sv nrx_mlse_viterbi_lemma.sv
s2_pair_scan0: read_slang -G Lemma=400 --top nrx_mlse_viterbi_lemma nrx_mlse_viterbi_ref.sv nrx_mlse_viterbi_tree.sv nrx_mlse_viterbi_lemma.sv
s2_pair_scan1: read_slang -G Lemma=401 --top nrx_mlse_viterbi_lemma nrx_mlse_viterbi_ref.sv nrx_mlse_viterbi_tree.sv nrx_mlse_viterbi_lemma.sv
s2_pair_scan2: read_slang -G Lemma=402 --top nrx_mlse_viterbi_lemma nrx_mlse_viterbi_ref.sv nrx_mlse_viterbi_tree.sv nrx_mlse_viterbi_lemma.sv
s2_pair_scan3: read_slang -G Lemma=403 --top nrx_mlse_viterbi_lemma nrx_mlse_viterbi_ref.sv nrx_mlse_viterbi_tree.sv nrx_mlse_viterbi_lemma.sv
s2_pair_scan4: read_slang -G Lemma=404 --top nrx_mlse_viterbi_lemma nrx_mlse_viterbi_ref.sv nrx_mlse_viterbi_tree.sv nrx_mlse_viterbi_lemma.sv
s2_pair_scan5: read_slang -G Lemma=405 --top nrx_mlse_viterbi_lemma nrx_mlse_viterbi_ref.sv nrx_mlse_viterbi_tree.sv nrx_mlse_viterbi_lemma.sv
s2_pair_scan6: read_slang -G Lemma=406 --top nrx_mlse_viterbi_lemma nrx_mlse_viterbi_ref.sv nrx_mlse_viterbi_tree.sv nrx_mlse_viterbi_lemma.sv
s2_pair_scan7: read_slang -G Lemma=407 --top nrx_mlse_viterbi_lemma nrx_mlse_viterbi_ref.sv nrx_mlse_viterbi_tree.sv nrx_mlse_viterbi_lemma.sv
s2_pair_scan8: read_slang -G Lemma=408 --top nrx_mlse_viterbi_lemma nrx_mlse_viterbi_ref.sv nrx_mlse_viterbi_tree.sv nrx_mlse_viterbi_lemma.sv
s2_pair_scan9: read_slang -G Lemma=409 --top nrx_mlse_viterbi_lemma nrx_mlse_viterbi_ref.sv nrx_mlse_viterbi_tree.sv nrx_mlse_viterbi_lemma.sv
s2_pair_scan10: read_slang -G Lemma=410 --top nrx_mlse_viterbi_lemma nrx_mlse_viterbi_ref.sv nrx_mlse_viterbi_tree.sv nrx_mlse_viterbi_lemma.sv
s2_pair_scan11: read_slang -G Lemma=411 --top nrx_mlse_viterbi_lemma nrx_mlse_viterbi_ref.sv nrx_mlse_viterbi_tree.sv nrx_mlse_viterbi_lemma.sv
s2_pair_scan12: read_slang -G Lemma=412 --top nrx_mlse_viterbi_lemma nrx_mlse_viterbi_ref.sv nrx_mlse_viterbi_tree.sv nrx_mlse_viterbi_lemma.sv
s2_pair_scan13: read_slang -G Lemma=413 --top nrx_mlse_viterbi_lemma nrx_mlse_viterbi_ref.sv nrx_mlse_viterbi_tree.sv nrx_mlse_viterbi_lemma.sv
s2_pair_scan14: read_slang -G Lemma=414 --top nrx_mlse_viterbi_lemma nrx_mlse_viterbi_ref.sv nrx_mlse_viterbi_tree.sv nrx_mlse_viterbi_lemma.sv
s2_pair_scan15: read_slang -G Lemma=415 --top nrx_mlse_viterbi_lemma nrx_mlse_viterbi_ref.sv nrx_mlse_viterbi_tree.sv nrx_mlse_viterbi_lemma.sv
s2_pair_case0: read_slang -G Lemma=700 --top nrx_mlse_viterbi_lemma nrx_mlse_viterbi_ref.sv nrx_mlse_viterbi_tree.sv nrx_mlse_viterbi_lemma.sv
s2_pair_case1: read_slang -G Lemma=701 --top nrx_mlse_viterbi_lemma nrx_mlse_viterbi_ref.sv nrx_mlse_viterbi_tree.sv nrx_mlse_viterbi_lemma.sv
s2_pair_case2: read_slang -G Lemma=702 --top nrx_mlse_viterbi_lemma nrx_mlse_viterbi_ref.sv nrx_mlse_viterbi_tree.sv nrx_mlse_viterbi_lemma.sv
s2_pair_case3: read_slang -G Lemma=703 --top nrx_mlse_viterbi_lemma nrx_mlse_viterbi_ref.sv nrx_mlse_viterbi_tree.sv nrx_mlse_viterbi_lemma.sv
s2_pair_case4: read_slang -G Lemma=704 --top nrx_mlse_viterbi_lemma nrx_mlse_viterbi_ref.sv nrx_mlse_viterbi_tree.sv nrx_mlse_viterbi_lemma.sv
s2_pair_case5: read_slang -G Lemma=705 --top nrx_mlse_viterbi_lemma nrx_mlse_viterbi_ref.sv nrx_mlse_viterbi_tree.sv nrx_mlse_viterbi_lemma.sv
s2_pair_case6: read_slang -G Lemma=706 --top nrx_mlse_viterbi_lemma nrx_mlse_viterbi_ref.sv nrx_mlse_viterbi_tree.sv nrx_mlse_viterbi_lemma.sv
s2_pair_case7: read_slang -G Lemma=707 --top nrx_mlse_viterbi_lemma nrx_mlse_viterbi_ref.sv nrx_mlse_viterbi_tree.sv nrx_mlse_viterbi_lemma.sv
s2_pair_case8: read_slang -G Lemma=708 --top nrx_mlse_viterbi_lemma nrx_mlse_viterbi_ref.sv nrx_mlse_viterbi_tree.sv nrx_mlse_viterbi_lemma.sv
s2_pair_case9: read_slang -G Lemma=709 --top nrx_mlse_viterbi_lemma nrx_mlse_viterbi_ref.sv nrx_mlse_viterbi_tree.sv nrx_mlse_viterbi_lemma.sv
s2_pair_case10: read_slang -G Lemma=710 --top nrx_mlse_viterbi_lemma nrx_mlse_viterbi_ref.sv nrx_mlse_viterbi_tree.sv nrx_mlse_viterbi_lemma.sv
s2_pair_case11: read_slang -G Lemma=711 --top nrx_mlse_viterbi_lemma nrx_mlse_viterbi_ref.sv nrx_mlse_viterbi_tree.sv nrx_mlse_viterbi_lemma.sv
s2_pair_case12: read_slang -G Lemma=712 --top nrx_mlse_viterbi_lemma nrx_mlse_viterbi_ref.sv nrx_mlse_viterbi_tree.sv nrx_mlse_viterbi_lemma.sv
s2_pair_case13: read_slang -G Lemma=713 --top nrx_mlse_viterbi_lemma nrx_mlse_viterbi_ref.sv nrx_mlse_viterbi_tree.sv nrx_mlse_viterbi_lemma.sv
s2_pair_case14: read_slang -G Lemma=714 --top nrx_mlse_viterbi_lemma nrx_mlse_viterbi_ref.sv nrx_mlse_viterbi_tree.sv nrx_mlse_viterbi_lemma.sv
s2_pair_case15: read_slang -G Lemma=715 --top nrx_mlse_viterbi_lemma nrx_mlse_viterbi_ref.sv nrx_mlse_viterbi_tree.sv nrx_mlse_viterbi_lemma.sv
s2_pair_witness: read_slang -G Lemma=211 --top nrx_mlse_viterbi_lemma nrx_mlse_viterbi_ref.sv nrx_mlse_viterbi_tree.sv nrx_mlse_viterbi_lemma.sv
s2_tree_witness: read_slang -G Lemma=206 --top nrx_mlse_viterbi_lemma nrx_mlse_viterbi_ref.sv nrx_mlse_viterbi_tree.sv nrx_mlse_viterbi_lemma.sv
s2_decision: read_slang -G Lemma=207 --top nrx_mlse_viterbi_lemma nrx_mlse_viterbi_ref.sv nrx_mlse_viterbi_tree.sv nrx_mlse_viterbi_lemma.sv
s2_tie: read_slang -G Lemma=300 --top nrx_mlse_viterbi_lemma nrx_mlse_viterbi_ref.sv nrx_mlse_viterbi_tree.sv nrx_mlse_viterbi_lemma.sv
branch: prep -top nrx_mlse_viterbi_top
reach: prep -top nrx_mlse_viterbi_top
base: prep -top nrx_mlse_viterbi_top
step: prep -top nrx_mlse_viterbi_top
lemma: prep -top nrx_mlse_viterbi_lemma
select: flatten
select: cutpoint nrx_mlse_viterbi_lemma/w:pair
tie: prep -top nrx_mlse_viterbi_lemma
branch: chformal -remove t:$check a:src=*nrx_mlse_viterbi_top.sv* %d
base: flatten
base: cutpoint nrx_mlse_viterbi_top/w:u_mlse.branch_d
step: flatten
step: cutpoint nrx_mlse_viterbi_top/w:u_mlse.branch_d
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
nrx_mlse_viterbi_tree.sv
nrx_mlse_viterbi_lemma.sv
nrx_mlse_viterbi_check.sv
nrx_mlse_viterbi_top.sv
