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
       target. The first pre-cursor tap was held like the main cursor. Both
       now adapt in the gain group, the first pre-cursor tied to the chosen
       preset's ratio.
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
       at 3 words, a gain trim (now fixed at 12 for the design spacing of 24),
       an integral zero near 2.4 MHz and a direct term.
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
       Since replaced by the preset scan. The aid and the second search are
       removed, and a survey over the lock limit starts another survey.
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
       Since replaced by fixed gains for the spacing of 24, which the gain
       group holds. The sequencer no longer drives the trim.
     - ``seq_unit``, ``make formal-seq_progress``
   * - The clip hold walked the VGA code down one chance window at a time on
       the 12 dB line.
     - medium
     - The code steps down only once the clip excess summed over windows
       passes twice the limit.
     - ``top_adapt_converge_lr_loss12``, ``agc_unit``,
       ``top_seq_agc_settle_*_loss22`` (slow)
   * - A window decided in a manual data mode before the enable read settled,
       because only the clip alarm steps there, so the gain step ended on its
       first edge and the VGA climbed during the preset scan.
     - high
     - The settled flag clears while the gain loop does not run.
     - ``agc_unit``, model test ``test_agc_model.py``
   * - After the gain step the gain loop kept its full rule until data mode,
       so on the 22 dB lines the VGA code stepped between 7 and 8 through the
       preset scan and the frequency search. The scale moved under the scan
       and the search, and neither build acquired within the 28,000-word
       limit.
     - high
     - The sequencer drives the gain loop's data-mode rule from the preset
       step to data mode (``agc_hold``), so after the gain step the VGA code
       steps only down, as the start-up note holds it. A
       disabled sequencer passes the software data mode. The update hold
       stays with data mode.
     - ``seq_unit``, model test ``test_seq_model.py``,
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
     - The target runs with the taps and levels from the FFE step on. Every
       group now runs from ``ADAPT`` on, and a preset load sets the target.
     - ``top_adapt_cold_lr_loss12`` (slow). ``top_adapt_cold_ll_loss22`` and
       ``top_adapt_cold_lr_loss22`` fail (known issue)
   * - On the flat channel the start-up aid followed an open-eye search and
       the frequency ran to a clamp.
     - high
     - When the first search's best count is within the lock limit, the aid
       and the second search are skipped. Since removed with the aid.
     - ``seq_unit``. ``top_seq_enable_only_*_flat_*`` (slow) reach data mode
       but miss on SER (known issue)

Start-up revision
-----------------

