# Navy-RXDSP

Navy-RXDSP is the receive DSP of one 106.25 Gb/s PAM4 lane behind a 32-way
time-interleaved 8-bit ADC. Every cycle of the 415.04 MHz word clock it takes
one ADC word of 128 samples and hands the PCS one word of 128 decided symbols
a fixed number of cycles later. It is written in SystemVerilog and ships in
two builds from one top module, `nrx_top`, and one configuration struct.

```
 adc word --> nrx_adc_if --> nrx_ffe --+--> nrx_dfe_la --+------------> nrx_demap --> pcs word
 (128x8b)     offset/gain    24 taps   |   tentative or  | (LL build)      ^          (256 b, flags,
     |        skew codes     2 banks   |   final         |                 |           slip)
     |                          ^      +--> nrx_mlse ----+-----------------+ (LR build)
     |                          |                        |
     |        shadow bank, a,   +------ nrx_adapt <------+ x, y, d
     |        levels                                     |
     +--> nrx_agc --> vga/ctle codes, signal detect      +--> nrx_cdr --> interp code
                                                         +--> nrx_mon (prbs, counters, histograms,
 nrx_levels: thresholds and references                             snr, eye margin)
 nrx_seq: modes, freezes, data mode, relock, failure
 apb <--> nrx_regs <--> every unit, irq
```

| Build | Top | FFE | Decisions to the PCS | Latency N (limit) |
|---|---|---|---|---|
| long-reach | `nrx_top_lr` | 24 taps, 3 pre-cursor | 4-state MLSE, 1+aD | 15 words (16) |
| low-latency | `nrx_top_ll` | 12 taps, 3 pre-cursor | look-ahead DFE | 7 words (9) |

## Features

- Sub-ADC offset and gain correction by background sign LMS, and a skew code
  per sub-ADC to the front end. The sequencer runs the offset and gain loops
  from its gain step and the skew loop from phase lock. The gain loop is
  referenced to sub-ADC 0, and the loops hold on low-transition words in data
  mode.
- Gain loop with amplitude and clip-rate statistics, a VGA code stepped by one
  toward a mean magnitude of 28 LSB, a clip hold, a CTLE code from a table,
  manual overrides, signal detect with hysteresis between its two levels, and
  loss of signal only after more than 2,048 low words. From the preset step on
  the code steps only down, on a clip-rate alarm, and in data mode also on an
  amplitude above the target band.
- 128-way FFE with 10-bit coefficients and two banks swapped at a word
  boundary, loaded from a constant preset table on the sequencer's command,
  with the main cursor scaled to the gain loop's mean magnitude at the load.
- Regulated scale: the main cursor adapts as the lane's digital gain in a gain
  group with its own freeze and drives the mean level spacing to the design
  value of 24 on every channel. The first pre-cursor is tied to the main
  cursor at the chosen preset's ratio, which holds the sampling phase while
  the other taps adapt.
- Adaptation engine: one sign-sign LMS shared in time by the FFE taps, the
  gain group, the target a (9 bits, -2 to 255/128) and the four levels, with
  a step size, a freeze and a settle flag per group, a settle rule that checks
  the slicer failures, the level shares, the outer span and the main cursor,
  ownership of a running group's values (APB writes end with PSLVERR), an
  unfreeze that loads the active values, bank writes with a swap at a
  programmed interval (a freeze during a burst drops its swap), a start-up
  mode for a closed eye, a step gear and a finer data-mode step.
- Level tables (thresholds, speculative DFE thresholds, MLSE references)
  formed from the learned levels and a, switched at one word boundary.
- Look-ahead DFE resolved by a seven-level parallel-prefix tree.
- Sliding-block MLSE with 16-symbol sub-blocks, one stated tie order and exact
  path-metric reliability flags.
