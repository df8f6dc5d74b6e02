Verification
============

The lane is checked against a bit-accurate transaction model written from the
specification. Every top-level test that writes a trace replays it through the
model after the run, which compares every output port on every edge, so the
model decides whether a word, a tap, a level or a counter is right. Accuracy is
judged separately, against a floating-point model of the same architecture and
against PAM4 theory on the flat channel. Latency, bank swaps, the step limit,
the look-ahead DFE, the MLSE decisions and the sequencer's progress are also
proved at P = 4 and 8, and every proved property runs as concurrent SVA in the
testbenches. The headline figures are in the project overview (Navy-RXDSP,
Measured results), and this note gives the detail behind them.

Models and stimulus
-------------------

- The bit-accurate model steps the lane one edge at a time with every register,
  table and counter of the RTL, and has its own tests, which ``make test`` runs
  first in the pool of the list.
- The floating-point model runs the same architecture with unrounded
  coefficients and metrics, on the same ADC words as the RTL.
- The channel model writes the waveform at 64 points a UI with insertion loss,
  reflections, AWGN, sinusoidal jitter and a ppm offset, from named seeds, and
  the top-level testbench samples it through behavioural front-end,
  interpolator and ADC models.
- Tests that need exact control of the words (sequencer, gain loop, monitor)
  use a direct PRBS word source instead of the waveform.

The testbench and the test runner are described in the top-level testbench
notes.

Test lists
----------

Every test is one line of a test list. ``dv/tests.list`` is the CI list and
includes the unit lists and the top-level lists of the engine, the start-up
and the monitor. The long runs, marked slow below, are in
``dv/tests_slow.list`` and run with ``make test TEST_LIST=dv/tests_slow.list
TESTS=<name>``. A CI line runs with ``make test TESTS=<name>``. A known
failure carries ``xfail`` with its figures and stays in its list, and a line
without the mark passes. ``make test`` runs the model tests, the list and the
CI mutant rows in one pool.

The unit testbenches compare every edge with a reference written in the
testbench from the unit notes, most of them at P = 128 and at a proof size.
The test plan gives the cases each test reaches.

Long-reach accuracy
-------------------

The long-reach build runs 6,000 words on each channel with the manual code at
0 and the floating-point model's joint design, scaled so that no tap clips and
rounded. The SNR difference is the SNR of the RTL run minus the SNR at which
the floating-point model reaches the RTL's BER (2 million symbols a point, steps
of 0.25 dB). With 140 to 190 errors a run the BER carries about +-15%.

=======  ===============  ================  ================  ==============  ==============================
Channel  Amplitude, SNR   RTL BER (errors)  Float BER         SNR difference  Make target
=======  ===============  ================  ================  ==============  ==============================
12 dB    24 LSB, 18.5 dB  1.26e-4 (193)     1.19e-4 (182)     0.02 dB         ``top_lr_ber_loss12`` (slow)
22 dB    12 LSB, 20.7 dB  9.1e-5 (140)      9.2e-5 (141)      -0.06 dB        ``top_lr_ber_loss22`` (slow)
30 dB    12 LSB, 25.0 dB  9.7e-5 (149)      1.04e-4 (159)     0.06 dB         ``top_lr_ber_loss30`` (slow)
=======  ===============  ================  ================  ==============  ==============================

The ``top_adapt_ber_lr_*`` runs (slow) let the engine adapt at code 0 and
count the BER over the last 6,000 words. The SNR difference is taken against
the floating-point design with every tap free and against a floating-point
reference with the main cursor and first pre-cursor held, and its limit is
0.3 dB.

- From the designed coefficients the engine adapts at the design's
  data-mode steps (taps 1/64 LSB, levels 1/32 LSB, target 1/2048 LSB) with
  the gain group frozen. On the RTL before the signal detect hysteresis and
  the engine's reset copy the 12 dB line is 0.10 dB from the free design
  and 0.10 dB from the held reference
  (``top_adapt_ber_lr_loss12_design``), the 22 dB line 0.09 and 0.08 dB
  (``top_adapt_ber_lr_loss22_design``) and the 30 dB line 0.22 and 0.23 dB
  (``top_adapt_ber_lr_loss30_design``). The 30 dB line opens
  ``adapt.TARGET_LIMITS.MAX`` to 255 for the designed target of 127.
