Test plan
=========

The cover points below are the cases of the sequencer, the gain loop, the
adaptation engine and the monitor that a test must reach, with the tests that
reach them. Unit tests run against the reference of their testbench, and
top-level tests against the bit-accurate model. Tests marked slow are in the
long-run list.

Sequencer
---------

================================================  ==============================================================================================
Case                                              Tests
================================================  ==============================================================================================
unattended start-up, enable only                  ``top_seq_enable_only_ll_p8``, ``top_seq_enable_only_*`` and ``top_startup_enable_only_*`` (slow)
start-up with programmed coefficients             ``seq_unit``, ``top_seq_startup_*``, ``top_seq_acquire_*`` (slow)
disabled sequencer holds groups and gain loop     ``seq_unit``, ``top_adapt_trace_*_p8_held``, ``make formal-seq_progress``
progress within the acquisition limit             ``make formal-seq_progress``, its SVA in every sequencer and top test
intermittent signal fails at the limit            ``seq_unit``, ``top_seq_intermittent_ll_p8``
late transmitter, failure held, then data mode    ``seq_unit``, ``top_seq_late_transmitter_ll_p8``
expiry on the loss-of-signal edge                 ``seq_unit``, ``top_seq_expiry_at_loss_ll_p8``
signal rising on the failing edge                 ``seq_unit``
same-edge restart, expiry, loss and timeout       ``seq_unit``
step of a software-frozen group ends at once      ``seq_unit``, ``top_seq_startup_*``
phase step ends on phase lock, timeout to search  ``seq_unit``, ``top_seq_startup_*``, ``top_seq_phase_retry_ll_p8``
preset forced by software, swap at a preset load  ``top_seq_preset_force_*_p8``, ``top_seq_swap_at_preset_lr_p8``
survey, lock on the line's point, kick            ``cdr_unit``, ``top_cdr_search_grid_*`` and ``top_seq_acquire_*`` (slow)
retry kick of half a UI against a +-200 ppm line  ``cdr_retry_kick_*``
bank swap and relock on one word, latency N       ``top_seq_swap_at_relock_*``
every state visited, random start state           ``seq_unit``, ``seq_unit_random_init``
preset scores over 32-slot windows at small P     ``seq_unit``, ``test_seq_model.py``
unattended start-up, P = 8, lossy lines           ``top_seq_enable_only_ll_p8_loss12_p200``, ``top_startup_enable_only_lr_p8_loss12``, ``top_seq_enable_only_lr_p8_loss22_p200`` (known failure)
flat line below preset 0's amplitude              ``top_startup_enable_only_lr_p8_flat_bw45_19lsb``, ``top_startup_enable_only_*_flat_bw45_*lsb_*`` (slow)
main cursor of a load scaled to the line          ``seq_unit``, ``test_seq_model.py``, ``top_seq_preset_force_*_p8``
first window after a datapath reset scales        ``seq_unit``, ``test_seq_model.py``, ``top_adapt_cold_ll_p8_flat``, ``top_adapt_cold_*_flat`` (slow)
sub-ADC freezes by state, ``adc_manual``          ``make formal-seq_progress``, ``top_seq_enable_only_ll_p8_adc``
CORR write refused while the sequencer runs it    ``top_seq_agc_data_mode_ll_p8``
================================================  ==============================================================================================

Gain loop and signal detect
---------------------------

===============================================  ==================================================================================
Case                                             Tests
===============================================  ==================================================================================
closed loop from code 0 to the target            ``agc_unit``, ``agc_unit_full_width``
2,000 one-level words in data mode, no move      ``agc_unit``, ``top_seq_one_level_inner_ll_p8``, ``top_seq_one_level_outer_ll_p8``
loss on the 2,049th low word, exact detect time  ``agc_unit``
clipping after overshoot, no relock              ``agc_unit``, ``top_seq_agc_overshoot_ll_p8``
step down by the clip excess alone               ``agc_unit``
clip hold on a lossy line, no limit cycle        ``agc_unit``, ``top_seq_agc_settle_*`` (slow)
sub-ADC gains follow sub-ADC 0, which holds      ``adc_if_unit``, ``top_adc_gain_equalize_ll_p8``, model test ``test_adc_loops.py``
data mode: only down, on alarm and (DATA) band   ``agc_unit``, ``top_seq_agc_data_mode_ll_p8``, ``top_adc_gain_equalize_ll_p8``
===============================================  ==================================================================================

Adaptation
----------

