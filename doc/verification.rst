Verification
============

The lane is verified by unit and lane testbenches in simulation (see the test
list in ``dv/tests.list`` and ``dv/README.rst``) and by SymbiYosys proofs of
the properties that random stimulus reaches least easily. Every proof runs at
small P, where the solver can cover every input, and every proved property is
also written as concurrent SVA in a checker that the testbenches bind or
instantiate.

Formal proofs
-------------

``make formal`` runs every task of every ``.sby`` file under ``dv/formal`` on
its own, ``FORMAL_JOBS`` at a time (2 by default), each under a time bound of ``FORMAL_TIMEOUT`` seconds
(1200 by default). ``make formal-NAME`` runs the proofs of ``dv/formal/NAME``
alone. Each task is reported as passed, failed or undecided, and the target
fails unless every task passed. A task that is still running at its bound is
undecided and is never counted as a pass. The proofs are not part of CI
(``make lint test elab``) yet.

Yosys reads the harnesses through ``read_slang`` and takes immediate
assertions or a clocked ``assert property`` of one expression. The harnesses
use those forms. The latency and FFE checkers switch to concurrent SVA outside
``FORMAL``, the MLSE check runs its clocked assertion unchanged in the unit
testbench, and the DFE comparison runs in simulation as
``nrx_dfe_la_serial_chk``.

The runtimes below come from one ``make formal`` run with ``FORMAL_JOBS=3`` on
the 8-core build machine while other jobs were running. A k-induction task at depth k checks
the base case for k steps and proves the induction step from k steps, so its
result holds for every depth.

.. list-table::
   :header-rows: 1
   :widths: 14 26 14 16 6 8 7 9

   * - Proof (task)
     - Property
     - Configuration
     - Method
     - Depth
     - Result
     - Runtime
     - Make target
   * - ``dfe_serial`` (``p8``)
     - decisions, flags, valid bit and seed of ``nrx_dfe_la`` equal a serial
       DFE, assuming the slot lemma
     - P = 8 (``NRX_CFG_LL_P8``)
     - k-induction, smtbmc bitwuzla
     - 2
     - passed
     - 100 s
     - ``formal-dfe_serial``
   * - ``dfe_serial`` (``p4``)
     - as ``p8``
     - P = 4 (``NRX_CFG_LL_P4``)
     - k-induction, smtbmc bitwuzla
     - 2
     - passed
     - 36 s
     - ``formal-dfe_serial``
   * - ``dfe_serial`` (``p8_slot``)
     - slot lemma: every slot and hypothesis of the speculative compare equals
       the serial slicer
     - P = 8
     - k-induction, smtbmc bitwuzla
     - 1
     - passed
     - 180 s
     - ``formal-dfe_serial``
   * - ``dfe_serial`` (``p4_slot``)
     - slot lemma
     - P = 4
     - k-induction, smtbmc bitwuzla
     - 1
     - passed
     - 50 s
     - ``formal-dfe_serial``
   * - ``mlse_viterbi`` (``p4_s2_base``)
     - every sub-block decision equals a serial Viterbi over the sub-block and
       its two neighbours, from reset, assuming the branch lemma
     - P = 4, S = 2
     - bounded model check, btor btormc
     - 13
     - passed (bounded)
     - 113 s
     - ``formal-mlse_viterbi``
   * - ``mlse_viterbi`` (``p8_s4_base``)
     - as ``p4_s2_base``
     - P = 8, S = 4 (``NRX_CFG_LR_P8`` sizes)
     - bounded model check, btor btormc
     - 13
     - passed (bounded)
     - 190 s
     - ``formal-mlse_viterbi``
   * - ``mlse_viterbi`` (``p4_s2_step``)
     - the same decisions 12 edges after any state, with the reset free
     - P = 4, S = 2
     - bounded model check, btor btormc
     - 13
     - undecided (steps 0 to 11 passed)
     - over 1200 s
     - ``formal-mlse_viterbi``
   * - ``mlse_viterbi`` (``p8_s4_step``)
     - as ``p4_s2_step``
     - P = 8, S = 4
     - bounded model check, btor btormc
     - 13
     - undecided (steps 0 to 11 passed)
     - over 1200 s
     - ``formal-mlse_viterbi``
   * - ``mlse_viterbi`` (``p4_s2_branch``)
     - branch lemma: the branch metrics of ``nrx_mlse`` equal those of the
       check
     - P = 4, S = 2
     - k-induction, smtbmc bitwuzla
     - 1
     - passed
     - 112 s
     - ``formal-mlse_viterbi``
   * - ``mlse_viterbi`` (``p8_s4_branch``)
     - branch lemma
     - P = 8, S = 4
     - k-induction, smtbmc bitwuzla
     - 1
     - passed
     - 234 s
     - ``formal-mlse_viterbi``
   * - ``latency`` (``ll_p4``)
     - a word taken by the ADC input register leaves as a PCS word exactly N
       edges later, and no other PCS word leaves
     - ``NRX_CFG_LL_P4``, N = 7
     - k-induction, smtbmc bitwuzla
     - 10
     - passed
     - 16 s
     - ``formal-latency``
   * - ``latency`` (``lr_p8``)
     - as ``ll_p4``
     - ``NRX_CFG_LR_P8``, N = 15
     - k-induction, smtbmc bitwuzla
     - 18
     - passed
     - 50 s
     - ``formal-latency``
   * - ``latency`` (``ll_p4_cover``, ``lr_p8_cover``)
     - a delivered word and a word lost to a datapath reset are reachable
     - ``NRX_CFG_LL_P4``, ``NRX_CFG_LR_P8``
     - cover, smtbmc bitwuzla
     - 10, 18
     - passed
     - 9 s, 26 s
     - ``formal-latency``
   * - ``ffe_no_mix`` (``prove``)
     - no word is equalized with a mix of the two banks, and both banks follow
       the requests
     - ``NRX_CFG_LL_P8``
     - k-induction, smtbmc bitwuzla
     - 6
     - passed
     - 16 s
     - ``formal-ffe_no_mix``
   * - ``ffe_no_mix`` (``bmc``)
     - as ``prove``
     - ``NRX_CFG_LL_P8``
     - bounded model check, smtbmc bitwuzla
     - 10
     - passed
     - 70 s
     - ``formal-ffe_no_mix``
   * - ``cdr_step`` (``prove``)
     - the code steps by at most 4 a word, the frequency stays in range, wrap
       events match the code steps
     - ``NRX_CFG_LL_P4``
     - k-induction, smtbmc bitwuzla
     - 4
     - passed
     - 12 s
     - ``formal-cdr_step``
   * - ``cdr_step`` (``cover``)
     - each wrap direction and a step of 4 each way are reachable
     - ``NRX_CFG_LL_P4``
     - cover, smtbmc bitwuzla
     - 16
     - passed
     - 19 s
     - ``formal-cdr_step``