The fixes below were worked out in the floating-point start-up model
(Start-up scheme), and the Fix column says whether each is built in the RTL.
The last column gives the tests and runs that cover each case, and a test
that still fails is a known failure.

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
       work on the closed eye. Built. The sequencer sets the trust gate in
       ``ADAPT`` and ``DATA`` only, and the frequency search runs on the
       preset chosen by the scan.
     - ``top_startup_closed_eye_*`` (slow, the low-latency 30 dB lines
       known failures), ``top_startup_enable_only_*`` (slow matrix),
       ``top_seq_enable_only_*_loss22_*`` and ``top_seq_enable_only_*_loss30_*``
       (slow), ``top_seq_enable_only_ll_p8_loss12_p200``,
       ``top_startup_enable_only_lr_p8_loss12``, and the known failures
       ``top_seq_enable_only_lr_p8_loss22_p200`` and ``top_lane_relock_*``
       (slow)
   * - A frequency criterion of 5 ppm still lets the clock recovery and the FFE
       walk together. After one UI the main cursor has moved by a tap while
       only a wrap was flagged.
     - high
     - The pinned quantity shows no mean drift, the main cursor stays on its
       tap, and the mean frequency stays within 1 ppm of the line. Built as
       the tie of the first pre-cursor to the main cursor at the preset's
       ratio (engine notes, Phase tie). The three figures are the pass
       criteria of the covering runs.
     - ``top_startup_long_run_lr_loss22`` and ``top_startup_long_run_ll_loss22``
       (slow, 200,000 words of data mode with every group running),
       ``top_lane_long_run_ll_loss12`` and ``top_lane_long_run_lr_loss12``
       (slow), and the long runs of ``make startup-model``
   * - The detector gain on the reset coefficients is about a quarter at 30 dB
       of that on the flat channel, while one gain setting keeps its phase
       margin over about 2:1 at 12.5 words of effective delay.
     - medium
     - The acquisition gain comes from a measured detector gain, or from a
       start shown to keep the spread within the margin. The tracking gains
       are fixed. The fixed gains are built (trim 12, kp 0, ki 5 and lead 2 at
       reset, not driven by the sequencer). No measured acquisition gain is
       built. The fast and slow settings reset equal, so the acquisition
       runs on the tracking gains.
     - ``make startup-model`` measures the acquisition detector gain (3,081,
       4,623 and 5,299 at 12, 22 and 30 dB, 2,881 on the flat line with a
       45 GHz limit, all at the earlier spacing of 32).
       ``top_startup_loop_gain_*`` (slow) measure the loop gain on the flat
       line with the 45 GHz limit and at 30 dB with the same registers, all
       four known failures because the measurement does not resolve it.
   * - With the FFE group frozen the main cursor no longer regulates the scale
       while the levels' common scale is pinned, so a lane 10% off nominal
       gain keeps its outer thresholds about 1.6 dB off. A VGA step in data
       mode is a 6% step of the scale.
     - high
     - The main cursor joins a gain group with its own freeze, so the scale
       has one owner in every mode. In data mode the VGA steps only on a
       clip-rate alarm. Built (``adapt.CTRL.FREEZE_GAIN``, and in data mode
       a step down only when a window's clip count exceeds four times the
       clip limit).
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
       margins, detector gain and step sizes are design constants. Built.
     - ``top_lane_levels_offset_lr_p8_loss12``,
       ``top_lane_levels_ll_p8_loss12``, ``top_lane_levels_lr_p8_loss12`` and
       ``top_lane_levels_compression_lr_p8_loss12``, the last two known
       failures

Before it was built, the start-up scheme was worked through with each line at
+200 ppm, loss of signal in the adaptation step, a swap on the relock word, a
target near 1 and a run of one level in every step. The rows below are the
cases that fail or are at risk on the scheme as the note then stated it, and
the Fix column says whether each fix is now built. The start-up model was not
rerun for them. Every figure in the rows that depends on the scale is of the
earlier spacing D = 32 and was not redone at 24. Figures marked as estimates come from a Gaussian
residual at the decision point or from a loss model of the lines (skin and
dielectric loss fitted to the loss at Nyquist, whose MMSE taps at 12, 22 and
30 dB come within a few LSB of presets 1 to 3).

