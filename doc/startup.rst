Start-up scheme
===============

This note fixes the lane's start-up from the enable to data mode: who owns the
signal scale, what holds the sampling phase while the FFE adapts, how the
frequency is found on the closed eye of a long channel, and when the
sequencer may call the lane settled. We settled the mechanisms and their
numbers in a floating-point model of the whole start-up at P = 128
(``dv/model/startup_model.py``) before the RTL and the bit-accurate model
were changed. Both now follow the scheme, and where the RTL differs from the
model this note says so and names the unit note. The model reuses the
channel model, the gain loop, the sub-ADC loop sums, the frequency search and
the MLSE of the existing models, and it keeps the lane's fixed-point shape:
8-bit samples, 10-bit taps, a 6-bit interpolator code of 64 steps a UI moving
at most 4 steps a word, and a loop delay of 13 words from a sampled word to
the first word sampled with its correction (12 words of loop bound plus the
word itself).

Signal scale
------------

The scale has one owner in every mode. While the gain group runs, the main
cursor is the lane's digital gain and the levels cannot change their common
scale. Before the adaptation step every group is frozen, and the sequencer's
preset load sets the main cursor from the gain loop's mean magnitude (see
Preset scale). While the gain group is frozen by software, as when software
writes the taps, the levels carry the scale as they do today.

.. list-table::
   :header-rows: 1

   * - Quantity
     - Value
   * - FFE output
     - y = (c . x) >> 8, so a main cursor of 256 is unity gain
   * - Design level spacing D
     - 24 y LSB, levels -36, -12, 12 and 36 when the gain group runs
   * - Main cursor
     - sign-sign LMS on the main tap, 1/32 LSB a word, own freeze (the gain
       group)
   * - Levels while the gain group runs
     - the two inner levels adapt alone (1/32 LSB a word), the two outer
       levels move together by one common offset, so the outer span stays
       exactly 3D
   * - Levels while the gain group is frozen
     - all four adapt alone, 1/32 LSB a word
   * - Thresholds, speculative thresholds, MLSE references
     - formed from the learned levels and a as today
   * - Lock-test and failure bound
     - a slot fails when abs(y - reference) > D/4 = 6

The main cursor that the gain group settles at follows the channel, because on
a lossy line the equalized main cursor is a small part of the ADC signal that
the gain loop regulates. In the matrix it settles at 96 to 99 (flat with the
45 GHz limit), 206 to 232 (12 dB), 310 to 326 (22 dB) and 452 to 467
(30 dB). The largest tap of every design is the main cursor, so the 30 dB
line keeps at least 44 LSB of room below the tap limit of 511.

The spacing is the largest that fits the 30 dB line at the gain loop's
target (see ADC range), because tap rounding is costly on the lossy lines.
At 22 dB the MMSE taps rounded at a main cursor of 184 lose 0.56 dB against
the unrounded taps, at 300 they lose 0.16 dB and at 460 0.03 dB. A shift of 7
with D = 40 was tried first. It left the adapted 22 dB lane 1.76 dB short of
the free FFE at its best phase, 0.56 dB of it from the rounding of the preset
alone.

ADC range
---------

The gain loop regulates the mean ADC magnitude to 28. A PAM4 signal through
a lossy line has a high crest factor, and with the earlier target of 64 the
gain loop stepped up on the lossy lines until the clip limit held it, which
left 1 to 2 samples in 1,000 clipped at 22 and 30 dB. The FFE multiplies the
error of a clipped sample by its taps (the 30 dB main cursor is a gain of
1.8), so a clipped sample becomes a symbol error at 22 and 30 dB. We
measured it on one start of each line at 0 ppm from phase 0:

.. list-table::
   :header-rows: 1

   * - Line, gain loop
     - Clipped samples in data mode
     - MLSE errors / symbols
     - Errors within the FFE span of a clipped sample
   * - 22 dB, target 64
     - 2.0 in 1,000
     - 10 / 360,096
     - 10
   * - 22 dB, target 64, no clipping in the data path
     - none
     - 0 / 360,096
     - none
   * - 30 dB, target 64
     - 1.2 in 1,000
     - 79 / 360,096
     - 79
   * - 30 dB, target 64, no clipping in the data path
     - none
     - 0 / 360,096
     - none

In the runs without clipping the gain loop still saw the clipped samples,
so the gain and the adaptation were those of the lane. A target of 56
changed nothing, because the clip limit and not the target set the gain on
these lines. The adapted taps were 0.6 to 0.7 dB from the free FFE, which
for a Gaussian residual predicts no error at these SNRs, so the errors came
from the clipping alone.

At a target of 28 the lossy lines settle by the target, at VGA codes 1
(12 dB), 7 (22 dB) and 9 (30 dB), and no sample of 290,000 reaches the ADC's
full scale (``test_startup_model.py``). The flat lines stay at code 0, where
their mean magnitude is 56 to 64. The smaller signal needs a larger
equalizer gain, and at D = 32 the 30 dB main cursor would pass the tap limit,
so D is 24 and the taps keep the resolution they had at D = 32 and the old
gain. The ADC's quantization noise grows against the line noise by about
0.3 dB at 30 dB (by the noise powers at the two codes).