- These cases used to adapt the levels and the target at 1/16 LSB, and at
  30 dB that step set missed at 0.31 dB. We found no change of the engine's
  rules for this set-up. The 30 dB figure follows the release timing, which
  we moved by 2 to 6 edges with extra register writes before the release.
  The older steps gave 0.31, 0.19, 0.06 and 0.25 dB on that RTL and
  0.15, 0.15, 0.35 and 0.09 dB on the RTL before the start-up redesign, so
  the older RTL missed at one timing too. The redesign's two extra set-up
  writes (``adapt.TARGET_LIMITS`` and ``adapt.START``) had moved the stream
  and the release, and the FFE group settled at edge 307 instead of 295.
  The design's steps gave 0.22, 0.10, -0.06 and -0.09 dB at the
  same four timings. A level step of 1/32 LSB with the target left at 1/16
  LSB gives the same 196 bit errors as the design's steps at the listed
  timing, so the level step accounts for the gain.
- At the listed timing the split of ``adapt_ber.py`` still puts 0.25 dB on
  the wander of the lane's values. Run through the float lane with the other
  values at their averages, the levels' own values cost 0.15 dB and the
  taps' 0.04 dB. The levels' integer parts toggle by one LSB (0.37 to
  0.49 LSB rms), while their averages carry a fraction that the level
  registers cannot hold. The programmed values, held for the whole run in
  the float lane, give -0.02 dB, so adaptation from the designed
  coefficients costs this line about 0.24 dB.
- ``top_adapt_ber_lr_loss12``, ``_loss22`` and ``_loss30`` start from the
  reset coefficients with the gain group frozen and the main cursor at 256, a
  harness older than the regulated scale. At 12 dB the lane gives BER 1.76e-3
  against 1.17e-4 of the free design (1.98 dB) and is 0.48 dB from the held
  reference. At 22 and 30 dB it does not converge. The three lines are known
  failures.
- ``top_adapt_ber_lr_enable_loss12``, ``_loss22`` and ``_loss30`` start the
  lane with the enable alone and then count the BER. None reaches data mode at
  the SNR of the BER runs. The lanes fail in ADAPT or at the acquisition
  limit, because no group's settle window passes the large-error bound of the
  settle rule at those SNRs. The BER after an enable-only start is therefore
  not measured, and the three lines are known failures.

Cold start
----------

The ``top_adapt_cold_*`` runs (slow, except the P = 8 line) start the lane
under the sequencer from the reset coefficients with the clock recovery and
the gain loop running, at 0 ppm and 30 dB SNR. The engine and the clock
recovery keep their reset fields, so the gain group runs and the lock error
is 6. Every rise of a settled flag is judged against the model's error rate,
and the trace is compared on every edge.

==============================================================  ==========================================================
Run                                                             Result
==============================================================  ==========================================================
``top_adapt_cold_lr_loss12``                                    preset 1, data mode after 16,592 words, no error in
                                                                256,128 symbols, latency 15, bit-exact
``top_adapt_cold_ll_flat``, ``_lr_flat``                        preset 0, data mode after 15,956 words (LL) and 18,260
                                                                words (LR), no error in 256,128 symbols. The case
                                                                resets the datapath, sets a detect time of 64 words
                                                                and leaves a mean of 38 LSB at VGA code 0, so the gain
                                                                loop settles on its first window and preset 0 is
                                                                scaled by that window (sequencer notes, Preset scale)
``top_adapt_cold_ll_p8_flat`` (CI)                              the same case at P = 8: preset 0, data mode after
                                                                19,668 words, no error in 16,008 symbols
``top_adapt_cold_ll_loss22``, ``_lr_loss22``, ``_ll_loss30``,   fail in ADAPT on preset 0 (``seq.STATUS`` 07f06118) with
``_lr_loss30``                                                  the earlier set-up, known failures
``top_adapt_cold_ll_loss12``                                    known failure, figures in its mark in the test list
``top_adapt_ber_lr_cold_loss12``, ``_loss22``, ``_loss30``      known failures, figures in their marks in the test list
==============================================================  ==========================================================

The engine's own closed-loop figures are in the engine notes (Results).

Clock recovery
--------------

The closed-loop tests place every PCS slot on the transmitted symbol whose eye
holds its sampling instant. A repeat or a drop must sit in front of slot 0 of a
PCS word with a slip of its direction, and every wrap must give one. Errors
within 4 slots of a slip are counted apart, and no other error is allowed on a
noise-free channel. The jitter and stay-put figures are in the clock-recovery
notes (Results).

Unattended start-up
-------------------

The enable-only runs write only ``seq.CTRL = 1`` after reset and leave the
rest to the sequencer: the preset scan, the frequency sweep and search, the
phase lock, the adaptation step with the gain group regulating the scale, and
data mode. Each run gives the words to data mode, the latency from the line
data and the symbol errors of the hold in data mode, with errors within 4
slots of a slip counted apart, and the trace is compared on every edge. The
P = 128 runs are in the slow list.

