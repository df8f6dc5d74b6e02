nrx_seq
=======

The sequencer brings the lane from power-up or a loss of signal to data mode
without software. It walks through signal detect, gain, frequency, phase, FFE
adaptation, levels and target, and then holds data mode. In each state it
drives the clock-recovery mode fields, the adaptation freezes and start-up aid,
the gain loop's run bit, the sub-ADC offset and skew freezes and data mode. Each step ends on its own condition or
on its timeout, and an acquisition timer that a relock does not clear bounds
the whole acquisition.

For an unattended start-up software sets ``enable`` and nothing else. A step
whose group is frozen by software ends at once, so software that sets the
three freeze bits before ``enable`` skips the adaptation, the aid and the
second pass, which suits a lane whose taps it programs. While ``enable`` is low
the sequencer stays in ``IDLE`` and passes the clock-recovery fields and data
mode through, and ``adapt_manual`` decides the freezes and the gain loop's run
command (0 freezes and holds everything, 1 leaves them to their own fields).
The sub-ADC freezes of the register block pass through while ``enable`` is low
or ``adc_manual`` is set.

Ports
-----

======================  ===  ======================  ===========================================================
Port                    Dir  Type                    Description
======================  ===  ======================  ===========================================================
``clk_i``               in   logic                   word clock
``rst_ni``              in   logic                   synchronized port reset, active low
``dp_rst_ni``           in   logic                   datapath reset, active low, synchronous
``ctrl_i``              in   ``nrx_seq_ctrl_t``      register fields
``cdr_ctrl_i``          in   ``nrx_cdr_ctrl_t``      clock-recovery register fields
``manual_data_mode_i``  in   logic                   data mode field, used while disabled
``adapt_freeze_i``      in   3 bits                  software freeze of each group
``adc_freeze_i``        in   3 bits                  software freeze of each sub-ADC loop (offset, gain, skew)
``agc_stat_i``          in   ``nrx_agc_stat_t``      signal detect and the gain loop's settled flag
``cdr_stat_i``          in   ``nrx_cdr_stat_t``      ``search_locked``, ``search_best``, ``phase_locked``
``adapt_stat_i``        in   ``nrx_adapt_stat_t``    ``settled`` of each group
``table_i``             in   ``nrx_level_table_t``   learned levels
``low_density_i``       in   logic                   low-density flag at the clock recovery's edge 9
``cdr_ctrl_o``          out  ``nrx_cdr_ctrl_t``      clock-recovery control in use
``cmd_o``               out  ``nrx_seq_cmd_t``       data mode, gain loop run, freezes, sub-ADC freezes, aid, update hold
``stat_o``              out  ``nrx_seq_stat_t``      state, timers, failure, registered
======================  ===  ======================  ===========================================================

States
------

Acquisition is the seven steps ``DETECT`` to ``TARGET``, and step i (0 to 6)
has the timeout ``timeout[i]``.

==========  ====  =============================================================  ==============================
State       Code  Ends when                                                      Next
==========  ====  =============================================================  ==============================
``IDLE``    0     first edge with ``enable`` high                                ``DETECT``
``DETECT``  1     ``signal_detect``                                              ``AGC``
``AGC``     2     ``agc_stat_i.settled``, high at once with a manual VGA code    ``FREQ``
``FREQ``    3     ``search_locked``                                              ``PHASE``
``PHASE``   4     ``phase_locked``                                               ``FFE``
``FFE``     5     ``settled[FFE]`` and not ``aid``, or ``adapt_freeze_i[FFE]``,  ``LEVELS``, or ``FREQ`` at the
                  or the end of the aid in the first pass                        end of the aid
``LEVELS``  6     ``settled[LEVELS]`` or ``adapt_freeze_i[LEVELS]``              ``TARGET``
``TARGET``  7     ``settled[TARGET]`` or ``adapt_freeze_i[TARGET]``              ``DATA``
``DATA``    8     loss of signal                                                 ``DETECT``
``FAIL``    9     a new assertion of signal detect                               ``DETECT``
==========  ====  =============================================================  ==============================