The presets are scaled at the code where the gain loop stops stepping up
from code 0, found from the line's mean magnitude. Because the gain loop
cannot lower the gain below code 0, a flat line leaves the gain step at any
mean magnitude from the target of 28 up to the 56 to 64 of the flat lines, so
every load scales the main cursor to the line (see Preset scale).

Presets and frequency acquisition
---------------------------------

The FFE cannot adapt decision-directed before the frequency is found, and the
slicer-error lock test of the frequency search cannot find the line's grid
point on the closed eye of a 22 or 30 dB channel with the reset taps. The
lane therefore first chooses one of four presets, each a set of register
reset values (the taps and the target a) from one constant table, and then
runs the frequency search with it. The long-reach build has these presets:

.. list-table::
   :header-rows: 1

   * - Preset
     - Taps 0 to 23 (register values, tap 3 is the main cursor)
     - Target a (x128)
     - Scale s(p)
   * - 0, flat
     - 0, 0, 0, 96, then 20 zeros
     - -5
     - 10,681
   * - 1, 12 dB
     - 0, 1, -15, 224, -6, -32, -5, -4, -3, -2, -1, -1, -1, -1, -1, -1, -1,
       0, 0, 0, 0, 0, 0, 0
     - 47
     - 12,259
   * - 2, 22 dB
     - -1, 8, -52, 321, -41, -93, 15, -10, -2, -3, -2, -2, -1, -1, -1, -1,
       -1, -1, -1, -1, -1, -1, 0, -1
     - 76
     - 17,586
   * - 3, 30 dB
     - -4, 22, -103, 464, -119, -171, 72, -31, 5, -6, -1, -2, -1, -1, -1, -1,
       -1, -1, -1, -1, 0, -1, 1, -2
     - 92
     - 25,431

The presets of the low-latency build have 12 taps:

.. list-table::
   :header-rows: 1

   * - Preset
     - Taps 0 to 11 (register values, tap 3 is the main cursor)
     - Target a (x128)
     - Scale s(p)
   * - 0, flat
     - 0, 0, 0, 96, then 8 zeros
     - -5
     - 10,681
   * - 1, 12 dB
     - 0, 1, -15, 226, -33, -22, -5, -4, -2, -2, -1, -2
     - 32
     - 12,368
   * - 2, 22 dB
     - -1, 9, -54, 329, -91, -58, 6, -8, -2, -3, -1, -4
     - 58
     - 18,024
   * - 3, 30 dB
     - -4, 22, -105, 474, -169, -125, 54, -25, 4, -6, 2, -7
     - 80
     - 25,979

Each preset is the MMSE FFE to the 1+aD target of its channel (the channel of
the unattended start-up case, and for preset 0 that of the acquisition case
with the 45 GHz limit, at 30 dB SNR) at the best sampling phase on a grid of
1/32 UI, with the main cursor scaled so that its own channel gives the
spacing D at the gain loop's settled code (see ADC range). The tables are
generated by ``build_presets`` in the model for the build's taps, and the RTL
takes them from the generated preset package. The proof configurations take
theirs from the same package, and their values are not specified.

The sequencer tries the presets in the order 0, 1, 2, 3. Each is held for 64
words while the interpolator code is turned by +3 steps a word. At up to
200 ppm the line moves the phase by 1.64 steps a word, so the sampling phase
crosses a whole UI within 47 words and every preset is seen at its best
phase. A preset scores the fewest slicer failures of any one word after its
first 4 words, and the lowest score wins (the earlier preset on a tie). This
costs 256 words, a failure counter, a minimum register and one comparator.
The RTL leaves out the first 8 words of each preset and every word below the
clock recovery's density floor, and takes 264 words for the scan. It also
loads the grid levels with every preset, which the model keeps from the
start until the adaptation step. Below P = 32 the RTL scores windows of
consecutive words of 32 slots in all, because a single word of 8 slots
often ties (sequencer notes, Preset scan).

With the chosen preset loaded the frequency search runs as today: a survey
of the 50 ppm grid from -300 to +300 ppm with a 384-word dwell, failures
counted in the second half of each dwell, the best point locked if its count
is at most 1,536, and the approach with its retry. The retry's kick moves the
code by one step plus the frequency a word for 32 words, which is half a UI
against the line. The proportional path runs during the search and the
integral path is off.

The pass visits 0, +50, ..., +300 ppm and then -300, ..., -50 ppm, so every
point but -300 ppm is entered from a point 50 ppm away, and the next pass and
the approach enter 0 from -50 ppm. This matters on a line at a grid point.
There the proportional loop holds its phase, and with a preset on a closed
eye the detector has a flat region away from the eye centre in which it does
not pull. From a neighbour the loop arrives on the slope beside the centre.
With the negative half walked downward, 0 was entered from -300 ppm, and
the low-latency lane at 0 ppm rested in that region for whole dwells. The
12 dB line scored 0 at about 54 failures a word in every survey. On the
30 dB line the approach's dwell on 0 pulled in too late, and the retry's
kick then took the loop from the centre back to the flat region.

Preset scale
~~~~~~~~~~~~