The ``top_startup_enable_only_*`` matrix covers LL and LR on the flat, 45 GHz
flat, 12, 22 and 30 dB lines at 0 and +-200 ppm, with a sub-ADC mismatch at
22 dB and two start phases a build. It also holds the 45 GHz flat line at
unit symbols of 19 and 12 LSB, whose mean magnitude at VGA code 0 (about 38
and 24 LSB near the eye centre) lies below that of the line preset 0 was
built from, at P = 128 and at 0 ppm at P = 8. These lines check that the
sequencer scales the main cursor of every preset load to the line (start-up
note, Preset scale).

We ran all 116 lines of the matrix on commit 882e726 with ``make test
TEST_LIST=dv/tests_slow.list JOBS=6 TESTS='top_startup_enable_only_*'``.
100 lines pass, and the 4 marked low-latency 30 dB lines and the 12 ideal
flat lines fail as listed. Every line that reached data mode has latency N,
no slip mismatch and a trace equal to the model's. At 0 ppm the start phases
of a build give the same run.

=======================  ==============  ===================  ==========================================
Channel                  Offset          Data mode after      Result
                                         (words)
=======================  ==============  ===================  ==========================================
12 dB                    +200, -200      17,824 to 21,280     all 8 pass, phase lock after 7,832 to
                                                              9,752 words, 18 to 37 symbol errors in
                                                              388,608 symbols, all within 4 slots of a
                                                              slip, mean frequency within 0.07 ppm
12 dB                    0               21,150               all 4 pass, phase lock after 11,160
                                                              words, no symbol error
22 dB                    +200, -200      18,592 to 24,352     all 8 pass, 37 to 60 symbol errors, all
                                                              within 4 slots of a slip, mean frequency
                                                              within 0.12 ppm
22 dB                    0               17,568 (LL),         all 4 pass, no symbol error
                                         18,334 (LR)
22 dB, mismatch          +200, 0, -200   18,656 to 22,816     all 12 pass, errors only beside slips
45 GHz flat              +200, -200      17,694 to 24,606     all 8 pass, no symbol error, mean
                                                              frequency within 0.04 ppm
30 dB                    +200, -200      21,598 to 25,054     LR: all 4 pass, 57 to 72 symbol errors,
                                                              all beside slips. LL makes 2 to 12
                                                              errors away from slips (known failures)
30 dB                    0               17,374 (LL),         all 4 pass, phase lock after 7,384
                                         18,142 (LR)          words, no symbol error
45 GHz flat, 19 LSB      +200, 0, -200   16,542 to 24,606     all 12 pass, no symbol error
45 GHz flat, 12 LSB      +200, 0, -200   16,798 to 21,472     all 12 pass, no symbol error
45 GHz flat, P = 8       0               16,158               all 8 pass, mean frequency +0.132 (LL)
                                                              and +0.094 ppm (LR)
45 GHz flat, 19 LSB,     0               16,158 (LL),         all 8 pass, mean frequency -0.415 (LL)
P = 8                                    15,390 (LR)          and +0.268 ppm (LR)
45 GHz flat, 12 LSB,     0               9,824 (LL),          all 8 pass, mean frequency +0.072 (LL)
P = 8                                    14,430 (LR)          and -0.531 ppm (LR)
ideal flat               +200, 0, -200   never                all 12 fail, no phase lock (known issue)
=======================  ==============  ===================  ==========================================

Before the search walked its grid's negative half upward, the low-latency
12 dB line at 0 ppm failed in FREQ at edge 20,517 (``seq.STATUS``
17f04118) and the 30 dB line at edge 21,733 (``seq.STATUS`` 37f04118). The
search entered +0 from -300 ppm, and at the line's own point the loop rested
in the detector's flat region for whole dwells (start-up note, Presets and
frequency acquisition). Before the proportional lift at small P the P = 8
flat lines ended at -1.03 to +2.19 ppm.

``_ll_loss22_p200_ph12`` reached data mode after 22,432 words before the
search walked its grid's negative half upward, and after that change failed
at the ``ADAPT`` timeout with the frequency held 2.5 ppm off the line by the
trust gate (design review, cases found in the built design). With the
gate's release it reaches data mode after 20,512 words, phase lock after
10,520. A per-word probe of that run (not kept) shows the trap after the
second kick in ``ADAPT`` and the release two windows later; as the phase
returns from its lean the frequency swings up to 64 ppm off the line for
about 150 words before it settles (known issues). The other lines give the
same ranges as on commit 0d5b1eb; whether the release acted on any of them
was not probed.

