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

- Sub-ADC offset and gain correction with background sign LMS, each sub-ADC
  regulated to zero mean and to the gain loop's target, and a skew code per
  sub-ADC to the front end. The loops hold on low-transition words in data
  mode.
- Gain loop with amplitude and clip-rate statistics over a window, a VGA code
  stepped by one toward the target, a clip hold that keeps a clipping line
  from stepping up again, a step down only once the clip excess builds up
  over several windows, a CTLE code from a table, manual overrides, signal
  detect, and loss of signal only after more than 2,048 low words.
- 128-way FFE with 10-bit coefficients and two banks swapped at a word
  boundary.
- Adaptation engine: one sign-sign LMS shared in time by the FFE taps (all but
  the main cursor and the first pre-cursor), the target a (9 bits, -2 to
  255/128) and the four levels, one rotating slot a word, a step size and a
  freeze per group, ownership of the values of a running group (APB writes end
  with PSLVERR), an unfreeze that loads the active values, and bank writes with
  a swap at a programmed interval. A start-up mode (reduced-constellation tap
  error, the four levels scaled as one) opens a closed eye, a step gear speeds
  the first updates after a release, and a group reports settled only after a
  run of windows with little movement, few large errors and evenly spread
  levels.
- Level tables (thresholds, speculative DFE thresholds, MLSE references)
  switched at one word boundary.
- Look-ahead DFE resolved by a seven-level parallel-prefix tree.
- Sliding-block MLSE with 16-symbol sub-blocks, warm-up and traceback overlap,
  one stated tie order and exact path-metric reliability flags.
- Digital clock recovery: Mueller-Muller detector with its null at the 1+aD
  target, references scaled by a gain trim, proportional, integral and direct
  terms, a saturating frequency accumulator (+-300 ppm), a frequency search
  that surveys a 50 ppm grid and locks on its best point (with a half-UI
  kick out of a false null), a phase-lock indication, a step limit of 4 codes a word, and density gating that keeps
  the frequency running.
- Sequencer: started by its enable alone from reset; signal detect, gain
  loop, frequency search, phase (ended by the phase lock), FFE with the
  target and levels running (the engine's start-up mode and one return to
  the search only when the first search found a closed eye), levels, target,
  then data mode, each step with its own end condition and timeout; the
  clock recovery's lock error and gain trim from the learned level spacing;
  an acquisition limit that a relock does not clear; failure held until a
  restart or a new signal detect; relock on loss of signal without a
  datapath reset. While disabled it holds the adaptation groups and the gain
  loop unless software sets its manual bit.
- Monitor: PRBS checker for any polynomial up to degree 31 on all 256 bits of
  every word, nine saturating 32-bit counters with snapshots and
  read-to-clear, per-level histograms of one slot a word in a 1R1W RAM behind
  a wrapper (one register-file macro), signal and error power sums for the SNR,
  and an eye-margin reference slicer with a disagreement counter.
- Precoding inverse, Gray demapping, 128 reliability flags and a slip
  indication with direction on the exact PCS word, for a front-end delay of 0
  to 3 words set in the configuration.
- APB4 registers with every tap, level, threshold, reference, target, code,
  counter and status readable, 13 interrupt sources, a C header
  (`sw/nrx_regs.h`) and the register tables generated from one source
  (`sw/nrx_regs.yaml`, `sw/gen_regs.py`).
- Port reset and a software datapath reset that keeps the codes, banks,
  levels and target.

## Using it

The tools and their versions are listed in `tools/README.rst`, which also
says which tool runs each step. Python 3 with NumPy, SciPy and PyYAML runs
the models. `.ci/run` installs the Python packages and runs the test command.

```
make -j3 --output-sync=target lint test elab   # the test command of CI
make test TESTS='top_*'    # a part of the list (dv/tests.list and the lists it includes)
make test TEST_LIST=dv/tests_slow.list TESTS=<name>    # the long target runs
make test TEST_LIST=dv/tests_random_start.list TESTS='top_*'   # 40 random starts a line
make test-verilator        # the same lists under Verilator
make formal                # SymbiYosys proofs at P = 4 and 8
make mutants               # the mutant table in dv/mutants
make synth                 # both builds at the ASAP7 slow corner
make synth-unit UNIT=nrx_cdr
make sim-speed model-speed # words per second at P = 128
```

| Folder | Contents |
|---|---|
| `rtl/` | design, file lists `nrx_lr.f`, `nrx_ll.f`, `nrx_common.f` |
| `dv/` | testbenches, bit-accurate and floating-point models, channel model, test lists, proofs, mutants |
| `doc/` | architecture, interface and registers, unit notes, verification, synthesis, design review, test plan |
| `syn/` | constraints and unit synthesis tops |
| `sw/` | register source, generator and C header |
| `tools/` | tool settings and wrappers |

## Measured results

