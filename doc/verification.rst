Verification
============

The lane is checked against a bit-accurate transaction model written from the
specification. Every top-level test that writes a trace replays it through
the model after the run (``dv/model/check_trace.py``), which compares every
output port on every edge, so the model decides whether a word, a tap, a
level or a counter is right. Accuracy is judged separately, against a
floating-point model of the same architecture and against PAM4 theory on the
flat channel. The hard mechanisms (latency, bank swaps, the step limit, the
look-ahead DFE, the MLSE decisions and the sequencer's progress) are also
proved at P = 4 and P = 8, and every proved property runs as concurrent SVA in
the testbenches.

Models and stimulus
-------------------

- The bit-accurate model (``dv/model``) steps the lane one edge at a time,
  with every register, table and counter of the RTL, and has its own tests,
  which ``make test`` runs before the test list.
- The floating-point model runs the same architecture with unrounded
  coefficients and metrics. The long-reach BER runs compare the RTL with it on
  the same ADC words.
- The channel model (``dv/model/channel.py``) writes the oversampled waveform
  at 64 points a UI, with insertion loss, reflections, AWGN, sinusoidal jitter
  and a ppm offset, from named seeds. The top-level testbench samples it
  through behavioral front-end, interpolator and ADC models.
- Tests that need exact control of the words (sequencer, gain loop, monitor)
  use a direct PRBS word source in the testbench instead of the waveform.

The testbench and the channel model are described in the Top-level testbench
notes, and the test lists, the runner and the two simulators in Tests and
simulators.

Simulation
----------

Every test is one line of a test list. ``dv/tests.list`` is the CI list and
includes the unit lists and the top-level lists of the engine, the start-up
and the monitor. The long target runs are in ``dv/tests_slow.list`` and run
with ``make test TEST_LIST=dv/tests_slow.list``, which includes one list an
area (``dv/tests/slow_*.list``). A failing test that is a known issue carries
``xfail`` with its figures and stays in the list. ``make test`` runs the
model tests, the list and the CI mutant rows in one pool, longest first, and
keeps compiled models in ``$(BUILD)/sim-cache`` for later runs.

The units with a testbench of their own are checked on every edge against a
reference written in the testbench from the unit notes, most of them at
P = 128 and at a proof size.

.. list-table::
   :header-rows: 1
   :widths: 26 50 24

   * - Tests
     - What they show
     - Make target
   * - ``dfe_la_unit``
     - decisions equal a serial DFE (``nrx_dfe_la_serial_chk``)
     - ``make test TESTS='dfe_la_*'``
   * - ``mlse_unit*``
     - decisions equal a serial Viterbi with register-exchange survivors and
       the stated tie order, flags equal margins from exhaustive search of
       the window, saturated inputs reach the metric bound
     - ``make test TESTS='mlse_*'``
   * - ``ffe_unit*``, ``levels_unit``
     - direct convolution with both banks, swaps from either source and both
       on one edge, refused writes, table switching at one word
     - ``make test TESTS='ffe_*,levels_*'``
   * - ``cdr_unit*``
     - code, phase, frequency, wraps, lock and low density on every edge,
       both limits, the search, manual slews
     - ``make test TESTS='cdr_unit*'``
   * - ``adc_if_unit*``, ``demap_unit``, ``regs_unit*``, ``csa_unit``
     - sub-ADC loops and unfreeze, slips at every front-end delay, every
       register rule, the carry-save sum
     - ``make test TESTS=<name>``
   * - ``adapt_unit_*``
     - engine state, banks, levels and ownership on every edge, random and
       directed, and closed-loop convergence and tracking
     - ``make test TESTS='adapt_unit*'``
   * - ``agc_unit*``, ``seq_unit*``
     - codes, signal detect and hold, and the sequencer's states, timers and
       failure causes on every edge
     - ``make test TESTS='agc_unit*,seq_unit*'``
   * - ``mon_*``, ``ram_unit``
     - PRBS checker, counters, histograms with skipped samples, SNR sums, eye
       reference, and the RAM wrapper's forwarding
     - ``make test TESTS='mon_*,ram_*'``
   * - ``top_apb_smoke_*``, ``top_resets_*``, ``top_latency_*``
     - every register, each reset alone in mid-traffic with an access on the
       first edge after it, marker latency after every reset
     - ``make test TESTS='top_apb_*,top_resets_*,top_latency_*'``
   * - ``top_link_*``, ``top_ser_*``
     - lane traces on the flat and 12 dB channels, SER against theory
     - ``make test TESTS='top_link_*,top_ser_*'``
   * - ``top_bank_*``, ``top_levels_traffic_*``
     - bank swaps, level and target writes under traffic, every PCS word
       decoded under the map of its setting
     - ``make test TESTS='top_bank_*,top_levels_*'``
   * - ``top_cdr_*`` (CI list)
     - wraps at +-300 ppm, 2,000 words of one level, manual slews at every
       front-end delay, loop latency
     - ``make test TESTS='top_cdr_*'``
   * - ``top_adapt_*`` (CI list)
     - lane traces with each group frozen, alone and together, in start-up
       mode and with the gear and settle fields, owned values, release with
       no step, held taps, a swap on the engine's edge, convergence from the
       reset coefficients
     - ``make test TESTS='top_adapt_*'``
   * - ``top_seq_*`` (CI list)
     - start-up with the phase step ending on the phase lock, phase
       timeouts back to the search, late transmitter, intermittent signal,
       expiry on the loss edge, a swap on the relock edge, one level in data
       mode, gain overshoot
     - ``make test TESTS='top_seq_*'``
   * - ``top_mon_*``
     - every PRBS pattern, exact error counts, slips, histograms, eye and
       SNR sums, read-to-clear under traffic
     - ``make test TESTS='top_mon_*'``
   * - slow list
     - acquisition, the search's grid point, stay-put, jitter, long-reach
       BER, unattended start-up, the gain loop on lossy lines, convergence at
       22 and 30 dB, cold starts under the sequencer and the long-reach BER
       with adapted coefficients (``top_adapt_converge_*_loss2*``,
       ``top_adapt_cold_*``, ``top_adapt_ber_*``)
     - ``make test TEST_LIST=dv/tests_slow.list TESTS=<name>``

Target runs
-----------

Each figure below is the present result of its run, on the commit named in
its test list or unit note. Runs marked slow need
``TEST_LIST=dv/tests_slow.list``.

.. list-table::
   :header-rows: 1
   :widths: 24 18 34 24

   * - Quantity
     - Requirement
     - Result
     - Make target
   * - ADC to PCS latency
     - 16 words (LR), 9 (LL)
     - 15 (LR) and 7 (LL) after every reset, after a start-up and a swap on
       the relock edge, and from the line data in every waveform start-up
       that reached data mode
     - ``make test TESTS='top_latency_*,top_seq_startup_*,top_seq_swap_at_relock_*'``,
       ``top_seq_acquire_*`` (slow)
   * - Clock-recovery loop, ADC word to code
     - 12 words
     - 9 edges, 12 words with a front-end delay of 3
     - ``make test TESTS='top_cdr_loop_latency_*'``
   * - Slicer SER on the flat channel
     - within 10% of theory at 1e-3
     - 2,010 errors in 2,046,976 symbols, 9.82e-4, ratio 0.982
     - ``make test TESTS=top_ser_ll_flat``
   * - Long-reach BER 1e-4 against the floating-point model, designed
       coefficients
     - within 0.3 dB
     - 0.02 dB (12 dB), -0.06 dB (22 dB), 0.06 dB (30 dB)
     - ``top_lr_ber_*`` (slow)
   * - The same, adapted by the engine from the designed coefficients
     - within 0.3 dB
     - 0.18, 0.08 and 0.15 dB
     - ``top_adapt_ber_lr_*_design`` (slow)
   * - The same, adapted from the reset coefficients
     - within 0.3 dB
     - missed, see below
     - ``top_adapt_ber_lr_loss*`` (slow)
   * - Acquisition from 16 phases at +-200 ppm
     - 20,000 words
     - every start locked in both builds, worst 8,576 words (9,222 to the
       search's own lock)
     - ``top_cdr_acquire_*`` (slow, 16 lines of 4 phases)
   * - Jitter 0.5 UI pp at 1 MHz
     - BER ratio at most 2
     - 1.33 (LL), 1.16 (LR)
     - ``top_cdr_jitter_*_1mhz`` (slow)
   * - Jitter 0.1 UI pp at 20 MHz
     - BER ratio at most 2
     - 1.86 (LL), 1.51 (LR)
     - ``top_cdr_jitter_*_20mhz`` (slow)

``top_ser_ll_p8_flat`` gives 9.81e-4 on the same noise seed, and
``top_ser_lr_flat`` makes the same decisions through the MLSE path, so the
three runs are one measurement.

Long-reach accuracy
~~~~~~~~~~~~~~~~~~~

The long-reach build runs 6,000 words (1.53 million bits) on each channel
with the manual code at 0. The taps are the floating-point model's joint
MMSE design, scaled so that no tap clips and the outermost reference stays
at or below 112 LSB, rounded largest first with the rest solved again after
each, and the levels and target are fitted to the rounded taps. The SNR
difference is the SNR of the RTL run minus the SNR at which the
floating-point model reaches the RTL's BER, from a sweep of 2 million symbols
a point in steps of 0.25 dB.

.. list-table::
   :header-rows: 1

   * - Channel
     - Amplitude, SNR
     - RTL BER (bit errors)
     - Float BER, same words
     - SNR difference
   * - 12 dB
     - 24 LSB, 18.5 dB
     - 1.26e-4 (193)
     - 1.19e-4 (182)
     - 0.02 dB
   * - 22 dB
     - 12 LSB, 20.7 dB
     - 9.1e-5 (140)
     - 9.2e-5 (141)
     - -0.06 dB
   * - 30 dB
     - 12 LSB, 25.0 dB
     - 9.7e-5 (149)
     - 1.04e-4 (159)
     - 0.06 dB

With 140 to 190 errors a run the BER carries a 95% interval of about +-15%,
so the three differences are within the noise of one run.

Adapted coefficients
~~~~~~~~~~~~~~~~~~~~

The ``top_adapt_ber_lr_*`` runs let the engine adapt with the clock
recovery at code 0 and count the BER over the last 6,000 words. Each run is
compared with two floating-point references on the same ADC words: the
design with every tap free, and a design that holds the main cursor and the
first pre-cursor tap in the ratio the lane holds them, as the architecture
does, and optimizes the rest for SNR.

- Started from the designed coefficients, the lane stays within 0.18 dB
  (12 dB), 0.08 dB (22 dB) and 0.15 dB (30 dB) of the free design. At 30 dB
  it is also 0.15 dB from the held design.
- Started from the reset coefficients, at 12 dB the lane gives BER 2.18e-3
  against 1.17e-4 of the free design (2.20 dB) and 1.10e-3 of the held
  design (0.74 dB). On the free design's curve the 2.20 dB split into
  +1.58 dB for the first pre-cursor tap held at 0, -0.02 dB for rounding,
  +0.22 dB for the point the engine settles at, +0.38 dB for the wander of
  its values around it (FFE step of 1/8 LSB), and +0.02 dB for the datapath.
  The last three come from a replay of an earlier trace of this run. At 22
  and 30 dB the lane does not converge (BER 1.89e-1 and 3.13e-1, from traces
  of an earlier run checked by the present script).
- At code 0 with the first pre-cursor at 0 the held design loses 1.74 dB
  (12 dB), 5.29 dB (22 dB) and 1.41 dB (30 dB) of eye SNR against the free
  design. It comes within 0.3 dB only where the clock recovery moves the
  phase (codes -11 to -7, -26 to -23 and +6 to +31), so the 30 dB miss is
  the engine's and not the phase's. This sweep was made with the float model
  outside a make target.

Cold start
~~~~~~~~~~

In the unit testbench (P = 128, fixed phase), the engine started from the
reset coefficients with 20,000 words in start-up mode reaches zero symbol
errors in the last 640,000 symbols at 12 dB (error rms 1.25 LSB) and 22 dB
(1.44 LSB in the long-reach configuration, 1.52 LSB in the low-latency one),
also in the sequencer's order (``adapt_unit_converge_loss12_startup``,
``_loss22``, ``_ll_loss22``, ``_loss22_sequencer``). These lines program the
held first pre-cursor tap as software would. Left at 0, the low-latency
22 dB run ends at SER 0.19 (``adapt_unit_converge_ll_loss22_first_pre0``,
known failure). At 30 dB the engine ends at SER 0.37
(``adapt_unit_converge_loss30``), and with the main cursor at 128 at SER 0.47
(``_loss30_main128``), both known failures. With the old settle rule a group
reported settled after 3,076 words at SER 0.5. With the present rule no group
settled in any 1,000-word block above SER 1e-3.

At the top the ``top_adapt_cold_*`` runs start the lane under the sequencer
from the reset coefficients with the clock recovery and the gain loop
running, at 0 ppm and an SNR of 30 dB. Every rise of a settled flag is judged
against the model's error rate, and the trace is compared on every edge.

.. list-table::
   :header-rows: 1

   * - Run
     - Result
   * - ``top_adapt_cold_ll_flat``, ``top_adapt_cold_lr_flat``
     - the first search finds an open eye, so there is no aid. Data mode
       after 8,016 words in both builds, no symbol error in 256,256 symbols,
       latency N, bit-exact
   * - ``top_adapt_cold_ll_loss12``, ``top_adapt_cold_ll_loss22``
     - known failures, which passed on earlier trees of this change: the
       first search takes the aid path and the FFE step after the second
       search times out (failure at edges 72,257 and 70,465)
   * - ``top_adapt_cold_lr_loss12``
     - the aid path, data mode after 36,916 words, no symbol error in
       256,256 symbols, latency 15, bit-exact
   * - ``top_adapt_cold_lr_loss22``
     - data mode after 49,334 words, latency 15, but 2 symbol errors in
       256,256 symbols where none is allowed (known failure)
   * - ``top_adapt_cold_ll_loss30``, ``_lr_loss30``
     - the FFE step after the aid and the second search times out (failure
       at edges 73,537 and 69,721), no group settled (known failures)
   * - ``top_adapt_ber_lr_cold_loss22``, ``_loss30``
     - at the BER run's SNR the FFE step times out (failure at edges 69,721
       and 70,489), so no BER was measured (known failures)
   * - ``top_adapt_ber_lr_cold_loss12``
     - at SNR 18.5 dB no data mode within 60,000 words (earlier tree, not
       run again)