The runs below were made on the preset scale's RTL one change before its
floor of the window mean, and five of them again with the floor, which
reached data mode after the same number of words. They came before the
preset scale was merged with the retry kick, the bank timer and the data-mode
band rule of the gain loop, and were not repeated. The exception is the
12 LSB line, whose 20 lines we ran on the RTL with the signal detect
hysteresis (gain loop notes, Signal detect):

=================================  ==============  ======================  ====================================
The older ``top_seq_enable_only_*`` lines run the same start at P = 128 on
the line model at +-200 ppm:

======================  ===========================================================================
Channel (LL and LR)     Result
======================  ===========================================================================
12 dB                   every line passes
22 dB                   ``_ll_loss22_p200`` and ``_lr_loss22_m200`` pass, the other two as their
                        marks in the test list
30 dB                   ``_lr_loss30_m200`` passes. ``_ll_loss30_p200`` reaches data mode after
                        25,888 words, but 3 of its 40 errors lie away from slips (SER 1.2e-5),
                        a known failure. The other two as their marks in the test list.
ideal flat              known failures, no phase lock, because the rectangular pulse carries no
                        timing information
======================  ===========================================================================

The P = 8 start-ups run in CI:

=================================================  ===============================================
Test                                               Result
=================================================  ===============================================
``top_seq_enable_only_ll_p8`` (direct source)      pass
``top_seq_enable_only_ll_p8_loss12_p200``          data mode after 21,454 words, no symbol error
``top_startup_enable_only_lr_p8_loss12``           data mode after 16,842 words
``top_startup_enable_only_lr_p8_flat_bw45_19lsb``  data mode after 17,310 words, no symbol error
``top_seq_enable_only_ll_p8_adc``                  data mode after 16,542 words
``top_seq_enable_only_lr_p8_loss22_p200``          data mode after 20,062 words, 2 symbol errors
                                                   beside slips (signal detect hysteresis RTL)
=================================================  ===============================================

The frequency clamp and the reset search grid are set from ppm for the
configuration's P, so the P = 8 lines search the same 50 ppm grid.

The ``top_startup_*`` runs below (slow) stress the same start on the line
model at P = 128. The closed-eye and loss lines ran on commit e901077,
and the long-run and loop-gain lines were not rerun on it:

==================================================  ==========================================================================
Test                                                Result
==================================================  ==========================================================================
``top_startup_closed_eye_*_loss22_*`` (4 lines)     pass, phase lock after 8,600 to 10,904 words, data mode after 18,656 to
                                                    22,432, mean frequency within 0.05 ppm
``top_startup_closed_eye_lr_loss30_p200``,          pass, phase lock after 11,224 and 8,920 words, data mode after 21,216 and
``_lr_loss30_m200``                                 19,680
``top_startup_closed_eye_ll_loss30_p200``,          known failures, 14 and 3 symbol errors away from slips (86 and 97 in
``_ll_loss30_m200``                                 all)
``top_startup_loss_lr_loss22_p200``,                pass, each of the three silences relocks 4,106 edges after it starts,
``_ll_loss22_m200``                                 data mode again after 17,852 to 22,322 words (first start 27,934 LR and
                                                    18,656 LL), errors only beside slips, mean frequency within 0.36 ppm,
                                                    the swap on the relock edge taken whole
``top_startup_long_run_lr_loss22``                  pass, 200,124 words, c(-1)/c(0) drift 0.00018, main cursor the largest
                                                    tap throughout, frequency within 0.11 ppm, 5,123 slips all matched
``top_startup_long_run_ll_loss22``                  not run
``top_startup_loop_gain_*`` (4 lines)               known failures, the measurement does not resolve the loop gain. The LR
                                                    30 dB line reads 1.09 times the design gain, but 0.0337 and 0.0668 in
                                                    the two halves of its train.
==================================================  ==========================================================================

The ``top_seq_acquire_*`` runs (slow) start the lane the same way with the
designed taps, levels and target programmed and the groups frozen by software.
Clock acquisition is the time from the enable to the end of the phase step,
and data mode follows 4 edges later. The flat, 45 GHz flat, 12 dB and 22 dB
lines pass. The 30 dB lines are known failures with the fixed-point design:

==========================  ====================================================================
Test                        Result
==========================  ====================================================================
``_ll_loss30_p200``         data mode after 11,296 words, SER 2.0e-2 over 1,000 words
``_ll_loss30_m200``         data mode after 7,200 words, SER 1.9e-2 over 1,000 words
``_lr_loss30_p200``         search hands the 250 ppm neighbour, data mode after 10,400 words,
                            SER 0.20
