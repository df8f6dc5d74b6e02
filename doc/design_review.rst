Design review
=============

The plan was reviewed before design work by reviewers who had no part in it.
They worked concrete cases through it and reported only faults they could
show. A later reading of the plan and the requirements added the cases in the
second table. Each row gives the failing case, its severity, the fix taken
into the architecture and the test or run that covers it. Tests marked slow
are in the long-run list and the others run in CI.

Plan review
-----------

.. list-table::
   :header-rows: 1
   :widths: 28 8 32 32

   * - Failing case
     - Severity
     - Fix
     - Covering test or run
   * - A plain Mueller-Muller detector averages a.E[L^2] per slot at the
       trained phase (about +327,000 a word at a = 0.5 with levels of 32 and
       96), so the integral path runs to its clamp and a adapts towards 0.
     - high
     - The detector uses the target values r(k) = L(d(k)) + a.L(d(k-1)), so it
       rests at the 1+aD target. The first pre-cursor tap is held like the
       main cursor.
     - ``top_cdr_target_ll_unclipped`` and ``top_cdr_target_lr_unclipped``
       (slow) at a = 0.5 pass. The LL run has no error and no wrap in 10,812
       words. In the LR run the code dithers across the wrap at code 0, and
       every error lies within 4 slots of a slip.
   * - At +200 ppm the code moves 1.64 steps a word. Holding the whole loop for
       2,000 one-level words stops the code, the line drifts 51 UI and 51
       symbols are lost with no slip flag.
     - high
     - On low-density words only the detector output is gated. The phase
       accumulator keeps adding the frequency and every wrap is flagged.
     - ``top_cdr_one_level_*``: 2,000 words of one level at +200 and
       +300 ppm, every repeat or drop matched to one slip flag
   * - Signal detect asserts and loss of signal returns before each step
       ends. Relock restarts every timer, so the sequencer reaches neither
       data mode nor failure.
     - high
     - An acquisition timer that a relock does not clear, whose expiry is a
       failure. See also the second table for leaving failure.
     - ``seq_unit``: a signal that relocks every 37 words fails exactly at
       the acquisition limit with one failure event. ``make
       formal-seq_progress`` proves progress within the limit by k-induction
       at depth 12, with loss of signal and every lock free, and the same
       check runs as SVA in every sequencer and top-level test.
       ``top_seq_intermittent_ll_p8`` (3 relocks, then failure at the limit)
       and ``top_seq_expiry_at_loss_ll_p8``.
   * - Two paths tie (levels 32 and 96, a = 0.5, a two-slot event of cost 64
       either way). The tree picks one at its root and a serial Viterbi with
       lower-index ties picks the other.
     - high
     - One tie order (boundary pair, then tree order, lower state first),
       applied by the RTL, the bit-accurate model and the serial reference.
     - ``mlse_unit`` and ``mlse_unit_p8`` against a serial Viterbi with
       register-exchange survivors, with many tied decisions a run. The
       ``mlse_viterbi`` decision tasks are undecided, so the proof does not
       cover this case yet.
   * - A two-symbol event of true margin 2 LSB shows a gap of 34 at the leaf
       deciding the slot, so the slot is not flagged at a threshold of 8.
     - high
     - Forward and backward metrics at every slot from prefix and suffix
       products, and the margin as the best metric with a different symbol
       minus the best metric. LR latency becomes N = 15.
     - ``mlse_unit``: near-tie two-symbol events against margins found by
       exhaustive search of the window, and ``top_latency_lr`` at N = 15
   * - An APB write completing on the edge before the synchronized reset
       releases is lost. A datapath reset returns the code from 37 to 0 in one
       edge. APB writes reach logic held in the datapath reset with no stated
       outcome.
     - high
     - PREADY low until the synchronized reset releases. Codes, banks, levels
       and target on ``rst_ni`` only. Accesses to state held in the datapath
       reset end with PSLVERR. The datapath reset asserts and releases at an
       edge.
     - ``top_resets_*`` (each reset alone in mid-traffic, an access on the
       first edge after each), ``regs_unit`` (PREADY during reset release),
       ``mon_resets``, and the step-limit assertion of ``nrx_cdr`` and
       ``make formal-cdr_step``, which hold through a datapath reset
   * - APB writes a level while the level group runs and the engine
       overwrites it. Software writes a tap with the group frozen and
       unfreezes, and the engine writes its old value back, a 28 LSB step.
     - medium
     - A running group owns its values and APB writes to them end with
       PSLVERR. Unfreezing loads the accumulators from the active values with
       the fractions cleared. Freeze is software OR sequencer, and a step
       whose group software froze ends at once.
     - ``adapt_unit_directed*``: a write refused on each running group, an
       owned strobe that changes nothing, an unfreeze after software moved
       every value by 25 to 40 LSB with no value more than 1 LSB off.
       ``top_adapt_owned_*``: the same on every group at the top, and held
       taps kept. ``top_adapt_swap_same_edge_*``, ``make
       formal-ffe_no_mix`` with the engine as writer, ``regs_unit``,
       ``ffe_unit``, and ``seq_unit`` and ``top_seq_startup_*`` (every
       frozen step lasts one edge). No run of the CI ``top_adapt_*`` lines
       is recorded yet.
   * - A zero-wait APB read of a histogram bin needs the 1R1W RAM's read port
       on the edge the histogram update uses it.
     - medium
     - The APB read takes the port and that word's histogram sample is
       skipped.
     - ``mon_hist``, ``mon_hist_p128`` and ``mon_random*``: every bin read
       under traffic against the model, skipped samples counted (793 of
       2,330 in ``mon_hist`` seed 1). ``ram_unit`` for the wrapper's
       forwarding, and ``top_mon_histogram_*`` at the top.
   * - With the loop at 10 edges plus the external delay, a loop with 45
       degrees of margin crosses near 4 MHz and leaves about 0.13 UI pp of the
       1 MHz jitter untracked.
     - medium
     - Proportional and integral paths merged into the accumulator edge, the
       external delay bounded at 3 words. The first gains missed, because the
       detector gain on the 12 dB channel was 0.42 of the model's and its
       range shrinks under decision errors. The loop now has a gain trim set
       from the level spacing, an integral zero near 2.4 MHz and a direct
       term that is not integrated, with the delay unchanged.
     - ``top_cdr_jitter_*_1mhz`` (slow) pass with BER ratios of 1.33 (LL)
       and 1.16 (LR) against 2, and the 20 MHz runs with 1.86 and 1.51.
   * - The target runs need at least 135,000 words at P = 128, well beyond the
       CI aim if each run acquires afresh.
     - medium
     - Acquire once per channel and sweep within the run, stream the waveform
       in blocks, run channels in parallel, measure words per second.
     - ``make model-speed`` gives 860 to 950 words a second (LR) and 1,450
       to 1,600 (LL) for the present lane. No run of ``make sim-speed`` is
       recorded since the new units joined the lane. The long runs are in
       the slow list outside CI.
   * - The 2^14 metric bound needs a fixed metric and y width. A squared
       distance overflows.
     - medium
     - Absolute distance with the branch metric saturated at 255, widths fixed
       in the package, so a 48-slot window stays below 12,240.
     - ``mlse_unit``: saturated inputs reach the bound of 12,240, and the
       metric range assertions of the MLSE stay silent
   * - A reference slicer on the plain thresholds disagrees with the decisions
       on about 37% of noiseless symbols at a = 0.5.
     - medium
     - The reference slicer offsets the speculative thresholds selected by the
       previous decision.
     - ``mon_eye`` and ``mon_eye_p128``: no disagreement at offset 0 at
       a = 0.5, counts rising with the offset. ``top_mon_eye_ll_p8``: 0, 48,
       589 and 965 disagreements at offsets 0, 8, 16 and 24 over 400
       words.
   * - At P = 8 a 16-slot sub-block or 32 sub-ADCs do not fit, and a shallower
       prefix tree would change N.
     - medium
     - Elaboration checks the configuration, and the pipeline depth does not
       depend on P.
     - ``make lint`` on the three proof configurations,
       ``top_latency_*_p8``, ``top_latency_ll_p4`` and ``make
       formal-latency`` at P = 4 and P = 8