``PHASE`` ends on the phase-lock indication, which is 0 on entry because the
search clears it. A ``PHASE`` timeout is not a failure and returns to
``FREQ`` for a new survey. ``FFE`` starts with the engine's start-up aid for
``blind_words`` words, and a settled flag seen during the aid does not end the
step. The end of the aid sends the sequencer back to ``FREQ`` once (the second
pass), because the first search ran on the closed eye of the reset
coefficients, and the second visit of ``FFE`` has no aid:

.. code-block:: text

   second_pass' = 0     next state IDLE, DETECT or FAIL
                = 1     an edge from FFE to FREQ (rule 8)
                = 1     an edge from FREQ to PHASE with
                        cdr_stat_i.search_best <= cdr_ctrl_i.lock_limit
                = second_pass otherwise

The third line skips the aid and the second search when the first search
found an open eye. ``lock_limit`` there is the register field, not the 65535
that the sequencer drives. ``second_pass`` is reset by ``rst_ni`` and the
datapath reset. The engine clears a group's settled flag while it is frozen,
so a flag from an earlier visit cannot end a step.

Transitions
-----------

The first rule that applies decides the next state. "Acquiring" means
``DETECT`` to ``TARGET`` and ``sd`` is signal detect.

#. ``enable`` low: ``IDLE``.
#. ``restart``: ``DETECT``, both timers cleared.
#. ``IDLE``: ``DETECT``, both timers cleared.
#. ``FAIL``: ``DETECT`` with both timers cleared if ``sd`` and ``rearm``, else
   stay.
#. ``DATA``: ``DETECT`` (relock) if ``sd`` is low, else stay.
#. Acquiring and ``acq_timer >= acq_limit``: ``FAIL``, cause ``LIMIT``.
#. Acquiring other than ``DETECT`` with ``sd`` low: ``DETECT`` (relock).
#. ``FFE``, ``aid`` low, ``second_pass`` low, ``blind_words`` not 0 and
   ``adapt_freeze_i[FFE]`` low: ``FREQ``.
#. Acquiring and the step's condition holds: the next state of the table.
#. ``PHASE``, ``timeout[3]`` not 0 and ``step_timer >= timeout[3]``: ``FREQ``.
#. Acquiring, the step's timeout not 0 and ``step_timer >= timeout[i]``:
   ``FAIL``, cause ``STEP``.
#. Otherwise stay.

A step entered at edge E with a timeout T other than 0 fails, or for ``PHASE``
returns to ``FREQ``, at edge E+T+1 at the latest. A timeout of 0 turns the
step's timeout off. ``rearm`` makes a failure wait for signal detect to be
low at some sample from the one before the failing edge on:

.. code-block:: text

   rearm' = not sd or (rearm and next state is FAIL)

Loss of signal alone never leaves ``FAIL``.

The outcomes where requests meet on one edge follow from this order. They are
listed in the interface (Requests that meet). In addition, phase lock wins over
the ``PHASE`` timeout, the end of the aid wins over the FFE group's settled
flag (the second pass), loss of signal wins over the end of the aid
(``second_pass`` stays 0) and over the ``PHASE`` timeout, and expiry wins over
the ``PHASE`` timeout.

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

What each state drives
----------------------

While ``enable`` is high the commands come from a modes register loaded at
every edge from the next state and, in ``FFE``, the next step timer:

.. code-block:: text

   aid' = (next state is FFE) and not second_pass and (next step_timer < blind_words)

==============================  =========  =======  ============  ===  ==========  ========  ============  ==========
State                           Data mode  AGC run  Freeze F,T,L  Aid  CDR freeze  CDR fast  CDR integral  CDR search
==============================  =========  =======  ============  ===  ==========  ========  ============  ==========
``IDLE``, ``DETECT``, ``FAIL``  0          0        1, 1, 1       0    1           1         0             0
``AGC``                         0          1        1, 1, 1       0    1           1         0             0
``FREQ``                        0          1        1, 1, 1       0    0           1         0             1
``PHASE``                       0          1        1, 1, 1       0    0           1         1             0
``FFE``, aid on                 0          1        0, 0, 0       1    0           0         1             0
``FFE``, aid off                0          1        0, 0, 0       0    0           0         1             0
``LEVELS``                      0          1        0, 0, 0       0    0           0         1             0
``TARGET``, ``DATA``            in DATA    1        0, 0, 0       0    0           0         1             0
==============================  =========  =======  ============  ===  ==========  ========  ============  ==========

