nrx_mon
=======

The monitor watches the lane without touching it. It checks the PCS bits
against a PRBS of programmable polynomial, keeps the nine saturating event and
error counters, builds per-level histograms of the equalized samples in a RAM,
sums signal and error power for an SNR estimate, and counts where a reference
slicer at a programmable offset disagrees with the tentative decisions.
Nothing in it feeds back into the datapath.

Ports
-----

=============  ===  ======================  ============================================================
Port           Dir  Type                    Description
=============  ===  ======================  ============================================================
``clk_i``      in   logic                   word clock
``rst_ni``     in   logic                   synchronized port reset, active low
``dp_rst_ni``  in   logic                   datapath reset, active low
``y_i``        in   ``y_word_t``            equalized word, registered at edge 5
``dec_i``      in   ``dec_word_t``          tentative decisions, registered at edge 7
``table_i``    in   ``nrx_level_table_t``   ``spec_threshold`` and ``reference`` are used
``pcs_i``      in   ``pcs_word_t``          PCS word as registered at edge N+1
``event_i``    in   ``nrx_event_t``         clips, swap, wrap, slip and flags presented before the edge
``ctrl_i``     in   ``nrx_mon_ctrl_t``      register fields
``access_i``   in   ``nrx_mon_access_t``    counter and histogram access strobes
``stat_o``     out  ``nrx_mon_stat_t``      counts, snapshots, PRBS state, bin data, SNR sums
=============  ===  ======================  ============================================================

Pipeline
--------

y is delayed two edges to meet its decisions after edge 7, and the level table
is registered at edge 6 with y and delayed once more, so a word uses the table
it was sliced with. The previous decision of slot 0 is that of the last valid
word since the datapath reset, 0 if none, as in the DFE. A word is valid when
``dec_i.valid`` is set, and an invalid word changes nothing.

====  ==============================  =============================  ==============================
Edge  Eye                             SNR                            Histogram
====  ==============================  =============================  ==============================
6     y and table                     y and table                    y
7     delayed, ``ST + offset``        delayed                        delayed
8     disagreement of every slot      y(k) and e(k) of every slot    bin address of one slot
9     disagreements counted           squares, sums of four slots    RAM read
10    added to the ``EYE`` counter    word sums                      RAM write of the bin plus one
11                                    added to the window sums
====  ==============================  =============================  ==============================

PRBS checker
------------

The 2P bits of a PCS word form one serial stream in time order: bit j of a
word is ``data[j ^ 1]`` (slot 0 first, ``data[2m+1]`` ahead of ``data[2m]``).
The stream runs on from one valid word to the next, and invalid words are not
part of it. With ``prbs_invert`` every received bit is inverted first, giving
r(j). ``prbs_poly`` has bit e-1 set for every nonzero exponent e up to 31, and
the expected stream obeys ``b(j) = XOR over e of b(j-e)``. Any value is legal.

=======  ==========================  ==============  ==================================
Pattern  Polynomial                  ``prbs_poly``   ``prbs_invert``
=======  ==========================  ==============  ==================================
PRBS7    x^7 + x^6 + 1               ``0x00000060``  0
PRBS9    x^9 + x^5 + 1               ``0x00000110``  0
PRBS11   x^11 + x^9 + 1              ``0x00000500``  0
PRBS13   x^13 + x^12 + x^2 + x + 1   ``0x00001803``  0
PRBS15   x^15 + x^14 + 1             ``0x00006000``  0
PRBS23   x^23 + x^18 + 1             ``0x00420000``  1 for the inverted ITU pattern
PRBS31   x^31 + x^28 + 1             ``0x48000000``  1 for the inverted ITU pattern
=======  ==========================  ==============  ==================================

The state is the last 31 bits, s(i) = b(t-1-i). The checker holds the 2P parity
masks of the word's bits and the 31 of the next state, and builds them again
whenever ``prbs_poly`` differs from the value they were built with. A build
that starts at edge K runs over K+1 to K+2P, ``prbs_building`` is high after K
to K+2P-1, and a new value restarts it. The port reset starts a build for a
polynomial of 0.

