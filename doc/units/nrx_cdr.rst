nrx_cdr
=======

The clock recovery turns the equalized samples y and the tentative decisions d
of every word into the 6-bit interpolator code. A Mueller-Muller detector,
referenced to the 1+aD target, is summed over all P slots of a word. A
proportional path and an integral path feed a phase accumulator and a
saturating frequency accumulator. The code is the integer part of the phase
accumulator modulo 64, and a carry or borrow out of the code is a wrap. The
code conventions, the slip rule and the loop bound are those of the
architecture notes (Clock recovery and slips). This page gives the
bit-accurate behaviour.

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
     - datapath reset, active low, synchronous to the clock
   * - ``y_i``
     - in
     - ``y_word_t``
     - equalized word, registered at edge 5
   * - ``dec_i``
     - in
     - ``dec_word_t``
     - tentative decisions, registered at edge 7
   * - ``table_i``
     - in
     - ``nrx_level_table_t``
     - level tables, of which only ``reference`` is used
   * - ``ctrl_i``
     - in
     - ``nrx_cdr_ctrl_t``
     - register fields
   * - ``code_o``
     - out
     - 6 bits
     - interpolator code, registered at edge 10
   * - ``wrap_o``
     - out
     - ``nrx_wrap_t``
     - wrap event, registered with the code
   * - ``stat_o``
     - out
     - ``nrx_cdr_stat_t``
     - status fields

Pipeline
--------

Edges are counted from the edge that registers the ADC word (edge 1).

.. list-table::
   :header-rows: 1

   * - Edge
     - Registered result
   * - 6
     - y and its valid bit delayed once, ``table_i.reference`` (sampled at
       edge 6, the edge at which the DFE samples the speculative thresholds of
       the same word)
   * - 7
     - y, its valid bit and the reference table delayed again, slot weights
       formed from y alone
   * - 8
     - detector sum of each group of G slots (G = 16, or P when P < 16) as a
       sum row and a carry row, slicer-error flags, transition count, word
       valid bit, the word's last y, reference value and decision
   * - 9
     - detector sum, gating, proportional and integral terms, per-word count
       of slicer-error flags
   * - 10
     - phase accumulator, code, wrap event, frequency accumulator, search state

The loop therefore takes 9 edges from the ADC input register to the code
register. With the front-end delay D the first ADC word sampled with a
correction is 13 words after the word that produced it (10 edges plus D = 3),
within the limit of 12 words from the ADC word to the changed code at the
interpolator.

Detector
--------

For slot k of a word, with r(k) the reference of the decision pair,

.. code-block:: text

   r(k) = reference[d(k-1)][d(k)]           10 bits signed, from the word's own table
   e(k) = y(k) * r(k-1) - y(k-1) * r(k)     y 8 bits signed, products 18 bits, e 19 bits
   S    = sum of e(k) over k = 0 .. P-1     19 + log2(P) bits, exact

Slot 0 uses the last y and the last reference value of the previous word, so
r(-1) comes from the previous word's table. The decision d(-1) in r(0) is the
last decision of the previous valid word, and 0 after a datapath reset, as in
the DFE. When the previous word was not valid, e(0) is 0 and slot 0 counts no
transition. With
this sign e is positive when the sampling instant is early, and a positive S
raises the code, which moves the sampling instant later. All sums are exact
two's complement, so the regrouping described under Timing does not change S.

The transition count T of a word is the number of slots k for which
d(k) differs from d(k-1), with slot 0 counted only when the previous word was
valid. The detector output of a word is

.. code-block:: text

   Sg = 0   if the word is not valid, or T < density_floor, or freeze, or manual
   Sg = S   otherwise

Loop filter
-----------

Both accumulators hold code steps with F = 16 fraction bits. The
proportional shift is an arithmetic right shift (floor). The integral term
rounds half up, which for ki = 0 is Sg itself.

.. code-block:: text

   kp, ki    = fast ? (kp_fast, ki_fast) : (kp_slow, ki_slow)
   PROP_MAX  = 4 * 2^16 - FREQ_MAX = 101083
   FREQ_MAX  = floor(2.4576 * 2^16) = 161061
   prop      = clamp(Sg >>> kp, -PROP_MAX, +PROP_MAX)
   integ     = (integral_en and not search) ? round(Sg, ki) : 0
   round     = (Sg + 2^(ki-1)) >>> ki       ki >= 1
             = Sg                           ki = 0

