nrx_seq
=======

The sequencer brings the lane from power-up or from a loss of signal to data
mode without software. It walks through signal detect, gain, frequency
acquisition, phase acquisition, FFE adaptation, levels and target, and then
holds data mode. In each state it drives the clock-recovery mode fields, the
adaptation freezes and start-up aid, the gain loop's run bit and the data
mode. Each step ends
on its own condition or, after its programmed time, in failure. An
acquisition timer that a relock does not clear bounds the whole acquisition,
so the lane reaches data mode or failure within a programmed number of words
whatever the signal does.

While ``ctrl.enable`` is low the sequencer stays in ``IDLE`` and passes the
clock-recovery fields and data mode through. The field ``adapt_manual`` then
decides the adaptation freezes and the gain loop's run command. At 0 (its
reset value) the sequencer freezes every group and holds the gain loop, so a
lane without the sequencer stays still after reset. At 1 it freezes none and
runs the gain loop, and the register fields decide alone, which is how
software runs the loops without the sequencer.

For an unattended start-up from reset, software sets ``enable`` and nothing
else. The software freeze bits reset to running, the sequencer freezes and
releases each group itself, and it drives the clock recovery's gain trim from
the learned levels. A step whose group is frozen by software ends at once, so
software that sets the three freeze bits before ``enable`` skips the
adaptation, the start-up aid and the second pass, which suits a lane whose
taps software programs.

Ports
-----

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Type
     - Description
   * - ``clk_i``
     - in
     - logic
     - word clock
   * - ``rst_ni``
     - in
     - logic
     - synchronized port reset, active low
   * - ``dp_rst_ni``
     - in
     - logic
     - datapath reset, active low, synchronous
   * - ``ctrl_i``
     - in
     - ``nrx_seq_ctrl_t``
     - register fields
   * - ``cdr_ctrl_i``
     - in
     - ``nrx_cdr_ctrl_t``
     - clock-recovery register fields
   * - ``manual_data_mode_i``
     - in
     - logic
     - data mode field, used while the sequencer is disabled
   * - ``adapt_freeze_i``
     - in
     - 3 bits
     - software freeze bit of each adaptation group
   * - ``agc_stat_i``
     - in
     - ``nrx_agc_stat_t``
     - signal detect and the settled flag of the gain loop
   * - ``cdr_stat_i``
     - in
     - ``nrx_cdr_stat_t``
     - ``search_locked`` and ``phase_locked`` of the clock recovery
   * - ``adapt_stat_i``
     - in
     - ``nrx_adapt_stat_t``
     - ``settled`` of each adaptation group
   * - ``table_i``
     - in
     - ``nrx_level_table_t``
     - the learned levels, for the lock error
   * - ``low_density_i``
     - in
     - logic
     - low-density flag of the word at the clock recovery's edge 9
   * - ``cdr_ctrl_o``
     - out
     - ``nrx_cdr_ctrl_t``
     - clock-recovery control in use
   * - ``cmd_o``
     - out
     - ``nrx_seq_cmd_t``
     - data mode, gain loop run, adaptation freezes, start-up aid, update hold
   * - ``stat_o``
     - out
     - ``nrx_seq_stat_t``
     - state, timers, failure

States
------

Acquisition consists of the seven steps ``DETECT`` to ``TARGET``. Step i
(0 for ``DETECT`` to 6 for ``TARGET``) has the timeout ``ctrl.timeout[i]``.

