nrx_cdr
=======

The clock recovery turns the equalized samples y and the tentative decisions d
of every word into the 6-bit interpolator code. A Mueller-Muller detector,
referenced to the 1+aD target and scaled by a gain trim, is summed over all P
slots of a word. A proportional path and an integral path feed a phase
accumulator and a saturating frequency accumulator, and a direct term, which
is not accumulated, is added to the phase accumulator on its way to the code.
The code is the integer part of that sum modulo 64, and a change of the code
across the boundary between 63 and 0 is a wrap. The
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
     - y and its valid bit delayed again, the reference table delayed again
       (for the slicer errors) and scaled by the gain trim (for the detector),
       slot weights formed from y alone (slot 0 with and without the previous
       word's last y)
   * - 8
     - detector sum of each group of G slots (G = 4, or P when P < 4) in
       carry-save rows, transition count, word valid bit, the word's last
       scaled reference value and decision, and for the slicer errors a copy
       of the decisions, y, the reference table and ``lock_error``
   * - 9
     - detector sum, gating, proportional, direct and integral terms,
       slicer-error flags
   * - 10
     - phase accumulator, code and the direct term it holds, wrap event,
       frequency accumulator, search state, phase-lock window and
       ``phase_locked``, per-word count of slicer-error flags (used by the
       search on the next edge)

The loop therefore takes 9 edges from the ADC input register to the code
register. With the front-end delay D the first ADC word sampled with a
correction is 13 words after the word that produced it (10 edges plus D = 3),
within the limit of 12 words from the ADC word to the changed code at the
interpolator.

Detector
--------

For slot k of a word, with r(k) the reference of the decision pair and q(k)
the same reference scaled by the gain trim,

.. code-block:: text

   r(k) = reference[d(k-1)][d(k)]           10 bits signed, from the word's own table
   q(k) = r(k) * (16 + gain_trim)           15 bits signed, gain_trim 4 bits unsigned
   e(k) = y(k) * q(k-1) - y(k-1) * q(k)     y 8 bits signed, products 22 bits, e 23 bits
   S    = sum of e(k) over k = 0 .. P-1     23 + log2(P) bits, exact

S is therefore exactly (16 + gain_trim) times the unscaled Mueller-Muller sum.

Slot 0 uses the last y and the last reference value of the previous word, so
r(-1) comes from the previous word's table. The decision d(-1) in r(0) is the
last decision of the previous valid word, and 0 after a datapath reset, as in
the DFE. q(-1) was scaled with the trim that scaled the previous word's table.
When the previous word was not valid, e(0) is 0 and slot 0 counts no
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

Both accumulators hold code steps with F = 16 fraction bits. Every gain is
(16 + gain_trim) x 2^-(shift + 4), where the factor 16 + gain_trim is already
in S. The proportional and direct terms are arithmetic right shifts (floor),
and the integral term rounds half up.

.. code-block:: text

   kp, ki, lead = fast ? (kp_fast, ki_fast, lead_fast) : (kp_slow, ki_slow, lead_slow)
   FREQ_MAX     = floor(2.4576 * 2^16) = 161061
   sat16(x)     = clamp(x, -32768, +32767)                about half a step
   prop         = sat16(Sg >>> (kp + 4))
   direct       = (lead = 0) ? 0 : sat16(Sg >>> (kp + 4 - lead))
   integ        = (integral_en and not search) ? (Sg + 2^(ki+3)) >>> (ki + 4) : 0

FREQ_MAX is the code equivalent of 300 ppm (128 UI x 300e-6 x 64 steps =
2.4576 steps a word). The direct term is 2^lead times the proportional term
before the clamps, so lead sets the ratio of the two. With gain_trim and
lead at 0 the loop is the plain proportional-integral loop with power-of-two
gains.

The code is taken from the phase accumulator plus the direct term of the
last word, and only the phase accumulator integrates. Between two edges the
code therefore moves by prop + f + direct - (the previous direct), at most
32768 + 161061 + 32767 + 32768 = 259364 < 4 x 2^16, so the integer part changes
by at most 4 a word. We clamp every term before the sums so that edge 10
holds only adds.

The integral term accumulates, so a floor there would leave a bias of half an
LSB a word in f and drift the phase while the detector is gated. The
proportional and direct terms do not accumulate in f, and their floor bias is
taken up by f, which settles half an LSB high.

At edge 10, with θ the 22-bit unsigned phase accumulator, f the signed
frequency accumulator, h the direct term held in the code (0 after reset),
and the code the current value of ``code_o``:

.. code-block:: text

   manual:   step = clamp(((manual_code - code + 32) mod 64) - 32, -4, +4)
             a    = step * 2^16,  b = h,  h' = 0
   kick:     a    = 4 * 2^16,     b = h,  h' = 0
   else:     a    = prop,         b = f,  h' = direct
   θ'        = (θ + a + b) mod 2^22
   code'     = bits 21:16 of ((θ + a + b + h') mod 2^22)
   f'        = clamp(f + integ, -FREQ_MAX, +FREQ_MAX)

In manual mode the direct term held in the code moves into θ, so the code
steps by exactly ``step`` and reaches ``manual_code`` taking the shorter way
round (a distance of 32 goes down). The fraction of θ + h is kept. The
frequency accumulator holds in manual mode. A kick of the frequency search
(described below) is the same update with a step of +4, and manual mode takes
precedence over it.