FREQ_MAX is the code equivalent of 300 ppm (128 UI x 300e-6 x 64 steps =
2.4576 steps a word). Because the proportional term is clamped to
4 - FREQ_MAX steps, the sum of the proportional term and any frequency value
lies within plus or minus 4 steps, and the integer part of the phase
accumulator can change by at most 4 a word. We clamp before the sum rather
than after it so that edge 10 holds a single three-input add.

The integral term accumulates, so a floor there would add half an LSB a
word less to f on average. The loop would then settle with f about
2^(ki-kp-1) LSB low (0.48 ppm at the slow setting), and the phase would
drift by that bias while the detector is gated on low-density words. We keep
the floor on the proportional term because it does not accumulate. Its bias
of half an LSB is taken up by f, which settles half an LSB high, and that
drifts the phase by only 2^-17 steps a word while the detector is gated.
Rounding it would also put an add ahead of the clamp at edge 9.

At edge 10, with θ the 22-bit unsigned phase accumulator (code in bits 21:16)
and f the signed frequency accumulator:

.. code-block:: text

   manual:   step = clamp(((manual_code - code + 32) mod 64) - 32, -4, +4)
             inc  = step * 2^16
   else:     inc  = prop + f
   sum       = θ + inc                     exact, 24 bits signed
   θ'        = sum mod 2^22
   carry     = sum >= 2^22                 wrap with repeat_dir = 1
   borrow    = sum < 0                     wrap with repeat_dir = 0
   f'        = clamp(f + integ, -FREQ_MAX, +FREQ_MAX)

In manual mode the fraction of θ is kept, so the code reaches ``manual_code``
exactly, taking the shorter way round (a distance of 32 goes down). The frequency accumulator holds in manual mode.

Precedence for the frequency accumulator at edge 10, highest first:

#. datapath reset asserted: hold
#. ``freq_write``: load ``clamp(freq_value, -FREQ_MAX, +FREQ_MAX)``, with
   ``freq_value`` taken as 24 bits signed
#. search mode: the grid value described below
#. otherwise f' as above (the integral term is 0 when it is gated)

A frequency write does not change θ on that edge beyond the normal add, which
uses the old f.

Frequency search
----------------

Plain proportional-integral pull-in from frequency 0 fails at -200 ppm in the
loop model (see Loop design), so the unit has a frequency search that a
sequencer or software drives with the ``search`` field. While ``search`` is
set the integral term is 0, the proportional path runs, and the frequency
accumulator steps through a grid centred on 0:

.. code-block:: text

   0, +s, -s, +2s, -2s, ... , +ns, -ns, 0, +s, ...     s = search_step, n.s <= FREQ_MAX < (n+1).s

On the first edge 10 with ``search`` set the frequency loads 0 and a dwell
starts. A dwell lasts ``search_dwell`` edges (a value of 0 counts as 1). In
the second half of the dwell (dwell index at least ``search_dwell >> 1``) the
unit adds, each edge, the number of slots of the word at edge 9 whose slicer
error ``|y(k) - r(k)|`` is greater than ``lock_error``, or P for a word that
is not valid. The failure counter is 24 bits and saturates. On the last edge
of the dwell, if the count is at most ``lock_limit``, the grid point passes
and ``search_locked`` is set, and the frequency then holds until ``search`` is
cleared. Otherwise the next grid point loads and a new dwell starts. Clearing
``search`` clears ``search_locked`` and the search state, and the frequency
keeps its value, so the sequencer clears ``search`` and sets ``integral_en``
after a lock. The search does not end by itself, and the sequencer bounds it
with its own timer.

The slicer error is ``y(k) - r(k)`` with y sign-extended to 10 bits, and its
magnitude is compared with ``lock_error`` as an unsigned 8-bit value.

Datapath reset and reset
------------------------

``rst_ni`` clears θ, f, the code, the wrap event, the search state and every
valid bit. While ``dp_rst_ni`` is low the pipeline valid bits, the previous-word
valid bit and decision, the wrap event and the search state are cleared, and θ, f and the code hold, so the
code does not step and no wrap is flagged. After ``dp_rst_ni`` rises the first
words are not valid, so the accumulator adds the frequency alone until valid
words reach edge 9. The y, reference and sum registers are not reset.

Register timing
---------------

.. list-table::
   :header-rows: 1

   * - Field
     - Sampled at edge
   * - ``lock_error``
     - 8
   * - ``freeze``, ``manual`` (gating), ``fast``, shifts, ``integral_en``,
       ``density_floor``, ``search`` (integral gating)
     - 9
   * - ``manual``, ``manual_code``, ``freq_write``, ``freq_value``,
       ``search``, ``search_step``, ``search_dwell``, ``lock_limit``
     - 10