Clock recovery
~~~~~~~~~~~~~~

The closed-loop tests place every PCS slot on the transmitted symbol whose
eye holds its sampling instant. A repeat or a drop must sit in front of slot
0 of a PCS word with a slip of its direction, and every wrap must give one.
Errors within 4 slots of a slip are counted apart, and no other error is
allowed on a noise-free channel.

The jitter runs switch the jitter on at word 5,000 on the 12 dB channel and
compare the bit errors of 8,860 jittered words with the 4,000 words before
(233 errors LL at 18.5 dB SNR, 632 LR at 17.5 dB). The 0.3 and 4 MHz runs
check the tracking error against the loop model. The 1 and 20 MHz runs and
the unclipped stay-put runs were repeated after the search was rewritten and
gave the same figures.

.. list-table::
   :header-rows: 1

   * - Jitter
     - LL: error, BER ratio
     - LR: error, BER ratio
   * - 0.5 UI pp at 0.3 MHz
     - 0.012, 1.05
     - 0.011, 0.98
   * - 0.5 UI pp at 1 MHz
     - 0.148, 1.33
     - 0.153, 1.16
   * - 0.1 UI pp at 4 MHz
     - 2.41, 9.49
     - 2.33, 4.90
   * - 0.1 UI pp at 20 MHz
     - 1.005, 1.86
     - 1.005, 1.51

