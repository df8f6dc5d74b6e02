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
  manual overrides, signal detect, and loss of signal only after more than
  2,048 low words. From the preset step on the code steps only down, on a
  clip-rate alarm.
- 128-way FFE with 10-bit coefficients and two banks swapped at a word
  boundary, loaded from a constant preset table on the sequencer's command.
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
  slicer failures, a step limit of 4 codes a word and density gating.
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
make startup-model         # the floating-point start-up model, 75 starts and the long runs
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

| Target | Requirement | Measured | Make target |
|---|---|---|---|
| ADC to PCS latency, long-reach | at most 16 words | 15 words after every reset, relock and swap | `make test TESTS='top_latency_lr*'`, `make formal-latency` |
| ADC to PCS latency, low-latency | at most 9 words | 7 words after every reset, relock and swap | `make test TESTS='top_latency_ll*'`, `make formal-latency` |
| Clock-recovery loop, ADC word to new code | at most 12 words | 9 edges + 3 words front-end delay = 12 | `make test TESTS='top_cdr_loop_latency_*'` |
| Jitter, 0.5 UI pp at 1 MHz | BER at most twice jitter-free | ratio 1.33 (LL), 1.16 (LR) | `top_cdr_jitter_*_1mhz` (slow) |
| Jitter, 0.1 UI pp at 20 MHz | BER at most twice jitter-free | ratio 1.86 (LL), 1.51 (LR), not rerun since the tracking kick | `top_cdr_jitter_*_20mhz` (slow) |
| Acquisition, 16 phases at +-200 ppm | within 20,000 words | every start locked, both builds, worst 8,576 words (the two starts rerun since the tracking kick, 8,560) | `top_cdr_acquire_*` (slow) |
| Long-reach BER 1e-4 against the floating-point model, designed coefficients, 12 / 22 / 30 dB | within 0.3 dB | 0.02 / -0.06 / 0.06 dB | `top_lr_ber_loss*` (slow) |
| The same, adapted from the designed coefficients | within 0.3 dB | 0.18 / 0.08 dB (not rerun on the present tree) / missed: 0.31 dB with the target limit open to 255 | `top_adapt_ber_lr_loss*_design` (slow) |
| The same, adapted from the reset coefficients | within 0.3 dB | missed: 12 dB 2.20 dB against the free design, 0.74 dB against the design with the first pre-cursor held as the lane holds it; 22 and 30 dB no convergence (not rerun on the final tree); after a cold start under the sequencer at 22 and 30 dB no data mode at the BER run's SNR | `top_adapt_ber_lr_loss*`, `top_adapt_ber_lr_cold_loss*` (slow) |
| Unattended start-up, enable only, +-200 ppm, both builds | data mode | missed: 12 dB data mode after 51,902 to 59,966 words, no error away from slips, latency N, bit-exact; flat data mode after 22,808 to 25,112 words but SER 3.8e-3 to 7.8e-3; 22 and 30 dB no data mode | `top_seq_enable_only_*` (slow), `top_seq_enable_only_ll_p8` |
| Engine cold start from the reset coefficients, unit testbench | none stated | 12 and 22 dB: no symbol error in the last 640,000 symbols (first pre-cursor tap programmed); 30 dB: SER 0.37 | `make test TESTS='adapt_unit_converge*'` |
| Cold start under the sequencer from the reset coefficients, 0 ppm | data mode | missed: 12 dB LR data mode after 16,592 words, no symbol error, bit-exact; flat (both builds) no data mode, the scan chooses preset 1 and the FREQ step times out; earlier set-up, not rerun: 22 dB LR 2 errors in 256,256 symbols, 12 and 22 dB LL and 30 dB no data mode | `top_adapt_cold_*` (slow) |
| Start-up with designed coefficients, +-200 ppm, four phases | data mode | ideal flat, 12 and 22 dB, both builds: clock acquired after 7,196 to 14,492 words, data mode 4 words later, latency N, bit-exact, errors only beside slips; flat with a 45 GHz limit 7,584 to 12,576 words; 30 dB fails | `top_seq_acquire_*` (slow) |
| Slicer SER, flat AWGN channel | within 10% of PAM4 theory at 1e-3 | 9.82e-4 against 1.00e-3 | `make test TESTS=top_ser_ll_flat` |
| Bit-exact against the bit-accurate model | every word | every trace-writing test compares every output on every edge, with adaptation frozen, each group alone, all groups running and in start-up mode | `make test` |
| Random starts, 40 seeds of each of 3 lines | every seed | 120 of 120 under the simulator; 120 of 120 under Verilator (the link line on an earlier tree) | `make test TEST_LIST=dv/tests_random_start.list TESTS='top_*'` |
| Proofs, smallest configurations, in CI | proved, an undecided task fails | 82 tasks passed on the final RTL (latency, look-ahead DFE, FFE no-mix with and without the engine, step limit and frequency saturation, sequencer progress, MLSE decisions at P = 4 and sub-block 2 with every lemma, the MLSE tree tie lemma at sub-block 4), each task and depth listed in the verification notes (Formal proofs), 1,121 s wall at two jobs | `make formal-ci` |
| Proofs, full set at P = 4 and 8 | proved | not run whole on the final RTL; the 111 MLSE tasks at sub-block 4 (P = 8) passed, the longest in 712 s | `make formal`, `make formal-mlse_viterbi` |
| Mutants | 30, no survivor, at most two waived | 34 rows: 32 killed, 2 equivalent, none waived; the engine's 5 rows run after its settle logic moved to `nrx_adapt_settle.sv`, the others before | `make mutants-ci` (part of `make test`) |
| Timing at the ASAP7 slow corner, 415.04 MHz | no negative slack | LR +122.9 ps, LL +81.0 ps; every unit alone meets except the FFE (-425.1 ps, layout estimate +4.5 ps), which is listed | `make synth-nrx_top_lr`, `make synth-nrx_top_ll`, `make synth-unit UNIT=...` |
| Gate level, proof configurations | reset check and link test pass on the netlist | pass at `NRX_CFG_LL_P8` on the final RTL, every control output known after reset from X, 400 PCS words bit-exact | `make gate CFG=NRX_CFG_LL_P8` |
| Layout at the proof configurations, slow and fast corners | every net routed, no DRC error, no negative slack | final RTL: LR P = 8 160,102 nets routed, 0 DRC, setup +140.9 / +593.7 ps, hold +45.4 / +18.0 ps (slow / fast); LL P = 4 51,645 nets routed, 0 DRC, setup +362.8 / +677.0 ps, hold +53.4 / +16.4 ps; both to GDS | `make pnr` |
| Routed netlist against the RTL | equivalent | both builds proved on the final RTL, with the clock and reset glitch check off | `make pnr-equiv` |
| Line and branch coverage of `rtl/`, cover points | 90% of lines and branches, every cover point hit or listed | 99.9% of lines (2,775 of 2,779), 99.5% of branches (3,200 of 3,216), 71 of 72 cover points (the miss listed with its reason); the P = 128 long-reach lines, too slow to build under Verilator, are measured through their P = 8 siblings | `make coverage` |
| Floating-point start-up model, 75 starts | data mode | missed: 23 of 75 (12 dB 12 of 12, flat 45 GHz 10 of 12, 22 dB 1 of 12, ideal flat, 22 dB with mismatch and 30 dB none) | `make startup-model` |
| CI on a clean clone with an empty HOME | aim of half an hour | 1,151 s on the 8-core build machine, apt and pip included: lint 11 runs, 244 tests passed with 8 known failures, 33 mutant rows (29 killed, 3 equivalent, 1 waived), elab 2 tops, 80 proof tasks passed, coverage of 191 Verilator runs | `.ci/run` (`make ci`) |