.. list-table::
   :header-rows: 1

   * - State
     - Code
     - Ends when
     - Next
   * - ``IDLE``
     - 0
     - at the first edge with ``enable`` high
     - ``DETECT``
   * - ``DETECT``
     - 1
     - ``agc_stat_i.signal_detect``
     - ``AGC``
   * - ``AGC``
     - 2
     - ``agc_stat_i.settled``
     - ``FREQ``
   * - ``FREQ``
     - 3
     - ``cdr_stat_i.search_locked``
     - ``PHASE``
   * - ``PHASE``
     - 4
     - ``cdr_stat_i.phase_locked``
     - ``FFE``
   * - ``FFE``
     - 5
     - ``adapt_stat_i.settled[FFE]`` and not ``aid``, or
       ``adapt_freeze_i[FFE]``, or the end of the aid in the first pass
     - ``LEVELS``, or ``FREQ`` at the end of the aid
   * - ``LEVELS``
     - 6
     - ``adapt_stat_i.settled[LEVELS]`` or ``adapt_freeze_i[LEVELS]``
     - ``TARGET``
   * - ``TARGET``
     - 7
     - ``adapt_stat_i.settled[TARGET]`` or ``adapt_freeze_i[TARGET]``
     - ``DATA``
   * - ``DATA``
     - 8
     - loss of signal
     - ``DETECT``
   * - ``FAIL``
     - 9
     - a new assertion of signal detect
     - ``DETECT``

``FREQ`` ends on the clock recovery's search lock, which comes after a survey
of the frequency grid and a dwell on its best point (clock recovery notes,
Frequency search). When the aid is going to run (``blind_words`` not 0 and
the FFE group not frozen by software) the sequencer drives ``lock_limit`` at
65535, so the survey always goes on to its best point, because from the
reset coefficients the eye of a lossy channel is closed and no grid point
would pass an absolute limit. Otherwise the taps are programmed, the eye is
open, and the register's ``lock_limit`` rejects a survey whose best point is
poor. The clock recovery's own test of the dwell on the best point, relative
to the survey, still decides the lock, and when it fails the clock recovery
starts a new survey, so a poor line keeps ``FREQ`` running until its timeout
or the acquisition limit.
``PHASE`` ends on the clock recovery's phase-lock indication, which is cleared
while ``search`` or ``freeze`` is set, so it is 0 when ``PHASE`` is entered and
cannot rise before one phase-lock window has passed with the integral path
running.

A ``PHASE`` timeout is not a failure. It returns to ``FREQ``, which sets
``search`` again, so the clock recovery starts a new sweep from its first grid
point. A lock that does not come within ``timeout[3]`` words usually means the
sweep chose a neighbour of the line's frequency on a noisy dwell, and a second
sweep costs less than a failure that only software or a new signal detect can
leave. The acquisition limit bounds the retries.

``FFE`` starts with the adaptation engine's start-up aid (blind error rules,
the levels moved together as one scale) for ``blind_words`` words and then
runs decision-directed until the FFE group settles. ``aid`` is the
registered bit of the current cycle (``cmd_o.adapt_blind``, see What each
state drives), high in the cycles in which the state is ``FFE`` and the step
timer is below ``blind_words``, so a settled flag seen during the aid does not
end the step. A ``blind_words`` of 0 leaves the aid out. A step whose group is
frozen by software ends at the first edge after it was entered, because its
condition holds at once, so a software-frozen FFE group also skips the aid.

The end of the aid sends the sequencer back to ``FREQ`` once (the second
pass), and the second visit of ``FFE`` has no aid. The first search runs on
the eye of the reset coefficients, which on a lossy channel is closed, so its
best grid point can be far from the line's frequency, and the aid then runs
while the phase turns. The aid still opens the eye, and the second search on
the open eye finds the line's frequency. ``FREQ`` and ``PHASE`` freeze every
group again, so the taps and levels that the aid found are held while the
search runs, and each visit has its own step timeout. The flag
``second_pass`` records the second pass:

.. code-block:: text

   second_pass' = 0    next state IDLE, DETECT or FAIL (a relock, a restart,
                       a failure, the sequencer disabled)
                = 1    an edge from FFE to FREQ (rule 8 below)
                = 1    an edge from FREQ to PHASE with
                       cdr_stat_i.search_best <= cdr_ctrl_i.lock_limit
                = second_pass otherwise