The stay-put runs at a = 0.5 without clipping (``top_cdr_target_*_unclipped``,
slow) pass. The LL run has no error and no wrap in 10,812 words. In the LR run
the eye centre sits at code 0, so the code dithers across the wrap (318
wraps), and all 225 errors lie within 4 slots of a slip.

The search (``top_cdr_search_grid_*``, slow) locks on the grid point of the
line's offset on the ideal flat channel at +200 and -200 ppm in both builds,
after 9,220 and 6,916 words.

Unattended start-up
~~~~~~~~~~~~~~~~~~~

The ``top_seq_enable_only_*`` runs (slow) are the unattended start-up: after
reset the only register write is ``seq.CTRL = 1``, so the coefficients,
levels and target start at their reset values, on the line model of the
clock-recovery tests at +-200 ppm, one start phase a line spread over 0, 4,
8 and 12 sixteenths of a UI. Each run gives the words to data mode, the
latency from the line data and the symbol errors of 2,000 words in data
mode, with errors within 4 slots of a code-wrap slip counted apart, and the
trace is compared with the model on every edge.
``top_seq_enable_only_ll_p8`` (CI) does the same on the direct word source.

.. list-table::
   :header-rows: 1

   * - Channel
     - Builds, offsets
     - Result
   * - ideal flat
     - LL and LR, +-200 ppm
     - data mode after 22,808 to 25,112 words with no aid, latency N,
       bit-exact, but SER 3.8e-3 to 7.8e-3 away from the slips: the integral
       path leaves the line during the decision-directed FFE step and tracks
       -47, -182, +230 and 0 ppm (known failures)
   * - 12 dB
     - LL and LR, +-200 ppm
     - data mode after 54,206 to 59,966 words, no symbol error away from the
       slips (24 to 44 beside them), latency N, bit-exact
   * - 22 dB
     - LL and LR, +-200 ppm
     - the second FFE visit times out with the frequency at the +300 ppm
       clamp, 67,000 to 72,000 words after the enable (known failures; the
       +200 ppm figures are from the tree before the gain loop ran from
       reset)
   * - 30 dB
     - LL and LR, +-200 ppm
     - the same, 72,700 to 74,800 words after the enable (known failures)
   * - direct word source, P = 8
     - LL
     - data mode after 41,532 words, latency N, bit-exact

