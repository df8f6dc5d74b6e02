nrx_cdr
=======

The clock recovery turns the equalized samples y and the tentative decisions
d of every word into the 6-bit interpolator code. A Mueller-Muller detector,
referenced to the 1+aD target and scaled by a gain trim, is summed over all P
slots of a word. A proportional path and an integral path feed a phase
accumulator and a saturating frequency accumulator, and a direct term, which
is not accumulated, is added on the way to the code. A frequency search finds
the line's frequency before tracking starts, and a phase-lock indication tells
the sequencer when tracking has settled. Two modes serve the start-up: the
sweep turns the code at a fixed rate while the sequencer compares the presets,
and the integral trust gate keeps words with many slicer failures out of the
frequency. The code conventions, the slip rule and the loop bound are those of
the architecture notes (Clock recovery and slips).

Ports
-----

=================  ===  ======================  ==============================================
Port               Dir  Type                    Description
=================  ===  ======================  ==============================================
``clk_i``          in   logic                   word clock
``rst_ni``         in   logic                   synchronized port reset, active low
``dp_rst_ni``      in   logic                   datapath reset, active low, synchronous
``y_i``            in   ``y_word_t``            equalized word, registered at edge 5
``dec_i``          in   ``dec_word_t``          tentative decisions, registered at edge 7
``table_i``        in   ``nrx_level_table_t``   level tables, only ``reference`` is used
``ctrl_i``         in   ``nrx_cdr_ctrl_t``      register fields
``code_o``         out  6 bits                  interpolator code, registered at edge 10
``wrap_o``         out  ``nrx_wrap_t``          wrap event, registered with the code
``stat_o``         out  ``nrx_cdr_stat_t``      status fields, registered
=================  ===  ======================  ==============================================

Pipeline
--------

Edges are counted from the edge that registers the ADC word (edge 1).

====  ========================================================================
Edge  Registered
====  ========================================================================
6     y and its valid bit, ``table_i.reference`` (the edge at which the DFE
      samples the speculative thresholds of the same word)
7     y again, the reference table again and scaled by the gain trim, the
      slot weights w(k) formed from y alone
8     detector sums of each group of G slots (G = 4, or P when P < 4) in
      carry-save rows, transition count, valid bit, the word's last scaled
      reference and decision, and a copy of the decisions, y, the reference
      table and ``lock_error`` for the slicer errors
9     detector sum, gating, proportional, direct and integral terms, slicer
      error flags
10    phase accumulator, code, held direct term, wrap event, frequency
      accumulator, search state, phase-lock window and ``phase_locked``,
      failure count of the word (used by the search on the next edge and
      read as ``word_failures``)
====  ========================================================================

The loop takes 9 edges from the ADC input register to the code register. With
the front-end delay D = 3 the changed code reaches the ADC 12 words after the
word that produced it, which is the limit.

Detector
--------

For slot k of a word:

.. code-block:: text

   r(k) = reference[d(k-1)][d(k)]           10 bits signed, the word's own table
   q(k) = r(k) * (16 + gain_trim)           15 bits signed, gain_trim 4 bits unsigned
   e(k) = y(k) * q(k-1) - y(k-1) * q(k)     y 8 bits signed, e 23 bits
   S    = sum of e(k) over k = 0 .. P-1     exact, 23 + log2(P) bits

Slot 0 uses the last y, reference value and decision of the previous valid
word (decision 0 after a datapath reset), and q(-1) was scaled with the
previous word's trim. When the previous word was not valid, e(0) is 0 and
slot 0 counts no transition. e is positive when the sampling instant is early,
and a positive S raises the code, which samples later.

The transition count T is the number of slots with d(k) different from
d(k-1), slot 0 counted only after a valid word. The detector output is
Sg = 0 when the word is not valid, T < ``density_floor``, ``freeze``,
``manual`` or ``sweep``, and Sg = S otherwise.

For timing, the sum is regrouped so that the decisions, which arrive two edges
after y, select a single product per slot:

.. code-block:: text

   S      = v * y(0) * q(-1) + sum of w(k) * q(k)
   w(k)   = y(k+1) - y(k-1)   for 0 < k < P-1
   w(0)   = y(1) - v * y(-1),   w(P-1) = -y(P-2)       v = 1 after a valid word

The sums are exact two's complement, so the regrouping does not change S.

Loop filter
-----------

Both accumulators hold code steps with 16 fraction bits. The gains are
(16 + gain_trim) x 2^-(shift + 4), the factor 16 + gain_trim being in S
already. The proportional shift is taken down by the lift L, which is 0 at
P = 128 and 2 at P = 8 (Loop gains, Small words).

