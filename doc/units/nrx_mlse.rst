nrx_mlse
========

The MLSE gives the final decisions of the long-reach build. It is a 4-state
sliding-block Viterbi detector for the target 1+aD. The state of the trellis
is the previous symbol x(k-1) and every state reaches every state. The word is
cut into sub-blocks of ``CFG.sub_block`` slots (S, 16 in the product). Each
sub-block is decided inside a window of 3S slots: the previous S slots as
warm-up, its own S slots and the next S slots as traceback overlap. The window
of sub-block 0 takes its warm-up from the previous word and the window of the
last sub-block its traceback from the next word.

Every S-slot segment is reduced to a 4x4 min-plus transfer matrix by a tree of
matrix products, one level a cycle. The windows are then closed with boundary
vectors, the best path is read back from the arg-mins stored in the tree, and
every slot gets a path-metric margin from forward and backward metrics.

Ports
-----

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Type
     - Description
   * - ``clk_i``
     - in
     - logic
     - word clock
   * - ``rst_ni``
     - in
     - logic
     - datapath reset, active low
   * - ``y_i``
     - in
     - ``y_word_t``
     - equalized word, registered at edge 5
   * - ``table_i``
     - in
     - ``nrx_level_table_t``
     - level tables, of which only ``reference`` is used
   * - ``ctrl_i``
     - in
     - ``nrx_mlse_ctrl_t``
     - margin threshold
   * - ``dec_o``
     - out
     - ``dec_word_t``
     - symbols, flags and valid, registered at edge 15

Parameters
----------

.. list-table::
   :header-rows: 1

   * - Parameter
     - Description
   * - ``CFG``
     - configuration struct, of which ``par`` (P) and ``sub_block`` (S) are used
   * - ``y_word_t``
     - equalized word type
   * - ``dec_word_t``
     - decided word type

Elaboration stops unless S divides P, S is a power of two and S is at most
16. The bound of 16 keeps the tree within four levels and the window metrics
within 14 bits.

Branch metrics
--------------

Slot k of a word has the 16 branch metrics

``bm(k, i, j) = min(|y(k) - R(i, j)|, 255)``

where i is the previous symbol x(k-1), j is the symbol x(k), y(k) is the 8-bit
signed sample and ``R(i, j) = reference[i][j]`` is the 10-bit signed entry of
the level table. The difference is exact. All P slots of a word use the table
held on ``table_i`` after the word's edge 5, which is the table sampled with
the word at edge 6, so a word never mixes two tables. A slot of the warm-up or
traceback keeps the metrics of its own word, and so the table of its own word.

A word whose valid bit is low is taken as a word of zero samples, so its slots
have ``bm(k, i, j) = min(|R(i, j)|, 255)`` under the table held at its own
edge 6. This is how a window is closed next to a word that is missing,
including the words before the first valid word after a reset. Such a word
produces no decisions of its own.

Window metric
-------------

We number the slots of the window t = 0 to 3S-1. Slots 0 to S-1 are the
warm-up, S to 2S-1 the own sub-block and 2S to 3S-1 the traceback. A window
path is a start state x(-1) and symbols x(0) to x(3S-1), and its metric is

``M = sum over t of bm(t, x(t-1), x(t))``.

Both ends are free. The decisions of the sub-block are x(S) to x(2S-1) of a
path of least M, chosen by the tie order below. We call p = x(S-1) and
q = x(2S-1) the boundary pair of the window: p is the state entering the
sub-block (the last warm-up symbol) and q is the last symbol of the sub-block.

Tie order
---------

Every window path has a key, a list of S+1 symbols, and among the paths of
least M the one with the smallest key (lexicographic, lower symbol index
first) gives the decisions. The key lists the states x(t) in this order:

1. x(S-1), which is p,
2. x(2S-1), which is q,
3. the tree midpoints, root first and then level by level, left to right
   within a level.

A tree node spans the own slots S+u to S+v-1 (the root spans u = 0, v = S),
and its midpoint is the state x(S-1+(u+v)/2) between its two halves. Its two
children are the spans (u, (u+v)/2) and ((u+v)/2, v). Nodes of one slot have
no midpoint. For S = 4 the key is x(3), x(7), x(5), x(4), x(6).

