nrx_mon
=======

The monitor watches the lane without touching it. It checks the PCS bits
against a PRBS of programmable polynomial, keeps the lane's saturating event
and error counters, builds per-level histograms of the equalized samples in
a RAM, sums signal and error power for an SNR estimate, and counts where a
reference slicer at a programmable offset disagrees with the tentative
decisions. Every result reaches APB through ``nrx_regs``. Nothing in the
monitor feeds back into the datapath, so it never changes a decision, a code
or the latency.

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
     - synchronized port reset, active low
   * - ``dp_rst_ni``
     - in
     - logic
     - datapath reset, active low
   * - ``y_i``
     - in
     - ``y_word_t``
     - equalized word, registered at edge 5
   * - ``dec_i``
     - in
     - ``dec_word_t``
     - tentative decisions of ``nrx_dfe_la``, registered at edge 7
   * - ``table_i``
     - in
     - ``nrx_level_table_t``
     - level tables, of which ``spec_threshold`` and ``reference`` are used
   * - ``pcs_i``
     - in
     - ``pcs_word_t``
     - PCS word as registered at the output, edge N+1
   * - ``event_i``
     - in
     - ``nrx_event_t``
     - clips, swap, wrap, slip and flags presented before the next edge
   * - ``ctrl_i``
     - in
     - ``nrx_mon_ctrl_t``
     - register fields
   * - ``access_i``
     - in
     - ``nrx_mon_access_t``
     - counter and histogram access strobes from the registers
   * - ``stat_o``
     - out
     - ``nrx_mon_stat_t``
     - counters, snapshots, PRBS state, histogram read data, SNR sums

Edges are numbered as in the pipeline table of the architecture notes. Edge
1 registers an ADC word, its y is registered at edge 5, its tentative
decisions at edge 7 and its PCS word at edge N+1 (N is 15 in LR and 7 in LL).
A field of ``ctrl_i`` "sampled at edge E" is the value held in the cycle
before E.

Alignment of y, decisions and tables
------------------------------------

The monitor delays y by two edges so that y(k) of a word meets its own
decision d(k) in the cycle after edge 7. The level table is registered at
edge 6, together with the first copy of y, and delayed once more. A word
therefore uses the table that ``nrx_dfe_la`` sliced it with, and a table
switch never splits a word. The previous decision d(k-1) of slot 0 is the
decision in slot P-1 of the last valid decision word since the datapath
reset, and 0 if there was none, exactly as in the DFE. A word is valid for the
monitor when ``dec_i.valid`` is set, and a word whose valid bit is low changes
nothing and leaves the carried decision as it was.

The eye, SNR and histogram results of a word are registered at edge 8, the
sample edge. The table below gives the edge of every later step of a word.

.. list-table::
   :header-rows: 1

   * - Edge
     - Eye
     - SNR
     - Histogram
   * - 6
     - y and table registered
     - y and table registered
     - y registered
   * - 7
     - y and table delayed, ``ST + offset`` registered
     - y and table delayed
     - y delayed
   * - 8
     - disagreement of every slot
     - y(k) and e(k) of every slot
     - sample of one slot: bin address
   * - 9
     - disagreements counted
     - squares, sums of four slots
     - RAM read
   * - 10
     - added to the eye counter
     - word sums
     - RAM write of the incremented bin
   * - 11
     -
     - added to the window sums
     -

PRBS checker
------------

Bit order
~~~~~~~~~

The PCS word carries 2P bits. The checker takes them as one serial stream in
time order: slot 0 first, and within slot m the first bit ``data[2m+1]`` ahead
of ``data[2m]``. Bit j of a word (j = 0 to 2P-1) is therefore
``data[j ^ 1]``. The stream runs on from the last bit of one valid PCS word to
the first bit of the next valid one, and words whose valid bit is low are not
part of it. With ``prbs_invert`` set every received bit is inverted before
any other step, so r(j) below is the received bit XOR ``prbs_invert``.

Polynomial
~~~~~~~~~~

``prbs_poly`` has bit e-1 set for every nonzero exponent e of the
polynomial, up to degree 31. The expected stream obeys

``b(j) = XOR over every e with prbs_poly[e-1] set of b(j-e)``

The usual patterns are:

.. list-table::
   :header-rows: 1

   * - Pattern
     - Polynomial
     - ``prbs_poly``
     - ``prbs_invert``
   * - PRBS7
     - x^7 + x^6 + 1
     - ``0x00000060``
     - 0
   * - PRBS9
     - x^9 + x^5 + 1
     - ``0x00000110``
     - 0
   * - PRBS11
     - x^11 + x^9 + 1
     - ``0x00000500``
     - 0
   * - PRBS13
     - x^13 + x^12 + x^2 + x + 1
     - ``0x00001803``
     - 0
   * - PRBS15
     - x^15 + x^14 + 1
     - ``0x00006000``
     - 0
   * - PRBS23
     - x^23 + x^18 + 1
     - ``0x00420000``
     - 1 for the inverted ITU pattern
   * - PRBS31
     - x^31 + x^28 + 1
     - ``0x48000000``
     - 1 for the inverted ITU pattern

Any other value is legal, including one whose recurrence gives no maximal
sequence. The checker state is the last 31 bits of the stream, s(i) = b(t-1-i)
for i = 0 to 30, where t is the index of the first bit of the word being
checked.

Reference table
~~~~~~~~~~~~~~~

From the state, every expected bit of a word is a parity of the state bits.
The checker holds these 2P parity masks, and the 31 masks of the state after
the word, in registers, and builds them again whenever ``prbs_poly`` differs
from the value they were built with. A build that starts at edge K (the
first edge that samples the new ``prbs_poly``) runs over edges K+1 to K+2P.
``stat_o.prbs_building`` is high after edges K to K+2P-1 and low after edge
K+2P. A new value during a build starts it again. On edges K to K+2P the
checker is held (see below), so the first word checked against the new masks
is the one checked at edge K+2P+1. The port reset starts a build for a
polynomial of 0, so ``prbs_building`` is 1 while the reset is asserted and
after it, and a different ``prbs_poly`` restarts the build at the first edge
after the reset.

Checking a word
~~~~~~~~~~~~~~~

A valid PCS word is checked at edge C = N+2, one edge after it is registered.
With the expected bits x(j) computed from the state, the error bits are
``err(j) = r(j) XOR x(j)``, and the word is clean when every err(j) is 0. The
checker has two states, unlocked and locked, and a run counter of clean words.

The checker is held at an edge when ``prbs_enable`` is 0, when
``prbs_building`` is 1 before the edge, or when the edge starts a build. At
every held edge, whether or not a word is present, it becomes unlocked and
its run counter becomes 0.

Loading the state from the received bits means, for a word of 2P bits,
s(i) = r(2P-1-i) for i < 2P and s(i) = the previous s(i-2P) for i >= 2P. At
P = 128 the state is the last 31 received bits. At P of 4 and 8 the upper
state bits come from the state before the word, which after a locked word
holds expected rather than received bits, so a fully received state may take
a few words. There is no other history of received bits.

The step at edge C, for a valid word, in this order:

#. If the checker is held, the word is not checked, and the state is loaded
   from the received bits.
#. Else, if ``pcs_i.slip`` of the same PCS word is set, the word is not
   checked: the checker becomes unlocked, the run counter is 0, and the state
   is loaded from the received bits. No error of a slip word is counted.
#. Else, if unlocked, the state is loaded from the received bits
   (self-synchronizing seeding). A clean word adds one to the run counter,
   and when the count reaches ``lock_words`` (1 if the field is 0) the checker
   becomes locked and the counter returns to 0. A word that is not clean sets
   the counter to 0. No error of an unlocked word is counted.
#. Else (locked), the state is loaded from the expected bits in the same way,
   so it runs free of the received data, and the word's errors are counted.

A word whose valid bit is low changes nothing. The run counter is 8 bits.

Loss of lock
~~~~~~~~~~~~

The bit-error count of a word checked at edge C is known at edge C+2. At
C+2 the checker becomes unlocked, with its run counter at 0, if that word was
checked while locked and its bit errors are at least ``unlock_errors`` (1 if
the field is 0). This is applied after the step of the word checked at C+2,
and so it overrides a lock acquired on the same edge. The two words checked
at C+1 and C+2 are checked as locked words and their errors are counted.