A wrap is flagged on the edge that loads code' when the code crosses the
boundary between 63 and 0, found from the old and the new code:

.. code-block:: text

   u         = (code' - code) mod 64
   carry     = 1 <= u <= 4 and code' < code       wrap with repeat_dir = 1
   borrow    = 60 <= u <= 63 and code' > code     wrap with repeat_dir = 0

``repeat_dir`` is 0 on a borrow and 1 otherwise, also on edges without a wrap.

Precedence for the frequency accumulator at edge 10, highest first:

#. datapath reset asserted: hold
#. ``freq_write``: load ``clamp(freq_value, -FREQ_MAX, +FREQ_MAX)``, with
   ``freq_value`` taken as 24 bits signed
#. search mode: the grid value on an edge that loads a grid point (described
   below), and otherwise f holds
#. otherwise f' as above (the integral term is 0 when it is gated)

A frequency write does not change θ on that edge beyond the normal add, which
uses the old f.

Frequency search
----------------

The proportional path cannot follow 200 ppm (see Loop design, Acquisition),
so the unit has a frequency search that a sequencer or software drives with
the ``search`` field. While ``search`` is set the integral term is 0, the
proportional path runs, and the frequency accumulator steps through a grid
centred on 0, in this order:

.. code-block:: text

   0, +s, +2s, ... , +ns, -s, -2s, ... , -ns      s = search_step
   n = 0 when s = 0, otherwise n = floor(FREQ_MAX / s)

Every point but -s follows its neighbour, where the proportional path can
hold a phase error that the next point takes back, so a point rarely starts
its dwell far from the eye centre. With the points in alternating order each
dwell started after a jump of up to 600 ppm, and the 22 dB start-up run
(``top_seq_acquire_lr_loss22_p200``) showed the line's own point failing its
counted half-dwell because the loop had not pulled in.

Each point is held for a dwell of D = max(``search_dwell``, 1) edges, and its
failure count is the number of slots, over the second half of the dwell, whose
slicer error ``|y(k) - r(k)|`` is greater than ``lock_error``. A survey visits
all 2n + 1 points and keeps the point with the lowest count b. If b is at
most ``lock_limit``, an approach walks the grid again from 0 and stops at the
best point. At the end of its dwell there the search locks if the count of
that dwell comes close to b again (at most b + b/2 + D/2, one failure a
counted word above 1.5 b). Otherwise the search kicks the phase by half a UI
and dwells on the best point once more, and locks if that dwell passes the
same test. A second failure, and a survey whose b is over the limit, start a
new survey at once. A sequencer that must start on a closed eye can set
``lock_limit`` to 65535, so that every survey goes on to its best point. The
repeated dwell still rejects a loop that rests at a false null, as long as b
is well below the failures there.

The proportional loop pulls in slowly (about 0.3 UI in 200 words on the flat
channel with the 45 GHz limit and the main tap alone), and at the line's
frequency it has a second stable rest point, a false null of the detector
about half a UI from the eye centre. Which of the two it reaches depends on
the phase at which the dwell starts, which the previous points set. In the
testbench's phase trace (``+phase_trace``) of the low-latency run at +200 ppm
(``top_seq_acquire_ll_flat_bw45_p200``, before the kick was added) the
survey's dwell on the line's point settled 0.22 UI early with no failure, and
the approach's dwell on the same point, entered 0.44 UI late, rested near
0.3 UI late and failed 3,111 of its 24,576 counted slots against the bound of
192. The long-reach run rested 0.36 UI late with 2,962 failures or more. A
kick of half a UI takes the loop from the false null to the eye centre, so
the second dwell passes.

The search locks on the grid point that it holds, at the end of a dwell in
which the loop has pulled in the phase, because a frequency loaded after the
survey would leave the phase where the last points rotated it, and the
tracking loop can then rest at a false null of the detector (see Loop design,
Acquisition). With j the index of the best
point in the order above, a search that locks at the first attempt takes
(2n + 1 + j + 1) x D edges, from 14 x 384 = 5,376 to 26 x 384 = 9,984 words
with the reset values, and one dwell more (at most 10,368 words) when it
locks after a kick. The search never ends by itself, and the sequencer
bounds it with its own timer.

The slicer error is ``y(k) - r(k)`` with y sign-extended to 10 bits, and its
magnitude is compared with ``lock_error`` as an unsigned 8-bit value. The
failure count F of a word is the number of its slots that fail, or P when the
word was not valid at edge 9. F is registered at edge 10 of the word and
reaches the search on the following edge, one edge after the word's
proportional term reached the accumulators. After a datapath reset F is taken
as P (not valid) until a valid word's count is registered.

The search state is the active, approach, retry and locked bits, the dwell index i
(16 bits), the failure sum c (24 bits), the present point (magnitude m and
sign), the best count b (24 bits) and the best point. At an edge 10 with the
datapath reset high, in this order of precedence:

#. ``search`` clear: the whole state clears (the present and the best point
   to +0, b to 0).
#. not active: active is set, approach and retry are cleared, f loads 0 and
   i, c and the present point clear.
