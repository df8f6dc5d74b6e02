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
  stepped by one toward the target, a CTLE code from a table, manual overrides,
  signal detect, and loss of signal only after more than 2,048 low words.
- 128-way FFE with 10-bit coefficients and two banks swapped at a word
  boundary.
- Adaptation engine: one sign-sign LMS shared in time by the FFE taps (all but
  the main cursor and the first pre-cursor), the target a (9 bits, -2 to
  255/128) and the four levels, one rotating slot a word, a step size and a
  freeze per group, ownership of the values of a running group (APB writes end
  with PSLVERR), an unfreeze that loads the active values, and bank writes with
  a swap at a programmed interval.
- Level tables (thresholds, speculative DFE thresholds, MLSE references)
  switched at one word boundary.
- Look-ahead DFE resolved by a seven-level parallel-prefix tree.
- Sliding-block MLSE with 16-symbol sub-blocks, warm-up and traceback overlap,
  one stated tie order and exact path-metric reliability flags.
- Digital clock recovery: Mueller-Muller detector with its null at the 1+aD
  target, references scaled by a gain trim, proportional, integral and direct
  terms, a saturating frequency accumulator (+-300 ppm), frequency search for
  acquisition, a step limit of 4 codes a word, and density gating that keeps
  the frequency running.
- Sequencer: signal detect, gain loop, frequency search, phase, FFE, levels,
  target, then data mode, each step with its own end condition and timeout; an
  acquisition limit that a relock does not clear; failure held until a restart
  or a new signal detect; relock on loss of signal without a datapath reset.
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
make lint test elab        # the test command of CI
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
| Acquisition from 16 phases at +-200 ppm | within 20,000 words | worst 3,088 words, every start locked in both builds | `top_cdr_acquire_*` (slow list) |
| Long-reach BER 1e-4 against the floating-point model, 12 / 22 / 30 dB, adapted from the designed coefficients | within 0.3 dB | 0.16 / 0.07 / 0.15 dB | `top_adapt_ber_lr_loss*_design` (slow list) |
| The same, adapted from the reset coefficients | within 0.3 dB | 2.20 dB at 12 dB, no convergence at 22 and 30 dB: missed | `top_adapt_ber_lr_loss*` (slow list) |
| Convergence from the reset coefficients, flat and 12 dB, both builds | | no symbol error in the last 2,000 of 6,000 words | `make test TESTS='top_adapt_converge_*'` |
| Unattended start-up at +-200 ppm from four phases: 12 dB both builds, 22 dB long-reach, flat channel with a 45 GHz limit both builds | data mode | data mode after 10,530 to 16,674 words | `top_seq_acquire_*` (slow list) |
| Slicer SER on the flat AWGN channel | within 10% of PAM4 theory at 1e-3 | 9.82e-4 against 1.00e-3 (2,010 errors) | `make test TESTS=top_ser_ll_flat` |
| Bit-exact against the bit-accurate model | every word | every trace-writing test compares every output on every edge, with adaptation frozen, each group alone and all groups running | `make test` |
| Random starts, 40 consecutive seeds of each of 3 lines | every seed | 120 of 120 under the simulator and under Verilator | `make test TEST_LIST=dv/tests_random_start.list TESTS='top_*'` |
| Proofs at P = 4 and 8 | proved | 16 tasks proved (latency, look-ahead DFE, FFE no-mix with and without the engine, step limit and frequency saturation, sequencer progress); MLSE branch lemma and reach cover pass, its decision tasks undecided | `make formal` |
| Mutants | 30, no survivor, at most two waived | 36 rows: 32 killed, 3 proved equivalent, 1 waived | `make mutants` |
| Timing at the ASAP7 slow corner, 415.04 MHz | no negative slack | low-latency build +116.6 ps; long-reach build -10.0 ps at edge 8 of the clock recovery: missed; every unit alone meets except the FFE (-187.9 ps) | `make synth-nrx_top_ll`, `make synth-nrx_top_lr`, `make synth-unit UNIT=...` |
| CI (`make lint test elab`) on a clean clone with an empty HOME | aim of 10 minutes | 687 s on the 8-core build machine, over the aim | `.ci/run` |

## Known issues

Known-failing tests are marked `xfail` in the test lists with their figures.

- From the reset coefficients the adaptation engine does not converge on the
  22 and 30 dB channels (SER 0.43 to 0.55 after 8,000 words), and the
  long-reach BER adapted from reset misses the 0.3 dB target (2.20 dB at
  12 dB). The engine is decision-directed with no start-up aid, and the first
  pre-cursor tap is held at its programmed value. Started from the designed
  coefficients, the engine holds and improves all three channels.
- Unattended start-up fails on the 30 dB channel, where the frequency search
  never passes a grid point within 20,000 words, and on the flat channel
  without a bandwidth limit, where the search passes its first grid point
  (0 ppm) and the lane reaches data mode with SER 7.3e-3 to 7.9e-3. The search
  lock test compares against a fixed limit, not the best grid point.
- The settled status of the adaptation groups is too permissive with the
  settings tried (every group reports settled on its first window), so the
  sequencer can enter data mode before the eye has converged. The phase step
  of the sequencer is a fixed dwell, because the clock recovery gives no phase
  lock indication.
- On the lossy channels the gain loop keeps stepping on the clip limit.
- Jitter near the loop crossover is amplified: 0.1 UI pp at 4 MHz leaves a
  tracking error of 2.4 times the jitter and a BER ratio of 9.5 (LL) and 4.9
  (LR). The requirements name no 4 MHz point.
- Software must set the clock-recovery gain trim from the level spacing (rule
  in the clock recovery unit note). The sequencer passes it through.
- When the eye centre sits at code 0, the code dithers across the wrap and
  every wrap is a slip (318 wraps in the long-reach stay-put run, every error
  within 4 slots of a slip). The two clipped stay-put runs clip 25% of the
  samples and are known failures.
- The MLSE decision proof is undecided at depth 14 from reset and in the step
  tasks, so `make formal` fails on them. Simulation covers the property.
- Timing: the long-reach build misses the clock by 10.0 ps at edge 8 of the
  clock recovery (`u_cdr.rows8_q`, from the look-ahead DFE's output register),
  a stage that meets alone (+188.5 ps) and in the low-latency build. This is
  the second attempt at the clock-recovery timing. The FFE synthesized alone misses by 187.9 ps at edge 4,
  where the unit top's sample register drives the products, and meets in both
  full builds.
- `rtl/nrx_cdr.sv` holds about 630 lines of logic, above the split guideline
  of 600.
- Counter, histogram-bin and SNR-sum saturation are tested by preloading in
  the unit testbench, because 2^32 events are out of reach in simulation. The
  SNR sums are checked against the exact noise of a direct word source, not
  against the floating-point model on a waveform channel.
- The reset synchronizer's assertion can fire when `rst_ni` falls exactly on a
  falling clock edge (an evaluation race of the check, not of the logic). The
  register block's assertions are disabled by its own ready flag, which a
  random start could leave high at the first edge. No seed of the
  random-start runs showed it.
- CI takes 687 s on the 8-core build machine, over the aim of 10 minutes.
- Not run: line and branch coverage, the layout (`make pnr`), equivalence of a
  routed netlist, and a gate-level run of the synthesized netlist.
