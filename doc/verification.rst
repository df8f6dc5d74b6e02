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
and the monitor. The long runs are in ``dv/tests_slow.list``. A known failure
carries ``xfail`` with its figures and stays in its list. ``make test`` runs
the model tests, the list and the CI mutant rows in one pool.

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

The ``top_adapt_ber_lr_*`` runs (slow) let the engine adapt at code 0 and count
the BER over the last 6,000 words. From the designed coefficients the lane
stays within 0.18, 0.08 and 0.15 dB of the free design. From the reset
coefficients at 12 dB it gives BER 2.18e-3 against 1.17e-4 (2.20 dB), of which
1.58 dB is the first pre-cursor tap held at 0, and at 22 and 30 dB it does not
converge. These runs were not repeated on the final tree.

Cold start
----------

The ``top_adapt_cold_*`` runs (slow) start the lane under the sequencer from
the reset coefficients with the clock recovery and the gain loop running, at
0 ppm and 30 dB SNR. Every rise of a settled flag is judged against the model's
error rate, and the trace is compared on every edge.

===============================================  ============================================================
Run                                              Result
===============================================  ============================================================
``top_adapt_cold_ll_flat``, ``_lr_flat``         no aid, data mode after 8,016 words, no error in 256,256
                                                 symbols, latency N, bit-exact
``top_adapt_cold_lr_loss12``                     data mode after 36,916 words, no error, latency 15,
                                                 bit-exact
``top_adapt_cold_lr_loss22``                     data mode after 49,334 words, 2 errors in 256,256 symbols
                                                 (known failure)
``top_adapt_cold_ll_loss12``, ``_ll_loss22``     FFE step after the second search times out (known
                                                 failures)
``top_adapt_cold_ll_loss30``, ``_lr_loss30``     FFE step after the second search times out, no group
                                                 settled (known failures)
``top_adapt_ber_lr_cold_loss22``, ``_loss30``    FFE step times out at the BER run's SNR (known failures)
===============================================  ============================================================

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

The ``top_seq_enable_only_*`` runs (slow) write only ``seq.CTRL = 1`` after
reset, on the line model at +-200 ppm with start phases of 0, 4, 8 and 12
sixteenths of a UI. Each gives the words to data mode, the latency from the
line data and the symbol errors of 2,000 words in data mode, errors beside a
slip counted apart, and the trace is compared on every edge.

========================  ================================================================================
Channel (LL and LR)       Result
========================  ================================================================================
ideal flat                data mode after 22,808 to 25,112 words with no aid, latency N, bit-exact, but
                          SER 3.8e-3 to 7.8e-3 away from slips (known failures)
12 dB                     data mode after 51,902 to 59,966 words, no error away from slips, latency N,
                          bit-exact
22 dB                     second FFE visit times out with the frequency at +300 ppm (known failures)
30 dB                     the same (known failures)
direct source, P = 8, LL  ``top_seq_enable_only_ll_p8``: data mode after 41,532 words, latency N, bit-exact
line model, P = 8         ``top_seq_enable_only_ll_p8_loss12_p200``, ``_lr_p8_loss22_p200``: known
                          failures, because the reset values are sized for P = 128
========================  ================================================================================

Of the 12 dB lines only ``top_seq_enable_only_ll_loss12_p200`` (58,046 words)
and ``top_seq_enable_only_lr_loss12_m200`` (51,902 words) were run on the
present RTL. At P = 8 the reset search grid is 800 ppm apart, the frequency
clamp is 4,800 ppm and the signal detect level is compared with 8-sample
words.

The ``top_seq_acquire_*`` runs (slow) start the lane the same way with the
designed taps, levels and target programmed and the groups frozen by software.
Clock acquisition is the time from the enable to the end of the phase step, and
data mode follows 4 edges later. The SER covers the 1,000 words after data
mode.

====================  ==============================================  =================================================
Channel (LL and LR)   Clock acquisition (words)                       After data mode
====================  ==============================================  =================================================
ideal flat            9,500 (+200 ppm), 7,196 (-200 ppm)              no error, line's grid point, latency N, bit-exact
12 dB                 9,500, 7,196                                    7 to 13 errors, all beside slips, bit-exact
22 dB                 14,492, 7,196                                   13 to 22 errors, all beside slips, bit-exact
flat, 45 GHz limit    9,888, 12,576, 9,888, 7,584, each after a kick  no error, line's grid point, bit-exact
30 dB, fixed point    LL 11,296 and 7,200, LR wrong point or none     LL SER 2.0e-2 and 1.9e-2, LR SER 0.20 or failure
                                                                      (known failures)
====================  ==============================================  =================================================