#. locked: the state holds.
#. otherwise, with half = ``search_dwell >> 1`` and last = D - 1,

   .. code-block:: text

      t      = min(c + (i >= half ? F : 0), 2^24 - 1)
      if i < last:  i' = i + 1, c' = t
      else:         the point ends with count t, i' = 0, c' = 0

When a point ends in a survey, it becomes the best point with b' = t if it is
the first point (m = 0) or t < b, so on a tie the earlier point in the order
is kept (0, then the positive points upward, then the negative points downward).
Then:

- if the point is not the last one, the next point loads and f loads its
  value,
- if it is the last one, the present point returns to +0, f loads 0, retry is
  cleared, and approach is set when b' <= ``lock_limit`` (otherwise a new
  survey starts).

When a point ends in an approach, b and the best point hold, and:

- if it is the best point and the unsaturated sum c + (i >= half ? F : 0) is
  at most the bound R, locked is set and f holds,
- if it is the best point, that sum is above the bound and retry is clear,
  retry is set, and the point and f hold, so the next dwell is on the same
  point and starts with a kick,
- if it is the best point, that sum is above the bound and retry is set, or
  if it is the last point, approach and retry are cleared, the present point
  returns to +0 and f loads 0,
- otherwise the next point loads and f loads its value.

The kick is on at an edge 10 with the datapath reset high, ``search`` set,
and the search active, in an approach, with retry set, not locked and
i < 8 (the state before the edge). It therefore takes the first min(D, 8)
edges of the repeated dwell, and with D >= 8 it moves the code by exactly 32
steps, half a UI. The detector is not gated on a kick edge, but its
proportional and direct terms are not used there, and f is not added, so the
residual frequency of the point turns the phase by at most 8 words' worth
during the kick. A frequency load on the same edge (D <= 8) still takes
place.

The bound R is a register (26 bits, exact, cleared by ``rst_ni``) loaded on
every edge 10 with b + (b >> 1) + (``search_dwell`` >> 1), from the b held
before that edge and the ``search_dwell`` of that edge, so a test uses the b
of one edge earlier. b holds during an approach, so this matters only when
D = 1 and the survey's last point changed b on the edge before the test.

The present point is last when s = 0, or when it is negative and
m + s > FREQ_MAX. The next point after +0 is +s, after +m it is +(m + s)
when m + s <= FREQ_MAX and -s otherwise, and after -m it is -(m + s). The
value of a point is m or -m, always within +-FREQ_MAX. The tests use the
``search_step`` of the edge, so a step changed during a pass still ends it,
because m only grows on each side.

Between the edges that load a point f holds, so a frequency write during a
dwell stays until the next point loads, and after a lock f holds. Clearing
``search`` clears the search state and ``search_locked``, and the frequency
keeps its value, so the sequencer clears ``search`` and sets ``integral_en``
after a lock. A datapath reset clears the search state the same way.

``search_best`` reads b, the lowest count of the points that have ended in the
present survey, or of the last survey during an approach and until the first
point of the next survey ends.

Phase lock
----------

The phase-lock indication tells the sequencer that the tracking loop has
settled. It is the net movement of the phase accumulator, less the frequency,
over a window of W = 2^``phase_window`` words, which is the sum of the
proportional terms added at edge 10. A word is live when it was valid at
edge 9 and its detector output was not gated (not low density, not frozen,
not manual). The window state is a counter j (15 bits, counting modulo 2^15),
the sum A (31 bits signed), a flag L that every word so far was live, and the
registered total T, its flag LT and a test bit J. At an edge 10:

.. code-block:: text

   clear when the datapath reset is low, or search, manual or freeze is set:
       j' = 0, A' = 0, L' = 1, J' = 0, phase_locked' = 0
   otherwise, with p the proportional term and live the live bit of the word
   at edge 9:
       if J = 1:      phase_locked' = LT and |T| < phase_threshold * W
       A1 = A + p,  L1 = L and live
       if j = W - 1:  T' = A1, LT' = L1, J' = 1, j' = 0, A' = 0, L' = 1
       else:          j' = j + 1, A' = A1, L' = L1, J' = 0

The total of a window is therefore tested on the edge after its last word,
with the ``phase_threshold`` and ``phase_window`` of that edge, and
``phase_locked`` holds between tests. ``phase_threshold`` is a bound on the
mean proportional term a word, in code steps with 16 fraction bits, and the
comparison is exact (|T| is at most 2^30 and the product at most
65535 x 2^15). ``rst_ni`` clears the window, J and the flag. The first window
starts on the edge after the last edge 10 that samples a clear condition, so
``phase_locked`` can first rise W + 1 edges later.

The integral path takes up the residual frequency of the search (up to half a
grid step), after which the proportional terms average to zero, so the
indication is meant to be used with ``integral_en`` set. A loop that slips
cycles steadily, or rests at a false null of the detector, also shows a small
net movement, so the indication alone does not prove lock. The search locks
only at the end of a dwell whose count comes close to the best of the survey,
which places the loop near the eye centre when the tracking starts on an open
eye.

Datapath reset and reset
------------------------

