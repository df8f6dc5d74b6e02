nrx_seq
=======

The sequencer brings the lane from power-up or a loss of signal to data mode
without software. It walks through signal detect, gain, a scan of the FFE
presets, frequency, phase and adaptation, and then holds data mode. In each
state it drives the clock-recovery mode fields, the adaptation freezes, the
preset loads, the gain loop's run bit and step rule, the sub-ADC loop freezes
and data mode.
Each step ends on its own condition or on its timeout, and an acquisition
timer that a relock does not clear bounds the whole acquisition. The scheme
and its numbers come from the start-up note (Start-up scheme).

For an unattended start-up software sets ``enable`` and nothing else. While
``enable`` is low the sequencer stays in ``IDLE``, loads no preset, passes the
clock-recovery fields and data mode through, and ``adapt_manual`` decides the
freezes and the gain loop's run command (0 freezes and holds everything, 1
leaves them to their own fields). The sub-ADC freezes of the register block
pass through while ``enable`` is low or ``adc_manual`` is set.

Ports
-----

======================  ===  ======================  ==============================================================
Port                    Dir  Type                    Description
======================  ===  ======================  ==============================================================
``clk_i``               in   logic                   word clock
``rst_ni``              in   logic                   synchronized port reset, active low
``dp_rst_ni``           in   logic                   datapath reset, active low, synchronous
``ctrl_i``              in   ``nrx_seq_ctrl_t``      register fields
``cdr_ctrl_i``          in   ``nrx_cdr_ctrl_t``      clock-recovery register fields
``manual_data_mode_i``  in   logic                   data mode field, used while disabled
``adapt_freeze_i``      in   ``NRX_GROUPS`` bits     software freeze of each group
``adc_freeze_i``        in   3 bits                  software freeze of each sub-ADC loop (offset, gain, skew)
``agc_stat_i``          in   ``nrx_agc_stat_t``      signal detect, the gain loop's settled flag and window amplitude
``cdr_stat_i``          in   ``nrx_cdr_stat_t``      ``search_locked``, ``phase_locked``, ``word_failures``
``adapt_stat_i``        in   ``nrx_adapt_stat_t``    ``settled`` of each group
``low_density_i``       in   logic                   low-density flag at the clock recovery's edge 9
``cdr_ctrl_o``          out  ``nrx_cdr_ctrl_t``      clock-recovery control in use
``cmd_o``               out  ``nrx_seq_cmd_t``       data mode, gain loop run and hold, freezes, sub-ADC freezes,
                                                     preset load with its main cursor, update hold
``stat_o``              out  ``nrx_seq_stat_t``      state, timers, failure, preset of the last load, registered
======================  ===  ======================  ==============================================================

States
------

Acquisition is the six steps ``DETECT`` to ``ADAPT``, and step i (0 to 5)
has the timeout ``timeout[i]``.

==========  ====  ================================================================  ==========
State       Code  Ends when                                                         Next
==========  ====  ================================================================  ==========
``IDLE``    0     first edge with ``enable`` high                                   ``DETECT``
``DETECT``  1     ``signal_detect``                                                 ``AGC``
``AGC``     2     ``agc_stat_i.settled`` with the scale ready (Preset scale),
                  or the step's timeout                                             ``PRESET``
``PRESET``  3     the last scored word of preset 3, or at once with
                  ``preset_force``                                                  ``FREQ``
``FREQ``    4     ``search_locked``                                                 ``PHASE``
``PHASE``   5     ``phase_locked``, or the step's timeout (back to ``FREQ``)        ``ADAPT``
``ADAPT``   6     every group settled or frozen by software                         ``DATA``
``DATA``    7     loss of signal                                                    ``DETECT``
``FAIL``    8     a new assertion of signal detect                                  ``DETECT``
==========  ====  ================================================================  ==========

An ``AGC`` timeout is not a failure. The gain loop is left running on its
data-mode rule and the scan starts, as in the start-up note. A ``PHASE`` timeout is not a failure
either and returns to ``FREQ`` for a new survey. ``PHASE`` ends on the
phase-lock indication, which is 0 on entry because the search clears it.
``ADAPT`` ends when ``settled | adapt_freeze_i`` has every bit set. The engine
clears a group's settled flag while it is frozen, so a flag from an earlier
visit cannot end the step.

Transitions
-----------

The first rule that applies decides the next state. "Acquiring" means
``DETECT`` to ``ADAPT`` and ``sd`` is signal detect.

