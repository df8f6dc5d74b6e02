nrx_dfe_la
==========

The look-ahead DFE slices every slot of an equalized word against the
speculative thresholds of all four hypotheses for the previous symbol, and then
resolves the chain of decisions through the word with a parallel-prefix tree.
It gives the tentative decisions in both builds and the final decisions in LL.
The slicing and flag rules are those of the architecture notes (Datapath
arithmetic, Look-ahead DFE). This page adds what a bit-accurate model needs
beyond them.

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
     - level tables, of which only ``spec_threshold`` is used
   * - ``ctrl_i``
     - in
     - ``nrx_dfe_ctrl_t``
     - reliability margin
   * - ``dec_o``
     - out
     - ``dec_word_t``
     - symbols, flags and valid, registered at edge 7

Operation
---------

For each slot k and each hypothesis h of the previous symbol we compare y(k)
with the three speculative thresholds ST(h, m). The number of thresholds that
y(k) exceeds (strictly greater) is the decision under that hypothesis, so slot
k gives a map from d(k-1) to d(k) with four entries of two bits. We count the
exceeded thresholds rather than assume they are ordered, so the rule holds for
any table. Both operands are taken as signed (8 bits for y, 10 bits for ST) and
compared exactly.

The flag under hypothesis h is set when ``|y(k) - ST(h, m)| < margin`` for any
m, with the difference exact and ``margin`` unsigned. A margin of 0 never sets
a flag.

The maps of a word are composed by a Sklansky prefix tree in log2(P) levels,
which gives for every slot k the map from the symbol before slot 0 to d(k).
We chose Sklansky over Kogge-Stone because it has the same minimum depth with
about half the composition nodes (448 against 769 at P = 128). Its fan-out
doubles at every level, but a level is only a 4-to-1 multiplexer of two bits,
and the levels with fan-out above 8 fall in the second stage, which has most
of the cycle to spare. Brent-Kung would need 13 levels.

The symbol before slot 0 (the seed) selects one entry of every slot's prefix
map. The flag of slot k is its flag for the hypothesis d(k-1), where d(-1) is
the seed. The seed loop closes through one 4-to-1 selection of two bits, the
last slot's prefix map indexed by the seed.

Timing
------

.. list-table::
   :header-rows: 1

   * - Edge
     - Registered result
   * - 6
     - speculative compare, flags per hypothesis, prefix levels 1 to 4
   * - 7
     - prefix levels 5 to log2(P), resolution by the seed, ``dec_o``

The compare registers at edge 6, so a word uses the ``spec_threshold`` value
and the margin held after its edge 5 (the values on ``table_i`` and ``ctrl_i``
in the cycle before edge 6). A table switch in ``nrx_levels`` therefore takes
effect on whole words. At P of 16 or less every prefix level lies in the edge 6
stage and the edge 7 stage holds the resolution alone. Both stages exist at
every P, so the depth is two edges from ``y_i`` to ``dec_o`` in every
configuration.

Words and seeding
-----------------

The seed of a word is d(P-1) of the last valid word resolved since the
datapath reset, and 0 if there was none. A word with ``y_i.valid`` low leaves
the seed unchanged and comes out with ``dec_o.valid`` low two edges later. The
symbol and flag fields of a word whose valid bit is low are not defined, and a
model must not compare them.

Reset
-----

``rst_ni`` is the datapath reset. It clears the seed to symbol 0 and both valid
bits. The maps, flags and output symbols are datapath registers and are not
reset.

.. list-table::
   :header-rows: 1

   * - Register
     - Reset value
   * - seed (cross-word symbol)
     - 0
   * - edge 6 valid
     - 0
   * - ``dec_o.valid``
     - 0

Registers
---------

.. list-table::
   :header-rows: 1

   * - Field (``nrx_dfe_ctrl_t``)
     - Width
     - Reset
     - Access
     - Description
   * - ``margin``
     - 10
     - 0
     - read-write
     - reliability distance in y LSB, unsigned; a slot is flagged when y lies
       closer than this to any threshold of its chosen hypothesis

Verification
------------

The proof in ``dv/formal/dfe_serial`` compares the unit with a serial DFE
(``dv/common/nrx_dfe_serial_ref.sv``) on every input: any y, any 10-bit
threshold table, any margin, any valid pattern and resets at any cycle after
the first. The harness runs every word through the serial DFE under each of
the four seeds on the edge at which the unit takes it, keeps its own seed, and
asserts equal valid bits, seeds, symbols and flags. The edge 6 registers are
held to the four serial results, and the comparators are split off into a
slot lemma with tasks of its own. Every task passes by k-induction at P = 8
and P = 4 (depth 2, and depth 1 for the lemma). The Formal proofs section of
the verification notes gives the runtimes.

The same comparison runs in simulation as concurrent assertions in
``nrx_dfe_la_serial_chk``, which the unit testbench instantiates. The unit
testbench (``dfe_la_unit`` in the test list) runs at P = 128 against its own
serial DFE, with chains that ripple through all 128 slots, inputs at and next
to every threshold, the target from -128 to 127, unsorted levels, invalid
words and a datapath reset under traffic. It fails unless every slot has been
resolved under every hypothesis and every seed value has been used.
