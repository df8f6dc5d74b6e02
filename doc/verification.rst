Verification
============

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
ADC on a 12 dB channel. Every PCS slot is placed on the transmitted symbol
whose eye holds its sampling instant, computed from the wrapped code, the
sub-ADC skew and the channel's time warp. A repeat or a drop must sit in front
of slot 0 of a PCS word that carries a slip of its direction, every slip must
have one, and every wrap of the code must give one. Symbol errors in the error
window of a slip (4 slots either side of slot 0 of the slip word, see the
architecture notes) are counted apart, and no other error is allowed on a
noise-free channel. Every test that writes a trace replays it through the
bit-accurate model with no output group skipped.

The quick tests run with ``make test TESTS='top_cdr_*'`` and the long ones
with ``make test TEST_LIST=dv/tests_slow.list TESTS='top_cdr_*'``. The figures
below come from single seeds while other jobs shared the machine.

.. list-table::
   :header-rows: 1

   * - Test
     - Result
     - Figures
   * - ``top_cdr_wrap_ll_p300``, ``top_cdr_wrap_lr_p300``
     - passed
     - 2,400 words, 92 borrows, 92 dropped symbols, 92 slips with repeat 0,
       no mismatch, 26 (LL) and 25 (LR) symbol errors, all in slot 0 of a
       slip word, frequency register -161,061
   * - ``top_cdr_wrap_ll_m300``, ``top_cdr_wrap_lr_m300``
     - passed
     - 2,400 words, 92 carries, 92 repeated symbols, 92 slips with repeat 1,
       no mismatch, 41 (LL) and 42 (LR) symbol errors, all in slot 0 of a
       slip word
   * - ``top_cdr_wrap_ll_p300_late``, ``top_cdr_wrap_lr_p300_late``
     - passed
     - start from the held code with the line drifting, as the wrap tests
       above, no false lock
   * - ``top_cdr_one_level_ll_p200_inner``, ``_ll_p300_outer``,
       ``_lr_p300_inner``
     - passed
     - code changed on 1,960 of the 2,000 words of the run, 66 wraps at
       +200 ppm, all flagged, no unflagged repeat or drop
   * - ``top_cdr_one_level_lr_p200_outer``
     - known issue
     - 2 symbol errors after the run (see below)
   * - ``top_cdr_loop_latency_ll``, ``top_cdr_loop_latency_lr``
     - passed
     - 9 edges from the ADC input edge to the code register, 12 words with
       D = 3, against 12
   * - ``top_cdr_slew_wraps_*`` (D = 0 to 3)
     - passed
     - every wrap flagged on the right word with its direction, each carry a
       repeat and each borrow a drop
   * - ``top_cdr_acquire_ll_p200``, ``_ll_m200``, ``_lr_p200``
     - passed
     - 16 starts each, every one locked, worst 13,072 words (LL +200 ppm),
       7,760 (LL -200 ppm) and 13,088 (LR +200 ppm) against 20,000, search
       stopped at the line's frequency every time
   * - ``top_cdr_jitter_lr_1mhz``
     - known issue
     - BER 1.2e-2 with 0.5 UI pp at 1 MHz against 5.3e-4 jitter-free
       (547 errors at 17.5 dB SNR), ratio 22 against 2

The loop latency is the shortest of eight steps of 0.25 UI. A step that leaves
the instant early (-0.25 UI) moves the code up 9 or 10 edges after the ADC
input edge. A step that leaves it late moves the code down only after 20 to
41 edges, because the detector gives a smaller sum on the late side and the
proportional path needs several words to carry the phase accumulator over a
code step.

The off-centre start (``_late``) settled 0.39 UI late with a symbol error rate
of 0.45 before the detector sign and the testbench frequency were corrected.
It now locks, so it is a normal test.

Known issues
~~~~~~~~~~~~

- ``top_cdr_one_level_lr_p200_outer``: long reach, 12 dB, no noise,
  +200 ppm, 2,000 words of the outer level (gray 3) from word 600. The first
  symbol after the run and the tenth (line symbols 332,800 and 332,809, gray
  01) come out as 11. The bit-accurate model gives the same words, so the
  specified detector, not the RTL, makes the errors. The code kept moving and
  no symbol was lost.
- ``top_cdr_jitter_lr_1mhz``: the ratio is 22 against a target of 2.
- At 0 ppm the eye centre lies at code 0, so the code dithers across the wrap
  and the PCS sees pairs of a repeat and a drop (53 wraps in the 4,000
  jitter-free words of the jitter test), each with an error burst.

``top_cdr_acquire_lr_m200``, the jitter tests other than
``top_cdr_jitter_lr_1mhz`` and the 1+aD stay-put tests (``top_cdr_target_*``)
were not run after the change of the code convention. With the register
reset of ``DENSITY.LOCK_ERROR`` (24) the search passed at its first grid point
(0 ppm) at +200 ppm, because a slicer error never exceeds half the level
spacing (23.5 for the levels of this channel), and no start locked. The
acquisition test therefore sets the lock error to a quarter of the level
spacing (11), as a sequencer would for the levels it writes.