On the 22 dB channel the gain loop settles without a limit cycle
(``top_seq_agc_settle_*_loss22``, slow). The 30 dB lines of that test fail with
the 30 dB start-up.

Lane tests
----------

The ``top_lane_*`` tests run the whole lane on the line model and check what
it does with its scale, its levels and a relock. The P = 8 lines are in CI
and hold the search on one grid point (``cdr.SEARCH.STEP`` = 0), because the
reset grid is 800 ppm apart at P = 8.

Where the gain group runs, a case loads its MMSE design scaled to the design
spacing with the levels -48, -16, 16 and 48, because the group keeps the outer
span it loads. It also forces the preset of its own line, because the first
pre-cursor is tied to the chosen preset and the scan, which scores the best
word of 8 slots at P = 8, often ties to preset 0. The frozen-scale cases
freeze the gain group with the FFE group, so that the levels carry the scale.

=======================================================  =================================  =========================================================
Test                                                     Line                               Result
=======================================================  =================================  =========================================================
``top_lane_vga_step_lr_p8_loss12``, ``_ll_``             12 dB, VGA code step 0 to 1        pass, no error in 16,016 symbols before or after the step
``top_lane_levels_offset_lr_p8_loss12``                  12 dB, front-end offset            pass, no error, 0 of 31 table values differ
``top_lane_levels_ll_p8_loss12``                         12 dB, offset and compression      fails, no data mode (open fault below)
``top_lane_levels_lr_p8_loss12``                         12 dB, offset and compression      known failure, no data mode
``top_lane_levels_compression_lr_p8_loss12``             12 dB, 10% compression, +100 ppm   known failure, no data mode
``top_lane_frozen_scale_lr_p8_loss12``                   12 dB, scale frozen                pass, spacing 0.893 of the design (0.9 +- 0.03)
``top_lane_frozen_scale_ll_p8_loss12``                   12 dB, scale frozen                fails, no data mode (open fault below)
``top_lane_relock_lr_p8_loss22``                         22 dB, relock                      pass, no error after either data mode, latency 15
``top_lane_relock_ll_p8_loss22``                         22 dB, relock                      known failure
``top_lane_relock_lr_loss22_p200``, ``_ll_loss22_m200``  22 dB, relock, P = 128 (slow)      known failures
``top_lane_relock_held_lr_p8_loss22``, ``_ll_``          22 dB, relock, groups held (slow)  known failures, kept for diagnosis
``top_lane_long_run_ll_loss12``                          12 dB, +200 ppm (slow)             pass, 50,170 words, mean 199.959 ppm, latency 7
``top_lane_long_run_lr_loss12``                          12 dB, +200 ppm (slow)             fails, 29 errors away from slips, mean 200.050 ppm
=======================================================  =================================  =========================================================

The long-run case loads its design at the design spacing and reaches data
mode after 13,590 words on both lines. Over the run the gain group holds the
main cursor at 128 to 130, the largest tap, and the outer level span at 3D.
The LL line slips 1,284 times and the LR line 1,286 times, each matched to a
wrap. The LL line's 464 errors all lie beside slips. The LR line's trace
matches the model, but 29 of its 443 errors lie away from slips, in stream
words 20,433 to 24,751. Each is one level off (12 sent at +1, 10 at -1, 5
at -3, 2 at +3), at a sampling phase 0.09 to 0.13 UI early. The fault is
open.

Three design faults show in these runs and are open:

- On a silent line the decisions alternate between the inner levels, so every
  word has P transitions and the density floor never holds the engine or the
  clock recovery. On ``top_lane_relock_ll_p8_loss22`` the inner levels fall
  from 15 to 5 over the silence in data mode and to 1 over the silence in the
  adaptation step, and after the second relock that step ends at its timeout.
  The long-reach line reaches data mode after both relocks. The bank swap on
  the relock edge is taken whole.
- With the reset settle fields a good window has at most 4 large errors in
  256 updates. Under 10% front-end compression the lane makes 5 to 134 a
  window, and no window of any group is good in 19,000 words of the
  adaptation step, in both builds.
- With the FFE and gain groups frozen on ``top_lane_frozen_scale_ll_p8_loss12``
  the sampling phase wanders over the whole UI through the adaptation step,
  59 to 107 of 256 updates a window are large errors and the frequency ends
  at -347.4 ppm on a +100 ppm line. The long-reach line settles.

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
``ffe_no_mix`` (4)           no word mixes two banks, with and without ``nrx_adapt`` as    k-induction, BMC   6, 12  k-induction tasks
                             the writer
``cdr_step`` (2)             step of at most 4, frequency in range, wraps match steps,     k-induction,       4, 16  both
                             through a datapath reset, with a cover                        cover
``seq_progress`` (2)         data mode or failure within the limit with every input        k-induction,       12,    both
                             free, the disabled commands, the driven trim, the sub-ADC     cover              20
                             freezes, with a cover