The taps of a preset give the spacing D only on a line of its own amplitude,
and the gain group that owns the scale is frozen until the adaptation step.
Every load of the sequencer therefore sets the main cursor to the table's
main cursor times the preset's design amplitude over the mean magnitude of
the gain loop's last window. The design amplitude is the mean magnitude that
the preset's own line leaves after the gain step, 55.6 LSB for preset 0 and
27.4 LSB for presets 1 to 3. These amplitudes are rounded and do not
reproduce s(p) exactly. The scales in the two preset tables above are exact,
and they are the values the lane uses. In integers the rule is

.. code-block:: text

   v    = min((s(p) * r(m) + 2^15) >> 16, 511)
   main = (v = 0 or abs(v - table main cursor) <= table main cursor >> 3) ? table main cursor : v
   s(p) = round(table main cursor * 2 * design amplitude)     constant per preset and tap shape
   r(m) = (m < 16) ? 0 : round(2^16 / m)                       table of 256 entries
   m    = floor(window mean in half LSB), at most 255

so it needs a table, one multiply and no divide. A result within an eighth
of the table's main cursor is replaced by the table's. An amplitude error
that small leaves the outer levels within 4.5 LSB of the grid, inside the
lock error, and the band keeps the noise of the window mean (512 samples at
P = 8) from moving the taps of a line at its own preset's amplitude. A mean
below 8 LSB keeps the table's main cursor too, because it is no measurement
of a detected line. The datapath reset clears the mean until the gain loop's
first window. The model's gain step lasts at least four windows, so its first
load always has a window mean. The RTL can end the gain step on the first
window, and it then waits until that window's mean is in the scaled main
cursors (sequencer notes, Preset scale).

Preset 0 is a main cursor alone, so all of it is scaled. The gain loop
regulates the lossy lines near the design amplitude of presets 1 to 3, so on
their own lines these presets keep the table's taps. Only the main cursor
is scaled, and the first pre-cursor's tie keeps the table's ratio. The flat
line with the 45 GHz limit loads preset 0 with the table's main cursor of 96
at a unit symbol of 32 LSB, near 162 at 19 LSB (mean 33 LSB at code 0,
averaged over the phase) and near 194 at 12 LSB (mean 28 LSB after the gain
loop raised it to code 10).

Phase reference
---------------

The first pre-cursor tap is tied to the main cursor by the ratio of the
chosen preset. Every word it steps by 1/8 LSB in the direction of
sign(p(-1) c(0) - p(0) c(-1)), where p(-1) and p(0) are the preset's first
pre-cursor and main cursor, so the rule needs two multiplies by table
constants and no divide. The tie follows the gain group when the main cursor
moves, and adaptation cannot drag the phase: the detector's null stays where
the channel's MMSE first pre-cursor has that ratio, which is the best phase
of the preset's channel.

On preset 0 the first post-cursor is tied to the main cursor in the same way
(its ratio is 0) and the target is held at the preset's value (-5/128). On a
nearly flat line the MMSE first pre-cursor stays near 0 over a wide range of
phases, so that tie alone barely holds the phase, and the phase, the first
post-cursor and the target walk together. Without the second tie the long
run of the flat line with the 45 GHz limit, at the earlier spacing of 32,
went 0.33 UI early with a = 0.21 and slipped 913 times in 95,139 words. At
the present scale we ran the two remedies and the first tie alone on that
line at +200 ppm from 0.25 UI, with the tap step of 1/16 in data mode:

.. list-table::
   :header-rows: 1

   * - Preset 0 holds
     - Words of data mode
     - Sampling phase against the best (UI)
     - Cost of the first pre-cursor's tie at that phase (dB)
     - MLSE errors, slips
   * - the first pre-cursor only
     - 60,000
     - -0.26
     - 0.70
     - 0, 0
   * - also the target
     - 60,000
     - -0.14
     - 0.15
     - 0, 0
   * - also the target and the first post-cursor
     - 60,000
     - -0.21
     - 0.36
     - 0, 0

The target was held at 0 in these runs, the value of a preset built from
the ideal flat line. None of the three slipped in that time, but only the
second tie fixes the phase. Holding the target alone costs least and still
leaves the phase free to run with the first post-cursor. On the start from
0.5 UI at +200 ppm the phase ran 0.45 UI off as c(+1) grew from 0 to 5, and
the lane made 5 MLSE errors in data mode (4 with the first tie alone). With
both held the lane made no error in any run, but it sat 0.21 UI early, where
the line's own first pre- and post-cursors are equal, and the long run of
the matrix put the rule's cost there at 0.40 dB.

Preset 0 is therefore built from the flat line with the 45 GHz limit, not
the ideal one. Its taps round to the same values, and its target is -5/128,
the MMSE target at that line's best phase. Held there, the target moves the
detector's null near the best phase. In three runs at 0 and +200 ppm the
lane settled 0.07 UI early, where the rule costs 0.04 to 0.05 dB, with no
error. The long run of the matrix gives the cost with both ties and the
held target.

The cost of the rule is the MMSE with the ratio held at the phase where the
lane settles, against the free 24-tap FFE at its best phase, both to the 1+aD
target with a free (held at -5/128 for the rule on preset 0). For a Gaussian
residual this ratio is the SNR penalty at a BER of 1e-4. The adapted lane's
own taps, rounded as the FFE uses them, are given beside it. Both are in the
results below.

Clock recovery
--------------