All three groups are released together at the start of ``FFE``, so the target
adapts with the taps and levels once the aid ends, and ``LEVELS`` and
``TARGET`` only wait for their settled flags. Every group keeps running once
its step is passed. The update hold

.. code-block:: text

   update_hold = enable and state is DATA and low_density_i

goes to the gain loop and to all three sub-ADC loops.

Sub-ADC loops
-------------

The modes register also holds the freezes of the sub-ADC offset and skew
loops. The offset loop runs from the gain step on, and the skew loop from the
edge that leaves ``PHASE`` on phase lock, when the clock has settled. Both
keep running once their step is passed, and both are held in ``IDLE``,
``DETECT`` and ``FAIL``.

==============================  =============  ===========
State                           Offset freeze  Skew freeze
==============================  =============  ===========
``IDLE``, ``DETECT``, ``FAIL``  1              1
``AGC``, ``FREQ``, ``PHASE``    0              1
``FFE`` to ``DATA``             0              0
==============================  =============  ===========

.. code-block:: text

   offset, skew freeze = (enable and not adc_manual) ? modes : adc_freeze_i
   gain freeze         = adc_freeze_i

The sub-ADC gain loop stays with software. Its target is an absolute mean
magnitude, which would move the lane's scale under the search and the
adaptation while the lane acquires. Run from the gain step, the loop failed
the enable-only start-ups at 12 dB, and this cause was reasoned, not measured.
``seq.STATUS.ADC_FREEZE`` reads the three freezes in use, and the interface
gives the rule for writes to them (Requests that meet).

While ``enable`` is low, data mode is ``manual_data_mode_i``, the aid and
``update_hold`` are 0, and with ``adapt_manual`` 0 every freeze is set and
``agc_run`` is 0, with ``adapt_manual`` 1 no freeze is set and ``agc_run`` is
1, ``adapt_manual`` taken in the present cycle. ``cmd_o`` is a multiplexer on
``enable`` between these and the modes register.

Clock-recovery drive
--------------------

Eight fields of ``cdr_ctrl_o`` come from a drive register, loaded at every
edge (also in the datapath reset) from the inputs sampled at that edge:

.. code-block:: text

   manual'      = enable ? 0                      : cdr_ctrl_i.manual
   freeze'      = enable ? CDR freeze of modes'   : cdr_ctrl_i.freeze
   fast'        = enable ? CDR fast of modes'     : cdr_ctrl_i.fast
   integral_en' = enable ? CDR integral of modes' : cdr_ctrl_i.integral_en
   search'      = enable ? CDR search of modes'   : cdr_ctrl_i.search
   lock_error'  = enable ? derived lock error     : cdr_ctrl_i.lock_error
   lock_limit'  = enable and blind_words != 0 and not adapt_freeze_i[FFE]
                  ? 65535 : cdr_ctrl_i.lock_limit
   gain_trim'   = enable and not trim_manual ? derived trim : cdr_ctrl_i.gain_trim

``modes'`` is what the modes register loads at the same edge. A field, or a
change of ``enable`` or ``trim_manual``, that takes effect at W reaches the
clock recovery at W+1. The other fields of ``cdr_ctrl_o`` are ``cdr_ctrl_i``
of the present cycle. ``rst_ni`` resets the drive register to the register
reset values (``manual`` 0, ``freeze`` 0, ``fast`` 1, ``integral_en`` 0,
``search`` 0, ``lock_error`` 24, ``lock_limit`` 1536, ``gain_trim`` 1).
``cdr.EFFECTIVE`` and ``cdr.EFFECTIVE_TRIM`` read it.

Lock error and gain trim
------------------------

Both follow a spacing register, loaded at every edge from the table before the
edge (also in the datapath reset) and reset to 64 by ``rst_ni`` only:

.. code-block:: text

   spacing'   = max(0, min(L(1) - L(0), L(2) - L(1), L(3) - L(2)))    9 bits
   lock_error = (3 * spacing) >> 3                                    8 bits
   trim       = round(69120 / s^2 - 16), halves up, clamped to 0..15

A change of the table reaches ``cdr_ctrl_o`` two edges later. The trim is the
rule of the clock-recovery notes (Loop gains) for kp 2. The RTL has no divider:
the trim is the number of the bounds 64, 62, 61, 59, 58, 56, 55, 54, 53, 52,
51, 50, 49, 48 and 47 that s does not exceed (s^2 x (31 + 2t) <= 138240), so
s = 0 to 47 gives 15, 48 gives 14, 64 gives 1 and 65 or more gives 0. At the
reset spacing the lock error is 24 and the trim 1, the reset values of the
fields. Software that programs other shifts sets ``trim_manual`` and its own
trim.

Status and reset
----------------

``fail_state`` and ``fail_cause`` (0 none, 1 ``STEP``, 2 ``LIMIT``) keep the
last failure until the next one or a reset. ``fail_event``, ``relock`` and
``data_event`` are high for one cycle after the edge that enters ``FAIL``,
relocks on loss of signal, or enters ``DATA``. The fields are in the register
map (Block seq).

``rst_ni``, or ``dp_rst_ni`` low at an edge, puts the sequencer in ``IDLE``
with the timers, ``rearm``, ``second_pass``, the failure fields and the strobes
at 0 and the modes of ``IDLE``. The first edge that samples ``dp_rst_ni`` high
runs the rules from ``IDLE``. The drive and spacing registers are reset by
``rst_ni`` only. Nothing in the sequencer resets the datapath, the banks, the
levels or the codes, so a relock never moves the latency or loses a swap.

The ``FREQ`` timeout must cover the survey and approach (at most 9,984 words at
the clock recovery's reset values), and the ``FFE`` timeout must cover
``blind_words`` and the decision-directed settling.

Results
-------

============================================================  =================================================  =====================================================
Check                                                         Make target                                        Result
============================================================  =================================================  =====================================================
unit testbench, seeds 1 to 3, random start                    ``make test TESTS='seq_unit*'``                    every edge equals the reference
progress bound, disabled commands, trim, sub-ADC freeze rule  ``make formal-seq_progress``                       proved, k-induction depth 12, covers reached
enable only with the sub-ADC loops, P = 8                     ``make test TESTS=top_seq_enable_only_ll_p8_adc``  known failure: fails in ``TARGET`` after 31,893 words
synthesis alone, slow corner                                  ``make synth-unit UNIT=nrx_seq``                   figures in the synthesis notes
============================================================  =================================================  =====================================================

With the gain loop also run from the gain step, ``top_seq_enable_only_ll_p8_adc``
reached data mode after 11,418 words with the offsets within 0.71 quarter LSB
and the gains within 0.28% of the front end's. That change was not taken
(Sub-ADC loops above), so the test is marked as a known failure.

The testbench's directed sections cover an aid of 25 words with the FFE group
already settled (aid on for exactly 25 cycles, first ``FFE`` visit 26 cycles,
second 8), each group frozen by software (step of one edge), a phase lock that
fails twice at a timeout of 40 (41 edges a visit, no failure), a late
transmitter (failure at ``acq_limit`` + 1, data mode after the signal returns),
a signal relocking every 37 words (failure exactly at the limit), expiry with
loss of signal, a signal rising on the failing edge, restart with expiry, loss
of signal with a timeout, an open-eye start (no aid, one ``FFE`` visit of 8
cycles), every spacing from -3 to 85 against the trim rule in real arithmetic,
and ``trim_manual`` and ``adapt_manual`` in both modes, followed by 60,000
random edges that visit every state. A swap on a relock edge is left to the
top-level tests, because the unit has no bank input.

Known limits
------------

- The sub-ADC gain loop is left to software, because its absolute target
  moves the lane's scale while the lane acquires.
- The reset values of the search grid, the frequency clamp and the signal
  detect level are sized for P = 128. At P = 8 the grid points are 800 ppm
  apart, the clamp is 4,800 ppm and the detect level is compared with 8-sample
  words, so the enable-only lossy lines at P = 8 fail.
