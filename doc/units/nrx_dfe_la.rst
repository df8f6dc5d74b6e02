nrx_dfe_la
==========

The look-ahead DFE slices every slot of an equalized word against the
speculative thresholds of all four hypotheses for the previous symbol, and
resolves the chain of decisions through the word with a parallel-prefix tree.
It gives the tentative decisions in both builds and the final decisions in LL.
The slicing and flag rules are those of the architecture notes (Datapath
arithmetic).

Ports
-----

===========  ===  ======================  ====================================================
Port         Dir  Type                    Description
===========  ===  ======================  ====================================================
``clk_i``    in   logic                   word clock
``rst_ni``   in   logic                   datapath reset, active low
``y_i``      in   ``y_word_t``            equalized word, registered at edge 5
``table_i``  in   ``nrx_level_table_t``   only ``spec_threshold`` is used
``ctrl_i``   in   ``nrx_dfe_ctrl_t``      reliability margin
``dec_o``    out  ``dec_word_t``          symbols, flags and valid, registered at edge 7
===========  ===  ======================  ====================================================

Operation
---------

Under hypothesis h of the previous symbol, the decision of slot k is the
number of thresholds ``ST(h, m)`` that y(k) strictly exceeds, both signed and
compared exactly. Counting makes the rule hold for an unsorted table. The flag
under h is set when ``|y(k) - ST(h, m)| < margin`` for any m, with ``margin``
unsigned, so 0 never flags. Each slot thus gives a map from d(k-1) to d(k),
and a Sklansky prefix tree of log2(P) levels composes the maps of a word. The
seed (the symbol before slot 0) selects one entry of every prefix map, and the
flag of slot k is the one of hypothesis d(k-1).

====  ==========================================================================
Edge  Registered
====  ==========================================================================
6     speculative compare, flags per hypothesis, prefix levels 1 to 4
7     prefix levels 5 to log2(P), resolution by the seed, ``dec_o``
====  ==========================================================================

A word uses the table and margin held after its edge 5, so a table switch
takes effect on whole words. Both stages exist at every P, so the depth is two
edges in every configuration.

The seed of a word is d(P-1) of the last valid word since the datapath reset,
0 if none. An invalid word leaves the seed and comes out invalid two edges
later with undefined symbols and flags. ``rst_ni`` clears the seed and both
valid bits, and the maps, flags and symbols are not reset. The margin field is
in the register map (Block dfe).

Results
-------

``make formal-dfe_serial`` proves the unit equal to a serial DFE (valid bits,
seeds, symbols and flags) for any y, threshold table, margin, valid pattern
and reset after the first cycle, at P = 8 and 4, with the comparators split
into a slot lemma (verification notes, Formal proofs). The same comparison
runs as assertions in ``nrx_dfe_la_serial_chk`` in the unit testbench,
``make test TESTS='dfe_la_*'``, which runs at P = 128 with chains through all
128 slots, inputs at and beside every threshold, the target from -128 to 127,
unsorted levels, invalid words and a reset under traffic, and fails unless
every slot was resolved under every hypothesis and every seed used.