``rst_ni`` clears θ, f, h, the code, the wrap event, the search state, the
phase-lock window and flag, and every valid bit. The datapath reset register changes after an edge R, so
``dp_rst_ni`` falls between R and R + 1. The pipeline valid bits, the
previous-word valid bit and decision and ``low_density`` are reset
asynchronously by ``dp_rst_ni`` and read 0 from that moment, so edge R + 1
already samples them as 0. The wrap event, the search state and the phase-lock window and flag clear at
every edge with ``dp_rst_ni`` low, the first being R + 1. θ, f, h and the
code hold, so the code does not step and no wrap is flagged. All of these
stay cleared until valid words reach the stage again. After ``dp_rst_ni``
rises the first
words are not valid, so the accumulator adds the frequency alone, and the
direct term is 0, until valid words reach edge 9. The y, reference and sum
registers are not reset.

Register timing
---------------

.. list-table::
   :header-rows: 1

   * - Field
     - Sampled at edge
   * - ``gain_trim``
     - 7
   * - ``lock_error``
     - 8
   * - ``freeze``, ``manual`` (gating), ``fast``, shifts, ``lead_fast``,
       ``lead_slow``, ``integral_en``, ``density_floor``, ``search``
       (integral gating)
     - 9
   * - ``manual``, ``manual_code``, ``freq_write``, ``freq_value``,
       ``search``, ``search_step``, ``search_dwell``, ``lock_limit``,
       ``freeze`` (phase-lock clear), ``phase_window``, ``phase_threshold``
     - 10

A word that reaches edge 9 on the edge after a field is written uses the new
value. The gain trim scales the table at edge 7, so a word sees a new trim two
edges before it sees new shifts.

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
     - 7
     - integral shift, fast
   * - ``kp_slow``
     - 4
     - RW
     - 2
     - proportional shift, slow
   * - ``ki_slow``
     - 4
     - RW
     - 7
     - integral shift, slow
   * - ``lead_fast``
     - 2
     - RW
     - 2
     - direct term is 2^lead times the proportional term, 0 turns it off,
       fast
   * - ``lead_slow``
     - 2
     - RW
     - 2
     - the same, slow
   * - ``gain_trim``
     - 4
     - RW
     - 1
     - every gain is multiplied by (16 + gain_trim) / 16
   * - ``density_floor``
     - 8
     - RW
     - P / 8 (16 at P = 128)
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
     - a survey goes on to its best point when that point has at most this
       many failures
   * - ``phase_window``
     - 4
     - RW
     - 8
     - phase-lock window of 2^phase_window words
   * - ``phase_threshold``
     - 16
     - RW
     - 1024
     - bound on the mean proportional term a word of a locked window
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
     - the search holds the best grid point of a sweep
   * - ``search_best``
     - 24
     - RO
     - 0
     - lowest failure count of the points ended in the sweep
   * - ``phase_locked``
     - 1
     - RO
     - 0
     - the last phase-lock window passed

The status fields are registered outputs of the unit, so a read returns the
state after the previous edge.

Loop design
-----------

The loop is designed with a word-rate model (``dv/units/cdr/loop_design.py``,
run by hand as ``python3 dv/units/cdr/loop_design.py``). A word is sampled
with the code that holds the corrections of the words up to 13 before it (9
edges from the ADC input register to the code register, the front-end delay
D = 3 and the word itself), and the delay, not the detector, limits the
bandwidth.

The detector gain grows with the square of the level spacing and with the
slope of the equalized pulse, so it depends on the channel. The model takes
the detector curve of the channel of the jitter runs (12 dB loss, amplitude
24, a = 0.4, MMSE taps, levels +-24 and +-71), computed with the serial DFE
decisions. Its slope at the null is 7,144 per word per code step before the
trim, 0.43 of the 16,695 of the raised-cosine pulse at the reset levels that
the earlier gains were set for. With decisions the output peaks at about
59,000 a word 0.19 UI early and 53,000 a word 0.16 UI late, and falls back to
0 near 0.27 UI either side, because the decisions fail there. With ideal
decisions it stays linear beyond 0.4 UI. The late side is the lower one, which
is why a late step takes longer to correct.

Why the 1 MHz target was missed
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

We recorded the offset of every word from its eye centre through the
low-latency 1 MHz run with the earlier loop (kp 2, ki 11, no trim or direct
term). The tracking error had 0.16 UI amplitude at 1 MHz, an error transfer
of 0.65, 0.36 UI pp, and its histogram piled up at plus and minus 0.15 UI. The
word-rate model with the curve above and the same gains gives 0.65 and
0.34 UI pp. The loop model of those gains predicted 0.24 and 0.12 UI pp
because it assumed 2.3 times the detector gain. So the crossover was 1.8 MHz
rather than 4.3 MHz, and at the extremes the error reached the detector peak,
where the largest proportional correction (0.20 to 0.22 steps a word) is below the
slope of the jitter (0.24 steps a word). The 20 MHz run passed because the
loop does not track 20 MHz with either gain, so its residual is the jitter
itself (0.1 UI pp). The density gate never acted (random data has about 96
transitions a word against the floor of 16), and the step limit was never
reached.

Gains
~~~~~

The fix is a loop gain set for the signal, with finer steps, and a loop shape
that gives more gain at 1 MHz within the delay:

- The trim scales the reference table, so it costs no edge and every gain
  has a resolution of 1/16 to 1/31.
- The integral path has its zero near 2.4 MHz (ki = kp + 5), so the loop is of
  second order up to the crossover and has about 4 times the gain of a
  first-order loop at 1 MHz.