``top_seq_acquire_*`` (slow) start the lane the same way with the designed
taps, levels and target programmed and the adaptation groups frozen by
software, so the FFE, level and target steps end at once. The clock
acquisition is the time from the enable to the end of the phase step, and
data mode follows 4 edges later. The SER is counted over the 1,000 words
after data mode.

.. list-table::
   :header-rows: 1

   * - Channel
     - Builds
     - Clock acquisition
     - After data mode
   * - ideal flat
     - LL, LR
     - 9,500 (+200 ppm), 7,196 (-200 ppm)
     - no symbol error, the line's grid point, latency N, bit-exact
   * - 12 dB
     - LL, LR
     - 9,500, 7,196
     - 7 to 13 symbol errors, all beside slips, latency N, bit-exact
   * - 22 dB
     - LL, LR
     - 14,492, 7,196
     - 13 to 22 symbol errors, all beside slips, latency N, bit-exact
   * - flat, 45 GHz limit
     - LL, LR
     - 9,888 (LL +200 ppm), 12,576, 9,888, 7,584, each after one kick
     - no symbol error, the line's grid point, latency N, bit-exact
   * - 30 dB, fixed-point design
     - LL, LR
     - LL 11,296 and 7,200; LR +200 ppm locks the 250 ppm neighbour, LR
       -200 ppm never ends the phase step
     - LL SER 2.0e-2 and 1.9e-2 (the phase spreads over the narrow eye), LR
       +200 ppm SER 0.20, LR -200 ppm failure at the limit (known failures)