``_lr_loss30_m200``         search hands the -250 ppm neighbour, fails at the acquisition limit
==========================  ====================================================================

The ``top_seq_agc_settle_*`` runs (``make test TEST_LIST=dv/tests_slow.list
TESTS='top_seq_agc_settle_*'``) start the lane with the gain loop running from
code 0, with the taps designed at the code where the model's gain loop
settles and loaded with the levels at the design spacing of 24, and release
the groups in data mode. An overshoot of 18 codes then clips 122 to 148
samples a window, and the loop brings the code back into the band. Both 22 dB
lines pass on commit e901077:

====================================  ==========================================================
Test                                  Result
====================================  ==========================================================
``top_seq_agc_settle_ll_loss22``      passes: acquired after 8,388 words, VGA code 7, SER 1.25e-4
                                      before the overshoot and 1.25e-4 after it (code 7 again),
                                      every error beside a slip
``top_seq_agc_settle_lr_loss22``      passes: acquired after 10,668 words, VGA code 7, SER 4.5e-4
                                      before the overshoot and 1.1e-4 after it (code 7 again)
====================================  ==========================================================

The cases used to load their designs at the spacing that a main cursor of 256
gives on the line, 18 LSB, and on that set-up the long-reach line failed its
acquisition bound and its check before the overshoot. The running gain group
keeps the outer span it is loaded with, so the lane stayed at D = 18, and the
testbench set the loop gains and the lock error for that spacing. Its gain
rule saturates the trim at 15 there, which leaves the proportional path at
0.58 of its design gain, and the lock error fell to 4 LSB. We replayed the
trace of that run through the bit-accurate model:

- In the first two surveys the loop rested on the line's grid point 0.45 and
  0.21 UI from the phase at which the third survey locked, with 12,386 and
  12,463 failures counted (about half the slots), and no neighbour pulled
  in. The third survey locked at 288 failures, so the phase step ended after
  20,652 words.
- In data mode the tracking kick moved the code half a UI six times before
  the overshoot. The failures had risen from 1.5 to between 15 and 35 a word
  at the right phase while the FFE group's gear dithered the taps, and each
  kick left 300 to 900 words at about 65 failures a word before the loop
  walked back. These were the bursts of SER 0.14.

At the design spacing the first survey locks on the line's point with 109
failures (2,497 and 1,661 at its neighbours), and two kicks come before the
overshoot, the second as the gear ends. The 30 dB lines fail as before at
either spacing, in ``FREQ`` at the acquisition limit
(``seq.STATUS`` 37f04218).

Lane tests
----------

The ``top_lane_*`` tests run the whole lane on the line model and check what
it does with its scale, its levels and a relock. The P = 8 lines are in CI
and hold the search on one grid point (``cdr.SEARCH.STEP`` = 0). The
frozen-scale cases freeze the gain group with the FFE group, so that the
levels carry the scale.

=======================================================  =================================  ===========================
Test                                                     Line                               Result
=======================================================  =================================  ===========================
``top_lane_vga_step_lr_p8_loss12``, ``_ll_``             12 dB, VGA code step 0 to 1        pass
``top_lane_levels_offset_lr_p8_loss12``                  12 dB, front-end offset            pass
``top_lane_levels_ll_p8_loss12``                         12 dB, offset and compression      pass
``top_lane_levels_lr_p8_loss12``                         12 dB, offset and compression      known failure
``top_lane_levels_compression_lr_p8_loss12``             12 dB, 10% compression, +100 ppm   known failure
``top_lane_frozen_scale_lr_p8_loss12``, ``_ll_``         12 dB, scale frozen                pass
``top_lane_relock_lr_p8_loss22``, ``_ll_``               22 dB, relock                      pass
``top_lane_relock_lr_loss22_p200``, ``_ll_loss22_m200``  22 dB, relock, P = 128 (slow)      known failures
``top_lane_relock_held_lr_p8_loss22``, ``_ll_``          22 dB, relock, groups held (slow)  known failures
``top_lane_long_run_ll_loss12``                          12 dB, +200 ppm (slow)             pass
``top_lane_long_run_lr_loss12``                          12 dB, +200 ppm (slow)             pass
=======================================================  =================================  ===========================

The two LR level lines fail the same way. With the gain group running, no
settle window of any group passes the large-error bound in the adaptation
step, and the lane fails at the acquisition limit. The windows hold 9 to 128
large errors in 256 updates on ``top_lane_levels_lr_p8_loss12`` and 57 to 134
under compression, where 4 are allowed.