The third line skips the aid when the first search already finds an open eye.
``search_best`` is the failure count of the grid point that the search holds,
and ``cdr_ctrl_i.lock_limit`` is the register field (1,536 at reset), not the
65,535 that the sequencer drives while the aid is planned. On a flat channel
the reset coefficients fit, the count is small, and the lane goes from
``PHASE`` to ``FFE`` decision-directed with no aid and no second search,
because the blind rules of the aid spread the taps of a channel that needs
none. A lossy channel's closed eye gives a large count, and the aid runs as
before.

It is reset to 0 by ``rst_ni`` and by the datapath reset.
The adaptation engine clears a group's settled flag while the group is
frozen, so a flag from an earlier visit cannot end a step. The gain loop's settled flag is high while its VGA code is manual,
so ``AGC`` ends at once then.

Transitions
-----------

All inputs are sampled at the edge. The first rule that applies, in the order
below, decides the next state. "Acquiring" means the states ``DETECT`` to
``TARGET``, and ``sd`` is ``agc_stat_i.signal_detect``.

#. ``enable`` low: ``IDLE``.
#. ``restart`` high: ``DETECT``, both timers cleared.
#. ``IDLE``: ``DETECT``, both timers cleared.
#. ``FAIL``: ``DETECT`` with both timers cleared if ``sd`` is high and
   ``rearm`` is set, else stay.
#. ``DATA``: ``DETECT`` (a relock) if ``sd`` is low, else stay.
#. Acquiring, acquisition timer expired (``acq_timer >= acq_limit``):
   ``FAIL``, cause ``LIMIT``.
#. Acquiring in a state other than ``DETECT``, ``sd`` low: ``DETECT`` (a relock).
#. ``FFE``, ``aid`` low, ``second_pass`` low, ``blind_words`` not 0 and
   ``adapt_freeze_i[FFE]`` low: ``FREQ`` (the second pass).
#. Acquiring, the step's condition holds: the next state of the table.
#. ``PHASE``, ``timeout[3]`` is not 0 and ``step_timer >= timeout[3]``:
   ``FREQ`` (a new search, no failure).
#. Acquiring in another state, the step's timeout is not 0 and
   ``step_timer >= timeout[i]``: ``FAIL``, cause ``STEP``.
#. Otherwise stay.

A step entered at edge E with a timeout T other than 0 therefore fails at edge
E+T+1 at the latest, and ``PHASE`` returns to ``FREQ`` at edge E+T+1 at the
latest. A timeout of 0 turns the step's own timeout off, and the acquisition
limit still bounds the step.

``rearm`` is set when signal detect was low at some sample from the one before
the failing edge on:

.. code-block:: text

   rearm' = not sd or (rearm and next state is FAIL)

so a signal that returns on the failing edge itself, or at any later edge,
leaves ``FAIL``, while a signal that stayed present through the failure must
drop and return first. Loss of signal alone never leaves ``FAIL``.

Timers
------

.. list-table::
   :header-rows: 1

   * - Timer
     - Width
     - Rule at each edge
   * - ``step_timer``
     - 16
     - 0 on an edge that enters a state (any change of state, a relock, a
       restart) and on every edge whose next state is ``IDLE``, else plus
       one, saturating at 65535
   * - ``acq_timer``
     - 32
     - 0 when the next state is ``IDLE`` or ``DATA``, on a restart and on
       leaving ``FAIL``; else plus one, saturating, on every edge taken in
       an acquiring state (a relock and the edge that enters ``FAIL``
       included); else it holds

The acquisition timer counts the edge that enters ``FAIL`` and then holds, so
a failure at the limit shows ``acq_limit`` + 1 until the lane leaves. The
count does not wait for the next-state decision, which keeps the timer's
increment off the decision's timing path. It is 0 throughout ``DATA``, so a relock from data mode
gets the whole limit again.

Bound. Acquisition entered at edge E0 with the timer cleared reaches ``DATA``
or ``FAIL`` by edge E0+``acq_limit``+1, whatever signal detect, the settled
flags and the lock indication do, unless software restarts or disables the
sequencer or a reset intervenes. A relock from data mode starts a new bound
from its own edge.

Requests that meet
------------------