- The direct term (lead 2, four times the proportional gain) enters the code
  without being integrated. It gives the phase lead that the integral path
  takes away near the crossover, so the phase margin stays near 32 degrees and
  the error peaking near 6 dB.

The trim follows the level spacing s by the rule
(16 + gain_trim) x 2^-kp = 7.5 x (48 / s)^2, that is gain_trim 14 with kp 2
at s = 48, and gain_trim 1 with kp 2 at s = 64 (the reset levels). While the
sequencer is enabled it drives the trim from the learned spacing by this rule
for kp 2 (sequencer note nrx_seq, Gain trim). The ``gain_trim`` that
software writes applies when the sequencer is disabled or ``trim_manual`` is
set, and software that programs other shifts uses it. The sequencer passes
the other gain fields through. The two settings have the same reset values. With ki one lower (ki = kp + 4) the phase margin falls to 8
degrees, so a faster integral path is not offered.

.. list-table::
   :header-rows: 1

   * - Setting at s = 48
     - trim, kp, ki, lead
     - Gains a word (prop, integral, direct)
     - Crossover
     - Phase margin
     - Peaking
   * - slow and fast
     - 14, 2, 7, 2
     - 0.051, 0.0016, 0.20
     - 3.6 MHz
     - 31 degrees
     - 5.9 dB
   * - earlier loop
     - none, 2, 11, none
     - 0.027, 0.00005, 0
     - 1.8 MHz
     - 66 degrees
     - 0.5 dB

At 0.7 and 1.4 times the gain the phase margin stays at 30 degrees and the
error transfer at 1 MHz is 0.23 and 0.10. The price of the gain at 1 MHz is
the error peaking near the crossover: jitter near 4 MHz is tracked with an
error about twice its amplitude. The figures of the model and of the lane are
in the jitter tracking table under Verification.

Acquisition. The proportional path corrects at most half a step a word and
the drift at 200 ppm is 1.64 steps a word, so acquisition uses the frequency
search, with the fast setting and the integral path off until the search
locks and the slow setting with the integral path after it. On the
acquisition channel (30 dB SNR) with the search at its reset values (50 ppm
grid, 384-word dwell, limit 1,536) and the lock error at a quarter of the
level spacing, the model settled (error within 0.1 UI for the last 2,000 of
20,000 words) from 8 start phases at each of -200, -100, +100 and +200 ppm,
the latest at word 8,849, against the target of 20,000. The phase-lock
indication at its reset values (256 words, threshold 1,024) rose at word
9,471 at the latest, and in none of the 32 runs before the error had settled.
A first version of the search loaded the best point at the end of the survey.
In the model the loop then rested at the false null near 0.43 UI from every
start phase at +200 ppm and from 6 of 8 at -100 ppm, and the indication
reported lock there, which is why the search now locks on a point it holds.

Loop delay. The 9 edges are edge 1 to edge 7 for the ADC interface, the FFE
and the DFE, and edges 8 to 10 here. The products need the decisions of edge
7, and edges 8 and 9 each hold most of the 2.41 ns period (the products with
their reduction, and the final sum with the shifts), with the accumulators of
edge 10 behind them, so no edge could be saved without a new detector. The direct term gives the loop about what two words less
delay would give at 1 MHz.

Timing
------

The decisions reach the unit two edges after y, so the sum is regrouped by
reference to leave a single product per slot behind the decisions:

.. code-block:: text

   S = v * y(0) * q(-1) + sum of w(k) * q(k) over k = 0 .. P-1
   w(k)   = y(k+1) - y(k-1)      for 0 < k < P-1
   w(0)   = y(1) - v * y(-1)
   w(P-1) = -y(P-2)