Second reading of the plan
--------------------------

.. list-table::
   :header-rows: 1
   :widths: 28 8 32 32

   * - Failing case
     - Severity
     - Fix
     - Covering test or run
   * - The loop starts with the frequency accumulator at 0 and a 200 ppm
       offset. A 12-word loop delay turns the beat by about 111 degrees, so
       the mean detector output pushes the integral path the wrong way, and a
       stable proportional gain cannot follow the drift.
     - high
     - A frequency search in the clock recovery steps the frequency across
       the range on a 50 ppm grid with a bounded dwell and a slicer-error
       lock check, with the integral path off until it locks.
     - ``top_cdr_acquire_*`` (slow): 16 start phases at +200 and -200 ppm
       in both builds, every start locked, worst 3,088 words against
       20,000
   * - The far transmitter is off at power-up and the acquisition timer
       expires. Loss of signal restarts acquisition from failure, the timer is
       still expired, and every later attempt fails at once, so the lane
       stays down until a reset.
     - high
     - Failure is held whatever loss of signal does. It is left only by a
       software restart or a new signal-detect assertion, and that exit
       clears the acquisition timer. Timer expiry wins over loss of signal on
       the same edge.
     - ``seq_unit``: signal off until failure at the limit, failure held for
       500 words, then data mode with no reset or restart, and a signal that
       rises on the failing edge. ``top_seq_late_transmitter_ll_p8``: failure
       exactly at the limit with cause LIMIT in DETECT, and data mode after
       the new signal detect.
   * - A run of 2,000 words of level +1 halves the mean amplitude. The gain
       loop raises the VGA code about 15 times, so the outer levels clip when
       data returns, and a signal-detect threshold above half the amplitude
       raises loss of signal on a good link.
     - medium
     - In data mode the gain loop and the sub-ADC corrections hold on
       low-density words, and loss of signal needs low amplitude for more
       than 2,048 words.
     - ``agc_unit``: 2,000 words of one inner level with the hold give no
       code move and no loss of signal, the same run without the hold moves
       the code, and loss needs exactly the 2,049th low word.
       ``top_seq_one_level_inner_ll_p8`` and ``_outer_ll_p8``: no code or
       correction move and no relock in data mode.
   * - The slip delay line uses the worst-case front-end delay of 3 words. An
       integrator's front end that applies the code after 1 word gets every
       slip flag two words late and the PCS realigns at the wrong boundary.
     - high
     - The exact front-end delay (0 to 3 words) is a field of the
       configuration struct, and the slip delay is 1 + D + N edges.
     - ``demap_unit`` at every delay from 0 to 3, and
       ``top_cdr_slew_wraps_*`` at every delay, each slip on the word the
       delay line gives