.. list-table::
   :header-rows: 1
   :widths: 30 8 32 30

   * - Failing case
     - Severity
     - Fix
     - Covering test or run
   * - The note does not say which levels the preset scan and the search use.
       With the reset levels (-96, -32, 32 and 96) and samples at +-16 and
       +-48, every slot fails the D/4 bound by 16 LSB, all four presets score
       128 and preset 0 wins the tie, so a 22 or 30 dB line never locks.
     - high
     - Every preset load also loads the grid levels. Built. ``nrx_levels``
       takes -36, -12, 12 and 36 (D = 24) on every load, over both other
       writers.
     - ``seq_unit`` (preset loads), ``levels_unit`` (grid levels on a load),
       ``top_seq_enable_only_*_loss22_*`` and
       ``top_seq_enable_only_*_loss30_*`` (slow)
   * - The note fixes the loop gains and the failure bound, but the unit notes
       still drive the trim from the spacing and the lock error at 3/8 of it,
       and reset the shifts to kp 2 and ki 7. At a spacing of 32 that gives a
       proportional gain of 7.4e-6 instead of 1.47e-5 (0.42 to 0.77 of the
       design gain across the lines) and a lock error of 12 instead of 8.
     - medium
     - The scheme gives the trim, the lock error and the reset shifts it
       needs, and the sequencer notes drop the spacing rules. Built with the
       values of D = 24: trim 12 with kp 0, ki 5 and lead 2, and lock error
       6, all register resets. The sequencer does not drive the trim (clock
       recovery notes, Loop gains). Trim 15 with kp 1 and ki 6 and lock
       error 8 were the values for D = 32.
     - ``seq_unit``, ``cdr_unit``, ``top_cdr_jitter_*_1mhz`` (slow)
   * - A preset scores from its fifth word, but a new bank reaches a word's
       failure count 7 edges later (bank at edge 3, count at edge 10), plus the
       sequencer's command. On a relock the first counts of preset 0 come from
       the adapted data-mode bank, which fails almost no slot when the signal
       returns near the old phase, and preset 0 then ties the right preset at
       0 and wins. On a first start the last words of each preset count for
       the next one.
     - high
     - Score a word only when the bank that equalized it holds the preset (a
       tag carried from edge 3 to edge 10), or skip at least 8 words. At
       +200 ppm the 56 words left still sweep 76 steps, more than a UI. Built
       as the skip. Counting from the first word on the preset's bank, the
       first 8 words of each preset are not scored (sequencer notes, Preset
       scan). The tag is not built.
     - ``seq_unit`` (skipped words),
       ``top_lane_relock_lr_loss22_p200`` (slow)
   * - Loss of signal in the adaptation step or in data mode on a lossy line.
       With a above 0 the silent input is decided 1, 2, 1, 2, so no word is
       low-density, and at 22 dB its slicer error of 7 LSB even passes the
       failure bound. For the 2,049 words that signal detect takes to fall the
       target climbs toward 7/8 and the inner levels move in by 8 to 11 LSB.
       The presets reload the taps and a but not the levels. Already with the
       inner levels at +-10 the right preset fails 10 (12 dB) to 21 (30 dB)
       slots a word (estimate), so the search never locks after the signal
       returns.
     - high
     - Hold every adaptation group, the first pre-cursor tie, the sub-ADC
       loops and the integral path on words whose magnitude sum is below the
       loss level, in every state from the gain step on, and load the levels
       with every preset. The level load is built. The hold on words below
       the loss level is not built. The engine and the clock recovery's
       detector skip only low-density words, and the sub-ADC loops hold on
       them only in data mode.
     - ``top_seq_loss_in_adapt_lr_loss22_p200`` (slow, to be written),
       ``top_lane_relock_lr_loss22_p200`` (slow)
   * - 2,000 words of one level over the 256-word preset scan. Every preset
       then sees a constant sample and scores 0 or 128. On the loss model a run
       of +3 clips the ADC and only preset 1 comes within the bound, and a run
       of +1 fits presets 1 to 3 and the tie takes preset 1. The 22 and 30 dB
       lines then search with preset 1, which fails 56 and 60 slots a word at
       its best phase, and no step returns to the scan.
     - high
     - Score only words above the density floor and extend a preset's hold
       until it has 56 scored words. A second survey over the lock limit
       returns to the scan. Partly built. Words below the density floor are
       not scored (below P = 32 no window that holds one), and a preset
       without a scored word or window scores 255. The hold is
       not extended (every preset keeps 64 words), and no step returns to the
       scan. A survey over the lock limit starts another survey until the
       ``FREQ`` timeout fails the step.
     - ``top_seq_one_level_scan_lr_loss22_p200`` (slow),
       ``top_seq_one_level_scan_lr_p8_loss22``
   * - During the gain step a run of the outer level on the flat line takes the
       VGA code down 14 codes (3.5 dB), one code every two windows. The step
       can then end on four unchanged windows about 2,000 words after the run
       starts. The presets and the search see outer samples at 32 against
       levels at 48, and after the gain step nothing raises the code.
     - medium
     - The gain step leaves low-density words out of its windows, as data mode
       does. Not built. The update hold covers data mode only (sequencer
       notes, What each state drives).
     - ``top_seq_one_level_gain_outer_ll_p8``
   * - The false-null escape moves the code by +4 steps a word for 8 words.
       At +200 ppm, with the frequency left out as in the search kick, that is
       0.30 UI against the line instead of half a UI, and with the frequency
       added the code steps 5.64 a word, over the limit of 4. The preset turn
       of +3 a word meets the same limit on a relock, where f still holds up
       to 2.46 steps a word.
     - high
     - Kick by 1 step plus f for 32 words, as the clock recovery's tracking
       kick does (half a UI against the line at any frequency, at most 3.46
       steps a word). The preset turn adds no frequency. Built. The tracking
       kick is the escape, and the sweep adds no frequency and holds f (clock
       recovery notes, Loop filter and Phase lock).
     - ``make formal-cdr_step``, ``cdr_unit``,
       ``top_cdr_false_null_lr_loss22_p200`` (slow)
   * - At the SNR where the MLSE gives BER 1e-4 the residual is about 4.7, 5.1
       and 5.4 LSB at 12, 22 and 30 dB (estimate), so 11, 15 and 18 slots a
       word fail the D/4 bound without a decision error. The escape then kicks
       a locked 30 dB lane every window, and the trust gate drops 80 to 99% of
       the words, most of all those farthest off the centre, where the 1 MHz
       jitter tracking needs the integral path. A noise burst of 65 words with
       half the slots failing also kicks a locked lane.
     - high
     - The escape and the gate count slots beyond D/2 (0.4 a word at 5.4 LSB),
       and the escape kicks only after two windows in a row over its bound
       with the movement test passed. Not built. The escape and the gate
       count slots beyond the lock error (6, D/4), and the escape kicks on a
       window over its bound that passes the movement test after a passed
       window (clock recovery notes, Phase lock).
     - ``top_cdr_jitter_*_1mhz`` (slow) with the gate, ``top_lr_ber_loss30``
       (slow), ``top_lane_noise_burst_lr_loss22`` (slow)
   * - The settle rule's 2 failures a word needs a residual of at most 3.3 LSB,
       3.0 dB (12 dB) to 4.3 dB (30 dB) above the SNR of BER 1e-4 (estimate). A
       lane on a line with less margin than that never settles and fails after
       24,576 words.
     - medium
     - The settle rule counts slots beyond D/2, with a bound set from the
       target BER. Not built. The settle rule counts errors beyond a quarter
       of the inner spacing, at most 1/64 of the updates at reset (engine
       notes, Settle status).
     - ``top_seq_enable_only_lr_loss30_low_snr`` (slow)
   * - The MLSE errors of the 22 and 30 dB lines (7e-5 and 5e-4 in the long
       runs). The gain step allows 16 clipped samples in 8,192, and the note
       reports about 1 in 1,000 on these lines. A main cursor of 1.15 (22 dB)
       and 1.76 (30 dB) turns an overshoot of 14 or 9 LSB into an error beyond
       D/2, and a Gaussian tail at that clip rate predicts about 3e-4 and 4e-4
       errors.
     - high
     - Confirm with a long run with the ADC range widened. If clipping is the
       cause, hold the clip rate near 1e-5 (2.6 dB less signal) and lower D
       to 24, so that the 30 dB main cursor stays near 460, below 511. Built
       in another form. D is 24 and the gain loop's target is 28, at which
       the model clips no sample on the lossy lines. The model's runs with
       and without clipping are in the start-up note (Start-up scheme, ADC
       range).
     - long runs of ``make startup-model`` with the ADC range widened (to be
       written), ``top_lr_ber_loss22``, ``top_lr_ber_loss30`` (slow)
   * - In data mode the VGA steps only down, on the clip alarm. Each step
       raises the 30 dB main cursor by about 13 LSB, and its 54 LSB of room
       below 511 holds four steps. A low-frequency pattern that raises the
       alarm five times saturates the main cursor, and nothing raises the VGA
       code afterwards.
     - medium
     - In data mode the VGA steps up one code while the main cursor is within
       one VGA step of 511 and no window is over the clip limit. Not built.
       In data mode the VGA code never steps up.
     - ``top_lane_clip_alarm_lr_loss30`` (slow)
   * - The gain group and the tie adapt taps 3 and 2, but the FFE ignores
       engine writes to taps pre and pre-1 and ``make formal-ffe_no_mix``
       asserts the engine never names them. The note also gives no path for a
       preset into the banks, the target and the levels, and the interface
       still rests the outcome of a swap on the relock word on the sequencer
       never touching the banks.
     - medium
     - The engine's burst writes all T taps. A preset load is a third bank
       request that loads both banks, the target and the levels at one edge
       with every group frozen, and the interface (Requests that meet) gives
       its order against an APB or engine swap. Built. The FFE takes engine
       writes of every tap, a burst writes all T taps while both tap groups
       run, and the engine harness of ``make formal-ffe_no_mix`` asserts
       ownership and a tap below T for every engine write.
     - ``ffe_unit``, ``make formal-ffe_no_mix``, ``top_seq_swap_at_relock_*``,
       ``top_seq_swap_at_preset_lr_p8``
   * - The 45 GHz flat line slips 913 times in 95,139 words of the long run.
       Preset 0 ties the first pre-cursor to 0, which holds no phase on a
       nearly flat line, and the phase and the target walk together.
     - high
     - On preset 0 the target is held at 0 (a two-pole 45 GHz model puts the
       best a at 0.03) and the first post-cursor is tied to the first
       pre-cursor, which leaves the detector its null at the symmetric phase.
       Built in changed form. On preset 0 the target is held at the preset's
       -5/128, the target of the 45 GHz line, and the first post-cursor is
       tied to the main cursor at ratio 0 (engine notes, Preset 0). The model
       runs behind the change are in the start-up note (Start-up scheme,
       Phase reference).
     - long runs of ``make startup-model``, ``top_lane_long_run_lr_flat_bw45``
       (slow)
   * - The step bounds of the scheme add up to 23,168 words to phase lock (256
       detect, 8,192 gain, 256 presets, 10,368 for a search at -300 ppm with a
       retry, 4,096 phase), beyond the 20,000-word acquisition bound.
     - medium
     - Bound the gain step at 4,096 words, with the VGA reset code near its
       settled range, which gives 19,072 words. Not built. The gain step's
       timeout resets to 8,192 words and the VGA code to 0.
     - ``make formal-seq_progress``, ``top_seq_acquire_*`` (slow)

