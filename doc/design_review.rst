Design review
=============

Each row gives a case that failed on the design as it stood, its severity, the
fix taken into the architecture (or the reason for none) and the test or run
that covers it. Tests marked slow are in the long-run list and the others run
in CI. A known failure is listed in the project overview (Navy-RXDSP, Known
issues).

Plan review
-----------

.. list-table::
   :header-rows: 1
   :widths: 30 8 32 30

   * - Failing case
     - Severity
     - Fix
     - Covering test or run
   * - A plain Mueller-Muller detector averages a.E[L^2] per slot at the
       trained phase, so the integral path runs to its clamp and a adapts
       towards 0.
     - high
     - The detector uses r(k) = L(d(k)) + a.L(d(k-1)) and rests at the 1+aD
       target. The first pre-cursor tap is held like the main cursor.
     - ``top_cdr_target_*_unclipped`` (slow)
   * - Holding the whole loop for 2,000 one-level words at +200 ppm stops the
       code, and 51 symbols are lost with no slip flag.
     - high
     - On low-density words only the detector is gated. The frequency is still
       added and every wrap is flagged.
     - ``top_cdr_one_level_*``
   * - Signal detect and loss of signal alternate and every relock restarts
       the timers, so the sequencer reaches neither data mode nor failure.
     - high
     - An acquisition timer that a relock does not clear, whose expiry is a
       failure.
     - ``seq_unit``, ``make formal-seq_progress``,
       ``top_seq_intermittent_ll_p8``, ``top_seq_expiry_at_loss_ll_p8``
   * - Two MLSE paths tie. The tree picks one and a serial Viterbi with
       lower-index ties the other.
     - high
     - One tie order (boundary pair, then tree order, lower state first) in
       the RTL, the bit-accurate model and the serial reference.
     - ``mlse_unit``, ``mlse_unit_p8``, ``make formal-mlse_viterbi``
       (sub-block 2)
   * - A two-symbol event of true margin 2 LSB shows a gap of 34 at the leaf
       deciding the slot, so the slot is not flagged at a threshold of 8.
     - high
     - Forward and backward metrics at every slot, the margin taken as the
       best metric with another symbol minus the best. LR latency N = 15.
     - ``mlse_unit``, ``top_latency_lr``
   * - An APB write just before the reset release is lost, a datapath reset
       returns the code to 0 in one edge, and APB writes to logic held in the
       datapath reset have no stated outcome.
     - high
     - PREADY low until the release. Codes, banks, levels and target reset by
       the port reset only. Accesses to DP registers end with PSLVERR. The
       datapath reset asserts and releases at an edge.
     - ``top_resets_*``, ``regs_unit``, ``mon_resets``,
       ``make formal-cdr_step``
   * - APB writes a level that the running engine overwrites, and an unfreeze
       writes an old tap value back (a 28 LSB step).
     - medium
     - A running group owns its values and APB writes to them end with
       PSLVERR. An unfreeze loads the accumulators from the active values.
     - ``adapt_unit_directed*``, ``top_adapt_owned_*``,
       ``top_adapt_swap_same_edge_*``, ``make formal-ffe_no_mix``
   * - A zero-wait histogram read needs the RAM read port on the edge the
       histogram update uses it.
     - medium
     - The read takes the port and that word's sample is skipped.
     - ``mon_hist``, ``mon_hist_p128``, ``mon_random*``, ``ram_unit``,
       ``top_mon_histogram_*``
   * - With 10 edges plus the external delay, a loop with 45 degrees of margin
       leaves about 0.13 UI pp of the 1 MHz jitter untracked.
     - medium
     - Both paths merged into the accumulator edge, the external delay bounded
       at 3 words, a gain trim from the level spacing, an integral zero near
       2.4 MHz and a direct term.
     - ``top_cdr_jitter_*_1mhz``, ``top_cdr_jitter_*_20mhz`` (slow)
   * - The target runs need at least 135,000 words at P = 128, beyond the CI
       aim if each run acquires afresh.
     - medium
     - Acquire once per channel and sweep within the run, stream the waveform,
       run channels in parallel. The long runs are outside CI.
     - ``make model-speed``
   * - A squared distance overflows the 14-bit metric bound.
     - medium
     - Absolute distance with the branch metric saturated at 255, so a
       48-slot window stays below 12,240.
     - ``mlse_unit``
   * - A reference slicer on the plain thresholds disagrees with the decisions
       on about 37% of noiseless symbols at a = 0.5.
     - medium
     - The reference slicer offsets the speculative thresholds selected by the
       previous decision.
     - ``mon_eye``, ``mon_eye_p128``, ``top_mon_eye_ll_p8``
   * - At P = 8 a 16-slot sub-block or 32 sub-ADCs do not fit, and a shallower
       prefix tree would change N.
     - medium
     - Elaboration checks the configuration, and the pipeline depth does not
       depend on P.
     - ``make lint``, ``top_latency_*_p8``, ``top_latency_ll_p4``,
       ``make formal-latency``