The key covers all S own symbols, so the decisions are unique for every input.
The warm-up before p and the traceback after q are not in the key, because
they never change a decision.

A serial add-compare-select Viterbi over the window with register-exchange
survivors gives the same decisions when it applies the key at every
comparison. On equal metrics at state j of slot t the two candidate survivors
are compared by their keys restricted to the positions at or before t, and the
smaller one survives (the lower predecessor if they are still equal). The
same rule picks the final state among equal end metrics. Two survivors that
meet at one state share every future, so the order between them that the
restricted key gives is the order of every complete path through them.

Segment trees
-------------

Slot k of a segment has the leaf matrix ``B_k[i][j] = bm(k, i, j)``. The
min-plus product is ``(X*Y)[i][j] = min over m of X[i][m] + Y[m][j]`` and its
arg-min is the smallest m that reaches the minimum. Level l (1 to log2(S)) of
the tree forms the product of the two nodes of level l-1 below each node and
stores the arg-min of each of its 16 entries. The arg-min of a node is its
midpoint state for every pair of end states.

In the same levels a Sklansky network forms the prefix matrices
``Pre_k = B_0*...*B_k`` and the suffix matrices ``Suf_k = B_k*...*B_(S-1)``
for k = 0 to S-1. The aligned spans of the two networks are the tree nodes,
and the root is ``T = Pre_(S-1) = Suf_0``. Every entry is exact and at most
255S, which needs 12 bits for S = 16.

Boundary vectors and combine
----------------------------

With W the root of the warm-up segment, T that of the own segment and V that
of the traceback segment,

``alpha(p) = min over i of W[i][p]`` (column minima, start state free),
``beta(q) = min over j of V[q][j]`` (row minima, end state free).

The combine forms ``C(p, q) = alpha(p) + T[p][q] + beta(q)`` and takes the
pair of least C, lower p first and then lower q among equal values. The best
window metric is ``Mbest = C(p, q)`` of that pair.

Tree descent
------------

The descent starts with x(S-1) = p and x(2S-1) = q and goes down the tree from
the root. At each node it reads the stored arg-min at the states of the node's
two ends, which are known from the level above, and that is the state at its
midpoint. After log2(S) levels of selection every own symbol is known. Because
each arg-min is the smallest midpoint on a best path and the two halves of a
node are independent once its midpoint is fixed, this gives the path of
smallest key among the best paths through (p, q).

Margins and flags
-----------------

For own slot k (0 to S-1 in the segment) the forward and backward metrics are

``F(k, x) = min over p of alpha(p) + Pre_k[p][x]``,
``G(k, x) = min over q of Suf_(k+1)[x][q] + beta(q)`` for k < S-1, and
``G(S-1, x) = beta(x)``.

``F(k, x) + G(k, x)`` is the least window metric over the paths with
x(S+k) = x. The margin of slot k is

``margin(k) = min over x other than d(k) of (F(k, x) + G(k, x)) - Mbest``

where d(k) is the decision. d(k) lies on a best path, so the margin equals the
second smallest of the four sums minus the smallest, and it is 0 when two
symbols tie. The flag of slot k is set when ``margin(k) < ctrl_i.margin``,
with both taken as unsigned. A threshold of 0 never sets a flag.

Metric bound
------------

No branch metric exceeds 255. A segment entry sums S branch metrics and is at
most 255S = 4080 for S = 16, in 12 bits. Every window quantity (C, F + G,
Mbest and the margins) is the metric of a set of paths over 3S slots, or the
difference of two such metrics, so it lies in 0 to 765S = 12240, below
2^14 = 16384. The bound needs neither |a| < 1 nor any property of the
levels, because the saturation of the branch metric alone gives it. The
target covers -2 to 255/128 (A of 9 bits), so the references stay within 384
in magnitude and fit their 10 bits. No
metric is normalized and no sum wraps. Every module asserts the range of its
metrics.

Pipeline
--------

The edges are counted from the ADC input register of the word, as in the
architecture notes (section Words, slots and latency).