The 30 dB lines program the floating-point design scaled so that no tap
clips. The earlier design with the main cursor at 256 clipped the first two
post-cursor taps and closed the eye at every phase (clock recovery unit
note, 30 dB channel).

On the 22 dB channel the gain loop settles without a limit cycle
(``top_seq_agc_settle_*_loss22``, slow): the VGA code holds with no step over
16 windows in data mode, and an overshoot returns with no relock. The 30 dB
lines of that test fail with the 30 dB start-up. With the direct word
source, ``top_seq_startup_*_p8`` reaches data mode with every group frozen,
the phase step ending on the first phase-lock window.

Formal proofs
-------------

``make formal`` runs every task of every ``.sby`` file under ``dv/formal``
on its own, ``FORMAL_JOBS`` at a time, each bounded by ``FORMAL_TIMEOUT``
seconds (1200 by default), and ``make formal-NAME`` runs one folder. A task
is reported as passed, failed or undecided, and the target fails unless every
task passed. The proofs are not part of CI. Yosys reads the harnesses through
``read_slang``, and the checkers switch to concurrent SVA outside ``FORMAL``.

.. list-table::
   :header-rows: 1
   :widths: 18 30 14 16 8 14

   * - Proof (tasks)
     - Property
     - Configuration
     - Engine, method
     - Depth
     - Result
   * - ``dfe_serial`` (``p8``, ``p4``)
     - decisions, flags, valid bit and seed of ``nrx_dfe_la`` equal a serial
       DFE, assuming the slot lemma
     - ``NRX_CFG_LL_P8``, ``NRX_CFG_LL_P4``
     - smtbmc bitwuzla, k-induction
     - 2
     - passed
   * - ``dfe_serial`` (``p8_slot``, ``p4_slot``)
     - slot lemma: each slot and hypothesis equals the serial slicer
     - P = 8, P = 4
     - smtbmc bitwuzla, k-induction
     - 1
     - passed
   * - ``latency`` (``ll_p4``, ``lr_p8``)
     - a word taken by the ADC input register leaves exactly N edges later,
       and no other PCS word leaves
     - ``NRX_CFG_LL_P4`` (N = 7), ``NRX_CFG_LR_P8`` (N = 15)
     - smtbmc bitwuzla, k-induction
     - 10, 18
     - passed
   * - ``latency`` (``*_cover``)
     - a delivered word and a word lost to a reset are reachable
     - as above
     - smtbmc bitwuzla, cover
     - 10, 18
     - passed
   * - ``ffe_no_mix`` (``prove``, ``bmc``)
     - no word is equalized with a mix of the two banks, and both banks
       follow the requests
     - ``NRX_CFG_LL_P8``
     - smtbmc bitwuzla, k-induction and BMC
     - 6, 10
     - passed
   * - ``ffe_no_mix_adapt`` (``prove``, ``bmc``)
     - the same with ``nrx_adapt`` as the writer, and every engine write
       owned on both edges the FFE looks at and never to a held tap
     - ``NRX_CFG_LL_P8``
     - smtbmc bitwuzla, k-induction and BMC
     - 6, 12
     - passed
   * - ``cdr_step`` (``prove``)
     - the code steps by at most 4 a word, the frequency saturates in range,
       wrap events match the code steps, through a datapath reset
     - ``NRX_CFG_LL_P4``
     - smtbmc bitwuzla, k-induction
     - 4
     - passed
   * - ``cdr_step`` (``cover``)
     - each wrap direction and a step of 4 each way are reachable
     - ``NRX_CFG_LL_P4``
     - smtbmc bitwuzla, cover
     - 16
     - passed
   * - ``seq_progress`` (``prove``)
     - the sequencer leaves acquisition for data mode or failure within the
       acquisition limit, every input free, limit 0 to 8. While disabled it
       freezes every group and holds the gain loop exactly when
       ``adapt_manual`` is 0, and the driven gain trim is the register's
       while disabled or in trim-manual and otherwise the rounded rule of the
       spacing two edges after the level table (the reference divides, the
       RTL compares)
     - ``nrx_seq``
     - smtbmc bitwuzla, k-induction
     - 12
     - passed
   * - ``seq_progress`` (``cover``)
     - data mode, failure at the full limit, a relock that keeps the timer,
       a return from failure, both disabled settings, the derived trims 0, 7
       and 15 and a software trim of 0 at the output
     - ``nrx_seq``
     - smtbmc bitwuzla, cover
     - 20
     - passed
   * - ``mlse_viterbi`` (``p4_s2_branch``, ``p8_s2_branch``)
     - branch lemma: the branch metrics of ``nrx_mlse`` equal the check's
     - P = 4 and 8, sub-block 2
     - smtbmc bitwuzla, k-induction
     - 1
     - passed
   * - ``mlse_viterbi`` (``s2_*``, 47 tasks)
     - window lemmas: the serial Viterbi slot by slot, the tree's bounds and
       witnesses, a winner of the pair selection, and then the tree's
       decisions equal the serial Viterbi's
     - one window, sub-block 2, 8-bit branch and 14-bit window metrics
     - smtbmc yices, BMC
     - 1
     - passed
   * - ``mlse_viterbi`` (``*_base``)
     - every sub-block decision equals a serial Viterbi over the sub-block
       and its two neighbours, from reset, with the lemmas assumed
     - P = 4 and 8, sub-block 2
     - smtbmc bitwuzla, BMC
     - 14
     - passed
   * - ``mlse_viterbi`` (``*_step``)
     - the same decisions at step 12 from any state
     - P = 4 and 8, sub-block 2
     - smtbmc bitwuzla, BMC
     - 13
     - passed
   * - ``mlse_viterbi`` (``*_reach``, ``s2_tie``)
     - a valid decision with a symbol other than 0 from reset, and a second
       best path whose tie key differs from the survivor's
     - as above
     - smtbmc, cover
     - 13, 1
     - passed