Second reading of the plan
--------------------------

.. list-table::
   :header-rows: 1
   :widths: 30 8 32 30

   * - Failing case
     - Severity
     - Fix
     - Covering test or run
   * - At 200 ppm the 12-word loop delay turns the beat by about 111 degrees,
       so the integral path is pushed the wrong way and a stable proportional
       gain cannot follow.
     - high
     - A frequency search on a 50 ppm grid with a bounded dwell and a
       slicer-error lock test, the integral path off until it locks.
     - ``top_cdr_acquire_*`` (slow)
   * - A transmitter that is off at power-up lets the acquisition timer
       expire, and every later attempt fails at once.
     - high
     - Failure is held whatever loss of signal does and left by a restart or a
       new signal detect, which clear the timer. Expiry wins over loss of
       signal.
     - ``seq_unit``, ``top_seq_late_transmitter_ll_p8``
   * - 2,000 words of one level halve the amplitude, the VGA code rises about
       15 steps and the outer levels clip when data returns, and loss of
       signal falls on a good link.
     - medium
     - In data mode the gain loop and the sub-ADC loops hold on low-density
       words, and loss of signal needs more than 2,048 low words.
     - ``agc_unit``, ``top_seq_one_level_inner_ll_p8``,
       ``top_seq_one_level_outer_ll_p8``
   * - A slip delay line built for a front-end delay of 3 words flags every
       slip two words late behind a front end of 1 word.
     - high
     - The exact front-end delay (0 to 3) is in the configuration, and the
       slip delay is 1 + D + N edges.
     - ``demap_unit``, ``top_cdr_slew_wraps_*``

Start-up additions
------------------

.. list-table::
   :header-rows: 1
   :widths: 30 8 32 30

   * - Failing case
     - Severity
     - Fix
     - Covering test or run
   * - On the flat channel at +200 ppm the search passed its first grid point,
       because a phase drifting through a wide eye gives few slicer errors
       (SER 7.3e-3 in data mode).
     - high
     - The search surveys the whole grid, walks back to the best point and
       locks only after a dwell there comes close to the survey's best count.
     - ``cdr_unit``, ``top_cdr_search_grid_*`` and
       ``top_seq_acquire_*_flat_*`` (slow)
   * - On the 30 dB channel before the FFE has opened the eye, every grid
       point fails a fixed lock limit and the search never ends.
     - high
     - While the start-up aid will follow, every survey goes on to its best
       point, and the sequencer returns to the search once after the aid.
     - ``seq_unit``. The 30 dB start-ups ``top_seq_acquire_*_loss30_*`` and
       ``top_adapt_cold_*_loss30`` (slow) still fail (known issue)
   * - A fixed phase dwell entered the FFE step with the loop still moving.
     - medium
     - A phase-lock indication ends the phase step, and its timeout returns to
       the search.
     - ``cdr_unit``, ``seq_unit``, ``top_seq_phase_retry_ll_p8``
   * - A decision-directed cold start on the 22 dB channel collapses the inner
       levels.
     - high
     - A start-up mode with a reduced-constellation tap error, the levels moved
       as one scale and the target held.
     - ``adapt_unit_converge_loss22``, ``adapt_unit_converge_loss22_sequencer``.
       ``adapt_unit_converge_loss30`` still fails (known issue)
   * - The first start-up mode lost symbols on an open eye (bursts up to
       SER 0.09), because the level scale followed the sample's sign alone.
     - medium
     - The level scale follows the decision-directed error.
     - ``adapt_unit_converge_p128_aid_open``,
       ``adapt_unit_converge_loss12_aid_open``
   * - Every group reported settled on its first window, so data mode could
       start at SER 0.5.
     - high
     - A group settles after a run of good windows with few large errors and
       evenly spread levels.
     - ``adapt_unit_converge_loss22_plain_settle``
   * - On a lossy line with a high crest factor the VGA code steps up, clips,
       steps down and repeats.
     - medium
     - A window over the clip limit blocks steps up until eight clean windows
       in a row.
     - ``agc_unit``, ``top_seq_agc_settle_*`` (slow),
       ``top_seq_agc_overshoot_ll_p8``

Unattended start-up
-------------------