``stat_o.prbs_locked`` is the lock state after the last edge.
``stat_o.prbs_lost`` is high for the one cycle after an edge at which the
checker went from locked to unlocked for any reason but a reset (an error
count, a slip word, ``prbs_enable`` low or a new polynomial). A held edge
raises it even when no PCS word is present.

A single bit error of a locked checker counts as one bit error, one symbol
error and one errored word, because the expected bits run free of the
received data. A slip moves the stream against the reference, so the slip
word unlocks the checker, the words after it seed the state again, and lock
returns after ``lock_words`` clean words.

Error counts
~~~~~~~~~~~~

For a word checked while locked:

.. list-table::
   :header-rows: 1

   * - Counter
     - Increment
   * - ``NRX_COUNT_BIT_ERR``
     - number of j with err(j) set, 0 to 2P
   * - ``NRX_COUNT_SYM_ERR``
     - number of slots m with err of bit ``data[2m+1]`` or ``data[2m]`` set,
       0 to P
   * - ``NRX_COUNT_WORD_ERR``
     - 1 if any err(j) is set

The increments of a word checked at edge C are added to the counters at edge
C+3 (edge N+5).

Counters
--------

There are nine counters, indexed by ``nrx_count_e``. Every counter is 32
bits, unsigned, and saturates at 0xFFFFFFFF. Each edge adds one increment of
up to 9 bits to each counter.

.. list-table::
   :header-rows: 1

   * - Index
     - Counter
     - Increment added at edge E
   * - 0
     - ``BIT_ERR``
     - PRBS bit errors of the word checked at E-3
   * - 1
     - ``SYM_ERR``
     - PRBS symbol errors of the word checked at E-3
   * - 2
     - ``WORD_ERR``
     - PRBS errored word checked at E-3
   * - 3
     - ``SLIP``
     - ``event_i.slip`` presented before E
   * - 4
     - ``FLAG``
     - ``event_i.flag`` presented before E
   * - 5
     - ``CLIP``
     - ``event_i.clip`` presented before E
   * - 6
     - ``SWAP``
     - ``event_i.swap`` presented before E
   * - 7
     - ``WRAP``
     - ``event_i.wrap`` presented before E
   * - 8
     - ``EYE``
     - reference-slicer disagreements of the word sampled at E-2

The event counters keep the timing they had in the register block: an event
presented before edge E is in the count after E. The events come from
registers of their units. Those on the datapath reset (clips, wrap, slip and
flags) clear as soon as it asserts, so an event registered at the edge after
which the datapath reset asserts (W+1 of the write) never reaches a counter.
The bank swap comes from the port reset domain and still counts.

At every edge E, for each counter c, with v the count before E and i its
increment of E:

* the count becomes ``i`` if ``access_i.clear`` or ``access_i.read_clear[c]``
  is set, and ``min(v + i, 0xFFFFFFFF)`` otherwise;
* the snapshot becomes ``v`` if ``access_i.capture`` is set, and keeps its
  value otherwise.

So a read-to-clear returns v, and the increment of the same edge is the first
one of the new count and is never lost. A capture takes v and the live count
still adds i. Capture and clear together take v into the snapshot and restart
the count from i.

``stat_o.count`` and ``stat_o.snap`` are the registers themselves.
``stat_o.saturated[c]`` is set while count c is 0xFFFFFFFF.
``stat_o.saturate_event`` is high for the one cycle after an edge at which at
least one counter became 0xFFFFFFFF from a lower value. A counter that is
already saturated does not raise it again.

Histograms
----------

Each valid word gives one sample, the slot ``hist_slot`` modulo P. The sample
goes to the histogram of its tentative decision d, in bin

``address = 64 * d + ((y + 128) >> 2)``

so each of the four levels has 64 bins of 4 y LSB covering the whole range
of y, and the address has 8 bits. ``hist_enable`` and ``hist_slot`` are
sampled at edge 8, the sample edge. A bin holds a 24-bit count that
saturates at 0xFFFFFF.

Read, modify, write
~~~~~~~~~~~~~~~~~~~

