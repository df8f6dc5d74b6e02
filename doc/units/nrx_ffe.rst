nrx_ffe
=======

The FFE equalizes every word of P corrected samples x into P equalized
samples y. Each output slot is the exact sum of T products of an 8-bit sample
and a 10-bit coefficient, rounded and saturated to 8 bits. T and the
pre-cursor count come from the configuration (24 and 3 in LR, 12 and 3 in LL).
Two coefficient banks hold the taps. The active bank feeds every multiplier,
and the shadow bank takes writes from the registers or from the adaptation
engine. A swap copies the shadow bank into the active bank in one edge.

Arithmetic
----------

Tap t (0 to T-1) multiplies the sample ``x(k + pre - t)``, where ``pre`` is the
pre-cursor count. Tap ``pre`` is the main cursor, tap ``pre-1`` is the first
pre-cursor tap and taps above ``pre`` are post-cursor taps. For every slot k of
the stream

``y(k) = sat8((sum over t of c(t) * x(k + pre - t) + 128) >>> 8)``

The sum is exact (22 bits are enough for 24 taps), ``>>>`` is an arithmetic
shift, and ``sat8`` clamps to -128 and 127. The index k runs across word
boundaries, so slot 0 of word n uses the last T-1-pre samples of word n-1 and
slot P-1 uses the first ``pre`` samples of word n+1.

Pipeline
--------

We number the edges of a word as in the architecture document, edge 3 being
the first edge at which the word is registered inside the FFE.

.. list-table::
   :header-rows: 1

   * - Edge
     - Registered
   * - 3
     - word n, and the history (the last T-1-pre samples of word n-1)
   * - 4
     - all products of word n with the active bank, and the first half of the
       adder tree (group sums of three taps per slot, taps 0 to 2, 3 to 5 and
       so on)
   * - 5
     - the group sums added, rounded and saturated, ``y_o`` of word n

The samples of edge 3 are held in one copy for each pair of output slots. The
copy of slots 2g and 2g+1 holds the samples that these two slots read,
``x(2g - post)`` to ``x(2g + 1 + pre)`` with post = T-1-pre, less the
look-ahead. Every copy loads the same values, so the copies change no output
bit. They bound the load of each sample register, and of the radix-4 selects
that synthesis forms from it, to the products of two slots. The copies carry
the ``keep`` attribute, because synthesis joins equal registers otherwise.

The first ``pre`` samples of word n+1 are taken directly from ``x_i`` at
edge 4, so word n leaves one cycle after word n+1 has arrived. The latency from
``x_i`` to ``y_o`` is three edges for every configuration. With three
pre-cursor taps, as in both builds, the look-ahead samples fall in group 0
only, which keeps their late path through a tree of three products.

Valid words
-----------

``y_o.valid`` of word n equals ``x_i.valid`` of word n, three edges later. The
samples of a word whose valid bit is low are taken as zeros by the slots of its
neighbours. The history is also zero for the first word after a datapath
reset. The samples of an invalid output word are undefined.

Coefficient banks
-----------------

Both banks hold T signed 10-bit coefficients with 1.0 = 256. A request
(``nrx_bank_req_t``) arrives from the registers on ``bank_apb_i`` and from the
adaptation engine on ``bank_adapt_i``. Its ``write`` and ``swap`` bits are
one-cycle strobes, and the FFE acts on them at the next edge (E below). The
registers register their strobes, so for an APB write completing at edge W the
FFE acts at E = W+1.

* A write sets shadow tap ``tap`` to ``value`` at E. A write to a tap of T or
  above is ignored.
* A swap loads every tap of the active bank from the shadow bank at E. A write
  accepted at the same edge is included in the copy.
* Word n is equalized with the active bank as it stands after its edge 3. Its
  products are registered at edge 4 from that one value, so every slot and
  every tap of a word use one bank. After a swap at E, the word whose edge 3
  is E is the first word equalized with the new bank.
* An APB swap and an adaptation swap at the same edge make one swap.
* ``stat_o.swapped`` is high for the cycle after every edge that loaded the
  active bank. Two swap strobes on one edge give one pulse.

Ownership
---------

The adaptation engine owns the shadow bank while ``adapt_owns_i`` is high.
The register block judges an APB write by the ownership before its
completing edge W, and the write reaches the FFE at E = W+1, so the FFE keeps
a copy of ``adapt_owns_i`` one edge old and judges APB writes by it. An
adaptation write at E is accepted only when ``adapt_owns_i`` was high both
before E and before E-1.

.. list-table::
   :header-rows: 1

   * - ``adapt_owns_i`` before E-1
     - ``adapt_owns_i`` before E
     - APB write at E
     - Adaptation write at E
   * - low
     - low
     - accepted
     - ignored
   * - low
     - high
     - accepted
     - ignored
   * - high
     - low
     - ignored
     - ignored
   * - high
     - high
     - ignored (the registers ended it with PSLVERR)
     - accepted, except to the main cursor and the first pre-cursor tap

