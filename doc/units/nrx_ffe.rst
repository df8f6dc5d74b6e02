nrx_ffe
=======

The FFE equalizes every word of P corrected samples x into P equalized samples
y. Each slot is the exact sum of T products of an 8-bit sample and a 10-bit
coefficient, rounded and saturated to 8 bits. T and the pre-cursor count come
from the configuration (24 and 3 in LR, 12 and 3 in LL). The active bank feeds
every multiplier, the shadow bank takes writes from the registers or the
adaptation engine, and a swap copies the shadow bank into the active bank in
one edge. A preset load of the sequencer sets both banks to one preset of the
preset package at one edge.

Ports
-----

==================  ===  =========================================================
Port                Dir  Description
==================  ===  =========================================================
``clk_i``           in   word clock
``rst_ni``          in   asynchronous reset of the banks and status
``dp_rst_ni``       in   datapath reset, asserted and released at an edge
``x_i``             in   corrected word (``x_word_t``)
``y_o``             out  equalized word (``y_word_t``)
``bank_apb_i``      in   register writes and swap (``nrx_bank_req_t``)
``bank_adapt_i``    in   engine writes and swap (``nrx_bank_req_t``)
``adapt_owns_i``    in   the engine owns the shadow bank
``preset_i``        in   the sequencer's preset load (``nrx_preset_cmd_t``)
``stat_o``          out  both banks and the swap strobe (``nrx_ffe_stat_t``)
==================  ===  =========================================================

Arithmetic and pipeline
-----------------------

Tap t multiplies ``x(k + pre - t)``. Tap ``pre`` is the main cursor and tap
``pre-1`` the first pre-cursor.

.. code-block:: text

   y(k) = sat8((sum over t of c(t) * x(k + pre - t) + 128) >>> 8)

The sum is exact and k runs across word boundaries, so slot 0 uses the last
T-1-pre samples of the previous word and slot P-1 the first ``pre`` samples of
the next.

====  ==========================================================================
Edge  Registered
====  ==========================================================================
3     word n and the history (last T-1-pre samples of word n-1)
4     all products of word n with the active bank, group sums of three taps,
      the look-ahead samples of word n+1 taken directly from ``x_i``
5     group sums added, rounded and saturated, ``y_o`` of word n
====  ==========================================================================

The samples of edge 3 are held in one copy for each pair of output slots,
each copy holding only what its two slots read. The copies load the same
values and change no output bit. They bound the load of each sample register
and carry the ``keep`` attribute, because synthesis would join them otherwise.

``y_o.valid`` of word n is ``x_i.valid`` of word n three edges later. The
samples of an invalid word count as zeros for its neighbours, and so does the
history of the first word after a datapath reset. For the look-ahead, the
coefficients of the taps that read the next word are set to zero instead of
its samples. The products are the same, and the valid gate stays off the
samples, each of which loads the products of several slots.

Banks
-----

Both banks hold T signed coefficients with 1.0 = 256. The ``write`` and
``swap`` bits of a request are one-cycle strobes acted on at the next edge E.
An APB write completing at W is acted on at E = W+1.

- A write sets shadow tap ``tap`` to ``value`` at E. A tap of T or above is
  ignored.
- A swap loads the active bank from the shadow bank at E, including a write
  accepted at E.
- Word n uses the active bank as it stands after its edge 3, so every slot and
  tap of a word use one bank. After a swap at E the first word on the new bank
  is the one whose edge 3 is E.
- An APB swap and an engine swap on one edge make one swap, and
  ``stat_o.swapped`` pulses once, in the cycle after every edge that loaded
  the active bank.
- A preset load (``preset_i.load``) sets both banks to preset ``index`` at E,
  tap t taking ``nrx_preset_tap(CFG, index, t)``. It overrides a write and a
  swap of the same edge, which are lost, and counts as a swap for
  ``stat_o.swapped``. The sequencer loads only while every adaptation group is
  frozen.

The FFE keeps a copy of ``adapt_owns_i`` one edge old to judge APB writes by
the ownership the register block saw.

=============================  =========================  ============================  ==================
``adapt_owns_i`` before E-1    ``adapt_owns_i`` before E  APB write at E                Engine write at E
=============================  =========================  ============================  ==================
low                            low                        accepted                      ignored
low                            high                       accepted                      ignored
high                           low                        ignored                       ignored
high                           high                       ignored (refused at W)        accepted
=============================  =========================  ============================  ==================

The engine may write every tap below T, the main cursor and the first
pre-cursor included, because the gain group adapts them. At most one source
writes the shadow bank at an edge, and an accepted APB write is never lost
when ownership rises behind it. Swaps are not owned.

``rst_ni`` loads both banks with preset 0 (the main cursor at 96 and every
other tap at 0 in every configuration) and clears ``swapped`` and the
ownership copy. The datapath reset clears the
valid pipeline and keeps both banks, and writes and swaps are taken during it.
The registers are in the register map (Block ffe). Status entries at T and
above read 0.

Results
-------

``make test TESTS='ffe_unit*'`` runs LR and LL at P = 128 and
``NRX_CFG_LR_P8`` against a direct convolution with its own bank model, on
every output word and both banks every cycle, under invalid gaps, writes from
both sources with ownership changes, swaps from either and both sources on one
edge, preset loads of every preset (some on the edge of a write or a swap),
saturation and both resets. It fails if a counted case was never reached.

``make formal-ffe_no_mix`` proves at ``NRX_CFG_LL_P8``, with free words,
requests, preset loads, ownership and datapath reset, that both banks follow
the requests
and that every valid word equals the direct convolution with the one bank
active between its edges 3 and 4 (BMC depth 10, k-induction depth 6). The
harness merges its sample copies with the design's, which loses no reachable
behaviour because every copy loads the same input. The proof closes only while
the products are plain signed multiplications added in the order of the
direct convolution with the rounding half last. A second harness,
``ffe_no_mix_adapt``, takes ``nrx_adapt`` as the writer and also asserts that
every engine write is owned on both edges and names a tap below T (BMC depth
12, k-induction depth 6). The checker also runs as assertions in the unit and
engine testbenches.

Known limits
------------

- The FFE synthesized alone misses by endpoint timing, although its layout
  estimate meets and the same RTL meets inside both builds (synthesis notes,
  Results). Recoding the active bank as radix-4
  Booth digits on the swap met alone (+85.6 ps, 17% more area) but left
  ``make formal-ffe_no_mix`` undecided at its limit, and one sample copy per
  slot gave -164.8 ps, so neither was taken.