.. list-table::
   :header-rows: 1

   * - Quantity
     - Value
   * - Detector
     - Mueller-Muller sum over the word, references from the learned levels
       and a, no gain trim
   * - Proportional gain
     - 2.61e-5 code steps a word per unit detector sum
   * - Direct term
     - 4 times the proportional term, not integrated
   * - Integral gain
     - the proportional gain / 32
   * - Term limits
     - proportional and direct terms within +-0.5 code steps a word each
   * - Integral trust gate
     - from phase lock on, the integral path updates only on words with at
       most 8 of 128 slicer failures, and on every word after two stuck
       windows (below)
   * - Phase lock
     - net proportional movement below 4 code steps over a 256-word window
   * - Tracking kick
     - a window that passes while locked with more than 16 failures a word
       on average moves the code by one step plus the frequency a word for
       32 words (half a UI), with the frequency held

The gains are the loop design's per-word gains (0.051 proportional, 0.20
direct and 0.0016 integral per code step of error) at a detector slope of
1,950 a word per code step. The slope grows with the square of the level
spacing, which the gain group now holds, so the proportional gain rose by
(32/24)^2 with the spacing. It also grows with the slope of the equalized
pulse, which still depends on the channel. With the chosen preset and the
grid levels at the lane's settled phase the model measures 1,788 (12 dB),
2,532 (22 dB) and 3,083 (30 dB) a word per code step, so the loop runs at
0.92 to 1.58 times its design gain on the lossy lines, within its margin of
about 2 to 1. The flat line with the 45 GHz limit settles 0.07 UI early
(see Phase reference), where the slope is 159 and the loop runs at 0.08
times its design gain, which is listed below. No table maps the learned
spacing to a loop gain. The ideal flat line has no slope at all (about 5
with the target held at 0), which is the first failure below.

The RTL reaches the raised gain with a fixed gain trim of 12, because the
shifts kp 0, ki 5 and lead 2 are at their ends. The model follows the
unit's phase lock, tracking kick and trust-gate release (clock recovery
notes, Phase lock). A window is stuck when it fails the movement test and
every one of its words was over the gate's limit. Two stuck windows in a
row that lean the same way release the gate until the next window test, and
a kick clears the release.

The scheme first had an escape of its own, which from the phase step on
kicked the code by +4 steps a word for 8 words after any window over the
failure bound. The model keeps it as ``lock_rule="model"``. It passes the
same starts of the matrix below as the unit's rules, and differs only on the
failing step rows.

Sequencer
---------

.. list-table::
   :header-rows: 1

   * - Step
     - Runs
     - Ends
   * - Detect
     - nothing
     - signal detect: 256 words with a mean magnitude of at least 16 LSB and
       none below 8 LSB among them, words between the levels held
   * - Gain
     - VGA (window of 64 words, target 28, clip limit 16), sub-ADC offset
       and gain loops
     - VGA code unchanged for 4 windows, or 8,192 words
   * - Presets
     - code turned by +3 a word, presets 0 to 3 for 64 words each, each
       main cursor scaled at its load
     - after preset 3, with the best preset loaded
   * - Frequency
     - search, proportional path
     - search locked
   * - Phase
     - proportional, direct and integral paths (no trust gate yet)
     - phase lock; after 4,096 words back to the search
   * - Adapt
     - every group (taps, gain group, levels, target), the first pre-cursor
       tie (on preset 0 also the first post-cursor tie and a held target),
       the skew loop, the trust gate
     - settle rule; after 24,576 words failure
   * - Data
     - every group, all loops, the VGA only down, on a clip alarm or above
       the target band
     - relock or restart

The sub-ADC gain loop regulates each sub-ADC to the magnitude sum of
sub-ADC 0 in the same word, not to an absolute target, and sub-ADC 0 is never
stepped, as in the skew loop. The loop then equalizes the sub-ADCs and leaves
the common scale to the VGA and the gain group. With the absolute target of
64 it doubled the digital gain of the lossy lines, whose mean magnitude the
gain loop leaves near 30, and the presets scored wrongly. Regulating to the
mean of the 32 sums (their sum shifted right by 5) was tried next. The
truncation biased the requests downwards, and over 200,000 words of data mode
on the flat line the main cursor rose from 128 to 210 to make up for the
falling common gain. The model takes a skew code step as 1/256 UI.

After the gain step the VGA steps only down, when a 64-word window holds more
than 64 clipped samples (four times the clip limit), and in data mode also
when its mean magnitude is above the target band. A VGA step inside the
adaptation made the gain group hunt, and steps down alone cannot hunt. The
band rule brings the code back after an overshoot in data mode, which the
clip alarm alone leaves at the alarm's level, well above the scale the taps
and levels were learned at. The RTL applies the clip alarm from the preset
step on and the band from data mode on (sequencer notes, What each state
drives). Before data mode the sampling phase still turns, so the band would
judge a window mean taken off the eye centre. On the 12 LSB flat line the
gain step can end at a code set at a phase off the eye centre (code 19 at
0 ppm from 0.5 UI, where the line needs about 6). With the band from the
preset step on, that start walked down to code 6 before the search and
failed, and the start at +200 ppm from 0.5 UI locked only after 26,636
words. With the band from data mode on, all 24 starts of the 12 and 19 LSB
lines reach data mode, and the 12 LSB starts end at codes 5 and 6. The start
at 0 ppm from 0.5 UI fails. Its sampling phase sits near the eye's edge, so
signal detect rises only after 535 words, the gain step ends at code 19, the
scan chooses preset 1 and the search fails at its timeout, 23,372 words
after the enable. While the model waited a fixed 256 words in ``DETECT``,
the same start kept preset 0 and failed in data mode, its code walking down
from 19 faster than the gain group followed. We have no fix for it yet. The RTL lines of the 12 LSB line at
0 ppm end the gain step at code 5 and pass.
Its gain step ends on the
first decided window that asks for no step the code can take, not on four
unchanged windows (gain loop notes, Window and step). After a datapath reset
it also waits until the first window's mean has reached the preset scale.