The 256 bins sit in one ``nrx_ram_1r1w`` of 24 bits. A sample registered at
edge 8 of its word reads its bin at edge 9 and writes the count plus one at
edge 10. When the next word's sample reads the same bin at edge 10, the RAM
wrapper forwards the data written on that edge, so samples of consecutive
words always count. The write port belongs to the samples and to the clear.
The read port belongs to the samples and to APB, and APB wins.

APB reads
~~~~~~~~~

``access_i.hist_read`` with ``access_i.hist_addr`` asks for a bin. The
registers drive them in the cycle before the access phase of a zero-wait
read, the cycle that ends with edge S. The RAM reads the bin at S and
``stat_o.hist_data`` carries it in the cycle after S, the access phase, so it
reaches PRDATA without a wait state. At S:

* the sample whose RAM read falls at S (the sample of the word whose edge 9
  is S) is skipped. It is never counted.
* a sample that writes its bin at S is included in the value read, by
  forwarding.

``stat_o.hist_data`` is defined only in the cycle after a ``hist_read``.

Clear
~~~~~

``hist_clear`` sampled high at edge K starts a clear that writes 0 to bin b
at edge K+1+b, for b = 0 to 255. A clear that starts while one runs starts
again from bin 0. ``stat_o.hist_busy`` rises after edge K and falls after
edge K+256. While it is high:

* a sample whose write edge falls from K+1 to K+256 is dropped;
* an APB bin read at an edge from K+1 to K+256 returns 0.

The port reset starts a clear as if ``hist_clear`` had been sampled at the
edge before the first edge after the reset, so bin b is cleared at the
(b+1)-th edge after the reset is released and reads return 0 until then.
The RAM is never reset, and only a clear empties it.

SNR sums
--------

For every slot of every valid word the monitor forms

* the error ``e(k) = y(k) - R(d(k-1), d(k))``, exact, where R(i, j) is
  ``reference[i][j]`` (= L(j) + aL(i)) of the word's table, and
* ``es(k)``, the error saturated to 8 bits, -128 to 127.

``stat_o.signal_power`` is the sum of y(k)^2 and ``stat_o.error_power`` the
sum of es(k)^2, both over every slot of the words of one window. Each is 48
bits, unsigned, and saturates at 2^48-1. Software forms the ratio, for
example ``SNR = 10 log10(signal_power / error_power - 1)`` when the decisions
are right.

``snr_start`` sampled high at edge K clears both sums, takes the window
length 2^W words from ``snr_window`` (W = 0 to 31, held for the window),
clears ``snr_done`` and sets ``snr_running``. The window holds the first 2^W
valid words whose sums are added after K, that is whose edge 11 is K+1 or
later. At the edge that adds the last of them, ``snr_running`` falls and
``snr_done`` rises. The sums then hold until the next start. A start during a
window begins a new one. After the port reset both sums are 0, ``snr_done``
is 0 and ``snr_running`` is 0.

Eye margin
----------

The reference slicer repeats the DFE decision with every speculative
threshold moved by ``eye_offset`` (signed, y LSB, sampled at edge 7):

``ref(k) = number of m in 0..2 with y(k) > ST(d(k-1), m) + eye_offset``

where ST(h, m) is ``spec_threshold[h][m]`` of the word's table (10 bits,
signed), the sum with the 8-bit signed offset is exact in 11 bits and
compared with the signed 8-bit y without saturation, and d(k-1) is the
tentative decision of the previous slot. Slot k
disagrees when ref(k) differs from d(k). The number of disagreeing slots of a
valid word, 0 to P, is added to the ``EYE`` counter at edge 10.

At offset 0 the reference slicer is the DFE's own slice, so a word never
disagrees whatever the channel. A positive offset counts the slots whose y
lies above a selected threshold by at most the offset, and a negative offset
those at or below it by less than its magnitude. Sweeping the offset and
reading the counter gives the vertical eye opening at the decision point.

Resets
------

The port reset ``rst_ni`` resets all control state of the monitor and also
holds the datapath reset. The datapath reset ``dp_rst_ni`` alone resets only
what follows the words of the datapath. Registers of words (y, the error
values, the PRBS error bits) are qualified by valid bits and are not reset.