- Digital clock recovery: Mueller-Muller detector with its null at the 1+aD
  target, fixed proportional, integral and direct gains, a saturating
  frequency accumulator (+-300 ppm at every P), a sweep mode and a frequency
  search over a 50 ppm grid, a phase-lock indication with a kick out of the
  detector's false null, an integral path that skips words with too many
  slicer failures until two windows in a row lean the same way with every
  word skipped, a step limit of 4 codes a word and density gating.
- Sequencer: signal detect, gain step, preset scan (four presets scored on
  their slicer failures, the best kept), frequency, phase, adaptation and
  data mode, each step with its end condition and timeout, an acquisition
  limit that a relock does not clear, held failure, and relock without a
  datapath reset. It starts from its enable alone.
- Monitor: PRBS checker up to degree 31 on all 256 bits of every word, nine
  saturating 32-bit counters with snapshots and read-to-clear, per-level
  histograms in a 1R1W RAM, SNR sums and an eye-margin reference slicer.
- Precoding inverse, Gray demapping, 128 reliability flags and a slip
  indication with direction on the exact PCS word, for a front-end delay of 0
  to 3 words.
- APB4 registers with every tap, level, threshold, reference, target, code,
  counter and status readable, 13 interrupt sources, and a C header
  (`sw/nrx_regs.h`) and register tables generated from `sw/nrx_regs.yaml` by
  `sw/gen_regs.py`. The preset table (`rtl/nrx_preset_pkg.sv`) is generated
  by `dv/model/gen_presets.py` and checked by `make lint`.
- Port reset and a software datapath reset that keeps the codes, banks, levels
  and target.
- A floating-point model of the whole start-up at P = 128, described in the
  note Start-up scheme (`make startup-model`).

## Using it

The tools, their versions and the step each one runs are given in
`tools/README.rst`. Python 3 with NumPy, SciPy and PyYAML runs the models, and
`.ci/run` installs the system packages it needs without upgrading (and fails
if that changes the open tools found on PATH), puts the Python packages into a
virtual environment in the build folder and runs the test command, `make ci`.

```
make ci                    # the test command of CI: lint, test and elab, then formal-ci and coverage
make -j3 --output-sync=target lint test elab   # the first half alone
make test TESTS='top_*'    # a part of the list (dv/tests.list and the lists it includes)
make test TEST_LIST=dv/tests_slow.list TESTS=<name>    # the long target runs
make test TEST_LIST=dv/tests_random_start.list TESTS='top_*'   # 40 random starts a line
make test-verilator        # the same lists under Verilator
make formal-ci             # the proofs that CI runs, at their smallest configurations
make formal                # every proof task at P = 4 and 8
make mutants               # the mutant table in dv/mutants
make synth                 # both builds at the ASAP7 slow corner
make synth-unit UNIT=nrx_cdr
make sim-speed model-speed # words per second at P = 128
make coverage              # line, branch and cover-point coverage of the CI list
make gate CFG=NRX_CFG_LL_P8   # gate-level runs of a proof configuration
make pnr                   # both builds laid out at a proof configuration
make pnr-equiv             # the routed netlists against the RTL
make startup-model         # the floating-point start-up model, 99 starts and the long runs
```

| Folder | Contents |
|---|---|
| `rtl/` | design, file lists `nrx_lr.f`, `nrx_ll.f`, `nrx_common.f` |
| `dv/` | testbenches, bit-accurate and floating-point models, channel model, test lists, proofs, mutants, coverage, macro models |
| `doc/` | architecture, interface and registers, unit notes, verification, synthesis, design review, test plan |
| `syn/` | constraints, unit synthesis tops, gate-level and layout tops |
| `pnr/` | layout configuration, constraints, scripts and the layout check |
| `sw/` | register source, generator and C header |
| `tools/` | tool settings and wrappers |

## Measured results

