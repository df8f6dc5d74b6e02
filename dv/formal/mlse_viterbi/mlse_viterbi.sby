# Every MLSE sub-block decision equals a serial Viterbi over the sub-block and
# its two neighbours, for free samples, references, margin and valid bits.
# Configuration: P = 4 and P = 8 with sub-block 2, and P = 8 with sub-block 4
# (NRX_CFG_LR_P8), the full 8-bit branch metrics and 14-bit window metrics.
# The lemmas are about one window of one sub-block and serve every P. The
# s2_ and s4_ lemma tasks are the same lemmas at sub-block 2 and 4. The proof
# has three layers.
#
# _branch: the branch metrics of the MLSE equal the check's (k-induction,
# depth 1, smtbmc bitwuzla).
#
# Lemmas, on one window with free metrics and a free path (BMC at depth 1,
# smtbmc yices). nrx_mlse_viterbi_tree computes the window as the RTL does.
#   _serial_bound0 to 5 (to 11 at sub-block 4): after slot t every path
#     costs at least the survivor of its end state and, on a tie, has a key
#     not below the survivor's. Each assumes the slot before.
#   _serial_exact0 to 5 (11): each survivor extends the survivor of its
#     predecessor by one branch and adds that branch to its metric.
#   _serial_cost0 to 5 (11): a path that agrees with the survivor of its
#     state costs the survivor's metric. Each assumes the slot before.
#   _serial_final, _serial_witness: the same for the chosen end state.
#   _alpha, _own, _beta, _pair, _regroup, then _part_bound (from the first
#     three and _regroup): a path costs at least its pair sum, and only as
#     much when every part is tight.
#   _tree_cost, from _pair, _regroup and _part_bound: every path costs at
#     least the tree's best pair, and one that costs as much has the best
#     pair sum and a tight own part.
#   _tree_tie, from _tree_cost, _pair and _own: a path that costs as much as
#     the tree's best pair has a key not below the tree's. It reasons about
#     comparisons alone, so the tie key never meets the cost arithmetic.
#   _pair_scan0 to 15: a scan over the pair sums finds a pair that wins the
#     selection among the pairs seen so far, each assuming the one before,
#     so the selection always has a winner. _pair_case0 to 15 give the
#     selection for each pair at which the scan can end.
#   _warm_witness, _own_witness, _trace_witness, _pair_witness and
#     _regroup, then _tree_witness: a path through the tree's decisions
#     reaches that cost. _regroup holds for every path, so _tree_witness
#     assumes it for the tree's path and is left only the parts.
#   _decision, from _serial_final, _serial_witness, _tree_cost, _tree_tie
#     and _tree_witness: the tree's decisions are the serial Viterbi's.
#   At sub-block 4 _alpha, _own, _beta and the three part witnesses assume
#   the lemmas of their segment's root node, each proved from its two
#   children: _warm_node, _own_node and _trace_node L_N bound every path
#   through node N of level L (with the tie key in the own segment), and the
#   _node_witness tasks show that the descent through the node reaches it.
#   The root lemmas hold for every state before slot 0, and _alpha and
#   _warm_witness pick the one they need.
#   _node_min2_0 bounds a level-2 node by the sum of its children through
#   the path's midpoint, with the level below cut loose, and the level-2
#   node bounds assume it. _root_min ties alpha and beta to the root
#   entries the witnesses start from.
# _pair, _pair_scan, _pair_case and _pair_witness cut the 16 pair sums
# loose, because they are about the selection alone. The part, tree and
# decision lemmas, and every sub-block 4 task past the node lemmas, cut the
# tree nodes and arg-mins loose, because they need only what the lemmas they
# assume say about them. The covers cut nothing.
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
# of this proof.