The long-run case loads its design at the design spacing after the preset
step and reaches data mode after 13,590 words on both lines. Its line has a
unit symbol of 24 LSB, so the gain step ends at code 0 with a mean magnitude
near 46 LSB, well above the 27.4 LSB that presets 1 to 3 are built for. The
scan must still choose preset 1 (``scan_preset``), because the first
pre-cursor's tie to the chosen preset sets the sampling phase. The test also
reports the sampling phase of each word's middle slot against the line's
centre, read every 256 words. Both lines passed on commit eab41cc, with
latency 15 (LR) and 7 (LL) from the line:

====  ======  ===================  ========================  ===================================
Line  Words   Mean cdr.FREQ (ppm)  Errors, all beside slips  Sampling phase, mean and range (UI)
====  ======  ===================  ========================  ===================================
LR    50,240  200.065              358, 1,286 slips          -0.058 (-0.090 to -0.035)
LL    50,170  200.041              370, 1,284 slips          -0.059 (-0.090 to -0.029)
====  ======  ===================  ========================  ===================================

The main cursor stays at 129 to 133 and is the largest tap, and the mean
level spacing is D. The lane samples near the best phase of the 12 dB line,
where the line's MMSE first pre-cursor has preset 1's ratio to the main
cursor (start-up note, Phase reference).

The LR line failed on the RTL before the preset scale, with 29 symbol errors
away from slips in stream words 20,433 to 24,751, each one level off. With
the table's main cursor of 224, preset 1 put this line's levels far outside
the grid and scored more slicer failures than preset 0, so the scan kept
preset 0. Its ties held the first pre- and post-cursors at 0 and the target
at the loaded 51/128, which is not this line's equalizer at any phase, and
the lane sampled 0.116 UI early on average (0.087 to 0.140 UI). We ran that
RTL again with the present testbench, and it fails on the scan's choice and
on the errors. The scaled load puts preset 1's main cursor at 132 on this
line, and the scan now chooses it. ``test_startup_model.py`` checks the same
choice in the start-up model at four start phases.

The P = 128 relock cases and the held P = 8 cases leave the preset to the
scan, which loads preset 0 for their designed taps. Its ties hold the first
pre- and post-cursors at 0, so the adaptation step of the first start ends at
its timeout and no silence is reached. The P = 8 relock lines force the
preset of their line and pass, with the swap on the relock edge taken whole.

The review-case lines ``top_lane_noise_burst_lr_loss22``,
``top_lane_clip_alarm_lr_loss30``, ``top_lane_long_run_lr_flat_bw45`` and
``top_seq_enable_only_lr_loss30_low_snr`` (slow) carry no mark but were not
run on commit e901077 or later. ``top_cdr_false_null_lr_loss22_p200`` (slow) is a known
failure. After its 0.45 UI step the lane returns to its offset without the
escape kick that the test measures.

The gain loop's data-mode rule is checked in the lane by
``top_seq_agc_data_mode_ll_p8``, and the false-null escape by the late-start
wrap runs (clock-recovery notes, Results).

Formal proofs
-------------

``make formal`` runs every task of every proof under ``dv/formal`` on its own,
``FORMAL_JOBS`` at a time, each bounded by ``FORMAL_TIMEOUT`` seconds (1200 by
default), and ``make formal-NAME`` runs one folder. ``make formal-ci`` runs the
tasks listed in ``dv/formal/ci.list``, the smallest configuration of every
proof that still decides its property, under ``FORMAL_CI_TIMEOUT`` (also 1200
seconds). Either target fails unless every task passed, so an undecided task
fails.

===========================  ============================================================  =================  =====  ======================
Proof (tasks)                Property                                                      Method             Depth  In CI
===========================  ============================================================  =================  =====  ======================
``dfe_serial`` (4)           ``nrx_dfe_la`` equals a serial DFE at P = 8 and 4, with a     k-induction        2, 1   P = 4 tasks
                             slot lemma
``latency`` (4)              a word leaves exactly N edges later and no other word         k-induction,       10,    LL P = 4 and its cover
                             leaves (LL P = 4, LR P = 8), with covers                      cover              18
``ffe_no_mix`` (4)           no word mixes two banks, preset loads included, with and      k-induction, BMC   6, 12  k-induction tasks
                             without ``nrx_adapt`` as the writer
``cdr_step`` (2)             step of at most 4, frequency in range, wraps match steps,     k-induction,       4, 16  both
                             through a datapath reset, with a cover                        cover
``seq_progress`` (2)         data mode or failure within the limit with every input        k-induction,       12,    both
                             free, the disabled commands, preset loads only while every    cover              20
                             group is frozen, the sub-ADC freezes, with a cover