where v is 1 when the previous word was valid. Edge 7 forms the weights w(k)
from y (slot 0 holds y(1), and y(-1) is taken off at edge 8) and the 16 scaled
references. Edge 8 selects q(k) from the decisions, multiplies it by w(k) with
radix-4 digits of the
weight, and reduces the digit rows of each group of G slots, with the boundary
product in group 0, by full adders to a sum row and a carry row, and one more
row of full adders takes each two groups to three rows. No carry-propagate add
is left at edge 8. The decisions come from the DFE's output register, which
has many loads in the long-reach build, so at edge 8 they drive only the
selection of q(k) and the transition count. The slicer errors are formed at
edge 9 from a copy of the decisions, y, the reference table and
``lock_error`` registered at edge 8, and counted at edge 10, so the count of a
word reaches the search one edge after its proportional term. Flags and count
in one edge missed the clock in the unit alone by 159.3 ps. Edge 9 reduces the rows of all groups to two the same way, adds them, and applies the gate, the shifts and the
clamps. Each saturation tests the bits of the unshifted sum above its shift
plus its width, so the test runs beside the shifter rather than after it. The
integral term is registered as Sg >>> (ki + 4), saturated to 21 bits (which
leaves every clamped frequency unchanged), and bit ki + 3 of Sg, and edge 10
adds that bit as the carry of the frequency sum, so the rounding puts no add
at edge 9. Edge 10 holds the
three-input add of θ, the four-input add of the code, the 6-bit wrap test
and the frequency clamp. The candidate frequencies (written value, grid
value, accumulated value) are each clamped before the search decision selects
one of them. The count of a point that ends (t) is compared with the best
count and with ``lock_limit`` beside the dwell compares, so the end of a point
only selects at edge 10. The phase-lock window adds a 16-bit term to a 31-bit
sum and compares the magnitude with the threshold shifted by the window, and
sits off the loop path.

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
     - every edge matches the reference (code, phase, frequency, wrap, search
       lock, best count, phase lock, low density)
   * - unit testbench at P = 128, seed 7
     - ``make test TESTS=cdr_unit_full_width``
     - every edge matches the reference
   * - step limit, frequency range, wrap events, datapath-reset hold at P = 4
     - ``make formal-cdr_step``
     - proved by k-induction at depth 4, and each wrap direction and a step of
       4 each way reached in the cover task
   * - loop latency in both builds
     - ``make test TESTS='top_cdr_loop_latency_*'``
     - the code changed 9 edges after the ADC input edge, 12 words with
       D = 3, against 12
   * - wraps at +-300 ppm, one level for 2,000 words at 200 and 300 ppm,
       manual slews across the wrap at D = 0 to 3
     - ``make test TESTS='top_cdr_*'``
     - 19 of 21 runs pass, every slip flagged, and the lane trace equals the
       bit-accurate model on every edge. The two ``top_cdr_wrap_*_p300_late``
       runs fail since the sequencer registers the clock-recovery fields
       (404dbb3): the loop starts 0.271 UI late (0.240 before), beyond the
       basin of the eye centre, and rests at the false null 0.334 UI late
       with 137,728 (low-latency) and 140,000 (long-reach) symbol errors
   * - stay-put at a = 0.5 without clipping
     - ``make test TEST_LIST=dv/tests_slow.list TESTS='top_cdr_target_*'``
     - low-latency: no error and no wrap in 10,812 words. Long-reach: 318
       wraps, because the eye centre sits at code 0, and all 225 errors within
       4 slots of a slip. The clipped runs are known failures (SER 0.14 to
       0.16 from clipping)
   * - acquisition at +-200 ppm with the survey and approach, low-latency
       build, 4 of the 16 start phases
     - ``top_cdr_acquire_ll_p200`` and ``top_cdr_acquire_ll_m200``
       (``dv/tests_slow.list``), run with ``starts`` set to 4 in the
       generated limits file, because the 16 starts take about two hours
     - every start locked, the search after 9,222 (+200 ppm) and 6,922 words
       (-200 ppm), the test's lock criterion at 8,544 words at the worst,
       against 20,000. The long-reach runs and the other 12 starts were not
       run with this search
   * - start-up under the sequencer on the flat channel with the 45 GHz
       limit, both builds, +-200 ppm
     - ``make test TEST_LIST=dv/tests_slow.list
       TESTS='top_seq_acquire_*_flat_bw45_*'``
     - all four reach data mode on the line's grid point with no symbol error
       in 128,256 symbols and latency N, and the traces equal the model. The
       phase step ended after 9,884 (low-latency +200 ppm), 12,572
       (low-latency -200 ppm, after a second survey), 9,884 (long-reach
       +200 ppm) and 7,580 words (long-reach -200 ppm), against 20,000, each
       after one kick
   * - start-up under the sequencer on the flat, 12 dB and 22 dB channels,
       both builds, +-200 ppm
     - ``make test TEST_LIST=dv/tests_slow.list TESTS='top_seq_acquire_*'``
       for the flat, loss12 and loss22 lines
     - all twelve reach data mode on the line's grid point, SER 1.5e-4 at the
       most. The eight flat and 12 dB lines pass. The four 22 dB lines fail on
       one error of the sequencer's bound checker about the gain trim with the
       sequencer disabled, outside the clock recovery, and their traces were
       not compared
   * - jitter tracking in both builds
     - ``make test TEST_LIST=dv/tests_slow.list TESTS='top_cdr_jitter_*'``
     - see the table below
   * - timing at the ASAP7 slow corner, 415.04 MHz
     - ``make synth-unit UNIT=nrx_cdr``, ``make synth-nrx_top_ll``,
       ``make synth-nrx_top_lr``
     - no negative slack in the unit alone: +101.2 ps (the search's
       frequency load, ``freq_q``), edge 9 +204.0 ps, edge 8 +425.5 ps. In the
       long-reach build before the grid order changed (55ca55d) edge 8 has
       +101.2 ps (it was -10.0 ps), ``freq_q`` +111.1 ps and ``wrap_q``
       +92.0 ps, and in the low-latency build with the present search
       ``freq_q`` has +54.8 ps. The build figures are in the synthesis notes
   * - loop design figures in this page
     - ``python3 dv/units/cdr/loop_design.py``, run by hand and not by a make
       target
     - as given in Loop design