.. list-table::
   :header-rows: 1

   * - State
     - Port reset
     - Datapath reset alone
   * - counters and snapshots
     - 0
     - kept, and APB access goes on
   * - increments in flight (PRBS counts of words checked but not yet added,
       eye counts)
     - dropped
     - dropped
   * - PRBS lock, run counter, state
     - unlocked, 0, 0
     - unlocked, 0, 0, and ``prbs_lost`` is not raised
   * - PRBS masks and their polynomial
     - a build starts
     - kept
   * - carried decision d(-1)
     - 0
     - 0
   * - histogram samples in flight
     - dropped
     - dropped, the RAM keeps its bins
   * - histogram RAM
     - cleared by the clear that the reset starts
     - kept
   * - SNR sums, window length, word count, ``snr_running``, ``snr_done``
     - 0
     - kept; words in flight are dropped, and a running window counts the
       valid words that follow the release
   * - ``stat_o.prbs_lost``, ``stat_o.saturate_event``
     - 0
     - ``prbs_lost`` 0

The datapath reset clears its registers asynchronously as soon as it
asserts. In the lane it asserts just after edge W+1 of the write that sets it,
so W+1 is an ordinary monitor edge, and every increment, histogram sample or
word sum that would be added at W+2 or later is dropped. While the datapath
reset is asserted no word is valid, so no counter but those of ``event_i``
moves. The registers keep answering, and ``hist_clear`` and ``snr_start``
act as usual: a clear runs, and a window starts with cleared sums and counts
the valid words that follow the release.

During the port reset and right after it, ``prbs_building`` and
``hist_busy`` are 1, because the reset starts a mask build and a clear.

Registers
---------

.. list-table::
   :header-rows: 1

   * - Field (``nrx_mon_ctrl_t``)
     - Width
     - Sampled at
     - Description
   * - ``prbs_enable``
     - 1
     - edge C
     - check PCS words
   * - ``prbs_poly``
     - 31
     - every edge
     - bit e-1 set for every nonzero exponent e; a change starts a build
   * - ``prbs_invert``
     - 1
     - edge C
     - invert every received bit
   * - ``lock_words``
     - 8
     - edge C
     - consecutive clean words to lock, 0 taken as 1
   * - ``unlock_errors``
     - 8
     - edge C+2
     - bit errors of one locked word that drop lock, 0 taken as 1
   * - ``hist_enable``
     - 1
     - edge 8
     - take a histogram sample from every valid word
   * - ``hist_slot``
     - 7
     - edge 8
     - slot of the sample, modulo P
   * - ``hist_clear``
     - 1
     - every edge
     - strobe, start a clear
   * - ``snr_window``
     - 5
     - with ``snr_start``
     - log2 of the words of a window
   * - ``snr_start``
     - 1
     - every edge
     - strobe, start a window
   * - ``eye_offset``
     - 8, signed
     - edge 7
     - reference slicer offset, y LSB

.. list-table::
   :header-rows: 1

   * - Field (``nrx_mon_access_t``)
     - Width
     - Description
   * - ``read_clear``
     - 9
     - counter c is read at this edge and restarts from its increment
   * - ``capture``
     - 1
     - copy every count to its snapshot at this edge
   * - ``clear``
     - 1
     - every count restarts from its increment at this edge
   * - ``hist_read``
     - 1
     - read bin ``hist_addr`` at this edge; ``hist_data`` follows
   * - ``hist_addr``
     - 8
     - bin address

.. list-table::
   :header-rows: 1

   * - Field (``nrx_mon_stat_t``)
     - Width
     - Description
   * - ``count``
     - 9 x 32
     - live counts
   * - ``snap``
     - 9 x 32
     - snapshots
   * - ``saturated``
     - 9
     - count is 0xFFFFFFFF
   * - ``saturate_event``
     - 1
     - a counter saturated at the last edge
   * - ``prbs_locked``
     - 1
     - checker locked
   * - ``prbs_lost``
     - 1
     - lock dropped at the last edge
   * - ``prbs_building``
     - 1
     - the masks are being built
   * - ``hist_data``
     - 24
     - bin read at the last edge
   * - ``hist_busy``
     - 1
     - a clear runs
   * - ``signal_power``
     - 48
     - sum of y^2 of the window
   * - ``error_power``
     - 48
     - sum of es^2 of the window
   * - ``snr_running``
     - 1
     - a window runs
   * - ``snr_done``
     - 1
     - the last window is complete