A word that reaches edge 9 on the edge after a field is written uses the new
value.

Registers
---------

The control fields are in ``nrx_cdr_ctrl_t`` and the status fields in
``nrx_cdr_stat_t`` of the package. The reset values below are what software
finds after reset, and the register block holds them.

.. list-table::
   :header-rows: 1

   * - Field
     - Bits
     - Access
     - Reset
     - Description
   * - ``manual``
     - 1
     - RW
     - 0
     - code slews toward ``manual_code`` by at most 4 steps a word
   * - ``manual_code``
     - 6
     - RW
     - 0
     - target code of manual mode
   * - ``freeze``
     - 1
     - RW
     - 0
     - detector gated, the frequency is still added
   * - ``fast``
     - 1
     - RW
     - 1
     - selects the fast shifts
   * - ``integral_en``
     - 1
     - RW
     - 0
     - enables the integral path
   * - ``kp_fast``
     - 4
     - RW
     - 2
     - proportional shift, fast
   * - ``ki_fast``
     - 4
     - RW
     - 9
     - integral shift, fast
   * - ``kp_slow``
     - 4
     - RW
     - 2
     - proportional shift, slow
   * - ``ki_slow``
     - 4
     - RW
     - 11
     - integral shift, slow
   * - ``density_floor``
     - 8
     - RW
     - 16
     - transitions a word below which the detector is gated
   * - ``freq_write``
     - 1
     - W, strobe
     - 0
     - loads ``freq_value`` into the frequency accumulator
   * - ``freq_value``
     - 24
     - RW
     - 0
     - signed, steps a word with 16 fraction bits
   * - ``search``
     - 1
     - RW
     - 0
     - frequency search mode
   * - ``search_step``
     - 16
     - RW
     - 26843
     - grid spacing (50 ppm)
   * - ``search_dwell``
     - 16
     - RW
     - 384
     - words per grid point
   * - ``lock_error``
     - 8
     - RW
     - 24
     - slicer error counted as a failure, y LSB
   * - ``lock_limit``
     - 16
     - RW
     - 1536
     - failures allowed in the second half of a dwell
   * - ``code``
     - 6
     - RO
     - 0
     - interpolator code
   * - ``phase``
     - 24
     - RO
     - 0
     - θ, zero-extended from 22 bits
   * - ``freq``
     - 24
     - RO
     - 0
     - f, sign-extended
   * - ``wrap``
     - 1
     - RO
     - 0
     - a wrap on this edge, for the event counter
   * - ``low_density``
     - 1
     - RO
     - 0
     - the last word at edge 9 had T below ``density_floor``
   * - ``search_locked``
     - 1
     - RO
     - 0
     - the search holds a grid point that passed

The status fields are registered outputs of the unit, so a read returns the
state after the previous edge.

Loop design
-----------

The loop was designed with a word-rate model in the fixed-point formats above
(``dv/units/cdr/loop_design.py``, run by hand as
``python3 dv/units/cdr/loop_design.py``). The detector curve comes from a
Monte Carlo run of random PAM4 at the reset levels (plus or minus 32 and 96),
a = 0.5, a raised-cosine pulse with a roll-off of 0.5 on the 1+aD target,
30 dB SNR and a serial DFE. The loop has the full delay of 13 words from a
word to the first word sampled with its correction.

The linearized detector gain is 8,348 per slot per UI at the null, which is
16,695 on the word sum per code step at P = 128. The detector curve peaks at
178,000 per word at 0.17 UI late and is not symmetric about the null. The
chosen shifts give:

.. list-table::
   :header-rows: 1

   * - Setting
     - kp
     - ki
     - Gain a word
     - Crossover
     - Phase margin
     - Peaking
     - Residual, 0.5 UI pp at 1 MHz
     - Residual, 0.1 UI pp at 20 MHz
   * - fast
     - 2
     - 9
     - 0.064
     - 4.3 MHz
     - 37 degrees
     - 4.8 dB
     - 0.12 UI pp
     - 0.087 UI pp
   * - slow
     - 2
     - 11
     - 0.064
     - 4.2 MHz
     - 43 degrees
     - 3.8 dB
     - 0.12 UI pp
     - 0.088 UI pp