Look-ahead DFE
~~~~~~~~~~~~~~

The harness runs every word through the serial DFE of ``dv/common`` once for
each of the four seeds, on the edge at which ``nrx_dfe_la`` takes the word,
and registers the four results. One edge later the harness seed picks one of
them, which is the serial DFE of the word. Words, thresholds, margin and valid
bits are free on every edge, and the reset is free after the first edge.

Two changes make the proof close at P = 8. The edge 6 registers of the design
are asserted equal to the registered serial results (entry h of
``partial_q[k]`` is slot k under seed h, and ``flag_q[k][h]`` is the slicer
flag), so the equality is inductive at depth 2. The comparators are split off
into a slot lemma, which the ``_slot`` tasks prove on every input, and which the
main tasks assume. With the lemma assumed, the solver sees the design's
comparators and the reference's as one set of terms and only has to match the
prefix tree to the serial chain. Neither change narrows the inputs, because
the lemma is a combinational identity that holds for every input.

MLSE decisions
~~~~~~~~~~~~~~

The check forms the branch metrics of every word as it enters and keeps them
for 11 edges. Each sub-block decision is compared with a serial Viterbi over
the sub-block and its two neighbours, with the tie order given in the MLSE
unit notes. Samples, all 16 references, margin and valid bits are free on
every edge. The branch lemma (proved by the ``_branch`` tasks) lets the other
tasks share the metric terms with the design's branch register.

The proof is meant as a k-induction at k = 12 in two parts. The ``_base``
tasks start in reset (the first two edges) and check every step up to 12. The
``_step`` tasks start from any state, the check's history included, leave the
reset free and check the decisions after 12 edges. Every register that such
a decision reads is loaded within those 12 edges, so the step part needs no
induction hypothesis, and once it passes the two parts cover every depth.
The age is one more than the check's history of 11 words. With an age of
nine the step part fails, because the history still holds words from before
the start, which shows that the step part is not vacuous.