Each figure comes from the make target beside it. "slow" marks a run of
`dv/tests_slow.list` (`make test TEST_LIST=dv/tests_slow.list TESTS=<name>`).
Synthesis, layout, equivalence, the gate-level runs, the start-up matrix
and the jitter lines ran on commit 882e726, the RTL of this release. Lint,
the CI lines, the CI mutant rows, `make elab`, the proofs in CI, the
coverage and the CI run on a clean clone ran on commit 4a5ff98, which
differs from 882e726 in tests, models and documents only. The other slow
lines ran on the RTL named in each row.
"Before the start-up redesign" marks figures of the RTL before the regulated scale, the presets and the sequencer's new
steps, which were not rerun.

| Target | Requirement | Measured | Make target |
|---|---|---|---|
| ADC to PCS latency, long-reach | at most 16 words | 15 words after every reset, relock and swap | `make test TESTS='top_latency_lr*'`, `make formal-latency` |
| ADC to PCS latency, low-latency | at most 9 words | 7 words after every reset, relock and swap | `make test TESTS='top_latency_ll*'`, `make formal-latency` |
| Clock-recovery loop, ADC word to new code | at most 12 words | 9 edges + 3 words front-end delay = 12 | `make test TESTS='top_cdr_loop_latency_*'` |
| Unattended start-up, enable only, +-200 ppm, both builds | data mode, no error away from slips, latency N, bit-exact, frequency mean within 1 ppm | On commit 882e726 all 116 matrix lines were run, and 100 pass. The 12 dB, 22 dB, 45 GHz flat and mismatch lines pass at +-200 and 0 ppm in both builds: data mode after 17,568 to 24,606 words, phase lock after 7,576 to 14,616 words, frequency mean within 0.12 ppm (0.19 ppm on the mismatch line), latency N, bit-exact, every error within 4 slots of a slip. The 30 dB line passes at 0 ppm in both builds (17,374 and 18,142 words, no symbol error) and at +-200 ppm in the long-reach build, and the low-latency +-200 ppm lines make 2 to 12 errors away from slips (known failures). The ideal flat line, which the start-up is not specified on, gets no phase lock (known issue) | `top_startup_enable_only_*` (slow) |
| The same on flat lines below preset 0's amplitude (unit symbol 19 and 12 LSB, mean 38 and 24 LSB at VGA code 0), P = 128, and at 0 ppm at P = 8 | data mode within 40,000 words, frequency mean within 1 ppm | on commit 882e726 all 24 lines at P = 128 pass (data mode after 16,542 to 24,606 words, no symbol error), and at P = 8 all 24 lines of the 32, 19 and 12 LSB flat lines pass in both builds (data mode after 9,824 to 16,158 words, no symbol error, frequency mean within 0.53 ppm) | `top_startup_enable_only_*_flat_bw45_19lsb_*`, `_12lsb_*`, `top_startup_enable_only_*_p8_flat_bw45*` (slow) |
| The same at P = 8 in CI | data mode | the 12 dB line in both builds, the flat line, the 19 LSB flat line, the sub-ADC mismatch line and the 22 dB long-reach line pass, the last after 20,062 words with its 2 symbol errors beside slips (RTL with the signal detect hysteresis) | `make test TESTS='top_seq_* top_startup_*'` |
| Search retry kick against a line at +-200 ppm | half a UI (32 steps) at any frequency, at most 4 steps a word | 31.86 and 32.14 steps in the unit test (P = 128); 32.005 and 31.992 steps (P = 8) and 31.980 and 31.967 steps (P = 128) at the top | `make test TESTS='cdr_retry_kick_* top_cdr_retry_kick_*'`, `top_cdr_retry_kick_*` (slow) |
| Acquisition from the detector's false null at +-200 ppm | lock within 20,000 words | lock after 5,968 to 7,856 words, no symbol error in the following 2,000 words, both builds, on the retry kick's RTL | `top_cdr_false_null_acquire_*` (slow) |
| Loss of signal in data mode and in adaptation, 22 dB, both builds | data mode again, latency N, swap on the relock word taken whole | both builds pass on commit e901077: every one of the three silences (in data mode, in adaptation, in data mode with a swap) relocks 4,106 edges after it starts, data mode again after 17,852 to 22,322 words, errors only beside slips, frequency mean within 0.36 ppm | `top_startup_loss_*` (slow) |
| Long run with every group running, 22 dB long-reach | no mean drift of the pinned quantity, main cursor on its tap, frequency mean within 1 ppm | 200,124 words: c(-1)/c(0) drift 0.00018, main cursor the largest tap throughout, frequency within 0.11 ppm, every slip matched in the stream | `top_startup_long_run_lr_loss22` (slow) |
| Phase reference cost against the free-tap FFE, long-reach lines 12 / 22 / 30 dB | at most 0.2 dB | 0.02 / 0.01 / 0.01 dB (floating-point model) | `make startup-model` |
| Floating-point start-up model, 99 starts | data mode | on the committed model, which decides signal detect and follows the clock recovery's phase lock, tracking kick and trust-gate release, 83 of the 84 starts of the 45 GHz flat line at three amplitudes, the 12, 22 and 30 dB lines and the mismatch line pass; the 12 LSB start at 0 ppm from 0.5 UI fails in FREQ (listed); the three phase-step rows fail, and the ideal flat line was last run with the scheme's own escape, where it failed | `make startup-model` |
| Trust-gate trap in the floating-point model: 1 to 4 ppm and half a UI put into data mode, 12 / 22 / 30 dB, +-200 and 0 ppm | the lane returns to the line | with the release all 54 lanes return, the largest frequency swing 22.0 ppm (the phase step's own swing included); without it 8 lanes of the 12 dB line stay 2.05 to 5.05 ppm off | `make trust-trap STEPS=0.5` |
| Jitter, 0.5 UI pp at 1 MHz, at the jitter-free pre-FEC BER of 1e-4 | BER at most twice jitter-free | ratio 1.38 (LL), 1.32 (LR); 1.43 and 1.29 at a jitter-free BER of 2.1e-4 and 5.4e-4, on commit 882e726 | `top_cdr_jitter_*_1mhz_prefec`, `top_cdr_jitter_*_1mhz` (slow) |
| Jitter, 0.1 UI pp at 20 MHz, at the jitter-free pre-FEC BER of 1e-4, eye centre at any code | BER at most twice jitter-free | on commit 882e726, eye centre at the wrap: ratio 1.90 (LL), 1.58 (LR); eye centre at codes 8 to 56 in steps of 8: 1.47 to 1.97 (LL) and 1.51 to 1.85 (LR), every jitter-free BER within 0.8e-4 to 1.25e-4; 1.75 and 1.50 at a jitter-free BER of 2.1e-4 and 5.4e-4 | `top_cdr_jitter_*_20mhz_prefec*`, `top_cdr_jitter_*_20mhz` (slow) |
| Acquisition, 16 phases at +-200 ppm | within 20,000 words | all 64 starts locked, both builds, 8,496 to 8,576 words at +200 ppm and 6,192 to 6,224 words at -200 ppm, on commit e901077; the 16 lines (64 starts) pass again on commit 3c655ae, figures not kept | `top_cdr_acquire_*` (slow) |
| Long-reach BER 1e-4 against the floating-point model, designed coefficients, 12 / 22 / 30 dB | within 0.3 dB | 0.02 / -0.06 / 0.06 dB | `top_lr_ber_loss*` (slow) |
| The same, adapted from the designed coefficients | within 0.3 dB | 0.10 / 0.09 / 0.22 dB at the design's data-mode steps, on the RTL before the signal detect hysteresis and the engine's reset copy | `top_adapt_ber_lr_loss*_design` (slow) |
| The same after an enable-only start from reset | within 0.3 dB of the floating-point model started the same way | not measured: at the BER runs' SNR no group settles, so the lane never reaches data mode | `top_adapt_ber_lr_enable_loss*` (slow) |
| Cold start under the sequencer from the reset registers, 0 ppm | data mode | 12 dB long-reach: data mode after 16,592 words, no symbol error, bit-exact; flat line: preset 0, data mode after 15,956 words (low-latency) and 18,260 words (long-reach), no symbol error in 256,128 symbols, and at P = 8 (low-latency) after 19,668 words, on the RTL whose gain step waits for the preset scale; 22 and 30 dB not rerun with the present set-up | `top_adapt_cold_*` (slow), `make test TESTS=top_adapt_cold_ll_p8_flat` |
| ADC clipping after an AGC overshoot of 18 codes in data mode, 22 dB | symbols correct again within a stated number of words, or data mode left | both builds pass with the design loaded at the design spacing, on commit e901077: the code back at the settled code 7 and SER 1.1e-4 (long-reach) and 1.25e-4 (low-latency) in the 128,256 symbols judged from 3,000 words after the overshoot, every low-latency error beside a slip and 2 long-reach errors away from them; clock acquisition after 10,668 and 8,388 words | `top_seq_agc_settle_*_loss22` (slow) |
| Slicer SER, flat AWGN channel | within 10% of PAM4 theory at 1e-3 | 9.82e-4 against 1.00e-3 | `make test TESTS=top_ser_ll_flat` |
| Bit-exact against the bit-accurate model | every word | every trace-writing test compares every output on every edge, the unattended start-ups included | `make test` |
| Proofs, smallest configurations, in CI | proved, an undecided task fails | 82 tasks passed in 502 s in the CI run on a clean clone (latency, look-ahead DFE, FFE no-mix with and without the engine, step limit and frequency saturation, sequencer progress, MLSE decisions at P = 4 and sub-block 2, the MLSE tree tie lemma at sub-block 4), each listed in the verification notes | `make formal-ci` |
| Proofs, full set at P = 4 and 8 | proved | 117 of the 120 tasks outside CI passed on the redesigned RTL before its last fixes; 3 sub-block 4 MLSE tasks were not run | `make formal` |
| Mutants | 30, no survivor, at most two waived | 35 rows: 32 killed, 3 equivalent, none waived | `make mutants-ci` (part of `make test`) |
| Timing at the ASAP7 slow corner, 415.04 MHz, with 80 ps setup and 50 ps hold uncertainty | no negative slack | met on commit 882e726: long-reach +6.6 ps by endpoint timing (layout estimate +7.0 ps, thin, listed), low-latency +76.1 ps (estimate +54.8 ps), and at the three proof configurations (`make gate`); every unit alone, run on earlier RTL, meets except the FFE (-428.6 ps) and the MLSE (-11.1 ps), listed | `make synth-nrx_top_lr`, `make synth-nrx_top_ll`, `make synth-unit UNIT=...` |
| Gate level, proof configurations | reset check and link test pass on the netlist | on commit 882e726: `NRX_CFG_LL_P8`, `NRX_CFG_LR_P8` and `NRX_CFG_LL_P4` pass both tests, each with no negative slack in its synthesis (at least +24.8 ps by endpoint timing and +24.6 ps by the layout estimate) | `make gate CFG=...` |
| Layout at the proof configurations, slow and fast corners | every net routed, no DRC error, no negative slack | on commit 882e726: LR P = 8 171,002 nets routed, 0 DRC, setup +324.9 / +658.5 ps, hold +34.9 / +4.8 ps (slow / fast); LL P = 4 60,190 nets, 0 DRC, setup +368.6 / +654.7 ps, hold +42.1 / +7.1 ps; both to GDS | `make pnr` |
| Routed netlist against the RTL | equivalent | both builds proved on commit 882e726, with the clock and reset glitch check off | `make pnr-equiv` |
| Line and branch coverage of `rtl/`, cover points | 90% of lines and branches, every cover point hit or listed | 99.8% of lines (3,167 of 3,173), 99.2% of branches (3,621 of 3,652), 70 of 71 cover points (the miss listed with its reason), 233 runs; the generated preset package alone is below target (46.7% of branches), because its functions hold branches for shapes no build uses | `make coverage` |
| CI on a clean clone with an empty HOME | aim of half an hour | `.ci/run` on a clean clone with an empty HOME passed on commit 4a5ff98: lint 13 runs, 289 tests passed with 11 known failures, 35 mutant rows (32 killed, 3 equivalent, none waived), elab, 82 proof tasks in 403 s, and the coverage runs within their 14 GB build budget. It took 59.7 minutes because a second clean-clone run shared the machine for its first 23 minutes; the run before on 11b0a68 took 24.5 minutes alone | `.ci/run` (`make ci`) |

## Known issues

Known-failing tests carry `xfail` with their figures in the test lists.

- The ideal flat line (no band limit) never reaches the phase lock, in the
  floating-point model and in the RTL, because its rectangular pulse gives
  the detector almost no slope. The flat line with the 45 GHz limit runs the
  clock recovery at 0.08 times its design gain (floating-point model), and
  `top_startup_loop_gain_*` do not resolve the gain at the top.
- The low-latency build at 30 dB makes 2 to 12 symbol errors away from slips
  after an enable-only start at +-200 ppm
  (`top_startup_enable_only_ll_loss30_*200_*` on commit 882e726;
  `top_startup_closed_eye_ll_loss30_*` made 14 and 3 on commit e901077 and
  `top_seq_enable_only_ll_loss30_p200` failed on earlier RTL). The long-reach
  build, which the BER target binds, passes these lines.
- During the gear of ADAPT the FFE group's taps ring: with the bank burst
  every 256 edges at reset its accumulators run up to about 21 LSB a tap
  ahead of the taps in use, the summed post-cursor taps swing by about
  43 LSB every 512 words, and the slicer failures rise to 20 to 50 a word
  for a few hundred words at an unmoved phase. The tracking kick reads that
  as a false-null rest and kicks a good phase half a UI away (seen on
  `top_startup_enable_only_ll_loss22_p200_ph12`, which still reaches data
  mode). A bank interval of 64 removes the ring there but costs
  `top_lane_levels_ll_p8_loss12` one symbol error away from slips, so it was
  not built.
- The trust gate's release lets the integral path take every word for a
  window, and a loop that escapes its lean moves the phase back with it
  open: on `top_startup_enable_only_ll_loss22_p200_ph12` the frequency swings
  up to 64 ppm off the line for about 150 words in ADAPT before the lane
  settles and reaches data mode (per-word probe, not kept). In the
  floating-point model's trap injections the release swings up to 22.0 ppm
  against 17.2 ppm without it, the phase step's own swing included.
- A frequency loaded 75 or 85 ppm off the line in data mode
  (`top_lane_trust_trap_*_p85`, `_m75`, known failures) leaves the lane
  slipping in both builds: the tracking loop does not pull in from beyond
  its hold-in range, some words in every window stay under the trust limit
  so the gate's release does not act, and no state re-acquires the line
  from DATA. Loads of 30 ppm, and of 1.5 to 4 ppm on an eye with some 7
  failures a word, return within the test's bound.
- The low-latency 20 MHz jitter line with the eye centre at the wrap passes
  at a ratio of 1.90, and the eye-centre lines at codes 8 to 56 at 1.47 to
  1.97 (`top_cdr_jitter_*_20mhz_prefec*`, slow). Each line has one noise
  draw, and the ratio's counting noise is about 0.15, so the lines at 1.97
  and 1.85 pass within it.
- The wrap hold acts only while the frequency register is under 10 ppm, so
  a code resting at the wrap of a line that moves faster still slips on
  every dither across it. Its timing rewrite was proved equal to the hold as
  first written at P = 4 and P = 8, at WrapHold = 1 only.
- The long-reach BER after an enable-only start is not measured, because at
  the BER runs' SNR no group's settle window passes the settle rule's bound
  on large errors. The review's fix (a bound set from the target BER and
  failures counted beyond D/2) is not built.