The proofs were not run as one ``make formal`` run on the final RTL,
because the MLSE part takes about an hour at two jobs on the loaded build
machine. The runner of ``make formal`` ran the 16 tasks of every proof but
the MLSE one on the final RTL (commit e19a11c) in 7 minutes 45 seconds: 16
passed, none failed or undecided. ``make formal-mlse_viterbi`` ran its 74
tasks after the tie key was given one home in a parameterized class of the
reference's package (commit 6e62651), in 63 minutes at two jobs: 74 passed,
none failed or undecided. The MLSE RTL has not changed since. Together all
90 tasks are proved.

A k-induction result holds for every depth. The MLSE ``_step`` task covers
every reachable state from step 12 on, because a decision there reads only
registers loaded from the inputs of those steps, and ``_base`` covers the
steps before. The window lemmas are written for a sub-block of 2, so the
sub-block of 4 of ``NRX_CFG_LR_P8`` is not proved. The proof file states the
configuration, engines and depths of every task.

The look-ahead DFE proof closes at P = 8 because the edge 6 registers are
asserted equal to the registered serial results, which makes the equality
inductive at depth 2, and because the comparators are split off into the slot
lemma. Neither narrows the inputs.

The latency harness frees the ADC words, bus requests, port reset, datapath
reset and data mode on every edge, and the same check is bound into every
``nrx_top`` of the lane testbench.