The base tasks pass. Step 12 is the first at which a decision is valid, so
each sub-block window is checked once, for every input of that window. The
step tasks are still undecided. They reach step 11 at once, but the solver
does not finish step 12 within the bound, and the base tasks do not finish
step 13 either (both were left running for over 15 minutes). k-induction
with smtbmc (bitwuzla, depth 12) did not finish its base case in 12 minutes,
and ``abc pdr`` had not proved the equality after 5 minutes. The MLSE decision
property is therefore proved only to depth 13 from reset. The unit testbench
runs the same check in simulation. The unit's own range assertions are not
part of these tasks and run in simulation only.

Latency
~~~~~~~

The lane harness instantiates ``nrx_top`` with free ADC words, bus requests
and port reset on every edge. The datapath reset request and the demap
controls are cut loose from the register block (a Yosys ``cutpoint``), so the
datapath reset and data mode are free on every edge. The check
``nrx_latency_check`` asserts three things:

- after N + 1 edges out of datapath reset, the PCS valid bit after edge
  e + N equals the ADC valid bit taken at edge e, gated by the data mode at
  edge e + N,
- once a datapath reset or N + 1 quiet edges have passed, no PCS word leaves
  without a valid ADC word N edges earlier,
- no PCS word leaves while the datapath is in reset.

The marker is the ADC valid bit, and every word is a marker at once, so the
proof covers a single marker at any cycle. It says nothing about the data of
the word, which the lane tests check against the model. The proof starts from
any state, so it also shows that the valid path settles from any power-up
state within N + 1 edges.

Only the cone of the check is kept. The unit assertions that ``SYNTHESIS``
does not remove (the MLSE ranges) are dropped from this proof. The lane
testbenches bind the same check into every
``nrx_top`` (``dv/formal/latency/nrx_latency_bind.sv``).

Limits
~~~~~~

- The proofs run at P = 4 and P = 8. The shipped P = 128 builds are covered by
  simulation only.
- The latency proof frees the datapath reset and data mode, so it does not
  check the register block's side of them.
- The MLSE decision property is proved only to depth 13 from reset, which
  checks one window of each sub-block.

Registers under traffic
-----------------------

We write the FFE banks, the levels and the target over APB while a link runs
from the channel model's waveform, and check every trace against the model.
The testbench also decodes every PCS word under the symbol map of the setting
that the register timing gives it (see the top-level testbench notes), so a
bank, a level table or a target that switches one word early or late fails
without the model. A write that completes at edge W reaches edge 3 (FFE) and
edge 5 (level tables) of the word registered at the ADC at edge W-1. Shifting
that word by one edge in the testbench makes the burst test fail on 17 words,
which shows that the decoding sees the boundary.

.. list-table::
   :header-rows: 1

   * - Test
     - Builds
     - Result
   * - ``top_bank_swap_*``
     - LR, LL (12 dB channel, MMSE design), LR P=8, LL P=8 (flat)
     - pass, every word bit-exact, 160 words decoded under the negated bank
       at P=128, PSLVERR on every shadow address from tap T to 0x380
   * - ``top_bank_burst_*``
     - LR, LL, LR P=8, LL P=4 (flat, main tap alone)
     - pass, 114 writes and swaps, 710 words decoded under the negated bank
   * - ``top_levels_traffic_*``
     - LR, LL (12 dB), LR P=8, LL P=4 (flat)
     - pass, 56 words decoded under the shifted levels, 60 words of other
       targets checked by the trace alone

The results come from ``make test TESTS='top_bank_*,top_levels_*'``.

Transfers on the APB port complete at most every second edge, and the
adaptation engine is not built, so two writes can not take effect on one edge
or on consecutive edges at the top level. The nearest case is covered: a
write completes one edge after a swap takes effect, and it is in its setup
phase on that edge. Same-edge and consecutive-edge cases are left to the unit
testbenches of the FFE and the levels.

Long-reach accuracy
-------------------

The long-reach build runs 6,000 words (1.53 million counted bits) on the
12, 22 and 30 dB channels with the manual interpolator code at 0. The taps come
from the floating-point model's joint MMSE design, scaled for the register
widths before they are rounded:

- The main cursor is the largest value at which no tap clips and the
  outermost MLSE reference, ``3 L (1 + a)`` with L the inner level, stays at
  or below 112 y LSB. The levels carry the gain, so the main cursor need not
  be 256.
- The taps are rounded largest first, and the taps not yet rounded are solved
  again after each one.
- The levels and the target are fitted to the rounded taps, which also
  removes the MMSE bias of the levels.

The floating-point model of the same architecture (FFE with the unrounded
taps, MLSE over three sub-blocks of 16 with the absolute metric, levels and
target fitted to its own taps in the same way) decodes the same ADC words.
Every trace is also checked against the bit-accurate model. The SNR difference
is the SNR of the RTL run minus the SNR at which the floating-point model
reaches the RTL's BER, interpolated over a sweep of 2 million symbols a point
in steps of 0.25 dB on its own noise draws. The requirement is 1e-4 within
0.3 dB of the floating-point model.

.. list-table::
   :header-rows: 1

   * - Channel
     - Amplitude
     - SNR
     - Main cursor, largest tap
     - Levels, target A
     - RTL BER (bit errors)
     - Float BER on the same words
     - SNR difference
   * - 12 dB
     - 24 LSB
     - 18.5 dB
     - 289, 289
     - +-26, +-79, 51
     - 1.26e-4 (193)
     - 1.19e-4 (182)
     - 0.02 dB
   * - 22 dB
     - 12 LSB
     - 20.7 dB
     - 511, 511
     - +-21, +-62, 87
     - 9.1e-5 (140)
     - 9.2e-5 (141)
     - -0.06 dB
   * - 30 dB
     - 12 LSB
     - 25.0 dB
     - 241, 511
     - +-18, +-55, 127
     - 9.7e-5 (149)
     - 1.04e-4 (159)
     - 0.06 dB

The figures come from ``make test TEST_LIST=dv/tests_slow.list
TESTS='top_lr_ber_*'``, and all three runs pass. With the main cursor held at
256, the 30 dB design clipped taps 4 and 5 (2.12 times the main cursor) to
511 and -512, and the same command gave an SNR difference of 0.91 dB (RTL BER
8.0e-4 with 1227 bit errors). The 30 dB target sits at 127, the top of its
register, so a channel that needs a above 127/128 can not be programmed.

The amplitudes keep ADC clipping below 0.1% of the samples (1134 samples at
12 dB, 230 at 30 dB, none at 22 dB). A fixed-point lane in Python on the
30 dB channel gave a similar result at 10 LSB, while 14 LSB clipped 0.4% of the
samples and raised the float BER eightfold, so the 30 dB case stays at 12 LSB.
With 140 to 190 errors a run, the BER figures carry a 95% interval of about
+-15%, so the three differences are all within the noise of one run.

On the flat channel with the main cursor alone and target 0, the long-reach
build counts 2,010 symbol errors in 2,046,976 symbols (SER 9.82e-4, 0.982 of
PAM4 theory, limit 10%), from ``make test TESTS='top_ser_lr_flat'``. It uses
the noise seed of ``top_ser_ll_flat`` and makes the same decisions, so it
checks the MLSE path against the slicer figure rather than adding an
independent measurement.

Clock recovery at the top level
-------------------------------

The closed-loop tests run ``nrx_top`` through the testbench interpolator and
ADC on a 12 dB channel, and the stay-put tests on a 22 dB channel. Every PCS
slot is placed on the transmitted symbol whose eye holds its sampling instant,
computed from the wrapped code, the sub-ADC skew and the channel's time warp.
A repeat or a drop must sit in front of slot 0 of a PCS word that carries a
slip of its direction, every slip must have one, and every wrap of the code
must give one. Symbol errors in the error window of a slip (4 slots either
side of slot 0 of the slip word, see the architecture notes) are counted
apart, and no other error is allowed on a noise-free channel. Every test that
writes a trace replays it through the bit-accurate model with no output group
skipped.

The tests marked CI in the table run with ``make test TESTS=<name>`` and the
ones marked slow with ``make test TEST_LIST=dv/tests_slow.list TESTS=<name>``.
The figures come from single seeds while other jobs shared the machine. The
rows of ``top_cdr_acquire_lr_m200``, the stay-put runs, the jitter runs other
than ``top_cdr_jitter_lr_1mhz`` were measured with the regrouped detector sum,
and the two long-reach one-level runs at +200 ppm on the outer level with the
rounded integral term. The other rows come from earlier runs and were not
repeated.