.. code-block:: text

   kp, ki, lead = fast ? (kp_fast, ki_fast, lead_fast) : (kp_slow, ki_slow, lead_slow)
   FREQ_MAX     = floor(P * 300e-6 * 64 * 2^16)           300 ppm, 161061 at P = 128
   sat16(x)     = clamp(x, -32768, +32767)
   L            = floor(log2(128 / P) / 2)
   prop         = sat16(Sg >>> (kp + 4 - L))
   direct       = (lead = 0) ? 0 : sat16(Sg >>> (kp + 4 - lead))
   integ        = (integral_en and not search) ? (Sg + 2^(ki+3)) >>> (ki + 4) : 0

The proportional and direct terms take the floor. The integral term rounds
half up, because a floor there would accumulate half an LSB a word in f and
drift the phase while the detector is gated.

At edge 10, with θ the 22-bit unsigned phase accumulator, f the signed
frequency accumulator, h the 22-bit term held in the code (the direct term
and the wrap offset k, 0 after reset) and ``code`` the present ``code_o``:

.. code-block:: text

   manual:          step = clamp(((manual_code - code + 32) mod 64) - 32, -4, +4)
                    a = step * 2^16,  b = h,      h' = 0
   sweep:           a = 3 * 2^16,     b = h,      h' = 0
   search kick:     a = 2^16,         b = h + f,  h' = 0
   tracking kick:   a = 2^16,         b = h + f,  h' = 0
   else:            a = prop,         b = f,      h' = direct + k * 2^16
   θ'    = (θ + a + b) mod 2^22
   code' = bits 21:16 of ((θ + a + b + h') mod 2^22)
   f'    = clamp(f + integ, -FREQ_MAX, +FREQ_MAX)

The wrap offset k holds a resting code at its side of the wrap and limits
every tracking move to 4 steps. With r the loop's own code and F_REST the
frequency of ``NRX_CDR_REST_PPM`` (10 ppm, 5368 at P = 128):

.. code-block:: text

   r = bits 21:16 of ((θ + prop + f + direct) mod 2^22)
   d = ((r - code + 32) mod 64) - 32
   t = -code            when |f| < F_REST, code <= 3 and r = 63
       63 - code        when |f| < F_REST, code >= 60 and r = 0
       d                otherwise
   k = ((clamp(t, -4, +4) - d + 32) mod 64) - 32

So code' = code + clamp(t, -4, +4), and code' is still bits 21:16 of θ' + h'.
Outside the two hold cases k is 0 unless the loop's code moved more than 4
steps from the code, which only a release from the hold or a start state can
give, and |k| then shrinks on every word. The RTL forms d from one sum with
code x 2^16 taken off, beside the sum that gives r. The hold is off at 10 ppm
and above, because against a moving line each hold pushes the integral path.
With it on at every frequency, the P = 8 flat-line start-up at 0 ppm
(``top_startup_enable_only_lr_p8_flat_bw45_19lsb``) settled to a data-mode
frequency of 1.13 ppm against its 1 ppm bound after a search that locked at
-150 ppm.

Manual mode moves the held term into θ, so the code steps by exactly
``step`` and takes the shorter way round (a distance of 32 goes down). The
sweep does the same with a step of exactly +3 (``NRX_CDR_SWEEP_STEP``), which
crosses a UI in 22 words and, against a line of up to 200 ppm (1.64 steps a
word), in at most 47. Manual mode wins over the sweep and the sweep over both
kicks. Either kick moves the code by 1 + f steps a word, which is under 4, and
over 32 edges by 32 steps more than f alone would, which is half a UI against
a line that f tracks. A tracking code moves by clamp(t, -4, +4), and a
manual, sweep or kick step by at most 4 + f, under 4 x 2^16 with f at most
161061, so the step limit of 4 codes holds by construction.

A wrap is flagged on the edge that loads code':