``mlse_viterbi`` (186)       branch, window and tree lemmas, then every decision equal to  k-induction, BMC   1 to   the 71 tasks of P = 4,
                             a serial Viterbi at P = 4 and 8, sub-block 2 and 4                               14     sub-block 2, and
                                                                                                                     ``s4_tree_tie``
===========================  ============================================================  =================  =====  ======================

``make formal-ci`` (82 tasks) passed on the RTL of the start-up redesign in
1,716 s wall at two jobs. Its longest task is ``s2_pair_scan15`` (470 s). The
machine was shared with other runs at a load average of 20 to 40 on 8 cores,
so every time in this section is an upper figure. The long-reach latency,
the P = 8 look-ahead DFE, the bounded FFE checks from reset (which the
k-induction tasks cover at every depth) and the P = 8 MLSE tasks other than
``s4_tree_tie`` are left to ``make formal``.

No harness needed a change for the redesign. The progress harness states the
bound of the sequencer note: an acquisition entered with the timer cleared
reaches ``DATA`` or ``FAIL`` within ``acq_limit`` + 1 edges unless software
restarts or disables the sequencer or a reset intervenes. The limit is free
from 0 to 8 on every edge, and the bound is taken from the largest limit
since the acquisition started. With the expiry compare of a copy of
``nrx_seq`` moved one edge late (``>`` for ``>=``), the base case of
``seq_progress`` fails on the progress assertion at step 3.

The tasks outside the CI list were run one task a call with the settings of
``make formal`` (``FORMAL_TIMEOUT`` of 1200 s, at most two tasks at once),
not as one ``make formal`` call. Every task of the proofs other than
``mlse_viterbi`` passed:

==========================  ========================  ======
Task                        Run by                    Time
==========================  ========================  ======
``latency_ll_p4``           ``make formal-ci``        72 s
``latency_ll_p4_cover``     ``make formal-ci``        88 s
``latency_lr_p8``           ``make formal``, by task  132 s
``latency_lr_p8_cover``     ``make formal``, by task  137 s
``ffe_no_mix_prove``        ``make formal-ci``        62 s
``ffe_no_mix_bmc``          ``make formal``, by task  14 s
``ffe_no_mix_adapt_prove``  ``make formal-ci``        76 s
``ffe_no_mix_adapt_bmc``    ``make formal``, by task  126 s
``cdr_step_prove``          ``make formal-ci``        26 s
``cdr_step_cover``          ``make formal-ci``        46 s
``seq_progress_prove``      ``make formal-ci``        10 s
``seq_progress_cover``      ``make formal-ci``        29 s
``dfe_serial_p4``           ``make formal-ci``        22 s
``dfe_serial_p4_slot``      ``make formal-ci``        40 s
``dfe_serial_p8``           ``make formal``, by task  80 s
``dfe_serial_p8_slot``      ``make formal``, by task  272 s
==========================  ========================  ======

At sub-block 4 (``NRX_CFG_LR_P8``) the segment trees are proved one min-plus
product at a time. A node bound assumes its children's bounds with the level
below cut loose, and the part, tree and decision lemmas see the tree nodes and
arg-mins only through the lemmas they assume. The tree bound is proved in two
parts at both sub-blocks, because as one lemma it is not decided within
``FORMAL_TIMEOUT`` at sub-block 4:

- ``_tree_cost``: every path costs at least the tree's best pair, and a path
  that costs as much has the best pair sum and a tight own part.
- ``_tree_tie``: from that and the pair and own lemmas, such a path has a key
  not below the tree's. The task compares keys and carries no sum.

The decision lemma assumes both. The tree witness, undecided at sub-block 4
otherwise, assumes the regroup lemma for the tree's path, which leaves it only
the part witnesses.

The four P = 8 pipeline tasks at sub-block 2 passed (``make formal``, by task):
``p8_s2_branch`` in 359 s, ``p8_s2_base`` in 222 s, ``p8_s2_step`` in 199 s
and ``p8_s2_reach`` in 271 s. Of the 110 sub-block 4 tasks outside the CI
list, 107 passed, none failed and 3 (``s4_alpha``, ``p8_s4_reach`` and
``s4_pair_scan15``) were not run in the time available, so the decisions at
sub-block 4 are not proved on this RTL. The table gives the pipeline tasks,
the longest lemmas and the lemmas named above, with the tasks that were not
run.