Mutants
-------

``make mutants`` applies each one-line fault of ``dv/mutants/mutants.csv``
to a copy of the RTL and runs its test, and ``make test`` runs the rows
marked for CI beside the test list. The table holds 33 rows, 15 of them in
control logic. Rows whose lines moved keep their text and follow it, and
rows 2, 4 and 15 left earlier because the rewritten search no longer has
their lines. ``make mutants-ci`` on the final sequencer and gain-loop RTL
(commit 1bd667d) gave 29 killed, 3 proved equivalent by eqy (rows 25, 38 and
44) and 1 waived (row 31, reason in its row). Row 38's equivalence proof is
now cut at the ports and registers (556 partitions instead of 3,166) and took
487 seconds on the loaded machine, where it had run past the runner's limit
of 1,800 seconds. The mutant notes in ``dv/mutants`` give each row's
analysis.

Verilator
---------

Line and branch coverage need Verilator, so every testbench must also build
there, and ``make test-verilator`` runs the same lists. The P = 128
long-reach lines are skipped in routine Verilator runs for their build time.
The differences between the two simulators are described in Tests and
simulators. The MLSE unit at P = 8 passes under Verilator with the moved tie
key. The engine's unit list did not build under Verilator on the loaded
machine: each testbench build ran past the runner's limit of 3,600 seconds,
so that run failed. The random-start list passes 120 of 120 seeds under
Verilator: the two P = 8 lines on the final RTL and
``top_link_ll_random_start`` on an earlier tree of this change. Under the
simulator the whole list passes 120 of 120 on the final tree.

Gaps
----

The known failures and misses are listed in the project overview
(Navy-RXDSP, Known issues). Beyond them:

- Line and branch coverage and the test plan's cover points have not been
  measured.
- The split of the 12 dB from-reset BER gap into settle point, wander and
  datapath comes from a replay of an earlier trace of the run, which the
  present model no longer matches after the engine's final reset values.
- Counter, bin and sum saturation are reached only by loading values near
  the maximum in the unit testbench.
- The latency in the waveform start-up runs is taken from the line data
  (the lag at which the PCS slots match the transmitted symbols), not from a
  marker word, because the marker needs the reset levels and target 0.
- The BER runs of the engine with software releasing the groups
  (``top_adapt_ber_lr_*``, slow) were not run again on the final tree. The
  engine's bit behaviour did not change, but the gain loop's did.
- The sub-ADC offset, gain and skew loops stay under software control, so the
  unattended start-up runs them frozen, and no start-up run has a sub-ADC
  mismatch.
