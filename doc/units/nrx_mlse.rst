nrx_mlse
========

The MLSE gives the final decisions of the long-reach build. It is a 4-state
sliding-block Viterbi detector for the target 1+aD, whose state is the
previous symbol. The word is cut into sub-blocks of S = ``CFG.sub_block``
slots (16 in the product), and each sub-block is decided inside a window of 3S
slots: S slots of warm-up before it, its own S slots and S slots of traceback
after it, taken from the neighbouring words at the word's ends. Every S-slot
segment is reduced to a 4x4 min-plus transfer matrix by a tree, one level a
cycle. The windows are closed with boundary vectors, the best path is read
back from the arg-mins stored in the tree, and every slot gets a path-metric
margin from forward and backward metrics. Elaboration stops unless S divides
P, is a power of two and is at most 16.

Ports
-----

=============  ===  ======================  ================================================
Port           Dir  Type                    Description
=============  ===  ======================  ================================================
``clk_i``      in   logic                   word clock
``rst_ni``     in   logic                   datapath reset, active low
``y_i``        in   ``y_word_t``            equalized word, registered at edge 5
``table_i``    in   ``nrx_level_table_t``   only ``reference`` is used
``ctrl_i``     in   ``nrx_mlse_ctrl_t``     margin threshold, read at edge 15
``dec_o``      out  ``dec_word_t``          symbols, flags and valid, registered at edge 15
=============  ===  ======================  ================================================

Metrics
-------

.. code-block:: text

   bm(k, i, j) = min(|y(k) - reference[i][j]|, 255)        i = x(k-1), j = x(k)

with the difference exact. A word uses the table sampled with it at edge 6,
and warm-up and traceback slots keep the metrics of their own word. An invalid
word counts as zero samples, ``bm = min(|reference[i][j]|, 255)`` under its own
table, and produces no decisions.

Slots of the window are t = 0 to 3S-1, and a path is a start state x(-1) and
symbols x(0) to x(3S-1) with metric M = sum of bm(t, x(t-1), x(t)). Both ends
are free. The decisions are x(S) to x(2S-1) of a path of least M chosen by the
tie order. The boundary pair is p = x(S-1) and q = x(2S-1).

A branch metric is at most 255, a segment entry at most 255S (12 bits at
S = 16), and every window quantity (C, F + G, Mbest, margins) lies in 0 to
765S = 12240, below 2^14, from the saturation alone. Nothing is normalized and
no sum wraps. Every module asserts the range of its metrics.

Tie order
---------

Among the paths of least M the one with the smallest key (lexicographic, lower
symbol first) gives the decisions. The key is x(S-1) = p, then x(2S-1) = q,
then the tree midpoints, root first and level by level, left to right. A node
spans own slots S+u to S+v-1 (the root u = 0, v = S), its midpoint is
x(S-1+(u+v)/2), and its children span (u, (u+v)/2) and ((u+v)/2, v). For S = 4
the key is x(3), x(7), x(5), x(4), x(6). The key covers every own symbol, so
the decisions are unique.

A serial add-compare-select Viterbi with register-exchange survivors gives the
same decisions when, on equal metrics at a state, it keeps the survivor whose
key restricted to the positions up to t is smaller (the lower predecessor if
still equal), and picks the final state the same way.

Trees and combine
-----------------

The leaf matrix of slot k is ``B_k[i][j] = bm(k, i, j)``, the product is
``(X*Y)[i][j] = min over m of X[i][m] + Y[m][j]`` and its arg-min is the
smallest m reaching the minimum. Each tree level stores the arg-min of its 16
entries, which is the node's midpoint for every pair of end states. In the
same levels a Sklansky network forms ``Pre_k = B_0*...*B_k`` and
``Suf_k = B_k*...*B_(S-1)``, and the root is T = Pre_(S-1) = Suf_0. With W the
root of the warm-up segment and V that of the traceback:

.. code-block:: text

   alpha(p) = min over i of W[i][p]
   beta(q)  = min over j of V[q][j]
   C(p, q)  = alpha(p) + T[p][q] + beta(q)

The pair of least C is taken, lower p first and then lower q, and
Mbest = C(p, q). The descent starts from p and q and reads the stored arg-min
of each node at its known end states, level by level, which gives the path of
smallest key through (p, q).

Margins
-------

For own slot k:

.. code-block:: text

   F(k, x) = min over p of alpha(p) + Pre_k[p][x]
   G(k, x) = min over q of Suf_(k+1)[x][q] + beta(q)   for k < S-1
   G(S-1, x) = beta(x)
   margin(k) = min over x other than d(k) of (F(k, x) + G(k, x)) - Mbest

The margin is 0 when two symbols tie. The flag is set when
``margin(k) < ctrl_i.margin``, both unsigned, so 0 never flags.

Pipeline
--------

=======  =========================================================================
Edge     Registered
=======  =========================================================================
6        branch metrics and the word's valid bit
7 to 10  tree, prefix and suffix levels 1 to 4
11       the same one cycle later, while the next word reaches edge 10
12       alpha and beta of every sub-block
13       C(p, q), F(k, x) and G(k, x)
14       margins (saturated at 1023) and the best pair, from all pairwise
         differences and comparisons at once
15       decisions from the descent, flags, valid
=======  =========================================================================

For S below 16 the upper levels pass the results on, so N does not depend on
P or S. The valid bit of ``dec_o`` is the word's own and does not wait for its
neighbours. ``rst_ni`` clears the valid bits. The metric registers are not
reset and load on every edge. The threshold is ``mlse.MARGIN.VALUE`` (reset 8)
in the register map.

Results
-------

``make test TESTS='mlse_*'`` compares every decision with a serial Viterbi
with register-exchange survivors and the tie order, and every flag with
margins from constrained serial passes over each window, at P = 128 and
``NRX_CFG_LR_P8``. It drives random samples and references with invalid words,
PAM4 at a from -2 to 255/128 with noise, a 16-LSB grid at a = 0.5 with many
equal metrics, exact and near two-slot ties at sub-block and word boundaries,
saturated words reaching 765S, a reset under traffic and thresholds changed
between words. The proof's checker also runs there as assertions.

``make formal-mlse_viterbi`` compares every decision with the serial Viterbi at
P = 4 and 8 with S = 2 and at P = 8 with S = 4, with full 8-bit metrics and
free samples, valid bits and references. A single solver run was out of reach,
so the proof has three layers: the ``_branch`` tasks prove the branch metrics,
lemma tasks on one window tie a tree form of the RTL to the serial Viterbi step
by step (``s2_decision`` and ``s4_decision`` conclude), and the ``_base`` (from
reset, depth 14) and ``_step`` (any state, step 12 of 13) tasks prove every
valid decision equal with the lemmas assumed. The ``_reach`` and ``_tie``
covers show a decision and a tie of different keys. The results are in the
verification notes (Formal proofs).