So at most one source writes the shadow bank at an edge, and an APB write that
the registers accepted is never lost when ownership rises behind it. The
adaptation engine waits four edges after taking ownership before it writes,
and stops writing when ownership falls, so neither ignored case drops a write
in the lane.

The main cursor and the first pre-cursor tap are never adapted, because the
levels carry the gain and the clock recovery alone sets h(-1), so an
adaptation write to tap ``pre`` or ``pre-1`` is ignored. Swaps are not owned.
A swap from either source is taken at any time.

Reset
-----

``rst_ni`` loads both banks with the main cursor at 256 and every other tap at
0, and clears ``stat_o.swapped`` and the ownership copy. The datapath reset
``dp_rst_ni`` clears the valid pipeline and keeps both banks. Bank writes and swaps are taken during a
datapath reset.

Ports
-----

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Description
   * - ``clk_i``
     - in
     - word clock
   * - ``rst_ni``
     - in
     - asynchronous reset of the banks and status
   * - ``dp_rst_ni``
     - in
     - datapath reset, asserted and released at an edge
   * - ``x_i``
     - in
     - corrected word (``x_word_t``)
   * - ``y_o``
     - out
     - equalized word (``y_word_t``)
   * - ``bank_apb_i``
     - in
     - register writes and swap
   * - ``bank_adapt_i``
     - in
     - adaptation writes and swap
   * - ``adapt_owns_i``
     - in
     - the adaptation engine owns the shadow bank
   * - ``stat_o``
     - out
     - both banks and the swap strobe (``nrx_ffe_stat_t``)

Registers
---------

The register block builds these fields on ``nrx_ffe_ctrl_t`` and
``nrx_ffe_stat_t``. Entries of the status arrays at index T and above read
as zero.

.. list-table::
   :header-rows: 1

   * - Field
     - Access
     - Description
   * - ``FFE_COEF.TAP``, ``FFE_COEF.VALUE``
     - W
     - one write strobes ``bank.write`` with ``bank.tap`` and ``bank.value``,
       and ends with PSLVERR while ``ffe_owned_i`` is high
   * - ``FFE_SWAP.SWAP``
     - W
     - writing 1 strobes ``bank.swap``
   * - ``FFE_SHADOW[t]``
     - R
     - shadow tap t (``stat.shadow``)
   * - ``FFE_ACTIVE[t]``
     - R
     - active tap t (``stat.active``)

The swap count is kept with the other event counters from ``stat.swapped``.

Verification
------------

The unit testbench (``make test``, tests ``ffe_unit`` and
``ffe_unit_random_init``) runs the long-reach and low-latency configurations
at P=128 and ``NRX_CFG_LR_P8`` side by side. Its reference is a direct
convolution of the slot stream written in the testbench, with its own model of
both banks. It checks every output word and both banks on every cycle, under
random words with invalid gaps, random writes from both sources with ownership
changes, swaps from either source and from both on one edge, saturation
corners, a datapath reset and a port reset in mid-traffic. The run fails if a
counted case (a swap under traffic, a same-edge swap, each kind of refused
write, saturation at both limits) was never reached.

The proof ``ffe_no_mix`` (``make formal``) runs at ``NRX_CFG_LL_P8`` with free
words, bank requests, ownership and datapath reset. Its checker keeps the two
banks from the requests alone and asserts on every edge that both banks match,
and that every valid output word equals the direct convolution of that word
and its neighbours with the one bank active between the word's edges 3 and 4.
Bounded model checking runs to depth 10 and k-induction at depth 6 proves the
properties for every depth. The proof merges the checker's copies of the
sample registers with every copy of the design's, so that the solver sees the
products as shared terms. All copies load the same input on every edge and
none is read before the first edge after reset, so no reachable behaviour is
lost. The same checker runs as concurrent assertions in the unit testbench.

The proof decides within its time bound only while the design keeps the
products as plain signed multiplications of the merged sample registers and
the active bank, and adds the group sums in the order of the direct
convolution, with the rounding half last. With the half added first, the
bounded check of the three-tap groups had no result after 20 minutes. A
radix-4 carry-save form of the products is out of reach too: the solver took
83 s to prove one such product equal to the plain product, and had no result
for a sum of two after 5 minutes.

A second harness of the same proof (``ffe_no_mix_adapt``) replaces the free
adaptation requests and ownership with ``nrx_adapt`` at ``NRX_CFG_LL_P8``,
whose x word is the FFE's and whose other inputs, the register writes and
swaps included, are free. Besides the checker's properties it asserts that
every write the engine presents is owned on both edges the FFE looks at and
never names a held tap. Bounded model checking runs to depth 12 and
k-induction at depth 6. The unit testbench of the engine runs the checker in
its closed loop as well.