================================================  ======================================================================================
Case                                              Tests
================================================  ======================================================================================
bit-exact frozen, each group alone, all together  ``top_adapt_trace_*``
APB write to a running group refused              ``adapt_unit_directed*``, ``top_adapt_owned_*``
unfreeze with no coefficient step                 ``adapt_unit_directed*``, ``top_adapt_owned_*``
held taps never changed                           ``adapt_unit_directed*``, ``top_adapt_owned_*``, ``make formal-ffe_no_mix``
APB swap on and beside the engine's swap edge     ``adapt_unit_directed*``, ``top_adapt_swap_same_edge_*``
saturation, cut bursts, settle, low-density hold  ``adapt_unit_random*``
freeze on each write of a burst, whole banks      ``adapt_unit_freeze_burst*``, ``model_test_adapt_model``
cut at each write, next burst by the timer rule   ``adapt_unit_cut_timer*``, ``model_test_adapt_model``
settle reads a reset copy on preset 0             ``adapt_unit_reset_ref``
convergence from the reset coefficients           ``adapt_unit_converge*``, ``top_adapt_converge_*`` (22 and 30 dB slow)
long-reach BER with adapted coefficients          ``top_adapt_ber_lr_*`` (slow)
start-up mode, gear and settle rule at the top    ``adapt_unit_random*``, ``top_adapt_trace_*_blind``, ``top_adapt_trace_*_gear_settle``
no settled flag while the error still falls       ``adapt_unit_converge_loss22*``, ``top_adapt_cold_*`` (slow)
start-up mode on an open eye                      ``adapt_unit_converge_*_aid_open``
tracking from the design at 22 and 30 dB          ``adapt_unit_track_loss22``, ``adapt_unit_track_loss30``
settle rule rejects a wrong eye                   model test ``test_settle_rule.py``, ``adapt_unit_converge_loss30_target128``
================================================  ======================================================================================

Monitor
-------

=============================================  =================================================================
Case                                           Tests
=============================================  =================================================================
every polynomial locks, exact error counts     ``mon_prbs*``, ``top_mon_prbs_lock_*``, ``top_mon_prbs_errors_*``
slip counted, loss of lock and relock          ``mon_prbs*``, ``top_mon_prbs_slip_ll_p8``
every bin read under traffic, skipped samples  ``mon_hist*``, ``mon_random*``, ``top_mon_histogram_*``
RAM read meeting a write on one edge           ``ram_unit``
eye count 0 at offset 0 (a = 0.5), rising      ``mon_eye*``, ``top_mon_eye_ll_p8``
SNR sums at known noise, restarted window      ``mon_snr*``, ``top_mon_snr_ll_p8``
read-to-clear on an increment edge             ``mon_count``, ``top_mon_counters_*``
each reset under traffic, access after it      ``mon_resets``
counter, bin and sum saturation                ``mon_count``, ``mon_hist*``, ``mon_snr*``, preloaded
=============================================  =================================================================

Lane and clock recovery
-----------------------

================================================  ==============================================================================================
Case                                              Tests
================================================  ==============================================================================================
tracking kick from a false null                   model test ``test_cdr_false_null.py``, ``top_cdr_wrap_*_p300_late``, ``top_cdr_wrap_*_late40``
every control output known after reset            ``top_reset_known_*``, ``make gate``
VGA step in data mode, no error                   ``top_lane_vga_step_*_p8_loss12``
scale frozen, learned spacing                     ``top_lane_frozen_scale_*_p8_loss12``
front-end offset and compression, level tables    ``top_lane_levels_*_p8_loss12`` (the two LR compression lines known failures)
relock on a lossy line                            ``top_lane_relock_*`` (the P = 128 and held lines known failures)
50,000 words at +200 ppm, slips matched to wraps  ``top_lane_long_run_*_loss12`` (slow)
closed eye at 22 and 30 dB, enable only           ``top_startup_closed_eye_*`` (slow, the 30 dB LL lines known failures)
loss of signal in data mode, relock, data mode    ``top_startup_loss_*_loss22_*`` (slow)
200,000 words at 22 dB, cursor drift, slips       ``top_startup_long_run_*_loss22`` (slow)
clock-recovery loop gain from a step response     ``top_startup_loop_gain_*`` (slow, known failures)
================================================  ==============================================================================================

Not covered
-----------

- Counter, bin and sum saturation are reached only by preloading in the unit
  testbench.
- The SNR estimate is checked against the exact noise of the direct word
  source, not against the floating-point model on a waveform channel.
- Of the enable-only matrix only the flat lines at 19 and 12 LSB were run
  whole, and of the other lines one start phase of each build for the 45 GHz
  flat line at +-200 ppm, the 12 and 22 dB lines at +-200 ppm and the 30 dB
  line at 0 ppm (verification notes, Unattended start-up).
- The loop gain of the clock recovery is not measured, because the loop-gain
  tests do not resolve it.
- The latency after a start-up is checked with a marker only on the direct
  word source, and the waveform runs take it from the line data.
- ``mon_datapath_reset_under_traffic`` is never hit, because the valid bit
  drops on the reset edge itself (verification notes, Coverage).
- A relock at P = 128 reaches data mode again only in the loss-of-signal
  tests. The ``top_lane_relock_*`` lines at P = 128 fail on the silent line
  (verification notes, Lane tests).