.. list-table::
   :header-rows: 1

   * - Test
     - List
     - Result
     - Figures
   * - ``top_cdr_wrap_ll_p300``, ``top_cdr_wrap_lr_p300``
     - CI
     - passed
     - 2,400 words, 92 borrows, 92 dropped symbols, 92 slips with repeat 0,
       no mismatch, 26 (LL) and 25 (LR) symbol errors, all in slot 0 of a
       slip word, frequency register -161,061
   * - ``top_cdr_wrap_ll_m300``, ``top_cdr_wrap_lr_m300``
     - CI
     - passed
     - 2,400 words, 92 carries, 92 repeated symbols, 92 slips with repeat 1,
       no mismatch, 41 (LL) and 42 (LR) symbol errors, all in slot 0 of a
       slip word
   * - ``top_cdr_wrap_ll_p300_late``, ``top_cdr_wrap_lr_p300_late``
     - CI
     - passed
     - start from the held code with the line drifting, as the wrap tests
       above, no false lock
   * - ``top_cdr_one_level_ll_p200_inner``, ``_ll_p300_outer``,
       ``_lr_p300_inner``
     - CI
     - passed
     - code changed on 1,960 of the 2,000 words of the run, 66 wraps at
       +200 ppm, all flagged, no unflagged repeat or drop
   * - ``top_cdr_one_level_lr_p200_outer``
     - CI
     - passed
     - run from word 600, frequency register +200.270 ppm at its start, eye
       offset -0.015 UI at its start and -0.075 UI at its end, 66 wraps,
       all flagged, 2 symbol errors, both in slip windows
   * - ``top_cdr_one_level_lr_p200_outer_settled``
     - CI
     - passed
     - run from word 4,000, frequency register +200.007 ppm at its start,
       eye offset -0.006 UI at its start and -0.019 UI at its end, 66 wraps,
       all flagged, 6 symbol errors, all in slip windows
   * - ``top_cdr_loop_latency_ll``, ``top_cdr_loop_latency_lr``
     - CI
     - passed
     - 9 edges from the ADC input edge to the code register, 12 words with
       D = 3, against 12
   * - ``top_cdr_slew_wraps_*`` (D = 0 to 3)
     - CI
     - passed
     - every wrap flagged on the right word with its direction, each carry a
       repeat and each borrow a drop
   * - ``top_cdr_acquire_ll_p200``, ``_ll_m200``, ``_lr_p200``
     - slow
     - passed
     - 16 starts each, every one locked, worst 13,072 words (LL +200 ppm),
       7,760 (LL -200 ppm) and 13,088 (LR +200 ppm) against 20,000, search
       stopped at the line's frequency every time
   * - ``top_cdr_acquire_lr_m200``
     - slow
     - passed
     - 16 starts, every one locked, worst 12,768 words against 20,000, search
       passed at -200 ppm after 3,082 words (10 starts) or 13,062 words
       (6 starts)
   * - ``top_cdr_target_ll``, ``top_cdr_target_lr``
     - slow
     - known issue
     - target register 64 at every sample, code -2 to -1, frequency -0.61 to
       -0.34 ppm (LL) and -0.61 to -0.36 ppm (LR), against 16 steps and
       10 ppm, but 217,151 (LL) and 199,460 (LR) symbol errors in 1,383,936
       because the case clips the ADC
   * - ``top_cdr_target_ll_unclipped``
     - slow
     - known issue
     - target register 64 at every sample, code -1 to 0, frequency -0.52 to
       -0.36 ppm, 421 wraps, 315 symbol errors in slip windows and 1 away
       from them
   * - ``top_cdr_target_lr_unclipped``
     - slow
     - passed
     - target register 64 at every sample, code -1 to 0, frequency -0.65 to
       -0.50 ppm, 307 wraps, 197 symbol errors, all in slip windows
   * - ``top_cdr_jitter_lr_1mhz``
     - slow
     - known issue
     - BER 1.2e-2 with 0.5 UI pp at 1 MHz against 5.3e-4 jitter-free
       (547 errors at 17.5 dB SNR), ratio 22 against 2
   * - ``top_cdr_jitter_lr_20mhz``
     - slow
     - passed
     - BER 7.9e-4 with 0.1 UI pp at 20 MHz against 5.3e-4 jitter-free
       (547 errors at 17.5 dB SNR), ratio 1.48 against 2
   * - ``top_cdr_jitter_ll_1mhz``
     - slow
     - known issue
     - BER 6.2e-3 with 0.5 UI pp at 1 MHz against 2.2e-4 jitter-free
       (226 errors at 18.5 dB SNR), ratio 28 against 2
   * - ``top_cdr_jitter_ll_20mhz``
     - slow
     - passed
     - BER 3.2e-4 with 0.1 UI pp at 20 MHz against 2.2e-4 jitter-free
       (226 errors at 18.5 dB SNR), ratio 1.44 against 2