.. list-table::
   :header-rows: 1

   * - Requests on one edge
     - Outcome
   * - restart and acquisition expiry
     - restart, no failure, no interrupt
   * - restart and loss of signal
     - restart, no relock strobe
   * - restart in ``FAIL``
     - ``DETECT``, timers cleared, ``failed`` clears
   * - acquisition expiry and loss of signal
     - ``FAIL`` with cause ``LIMIT``, interrupt, no relock strobe
   * - acquisition expiry and a step's end
     - ``FAIL`` with cause ``LIMIT``
   * - loss of signal and a step timeout
     - relock to ``DETECT``, no failure
   * - a step's end and its timeout
     - the next step
   * - phase lock and the ``PHASE`` timeout
     - ``FFE``
   * - the end of the aid and the FFE group's settled flag
     - ``FREQ`` (the second pass)
   * - the end of the aid and loss of signal
     - relock to ``DETECT``, ``second_pass`` stays 0
   * - loss of signal and the ``PHASE`` timeout
     - relock to ``DETECT``
   * - acquisition expiry and the ``PHASE`` timeout
     - ``FAIL`` with cause ``LIMIT``
   * - loss of signal in ``FAIL``
     - no change
   * - signal detect rising in ``FAIL`` (or on the failing edge)
     - ``DETECT`` at the first edge in ``FAIL`` with ``sd`` high,
       acquisition timer cleared
   * - ``enable`` low and anything
     - ``IDLE``
   * - relock and a bank swap
     - both take effect, because the sequencer never touches the banks

What each state drives
----------------------

While ``enable`` is high the outputs below change at the edge that enters a
state, and in ``FFE`` also at the edge after which the step timer reaches
``blind_words``. They come from a register of the modes, loaded at every edge
from the next state and, in ``FFE``, from the next step timer:

.. code-block:: text

   aid' = (next state is FFE) and not second_pass and (next step_timer < blind_words)

so the engine's controls start at a flop. ``blind_words`` is the value
sampled at that edge. The CDR columns reach ``cdr_ctrl_o`` through the drive
register (Clock-recovery drive), loaded at the same edge.

.. list-table::
   :header-rows: 1

   * - State
     - data mode
     - agc run
     - freeze (FFE, TARGET, LEVELS)
     - aid
     - CDR freeze
     - CDR fast
     - CDR integral
     - CDR search
   * - ``IDLE``, ``DETECT``, ``FAIL``
     - 0
     - 0
     - 1, 1, 1
     - 0
     - 1
     - 1
     - 0
     - 0
   * - ``AGC``
     - 0
     - 1
     - 1, 1, 1
     - 0
     - 1
     - 1
     - 0
     - 0
   * - ``FREQ``
     - 0
     - 1
     - 1, 1, 1
     - 0
     - 0
     - 1
     - 0
     - 1
   * - ``PHASE``
     - 0
     - 1
     - 1, 1, 1
     - 0
     - 0
     - 1
     - 1
     - 0
   * - ``FFE``, aid on
     - 0
     - 1
     - 0, 0, 0
     - 1
     - 0
     - 0
     - 1
     - 0
   * - ``FFE``, aid off
     - 0
     - 1
     - 0, 0, 0
     - 0
     - 0
     - 0
     - 1
     - 0
   * - ``LEVELS``
     - 0
     - 1
     - 0, 0, 0
     - 0
     - 0
     - 0
     - 1
     - 0
   * - ``TARGET``, ``DATA``
     - state is ``DATA``
     - 1
     - 0, 0, 0
     - 0
     - 0
     - 0
     - 1
     - 0

The sequencer releases all three groups together at the start of ``FFE``.
During the aid the engine's start-up rules move the levels as one scale and
hold the target, so the target starts to adapt when the aid ends, together
with the FFE taps and the levels. On a lossy channel a target held at 0 would
make the FFE equalize the whole channel, and its first post-cursor tap would
run to a large value with no group settling, so the target is not kept for
its own step. ``LEVELS`` and ``TARGET`` then only wait for the settled flags
of their groups, which may already be high.