- When software releases the groups in data mode, the FFE group's gear
  starts again, and its 2,048 updates of 1/4 LSB last about 6,100 words,
  because the group takes one turn in three. Over that time the tail taps of
  the 22 dB long-reach line dither by up to 9 LSB against designed values of
  -3 to 0, and the tracking kick moved the code half a UI twice before the
  overshoot of `top_seq_agc_settle_lr_loss22`, the second as the gear ended.
  The line passes, because its check starts about 900 words after that kick,
  but with a margin of about 2 to 1 on its SER (4.5e-4). The gear in data
  mode is the documented rule, and no change is built.
- The preset scale sets only the main cursor, so on a line far above a
  preset's design amplitude the other taps stay too large. The 12 dB line at
  a unit symbol of 24 LSB (mean 46 LSB at VGA code 0) loads preset 1 with a
  main cursor of 132 and pre- and post-cursors built for 224. In one run of
  the start-up model from the enable at +200 ppm and 0.75 UI, outside its
  matrix, the frequency search never locked and the lane failed after
  20,738 words. With every tap of preset 1 scaled by the same factor the run
  reached data mode after 10,114 words with no MLSE error. The RTL was not
  run on this start. The lane test of that line (`top_lane_long_run_*_loss12`)
  loads its own taps after the scan and passes.