A valid word is checked at edge C = N+2 with ``err(j) = r(j) XOR x(j)`` and is
clean when every err(j) is 0. The checker is held, unlocked with its 8-bit run
counter at 0, at every edge with ``prbs_enable`` 0, with ``prbs_building``
high before it, or that starts a build. Loading the state from the received
bits sets s(i) = r(2P-1-i) for i < 2P and keeps the older bits above. At C, in
this order:

#. held: the word is not checked and the state loads from the received bits,
#. ``pcs_i.slip`` set: not checked, unlocked, counter 0, state from the
   received bits,
#. unlocked: state from the received bits. A clean word adds one to the
   counter and at ``lock_words`` (0 taken as 1) the checker locks and the
   counter returns to 0. An unclean word clears the counter. Nothing is
   counted.
#. locked: the state loads from the expected bits and the errors are counted.

The error count of the word checked at C is known at C+2. If it was checked
locked with at least ``unlock_errors`` (0 taken as 1) bit errors, the checker
unlocks at C+2, after and over the step of the word checked at C+2, whose
errors and those of the word at C+1 are still counted. ``prbs_lost`` is high
for one cycle after an edge that took the checker from locked to unlocked for
any reason but a reset, a held edge included. A locked checker counts a single
bit error once, as one bit, one symbol and one word.

Counters
--------

Nine 32-bit counters saturate at 0xFFFFFFFF, each adding one increment an edge.

=====  ============  ==========================================================
Index  Counter       Increment added at edge E
=====  ============  ==========================================================
0      ``BIT_ERR``   err bits of the word checked at E-3 (locked only)
1      ``SYM_ERR``   slots with an err bit, same word
2      ``WORD_ERR``  1 if the same word had an err bit
3      ``SLIP``      ``event_i.slip`` presented before E
4      ``FLAG``      ``event_i.flag`` presented before E
5      ``CLIP``      ``event_i.clip`` presented before E
6      ``SWAP``      ``event_i.swap`` presented before E
7      ``WRAP``      ``event_i.wrap`` presented before E
8      ``EYE``       disagreements of the word sampled at E-2
=====  ============  ==========================================================

At every edge, with v the count before the edge and i its increment, the count
becomes i on ``access_i.clear`` or ``read_clear[c]`` and
``min(v + i, 0xFFFFFFFF)`` otherwise, and the snapshot becomes v on
``capture`` and holds otherwise. ``saturated[c]`` is set while the count is
0xFFFFFFFF, and ``saturate_event`` is high for one cycle after an edge at which
a counter reached it from below. Clips, slips and flags clear as soon as the
datapath reset asserts (after edge R0), while a wrap registered at R0 and the
bank swap still count.

Histograms
----------

Each valid word gives one sample, slot ``hist_slot`` modulo P, to the bin
``64 * d + ((y + 128) >> 2)`` of its decision d, so each level has 64 bins of
4 LSB. Bins hold 24-bit counts saturating at 0xFFFFFF, in one
``nrx_ram_1r1w``. ``hist_enable`` and ``hist_slot`` are sampled at edge 8. A
sample reads its bin at edge 9 and writes it at edge 10, and the wrapper's
forwarding lets consecutive words hit the same bin. The read port belongs to
the samples and APB, and APB wins.

The registers drive ``hist_read`` and ``hist_addr`` in the setup cycle of a
read, which ends with edge S. The RAM reads the bin at S and ``hist_data``
carries it in the next cycle only. The sample whose RAM read falls at S is
skipped, and a sample that writes at S is in the value read.

``hist_clear`` sampled at K writes 0 to bin b at K+1+b. ``hist_busy`` is high
after K to after K+256, and a new clear restarts from bin 0. Samples whose
write falls in K+1 to K+256 are dropped, and reads whose RAM read falls in K+1
to K+256 return 0.
The port reset starts a clear, and the RAM is not reset otherwise.

SNR sums
--------

For every slot of every valid word, ``e(k) = y(k) - reference[d(k-1)][d(k)]``
exact and ``es(k)`` is e saturated to 8 bits. ``signal_power`` sums y(k)^2 and
``error_power`` es(k)^2, each 48 bits saturating. ``snr_start`` sampled at K
clears both sums and ``snr_done``, takes 2^W words from ``snr_window``
(W = 0 to 31) and sets ``snr_running``. The window holds the first 2^W valid
words whose edge 11 is K+1 or later. At the edge that adds the last,
``snr_running`` falls and ``snr_done`` rises, and the sums hold. A start during
a window begins a new one.