## Known issues

Known-failing tests carry `xfail` with their figures in the test lists.

- The unattended start-up misses on the flat, 22 dB and 30 dB lines, because
  the clock recovery's frequency leaves the line during the FFE step.
- `top_seq_enable_only_lr_p8_loss22_p200` fails, because the reset detect
  level is sized for words of 128 samples and the 8-sample words of P = 8 never
  reach it.
- Cold starts under the sequencer on the flat line fail in both builds. The
  case sizes the line for a gain-loop code of 20, which leaves a mean of 38
  LSB at the lowest code, against 56 to 64 on the flat lines preset 0 is
  scaled for, and the scan chooses preset 1, on which the frequency search
  times out. A low-latency start on the same line at the amplitude of 32 of
  the start-up note's flat lines, with the gain loop off, reached data mode
  on preset 0 with no symbol error.
- Cold starts under the sequencer at 30 dB and in the low-latency 12 and
  22 dB lines failed with the earlier set-up and have not been rerun.
- The long-reach 22 dB cold start ends with 2 symbol errors in 256,256
  symbols, for a cause not yet bisected.
- On a silent line the engine and the clock recovery keep moving and a relock
  from the FFE step never reaches data mode, because the alternating inner
  decisions pass the density floor.
- The long-reach build loses SER under 10% front-end compression (4.0e-3 at
  12 dB), for a cause not found, while the low-latency build does not.