The testbench drives random words, register fields (the trim and the leads
among them), manual mode, frequency writes and datapath resets, then runs
3,000 words of one level under a frequency at the limit in each direction, a
manual slew toward random codes, three frequency searches and a latency step.
The searches keep the words of one grid point clean and the others noisy,
keep two points clean for a tie, and in the third search make a whole survey
fail the limit, then an approach fail on a noisy dwell and again on the dwell
after its kick, before a survey and an approach that fail once and lock after
the kick. Its reference is written from this page, one word at a
time. It also checks the step limit and the wrap rule from the code alone,
and it requires wraps in both directions, the frequency at both limits, wraps
in the one-level section, manual steps, a manual edge that moves a held
direct term into the phase, and phase-lock windows that pass, fail the bound
and fail on a gated word, with the indication both rising and falling. Apart
from the reference, it checks that each search locks on the clean point (the
earlier one of the tie) with a best count of 0, exactly (13 + j + 1) x 64
edges after its first edge (3 x 13 + 2 x 4 dwells for the third), that the
frequency returns to 0 after the failed survey and the failed approach, that
the two kicks took 8 edges each, and that the phase lock never reads 1 while
the search is set. The latency step
changed the code 9 edges after the ADC input edge of the word, which with
D = 3 is 12 words against the limit of 12.

The proof harness ties the port reset low in the first cycle only and leaves
every other input free, including the datapath reset and every register
field. The same properties are concurrent assertions in the unit, with two
more: the code equals bits 21:16 of θ + h, and a kick edge outside manual
mode steps the code by exactly +4.

Jitter tracking
~~~~~~~~~~~~~~~

The jitter runs track the 12 dB channel from word 0 with the gains of the
level-spacing rule (trim 14, kp 2, ki 7, lead 2) and switch the jitter on at
word 5,000. The tracking error is the component at the jitter frequency of
each word's offset from its eye centre, over whole periods from 300 words
after the jitter starts, divided by the jitter amplitude. The BER ratio
compares the bit errors of the 8,860 words with jitter with those of the
4,000 words before it, at 18.5 dB SNR (low-latency) and 17.5 dB (long-reach),
so the jitter-free run has 233 and 632 bit errors. The requirement (ratio at
most 2) applies at 1 MHz and 20 MHz. The 0.3 MHz and 4 MHz runs check the
tracking error against a bound from the loop model and report the ratio.

.. list-table::
   :header-rows: 1

   * - Jitter
     - Model
     - Low-latency: error, residual, BER ratio
     - Long-reach: error, residual, BER ratio
   * - 0.5 UI pp at 0.3 MHz
     - 0.010
     - 0.012, 0.053 UI pp, 1.05
     - 0.011, 0.054 UI pp, 0.98
   * - 0.5 UI pp at 1 MHz
     - 0.152
     - 0.148, 0.117 UI pp, 1.33
     - 0.153, 0.124 UI pp, 1.16
   * - 0.1 UI pp at 4 MHz
     - 2.44
     - 2.41, 0.276 UI pp, 9.49
     - 2.33, 0.266 UI pp, 4.90
   * - 0.1 UI pp at 20 MHz
     - 0.97
     - 1.005, 0.131 UI pp, 1.86
     - 1.005, 0.131 UI pp, 1.51

Both targets are met in both builds. The low-latency ratio at 20 MHz (1.86)
leaves little margin. Jitter near the crossover is amplified, so 0.1 UI pp at
4 MHz raises the BER five to ten times. The requirements name no amplitude
there, but a jitter-tolerance mask that falls as 1/f from the 1 MHz point
would ask for about 0.125 UI pp at 4 MHz, which this loop does not track
within a ratio of 2. A setting with less peaking (ki = kp + 6, lead 3: 59
degrees, error 1.07 at 4 MHz in the linear model) gives 0.26 at 1 MHz instead
of 0.15 and is expected to miss the 1 MHz target.

Known limits
------------

- Jitter near the crossover is amplified (5.9 dB of peaking in the model),
  so the tracking error at 4 MHz is about 2.4 times the jitter. This is the
  cost of the gain at 1 MHz with 13 words of delay, and software can trade it
  back with ki = kp + 6 and lead 3 where the 1 MHz target does not apply.
- The loop gain follows the square of the level spacing and the slope of the
  equalized pulse, and only the first is corrected by the trim rule. The gains
  were set on the 12 dB channel of the jitter runs. At 0.7 and 1.4 times that
  gain the model keeps 30 degrees of phase margin.
- The trim rule reaches only spacings from 47 to 64 at kp 2. Below 47 the
  trim stays at 15 and the loop gain falls as (s / 47)^2, to about 0.1 of the
  design at s = 15 (the levels -23, -7, 7 and 23 of
  ``top_seq_enable_only_ll_loss22_p200`` when it fails), and even kp 0 with
  trim 15 gives 31 against the 77 that the rule asks there. Such a
  loop is too slow for the loop design above, and the spacing has to be
  brought into range ahead of the clock recovery.
- The low-latency 20 MHz run passes with a ratio of 1.86 against 2.
- The detector is unchanged, so its output still peaks at about 0.15 UI either
  side of the null and is lower on the late side. The loop keeps the tracking
  error within that range at the target jitter, but a phase step beyond it is
  corrected more slowly late than early.
- The loop delay is unchanged at 9 edges (see Loop design).
- The search always surveys the whole grid and then walks back to the best
  point, so acquisition takes at least (2n + 2) x D words even when the first
  point is right, and up to 2 x (2n + 1) x D + D at the first attempt.