``mlse_viterbi`` (186)       branch, window and tree lemmas, then every decision equal to  k-induction, BMC   1 to   the 71 tasks of P = 4,
                             a serial Viterbi at P = 4 and 8, sub-block 2 and 4                               14     sub-block 2, and
                                                                                                                     ``s4_tree_tie``
===========================  ============================================================  =================  =====  ======================

``make formal-ci`` (82 tasks) passed on the final RTL in 1,121 s wall at two
jobs, with nothing else running beside it. Its longest task is
``s2_pair_scan15`` (425 s). The long-reach latency, the P = 8 look-ahead DFE,
the bounded FFE checks from reset (which the k-induction tasks cover at every
depth) and the P = 8 MLSE tasks other than ``s4_tree_tie`` are left to
``make formal``.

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
the part witnesses. All 107 ``s4_`` lemma tasks passed, run two at a time as
``make formal-mlse_viterbi`` runs them (smtbmc with yices, depth 1), 92 of them
in under a minute. The pipeline tasks at sub-block 4 passed on the final RTL,
so the decisions at sub-block 4 are proved. The table gives the pipeline
tasks, the longest lemmas and the lemmas named above. The times were taken on
a shared machine, and the longest task leaves about 40% of ``FORMAL_TIMEOUT``.

==========================  =======  ========================================
Task                        Time     Property
==========================  =======  ========================================
``p8_s4_branch``            318 s    branch lemma (k-induction, bitwuzla)
``p8_s4_base``              333 s    from reset, BMC to depth 14
``p8_s4_reach``             643 s    reach cover, depth 13
``p8_s4_step``              275 s    from any state, BMC to depth 13
``s4_pair_scan15``          712 s    scan over all 16 pairs
``s4_trace_witness``        605 s    traceback witness
``s4_pair_scan13``          465 s    scan over 14 pairs
``s4_alpha``                441 s    warm-up bound
``s4_part_bound``           195 s    part bound
``s4_decision``             28 s     decisions equal the serial Viterbi's
``s4_tree_cost``            26 s     tree bound, cost part
``s4_tree_tie``             23 s     tree bound, tie part
``s4_tree_witness``         15 s     tree witness
==========================  =======  ========================================

``make formal`` was not run whole on the final RTL. The decision property also
runs as concurrent SVA at sub-block 4 in ``mlse_unit_p8``.

Mutants
-------

``make mutants`` applies each one-line fault of the mutant table to a copy of
the RTL and runs its test, and ``make test`` runs the rows marked for CI. The
table holds 33 rows, 15 in control logic. ``make mutants-ci`` gives 29 killed,
3 proved equivalent and 1 waived with its reason. The mutant notes give each
row's analysis.

Verilator
---------

``make test-verilator`` runs the same lists under Verilator. The P = 128
long-reach lines are skipped there for their build time, and the engine's
unit list does not build within the runner's limit of 3,600 seconds. Two unit
lines fail under Verilator alone and are marked so: seed 3 of ``agc_unit``,
whose random stream gives a lossy line just over the testbench's clip limit,
and ``cdr_unit_random_init``, whose random start state also sets the
testbench. The random-start list passes 120 of 120 seeds
under the simulator. Under Verilator its two P = 8 lines pass on the final RTL,
and the link line passed on an earlier tree.

Coverage
--------

``make coverage`` runs the CI list under Verilator with line, branch and user
coverage, and with the test plan's cover points as 72 cover properties bound
into the units. The P = 128 lines that are skipped under Verilator are left to
their P = 8 siblings. The report fails below 90% of lines or branches and on
a missed cover point without a listed reason.

====================  ==================================
Measure               Result
====================  ==================================
lines of ``rtl/``     99.9% (2,775 of 2,779)
branches of ``rtl/``  99.5% (3,200 of 3,216)
lowest unit           above 97% of lines and of branches
cover points          71 of 72 hit
====================  ==================================

The missed cover point is ``mon_datapath_reset_under_traffic``, because the
valid bit drops on the reset edge itself, and it is listed with that reason.
The exclusion file has 18 rows: 15 functions evaluated only at elaboration,
the saturation of the 32-bit acquisition timer and the two wiring-only build
tops. In the CI run on a clean clone a cold run took 733 s wall (2,486 s of
CPU in builds) beside ``make formal-ci``, with 191 runs passed. CI runs it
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
- The only start-up run with a sub-ADC mismatch,
  ``top_seq_enable_only_ll_p8_adc``, is a known failure (sequencer notes,
  Results).
- The 20 MHz jitter runs and most acquisition starts were not rerun after the
  tracking kick (clock-recovery notes, Results).