.. code-block:: text

   u      = (code' - code) mod 64
   carry  = 1 <= u <= 4 and code' < code       wrap, repeat_dir = 1
   borrow = 60 <= u <= 63 and code' > code     wrap, repeat_dir = 0

``repeat_dir`` is 1 on every edge but a borrow. Because the code moves by at
most 4, the RTL forms the same two flags from the ends of the code range alone
(carry when code >= 60 and code' <= 3, borrow when code <= 3 and code' >= 60),
which keeps a subtract off the edge-10 path behind the phase sum.

The frequency accumulator at edge 10, highest priority first:

#. datapath reset asserted: hold,
#. ``freq_write``: load ``clamp(freq_value, -FREQ_MAX, +FREQ_MAX)``, the value
   taken as 24 bits signed,
#. ``search``: the value of a pending search load, else hold,
#. ``sweep``, a tracking kick, or ``trust`` with F > ``trust_limit`` and the
   lean flag E clear: hold,
#. otherwise f'.

F is the failure count of the word whose integral term arrives at this edge
(the slicer-error test of the search below), and E is the lean flag of the
phase lock before this edge (Phase lock). With ``trust`` set the integral
path therefore skips every word with more than ``trust_limit`` failures
unless the gate is released (E), while the proportional and direct terms
of that word still move the code. The
θ add of a frequency-write edge uses the old f. f holds in manual mode,
because the detector is gated, and in sweep mode from its first edge.

Frequency search
----------------

The proportional path cannot follow 200 ppm (1.64 code steps a word), so the
unit searches the frequency while ``search`` is set. The integral term is then
0, the proportional path runs, and f steps through a grid in this order:

.. code-block:: text

   0, +s, +2s, ... , +ns, -ns, ... , -2s, -s      s = search_step
   n = 0 when s = 0, otherwise n = floor(FREQ_MAX / s)

Every point but -ns is entered from its neighbour, so the loop starts it
with the phase it held one step away, on the slope of the detector beside
the eye centre. The negative half runs upward so that a pass ends at -s and
the next pass, or the approach, enters +0 from there. On a line at the grid
point itself the proportional loop holds its phase, and on a closed eye the
detector has a flat region off the centre in which it does not pull, so a
point entered from an unrelated phase can stay in that region for its whole
dwell (start-up notes, Presets and frequency acquisition).

A frequency in code steps a word grows with the P symbols of a word, so the
clamp and the reset of ``search_step`` (50 ppm, floor(P x 2^21 / 10^4)) are
set from ppm for the configuration. They are 161,061 and 26,843 at P = 128 and
10,066 and 1,677 at P = 8, and the reset grid has n = 6 in both. The
frequency register and the grid sum keep the widths of P = 128. A point of a
single step is clamped, so a step written above the clamp of a small P gives
the grid 0, +FREQ_MAX, -FREQ_MAX.

Each point is held for D = max(``search_dwell``, 1) edges. Its failure count
is the number of slots, over the second half of the dwell, whose slicer error
``|y(k) - r(k)|`` (y sign-extended to 10 bits, compared unsigned with the
8-bit ``lock_error``) is above ``lock_error``. A word that was not valid at
edge 9 counts P failures, and so does every word after a datapath reset until
a valid word's count is registered.

A survey visits all 2n + 1 points and keeps the lowest count b and its point.
If b is at most ``lock_limit``, an approach walks the grid again from 0 and
stops at the best point. The search locks at the end of that dwell if its
count is at most R = b + b/2 + D/2. Otherwise the search kicks the phase by
half a UI and dwells on the best point once more (retry), and locks if that
dwell passes the same test. A failed retry, or a survey whose b is over the
limit, starts a new survey. The kick exists because the proportional loop has
a false null of the detector about half a UI from the eye centre on some
channels, and a kick of half a UI takes it from there to the centre.

State: active, approach, retry and locked bits, dwell index i (16 bits),
failure sum c (24 bits), present point (magnitude m and sign), best count b
(24 bits) and best point. At edge 10, with the datapath reset released, first
rule that applies:

#. ``search`` clear: the state clears (present and best point +0, b = 0).
#. not active: active is set, approach and retry clear, f loads 0, i, c and
   the present point clear.
#. locked: the state holds.
#. otherwise, with half = ``search_dwell >> 1`` and last = D - 1:

   .. code-block:: text

      t = min(c + (i >= half ? F : 0), 2^24 - 1)       F = failure count of the word
      if i < last:  i' = i + 1, c' = t
      else:         the point ends with count t, i' = 0, c' = 0

A point that ends in a survey becomes the best point with b' = t when it is
the first point (m = 0) or t < b, so a tie keeps the earlier point. Then the
next point loads and f is to take its value, or after the last point the present
point returns to +0, f loads 0, retry clears, and approach is set when
b' <= ``lock_limit`` (otherwise a new survey starts).

A point that ends in an approach leaves b and the best point alone. With the
unsaturated sum c + (i >= half ? F : 0):

- best point, sum at most R: locked is set and f holds,
- best point, sum above R, retry clear: retry is set, the point and f hold,
- best point, sum above R with retry set, or the last point: approach and
  retry clear, the present point returns to +0 and f loads 0,
- otherwise the next point loads and f takes its value.

The kick is on when ``search`` is set at edge 10 and, before the edge, the
search is active, in an approach, with retry set, not locked and i < 32. It
takes the first min(D, 32) edges of the retry dwell, so with D >= 32 it moves
the sampling instant half a UI against a line at the best point's frequency.
Against a line half a grid step (25 ppm) from that point the kick is off by up
to 0.10 UI at P = 128. A grid load on a kick edge still takes place.

The search registers each load of f and its value at edge 10, so f takes a
grid point, or 0 at a restart and at the start of a search, on the edge after
the one that ended the point. A datapath reset clears a pending load. The lock
timing is the same as with a direct load.

R is a 26-bit register loaded at every edge 10 from the b before that edge and
the ``search_dwell`` of that edge. This matters only when D = 1.

The present point is last when s = 0, or when it is negative and m <= s.
After +0 comes +s, after +m comes +(m + s) when m + s <= FREQ_MAX and
-min(m, FREQ_MAX) otherwise, and after -m comes -(m - s). The tests use the
``search_step`` of the edge.

f holds between the edges that load a point and after a lock, so a frequency
write during a dwell stays until the next point loads. Clearing ``search`` or a
datapath reset clears the search state and ``search_locked`` and leaves f, so
the sequencer clears ``search`` and sets ``integral_en`` after a lock.
``search_best`` reads b. A search that locks at its first approach takes
(2n + 2 + j) x D edges for a best point of index j, 5,376 to 9,984 words at
the reset values, and one dwell more after a kick. The search never ends by
itself, and the sequencer's timer bounds it.

Phase lock
----------

The indication is the net proportional movement over a window of
W = 2^``phase_window`` words. A word is live when it was valid at edge 9 and
its detector output was not gated. Each window also sums F, the failure count
that the search adds on the same edge. State: counter j (15 bits, modulo
2^15), sums A (31 bits signed) and N of F, flag L that every word so far was
live, a flag H that the trust gate was over its limit (``trust`` and
F > ``trust_limit``) on every edge so far, registered totals T and NT, the
flags LT and HT, a test bit J, the flags S and SD of the last tested window
(stuck, and leaning downward), the lean flag E and a kick counter K. At
edge 10:

.. code-block:: text

   datapath reset, search, manual, sweep or freeze:
       j' = 0, A' = 0, N' = 0, L' = 1, H' = 1, J' = 0, K' = 0, E' = S' = SD' = 0,
       phase_locked' = 0
   K > 0 (tracking kick):
       K' = K - 1, j' = 0, A' = 0, N' = 0, L' = 1, H' = 1, J' = 0, E' = S' = SD' = 0,
       phase_locked' = 0
   otherwise, with p the proportional term, live the word's live bit and held
   the gate's over-limit test of the edge:
       if J = 1:      still = |T| < phase_threshold * W,  pass = LT and still
                      kick = pass and phase_locked and NT > (P * W) >> 3
                      phase_locked' = pass and not kick,  K' = kick ? 32 : 0
                      stuck = HT and not still,  down = T < 0
                      E' = stuck and S and down = SD,  S' = stuck,  SD' = down
       A1 = A + p,  N1 = N + F,  L1 = L and live,  H1 = H and held
       if j = W - 1:  T' = A1, NT' = N1, LT' = L1, HT' = H1, J' = 1,
                      j' = 0, A' = 0, N' = 0, L' = 1, H' = 1
       else:          j' = j + 1, A' = A1, N' = N1, L' = L1, H' = H1, J' = 0

A window is tested on the edge after its last word with the fields of that
edge, and ``phase_locked`` holds between tests. The comparisons are exact. The
first window starts after the last clearing edge, so ``phase_locked`` rises
W + 1 edges later at the earliest. The indication is meant for use with
``integral_en`` set. ``PHASE_LOCKED`` therefore reads 1 when the last window
passed and no tracking kick is running.

The tracking kick is the way out of the detector's false null. A loop resting
there passes the movement test while more than one slot in 8 fails the
slicer-error test, and a window that passes in that state after a pass before
it starts the kick. For 32 edges the code moves by one step plus the
frequency (loop filter above), which is half a UI against the line, and then
the windows start again. The kick counts slots whose error is above
``lock_error``, so its bound goes with the lock error of a quarter of the
level spacing (6 at the design spacing of 24). The start-up scheme first
kicked by +4 steps a word for 8 words without the frequency. The unit keeps its
kick of 32 edges, which moves the code half a UI against the line at any
frequency, and takes the scheme's bound. The start-up model now follows the
unit's kick (start-up scheme notes, Clock recovery).

The lean flag E releases the trust gate. A window is stuck when it fails the
movement test (whatever its live bit) and the gate was over its limit on
every one of its edges. Two stuck windows in a row that lean the same way
set E, and from the next edge the integral path takes every word until the
next test, a kick or a clear. A frequency that the gate holds off the line
shows as a static phase lean of the proportional path; that lean keeps
enough slots failing that the gate would never open, and no window passes
for the tracking kick. A single stuck window is the phase settling after a
kick or a step, whose lean is no frequency offset, so it releases nothing.

The bound of 1/8 was checked with a word-rate model of the loop (model test
``test_cdr_false_null.py`` in ``make test``), with the lock error at a quarter
of the spacing of each line's designed levels, started from -0.5 to +0.5 UI in
steps of 0.1 UI on the flat, 12 dB and 22 dB lines at 0, +-200 and +-300 ppm.
Without the kick 15, 23 and 11 of 55 starts rest at a false null on the three
lines. With it every start ends on the eye, on the 12 and 22 dB lines within
0.003 UI of the centre. No kick starts within 0.1 UI of the centre, under
0.5 UI pp jitter at 1 MHz or 0.1 UI pp at 20 MHz, or on a 12 dB line at
20 dB SNR, where 2.5% of the slots fail on the centre. The bound was not tuned
with lane runs.

Resets
------

``rst_ni`` clears θ, f, h, the code, the wrap event, the search state, the
phase-lock window and flag, R and every valid bit. The datapath reset register
changes after an edge R0, so ``dp_rst_ni`` falls between R0 and R0 + 1. The
pipeline valid bits, the previous-word valid bit and decision and
``low_density`` are cleared asynchronously and read 0 at R0 + 1. The word's
failure count is set to P asynchronously and reads P at R0 + 1. The wrap
event, the search state and the phase-lock state clear at every edge with
``dp_rst_ni`` low. θ, f, h and the code hold, so the code does not step and
no wrap is flagged. After the release the accumulator adds the frequency
alone, with a direct term of 0, until valid words reach edge 9. The y,
reference and sum registers are not reset.

Register timing
---------------

The fields and their reset values are in the register map (Block cdr). A word
that reaches the sampling edge on the edge after a field is written uses the
new value. The trim scales the table at edge 7, two edges before the shifts
are used.

=====  ==========================================================================
Edge   Fields sampled
=====  ==========================================================================
7      ``gain_trim``
8      ``lock_error``
9      ``freeze``, ``manual`` and ``sweep`` (gating), ``fast``, shifts, leads,
       ``integral_en``, ``density_floor``, ``search`` (integral gating)
10     ``manual``, ``manual_code``, ``sweep``, ``trust``, ``trust_limit``,
       ``freq_write``, ``freq_value``, ``search``, ``search_step``,
       ``search_dwell``, ``lock_limit``, ``freeze`` (phase-lock clear),
       ``phase_window``, ``phase_threshold``
=====  ==========================================================================

While the sequencer is enabled, the mode fields and the lock fields come from
its drive register (sequencer notes, Clock-recovery drive).

Loop gains
----------

The detector gain grows with the square of the level spacing and with the
slope of the equalized pulse, and the loop delay of 13 words (9 edges, D and
the word itself) limits the bandwidth. The gain group holds the spacing at
NRX_SPACING = 24 on every channel, so the gains are fixed design values and
the register resets carry them. The design is that of the start-up scheme
(Start-up scheme, Clock recovery): per-word gains of 0.051 (proportional),
0.20 (direct) and 0.0016 (integral) per code step of phase error at a detector
slope of 1,950 a word per code step, which is a proportional gain of 2.61e-5.
That gain was raised by (32/24)^2 = 1.78 from the design at a spacing of 32,
where kp = 0 with the trim at 0 gave 1.53e-5.

The shifts kp 0, ki 5 and lead 2 are already at their ends, so the raise is
taken by the trim. ``gain_trim`` resets to 12, which multiplies every gain by
28/16 = 1.75 and gives 2.67e-5 against the design's 2.61e-5 (2.3% high). The
trim is a fixed design value. No table maps the learned spacing to a trim,
and the sequencer does not drive it.

=====================  ======================  ===========================================
Quantity               Reset                   Per-word gain at 1,950 (design)
=====================  ======================  ===========================================
detector               ``gain_trim`` 12        factor 28 / 16
proportional           ``kp`` 0, both          0.052 (0.051)
direct                 ``lead`` 2, both        4 times the proportional, 0.208 (0.20)
integral               ``ki`` 5, both          the proportional / 32, 0.00163 (0.0016)
term limits            fixed                   +-0.5 code steps a word (16 bits)
=====================  ======================  ===========================================

The model of the start-up measures slopes of 1,788 (12 dB), 2,532 (22 dB) and
3,083 (30 dB) a word per code step with the chosen preset and the grid levels
at the lane's settled phase, so the loop runs at 0.94 to 1.61 times the design
gain on the lossy lines, within its margin of about 2 to 1. The flat line with
the 45 GHz limit settles early, where the slope is 724 and the loop runs at
0.38 times the design gain (Start-up scheme, What fails). The integral zero
near 2.4 MHz (ki = kp + 5) gives the gain at 1 MHz, and the direct term
restores the phase lead that the integral path takes near the crossover. With
ki = kp + 4 the loop is close to unstable.

The lock-test and lock bounds go with the spacing as well:

=====================  ======================  ===========================================
Field                  Reset                   Meaning at P = 128
=====================  ======================  ===========================================
``lock_error``         6                       a slot fails above a quarter of the spacing
``lock_limit``         1,536                   8 failures a word over the 192 counted words
``trust_limit``        P / 16                  8 failures in a word
``phase_window``       8                       256 words
``phase_threshold``    1,024                   net proportional movement below 4 code steps
tracking kick bound    fixed                   more than P / 8 failures a word on average
=====================  ======================  ===========================================

The start-up model runs its search with the same lock error, dwell and limit,
and 74 of its 75 starts reach the phase lock (Start-up scheme, Results). We did
not rerun that model for this change.

With the gain group frozen and the levels carrying a different spacing s, the
loop gain scales by (s / 24)^2, which software can correct with the trim and
the shifts.

Small words
~~~~~~~~~~~

The detector sums the P slots of a word, so at P = 8 every gain of a given
setting is a sixteenth of its value at P = 128. With the proportional and
integral gains both that low the loop is about four times less damped than
designed (the damping goes with the proportional gain over the square root of
the integral gain). The search hands over 100 to 150 ppm off a flat line, and
the frequency then rang over the whole data-mode hold. The proportional shift
is therefore lifted by L = floor(log2(128 / P) / 2), which raises the
proportional gain by 4 at P = 8 and restores the design's damping. The reset
shifts are the same in every configuration, so at P = 8 they give a quarter
of the design's proportional gain and a sixteenth of its integral and direct
gains.

The direct term is not lifted. It passes each word's detector noise straight
into the code, and at P = 8 a word carries four times the relative noise of a
P = 128 word. With both terms lifted by 4 the low-latency 12 dB lane line
(``top_lane_levels_ll_p8_loss12``) made 3 symbol errors away from slips and
6 slips in its hold, and with both lifted by 16 it made 2 such errors. With
the proportional term alone lifted it passes.

The lift was chosen with a word-rate floating-point loop at P = 8
(``make cdr-damping``), a sinusoidal detector whose slope falls from
0.37 to 0.14 of the design's over the first 4,000 words after the handover
(the flat line) or stays at 0.92 (12 dB), started 100 to 150 ppm off:

==================  =====  ====================  ========================
Case                Lift   Worst mean, ppm       Spread of the instant, UI
==================  =====  ====================  ========================
flat                1      96.8 (no pull-in)     0.334
flat                4      0.167                 0.0020
flat                16     0.072                 0.0017
flat, noisy         4      0.445                 0.0053
12 dB               1      0.873                 0.0124
12 dB               4      0.390                 0.0071
12 dB               16     0.192                 0.0132
==================  =====  ====================  ========================

The model does not pull in without the lift on the flat line, where the RTL
does, so its early slope is lower than the RTL's. It shows the direct term's
lift only as a small rise of the spread (0.0071 to 0.0074 UI at 12 dB), and
the choice to leave the direct term comes from the RTL lane run.

With the lift the 24 P = 8 lines of the flat line in the slow start-up
matrix pass (verification notes, Unattended start-up). The phase lock can
take longer, because the larger proportional term moves more within a
window. In ``top_seq_swap_at_preset_lr_p8`` PHASE lasted about 512 words (seed 1)
and 1,536 words (seed 3), where it lasted about 256 before.

Results
-------

============================================================  ==============================================  =======================================================================================================================================================================================
Check                                                         Make target                                     Result
============================================================  ==============================================  =======================================================================================================================================================================================
unit testbench, P = 8, seeds 1 to 4 and a random start state  ``make test TESTS='cdr_unit*'``                 every edge equals the reference, sweep, trust gate and its release included
unit testbench, P = 128                                       ``make test TESTS=cdr_unit_full_width``         every edge equals the reference
search pass order, model                                      ``make test TESTS=model_test_cdr_model``        every point of two passes but -ns entered from a point one step away
step limit, frequency range, wraps, reset hold (P = 4)        ``make formal-cdr_step``                        proved, k-induction depth 4, covers reached (a wrap in sweep mode among them)
loop latency, both builds                                     ``make test TESTS='top_cdr_loop_latency_*'``    9 edges, 12 words with D = 3, against 12
wraps, one-level words, slews, sweep and trust gate           ``make test TESTS='top_cdr_*'``                 29 of 29 pass
frequency loads in data mode, 22 dB, +200 ppm                 ``make test TESTS='top_lane_trust_trap_*'``     +30 ppm, and 1.5 to 4 ppm on an eye with some 7 failures a word: frequency back within 1 ppm in every window from the fourth on; 75 and 85 ppm: the lane slips (known failures)
escape from a late start, 12 dB, +300 ppm                     ``make test TESTS='top_cdr_wrap_*_p300_late'``  first word 0.271 UI late, kick at cycle 843 (LL) and 867 (LR), end -0.018 UI, 25 and 26 errors, all within 4 slots of a slip
escape from a late start, 12 dB, +200 ppm                     ``make test TESTS='top_cdr_wrap_*_late40'``     first word 0.403 UI late, end -0.008 (LL) and -0.005 UI (LR) against 0.1 UI, 18 and 17 errors, all beside slips
sweep and trust gate, 12 dB, +200 and -200 ppm                ``make test TESTS='top_cdr_sweep_trust_*'``     limit 0: frequency held over 200 words, at least 59 (P = 128) and 5 (P = 8) failures in every word read; limit 255: frequency moves; sweep: 200 of 200 words step by +3, frequency held
stay-put at a = 0.5, unclipped                                ``top_cdr_target_*_unclipped`` (slow)           LL no error, no wrap; LR 318 wraps, all errors beside slips
stay-put at a = 0.5, 25% of the samples clipped               ``top_cdr_target_ll``, ``_lr`` (slow)           fails (known issue) with the code over 47 (LL) and 45 steps (LR) against 16 and the frequency from -53 to +16 ppm against 10 ppm, at SER 0.25. Its 34 and 64 unflagged symbols are the code crossing the eye edge, and the decided stream keeps the lag of the slip flags
acquisition, 16 phases at +-200 ppm                           ``top_cdr_acquire_*`` (slow)                    every start locked, both builds, 8,496 to 8,576 words at +200 ppm and 6,192 to 6,224 words at -200 ppm, worst 8,576
search grid point, ideal flat, +-200 ppm                      ``top_cdr_search_grid_*`` (slow)                line's point in both builds, 9,220 and 6,916 words
jitter tracking                                               ``top_cdr_jitter_*`` (slow)                     ratio at most 2 at 1 and 20 MHz at the jitter-free BER of 1e-4, table below
============================================================  ==============================================  =======================================================================================================================================================================================

The top-level runs set their own gains from the spacing of the levels they
write, with a lock error of a quarter of that spacing, and compare every
output with the model. The acquisition row was run again on the release
RTL (commit e901077) and gave the same figures. The unit testbench, the
proof, the ``top_cdr_*`` row and the jitter rows were run on commit 882e726,
the RTL with the trust gate's release. The clipped stay-put rows were run on
the RTL just before the retry kick took the frequency (commit f3db1fc). The
search-grid and unclipped stay-put rows were run before the sweep, the trust
gate and the kick bound of 1/8 were added. The acquisition, search-grid and
stay-put rows were not run again with the wrap hold or the release.

The eye centre of the late-start runs comes from the channel model. The
jitter runs track the 12 dB channel from its designed coefficients with
trim 14, kp 2, ki 7 and lead 2, and switch the jitter on at a known word. The
tracking error is the component at the jitter frequency of each word's
offset from its eye centre, divided by the jitter amplitude. The BER ratio
compares the jittered words with the jitter-free words before them. On the
judged lines every symbol error is one bit error, so the SER is twice the
BER.

The requirement (ratio at most 2) applies at 1 and 20 MHz. We specify it at a
jitter-free pre-FEC BER of 1e-4 (SER 2e-4) on the 12 dB channel, which is the
error rate of the long-reach BER target. The ``_prefec`` lines measure it
there, at 19.0 dB SNR (LL) and 18.8 dB (LR) over 10,000 jitter-free and
18,860 jittered words, and fail when the jitter-free BER lies outside 0.8e-4
to 1.25e-4. The other lines run at 18.5 dB (LL) and 17.5 dB (LR) over 4,000
and 8,860 words, where the jitter-free BER is 2.1 and 5.4 times higher. They measure the tracking error at four frequencies, and their
ratios do not judge the target, because the ratio grows as the jitter-free
BER falls.

==============================  ==================================  ==================================
Jitter (lines)                  LL: error, ratio, jitter-free BER   LR: error, ratio, jitter-free BER
==============================  ==================================  ==================================
0.5 UI pp at 1 MHz (prefec)     0.148, 1.38, 1.02e-4                0.147, 1.32, 0.98e-4
0.1 UI pp at 20 MHz (prefec)    0.982, 1.90, 1.02e-4                1.000, 1.58, 0.98e-4
0.5 UI pp at 0.3 MHz            0.012, 1.18, 2.05e-4                0.011, 1.12, 5.35e-4
0.5 UI pp at 1 MHz              0.148, 1.43, 2.05e-4                0.154, 1.29, 5.35e-4
0.1 UI pp at 4 MHz              2.36, 60.3, 2.05e-4                 2.06, 63.0, 5.35e-4
0.1 UI pp at 20 MHz             1.001, 1.75, 2.05e-4                0.987, 1.50, 5.35e-4
==============================  ==================================  ==================================

The loop does not follow 20 MHz, so the whole 0.1 UI pp reaches the
sampling instant. On this channel the code rests at the wrap, and before the
wrap hold the direct term dithered it across 63 and 0, so the jitter raised
the wraps from 452 to 2,090 (LL) and from 92 to 1,700 (LR) and the ratios
were 2.15 and 2.71. With the hold the ``_20mhz_prefec`` lines give 26 and 290
wraps (LL) and 0 and 99 (LR), and 100 of the 941 jittered errors (LL) and 33
of the 750 (LR) lie within 4 slots of a slip. The hold also takes the wrap
errors out of the jitter-free words, so at the former 19.4 dB the LL line
falls to a jitter-free BER of 5.4e-5, below the specified level, and its
ratio there is 2.28. That is why the LL lines now run at 19.0 dB.

The ``_20mhz_prefec_code<k>`` lines move the eye centre to code k (8 to 56 in
steps of 8) with a line phase step at word 0, check from the phase trace that
the loop rests within 4 codes of it, and judge the same ratio at 19.0 dB (LL)
and 18.7 dB (LR), where every jitter-free BER lies in the window. Away from
the wrap they see no wrap, and the ratios are 1.47 to 1.97 (LL) and 1.51 to
1.85 (LR). Each line has one noise draw, and the ratio's counting noise is
about 0.15, so the LL lines at codes 8 and 24 (1.97) pass within it. All
figures of this section come from commit 882e726 with ``make test
TEST_LIST=dv/tests_slow.list TESTS='top_cdr_jitter_*'``, and commit
0d5b1eb, before the trust gate's release, gave the same ratios.

At 4 MHz the loop amplifies the jitter about 2.4 (LL) and 2.1 times (LR).
Before the wrap hold the ratios were 9.49 (LL) and 55.1 (LR), the long-reach
one from six tracking kicks, each of which took the instant half a UI toward
the eye edge. With the hold the LL ratio is 60.3 and the LR ratio 63.0. We
have not traced the LL rise, and these lines judge no ratio.

Synthesis figures are in the synthesis notes.

Known limits
------------

- Jitter near the crossover is amplified, about 2.4 times at 4 MHz, which is
  the price of the gain at 1 MHz with 13 words of delay. With the wrap hold
  the 4 MHz ratio of the LL line rose from 9.5 to 60.3, for a cause not yet
  traced.
- The wrap hold acts only under 10 ppm, so a line that moves faster still
  slips on every dither at the wrap.
- The reset gains are right only at the design spacing of 24. While the gain
  group is frozen and the levels hold another spacing, the loop gain is off by
  the square of the ratio until software sets the trim and the shifts.
- The tracking kick sees a false null only with the lock error near a quarter
  of the level spacing, because it counts slots beyond ``lock_error``.
- With ``lock_limit`` at 65535 a survey whose dwell on the line's point rests
  at the false null can lock a wrong point.
- The search always surveys the whole grid, so acquisition takes at least
  (2n + 2) x D words.
- The 30 dB start-up lines are not acquired and tracked (verification notes,
  Unattended start-up).
- The search bound of 1.5 b and the phase-lock threshold were checked only
  with the detector curve of an open eye.
- The detector sums P slots, so at P = 8 the reset gains give a quarter of
  the design's proportional gain and 1/16 of its integral and direct gains,
  and the reset ``lock_limit`` and ``phase_threshold`` are those of
  P = 128. The search then tells the grid points apart only loosely. On the 12 dB line at +200 ppm it handed the phase step the point
  at +300 ppm, and the integral path took the frequency to 197 ppm
  (``make test TESTS=top_seq_enable_only_ll_p8_loss12_p200``).