Each figure comes from the make target named beside it. The long runs are in
`dv/tests_slow.list`. The verification and synthesis notes in `doc/` give the
details and the commit of each synthesis run.

| Quantity | Requirement | Measured | Make target |
|---|---|---|---|
| ADC to PCS latency, long-reach | at most 16 words | 15 words, after every reset, relock and swap | `make test TESTS='top_latency_lr*'`, `make formal-latency` |
| ADC to PCS latency, low-latency | at most 9 words | 7 words, after every reset, relock and swap | `make test TESTS='top_latency_ll*'`, `make formal-latency` |
| Clock-recovery loop, ADC word to new code | at most 12 words | 9 edges + 3 words front-end delay = 12 | `make test TESTS='top_cdr_loop_latency_*'` |
| Jitter tracking, 0.5 UI pp at 1 MHz | at most twice the jitter-free BER | ratio 1.33 (LL), 1.16 (LR) | `top_cdr_jitter_*_1mhz` (slow list) |
| Jitter tracking, 0.1 UI pp at 20 MHz | at most twice the jitter-free BER | ratio 1.86 (LL), 1.51 (LR) | `top_cdr_jitter_*_20mhz` (slow list) |
| Acquisition from 16 phases at +-200 ppm | within 20,000 words | every start locked in both builds, worst 8,576 words | `top_cdr_acquire_*` (slow list) |
| Long-reach BER 1e-4 against the floating-point model, 12 / 22 / 30 dB, designed coefficients | within 0.3 dB | 0.02 / -0.06 / 0.06 dB | `top_lr_ber_loss*` (slow list) |
| The same, adapted by the engine from the designed coefficients | within 0.3 dB | 0.18 / 0.08 / 0.15 dB | `top_adapt_ber_lr_loss*_design` (slow list) |
| The same, adapted from the reset coefficients | within 0.3 dB | 12 dB: 2.20 dB against the free design, 0.74 dB against the design with the first pre-cursor held as the lane holds it; 22 and 30 dB: no convergence; after a cold start under the sequencer at 22 and 30 dB no data mode at the BER run's SNR. Missed | `top_adapt_ber_lr_loss*`, `top_adapt_ber_lr_cold_loss*` (slow list) |
| Unattended start-up, only the enable written after reset, +-200 ppm, four start phases, both builds | data mode | 12 dB: data mode after 54,206 to 59,966 words, no error away from slips, latency N, bit-exact. Flat: data mode after 22,808 to 25,112 words but SER 3.8e-3 to 7.8e-3. 22 and 30 dB: no data mode. Missed (see known issues) | `top_seq_enable_only_*` (slow list), `top_seq_enable_only_ll_p8` (CI) |
| Engine cold start from the reset coefficients, unit testbench | | 12 and 22 dB: no symbol error in the last 640,000 symbols (first pre-cursor tap programmed); 30 dB: SER 0.37 | `make test TESTS='adapt_unit_converge*'` |
| Cold start under the sequencer from the reset coefficients, 0 ppm | data mode | flat both builds and 12 dB LR: data mode after 8,016 to 36,916 words, no symbol error, bit-exact; 22 dB LR: data mode with 2 errors in 256,256 symbols; 12 and 22 dB LL and 30 dB: no data mode. Missed | `top_adapt_cold_*` (slow list) |
| Start-up with designed coefficients programmed, +-200 ppm, four start phases | data mode | ideal flat, 12 and 22 dB in both builds: clock acquired after 7,196 to 14,492 words, data mode 4 words later, latency N, bit-exact, errors only beside slips; flat with a 45 GHz limit: 7,584 to 12,576 words; 30 dB fails | `top_seq_acquire_*` (slow list) |
| Slicer SER on the flat AWGN channel | within 10% of PAM4 theory at 1e-3 | 9.82e-4 against 1.00e-3 (2,010 errors) | `make test TESTS=top_ser_ll_flat` |
| Bit-exact against the bit-accurate model | every word | every trace-writing test compares every output on every edge, with adaptation frozen, each group alone, all groups running and in start-up mode | `make test` |
| Random starts, 40 consecutive seeds of each of 3 lines | every seed | 120 of 120 under the simulator; 120 of 120 under Verilator (the link line on an earlier tree) | `make test TEST_LIST=dv/tests_random_start.list TESTS='top_*'` |
| Proofs at P = 4 and 8 | proved | 90 tasks, all proved on the final RTL in two runs (the MLSE part takes an hour on the loaded machine): latency, look-ahead DFE, FFE no-mix with and without the engine, step limit and frequency saturation, sequencer progress with its disabled commands and derived trim, and the MLSE decisions at sub-block 2 (74 tasks) | `make formal`, `make formal-mlse_viterbi` |
| Mutants | 30, no survivor, at most two waived | 33 rows: 29 killed, 3 proved equivalent, 1 waived | `make mutants-ci` (part of `make test`, every row) |
| Timing at the ASAP7 slow corner, 415.04 MHz | no negative slack | low-latency build +19.5 ps; long-reach build -20.5 ps in the clock recovery's frequency stage: missed; every unit alone meets except the FFE (-424.4 ps, layout estimate +1.0 ps) | `make synth-nrx_top_ll`, `make synth-nrx_top_lr`, `make synth-unit UNIT=...` |
| CI (`make lint test elab`) on a clean clone with an empty HOME | aim of 10 minutes | 376 s on the 8-core build machine (224 passed, 5 known failures, 33 mutant rows: 29 killed, 3 equivalent, 1 waived; lint 11 runs, elab 2 tops) | `.ci/run` |