Review of the start-up additions
--------------------------------

The frequency survey, the phase-lock indication, the engine's start-up mode,
its settle rule and the gain loop's clip hold changed the start-up part of the
architecture, so they were reviewed in the same way. The cases below were
found on the earlier design, mostly by the start-up runs at the top.

.. list-table::
   :header-rows: 1
   :widths: 28 8 32 32

   * - Failing case
     - Severity
     - Fix
     - Covering test or run
   * - On the flat channel without a bandwidth limit, at +200 ppm, the search
       passed its first grid point (0 ppm), because a phase that drifts
       through a wide open eye gives few slicer errors. The lane reached data
       mode and ran at SER 7.3e-3 to 7.9e-3.
     - high
     - The search surveys the whole grid once, keeps the lowest failure
       count, walks the grid back to that point and locks only after a
       repeated dwell there comes close to the survey's best count.
     - ``cdr_unit`` (best point, tie order, failed survey, failed approach,
       exact lock edge). ``top_cdr_search_grid_*`` and
       ``top_seq_acquire_*_flat_*`` (slow) lock on the line's grid point.
   * - On the 30 dB channel, before the FFE has opened the eye, every grid
       point fails a fixed lock limit, so the search never ends and the lane
       fails at the acquisition limit.
     - high
     - While the engine's start-up aid will follow, the sequencer lets every
       survey go on to its best point, and it returns to the search once at
       the end of the aid, so the frequency is found again on the opened eye.
     - ``seq_unit`` (second pass). At the top the 30 dB start-up still fails
       (``top_seq_acquire_*_loss30_*``, ``top_adapt_cold_*_loss30``, slow,
       known issues).
   * - The phase step was a fixed dwell, so a slow phase acquisition entered
       the FFE step with the loop still moving.
     - medium
     - The clock recovery reports phase lock when the net proportional
       movement of a window of 2^k live words stays below a threshold. The
       phase step ends on it, and its timeout returns to the search.
     - ``cdr_unit`` (lock rising, falling, failing on a gated word),
       ``seq_unit``, ``top_seq_phase_retry_ll_p8``, and the end of the phase
       step in every ``top_seq_acquire_*`` run.
   * - A decision-directed cold start on the 22 dB channel collapses the inner
       levels (-96, -16, 18, 95), because the reset levels are 2.5 times the
       unequalized eye and the outer levels never get a decision.
     - high
     - A start-up mode: the taps take a reduced-constellation error, the four
       levels move together as one scale and the target holds. The sequencer
       runs it at the start of the FFE step.
     - ``adapt_unit_converge_loss22`` and ``_loss22_sequencer`` reach zero
       symbol errors. ``adapt_unit_converge_loss30`` still fails (known
       issue).
   * - The first version of the start-up mode lost symbols on an eye that was
       already open (bursts up to SER 0.09), because the level scale moved
       against the sign of the sample alone.
     - medium
     - The start-up level scale follows the decision-directed error.
     - ``adapt_unit_converge_p128_aid_open`` and
       ``adapt_unit_converge_loss12_aid_open``: 1 to 3 symbol errors in
       1,280,000.
   * - Every group reported settled on its first window, so the sequencer
       could enter data mode at SER 0.5 on a cold start.
     - high
     - A group settles only after a run of good windows, and a window is good
       only with few large slicer errors and evenly spread levels.
     - ``adapt_unit_converge_loss22_plain_settle`` shows the old rule failing
       the check, and the cold-start lines judge the error rate at every rise
       of settled.
   * - On a lossy line with a high crest factor the gain target sits above
       the clipping code, so the VGA code steps up, clips, steps down and
       repeats.
     - medium
     - A window over the clip limit sets a clip hold that blocks steps up
       until eight clean windows in a row.
     - ``agc_unit`` (lossy-line section), ``top_seq_agc_settle_*`` (slow) and
       ``top_seq_agc_overshoot_ll_p8``.