Review of the built design
--------------------------

These cases were worked through the RTL and its notes after the start-up
revision was built. Each fix is built, and each covering test failed on the
RTL before it.

.. list-table::
   :header-rows: 1
   :widths: 30 8 32 30

   * - Failing case
     - Severity
     - Fix
     - Covering test or run
   * - The frequency search's retry kick moves the code 32 steps in 8 words
       with the frequency left out, so against a line at +200 ppm it moves
       the sampling instant 0.70 UI and at -200 ppm 0.30 UI. From the false
       null the retry dwell then fails, and a start on a raised-cosine line
       with a small echo at +200 ppm never leaves ``FREQ``.
     - high
     - The retry kick moves the code one step plus the frequency a word for
       32 words, as the tracking kick does, which is half a UI against the
       line at any frequency and at most 3.46 steps a word (clock recovery
       notes, Frequency search).
     - ``cdr_retry_kick_*``, ``top_cdr_retry_kick_*_p8_*``,
       ``make formal-cdr_step``, ``top_cdr_retry_kick_*`` and
       ``top_cdr_false_null_acquire_*`` (slow)
   * - On the 12 dB line with designed coefficients the code rests at the
       wrap, and the direct term dithers it across 63 and 0. At the
       jitter-free pre-FEC BER of 1e-4, 0.1 UI pp of jitter at 20 MHz raised
       the wraps from 452 to 2,090 (LL) and from 92 to 1,700 (LR), each with
       its error burst, so the BER ratio was 2.15 and 2.71 against 2.
     - high
     - While the frequency is under 10 ppm, a code beside the wrap holds at
       its side until the loop's code is a whole step over it, and the code
       moves by at most 4 steps toward the loop's code, with the difference
       kept in the held term (architecture, Clock recovery and slips).
     - ``top_cdr_jitter_*_20mhz_prefec`` (slow), ``cdr_unit*``,
       ``make formal-cdr_step``
   * - With ``adapt.INTERVAL.BANK`` below the burst length, a burst cut by a
       freeze meets the shorter interval of the groups left live at the cut
       edge. No burst starts there, but the bank timer clears, so the next
       burst and its swap come up to three edges late and the swap count
       misses a swap.
     - medium
     - The timer clears only on an edge at which a burst really starts
       (engine notes, Bank writes and swap).
     - ``adapt_unit_cut_timer``, ``adapt_unit_cut_timer_ll``,
       ``top_adapt_bank_cut_*_p8``
   * - A flat line whose mean magnitude at VGA code 0 is 38 LSB (or 24 LSB,
       raised to 28 by the gain loop) keeps preset 0, whose main cursor was
       scaled for 56 to 64 LSB. The levels sit near 7 and 21 against the grid
       references 12 and 36, no survey comes under the lock limit and the
       lane fails in ``FREQ`` on every seed.
     - high
     - Every preset load scales the main cursor by the preset's design
       amplitude over the gain loop's window mean, through a reciprocal
       table and one multiply (Start-up scheme, Preset scale).
     - ``top_startup_enable_only_lr_p8_flat_bw45_19lsb``,
       ``top_startup_enable_only_*_flat_bw45_19lsb_*`` and ``_12lsb_*``
       (slow), start-up model lines of both amplitudes
   * - After a VGA overshoot of 18 codes in data mode the clip alarm brings
       the code down only to its own level, about 15 codes above the
       settled code, and the lane decides symbols at SER 0.34 there while it
       stays in data mode.
     - high
     - In data mode the gain loop also steps the code down on a window above
       the amplitude band, and still never up (gain loop notes).
     - ``top_seq_agc_settle_*_loss22`` (slow), ``agc_unit``
   * - On the flat line with the 45 GHz limit at a unit symbol of 12 LSB,
       signal detect never rises at +-200 ppm, nor at any offset at P = 8,
       and the 22 dB line at P = 8 never raises it either. Every word below
       the detect level restarts the count, and with the sampling phase
       moving through the UI before the clock recovery runs, or with words of
       8 samples, the count never reaches the detect time of 256.
     - high
     - A word between the loss and the detect level holds the count, and only
       a word below the loss level restarts it (gain loop notes, Signal
       detect).
     - ``agc_unit``, ``make test-model``,
       ``top_seq_enable_only_lr_p8_loss22_p200``,
       ``top_startup_enable_only_*_flat_bw45_12lsb_*`` (slow), start-up
       model lines of the 12 LSB line
   * - After a datapath reset with a short detect time, a line that settles
       on the gain loop's first window ends the gain step before the scaled
       main cursors hold that window's mean, so preset 0 is scored and loaded
       with the table's main cursor. On the low-latency flat-line cold start
       the scan then chooses preset 1 and the lane fails in ``FREQ``.
     - high
     - The gain step ends on the settled flag only after four edges in a row
       have sampled a window mean (sequencer notes, Preset scale).
     - ``seq_unit``, ``top_adapt_cold_ll_p8_flat``,
       ``top_adapt_cold_ll_flat`` (slow)
   * - On the low-latency 12 and 30 dB lines at 0 ppm the search's pass ran
       0, +s to +ns, then -s to -ns, so every survey entered +0 from -300 ppm
       at a phase unrelated to the line. At the line's own point the loop
       rested in the detector's flat region for whole dwells, no survey came
       within the lock limit, and the lane failed in ``FREQ``.
     - high
     - The negative half is walked upward (0, +s to +ns, -ns to -s), so every
       point but -ns is entered from a neighbour and +0 from -s (clock
       recovery notes, Frequency search).
     - ``cdr_unit``, ``cdr_retry_kick_*``,
       ``top_startup_enable_only_ll_loss12_0_*``,
       ``top_startup_enable_only_ll_loss30_0_*`` (slow)
   * - At P = 8 the detector sums 8 slots, so the reset gains give a
       sixteenth of the design's proportional gain with the design's ratio of
       integral to proportional, and the loop is four times less damped. The
       search hands over 100 to 150 ppm off a flat line at 0 ppm, and the
       mean frequency over the hold misses its bound of 1 ppm.
     - medium
     - Below P = 128 the proportional shift is lowered by
       floor(log2(128 / P) / 2), 2 at P = 8 and P = 4, which restores the
       design's damping (clock recovery notes, Small words).
     - ``make cdr-damping``,
       ``top_startup_enable_only_*_p8_flat_bw45*`` (slow),
       ``top_lane_levels_ll_p8_loss12``
   * - From ``ADAPT`` on, a frequency that the trust gate holds off the line
       has no way out. On the low-latency 22 dB line at +200 ppm from 0.75 UI
       a tracking kick left the frequency 2.5 ppm off; the proportional path
       carried the offset as a static phase lean that kept some 57 of 128
       slots failing in every word, so the gate held every word, every window
       failed the lock test on movement, the tracking kick waited for a
       passing window, and the lane failed at the ``ADAPT`` timeout.
     - high
     - A window that fails the movement test while the gate was over its
       limit on every edge is stuck, and two stuck windows in a row leaning
       the same way release the gate until the next window test (clock
       recovery notes, Phase lock). A single stuck window releases nothing,
       because after a kick its lean is the phase settling.
     - ``cdr_unit`` (released words counted), ``make formal-cdr_step``,
       ``top_startup_enable_only_ll_loss22_p200_ph12`` (slow),
       ``top_lane_trust_trap_*``, ``make trust-trap`` (floating-point
       model)

One case found in the built design has no fix yet. It is listed in the
known issues.

.. list-table::
   :header-rows: 1
   :widths: 30 8 32 30

   * - Failing case
     - Severity
     - Fix or reason for none
     - Test or run
   * - During the gear of ``ADAPT`` the FFE group's accumulators reach the
       bank only every 256 edges (``adapt.INTERVAL.BANK`` at reset) and run
       up to about 21 LSB a tap ahead of the taps in use. Each swap
       overshoots and the next reverses it, a ring of about 43 LSB on the
       summed post-cursor taps with a 512-word period. Each ring raises the
       slicer failures from about 1 to 20 to 50 a word for a few hundred
       words at an unmoved sampling phase, and the tracking kick takes that
       for a false-null rest and kicks a good phase half a UI away.
     - medium
     - None built. A reset of 64 edges keeps the lead near 5 LSB and removes
       the ring and the kicks on the low-latency 22 dB line at +200 ppm, but
       ``top_lane_levels_ll_p8_loss12`` then makes one symbol error away
       from slips, and that margin was not traced.
     - per-word probes of ``top_startup_enable_only_ll_loss22_p200_ph12``
       (not kept), ``top_lane_levels_ll_p8_loss12``