## Known issues

Known-failing tests are marked `xfail` in the test lists with their figures.

- The unattended start-up misses on three of the four channels. On the flat
  channel the lane reaches data mode, but the integral path of the clock
  recovery leaves the line while the FFE adapts decision-directed and tracks
  20 to 250 ppm beside it (SER 3.8e-3 to 7.8e-3). Holding the integral path
  through the FFE step was tried and was worse. At 22 and 30 dB the second
  FFE visit times out with the frequency at a clamp. This was the third
  attempt at the start-up target.
- Cold starts under the sequencer at 0 ppm fail at 30 dB in both builds (FFE
  step timeout after the second search), the long-reach 22 dB cold start
  ends with 2 symbol errors in 256,256 symbols, and the low-latency 12 and
  22 dB cold starts, which passed on earlier trees of this change, no longer
  reach data mode (the first search takes the aid path and the FFE step
  after the second search times out). The
  long-reach BER runs after a cold start at 22 and 30 dB reach no data mode
  at their SNR, so they have no figure.
- The trim rule covers level spacings of 47 to 64. On the lossy lines the
  learned spacing is 15 to 25, so the derived trim clamps at 15 and the loop
  gain is about a tenth of the design's.
- Start-up on the 30 dB channel with the designed coefficients fails: the
  low-latency lane reaches data mode at SER 2e-2 because the phase spreads
  over the narrow eye, and the long-reach lane locks a neighbouring grid
  point or never ends the phase step. The engine alone ends a 30 dB cold
  start at SER 0.37, and 0.47 with the main cursor at 128.
- The long-reach BER adapted from the reset coefficients misses the 0.3 dB
  target (2.20 dB at 12 dB). The first pre-cursor tap, held at its reset
  value 0, accounts for 1.58 dB and the engine's settle point and wander for
  0.60 dB. These runs were not repeated on the final tree.
- The clock recovery has no way out of a false null in tracking, and the
  phase lock cannot see one. `top_cdr_wrap_*_p300_late` (CI) start one word
  later since the sequencer registers the clock-recovery fields, rest at the
  false null 0.33 UI late and are known failures. With the lock limit at
  65535 (the sequencer while the aid is due) a survey can lock a wrong point
  when its dwell on the line's point rests at the false null.
- The settle rule can be fooled near a = 1: a 30 dB run from a target
  programmed to 128 settled with three decisions in four wrong.
- The long-reach build misses the clock by 20.5 ps in the clock recovery's
  frequency stage (`u_cdr.u_search.fail_q` to `u_cdr.freq_q`, six endpoints,
  layout estimate +13.1 ps). The FFE stage that missed before now has
  +135.2 ps, because the FFE keeps a copy of its samples for each pair of
  slots. The low-latency build meets. This is the fourth attempt at the
  long-reach timing.
- The FFE alone misses the clock by 424.4 ps by endpoint timing with a
  layout estimate of +1.0 ps, since it keeps a sample copy for each pair of
  slots. The same RTL meets in both builds.
- The MLSE decision proof covers sub-block 2 at P = 4 and 8, not the
  sub-block of 4 of the long-reach proof configuration.
- The sub-ADC offset, gain and skew loops stay under software control. An
  unattended lane runs them frozen until software releases them.
- Jitter near the loop crossover is amplified: 0.1 UI pp at 4 MHz gives a BER
  ratio of 9.5 (LL) and 4.9 (LR). The requirements name no 4 MHz point.
- When the eye centre sits at code 0, the code dithers across the wrap and
  every wrap is a slip (318 wraps in the long-reach stay-put run, every error
  within 4 slots of a slip). At +-200 ppm every wrap costs up to a few
  symbols beside its slip. The two clipped stay-put runs clip 25% of the
  samples and are known failures.
- Counter, histogram-bin and SNR-sum saturation are tested by preloading in
  the unit testbench, because 2^32 events are out of reach in simulation. The
  SNR sums are checked against the exact noise of a direct word source, not
  against the floating-point model on a waveform channel.
- Not run: line and branch coverage, the layout (`make pnr`), equivalence of
  a routed netlist, and a gate-level run of the synthesized netlist. Under
  Verilator the engine's unit testbench did not build within the runner's
  limit on the loaded machine, and the random-start link line was last run
  on an earlier tree.