The tap step is 1/4 LSB a word for the first 2,048 words after the release,
1/16 LSB after it in the adaptation step and 1/64 LSB in data mode. The
target steps by 1/2048 a word and is held within -0.25 and 7/8. One slot a
word is adapted, as in the engine.

The small data-mode step reduces the dither of the sign-sign taps, which
otherwise costs more than their rounding. With 1/16 the taps of the flat
line with the 45 GHz limit (main cursor near 100) that should be 0 dithered
by half an LSB and rounded to 1 now and then. We compared the adaptation
part of the adapted lane's loss (see Results) at the end of the long run,
same seed and length, for the two steps:

.. list-table::
   :header-rows: 1

   * - Line
     - Data-mode words
     - Adaptation part, step 1/16 (dB)
     - Adaptation part, step 1/64 (dB)
   * - flat_bw45 (target held on preset 0)
     - 60,000
     - 2.40
     - 0.25
   * - loss12
     - 100,000
     - 0.73
     - 0.03
   * - loss22
     - 100,000
     - 0.42
     - 0.05
   * - loss30
     - 100,000
     - 1.11
     - 0.54

The data-mode bound is 40,000 words from the enable, and the acquisition
bound (phase lock) is 20,000 words. Both hold for a sub-ADC mismatch of at
most +-2 LSB offset, +-2% gain and +-0.02 UI skew. The offset and gain loops
start with the gain step, and a larger mismatch is not yet corrected by the
first survey. With gains of +-10% and offsets of +-4 LSB a few per cent of
starts miss the 20,000 words.

Settle rule
-----------

The adaptation step ends at the end of a 1,024-word window in which all of
these hold:

- the slicer failures average at most 2 a word,
- each of the four levels takes between 15% and 35% of the decisions,
- the outer span of the levels is within D/8 of 3D,
- the main cursor moved by at most 2 LSB over the window,
- the target a is below 7/8.

On a wrong eye the lane fits a collapsed set of levels. With the gain group
owning the scale the outer span cannot collapse, so the failures and the
level shares give it away, and the bound on a excludes the 1+D solution
that fooled the old rule. The model does not run the wrong-eye case of a
programmed a = 1.0, so the rule is argued here, not shown.

Results
-------

The unattended start-up is specified on the lines of the matrix below, at
30 dB SNR: the flat line with the 45 GHz limit, and the 12, 22 and 30 dB
lines. The ideal flat line (no band limit) is run but not specified (see What
fails). A line between two preset channels is not covered (see What fails).

``make startup-model`` runs the matrix with two processes (``JOBS=3`` for
three, ``ROWS=file`` to keep each run as a JSON line) and prints one table.
Every line is run at -200, 0 and +200 ppm from start phases of 0, 0.25, 0.5
and 0.75 UI, with 3,000 words of data mode. A start passes when the phase
lock comes within 20,000 words of the enable, data mode within 40,000, the
MLSE makes no symbol error in data mode away from the slips, and the lane's
code follows the line within 1 ppm (the slope of the code over data mode).
Slips and half-UI kicks are listed. The 22 dB line is run again with sub-ADC
mismatch drawn uniformly within +-2 LSB offset, +-2% gain and +-0.02 UI skew.
The flat line with the 45 GHz limit is also run at unit symbols of 19 and
12 LSB (``flat_bw45_19lsb`` and ``flat_bw45_12lsb``), which leave the gain
step at a mean magnitude of 33 LSB at code 0 and of about 28 LSB at code 10.
The step rows put a 0.45 UI step into the line 1,024 words into data mode,
so that tracking starts that far off the eye centre. The model decides signal
detect on the raw words with the gain loop's rule (gain loop notes, Signal
detect), and ``DETECT`` ends on it one word later, as in the lane, or fails
after 16,384 words. ``--detect-rule break`` runs the rule before the
hysteresis, in which every word below the detect level restarts the count.

The figures below are of the run on the committed model. The line is the
case's channel at 30 dB SNR, and the errors are counted from 26 words after
data mode with the first and last sub-block of every 256 words left out.