- The 30 dB BER line from the designed coefficients depends on when the
  groups are released relative to the engine's slot and turn counters. Over
  four release timings it gave -0.09 to 0.22 dB at the design's steps, so
  its margin to the 0.3 dB bound is small (verification notes, Long-reach
  accuracy).
- Unattended start-ups take 16,542 to 25,054 words to data mode at the top
  (P = 128, commit 882e726), within the 40,000-word bound but above the
  floating-point model's worst start of 17,310 words.
- A run of one level over the preset scan leaves every window unscored and
  keeps preset 0 (`top_seq_one_level_scan_lr_p8_loss22`), and a run of the
  outer level in the gain step moves the VGA code
  (`top_seq_one_level_gain_outer_ll_p8`). The review's fixes (a longer hold
  for a preset without scored words, a return to the scan, low-density words
  left out of the gain step) are not built.
- Further review fixes are not built: loss-of-signal gating of the loops
  before data mode, a VGA step up in data mode near the main-cursor limit,
  and the 4,096-word bound of the gain step.
- With the gain group running, `top_lane_levels_lr_p8_loss12` and
  `top_lane_levels_compression_lr_p8_loss12` fail the adaptation step's
  large-error test, and the P = 128 relock cases (`top_lane_relock_*`) leave
  the preset to the scan, which chooses preset 0 for their designed taps.