.. list-table::
   :header-rows: 1

   * - Edge
     - Registered
   * - 6
     - branch metrics of the P slots and the word's valid bit
   * - 7 to 10
     - tree, prefix and suffix levels 1 to 4, one a cycle
   * - 11
     - the same, one cycle later, while the next word reaches edge 10
   * - 12
     - alpha and beta of every sub-block
   * - 13
     - C(p, q), and F(k, x) and G(k, x) for every own slot
   * - 14
     - margins (saturated at 1023) and the best pair (p, q)
   * - 15
     - decisions from the tree descent, flags, valid

F and G are registered apart and summed at edge 14. There the margin of a
slot is taken from all twelve differences of its four sums at once, and the
ranks of the sums only select the difference of the second smallest and the
smallest. The best pair is found the same way from the 120 comparisons of the
16 values of C. A pair is taken when it is below every earlier pair and no
later pair is below it, which is the tie order of the combine.

For S below 16 the tree levels log2(S)+1 to 4 only pass the results on, so N
does not depend on P or S. ``ctrl_i.margin`` is read at edge 15. The valid bit
of ``dec_o`` is the word's valid bit from edge 6, and it does not wait for the
neighbouring words to be valid.

Reset
-----

``rst_ni`` clears the valid bits. The metric registers are not reset. They load
on every edge, also during reset, and a word with a low valid bit is taken as
zero samples, so a window next to the first valid word after a reset always
holds the zero-sample metrics of the word before it.

Registers
---------

.. list-table::
   :header-rows: 1

   * - Field
     - Bits
     - Reset
     - Read at
     - Description
   * - ``MARGIN.VALUE`` (``nrx_mlse_ctrl_t.margin``)
     - 10
     - 8
     - edge 15
     - A slot whose margin is below the value is flagged, y LSB.

Verification
------------

The unit testbench compares every decision with a serial add-compare-select
Viterbi written in the testbench, with register-exchange survivors and the tie
order above, and every flag with margins found by constrained serial passes
over each window (one pass per slot and symbol). It runs at P = 128 and at
``NRX_CFG_LR_P8``, and drives these cases:

- random samples with random 10-bit references, some words not valid,
- PAM4 words at a from -2 to 255/128 with noise,
- samples on a 16-LSB grid with the levels -96, -32, 32, 96 and a = 0.5, which
  gives many equal path metrics,
- two-slot error events whose samples lie midway between the two paths (an
  exact tie) or one LSB off it (a near tie), placed at sub-block and word
  boundaries,
- saturated words in which every branch metric is 255, so the best window
  metric reaches the bound of 765S,
- a reset under traffic and margin thresholds changed between words.

The testbench also instantiates the checker of the formal proof, so the proof
property runs there as concurrent SVA.

The proof (``make formal``, ``dv/formal/mlse_viterbi``) compares every
decision with the serial Viterbi over its window at P = 4 and P = 8 with
S = 2 and the full 8-bit branch metrics, for free samples, valid bits and all
16 references of every word (so the levels and the target are free as well).
One window against the serial Viterbi as a single solver run was left
undecided after 10 minutes even with the metrics cut to 1 bit, so the proof
is split in three layers:

- The ``_branch`` tasks prove that the unit's branch metrics equal the
  check's.
- The lemma tasks work on one window with free metrics and a free path, so
  they serve both sizes. A tree form of the window, written as the RTL
  computes it, is tied to the serial Viterbi by small steps. Slot by slot,
  every path costs at least the survivor of its end state, and on a tie its
  key is not below the survivor's. Every path costs at least the tree's best
  pair, with the same tie rule, and a path through the tree's decisions
  reaches that cost. A scan over the 16 pair sums shows that the pair
  selection always has a winner. From these the ``s2_decision`` task shows
  that the tree form decides as the serial Viterbi does.
- The ``_base`` tasks (from reset, depth 14) and the ``_step`` tasks (from
  any state, checked at step 12 of depth 13) assume both lemmas and prove
  that every valid decision of the unit equals the serial Viterbi's. A
  decision at step 12 reads only registers loaded from the inputs of those
  steps, so the two together cover every depth.

The ``_reach`` covers show a valid decision from reset with the lemmas
assumed, and the ``s2_tie`` cover a second best path with a different key,
so the tie order is exercised. The tree lemmas are written for S = 2, so the
sub-block of 4 of ``NRX_CFG_LR_P8`` is not proved. The unit's own range
assertions are not part of the proof. The Formal proofs section of the
verification notes gives the tasks, engines and results.