#. ``enable`` low: ``IDLE``.
#. ``restart``: ``DETECT``, both timers cleared.
#. ``IDLE``: ``DETECT``, both timers cleared.
#. ``FAIL``: ``DETECT`` with both timers cleared if ``sd`` and ``rearm``, else
   stay.
#. ``DATA``: ``DETECT`` (relock) if ``sd`` is low, else stay.
#. Acquiring and ``acq_timer >= acq_limit``: ``FAIL``, cause ``LIMIT``.
#. Acquiring other than ``DETECT`` with ``sd`` low: ``DETECT`` (relock).
#. Acquiring and the step's condition holds: the next state of the table.
#. ``AGC``, ``timeout[1]`` not 0 and ``step_timer >= timeout[1]``: ``PRESET``.
#. ``PHASE``, ``timeout[4]`` not 0 and ``step_timer >= timeout[4]``: ``FREQ``.
#. Acquiring, the step's timeout not 0 and ``step_timer >= timeout[i]``:
   ``FAIL``, cause ``STEP``.
#. Otherwise stay.

A step entered at edge E with a timeout T other than 0 ends by edge E+T+1 at
the latest. A timeout of 0 turns the step's timeout off. The ``PRESET``
timeout must be at least 264 (the scan) or the scan fails. ``rearm`` makes a
failure wait for signal detect to be low at some sample from the one before
the failing edge on:

.. code-block:: text

   rearm' = not sd or (rearm and next state is FAIL)

Loss of signal alone never leaves ``FAIL``. The outcomes where requests meet
on one edge follow from the order above and are listed in the interface
(Requests that meet). Phase lock wins over the ``PHASE`` timeout, loss of
signal wins over every timeout, and expiry wins over both.

Timers
------

``step_timer`` (16 bits) is 0 on an edge that enters a state (a relock and a
restart included) and on every edge whose next state is ``IDLE``, and
otherwise counts up, saturating. ``acq_timer`` (32 bits) is 0 when the next
state is ``IDLE`` or ``DATA``, on a restart and on leaving ``FAIL``, counts up
saturating on every edge taken in an acquiring state (a relock and the edge
entering ``FAIL`` included), and otherwise holds. A failure at the limit
therefore shows ``acq_limit`` + 1.

Acquisition entered at E0 with the timer cleared reaches ``DATA`` or ``FAIL``
by E0 + ``acq_limit`` + 1, whatever the inputs do, unless software restarts or
disables the sequencer or a reset intervenes.

Preset scan
-----------

``PRESET`` compares the ``NRX_PRESETS`` presets of the preset package while
the clock recovery sweeps the sampling phase (``sweep``). Preset p is loaded
in the cycle whose step timer is 64p, so each preset is in the FFE for 64
words. The failure count of a word leaves the clock recovery eight cycles
after the load that shaped it:

=====  ==========================================================================
Edge   Event
=====  ==========================================================================
L      ``cmd_o.preset`` registered (step timer 64p after L)
L+1    both FFE banks (main cursor from the load), the target and the grid
       levels (-36, -12, 12, 36) take preset p, edge 3 of the first word on them
L+3    the level tables hold the new target
L+8    edge 10 of that word, ``word_failures`` registered
=====  ==========================================================================

Word k of preset p (k from 0) is therefore seen in the cycle with step timer
64p + 8 + k. Words 8 to 63 of each preset are scored, so the first eight words
after a load are left out while the FFE, the level tables and the clock
recovery's references settle on it. The counts are summed over windows of
W = max(1, 32 / P) scored words of the same preset, one word at P = 128 and
four at P = 8. A window that holds a word below the clock recovery's density
floor is not scored, because its few transitions say little about the eye.
The flag leaves the clock recovery one edge before its failure count, so it
is registered once (``low_word``). The score of a preset is the fewest
failures of any of its scored windows, each sum held at 255, or 255 when it
has none. The best preset is the one with the lowest score, the earlier one
on a tie:

.. code-block:: text

   run'  = low_word ? 0 : (first scored word ? 1 : min(run + 1, W))
   sum   = min(word_failures + counts of the W - 1 scored words before, 255)
   low'  = (run' = W) ? sum : 255                      first scored word of a preset
         = (run' = W) ? min(low, sum) : low            later scored words
   best' = p, best_score' = low'                       last scored word, if p is 0 or low' < best_score

A window of at least 32 slots is needed because a single word of 8 slots
is too short a sample. On the 12 dB line at P = 8 the closed eye of preset 0
shows a word without a failure now and then, which ties with the open eye of
preset 1 and keeps preset 0. At the sweep's 3 steps a word, a window of four
words at P = 8 spans 12 code steps.

The last scored word is seen at step timer 263, and that edge leaves for
``FREQ`` with a load of ``best'``. With ``preset_force`` the scan loads
nothing, ``PRESET`` ends at its first edge and the edge into ``FREQ`` loads
``ctrl_i.preset``. ``stat_o.preset`` is the index of the last load, so it
shows the chosen preset from ``FREQ`` on. It is reset by ``rst_ni`` only, and
the scan registers by both resets. A relock in the scan loads nothing, and
the next visit of ``PRESET`` starts again from preset 0.

Every adaptation group is frozen by the sequencer from ``DETECT`` to
``PHASE``, so a load never meets a running engine, and the engine loads its
accumulators from the preset when ``ADAPT`` releases it.

Preset scale
------------

Every load carries the main cursor of its preset scaled to the line, by the
rule of the start-up note (Preset scale). Four registers follow the gain
loop's window amplitude ``agc_stat_i.amplitude`` (8 fraction bits) on every
edge, in the datapath reset included, and both resets clear them:

.. code-block:: text

   m            = amplitude[15] ? 255 : amplitude[14:7]          mean in half LSB
   reciprocal'  = NRX_RECIPROCAL[m]                               2^16 / m rounded, 0 below 16
   product'[p]  = scale(p) * reciprocal                          every preset p
   scaled'[p]   = min((product[p] + 2^15) >> 16, 511)
   main'[p]     = (scaled[p] = 0 or abs(scaled[p] - t(p)) <= t(p) >> 3) ? t(p) : scaled[p]
   load.main    = main[load.index]

``scale(p)`` is ``nrx_preset_scale(CFG, p)`` and ``t(p)`` the table's main
cursor ``nrx_preset_tap(CFG, p, CFG.pre_taps)``, both of the generated preset
package. A window amplitude that the sequencer samples at edge W is in the
main cursor of a load registered from W+4 on. The main cursor of a command
without a load is 0, and a disabled sequencer loads nothing.

The amplitude is 0 only from a reset to the gain loop's first window. A
count of the edges in a row that sampled a mean other than 0 tells when the
main cursors hold a window mean, and ``AGC`` ends on the settled flag only
then:

.. code-block:: text

   mean_age' = (amplitude = 0) ? 0 : min(mean_age + 1, 4)       both resets clear it
   ready     = (mean_age = 4)

The gain loop registers a window's amplitude one edge before that window's
settled flag. A line that settles on the first window after a datapath
reset therefore stays in ``AGC`` until the fourth edge that samples the
flag, and preset 0 is loaded with the mean of that window instead of the
table's main cursor. The flat-line cold starts of the adaptation list
(``top_adapt_cold_*_flat``, detect time 64 words after a datapath reset) end
the gain step this way. With the reset detect time the first window is in
long before the gain step, and ``ready`` changes nothing.

What each state drives
----------------------

While ``enable`` is high the commands come from a modes register loaded at
every edge from the next state.

==============================  ====  ===  ========  ======  ======  ====  ========  ======  =====  =====
State                           Data  AGC  AGC hold  Groups  Freeze  Fast  Integral  Search  Sweep  Trust
==============================  ====  ===  ========  ======  ======  ====  ========  ======  =====  =====
``IDLE``, ``DETECT``, ``FAIL``  0     0    0         frozen  1       1     0         0       0      0
``AGC``                         0     1    0         frozen  1       1     0         0       0      0
``PRESET``                      0     1    1         frozen  1       1     0         0       1      0
``FREQ``                        0     1    1         frozen  0       1     0         1       0      0
``PHASE``                       0     1    1         frozen  0       1     1         0       0      0
``ADAPT``                       0     1    1         run     0       0     1         0       0      1
``DATA``                        1     1    1         run     0       0     1         0       0      1
==============================  ====  ===  ========  ======  ======  ====  ========  ======  =====  =====

"Frozen" sets every bit of ``adapt_freeze``, ``NRX_GROUPS`` of them. Every
group is released together at the start of ``ADAPT`` and keeps running in
data mode.

``agc_hold`` drives the gain loop's ``data_mode_i``, so from ``PRESET`` on
the VGA code steps only down, on the clip alarm, and ``data_mode`` drives its
``band_down_i``, so in ``DATA`` it also steps down above the amplitude band
(gain loop notes, Window and step), as the start-up note holds it after the
gain step. A VGA
step is a step of the signal scale, and with the full rule the code kept
stepping between two codes through the scan and the search of the 22 dB lines. Only the
gain step itself runs the full rule. A relock or a restart returns to
``DETECT`` and ``AGC``, so the code can move again after a loss of signal.

The update hold

.. code-block:: text

   update_hold = enable and state is DATA and low_density_i

goes to the gain loop and to all three sub-ADC loops. It stays with data
mode and does not follow ``agc_hold``. Under the data-mode rule a word below
the density floor can move the VGA code only down, while
the same hold in ``PRESET`` to ``ADAPT`` would also stop the sub-ADC offset
and gain loops on those words, which the start-ups were tuned without. The
remaining case is listed under Known limits. ``cmd_o.data_step`` follows data
mode while ``enable`` is high, and the engine then gives the FFE group its
data-mode step.

Sub-ADC loops
-------------

The modes register also holds the freezes of the three sub-ADC loops. The
offset and gain loops run from the gain step on, and the skew loop from
``ADAPT`` on, when the clock has settled. All three are held in ``IDLE``,
``DETECT`` and ``FAIL``.

==============================  =============  ===========  ===========
State                           Offset freeze  Gain freeze  Skew freeze
==============================  =============  ===========  ===========
``IDLE``, ``DETECT``, ``FAIL``  1              1            1
``AGC`` to ``PHASE``            0              0            1
``ADAPT``, ``DATA``             0              0            0
==============================  =============  ===========  ===========

.. code-block:: text

   sub-ADC freezes = (enable and not adc_manual) ? modes : adc_freeze_i

``seq.STATUS.ADC_FREEZE`` reads the three freezes in use.

While ``enable`` is low, data mode and ``agc_hold`` are both
``manual_data_mode_i``, so software's data mode still selects the gain loop's
data-mode rule. No preset is loaded, ``update_hold`` and ``data_step`` are 0,
and with ``adapt_manual`` 0 every freeze is set and ``agc_run`` is 0. With
``adapt_manual`` 1 no freeze is set and ``agc_run`` is 1, ``adapt_manual``
taken in the present cycle. ``cmd_o`` is a multiplexer on ``enable`` between
these and the modes and preset registers.

Clock-recovery drive
--------------------

Seven fields of ``cdr_ctrl_o`` come from a drive register, loaded at every
edge (also in the datapath reset) from the inputs sampled at that edge:

.. code-block:: text

   manual'      = enable ? 0                      : cdr_ctrl_i.manual
   freeze'      = enable ? CDR freeze of modes'   : cdr_ctrl_i.freeze
   fast'        = enable ? CDR fast of modes'     : cdr_ctrl_i.fast
   integral_en' = enable ? CDR integral of modes' : cdr_ctrl_i.integral_en
   search'      = enable ? CDR search of modes'   : cdr_ctrl_i.search
   sweep'       = enable ? CDR sweep of modes'    : cdr_ctrl_i.sweep
   trust'       = enable ? CDR trust of modes'    : cdr_ctrl_i.trust

``modes'`` is what the modes register loads at the same edge. A field, or a
change of ``enable``, that takes effect at W reaches the clock recovery at
W+1. The other fields of ``cdr_ctrl_o``, the lock error, the lock limit and
the gain trim among them, are ``cdr_ctrl_i`` of the present cycle. ``rst_ni``
resets the drive register to the register reset values (``manual`` 0,
``freeze`` 0, ``fast`` 1, ``integral_en`` 0, ``search`` 0, ``sweep`` 0,
``trust`` 0). ``cdr.EFFECTIVE`` reads it.

Status and reset
----------------

``fail_state`` and ``fail_cause`` (0 none, 1 ``STEP``, 2 ``LIMIT``) keep the
last failure until the next one or a reset. ``fail_event``, ``relock`` and
``data_event`` are high for one cycle after the edge that enters ``FAIL``,
relocks on loss of signal, or enters ``DATA``. The fields are in the register
map (Block seq).

``rst_ni``, or ``dp_rst_ni`` low at an edge, puts the sequencer in ``IDLE``
with the timers, ``rearm``, the scan registers, the failure fields and the
strobes at 0 and the modes of ``IDLE``, and no preset load follows. The first
edge that samples ``dp_rst_ni`` high runs the rules from ``IDLE``. The drive
register and ``stat_o.preset`` are reset by ``rst_ni`` only. Nothing in the
sequencer resets the datapath or the codes, so a relock never moves the
latency.

The ``FREQ`` timeout must cover the survey and approach (52 dwells, 19,968
words, at the register reset values), and the ``ADAPT`` timeout the settle
rule.

Results
-------

===========================================================  ==============================================  ==========================================
Check                                                        Make target                                     Result
===========================================================  ==============================================  ==========================================
unit testbench, seeds 1 to 3 and a random start              ``make test TESTS='seq_unit*'``                 every edge equals the reference, main
                                                                                                             cursor of every load included
progress bound, disabled commands, loads while frozen,       ``make formal-seq_progress``                    proved, k-induction depth 12, covers
sub-ADC freeze rule                                                                                          reached
each forced preset at the top, P = 8, both builds            ``make test TESTS='top_seq_preset_force*'``     both banks and the target equal the
                                                                                                             package, trace equals the model
synthesis alone, slow corner                                 ``make synth-unit UNIT=nrx_seq``                meets, worst slack 164.2 ps
                                                                                                             (``acq_timer_q``)
22 dB start-up with the gain loop running, LL, LR (slow)     ``make test-list``                              VGA code 7 from the gain step to data
                                                             ``TEST_LIST=dv/tests_slow.list``                mode. LL passes (8,388 words), LR
                                                             ``TESTS='top_seq_agc_settle_*_loss22'``         fails (Verification notes)
===========================================================  ==============================================  ==========================================

The testbench's reference follows these notes edge by edge, the scan included.
Its directed sections run twelve unattended start-ups whose failure counts
come from a table through the timing above, and check that ``PRESET`` lasts
264 cycles, that presets 0 to 3 and then the preset the start-up note's rule
picks from the whole table are loaded, that the status shows it, and that
``agc_hold`` is high exactly from ``PRESET`` to ``DATA``. While the sequencer
is disabled ``agc_hold`` must follow a random data-mode field. The
tables are random, a tie of every preset, a low count in a skipped word, low
counts in the first and last scored windows, and a clean window broken by a
low-density word. Further sections cover each
forced preset (``PRESET`` of one edge, one load), every group and each single
group frozen by software, an ``AGC`` timeout (``PRESET`` 41 edges after
``AGC`` at a timeout of 40), the first window after a datapath reset (a mean
of 38 LSB one edge ahead of the settled flag, four edges with the flag and
preset 0 loaded with 140, not the table's 96, checked against the rule
computed in the testbench, then a relock whose gain step ends on the flag's
first edge), a late transmitter (failure at ``acq_limit`` + 1,
data mode after the signal returns), a signal relocking every 37 words
(failure exactly at the limit), expiry with loss of signal, a signal rising on
the failing edge, restart with expiry, loss of signal with a timeout, a phase
lock that fails twice at a timeout of 40 (41 edges a visit, no failure, no
load), loss of signal in the scan, and ``adapt_manual`` and ``adc_manual`` in
both modes, followed by 60,000 random edges with random failure counts that
visit every state. Throughout, the window amplitude moves about every 64
edges, below the floor, over the whole range or over 20 to 70 LSB, and the
reference takes the quotient of the scale and the mean itself and applies
the band. The run
fails unless some load carried a main cursor inside the tap range. The proof takes the progress bound for the new steps with
every input free, the failure count included.

Known limits
------------

- The scan's scores are real only with the clock recovery's sweep and its
  ``word_failures``. The delay of eight cycles from a load to the first count
  assumes the count is registered at the clock recovery's edge 10, with the
  search's failure count.
- A run of the outer level long enough to clip more than four times the clip
  limit in one window still steps the VGA code down from ``PRESET`` to
  ``ADAPT``, one code every two windows, because the update hold applies in
  data mode only. No test covers this case.
- A gain step that ends on its timeout before the gain loop's first window
  after a datapath reset loads the table's main cursors, because the window
  mean is still 0. The reset timeout of 8,192 words is far beyond the first
  window. No test covers a timeout that short with a line below preset 0's
  amplitude. A window mean of exactly 0 also reads as no window, so a line
  that detects at a detect level of 0 and leaves a mean of 0 holds the gain
  step to its timeout.
- The unattended start-up is specified only on the lines of the start-up
  note's matrix (Start-up scheme, Results). A line between two preset
  channels can fail. On a flat line with a first post-cursor echo of 12% of
  the main cursor at 0 ppm the scan keeps preset 0, and the lane does not
  reach data mode (Start-up scheme, What fails).