The residuals are from the linear error transfer. In the time-domain model
with detector noise the slow setting leaves 0.15 UI pp at 1 MHz and 0.11 UI pp
at 20 MHz. The delay, not the gain, limits the bandwidth. A shift of 1 is
unstable and a shift of 3 halves the bandwidth, which leaves 0.25 UI pp of the
1 MHz jitter. Whether these residuals meet the BER criterion of the
requirements (no more than twice the jitter-free BER) is not shown by this
model and needs the closed-loop channel runs.

Pull-in. We started the model with the frequency accumulator at 0, the fast
setting and the integral path on, at plus and minus 200 ppm (1.64 steps a
word, 0.0256 UI a word). The proportional path alone corrects at most 0.68
steps a word, less than the drift. At +200 ppm the integral path pulled the
loop in at about word 3,000 from each of three start phases. At -200 ppm it
did not lock within 20,000 words from any of the three. We expect the
asymmetric detector curve to be the cause, but have not analysed it further.
Plain pull-in therefore does not meet the acquisition
target, and acquisition uses the frequency search.

With the search (50 ppm grid, 384-word dwell, lock error 24, limit 1,536) and
the integral path turned on at the first passing grid point, the model
settled (error within 0.1 UI for the last 2,000 of 20,000 words) from 8 start
phases at each of -200, -100, +100 and +200 ppm, the latest at word 2,721,
against the target of 20,000. The search visits at most 13 grid points, so a
full pass takes 4,992 words.

Timing
------

The decisions reach the unit two edges after y, so the sum is regrouped by
reference to leave a single product per slot behind the decisions:

.. code-block:: text

   S = v * y(0) * r(-1) + sum of w(k) * r(k) over k = 0 .. P-1
   w(k)   = y(k+1) - y(k-1)      for 0 < k < P-1
   w(0)   = y(1) - v * y(-1)
   w(P-1) = -y(P-2)

where v is 1 when the previous word was valid. Edge 7 forms the weights w(k)
from y (slot 0 holds y(1), and y(-1) is taken off at edge 8). Edge 8 selects
r(k) from the decisions, multiplies it by w(k) with radix-4 digits of the
weight, and reduces the digit rows of each group of G slots, with the boundary
product in group 0, by full adders to a sum row and a carry row. No
carry-propagate add is left at edge 8. Edge 9 reduces the rows of all groups
to two the same way, adds them, and applies the gate, the shifts and the
clamp. The clamp of the proportional term compares the unshifted sum with
the limits shifted by kp, which is the same test because the shift rounds
down, so it runs beside the shift. The integral term is registered as
Sg >>> ki and bit ki-1 of Sg, and edge 10 adds that bit as the carry of the
frequency sum, so the rounding puts no add at edge 9. Edge 10 holds one
three-input add of 24 bits and the frequency clamp. The candidate frequencies (written value, grid
value, accumulated value) are each clamped before the search decision selects
one of them, and the lock test of the search compares the unsaturated failure
sum with ``lock_limit``, for both increments, beside the dwell compares.

The measured figures are in the synthesis notes (Synthesis and timing).

Verification
------------

.. list-table::
   :header-rows: 1

   * - Check
     - How it is run
     - Result
   * - unit testbench at P = 8, seeds 1 to 4, and once from a random start
       state
     - ``make test TESTS=cdr_unit*``
     - every edge matches the reference (code, phase, frequency, wrap, lock,
       low density)
   * - unit testbench at P = 128, seed 7
     - ``make test TESTS=cdr_unit_full_width``
     - every edge matches the reference
   * - step limit, frequency range, wrap events, datapath-reset hold at P = 4
     - ``make formal`` (``cdr_step``)
     - proved by k-induction at depth 4, and each wrap direction and a step of
       4 each way reached in the cover task
   * - loop design figures in this page
     - ``python3 dv/units/cdr/loop_design.py``, run by hand and not by a make
       target
     - as given in Loop design

The testbench drives random words, register fields, frequency writes and
datapath resets, then runs 3,000 words of one level under a frequency at the
limit in each direction, a manual slew toward random codes, the frequency
search on noisy and then clean words, and a latency step. Its reference is
written from this page, one word at a time. It also checks the step limit and
the wrap rule from the code alone, and it requires wraps in both directions,
the frequency at both limits, wraps in the one-level section, manual steps and
a search lock. The latency step changed the code 9 edges after the ADC input
edge of the word, which with D = 3 is 12 words against the limit of 12.

The proof harness ties the port reset low in the first cycle only and leaves
every other input free, including the datapath reset and every register
field. The same properties are concurrent assertions in the unit.