.. list-table::
   :header-rows: 1
   :widths: 30 8 32 30

   * - Failing case
     - Severity
     - Fix
     - Covering test or run
   * - With only the enable written, the frozen reset of the freeze bits ended
       every adaptation step at once and the gain loop never ran.
     - high
     - The freeze bits reset to running and the gain loop resets enabled. A
       disabled sequencer holds every group and the gain loop unless
       ``seq.CTRL.ADAPT_MANUAL`` is set.
     - ``top_seq_enable_only_ll_p8``, ``top_adapt_trace_*_p8_held``,
       ``seq_unit``, ``make formal-seq_progress``
   * - An unattended lane tracked with the clock-recovery gain of the reset
       levels.
     - medium
     - The sequencer drives the gain trim from the learned level spacing.
     - ``seq_unit``, ``make formal-seq_progress``
   * - The clip hold walked the VGA code down one chance window at a time on
       the 12 dB line.
     - medium
     - The code steps down only once the clip excess summed over windows
       passes twice the limit.
     - ``top_adapt_converge_lr_loss12``, ``agc_unit``,
       ``top_seq_agc_settle_*_loss22`` (slow)
   * - With a 45 GHz limit the proportional loop has a false null half a UI
       from the eye centre, and the approach's dwell rested there.
     - high
     - A failed dwell on the best point kicks the phase by half a UI and dwells
       once more. A second failure restarts the survey.
     - ``cdr_unit``, ``top_seq_acquire_*_flat_bw45_*`` (slow)
   * - With the target held at 0 the FFE tried to equalize the whole channel
       and the 22 dB cold start timed out.
     - high
     - The target runs with the taps and levels from the FFE step on.
     - ``top_adapt_cold_lr_loss12`` (slow). ``top_adapt_cold_ll_loss22`` and
       ``top_adapt_cold_lr_loss22`` fail (known issue)
   * - On the flat channel the start-up aid followed an open-eye search and
       the frequency ran to a clamp.
     - high
     - When the first search's best count is within the lock limit, the aid
       and the second search are skipped.
     - ``seq_unit``. ``top_seq_enable_only_*_flat_*`` (slow) reach data mode
       but miss on SER (known issue)

Start-up revision
-----------------

Part of the fixes below is in the RTL (the gain loop's data-mode rule and
thresholds formed from the learned levels). The rest is worked out in the
floating-point start-up model (Start-up scheme) and not yet built. The last column gives the tests and runs
that cover each case, and a test that still fails is a known failure.

.. list-table::
   :header-rows: 1
   :widths: 30 8 32 30

   * - Failing case
     - Severity
     - Fix
     - Covering test or run
   * - On the closed 30 dB eye at +200 ppm every word fails a slicer-failure
       gate, so an integral path gated by it stays at zero and the frequency
       step times out.
     - high
     - The gate applies only from phase lock on. The acquisition frequency
       comes from a mechanism that the floating-point start-up model shows to
       work on the closed eye.
     - ``top_seq_enable_only_*_loss22_*`` and ``top_seq_enable_only_*_loss30_*``
       (slow), ``top_seq_enable_only_ll_p8_loss12_p200``,
       ``top_seq_enable_only_lr_p8_loss22_p200`` and the re-acquisitions of
       ``top_lane_relock_*``, all known failures
   * - A frequency criterion of 5 ppm still lets the clock recovery and the FFE
       walk together. After one UI the main cursor has moved by a tap while
       only a wrap was flagged.
     - high
     - The pinned quantity shows no mean drift, the main cursor stays on its
       tap, and the mean frequency stays within 1 ppm of the line.
     - ``top_lane_long_run_ll_loss12`` and ``top_lane_long_run_lr_loss12``
       (slow), and the long runs of ``make startup-model``
   * - The detector gain on the reset coefficients is about a quarter at 30 dB
       of that on the flat channel, while one gain setting keeps its phase
       margin over about 2:1 at 12.5 words of effective delay.
     - medium
     - The acquisition gain comes from a measured detector gain, or from a
       start shown to keep the spread within the margin. The tracking gains
       are fixed.
     - ``make startup-model`` measures the acquisition detector gain (3,081,
       4,623 and 5,299 at 12, 22 and 30 dB, 2,881 on the flat line with a
       45 GHz limit). No RTL test yet.
   * - With the FFE group frozen the main cursor no longer regulates the scale
       while the levels' common scale is pinned, so a lane 10% off nominal
       gain keeps its outer thresholds about 1.6 dB off. A VGA step in data
       mode is a 6% step of the scale.
     - high
     - The main cursor joins a gain group with its own freeze, so the scale
       has one owner in every mode. In data mode the VGA steps only on a
       clip-rate alarm.
     - ``top_lane_frozen_scale_lr_p8_loss12``,
       ``top_lane_frozen_scale_ll_p8_loss12``,
       ``top_lane_vga_step_lr_p8_loss12``, ``top_lane_vga_step_ll_p8_loss12``
       and ``top_seq_agc_data_mode_ll_p8``
   * - Slicer thresholds fixed at design values contradict adaptive thresholds
       that track compression. A 5 LSB offset or 10% outer compression costs
       1.4 to 1.7 dB.
     - medium
     - Decision thresholds, speculative thresholds and MLSE references are all
       formed from the learned levels and a. Only the lock bounds, failure
       margins, detector gain and step sizes are design constants.
     - ``top_lane_levels_offset_lr_p8_loss12``,
       ``top_lane_levels_ll_p8_loss12``, ``top_lane_levels_lr_p8_loss12`` and
       ``top_lane_levels_compression_lr_p8_loss12``, the last two known
       failures