The loop latency is the shortest of eight steps of 0.25 UI. A step that leaves
the instant early (-0.25 UI) moves the code up 9 or 10 edges after the ADC
input edge. A step that leaves it late moves the code down only after 20 to
41 edges, because the detector gives a smaller sum on the late side and the
proportional path needs several words to carry the phase accumulator over a
code step.

The off-centre start (``_late``) settled 0.39 UI late with a symbol error rate
of 0.45 before the detector sign and the testbench frequency were corrected.
It now locks, so it is a normal test.

The acquisition test sets ``DENSITY.LOCK_ERROR`` to a quarter of the level
spacing (11), as a sequencer would for the levels it writes. With the register
reset (24) the search passed at its first grid point (0 ppm) at +200 ppm,
because a slicer error never exceeds half the level spacing (23.5 for the
levels of this channel), and no start locked. A start counts as locked from
the first word of its clean stretch, which can precede the end of the search.

Drift over a run of one level
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

While the detector is gated, the phase accumulator moves by the frequency
register alone, so the instant drifts by the frequency error the run starts
with. With a floored integral shift the loop settled with the register
2^(ki-kp-1) = 256 LSB below the line at the slow setting (0.48 ppm), which
moved the instant 0.12 UI early over 2,000 gated words. That matched the
stay-put runs at 0 ppm (-182 to -351 LSB) and the settled one-level run
(+200.458 ppm for a line at +200 ppm). The integral term now rounds half up.
The settled run starts at +200.007 ppm and drifts 0.013 UI. The stay-put runs
were not repeated.

``top_cdr_one_level_lr_p200_outer`` starts its run 596 words after the loop
was released with a +0.10 UI offset. The integral path has not settled by
then, so the register is 0.27 ppm fast and the instant ends the run 0.075 UI
early. With the floor the register was 0.61 ppm fast, the instant ended the
run 0.17 UI early, and the first symbol after the run and the tenth (line
symbols 332,800 and 332,809, gray 01) came out as 11. Sampled at the eye
centre, those symbols give 01 with at least 11 LSB of margin. Of the 11.5 LSB
between the centre value of symbol 332,800 and its reference, about 6 LSB
come from the ADC clipping the run (150 LSB at the ADC) and about 6 LSB from
the channel tail beyond the FFE span, so the test has little margin for drift.

Known issues
~~~~~~~~~~~~

- ``top_cdr_jitter_lr_1mhz`` and ``top_cdr_jitter_ll_1mhz``: the ratios are
  22 and 28 against a target of 2. Both 20 MHz runs pass.
- ``top_cdr_target_ll`` and ``top_cdr_target_lr``: the case drives 36 LSB a
  level into the 22 dB channel, so 25% of the ADC samples clip. The model of
  the FFE and DFE at the eye centre gives a symbol error rate of 0.16 on these
  samples and none with amplitude 12 and no clipping. The code, the frequency
  and the target stayed within their bounds. The ``_unclipped`` variants use
  amplitude 12.
- ``top_cdr_target_ll_unclipped``: one symbol error away from slips (stream
  word 1,134, slot 127, line symbol 145,280, PCS 11 for 10). The trace
  replays through the model with no difference, so the model gives the same
  error. Its cause has not been analysed.
- At 0 ppm the eye centre lies at code 0, so the code dithers across the wrap
  and the PCS sees pairs of a repeat and a drop (53 wraps in the 4,000
  jitter-free words of the jitter test, 421 and 307 in the 10,800 words of
  the unclipped stay-put runs), each with an error burst.