.. list-table::
   :header-rows: 1

   * - Line
     - Offset
     - Starts passed
     - Phase lock (words)
     - Data mode (words)
     - MLSE errors / symbols
     - Slips, kicks
     - Clipped samples in data mode
     - Worst code offset against the line (ppm)
   * - flat
     - -200
     - 0 of 4
     - never
     - never
     - none
     - none
     - none
     - none
   * - flat
     - +0
     - 0 of 4
     - never
     - never
     - none
     - none
     - none
     - none
   * - flat
     - +200
     - 0 of 4
     - never
     - never
     - none
     - none
     - none
     - none
   * - flat_bw45
     - -200
     - 4 of 4
     - 7,170 to 7,170
     - 8,194 to 9,218
     - 0 / 1,440,384
     - 0, 0
     - 0
     - 0.04
   * - flat_bw45
     - +0
     - 4 of 4
     - 5,634 to 9,858
     - 6,658 to 10,882
     - 0 / 1,440,384
     - 0, 0
     - 0
     - 0.06
   * - flat_bw45
     - +200
     - 4 of 4
     - 8,322 to 8,322
     - 9,346 to 9,346
     - 0 / 1,440,384
     - 0, 0
     - 0
     - 0.05
   * - flat_bw45_19lsb
     - -200
     - 4 of 4
     - 7,170 to 11,394
     - 8,194 to 13,442
     - 0 / 1,440,384
     - 0, 0
     - 0
     - 0.05
   * - flat_bw45_19lsb
     - +0
     - 4 of 4
     - 5,634 to 10,124
     - 6,658 to 11,148
     - 0 / 1,440,384
     - 0, 0
     - 0
     - 0.01
   * - flat_bw45_19lsb
     - +200
     - 4 of 4
     - 8,322 to 8,322
     - 9,346 to 11,394
     - 0 / 1,440,384
     - 0, 0
     - 0
     - 0.05
   * - flat_bw45_12lsb
     - -200
     - 4 of 4
     - 9,228 to 11,724
     - 10,508 to 13,772
     - 0 / 1,440,384
     - 0, 0
     - 0
     - 0.06
   * - flat_bw45_12lsb
     - +0
     - 3 of 4
     - 6,540 to 6,796, never from 0.5 UI
     - 7,628 to 8,588, never from 0.5 UI
     - 0 / 1,080,288
     - 0, 0
     - 0
     - 0.02
   * - flat_bw45_12lsb
     - +200
     - 4 of 4
     - 10,124 to 16,286
     - 11,148 to 17,310
     - 0 / 1,440,384
     - 0, 0
     - 0
     - 0.04
   * - loss12
     - -200
     - 4 of 4
     - 7,308 to 7,436
     - 9,356 to 9,484
     - 0 / 1,440,384
     - 0, 0
     - 0
     - 0.04
   * - loss12
     - +0
     - 4 of 4
     - 5,634 to 10,252
     - 6,668 to 13,324
     - 0 / 1,440,384
     - 0, 0
     - 0
     - 0.03
   * - loss12
     - +200
     - 4 of 4
     - 8,460 to 8,780
     - 10,508 to 10,828
     - 0 / 1,440,384
     - 0, 0
     - 0
     - 0.02
   * - loss22
     - -200
     - 4 of 4
     - 7,948 to 8,076
     - 8,972 to 10,124
     - 0 / 1,440,384
     - 0, 0
     - 0
     - 0.08
   * - loss22
     - +0
     - 4 of 4
     - 6,412 to 10,636
     - 7,436 to 13,708
     - 0 / 1,440,384
     - 0, 0
     - 0
     - 0.05
   * - loss22
     - +200
     - 4 of 4
     - 9,100 to 9,228
     - 10,124 to 12,300
     - 0 / 1,440,384
     - 0, 0
     - 0
     - 0.10
   * - loss30
     - -200
     - 4 of 4
     - 8,204 to 8,204
     - 9,228 to 9,228
     - 0 / 1,440,384
     - 0, 0
     - 0
     - 0.09
   * - loss30
     - +0
     - 4 of 4
     - 6,668 to 10,892
     - 7,692 to 11,916
     - 0 / 1,440,384
     - 0, 0
     - 0
     - 0.06
   * - loss30
     - +200
     - 4 of 4
     - 9,356 to 9,356
     - 10,380 to 10,380
     - 0 / 1,440,384
     - 0, 0
     - 0
     - 0.09
   * - loss22 mismatch
     - -200
     - 4 of 4
     - 7,948 to 8,204
     - 9,996 to 11,212
     - 0 / 1,440,384
     - 0, 0
     - 0
     - 0.08
   * - loss22 mismatch
     - +0
     - 4 of 4
     - 6,412 to 10,892
     - 7,436 to 13,964
     - 0 / 1,440,384
     - 0, 0
     - 0
     - 0.04
   * - loss22 mismatch
     - +200
     - 4 of 4
     - 9,100 to 9,356
     - 10,124 to 12,428
     - 0 / 1,440,384
     - 0, 0
     - 0
     - 0.12
   * - loss12 0.45 UI step
     - +0
     - 0 of 1
     - 5,634 to 5,634
     - 7,682 to 7,682
     - 134 / 294,624
     - 288, 1
     - 0
     - 2.25
   * - loss22 0.45 UI step
     - +0
     - 0 of 1
     - 6,604 to 6,604
     - 8,652 to 8,652
     - 94 / 229,152
     - 805, 1
     - 0
     - 3.04
   * - loss30 0.45 UI step
     - +0
     - 0 of 1
     - 6,796 to 6,796
     - 7,820 to 7,820
     - 354 / 327,360
     - 89, 0
     - 0
     - 1.59