Every group keeps running once its step is passed. The update hold is

.. code-block:: text

   update_hold = enable and state is DATA and low_density_i

and goes to the gain loop and the sub-ADC loops, so their updates hold on the
words that the clock recovery found below its density floor.

While ``enable`` is low, data mode is ``manual_data_mode_i``, the aid is
clear and ``update_hold`` is 0. The sequencer's adaptation freezes are all
set (1, 1, 1) and the gain loop's run command ``agc_run`` is 0 while
``adapt_manual`` is 0, and the freezes are all clear and ``agc_run`` is 1
while it is 1, with ``adapt_manual`` taken in the current cycle. A lane
without the sequencer therefore holds its gain loop and every adaptation group
after reset, and ``adapt_manual`` hands them to their own register fields.
Signal detect and loss of signal do not depend on ``agc_run``. These commands (``cmd_o``) are a multiplexer on ``enable`` between the
register fields and the modes register (and ``update_hold`` also takes
``low_density_i``), so a read of them shows the values of the current cycle.
After reset they are those of a disabled sequencer with ``adapt_manual`` at
0, every group frozen and the gain loop held.

Clock-recovery drive
--------------------

Eight fields of ``cdr_ctrl_o`` (``manual``, ``freeze``, ``fast``,
``integral_en``, ``search``, ``lock_error``, ``lock_limit`` and
``gain_trim``) come from the drive register, so the clock recovery's gain
paths start at a flop and not at the ``enable`` multiplexer. At every edge
the drive register loads, from the inputs sampled at that edge:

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

``modes'`` is the value that the modes register loads at the same edge (the
modes of the next state, or of ``IDLE`` under the datapath reset), so the
sequencer's CDR modes change at the edge that enters a state, as in the table
above. The derived lock error and trim are computed from the spacing
register (Lock error, Gain trim). A register field, or a change of
``enable`` or ``trim_manual``, that takes effect at edge W reaches the clock
recovery at edge W+1. The other fields of ``cdr_ctrl_o`` (gain shifts and
leads, manual code, density floor, frequency write, search grid, dwell and
the phase-lock window and threshold) are ``cdr_ctrl_i`` of the current cycle
in every state.

The drive register is reset by ``rst_ni`` to the reset values of the
register fields (``manual`` 0, ``freeze`` 0, ``fast`` 1, ``integral_en`` 0,
``search`` 0, ``lock_error`` 24, ``lock_limit`` 1536, ``gain_trim`` 1), which
are what a disabled sequencer passes. It loads at every edge, also during the
datapath reset. ``cdr.EFFECTIVE`` and ``cdr.EFFECTIVE_TRIM`` read it.

Lock error
----------

The frequency search counts a slicer error larger than ``lock_error`` as a
failure. A fixed value passes every grid point on a small signal, so the
sequencer derives it from the learned levels L(0..3) of ``table_i``:

.. code-block:: text

   spacing'   = max(0, min(L(1) - L(0), L(2) - L(1), L(3) - L(2)))    9 bits
   lock_error = (3 * spacing) >> 3                                    8 bits

The spacing is a register of its own, loaded at every edge from the table
before the edge (also during the datapath reset) and reset to 64 by
``rst_ni`` only, the spacing of the reset levels -96, -32, 32 and 96. The
lock error is computed from the spacing register and enters the drive
register while ``enable`` is high, so a change of the table reaches
``cdr_ctrl_o.lock_error`` two edges later. The spacing register keeps the
subtracts and the minimum out of the edge of the trim bounds. At the reset
spacing the lock error is 24, the reset value of the register field.

Gain trim
---------

The gains of the clock recovery's detector scale with the square of the
signal, so the sequencer sets the gain trim from the same spacing s as the
lock error, by the rule of the clock recovery notes (Gains) for the reset
proportional shift of 2:

.. code-block:: text

   (16 + trim) x 2^-2 = 7.5 x (48 / s)^2
   trim = round(69120 / s^2 - 16), halves rounded up, clamped to 0..15