Eye margin
----------

``ref(k)`` is the number of m in 0 to 2 with
``y(k) > spec_threshold[d(k-1)][m] + eye_offset``, exact in 11 bits and without
saturation, with ``eye_offset`` signed and sampled at edge 7. A slot disagrees
when ref(k) differs from d(k), and the count of a valid word (0 to P) goes to
``EYE``. At offset 0 a word never disagrees.

Register timing
---------------

=================  ==========================
Field              Sampled at
=================  ==========================
``prbs_enable``    C
``prbs_invert``    C
``lock_words``     C
``unlock_errors``  C+2
``prbs_poly``      every edge
``hist_enable``    8
``hist_slot``      8
``hist_clear``     every edge
``snr_window``     with ``snr_start``
``snr_start``      every edge
``eye_offset``     7
=================  ==========================

Resets
------

=================================  ============================  =======================================
State                              Port reset                    Datapath reset alone
=================================  ============================  =======================================
counters and snapshots             0                             kept, APB access goes on
increments and samples in flight   dropped                       dropped
PRBS lock, run counter, state      unlocked, 0, 0                unlocked, 0, 0, no ``prbs_lost``
PRBS masks                         a build starts                kept
carried decision                   0                             0
histogram RAM                      cleared by the reset's clear  kept
SNR sums, length, count, flags     0                             kept, a running window counts the valid
                                                                 words after the release
``prbs_lost``, ``saturate_event``  0                             ``prbs_lost`` 0
=================================  ============================  =======================================

The datapath reset clears its registers as soon as it asserts, just after
edge W+1 of the write, so every increment, sample or sum that would be added
at W+2 or later is dropped. ``hist_clear`` and ``snr_start`` act as usual
during it.

RAM wrapper
-----------

``nrx_ram_1r1w`` is the only RAM of the lane and the only module that names a
PDK macro. A read at edge E returns the word after every write up to and
including E, so a read and a write of one address on one edge return the
written data. ``read_data_o`` is defined only in the cycle after a read, and
the contents are not reset. An array above 4,096 bits is placed in the ASAP7
register-file macro (128 words of 64 bits, entries packed and written through
the bit mask) with the forwarding beside it, and a smaller one in flip-flops.
The histogram store (256 x 24) takes one macro, two entries a word.

Results
-------

The unit testbench compares every status output after every edge with a model
built from this note, at P = 4, 8 and 128.

======================================================  ===============================================  ==============================
Check                                                   Make target                                      Result
======================================================  ===============================================  ==============================
every pattern, injected errors, slips, new polynomial   ``make test TESTS='mon_prbs*'``                  pass at P = 4, 8, 128
bins under traffic, skipped samples, clear, saturation  ``make test TESTS='mon_hist*'``                  pass at P = 8, 128
no disagreement at offset 0 (a = 0.5), rising counts    ``make test TESTS='mon_eye*'``                   pass at P = 8, 128
sums at 2, 5, 10 LSB noise, restart, saturation         ``make test TESTS='mon_snr*'``                   pass at P = 8, 128
read-to-clear, capture and clear with increments        ``make test TESTS='mon_count'``                  pass
both resets under traffic, access on the next edge      ``make test TESTS='mon_resets'``                 pass
random, and once from a random start state              ``make test TESTS='mon_random*'``                pass at P = 4, 8, 128
RAM forwarding, macro and flip-flops                    ``make test TESTS='ram_unit'``                   pass
synthesis alone with the macro's Liberty                ``make synth-unit UNIT=nrx_mon SYNTH_LIBS=...``  figures in the synthesis notes
======================================================  ===============================================  ==============================

Counter, bin and sum saturation are reached by loading values near the maximum,
because 2^32 events are out of reach in simulation. The default synthesis
libraries lack the macro's Liberty, so ``SYNTH_LIBS`` must add it, or the macro
is built from flip-flops.