- After a 0.45 UI phase step in data mode at 22 dB the lane returns to its
  offset with no escape kick (`top_cdr_false_null_lr_loss22_p200`), so the
  test cannot measure the kick's size. The escape is covered by the late-start
  wrap tests.
- Start-up with designed coefficients at 30 dB slips over the hold (SER
  2.9e-3 low-latency, and the long-reach frequency runs to 293.5 ppm).
- The adapted-from-reset BER and convergence lines of the adaptation list
  (`top_adapt_ber_lr_loss*`, `top_adapt_converge_*`) keep the gain group
  frozen with a main cursor of 256 and fail (12 dB BER 1.98 dB from the free
  design). The 22 and 30 dB cold starts under the sequencer failed in the
  adaptation step on preset 0 with an earlier set-up and were not rerun with
  the present one.
- The skew loop converges slowly (sampling spread from 0.069 to 0.061 UI in
  the mismatch run), because of its small reset step.
- The settle rule's level-share test assumes scrambled data, so a pattern
  that uses the four levels unevenly never settles.
- A bank burst that follows a cut burst rewrites every tap, so it overwrites
  a shadow value that software wrote without a swap for a frozen group's tap.
- With the clock uncertainty the FFE synthesized alone misses by 428.6 ps by
  endpoint timing (layout estimate +5.5 ps), because synthesis shares one
  carry chain of each sample among every product that reads it, and the MLSE
  alone by 11.1 ps (estimate +8.0 ps, `alpha_q` to `forward_q` of a window).
  Both stages meet in the builds. Synthesis moves the slack of a stage with
  wide fan-out by 100 ps or more between runs, so the layout estimate's
  +17.1 ps in the long-reach build (a slot's `group_q` in the FFE) and
  +23.5 ps in the low-latency build (`u_cdr.u_filter.direct_q`) are thin
  margins.
- In the floating-point start-up model the 12 LSB flat line started at 0 ppm
  from 0.5 UI samples near the eye's edge. Signal detect rises after 535
  words, the gain step ends at VGA code 19, the scan chooses preset 1 and the
  search fails at its timeout. While the model waited a fixed 256 words for
  signal detect, the same start failed in data mode instead, where the band
  step walked the code down faster than the gain group followed. The RTL
  lines of that line at 0 ppm end the gain step at code 5 and pass.
- Signal detect holds its high run over words between the loss and the
  detect level, so steady noise whose word mean lies within about 2 LSB
  below the detect level can assert it after some thousand words at
  P = 128. Noise 4 LSB below it never did (`make test-model`).
- The routed-netlist equivalence runs with the clock and reset glitch check
  off, because the reset synchronizer's last stage has no partner of its own.
- Jitter of 0.1 UI pp at 4 MHz gives a BER ratio of 60.3 (LL) and 63.0 (LR),
  because the loop peaks near its crossover (`top_cdr_jitter_*_4mhz`, slow).
  Before the wrap hold the ratios were 9.5 and 55.1, the long-reach one from
  six tracking kicks that took the sampling instant to the eye edge, and the
  cause of the low-latency rise is not yet traced. The lines judge no ratio
  and pass on their error bound.
- `top_cdr_target_ll` and `top_cdr_target_lr` (slow, xfail) fail. With 25% of
  the ADC samples clipped the decisions miss 16% of the symbols even at the
  eye centre, and the loop driven by them wanders over 47 and 45 code steps
  (16 allowed), with the frequency from -53 to +16 ppm (10 ppm allowed), at
  SER 0.25. The 34 and 64 symbols the test counts as lost or repeated with no
  slip are crossings of the eye edge: an alignment of the decided stream with
  the sent one finds no symbol lost or repeated away from the flagged slips.
  The unclipped lines pass.
- The retry kick is half a UI exactly against a line at the frequency of the
  search's grid point and with a dwell of at least 32 words. Against a line
  25 ppm off that point it is up to 0.10 UI off (P = 128), and a dwell below
  32 words cuts it short.
- When the eye centre sits at code 0 every wrap is a slip, because the code
  dithers across the wrap.
- Counter and sum saturation are tested only by preloading, because 2^32
  events are out of reach in simulation.
- `agc_unit` seed 3 fails under Verilator alone, because Verilator's random
  stream also shapes its testbench.
- Not run on commit 882e726: the slow lines whose rows name an earlier RTL
  (the false-null, search-grid, stay-put, loss, long-run, BER and
  review-case lines), `make formal` outside CI, 3 sub-block 4 MLSE proof
  tasks and the unit synthesis runs.
- The long-reach build meets timing by only +6.6 ps (layout estimate
  +7.0 ps) on commit 882e726, on the engine's target accumulator, a path
  the commit did not change and which met by +33.7 ps on the RTL before it;
  synthesis runs move by that much, so a later run may miss. The wrap hold's rewrite for timing
  (commit 90b3945) was proved equal to the RTL before it at P = 4 and
  P = 8 only, and at P = 128 rests on the tests.
- Not run: the layout of the P = 128 builds, which are far past what the
  router takes, and a sign-off DRC and LVS of the GDS, because the layout
  check reads only the router's own reports.