Review of the unattended start-up
---------------------------------

An unattended start-up, from reset with only the sequencer's enable written,
was then worked through on the lane. The cases below were found by the
enable-only runs and the cold starts at the top.

.. list-table::
   :header-rows: 1
   :widths: 28 8 32 32

   * - Failing case
     - Severity
     - Fix
     - Covering test or run
   * - With only the enable written, the software freeze bits (reset to
       frozen) ended every adaptation step at once, and the gain loop (reset
       off, on its manual code) never ran, so a lossy line reached the search
       at VGA code 0 with the reset taps.
     - high
     - The freeze bits reset to running and the gain loop resets enabled on
       its own code. A disabled sequencer holds every group and the gain loop
       unless software sets ``seq.CTRL.ADAPT_MANUAL``, so a lane without the
       sequencer still stays still after reset.
     - ``top_seq_enable_only_ll_p8`` (only the enable written, data mode,
       latency N), ``top_adapt_trace_*_p8_held`` (every freeze bit clear, no
       group or gain step while disabled), ``seq_unit``, and the
       disabled-command checks of ``make formal-seq_progress``, which also
       run as assertions in every sequencer and top-level test.
   * - The clock recovery's gain trim had to be written by software from the
       level spacing, so an unattended lane tracked with the gain of the
       reset levels.
     - medium
     - While it runs, the sequencer drives the trim from a registered level
       spacing through a ladder of constant compares. ``TRIM_MANUAL`` keeps
       the register's trim.
     - ``seq_unit`` (trim against the rounded rule at every spacing), the
       trim check of ``make formal-seq_progress``, ``cdr.EFFECTIVE_TRIM`` in
       every trace.
   * - The first clip hold walked the VGA code down from 3 to 0 on the 12 dB
       line, one chance window over the clip limit at a time, and the engine
       then needed 4,500 words.
     - medium
     - The code steps down on clipping only once the excess over the clip
       limit, summed over windows, passes twice the limit.
     - ``top_adapt_converge_lr_loss12`` (CI) passes again, ``agc_unit``,
       ``top_seq_agc_settle_*_loss22`` (slow).
   * - On the flat channel with a 45 GHz limit the proportional loop has a
       false null about half a UI from the eye centre. The survey's dwell on
       the line's point missed it, the approach's repeated dwell rested
       there and failed 3,111 of 24,576 slots.
     - high
     - A failed repeated dwell kicks the phase by half a UI and dwells on the
       best point once more. A second failure restarts the survey.
     - ``cdr_unit`` (kick and both outcomes), ``top_seq_acquire_*_flat_bw45_*``
       (slow) reach data mode on the line's point in both builds.
   * - With the target held at 0 in the FFE step, the FFE tried to equalize
       the whole channel and the 22 dB cold start timed out in that step.
     - high
     - The target runs with the taps and the levels from the FFE step on.
       The later steps still end on their own settled flags.
     - ``top_adapt_cold_lr_loss12`` (slow) reaches data mode with no symbol
       error. ``top_adapt_cold_ll_loss22`` did too on the tree of this fix,
       but fails on the final tree, and the long-reach 22 dB cold start ends
       with 2 symbol errors (known issues).
   * - On the flat channel the first search already finds an open eye, but
       the start-up aid followed anyway, and the frequency ran to a clamp
       during the aid, so the enable-only flat runs never left the search.
     - high
     - When the first search's best count is within the register's lock
       limit, the lane goes from the phase step to decision-directed
       adaptation with no aid and no second search.
     - ``seq_unit`` (open-eye section). The enable-only flat runs
       (``top_seq_enable_only_*_flat_*``, slow) are given in the verification
       notes.
