Test plan
=========

The cover points below are the cases of the sequencer, the gain loop, the
adaptation engine and the monitor that a test must reach, with the tests that
reach them. Unit tests run against the reference of their testbench, and the
top-level tests are checked against the bit-accurate model. Every case that
the review of the plan found is also in the design review table. Tests marked
slow are in the long-run list.

Sequencer
---------

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Case
     - Tests
   * - unattended start-up to data mode with only the enable written
     - ``top_seq_enable_only_ll_p8``, ``top_seq_enable_only_*`` (slow)
   * - start-up to data mode with programmed coefficients
     - ``seq_unit``, ``top_seq_startup_*``, ``top_seq_acquire_*`` (slow)
   * - a disabled sequencer holds every group and the gain loop unless its
       manual bit is set
     - ``seq_unit``, ``top_adapt_trace_*_p8_held``, ``make
       formal-seq_progress``
   * - the derived gain trim follows the rounded rule at every spacing, and
       the register's trim in trim-manual
     - ``seq_unit``, ``make formal-seq_progress``
   * - progress within the acquisition limit from any input sequence
     - ``make formal-seq_progress``, and its check as SVA in every sequencer
       and top-level test
   * - intermittent signal ends in failure at the limit
     - ``seq_unit``, ``top_seq_intermittent_ll_p8``
   * - late transmitter, failure held, then data mode on the new signal
       detect
     - ``seq_unit``, ``top_seq_late_transmitter_ll_p8``
   * - expiry on the edge of loss of signal
     - ``seq_unit``, ``top_seq_expiry_at_loss_ll_p8``
   * - a signal rising on the failing edge, restart and expiry on one edge,
       loss of signal and a step timeout on one edge
     - ``seq_unit``
   * - a step whose group is frozen by software ends at once
     - ``seq_unit``, ``top_seq_startup_*``
   * - the phase step ends on the phase lock, a phase timeout returns to the
       search without failure
     - ``seq_unit``, ``top_seq_startup_*``, ``top_seq_phase_retry_ll_p8``
   * - the start-up aid at the start of the FFE step and one return to the
       search after it, and neither when the first search finds an open eye
     - ``seq_unit``, ``top_adapt_cold_*`` (slow)
   * - the search surveys the grid and locks on the line's grid point, with
       a kick out of a false null
     - ``cdr_unit``, ``top_cdr_search_grid_*`` (slow),
       ``top_seq_acquire_*`` (slow)
   * - bank swap and relock on one word, marker latency N after it
     - ``top_seq_swap_at_relock_*``
   * - every state visited, random start state
     - ``seq_unit``, ``seq_unit_random_init``

Gain loop and signal detect
---------------------------

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Case
     - Tests
   * - closed loop from code 0 to the target, settled
     - ``agc_unit``, ``agc_unit_full_width``
   * - 2,000 words of one inner level in data mode with no code move and no
       relock
     - ``agc_unit``, ``top_seq_one_level_inner_ll_p8``,
       ``top_seq_one_level_outer_ll_p8``
   * - loss of signal on exactly the 2,049th low word, signal detect on the
       word that completes the detect time
     - ``agc_unit``
   * - ADC clipping after overshoot, recovered without a relock
     - ``agc_unit``, ``top_seq_agc_overshoot_ll_p8``
   * - a step down by the clip rule alone, only once the clip excess has
       built up
     - ``agc_unit``, ``top_adapt_converge_lr_loss12``
   * - clip hold on a lossy line: no step up while clipping, released after
       eight clean windows, no limit cycle
     - ``agc_unit``, ``top_seq_agc_settle_*`` (slow)
   * - sub-ADC gain target follows the gain loop target
     - the model test ``test_adc_loops.py`` in ``make test``

Adaptation
----------

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Case
     - Tests
   * - lane bit-exact with every group frozen, each group alone and all
       together
     - ``top_adapt_trace_*``
   * - APB writes to a running group end with PSLVERR and change nothing
     - ``adapt_unit_directed*``, ``top_adapt_owned_*``
   * - unfreeze with no coefficient step
     - ``adapt_unit_directed*``, ``top_adapt_owned_*``
   * - held taps never written
     - ``adapt_unit_directed*``, ``top_adapt_owned_*``, ``make
       formal-ffe_no_mix``
   * - APB swap on the engine's swap edge and one edge either side
     - ``adapt_unit_directed*``, ``top_adapt_swap_same_edge_*``
   * - every accumulator saturated, bursts cut, settle rising and falling,
       updates held on low-density words
     - ``adapt_unit_random*``
   * - convergence from the reset coefficients
     - ``adapt_unit_converge*``, ``top_adapt_converge_*`` (flat and 12 dB in
       CI, 22 and 30 dB slow)
   * - long-reach BER with adapted coefficients against the floating-point
       model
     - ``top_adapt_ber_lr_*`` (slow), from the reset coefficients (known
       failures) and from the designed ones (``_design``)
   * - start-up mode, gear and the settle rule, bit-exact at the top
     - ``adapt_unit_random*``, ``top_adapt_trace_*_blind``,
       ``top_adapt_trace_*_gear_settle``
   * - settled never rises while the error rate is still falling
     - ``adapt_unit_converge_loss22*``, ``top_adapt_cold_*`` (slow)
   * - start-up mode on an open eye loses almost nothing
     - ``adapt_unit_converge_*_aid_open``
   * - tracking from the floating-point design at 22 and 30 dB
     - ``adapt_unit_track_loss22``, ``adapt_unit_track_loss30``

Monitor
-------

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Case
     - Tests
   * - every PRBS polynomial locks, exact counts of injected errors
     - ``mon_prbs*``, ``top_mon_prbs_lock_*``, ``top_mon_prbs_errors_*``
   * - slip counted, loss of lock and relock
     - ``mon_prbs*``, ``top_mon_prbs_slip_ll_p8``
   * - every bin read under traffic, skipped samples included
     - ``mon_hist*``, ``mon_random*``, ``top_mon_histogram_*``
   * - RAM read meeting a write on one edge
     - ``ram_unit``
   * - eye count zero at offset 0 at a = 0.5, rising with the offset
     - ``mon_eye*``, ``top_mon_eye_ll_p8``
   * - SNR sums at known noise, restarted window
     - ``mon_snr*``, ``top_mon_snr_ll_p8``
   * - read-to-clear on the edge of an increment loses nothing
     - ``mon_count``, ``top_mon_counters_*``
   * - each reset under traffic, access on the first edge after it
     - ``mon_resets``
   * - counter, bin and sum saturation
     - ``mon_count``, ``mon_hist*``, ``mon_snr*`` from preloaded values

Not covered
-----------

- Counter, bin and sum saturation is reached only by loading values near the
  maximum in the unit testbench. No test reaches it by traffic.
- The SNR estimate is checked against the exact noise statistics of the
  direct word source, not against the floating-point model on a waveform
  channel.
- Start-up fails on the 30 dB channel, and the unattended start-up reaches
  error-free data mode only on the 12 dB channel, so the later steps of an
  unattended start are reached on few channels (Navy-RXDSP, Known issues).
- The marker latency after a start-up is checked with a marker only on the
  direct word source. The waveform runs take it from the line data.
- Line and branch coverage and the test plan's cover points have not been
  measured by a coverage run.