RAM wrapper
-----------

``nrx_ram_1r1w`` is the only RAM of the lane and the only module that names
a macro of the PDK. It has one write port and one read port on ``clk_i``.

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Description
   * - ``write_i``, ``write_addr_i``, ``write_data_i``
     - in
     - write at this edge
   * - ``read_i``, ``read_addr_i``
     - in
     - read at this edge
   * - ``read_data_o``
     - out
     - data of the read, registered at the read edge

A read at edge E returns the word as it stands after every write up to and
including E. A write and a read of one address at the same edge therefore
return the written data (forwarding). ``read_data_o`` is defined in the cycle
after a read and undefined after an edge without one. The contents are not
reset.

An array of more than 4,096 bits is placed in the ASAP7 register-file macro
of 128 words of 64 bits, with as many entries packed in each macro word as
fit, each written through the macro's bit mask, and the forwarding is done
beside the macro. A smaller array is built from flip-flops. The macro's
behaviour for a read and a write of one address at one edge is not relied on.
The histogram store (256 x 24 bits) is placed in one macro, two entries a
word.

Verification and synthesis
--------------------------

The unit testbench (``dv/units/mon``) drives the monitor at P = 4, 8 and
128 and compares every status output after every edge with a cycle model
that the testbench builds from this page: a serial PRBS recurrence for the
checker, an array of bins for the histograms, and plain sums for the SNR and
eye figures. Known cases are also checked by construction, such as the exact
counts of errors injected at chosen bits and the lock after a slip. The RAM
wrapper has its own testbench (``dv/units/ram``) against an array model,
with reads that meet a write of the same address, or of the other entry of
the same macro word, on one edge.

.. list-table::
   :header-rows: 1

   * - Check
     - Make target
     - Result
   * - every pattern locks on clean data, injected errors give exact counts,
       a slip is counted and relocks, random errors, slips and polynomial
       changes
     - ``make test TESTS='mon_prbs*'``
     - pass at P = 4, 8 and 128
   * - every bin read under traffic against the model, skipped samples
       included, a clear, and a bin loaded near its maximum saturating
     - ``make test TESTS='mon_hist*'``
     - pass at P = 8 and 128
   * - no disagreement at offset 0 on a channel at a = 0.5, and a count that
       rises with the offset
     - ``make test TESTS='mon_eye*'``
     - pass at P = 8 and 128
   * - SNR sums at noise of 2, 5 and 10 LSB, a restarted window, and both
       sums saturating from a loaded value
     - ``make test TESTS='mon_snr*'``
     - pass at P = 8 and 128
   * - read-to-clear, capture and clear on the edge of increments, and
       saturation from loaded counts
     - ``make test TESTS='mon_count'``
     - pass
   * - port and datapath resets under traffic, with an access on the first
       edge after each
     - ``make test TESTS='mon_resets'``
     - pass
   * - everything at random, from a random start state once
     - ``make test TESTS='mon_random*'``
     - pass at P = 4, 8 and 128
   * - RAM wrapper forwarding, in the macro and in flops
     - ``make test TESTS='ram_unit'``
     - pass
   * - synthesis alone, slow corner, with the macro's Liberty added to
       ``SYNTH_LIBS`` on the command line
     - ``make synth-unit UNIT=nrx_mon SYNTH_LIBS='... fakeregfile_128x64.lib'``
     - 113,193 cells, 18,705 registers, worst slack +175.2 ps (input
       register to the SNR errors), layout estimate +263.3 ps
   * - synthesis alone, slow corner, with the default libraries
     - ``make synth-unit UNIT=nrx_mon``
     - 138,869 cells, worst slack +320.5 ps, layout estimate +414.0 ps

The default synthesis libraries do not include the Liberty model of the
register-file macro. Without it, synthesis builds the macro's simulation model
from flip-flops (8,192 of the 26,904 registers of that run), so that run's
area and its timing around the histogram RAM are not those of the layout.
With the Liberty read last, synthesis keeps the macro as a cell in place of
the model. The counters, bins and sums are loaded near their maximum through
forces in the testbench, because reaching 2^32, 2^24 or 2^48 by traffic would
take too long.