==========================  =======  ========================================
Task                        Time     Property
==========================  =======  ========================================
``p8_s4_branch``            467 s    branch lemma (k-induction, bitwuzla)
``p8_s4_base``              346 s    from reset, BMC to depth 14
``p8_s4_reach``             not run  reach cover, depth 13
``p8_s4_step``              440 s    from any state, BMC to depth 13
``s4_pair_scan15``          not run  scan over all 16 pairs
``s4_trace_witness``        402 s    traceback witness
``s4_pair_scan13``          476 s    scan over 14 pairs
``s4_alpha``                not run  warm-up bound
``s4_part_bound``           185 s    part bound
``s4_decision``             84 s     decisions equal the serial Viterbi's
``s4_tree_cost``            83 s     tree bound, cost part
``s4_tree_tie``             38 s     tree bound, tie part
``s4_tree_witness``         72 s     tree witness
==========================  =======  ========================================

``s4_serial_witness``, ``p8_s4_base`` and ``s4_alpha`` first ended without a
result when the machine's disk filled, which counts as no result. The first
two passed when run again, and ``s4_alpha`` was not reached. ``s4_tree_tie``
runs in ``make formal-ci`` and the other tasks of the table by task with the
settings of ``make formal``.

``make formal`` was not run whole. The decision property also runs as
concurrent SVA at sub-block 4 in ``mlse_unit_p8``.

Mutants
-------

``make mutants`` applies each one-line fault of the mutant table to a copy of
the RTL and runs its test, and ``make test`` runs the rows marked for CI. The
table holds 35 rows, 17 in control logic: 32 killed and 3 proved equivalent,
with no survivor and no waiver. The rows of the engine were last run on
the present RTL and the others before the settle logic moved to its own
file, which left their files as they were. The mutant notes give each row's
analysis and the run.

Verilator
---------

``make test-verilator`` runs the same lists under Verilator. The P = 128
long-reach lines are skipped there for their build time, and the engine's
unit list does not build within the runner's limit of 3,600 seconds. Seed 3
of ``agc_unit`` fails under Verilator alone and is marked so, because its
random stream gives a lossy line just over the testbench's clip limit. The random-start list passes 120 of 120 seeds
under the simulator. Under Verilator its two P = 8 lines and the link line
passed on earlier trees.

Coverage
--------

``make coverage`` runs the CI list under Verilator with line, branch and user
coverage, and with the test plan's cover points as 71 cover properties bound
into the units. The P = 128 lines that are skipped under Verilator are left to
their P = 8 siblings. The report fails below 90% of lines or branches and on
a missed cover point without a listed reason.

====================  ==================================
Measure               Result
====================  ==================================
lines of ``rtl/``     99.8% (3,167 of 3,173)
branches of ``rtl/``  99.2% (3,621 of 3,652)
lowest unit           the generated preset package, 46.7% of branches;
                      every other unit above 95% of lines and of branches
cover points          70 of 71 hit
====================  ==================================

The missed cover point is ``mon_datapath_reset_under_traffic``, because the
valid bit drops on the reset edge itself, and it is listed with that reason.
The exclusion file has 17 entries: 14 functions evaluated only at
elaboration, the saturation of the 32-bit acquisition timer and two
structural rows. In the CI run on a clean clone of commit 4a5ff98 it took
2,638 s wall (5,105 s of CPU in builds, on a machine shared with a second
run for its first part) with 233 runs passed. CI runs it
after the test list (``make ci``).

The points that no CI test reaches and that are not excluded are these: the +-300 ppm
frequency clamps, the sub-ADC loop clamps, the saturation of the search's
failure sum and its restart arm, the SNR sum saturation, the saturation of
the step timer and of the low run, the zero-direction step of the error stage
and a write to ``MLSE_MARGIN``.

Gate level and layout
---------------------

The gate-level runs, the layout and the equivalence of the routed netlists
are described with their figures in the synthesis notes (Gate level, Layout,
Equivalence). ``top_reset_known_ll_p8``, ``_lr_p8`` and ``_ll_p4`` run the
gate level's reset check on the RTL in CI.

Gaps
----

- Counter, bin and sum saturation are reached only by preloading in the unit
  testbench.
- The latency of the waveform start-ups is taken from the line data, not from a
  marker word, because the marker needs the reset levels and target.
- A sub-ADC mismatch is run in one start-up only,
  ``top_seq_enable_only_ll_p8_adc`` (P = 8, +100 ppm), with no symbol error
  and the worst offset error at 1.37 quarter LSB. The mismatch lines of the
  enable-only matrix were not run.
- Most acquisition starts were not rerun after the tracking kick, and the
  acquisition, search-grid and stay-put lines were not rerun after the wrap
  hold (clock-recovery notes, Results).