- The kick only acts in the approach. A survey whose dwell on the line's
  point rests at the false null counts it as poor, ranks a wrong point first
  or fails the limit, and only the next survey can find the line. In
  ``top_seq_acquire_ll_flat_bw45_m200`` the first survey's dwell on the line's
  point failed 2,951 slots at the false null and its best point (1,875) was
  over the limit, the second survey found the line with 0 failures, its
  approach fell into the false null again (3,142) and the kick locked it, after
  12,572 words. Two surveys that miss the line would pass the lock budget of
  20,000 words. With ``lock_limit`` at 65535, as the sequencer drives it
  while the start-up aid is due, such a survey goes on to its best wrong
  point, and a point where the phase turns fails about as often on every
  dwell (1,800 to 2,500 here), so its repeated dwell passes the bound of
  1.5 b + D/2 and the search locks there. A test of b against the other
  points of the survey would reject it, but it would also stop the first
  search on the closed eye of the reset coefficients from ending, which the
  sequencer relies on, so it was not built.
- Tracking has no escape from a false null, so a loop that starts more than
  about 0.25 UI from the eye centre on the 12 dB channel can rest 0.33 UI
  late for good (the two late wrap runs above). The phase-lock indication
  does not see it.
- The phase-lock indication tests the net phase movement only. A loop that
  slips cycles steadily, or rests at a false null, also shows a small net
  movement, so the indication relies on the search locking at a point where
  the loop has pulled in.
- The clock recovery does not acquire the 30 dB channel of the start-up runs
  (``top_seq_acquire_*_loss30_*``), and no change of the search fixes it. See
  30 dB channel below.
- The search and the indication were modelled only with the detector curve of
  an open eye (the 12 dB channel with its designed taps). On a closed eye,
  such as the reset coefficients on a lossy channel, the repeated-dwell bound
  of 1.5 b and the phase-lock threshold have not been checked.
- The search's frequency load (``freq_q``) is now the clock recovery's
  tightest stage in the low-latency build (+54.8 ps), and the long-reach
  build has not been synthesized with the present grid order.

30 dB channel
~~~~~~~~~~~~~

With the coefficients that the start-up runs program on the 30 dB channel,
every grid point fails 30 to 35% of its slots. We computed the slicer
failures and the detector output against a fixed sampling phase at the
symbol rate, with the programmed taps and the serial DFE on the line's pulse
response at 30 dB SNR and 4,000 symbols a phase
(``python3 dv/units/cdr/eye_study.py --cfg NRX_CFG_LR``, with ``--unclipped``
for the scaled taps, run by hand and not by a make target). The programmed
design has its main tap at 256 and the two taps
after it clipped to +511 and -512, and the eye is closed at every phase of
the UI:

.. list-table::
   :header-rows: 1

   * - Coefficients
     - Failures at the best phase
     - Failures elsewhere
     - DFE symbol errors at the best phase
   * - programmed, long-reach (clipped, a = 141/128)
     - 0.33
     - 0.33 to 0.36
     - 0.67
   * - programmed, low-latency (clipped, a = 138/128)
     - 0.30
     - 0.30 to 0.33
     - 0.64
   * - scaled so that no tap clips, long-reach (main tap 98, a = 142/128)
     - 0.001
     - 0.02 to 0.04 at 4/64 UI, over 0.26 beyond 8/64 UI
     - 0.000
   * - scaled so that no tap clips, low-latency (main tap 117, a = 139/128)
     - 0.001
     - 0.04 to 0.05 at 4/64 UI, over 0.27 beyond 8/64 UI
     - 0.000

So the failure count cannot tell the frequency from the programmed taps, and
the reference of the lock test (r = L(d(k)) + a L(d(k-1)) from the DFE
decisions) is right once the eye is open. With the unclipped taps the
detector has its null within 1/64 UI of the eye centre. Outside about
8/64 UI either side its output is negative everywhere (the decisions fail),
so the loop turns the phase earlier until it meets the null from the late
side, from any start phase, and there is no false null.

We ran the two +200 ppm start-up lines with the unclipped taps programmed
(the lines of ``top_seq_acquire_{ll,lr}_loss30_p200`` with the taps of the
float model's fixed-point design, RTL 590d324). The survey now separates the
line: its point fails 218 (low-latency) and 237 (long-reach) slots against
5,900 to 9,700 for every point but its neighbour, and the neighbour at
250 ppm fails 513 and 218, because the proportional path holds 50 ppm there.
The long-reach search therefore locked on 250 ppm. In tracking the lane
still fails:

- low-latency: data mode after 11,296 words on the right point, then 2,571
  symbol errors in 128,256 symbols (SER 2.0e-2) against 1e-3. The offset from
  the eye centre had a standard deviation of 0.06 UI in data mode, as wide as
  the eye, and the frequency drifted from 197.9 to 187.6 ppm.
- long-reach: in the phase step the integral path swung the frequency
  between 177 and 210 ppm, and a few hundred words into data mode the loop
  slipped and the integral path ran to the frequency limit (300 ppm) within
  200 words, SER 0.20.

The detector's output on failed decisions is biased, so the integral path
runs away as soon as the loop leaves the eye. Holding the integral path on
words with many slicer failures would stop the run-away, and a lower tracking
gain would narrow the phase spread, but neither was built or run, and the
eye at 30 dB is too narrow for the present gains. The taps that the
start-up runs program must first be scaled so that none clips.