We ran the starts, mismatch and step rows (``make startup-model
ONLY=start,mismatch,step`` with ``LINES`` naming the six lines). 83 of the
84 starts of the flat line with the 45 GHz limit at its three amplitudes,
the 12, 22 and 30 dB lines and the mismatch line pass the whole rule, with
no MLSE error and the code within 0.12 ppm of the line, the phase lock
within 16,286 words and data mode within 17,310 words, and no sample
clipped in data mode. The one failure is the 12 LSB
start at 0 ppm from 0.5 UI (see ADC range). With the negative half of the
search grid walked downward the same starts passed, with the phase lock
within 18,188 words and data mode within 20,236.

Signal detect ends ``DETECT`` after 256 words on every start of the flat
line with the 45 GHz limit at 32 and 19 LSB, so those runs are those of the
model that waited a fixed 256 words, and the 19 LSB rows came out the same.
The 22 and 30 dB lines and the mismatch line detect after 256 to 261 words,
because up to 5 of their first words lie between the levels, and the 12 LSB
line at +-200 ppm after 282 to 295 words. Under the rule before the
hysteresis (``--detect-rule break``) the 8 starts of the 12 LSB line at
+-200 ppm and its start at 0 ppm from 0.5 UI never raise signal detect and
fail in ``DETECT`` after 16,384 words, as the RTL lines did, while its other
three starts at 0 ppm pass with the figures above (``--only start --lines
flat_bw45_12lsb --detect-rule break``, 732 s).

The ideal flat line never reaches the phase lock. Its rows are of the
scheme's escape and were not run again under the unit's rules. The three
step rows fail. The 30 dB step row locks at the same word as with the
grid's negative half walked downward, reaches data mode 2,048 words
earlier, and after the step counts 89 words as slips, with 354 MLSE errors
and the code 1.59 ppm off the line. Under the scheme's escape the same row
kicked seven times and counted 895 slip words with no MLSE error. With the
downward walk it passed the rule with 1,156 slip words and the code
0.02 ppm off, so no run shows a clean recovery (see What fails). With
``RULES=rtl/present,rtl/steady``, which runs the release from the phase
step wherever the gate without it would have released, the starts, mismatch
and step rows took 1,958 s on two processes of the shared machine, and one
start took 38 s (median) of wall time there.

The earlier lines load the table's main cursor of their chosen preset,
because their amplitude lies within the band of an eighth. Their figures are
those of the model before the preset scale except on the flat line with the
45 GHz limit, where the start at 0 ppm from 0.5 UI reached data mode one
dwell later (11,266 against 10,882 words) and the worst code offset at
+200 ppm is 0.05 against 0.04 ppm. There the scan's presets 1 to 3 are
scaled, and the words they shaped are still in the loop when the search
starts. The long runs below are of the model before the preset scale, with
the scheme's escape, and were not run again.

The long runs hold every group running for 100,000 words of data mode on
each line at +200 ppm. The ideal flat line never reached data mode and has
no row. The drift is the change of c(-1)/c(0) between the
first and the last quarter of data mode. The rule cost is the MMSE with the
ties (and on preset 0 the held target) at the lane's settled phase against
the free FFE at its best phase. The adapted lane's loss is that of its own
rounded taps and target at that phase against the same free FFE. It is the
rule cost plus two parts, given in brackets: the rounding of the tied MMSE
taps at the lane's main cursor, and the adaptation, which is the rest. All
are SNR at the decision point, which for a Gaussian residual is the penalty
at a BER of 1e-4.

.. list-table::
   :header-rows: 1

   * - Line
     - Data-mode words
     - Drift of c(-1)/c(0)
     - Largest tap, main cursor
     - Frequency mean, code slope (ppm, line +200)
     - MLSE errors / symbols, slips
     - Rule cost (dB)
     - Adapted lane's loss (rounding + adaptation) (dB)
     - Detector slope, acquisition / tracking
   * - flat_bw45
     - 99,742
     - +0.00000
     - tap 3, 97.4
     - 199.96, 199.96
     - 0 / 12,767,040, 0
     - 0.05
     - 1.25 (0.01 + 1.19)
     - 159 / 161
   * - loss12
     - 99,742
     - +0.00003
     - tap 3, 220.1
     - 199.95, 199.95
     - 0 / 12,767,040, 0
     - 0.02
     - 0.42 (0.37 + 0.03)
     - 1,788 / 1,786
   * - loss22
     - 99,742
     - +0.00001
     - tap 3, 321.8
     - 199.95, 199.95
     - 0 / 12,767,040, 0
     - 0.01
     - 0.24 (0.18 + 0.05)
     - 2,532 / 2,558
   * - loss30
     - 99,742
     - -0.00000
     - tap 3, 452.1
     - 199.95, 199.95
     - 0 / 12,767,040, 0
     - 0.01
     - 0.63 (0.07 + 0.54)
     - 3,083 / 2,981

The phase reference's cost on the long-reach lines is 0.02 dB (12 dB),
0.01 dB (22 dB), 0.01 dB (30 dB) and 0.05 dB (flat with the 45 GHz limit),
against the requirement of at most 0.2 dB. The long run of that flat line
with preset 0 built from the ideal flat line (target held at 0) settled
0.21 UI early and cost 0.40 dB (``make startup-model`` on the model before
this preset).