[tasks]
p4_s2_branch branch
p4_s2_reach reach
p4_s2_base base
p4_s2_step step
p8_s2_branch branch
p8_s2_reach reach
p8_s2_base base
p8_s2_step step
p8_s4_branch branch
p8_s4_reach reach
p8_s4_base base
p8_s4_step step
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
s2_part_bound lemma roots
s2_tree_cost lemma roots
s2_tree_tie lemma roots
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
s2_tree_witness lemma roots
s2_decision lemma roots
s2_tie tie
s4_serial_bound0 lemma
s4_serial_bound1 lemma
s4_serial_bound2 lemma
s4_serial_bound3 lemma
s4_serial_bound4 lemma
s4_serial_bound5 lemma
s4_serial_bound6 lemma
s4_serial_bound7 lemma
s4_serial_bound8 lemma
s4_serial_bound9 lemma
s4_serial_bound10 lemma
s4_serial_bound11 lemma
s4_serial_exact0 lemma
s4_serial_exact1 lemma
s4_serial_exact2 lemma
s4_serial_exact3 lemma
s4_serial_exact4 lemma
s4_serial_exact5 lemma
s4_serial_exact6 lemma
s4_serial_exact7 lemma
s4_serial_exact8 lemma
s4_serial_exact9 lemma
s4_serial_exact10 lemma
s4_serial_exact11 lemma
s4_serial_cost0 lemma
s4_serial_cost1 lemma
s4_serial_cost2 lemma
s4_serial_cost3 lemma
s4_serial_cost4 lemma
s4_serial_cost5 lemma
s4_serial_cost6 lemma
s4_serial_cost7 lemma
s4_serial_cost8 lemma
s4_serial_cost9 lemma
s4_serial_cost10 lemma
s4_serial_cost11 lemma
s4_serial_final lemma
s4_serial_witness lemma
s4_warm_node1_0 lemma
s4_warm_node1_1 lemma
s4_warm_node2_0 lemma roots
s4_own_node1_0 lemma
s4_own_node1_1 lemma
s4_own_node2_0 lemma roots
s4_trace_node1_0 lemma
s4_trace_node1_1 lemma
s4_trace_node2_0 lemma roots
s4_warm_node_witness1_0 lemma
s4_warm_node_witness1_1 lemma
s4_warm_node_witness2_0 lemma upper
s4_own_node_witness1_0 lemma
s4_own_node_witness1_1 lemma
s4_own_node_witness2_0 lemma upper
s4_trace_node_witness1_0 lemma
s4_trace_node_witness1_1 lemma
s4_trace_node_witness2_0 lemma upper
s4_warm_node_min2_0 lemma upper
s4_own_node_min2_0 lemma upper
s4_trace_node_min2_0 lemma upper
s4_root_min lemma roots
s4_alpha lemma roots
s4_own lemma roots
s4_beta lemma roots
s4_pair lemma select
s4_regroup lemma
s4_part_bound lemma roots
s4_tree_cost lemma roots
s4_tree_tie lemma roots
s4_warm_witness lemma roots
s4_own_witness lemma roots
s4_trace_witness lemma roots
s4_pair_scan0 lemma select
s4_pair_scan1 lemma select
s4_pair_scan2 lemma select
s4_pair_scan3 lemma select
s4_pair_scan4 lemma select
s4_pair_scan5 lemma select
s4_pair_scan6 lemma select
s4_pair_scan7 lemma select
s4_pair_scan8 lemma select
s4_pair_scan9 lemma select
s4_pair_scan10 lemma select
s4_pair_scan11 lemma select
s4_pair_scan12 lemma select
s4_pair_scan13 lemma select
s4_pair_scan14 lemma select
s4_pair_scan15 lemma select
s4_pair_case0 lemma select
s4_pair_case1 lemma select
s4_pair_case2 lemma select
s4_pair_case3 lemma select
s4_pair_case4 lemma select
s4_pair_case5 lemma select
s4_pair_case6 lemma select
s4_pair_case7 lemma select
s4_pair_case8 lemma select
s4_pair_case9 lemma select
s4_pair_case10 lemma select
s4_pair_case11 lemma select
s4_pair_case12 lemma select
s4_pair_case13 lemma select
s4_pair_case14 lemma select
s4_pair_case15 lemma select
s4_pair_witness lemma select
s4_tree_witness lemma roots
s4_decision lemma roots
s4_tie tie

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
p8_s4_branch: read_slang -D NRX_MLSE_BRANCH_LEMMA -G Par=8 -G SubBlock=4 --top nrx_mlse_viterbi_top nrx_pkg.sv nrx_mlse_segment.sv nrx_mlse_window.sv nrx_mlse.sv nrx_mlse_viterbi_ref.sv nrx_mlse_viterbi_tree.sv nrx_mlse_viterbi_check.sv nrx_mlse_viterbi_top.sv
p8_s4_reach: read_slang -D NRX_MLSE_REACH -G Par=8 -G SubBlock=4 --top nrx_mlse_viterbi_top nrx_pkg.sv nrx_mlse_segment.sv nrx_mlse_window.sv nrx_mlse.sv nrx_mlse_viterbi_ref.sv nrx_mlse_viterbi_tree.sv nrx_mlse_viterbi_check.sv nrx_mlse_viterbi_top.sv
p8_s4_base: read_slang -G Par=8 -G SubBlock=4 --top nrx_mlse_viterbi_top nrx_pkg.sv nrx_mlse_segment.sv nrx_mlse_window.sv nrx_mlse.sv nrx_mlse_viterbi_ref.sv nrx_mlse_viterbi_tree.sv nrx_mlse_viterbi_check.sv nrx_mlse_viterbi_top.sv
p8_s4_step: read_slang -D NRX_MLSE_ANY_STATE -G Par=8 -G SubBlock=4 --top nrx_mlse_viterbi_top nrx_pkg.sv nrx_mlse_segment.sv nrx_mlse_window.sv nrx_mlse.sv nrx_mlse_viterbi_ref.sv nrx_mlse_viterbi_tree.sv nrx_mlse_viterbi_check.sv nrx_mlse_viterbi_top.sv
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
s2_tree_cost: read_slang -G Lemma=205 --top nrx_mlse_viterbi_lemma nrx_mlse_viterbi_ref.sv nrx_mlse_viterbi_tree.sv nrx_mlse_viterbi_lemma.sv
s2_tree_tie: read_slang -G Lemma=213 --top nrx_mlse_viterbi_lemma nrx_mlse_viterbi_ref.sv nrx_mlse_viterbi_tree.sv nrx_mlse_viterbi_lemma.sv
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
s4_serial_bound0: read_slang -G Lemma=0 -G SubBlock=4 --top nrx_mlse_viterbi_lemma nrx_mlse_viterbi_ref.sv nrx_mlse_viterbi_tree.sv nrx_mlse_viterbi_lemma.sv
s4_serial_bound1: read_slang -G Lemma=1 -G SubBlock=4 --top nrx_mlse_viterbi_lemma nrx_mlse_viterbi_ref.sv nrx_mlse_viterbi_tree.sv nrx_mlse_viterbi_lemma.sv
s4_serial_bound2: read_slang -G Lemma=2 -G SubBlock=4 --top nrx_mlse_viterbi_lemma nrx_mlse_viterbi_ref.sv nrx_mlse_viterbi_tree.sv nrx_mlse_viterbi_lemma.sv
s4_serial_bound3: read_slang -G Lemma=3 -G SubBlock=4 --top nrx_mlse_viterbi_lemma nrx_mlse_viterbi_ref.sv nrx_mlse_viterbi_tree.sv nrx_mlse_viterbi_lemma.sv
s4_serial_bound4: read_slang -G Lemma=4 -G SubBlock=4 --top nrx_mlse_viterbi_lemma nrx_mlse_viterbi_ref.sv nrx_mlse_viterbi_tree.sv nrx_mlse_viterbi_lemma.sv
s4_serial_bound5: read_slang -G Lemma=5 -G SubBlock=4 --top nrx_mlse_viterbi_lemma nrx_mlse_viterbi_ref.sv nrx_mlse_viterbi_tree.sv nrx_mlse_viterbi_lemma.sv
s4_serial_bound6: read_slang -G Lemma=6 -G SubBlock=4 --top nrx_mlse_viterbi_lemma nrx_mlse_viterbi_ref.sv nrx_mlse_viterbi_tree.sv nrx_mlse_viterbi_lemma.sv
s4_serial_bound7: read_slang -G Lemma=7 -G SubBlock=4 --top nrx_mlse_viterbi_lemma nrx_mlse_viterbi_ref.sv nrx_mlse_viterbi_tree.sv nrx_mlse_viterbi_lemma.sv
s4_serial_bound8: read_slang -G Lemma=8 -G SubBlock=4 --top nrx_mlse_viterbi_lemma nrx_mlse_viterbi_ref.sv nrx_mlse_viterbi_tree.sv nrx_mlse_viterbi_lemma.sv
s4_serial_bound9: read_slang -G Lemma=9 -G SubBlock=4 --top nrx_mlse_viterbi_lemma nrx_mlse_viterbi_ref.sv nrx_mlse_viterbi_tree.sv nrx_mlse_viterbi_lemma.sv
s4_serial_bound10: read_slang -G Lemma=10 -G SubBlock=4 --top nrx_mlse_viterbi_lemma nrx_mlse_viterbi_ref.sv nrx_mlse_viterbi_tree.sv nrx_mlse_viterbi_lemma.sv
s4_serial_bound11: read_slang -G Lemma=11 -G SubBlock=4 --top nrx_mlse_viterbi_lemma nrx_mlse_viterbi_ref.sv nrx_mlse_viterbi_tree.sv nrx_mlse_viterbi_lemma.sv
s4_serial_exact0: read_slang -G Lemma=100 -G SubBlock=4 --top nrx_mlse_viterbi_lemma nrx_mlse_viterbi_ref.sv nrx_mlse_viterbi_tree.sv nrx_mlse_viterbi_lemma.sv
s4_serial_exact1: read_slang -G Lemma=101 -G SubBlock=4 --top nrx_mlse_viterbi_lemma nrx_mlse_viterbi_ref.sv nrx_mlse_viterbi_tree.sv nrx_mlse_viterbi_lemma.sv
s4_serial_exact2: read_slang -G Lemma=102 -G SubBlock=4 --top nrx_mlse_viterbi_lemma nrx_mlse_viterbi_ref.sv nrx_mlse_viterbi_tree.sv nrx_mlse_viterbi_lemma.sv
s4_serial_exact3: read_slang -G Lemma=103 -G SubBlock=4 --top nrx_mlse_viterbi_lemma nrx_mlse_viterbi_ref.sv nrx_mlse_viterbi_tree.sv nrx_mlse_viterbi_lemma.sv
s4_serial_exact4: read_slang -G Lemma=104 -G SubBlock=4 --top nrx_mlse_viterbi_lemma nrx_mlse_viterbi_ref.sv nrx_mlse_viterbi_tree.sv nrx_mlse_viterbi_lemma.sv
s4_serial_exact5: read_slang -G Lemma=105 -G SubBlock=4 --top nrx_mlse_viterbi_lemma nrx_mlse_viterbi_ref.sv nrx_mlse_viterbi_tree.sv nrx_mlse_viterbi_lemma.sv
s4_serial_exact6: read_slang -G Lemma=106 -G SubBlock=4 --top nrx_mlse_viterbi_lemma nrx_mlse_viterbi_ref.sv nrx_mlse_viterbi_tree.sv nrx_mlse_viterbi_lemma.sv
s4_serial_exact7: read_slang -G Lemma=107 -G SubBlock=4 --top nrx_mlse_viterbi_lemma nrx_mlse_viterbi_ref.sv nrx_mlse_viterbi_tree.sv nrx_mlse_viterbi_lemma.sv
s4_serial_exact8: read_slang -G Lemma=108 -G SubBlock=4 --top nrx_mlse_viterbi_lemma nrx_mlse_viterbi_ref.sv nrx_mlse_viterbi_tree.sv nrx_mlse_viterbi_lemma.sv
s4_serial_exact9: read_slang -G Lemma=109 -G SubBlock=4 --top nrx_mlse_viterbi_lemma nrx_mlse_viterbi_ref.sv nrx_mlse_viterbi_tree.sv nrx_mlse_viterbi_lemma.sv
s4_serial_exact10: read_slang -G Lemma=110 -G SubBlock=4 --top nrx_mlse_viterbi_lemma nrx_mlse_viterbi_ref.sv nrx_mlse_viterbi_tree.sv nrx_mlse_viterbi_lemma.sv
s4_serial_exact11: read_slang -G Lemma=111 -G SubBlock=4 --top nrx_mlse_viterbi_lemma nrx_mlse_viterbi_ref.sv nrx_mlse_viterbi_tree.sv nrx_mlse_viterbi_lemma.sv
s4_serial_cost0: read_slang -G Lemma=500 -G SubBlock=4 --top nrx_mlse_viterbi_lemma nrx_mlse_viterbi_ref.sv nrx_mlse_viterbi_tree.sv nrx_mlse_viterbi_lemma.sv
s4_serial_cost1: read_slang -G Lemma=501 -G SubBlock=4 --top nrx_mlse_viterbi_lemma nrx_mlse_viterbi_ref.sv nrx_mlse_viterbi_tree.sv nrx_mlse_viterbi_lemma.sv
s4_serial_cost2: read_slang -G Lemma=502 -G SubBlock=4 --top nrx_mlse_viterbi_lemma nrx_mlse_viterbi_ref.sv nrx_mlse_viterbi_tree.sv nrx_mlse_viterbi_lemma.sv
s4_serial_cost3: read_slang -G Lemma=503 -G SubBlock=4 --top nrx_mlse_viterbi_lemma nrx_mlse_viterbi_ref.sv nrx_mlse_viterbi_tree.sv nrx_mlse_viterbi_lemma.sv
s4_serial_cost4: read_slang -G Lemma=504 -G SubBlock=4 --top nrx_mlse_viterbi_lemma nrx_mlse_viterbi_ref.sv nrx_mlse_viterbi_tree.sv nrx_mlse_viterbi_lemma.sv
s4_serial_cost5: read_slang -G Lemma=505 -G SubBlock=4 --top nrx_mlse_viterbi_lemma nrx_mlse_viterbi_ref.sv nrx_mlse_viterbi_tree.sv nrx_mlse_viterbi_lemma.sv
s4_serial_cost6: read_slang -G Lemma=506 -G SubBlock=4 --top nrx_mlse_viterbi_lemma nrx_mlse_viterbi_ref.sv nrx_mlse_viterbi_tree.sv nrx_mlse_viterbi_lemma.sv
s4_serial_cost7: read_slang -G Lemma=507 -G SubBlock=4 --top nrx_mlse_viterbi_lemma nrx_mlse_viterbi_ref.sv nrx_mlse_viterbi_tree.sv nrx_mlse_viterbi_lemma.sv
s4_serial_cost8: read_slang -G Lemma=508 -G SubBlock=4 --top nrx_mlse_viterbi_lemma nrx_mlse_viterbi_ref.sv nrx_mlse_viterbi_tree.sv nrx_mlse_viterbi_lemma.sv
s4_serial_cost9: read_slang -G Lemma=509 -G SubBlock=4 --top nrx_mlse_viterbi_lemma nrx_mlse_viterbi_ref.sv nrx_mlse_viterbi_tree.sv nrx_mlse_viterbi_lemma.sv
s4_serial_cost10: read_slang -G Lemma=510 -G SubBlock=4 --top nrx_mlse_viterbi_lemma nrx_mlse_viterbi_ref.sv nrx_mlse_viterbi_tree.sv nrx_mlse_viterbi_lemma.sv
s4_serial_cost11: read_slang -G Lemma=511 -G SubBlock=4 --top nrx_mlse_viterbi_lemma nrx_mlse_viterbi_ref.sv nrx_mlse_viterbi_tree.sv nrx_mlse_viterbi_lemma.sv
s4_serial_final: read_slang -G Lemma=200 -G SubBlock=4 --top nrx_mlse_viterbi_lemma nrx_mlse_viterbi_ref.sv nrx_mlse_viterbi_tree.sv nrx_mlse_viterbi_lemma.sv
s4_serial_witness: read_slang -G Lemma=212 -G SubBlock=4 --top nrx_mlse_viterbi_lemma nrx_mlse_viterbi_ref.sv nrx_mlse_viterbi_tree.sv nrx_mlse_viterbi_lemma.sv
s4_warm_node1_0: read_slang -G Lemma=1016 -G SubBlock=4 --top nrx_mlse_viterbi_lemma nrx_mlse_viterbi_ref.sv nrx_mlse_viterbi_tree.sv nrx_mlse_viterbi_lemma.sv
s4_warm_node1_1: read_slang -G Lemma=1017 -G SubBlock=4 --top nrx_mlse_viterbi_lemma nrx_mlse_viterbi_ref.sv nrx_mlse_viterbi_tree.sv nrx_mlse_viterbi_lemma.sv
s4_warm_node2_0: read_slang -G Lemma=1032 -G SubBlock=4 --top nrx_mlse_viterbi_lemma nrx_mlse_viterbi_ref.sv nrx_mlse_viterbi_tree.sv nrx_mlse_viterbi_lemma.sv
s4_own_node1_0: read_slang -G Lemma=1116 -G SubBlock=4 --top nrx_mlse_viterbi_lemma nrx_mlse_viterbi_ref.sv nrx_mlse_viterbi_tree.sv nrx_mlse_viterbi_lemma.sv
s4_own_node1_1: read_slang -G Lemma=1117 -G SubBlock=4 --top nrx_mlse_viterbi_lemma nrx_mlse_viterbi_ref.sv nrx_mlse_viterbi_tree.sv nrx_mlse_viterbi_lemma.sv
s4_own_node2_0: read_slang -G Lemma=1132 -G SubBlock=4 --top nrx_mlse_viterbi_lemma nrx_mlse_viterbi_ref.sv nrx_mlse_viterbi_tree.sv nrx_mlse_viterbi_lemma.sv
s4_trace_node1_0: read_slang -G Lemma=1216 -G SubBlock=4 --top nrx_mlse_viterbi_lemma nrx_mlse_viterbi_ref.sv nrx_mlse_viterbi_tree.sv nrx_mlse_viterbi_lemma.sv
s4_trace_node1_1: read_slang -G Lemma=1217 -G SubBlock=4 --top nrx_mlse_viterbi_lemma nrx_mlse_viterbi_ref.sv nrx_mlse_viterbi_tree.sv nrx_mlse_viterbi_lemma.sv
s4_trace_node2_0: read_slang -G Lemma=1232 -G SubBlock=4 --top nrx_mlse_viterbi_lemma nrx_mlse_viterbi_ref.sv nrx_mlse_viterbi_tree.sv nrx_mlse_viterbi_lemma.sv
s4_warm_node_witness1_0: read_slang -G Lemma=2016 -G SubBlock=4 --top nrx_mlse_viterbi_lemma nrx_mlse_viterbi_ref.sv nrx_mlse_viterbi_tree.sv nrx_mlse_viterbi_lemma.sv
s4_warm_node_witness1_1: read_slang -G Lemma=2017 -G SubBlock=4 --top nrx_mlse_viterbi_lemma nrx_mlse_viterbi_ref.sv nrx_mlse_viterbi_tree.sv nrx_mlse_viterbi_lemma.sv
s4_warm_node_witness2_0: read_slang -G Lemma=2032 -G SubBlock=4 --top nrx_mlse_viterbi_lemma nrx_mlse_viterbi_ref.sv nrx_mlse_viterbi_tree.sv nrx_mlse_viterbi_lemma.sv
s4_own_node_witness1_0: read_slang -G Lemma=2116 -G SubBlock=4 --top nrx_mlse_viterbi_lemma nrx_mlse_viterbi_ref.sv nrx_mlse_viterbi_tree.sv nrx_mlse_viterbi_lemma.sv
s4_own_node_witness1_1: read_slang -G Lemma=2117 -G SubBlock=4 --top nrx_mlse_viterbi_lemma nrx_mlse_viterbi_ref.sv nrx_mlse_viterbi_tree.sv nrx_mlse_viterbi_lemma.sv
s4_own_node_witness2_0: read_slang -G Lemma=2132 -G SubBlock=4 --top nrx_mlse_viterbi_lemma nrx_mlse_viterbi_ref.sv nrx_mlse_viterbi_tree.sv nrx_mlse_viterbi_lemma.sv
s4_trace_node_witness1_0: read_slang -G Lemma=2216 -G SubBlock=4 --top nrx_mlse_viterbi_lemma nrx_mlse_viterbi_ref.sv nrx_mlse_viterbi_tree.sv nrx_mlse_viterbi_lemma.sv
s4_trace_node_witness1_1: read_slang -G Lemma=2217 -G SubBlock=4 --top nrx_mlse_viterbi_lemma nrx_mlse_viterbi_ref.sv nrx_mlse_viterbi_tree.sv nrx_mlse_viterbi_lemma.sv
s4_trace_node_witness2_0: read_slang -G Lemma=2232 -G SubBlock=4 --top nrx_mlse_viterbi_lemma nrx_mlse_viterbi_ref.sv nrx_mlse_viterbi_tree.sv nrx_mlse_viterbi_lemma.sv
s4_warm_node_min2_0: read_slang -G Lemma=3032 -G SubBlock=4 --top nrx_mlse_viterbi_lemma nrx_mlse_viterbi_ref.sv nrx_mlse_viterbi_tree.sv nrx_mlse_viterbi_lemma.sv
s4_own_node_min2_0: read_slang -G Lemma=3132 -G SubBlock=4 --top nrx_mlse_viterbi_lemma nrx_mlse_viterbi_ref.sv nrx_mlse_viterbi_tree.sv nrx_mlse_viterbi_lemma.sv
s4_trace_node_min2_0: read_slang -G Lemma=3232 -G SubBlock=4 --top nrx_mlse_viterbi_lemma nrx_mlse_viterbi_ref.sv nrx_mlse_viterbi_tree.sv nrx_mlse_viterbi_lemma.sv
s4_root_min: read_slang -G Lemma=4000 -G SubBlock=4 --top nrx_mlse_viterbi_lemma nrx_mlse_viterbi_ref.sv nrx_mlse_viterbi_tree.sv nrx_mlse_viterbi_lemma.sv
s4_alpha: read_slang -G Lemma=201 -G SubBlock=4 --top nrx_mlse_viterbi_lemma nrx_mlse_viterbi_ref.sv nrx_mlse_viterbi_tree.sv nrx_mlse_viterbi_lemma.sv
s4_own: read_slang -G Lemma=202 -G SubBlock=4 --top nrx_mlse_viterbi_lemma nrx_mlse_viterbi_ref.sv nrx_mlse_viterbi_tree.sv nrx_mlse_viterbi_lemma.sv
s4_beta: read_slang -G Lemma=203 -G SubBlock=4 --top nrx_mlse_viterbi_lemma nrx_mlse_viterbi_ref.sv nrx_mlse_viterbi_tree.sv nrx_mlse_viterbi_lemma.sv
s4_pair: read_slang -G Lemma=204 -G SubBlock=4 --top nrx_mlse_viterbi_lemma nrx_mlse_viterbi_ref.sv nrx_mlse_viterbi_tree.sv nrx_mlse_viterbi_lemma.sv
s4_regroup: read_slang -G Lemma=600 -G SubBlock=4 --top nrx_mlse_viterbi_lemma nrx_mlse_viterbi_ref.sv nrx_mlse_viterbi_tree.sv nrx_mlse_viterbi_lemma.sv
s4_part_bound: read_slang -G Lemma=601 -G SubBlock=4 --top nrx_mlse_viterbi_lemma nrx_mlse_viterbi_ref.sv nrx_mlse_viterbi_tree.sv nrx_mlse_viterbi_lemma.sv
s4_tree_cost: read_slang -G Lemma=205 -G SubBlock=4 --top nrx_mlse_viterbi_lemma nrx_mlse_viterbi_ref.sv nrx_mlse_viterbi_tree.sv nrx_mlse_viterbi_lemma.sv
s4_tree_tie: read_slang -G Lemma=213 -G SubBlock=4 --top nrx_mlse_viterbi_lemma nrx_mlse_viterbi_ref.sv nrx_mlse_viterbi_tree.sv nrx_mlse_viterbi_lemma.sv
s4_warm_witness: read_slang -G Lemma=208 -G SubBlock=4 --top nrx_mlse_viterbi_lemma nrx_mlse_viterbi_ref.sv nrx_mlse_viterbi_tree.sv nrx_mlse_viterbi_lemma.sv
s4_own_witness: read_slang -G Lemma=209 -G SubBlock=4 --top nrx_mlse_viterbi_lemma nrx_mlse_viterbi_ref.sv nrx_mlse_viterbi_tree.sv nrx_mlse_viterbi_lemma.sv
s4_trace_witness: read_slang -G Lemma=210 -G SubBlock=4 --top nrx_mlse_viterbi_lemma nrx_mlse_viterbi_ref.sv nrx_mlse_viterbi_tree.sv nrx_mlse_viterbi_lemma.sv
s4_pair_scan0: read_slang -G Lemma=400 -G SubBlock=4 --top nrx_mlse_viterbi_lemma nrx_mlse_viterbi_ref.sv nrx_mlse_viterbi_tree.sv nrx_mlse_viterbi_lemma.sv
s4_pair_scan1: read_slang -G Lemma=401 -G SubBlock=4 --top nrx_mlse_viterbi_lemma nrx_mlse_viterbi_ref.sv nrx_mlse_viterbi_tree.sv nrx_mlse_viterbi_lemma.sv
s4_pair_scan2: read_slang -G Lemma=402 -G SubBlock=4 --top nrx_mlse_viterbi_lemma nrx_mlse_viterbi_ref.sv nrx_mlse_viterbi_tree.sv nrx_mlse_viterbi_lemma.sv
s4_pair_scan3: read_slang -G Lemma=403 -G SubBlock=4 --top nrx_mlse_viterbi_lemma nrx_mlse_viterbi_ref.sv nrx_mlse_viterbi_tree.sv nrx_mlse_viterbi_lemma.sv
s4_pair_scan4: read_slang -G Lemma=404 -G SubBlock=4 --top nrx_mlse_viterbi_lemma nrx_mlse_viterbi_ref.sv nrx_mlse_viterbi_tree.sv nrx_mlse_viterbi_lemma.sv
s4_pair_scan5: read_slang -G Lemma=405 -G SubBlock=4 --top nrx_mlse_viterbi_lemma nrx_mlse_viterbi_ref.sv nrx_mlse_viterbi_tree.sv nrx_mlse_viterbi_lemma.sv
s4_pair_scan6: read_slang -G Lemma=406 -G SubBlock=4 --top nrx_mlse_viterbi_lemma nrx_mlse_viterbi_ref.sv nrx_mlse_viterbi_tree.sv nrx_mlse_viterbi_lemma.sv
s4_pair_scan7: read_slang -G Lemma=407 -G SubBlock=4 --top nrx_mlse_viterbi_lemma nrx_mlse_viterbi_ref.sv nrx_mlse_viterbi_tree.sv nrx_mlse_viterbi_lemma.sv
s4_pair_scan8: read_slang -G Lemma=408 -G SubBlock=4 --top nrx_mlse_viterbi_lemma nrx_mlse_viterbi_ref.sv nrx_mlse_viterbi_tree.sv nrx_mlse_viterbi_lemma.sv
s4_pair_scan9: read_slang -G Lemma=409 -G SubBlock=4 --top nrx_mlse_viterbi_lemma nrx_mlse_viterbi_ref.sv nrx_mlse_viterbi_tree.sv nrx_mlse_viterbi_lemma.sv
s4_pair_scan10: read_slang -G Lemma=410 -G SubBlock=4 --top nrx_mlse_viterbi_lemma nrx_mlse_viterbi_ref.sv nrx_mlse_viterbi_tree.sv nrx_mlse_viterbi_lemma.sv
s4_pair_scan11: read_slang -G Lemma=411 -G SubBlock=4 --top nrx_mlse_viterbi_lemma nrx_mlse_viterbi_ref.sv nrx_mlse_viterbi_tree.sv nrx_mlse_viterbi_lemma.sv
s4_pair_scan12: read_slang -G Lemma=412 -G SubBlock=4 --top nrx_mlse_viterbi_lemma nrx_mlse_viterbi_ref.sv nrx_mlse_viterbi_tree.sv nrx_mlse_viterbi_lemma.sv
s4_pair_scan13: read_slang -G Lemma=413 -G SubBlock=4 --top nrx_mlse_viterbi_lemma nrx_mlse_viterbi_ref.sv nrx_mlse_viterbi_tree.sv nrx_mlse_viterbi_lemma.sv
s4_pair_scan14: read_slang -G Lemma=414 -G SubBlock=4 --top nrx_mlse_viterbi_lemma nrx_mlse_viterbi_ref.sv nrx_mlse_viterbi_tree.sv nrx_mlse_viterbi_lemma.sv
s4_pair_scan15: read_slang -G Lemma=415 -G SubBlock=4 --top nrx_mlse_viterbi_lemma nrx_mlse_viterbi_ref.sv nrx_mlse_viterbi_tree.sv nrx_mlse_viterbi_lemma.sv
s4_pair_case0: read_slang -G Lemma=700 -G SubBlock=4 --top nrx_mlse_viterbi_lemma nrx_mlse_viterbi_ref.sv nrx_mlse_viterbi_tree.sv nrx_mlse_viterbi_lemma.sv
s4_pair_case1: read_slang -G Lemma=701 -G SubBlock=4 --top nrx_mlse_viterbi_lemma nrx_mlse_viterbi_ref.sv nrx_mlse_viterbi_tree.sv nrx_mlse_viterbi_lemma.sv
s4_pair_case2: read_slang -G Lemma=702 -G SubBlock=4 --top nrx_mlse_viterbi_lemma nrx_mlse_viterbi_ref.sv nrx_mlse_viterbi_tree.sv nrx_mlse_viterbi_lemma.sv
s4_pair_case3: read_slang -G Lemma=703 -G SubBlock=4 --top nrx_mlse_viterbi_lemma nrx_mlse_viterbi_ref.sv nrx_mlse_viterbi_tree.sv nrx_mlse_viterbi_lemma.sv
s4_pair_case4: read_slang -G Lemma=704 -G SubBlock=4 --top nrx_mlse_viterbi_lemma nrx_mlse_viterbi_ref.sv nrx_mlse_viterbi_tree.sv nrx_mlse_viterbi_lemma.sv
s4_pair_case5: read_slang -G Lemma=705 -G SubBlock=4 --top nrx_mlse_viterbi_lemma nrx_mlse_viterbi_ref.sv nrx_mlse_viterbi_tree.sv nrx_mlse_viterbi_lemma.sv
s4_pair_case6: read_slang -G Lemma=706 -G SubBlock=4 --top nrx_mlse_viterbi_lemma nrx_mlse_viterbi_ref.sv nrx_mlse_viterbi_tree.sv nrx_mlse_viterbi_lemma.sv
s4_pair_case7: read_slang -G Lemma=707 -G SubBlock=4 --top nrx_mlse_viterbi_lemma nrx_mlse_viterbi_ref.sv nrx_mlse_viterbi_tree.sv nrx_mlse_viterbi_lemma.sv
s4_pair_case8: read_slang -G Lemma=708 -G SubBlock=4 --top nrx_mlse_viterbi_lemma nrx_mlse_viterbi_ref.sv nrx_mlse_viterbi_tree.sv nrx_mlse_viterbi_lemma.sv
s4_pair_case9: read_slang -G Lemma=709 -G SubBlock=4 --top nrx_mlse_viterbi_lemma nrx_mlse_viterbi_ref.sv nrx_mlse_viterbi_tree.sv nrx_mlse_viterbi_lemma.sv
s4_pair_case10: read_slang -G Lemma=710 -G SubBlock=4 --top nrx_mlse_viterbi_lemma nrx_mlse_viterbi_ref.sv nrx_mlse_viterbi_tree.sv nrx_mlse_viterbi_lemma.sv
s4_pair_case11: read_slang -G Lemma=711 -G SubBlock=4 --top nrx_mlse_viterbi_lemma nrx_mlse_viterbi_ref.sv nrx_mlse_viterbi_tree.sv nrx_mlse_viterbi_lemma.sv
s4_pair_case12: read_slang -G Lemma=712 -G SubBlock=4 --top nrx_mlse_viterbi_lemma nrx_mlse_viterbi_ref.sv nrx_mlse_viterbi_tree.sv nrx_mlse_viterbi_lemma.sv
s4_pair_case13: read_slang -G Lemma=713 -G SubBlock=4 --top nrx_mlse_viterbi_lemma nrx_mlse_viterbi_ref.sv nrx_mlse_viterbi_tree.sv nrx_mlse_viterbi_lemma.sv
s4_pair_case14: read_slang -G Lemma=714 -G SubBlock=4 --top nrx_mlse_viterbi_lemma nrx_mlse_viterbi_ref.sv nrx_mlse_viterbi_tree.sv nrx_mlse_viterbi_lemma.sv
s4_pair_case15: read_slang -G Lemma=715 -G SubBlock=4 --top nrx_mlse_viterbi_lemma nrx_mlse_viterbi_ref.sv nrx_mlse_viterbi_tree.sv nrx_mlse_viterbi_lemma.sv
s4_pair_witness: read_slang -G Lemma=211 -G SubBlock=4 --top nrx_mlse_viterbi_lemma nrx_mlse_viterbi_ref.sv nrx_mlse_viterbi_tree.sv nrx_mlse_viterbi_lemma.sv
s4_tree_witness: read_slang -G Lemma=206 -G SubBlock=4 --top nrx_mlse_viterbi_lemma nrx_mlse_viterbi_ref.sv nrx_mlse_viterbi_tree.sv nrx_mlse_viterbi_lemma.sv
s4_decision: read_slang -G Lemma=207 -G SubBlock=4 --top nrx_mlse_viterbi_lemma nrx_mlse_viterbi_ref.sv nrx_mlse_viterbi_tree.sv nrx_mlse_viterbi_lemma.sv
s4_tie: read_slang -G Lemma=300 -G SubBlock=4 --top nrx_mlse_viterbi_lemma nrx_mlse_viterbi_ref.sv nrx_mlse_viterbi_tree.sv nrx_mlse_viterbi_lemma.sv
branch: prep -top nrx_mlse_viterbi_top
reach: prep -top nrx_mlse_viterbi_top
base: prep -top nrx_mlse_viterbi_top
step: prep -top nrx_mlse_viterbi_top
lemma: prep -top nrx_mlse_viterbi_lemma
select: flatten
select: cutpoint nrx_mlse_viterbi_lemma/w:pair
upper: flatten
upper: cutpoint nrx_mlse_viterbi_lemma/w:u_tree.g_level?1?.node*
roots: flatten
roots: cutpoint nrx_mlse_viterbi_lemma/w:node nrx_mlse_viterbi_lemma/w:arg nrx_mlse_viterbi_lemma/w:warm_arg nrx_mlse_viterbi_lemma/w:trace_arg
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