- The integral path still runs on untrusted words after phase lock, because
  the start-up scheme's integral trust gate is not built.
- The sub-ADC gain loop is left to software, because its absolute target moves
  the lane's scale while the lane acquires (reasoned, not measured), so
  `top_seq_enable_only_ll_p8_adc` fails.
- The skew loop converges slowly (sampling spread from 0.069 to 0.061 UI in
  the mismatch run), because of its small reset step.
- The trim rule covers level spacings of 47 to 64 only, so on lossy lines the
  loop gain is about a tenth of the design's.
- Start-up with the designed coefficients fails at 30 dB, because the phase
  spreads over the narrow eye.
- The long-reach BER adapted from the reset coefficients misses by 2.20 dB at
  12 dB, because the first pre-cursor tap stays at its reset value.
- With the settle rule's error test on, a pattern with fewer than a quarter of
  its decisions outer or changing polarity never settles, because the decision
  test assumes scrambled data.
- The start-up model misses on the ideal flat line, because a rectangular
  pulse gives no timing information, and at 22 and 30 dB for causes not yet
  found (clipping suspected at 30 dB).
- The FFE synthesized alone misses by 425.1 ps by endpoint timing (layout
  estimate +4.5 ps), because synthesis shares one carry chain of each sample
  among every product that reads it. It meets in both builds. Of the two
  alternatives tried, Booth digits held in the active bank met (+85.6 ps) but
  left the FFE no-mix proof undecided, and one sample copy a slot missed by
  164.8 ps.
- The routed-netlist equivalence runs with the clock and reset glitch check
  off, because the reset synchronizer's last stage has no partner of its own.
- Jitter of 0.1 UI pp at 4 MHz gives a BER ratio of 9.5 (LL) and 4.9 (LR),
  because the loop peaks near its crossover.
- When the eye centre sits at code 0 every wrap is a slip, because the code
  dithers across the wrap.
- Counter and sum saturation are tested only by preloading, because 2^32
  events are out of reach in simulation.
- `agc_unit` seed 3 and `cdr_unit_random_init` fail under Verilator alone,
  because Verilator's random stream and random start also shape their
  testbenches.
- Not run: the layout of the P = 128 builds, which are far past what the
  router takes.
- Not run: a sign-off DRC and LVS of the GDS, because the layout check reads
  only the router's own reports.
- Not run: the 20 MHz jitter runs since the tracking kick, which the
  word-rate model shows does not fire at that jitter.