Trust gate release
------------------

The trust gate keeps the integral path off every word with more than 8
failures, so a frequency error that comes with enough failures can hold it
shut. The proportional path then carries the error as a static phase lean,
every window fails the movement test, and no kick comes.
``make trust-trap STEPS=0.5`` puts lanes into that state. On the 12, 22 and
30 dB lines at -200, 0 and +200 ppm from 0.75 UI, 1,024 words into data mode
the loop's frequency is moved 1, 1.5, 2, 2.5, 3 or 4 ppm off the line and
the line's phase steps by half a UI. A lane escapes when its 256-word
frequency means stay within 0.5 ppm of the line from some word on, with at
least 1,024 of the 4,096 words after the disturbance left, and at least 90%
of the last 1,024 words are trusted. The excursion is the largest distance
of the frequency from the line after the disturbance, and includes the
swing that the phase step causes by itself. A release rule is run only where
the gate without a release holds a window that the rule would judge
differently, because elsewhere the two lanes are the same word for word.

.. list-table::
   :header-rows: 1

   * - Gate exit (``trust_rule``)
     - Lanes escaped
     - Words to escape
     - Largest excursion (ppm)
   * - none (``present``)
     - 46 of 54
     - 0 to 3,072
     - 17.23
   * - two stuck windows leaning alike (``steady``)
     - 54 of 54
     - 0 to 3,072
     - 22.04
   * - a stuck window's mean into the frequency (``window``)
     - 54 of 54
     - 0 to 3,072
     - 21.74

The eight trapped lanes are on the 12 dB line, at -200 ppm with offsets of
1 and 1.5 ppm and at +200 ppm with every offset. Without a release they end
2.05 to 5.05 ppm off the line with every word untrusted. The unit's release
frees each of them with one tracking kick, in 1,536 to 1,792 words and once
in 3,072, and ends within 0.35 ppm of the line. Moving a stuck window's mean
into the frequency frees them sooner (1,280 or 1,536 words) with a
similar swing, but it also acts on a single stuck window. On the 22 dB line
at 0 ppm with 1.5 ppm it moved a lane that recovers without a release, which
then took 1,024 words instead of none to escape and swung 15.1 ppm instead
of 7.8 ppm. The unit's release left that lane alone. No lane of the starts,
mismatch and step rows of the matrix has two stuck windows in a row, so the
release never acts there. The trap took 568 s on two processes of the
shared machine.

What fails
----------

- The ideal flat line (no band limit) fails every start and the long run. It
  never passes the phase step, which hands it back to the search every
  4,096 words. The testbench waveform of this line is a rectangular pulse
  with edges one point wide, so no sample inside the UI carries timing
  information, and the target of -5/128 that preset 0 holds is wrong for a
  line without ISI. The detector's bias from it drives the integral path,
  and the phase never settles. With the target held at 0 this line reached
  data mode but slipped up to 78 times in 3,000 words and passed 4 of its
  12 starts. A decision-directed detector on the FFE output cannot hold this
  line, and we have no fix for it.
- A flat raised-cosine line with a first post-cursor echo of 12% of the main
  cursor, which lies between preset 0's channel and preset 1's, does not
  reach data mode at 0 ppm in either build. The scan keeps preset 0, whose
  ties hold the first post-cursor at 0 and the target at -5/128, so the echo
  is never equalized. The lane fails in ``ADAPT`` on most seeds and in
  ``FREQ`` on the others.
- On the flat line with the 45 GHz limit the detector slope at the settled
  phase is 159 a word per code step, so the clock recovery runs at 0.08
  times its design gain there, far outside its margin of about 2 to 1. The
  lane still held the line at +200 ppm for 100,000 words without a slip or
  an error, through the integral path. The adapted lane's loss on this line
  (1.25 dB, 1.19 dB of it from the adaptation) is the highest of the long
  runs.
- At 30 dB the adaptation part of the adapted lane's loss is 0.54 dB in the
  long run, the largest of the lossy lines, although the data-mode step of
  1/64 halved it.
- The preset scale sets only the main cursor, which is right for lines near
  a preset's design amplitude but not far above it. On the 12 dB line at a
  unit symbol of 24 LSB, which the gain step leaves at code 0 with a mean of
  46 LSB, the scan chooses preset 1 and loads it with a main cursor of 132
  and the table's other taps, which were built for 224. In one start of the
  model outside the matrix (+200 ppm, 0.75 UI) the search never locked and
  the lane failed after 20,738 words. With every tap of preset 1 scaled by
  the same factor the start reached data mode after 10,114 words with no
  MLSE error. Before the scale the scan kept preset 0 on this line, whose
  ties held the lane 0.12 UI early. We have no fix built for it.
- The step rows do not measure the recovery cleanly. After the 0.45 UI step
  the tracking kick fired once at 12 and 22 dB and not at 30 dB, and data
  mode went on, but the symbol check counts every word with more than 32
  errors as a slip (288, 805 and 89 words), the MLSE made 134, 94 and 354
  errors outside them, and the step moves the code's slope by 1.6 to 3.0 ppm
  over 3,000 words. Whether the lane settles at the centre or at the false
  null is not shown by these figures.