Only the spacings 32 and 96 fall on a half, and both are clamped, so the
rounding of halves never shows. The RTL has no divider. The trim is the
number of the fifteen bounds below that s does not exceed, and the table
lists the result for every spacing.

.. list-table::
   :header-rows: 1

   * - Spacing s
     - Trim
   * - 0 to 47
     - 15
   * - 48
     - 14
   * - 49
     - 13
   * - 50
     - 12
   * - 51
     - 11
   * - 52
     - 10
   * - 53
     - 9
   * - 54
     - 8
   * - 55
     - 7
   * - 56
     - 6
   * - 57, 58
     - 5
   * - 59
     - 4
   * - 60, 61
     - 3
   * - 62
     - 2
   * - 63, 64
     - 1
   * - 65 to 255
     - 0

The bounds are 64, 62, 61, 59, 58, 56, 55, 54, 53, 52, 51, 50, 49, 48 and 47
(trim t needs s at most the t-th bound, the largest s with
s^2 x (31 + 2t) <= 138240).

The trim is computed from the spacing register, like the lock error, and
enters the drive register while ``enable`` is high and ``trim_manual`` is
low, two edges after the table that it follows. At the reset levels (spacing
64) it is 1, the reset value of the register field. The sequencer freezes the
levels from ``IDLE`` to ``PHASE``, so the trim holds its value while the
clock recovery acquires and follows the levels from ``FFE`` on. The rule is
that of a proportional shift of 2 and does not look at the gain fields, so
software that programs other shifts sets ``trim_manual`` and its own trim.
The trim in use, from either source, is readable in ``cdr.EFFECTIVE_TRIM``.

Register fields
---------------

The control fields are in ``nrx_seq_ctrl_t``, and the register block holds
their reset values.

.. list-table::
   :header-rows: 1

   * - Field
     - Bits
     - Reset
     - Description
   * - ``enable``
     - 1
     - 0
     - the sequencer drives the modes, freezes, aid and data mode
   * - ``restart``
     - 1
     - 0
     - strobe, leave any state for ``DETECT`` with both timers cleared
   * - ``timeout[i]``
     - 7 x 16
     - 16384, 4096, 32768, 8192, 32768, 8192, 8192
     - words allowed in step i (``DETECT`` to ``TARGET``), 0 off. A ``PHASE``
       timeout restarts the search, any other is a failure
   * - ``acq_limit``
     - 32
     - 200000
     - words from the start of acquisition to failure
   * - ``blind_words``
     - 16
     - 20000
     - words at the start of ``FFE`` run with the start-up aid, 0 none
   * - ``adapt_manual``
     - 1
     - 0
     - while ``enable`` is low, 0 holds every adaptation group and the gain
       loop, and 1 leaves them to their own register fields. No effect while
       ``enable`` is high
   * - ``trim_manual``
     - 1
     - 0
     - while ``enable`` is high, 1 takes the gain trim from
       ``cdr_ctrl_i.gain_trim`` instead of the derived trim

The ``FREQ`` timeout must cover the clock recovery's survey of the grid and
its approach to the best point (at most 9,984 words at its reset values), and
the ``FFE`` timeout must cover ``blind_words`` and the decision-directed
settling.

Status
------

.. list-table::
   :header-rows: 1

   * - Field
     - Width
     - Description
   * - ``state``
     - 4
     - state code
   * - ``step_timer``, ``acq_timer``
     - 16, 32
     - timers
   * - ``fail_state``
     - 4
     - state in which the last failure happened
   * - ``fail_cause``
     - 2
     - 0 none, 1 a step timeout (``STEP``), 2 the acquisition limit
       (``LIMIT``)
   * - ``failed``
     - 1
     - the state is ``FAIL``
   * - ``fail_event``
     - 1
     - high for one cycle after the edge that enters ``FAIL``, to the
       interrupt
   * - ``relock``
     - 1
     - high for one cycle after an edge at which loss of signal caused a
       relock
   * - ``data_event``
     - 1
     - high for one cycle after the edge that enters ``DATA``

Every status field is a register, so a read shows the state after the
previous edge. ``fail_state`` and ``fail_cause`` keep the last failure until
the next one or a reset.

Reset
-----

``rst_ni`` low, or ``dp_rst_ni`` low at an edge, puts the sequencer in
``IDLE`` with both timers, ``rearm``, ``second_pass``, the failure fields and
the strobes at 0, and the modes register at the modes of ``IDLE``.
The datapath reset is synchronous, so it acts at every edge that samples
``dp_rst_ni`` low, and the first edge that samples it high runs the
transition rules from ``IDLE``. The datapath reset holds the sequencer there
until it is released. The drive and spacing registers are reset by
``rst_ni`` only. Nothing in the sequencer resets the datapath, the banks,
the levels or the codes, so a relock or a failure never moves the latency and
never loses a bank swap.

Verification
------------

.. list-table::
   :header-rows: 1

   * - Check
     - How it is run
     - Result
   * - unit testbench, seeds 1 to 3, and once from a random start state
     - ``make test TESTS='seq_unit*'``
     - every edge matches the reference (commands, CDR control, state,
       timers, failure fields, strobes)
   * - progress bound
     - ``make formal-seq_progress``
     - proved by k-induction at depth 12, limit 0 to 8, every other input
       free on every edge (the locks, the settled flags, the timeouts and
       ``blind_words`` included), and the cover task (depth 20) reaches data
       mode, a failure at the full limit, a relock that keeps the timer, a
       return from failure, an acquisition that runs to the limit, a
       ``PHASE`` timeout back to ``FREQ`` and the second pass from ``FFE``
       back to ``FREQ``. The same task proves the freezes and the gain-loop
       run command while disabled and the driven gain trim against the
       rounded rule of the registered spacing, and the cover task reaches
       both freezes while disabled and the derived trims 0, 7 and 15 (2
       passed, 0 undecided)
   * - synthesis alone, slow corner
     - ``make synth-unit UNIT=nrx_seq``
     - 1,749 cells, worst slack +262.8 ps endpoint and +290.1 ps layout
       estimate (the acquisition timer increment)

The reference in the testbench is written from this page. Directed sections
cover an unattended startup with an aid of 25 words during which the FFE group
already reports settled (the aid must be on for exactly 25 cycles, the first
``FFE`` visit must last 26 cycles and return to ``FREQ`` once, and the second
visit, without the aid, 8), each group frozen by software in turn (its step must last
exactly one edge), a phase lock that fails twice (each ``PHASE`` visit must
end after 41 edges at a timeout of 40, back in ``FREQ`` with no failure and
the acquisition timer still counting, and the third visit locks), a late transmitter (failure exactly
``acq_limit`` + 1 edges after the start, held for 500 words, then data mode
after the signal returns with no reset or restart), an intermittent signal
that relocks every 37 words and must fail exactly at the limit with one
failure event, expiry on the same edge as loss of signal, a signal that rises
on the failing edge, restart and expiry on one edge, and loss of signal with a
step timeout on one edge. A start-up whose first search reports a best count
within the lock limit must skip the aid and the second search (no aid cycle,
one ``FFE`` visit of 8 cycles). A sweep of the level table over every spacing from
-3 to 85 checks the driven trim against the rounded rule in real arithmetic
(and 14 at a spacing of 48 and 1 at 64, the values of the clock recovery
notes), and short sections check ``trim_manual`` and ``adapt_manual`` with the
sequencer enabled and disabled. A random section of 60,000 edges follows, in
which both fields also toggle, and every state must be visited.

The proof harness (``dv/formal/seq_progress``) counts the edges since the
acquisition started, independently of the sequencer's own timer, and checks
that the state has left ``DETECT`` to ``TARGET`` once the count exceeds the
largest limit programmed since the start. The same check is bound into the
unit as a concurrent assertion in simulation. A bank swap on the same word as
a relock cannot be shown at the unit, because the sequencer has no bank
input, and is left to the top-level tests.
