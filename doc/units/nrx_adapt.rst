nrx_adapt
=========

The adaptation engine is one sign-sign LMS loop shared in time by three
groups: the FFE taps, the target A and the four levels. Every word gives it
one slot, at a position that moves by one slot a word, and one group, in a
fixed rotation. From that slot it forms the error of the equalized sample
against the reference of the tentative decisions, and the group of the word
takes one sign-sign step in its accumulators. The FFE taps reach the shadow
bank in bursts at a programmed interval, each ending with a swap request, and
every level or target step is written to ``nrx_levels``. The engine never
stalls the datapath and takes a new word on every edge.

From the reset coefficients the eye of a lossy channel is closed and the
reset levels are far from the real ones, so a decision-directed start
collapses the inner levels. A start-up mode (``ctrl_i.blind``) therefore
replaces the decision-directed error for the taps and the levels: the taps
follow a reduced-constellation error that needs no decision, and the four
levels move together as one scale toward the spread of the samples, while the
target holds. The sequencer runs it for a programmed time before the
decision-directed steps. A gear gives each group a larger step for its first
updates after a load.

The engine is the same in both builds. In LR the target is the MLSE target,
in LL it is the DFE tap, and in both it is the one register A of
``nrx_levels`` (a = A/128).

Notation
--------

T is ``CFG.taps``, pre is ``CFG.pre_taps``, post = T-1-pre and P is
``CFG.par``. Tap t of the FFE multiplies x(k+pre-t). Tap pre is the main cursor
and tap pre-1 the first pre-cursor tap. These two are the held taps and every
other tap below T is an adapted tap. The adapted taps, in increasing index,
are numbered i = 0 to M-1 with M = T-2 (22 in LR, 10 in LL).

For a value v, ``sgn(v)`` is +1 when v > 0, 0 when v = 0 and -1 when v < 0.

Edges are counted per word as in the architecture notes: the corrected word x
of word n is on ``x_i`` before its edge 3, y is on ``y_i`` after edge 5, the
tentative decisions d are on ``dec_i`` after edge 7, and
``low_density_i`` describes word n after its edge 9.

Slot and group of a word
------------------------

Two counters advance at every edge at which ``dp_rst_ni`` is high and are
held at 0 while it is low: the slot counter s, modulo P, and the turn counter
g, modulo 3. Word n takes the values they hold before its edge 4, and keeps
them to the end of the pipeline. The group of turn 0 is the FFE group, turn 1
the target group and turn 2 the level group (``nrx_group_e``). After a
datapath reset, the word whose edge 4 is the first edge with ``dp_rst_ni``
high has slot 0 and the FFE group. Because 3 and P have no common factor,
each group sees every slot once in 3P words.

Both counters advance on invalid words too. A turn that falls on an invalid
or low-density word, or on a group that is not loaded, is lost, and the
group waits for its next turn.

Error and x signs
-----------------

For word n with slot k = s(n):

.. code-block:: text

   d1    = d(k)                 tentative decision of the slot
   d0    = d(k-1)               for k = 0, the seed below
   r     = reference[d0][d1]    10 bits signed, the table held after edge 8
   e     = y(k) - r             11 bits signed, exact
   lsign = sgn(level[d0])       the level of the same table
   xs(t) = sgn(x(k+pre-t))      for every tap t, from the x words of n-1, n, n+1

``reference`` and ``level`` are the fields of ``table_i`` held in the cycle
before edge 9 of the word, so r is L(d1) + ((A·L(d0) + 64) >>> 7) of that
table. The seed for k = 0 is the last decision d(P-1) of the last valid word
on ``dec_i`` before word n since the datapath reset, and 0 if there was none,
as in the DFE. Word n's own decisions update the seed at its edge 8, after
it has been used.

The x history is the word as the FFE takes it. A sample of a word whose
``x_i.valid`` was low, and every sample before the first valid word after a
datapath reset, counts as 0, so its sign is 0. The x samples of slot k come
from word n-1 (the last post samples), word n and word n+1 (the first pre
samples), exactly the samples that the FFE multiplied into y(k).

Update
------

The update of word n is applied at its edge 10. It is applied when all of
these hold:

- ``dec_i.valid`` of word n was high,
- ``low_density_i`` was low before edge 10 (word n had enough transitions),
- the group of the word is loaded (see Freeze and ownership) and still runs
  before edge 10.

An applied update changes the group of the word as follows, where ``step`` is
``2^(15 - shift)`` accumulator LSBs (1/2^shift of one coefficient LSB), with
the shift of the group from the gear (``ctrl_i.step[g]`` once the gear is over):

.. list-table::
   :header-rows: 1

   * - Group
     - Accumulators changed
   * - FFE
     - every adapted tap t: ``C(t) = sat(C(t) - sgn(e)·xs(t)·step)``
   * - target
     - ``Acc_A = sat(Acc_A + sgn(e)·lsign·step)``
   * - levels
     - the level of the decision only: ``Acc_L(d1) = sat(Acc_L(d1) + sgn(e)·step)``

These are the decision-directed rules, used when ``ctrl_i.blind`` was 0 before
edge 9 of the word (see Start-up mode for the other case).

A word with e = 0, or a tap with xs(t) = 0, changes nothing, but the update
still counts as applied (it counts toward the settle window and the gear and,
for the levels and the target, is written to ``nrx_levels``). The step shift
(see Gear) is read one edge ahead, before edge 9 of the word, so a step
written at edge W is first used by an update at W+2.

Start-up mode
-------------

``ctrl_i.blind`` is read before edge 9 of the word, like the step. When it
was 1 there, the word's update follows the rules below instead of the table
above. The conditions for applying an update are unchanged, except that a
target turn is never applied in start-up mode: it is lost like a turn on an
invalid word, writes nothing and counts toward neither the settle window nor
the gear.

.. code-block:: text

   z     = e + level[d1]              13 bits signed, exact (= y(k) - aL(d0))
   T     = threshold[0] if z < 0, else threshold[2]   8 bits signed, of the same table
   sato  = sgn(z - T)
   gain  = sgn(e) if d1 >= 2, else -sgn(e)

``threshold`` is the field of ``table_i`` held before edge 9, like
``reference`` and ``level``. Note that z = 0 takes ``threshold[2]``.

.. list-table::
   :header-rows: 1

   * - Group
     - Accumulators changed in start-up mode
   * - FFE
     - every adapted tap t: ``C(t) = sat(C(t) - sato·xs(t)·step)``
   * - target
     - none (the turn is lost)
   * - levels
     - all four: ``Acc_L(0) = sat(Acc_L(0) - 3·gain·step)``,
       ``Acc_L(1) = sat(Acc_L(1) - gain·step)``,
       ``Acc_L(2) = sat(Acc_L(2) + gain·step)``,
       ``Acc_L(3) = sat(Acc_L(3) + 3·gain·step)``

The tap rule is the sign-sign Sato error: a sample outside the outer
threshold of its sign is pushed inward and one inside it outward. The level
rule keeps the outer levels at three times the inner ones (from a start with
that ratio, such as the reset levels) and scales all four up when the sample
lies beyond the reference of its decision, away from zero, and down when it
lies inside it. Tied
this way the outer levels cannot be abandoned while the inner ones collapse,
which is what defeats the decision-directed start, and on an open eye the
scale rests with every level at its cluster. The scale does not follow the
median of ``|z|``, because on an open eye that median may lie anywhere
between the inner and the outer cluster, and the thresholds would then wander
into a cluster. An applied start-up update of the level group writes level
m = s(n) mod 4 (the low two bits of the word's slot), not the
level of the decision (see Level and target writes). The slot moves by three
between two level turns, so consecutive level turns write the four levels in
turn.

The mode changes nothing else: ownership, loading, bank bursts and the settle
rule are the same. The large-error flag of the settle rule (see Settle status)
uses the decision-directed error e in both modes.

Gear
----

Each group counts its applied updates since its load in a 16-bit gear count
G(g). G(g) is 0 after the load edge and after every edge at which the group is
unloaded, adds one at every applied update of the group and stops once it
reaches 2^15. The update of word n of group g uses the step shift

.. code-block:: text

   shift = ctrl_i.gear_step      if ctrl_i.gear_length != 0 and G(g) < 2^gear_length
           ctrl_i.step[g]        otherwise

with G(g), ``gear_length``, ``gear_step`` and ``step[g]`` all as they stood
before edge 9 of the word. Because one group updates at most every third
edge, G(g) before edge 9 is also G(g) before the update's own edge 10. With
``gear_length`` = 0 the gear is off. The gear restarts at every load, so
a sequencer freeze and release gives the group a new gear.

Accumulators
------------

Every accumulator is signed two's complement with 15 fraction bits on top of
the integer coefficient, and saturates at the limits of its width. The
integer part is ``floor(Acc / 2^15)``, which is what the engine writes and
reports.

.. list-table::
   :header-rows: 1

   * - Accumulator
     - Integer width
     - Total width
     - Range of the integer part
   * - C(t), one per adapted tap
     - 10 (coefficient LSB, 1.0 = 256)
     - 25
     - -512 to 511
   * - Acc_A
     - 9 (A LSB, a = A/128)
     - 24
     - -256 to 255
   * - Acc_L(m), m = 0 to 3
     - 8 (y LSB)
     - 23
     - -128 to 127

``sat`` clamps the exact sum to the accumulator's range, -2^(W-1) to
2^(W-1)-1 for total width W, so the top value has an all-ones fraction.

Freeze and ownership
--------------------

Group g runs while ``run(g) = dp_rst_ni and not ctrl_i.freeze[g] and not
seq_freeze_i[g]`` holds, so the effective freeze of a group is its software
freeze bit OR the sequencer's freeze. ``seq_freeze_i`` is the sequencer's
``cmd_o.adapt_freeze``. While the sequencer is enabled it is the freeze of
its current state. While it is disabled it freezes every group, unless
``seq.CTRL.ADAPT_MANUAL`` is 1, in which case it freezes none and the
software bits decide alone. ``owns_o[g]`` is registered: after edge E it is
``run(g)`` as it stood before E. The register block refuses an APB write to
the values of group g (shadow-bank taps for the FFE group, ``LEVEL[m]`` for
the levels, ``TARGET`` for the target) whose transfer completes at an edge W
with ``owns_o[g]`` high before W. ``stat_o.running`` equals ``owns_o``.

Let U be the edge after which ``owns_o[g]`` rises. The group waits four edges
so that every APB write and swap accepted before it has reached the unit's
state and its tables, and at edge U+4 (the load edge) it loads:

- C(t) from ``active_i[t]`` (the active bank held after U+3),
- Acc_A from ``table_i.target`` and Acc_L(m) from ``table_i.level[m]`` (the
  table held after U+3),

each as the integer value with a zero fraction. From then on the group is
loaded. An update of the group that falls on the load edge is dropped, so the
first update applied is at U+5 or later. The values written after an
unfreeze therefore start from the values in use and move only by the group's
own steps, and an unfreeze never steps a coefficient. Note that one downward
step from a zero fraction already lowers the integer part by one.

When ``run(g)`` is low before an edge F, the group is unloaded at F: no
update is applied and nothing is loaded at F, ``owns_o[g]`` falls after F,
every strobe of the group presented after F is low, a bank burst in progress
ends without its swap, and the bank timer is 0 after F with no burst started
at F. The accumulators keep their values while frozen and are not read again
until the next load.

A datapath reset (``dp_rst_ni`` low) holds every group frozen. It also
clears the valid bits of the engine's own pipeline (x words, decisions and
the word at edges 8 and 9) and the seed. In the lane no valid word reaches
the engine during a datapath reset or in the words just after it, so the
rules above hold unchanged. A datapath reset asserted after edge R drops
ownership after R+1, and after its release the group loads four edges after
ownership returns.

Bank writes and swap
--------------------

While the FFE group is loaded, a bank timer counts edges. It is 0 after the
load edge and after every burst start, and otherwise adds one at every edge
(saturating at 65535). With ``I = max(ctrl_i.bank_interval, M)``, a burst
starts at edge B when the timer before B is I-1 or more, that is I edges
after the load or after the previous start. ``bank_interval`` is read before
each edge.

At B the engine copies the integer parts of all C(t) as they stood before B
(an update applied at B is not in the copy). It then presents one write on
``bank_o`` after each edge B to B+M-1: after edge B+i it presents
``write = 1``, ``tap`` = the FFE tap index of adapted tap i (i below pre-1,
i+2 from there on) and ``value`` = its copied integer part. With the last
write (after B+M-1) it also presents ``swap = 1``. The FFE therefore writes the adapted taps at edges B+1 to B+M and loads
the active bank from the shadow bank at B+M, the last write included. The
first word equalized with the new bank is the word whose edge 3 is B+M. The
held taps are never written, so they keep the shadow values software wrote.
With I = M a new burst starts at B+M, on the edge that takes the previous
swap.

A burst is cut when the FFE group is unloaded (see above). The taps already
written stay in the shadow bank and no swap is requested. ``bank_o`` is all
zero whenever no burst runs.

An APB swap and the engine's swap on the same edge make one swap in the FFE.
An APB swap while the group runs is taken and copies the shadow bank as it
stands, which holds the engine's last writes.

Level and target writes
-----------------------

Every applied update of the level group presents, after its edge 10,
``level_write[m] = 1`` and ``level_value`` = the new integer part of
Acc_L(m), where m is d1 for a decision-directed update and s(n) mod 4 for a
start-up update. The other levels that a start-up update moved are written at
their own later turns, so the table follows the accumulators within four
level turns. Every applied update of the target group presents
``target_write = 1`` and ``target_value`` = the new integer part of Acc_A.
All other fields of ``levels_o`` are zero. ``nrx_levels`` registers the value
at the next edge S (edge 11 of the word), and its whole table changes after
S+2, so the first word whose decisions use it is the word whose edge 6 is S+3.
Only one group updates per word, so a level and the target are never written
on one edge.

Settle status
-------------

``stat_o.settled[g]`` tells the sequencer that group g has stopped moving and
that its eye is open. While the group is loaded, every applied update of the
group counts. The settle window is ``2^ctrl_i.settle_window`` applied updates.
A window is good when no integer part of the group moved by more than
``settle_limit`` across it, it held few large errors and the levels in use are
spread evenly, and ``settled`` needs ``settle_count`` good windows in a row.
After the load edge the count, the large-error count and the streak are 0, the
reference copy holds the loaded integer parts and ``settled`` is 0.

Every word carries a large-error flag, set when ``4·|e| > level[2] -
level[1]`` for the decision-directed error e and the levels of the table held
before edge 9, that is when the error exceeds a quarter of the inner level
spacing. The inner spacing here and the three spacings of the level test
below are the exact 9-bit differences of the package function
``nrx_level_spacing``, which the sequencer's lock error also uses. An applied update adds its flag to the group's 16-bit large-error
count.

An applied update at edge E closes the window when the count before E is
``2^settle_window - 1`` or more (``settle_window`` read before E). The count
then restarts at 0, and otherwise it adds one. The count is 16 bits and
never wraps, because a window closes by 2^15 updates. At E the large-error
count of the window, including the update at E, is kept as W_large and the
large-error count restarts at 0. At E+1, with every field read before E+1:

.. code-block:: text

   still   = no integer part of the group (every adapted tap, A, or all four
             levels) held before E+1 differs from its reference copy by more
             than settle_limit
   even    = every spacing s(m) = level[m+1] - level[m], m = 0 to 2, of the
             table held before E+1 is above 0, and 2·s(i) >= s(j) for all i, j
   good    = still and (settle_errors = 0 or
                        (W_large <= (2^settle_window >> settle_errors) and even))
   streak  = good ? min(streak + 1, 15) : 0             4 bits
   settled = good and streak >= settle_count            streak after E+1

and the reference copy takes those integer parts. The shift is done in 16
bits, so a ``settle_errors`` above ``settle_window`` allows no large error,
and ``settle_errors`` 0 turns both the large-error and the level test off. The
level test rejects a lane stuck on an uneven constellation, where the
coefficients stand still and the slicer errors are small although most
decisions are wrong (seen in a 30 dB run from a target programmed to 128,
which ended on the levels -45, -29, 30 and 46). ``settle_count`` 0 and 1
both need one good window. With ``settle_count`` at most 1 and
``settle_errors`` 0 the rule is the plain movement test. The group cannot
update at E+1, because its turns are three edges apart. ``settled``, the
counts and the streak are cleared at every edge at which the group is
unloaded, and a window that closed at E is dropped when the group is unloaded
at E+1.

The same rule holds in start-up mode. While the eye is closed the
decision-directed error is large on most words, so ``settled`` stays low
unless ``settle_errors`` is 0, and it can rise once the start-up rules have
opened the eye.

Reset
-----

``rst_ni`` (the synchronized port reset) clears every control register.

.. list-table::
   :header-rows: 1

   * - State
     - After ``rst_ni``
     - During a datapath reset
   * - ``owns_o``, loaded flags, load counters, bank timer, burst
     - 0, no burst
     - cleared one edge after ``dp_rst_ni`` falls
   * - C(t)
     - integer 0, fraction 0 (the reset bank)
     - kept
   * - Acc_A
     - 0
     - kept
   * - Acc_L(0..3)
     - -96, -32, 32, 96, fraction 0
     - kept
   * - settle counts, large-error counts, streaks, ``settled``, gear counts
     - 0
     - cleared one edge after ``dp_rst_ni`` falls
   * - reference copies
     - 0
     - kept, and taken again at the next load before any window closes
   * - slot and turn counters, valid pipeline, seed
     - 0
     - 0 while ``dp_rst_ni`` is low
   * - ``bank_o``, ``levels_o`` strobes
     - 0
     - 0 from one edge after ``dp_rst_ni`` falls

The register block resets the software ``freeze`` bits to 0. After reset
the disabled sequencer holds every group frozen through ``seq_freeze_i``, so
the lane behaves as it did without the engine until the sequencer is enabled
and releases a group, or software sets ``seq.CTRL.ADAPT_MANUAL`` and runs
the groups by their software bits. The step and settle resets of the
register table below are the settings of the unit closed-loop tests (see
Start-up results), so software need not write them.

Target range
------------

A is 9 bits signed with 7 fraction bits, so a covers -2 to 255/128. The joint
design of taps and target in the floating-point model puts the optimum a of
the 30 dB channel near 1 and above 1 at high SNR, past the old 8-bit range
that ended at 127/128. The table widths of ``nrx_levels`` follow. a·L(h)
needs 10 bits and the references and speculative thresholds stay within
their 10 bits (at most 384 in magnitude). The MLSE metric bound rests on the
branch metric saturation alone, so ``NRX_BM_W`` and ``NRX_METRIC_W`` are
unchanged.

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
     - synchronized port reset
   * - ``dp_rst_ni``
     - in
     - logic
     - datapath reset, asserted and released at an edge
   * - ``x_i``
     - in
     - ``x_word_t``
     - corrected word as the FFE takes it, word n before its edge 3
   * - ``y_i``
     - in
     - ``y_word_t``
     - equalized word, after edge 5
   * - ``dec_i``
     - in
     - ``dec_word_t``
     - tentative decisions of ``nrx_dfe_la``, after edge 7
   * - ``table_i``
     - in
     - ``nrx_level_table_t``
     - level tables of ``nrx_levels``
   * - ``low_density_i``
     - in
     - logic
     - ``cdr_stat.low_density``, the word after its edge 9
   * - ``active_i``
     - in
     - logic [NRX_MAX_TAPS-1:0][NRX_COEF_W-1:0]
     - ``ffe_stat.active``
   * - ``ctrl_i``
     - in
     - ``nrx_adapt_ctrl_t``
     - register fields
   * - ``seq_freeze_i``
     - in
     - logic [NRX_GROUPS-1:0]
     - sequencer freeze per group, ORed with the software freeze
   * - ``bank_o``
     - out
     - ``nrx_bank_req_t``
     - to ``nrx_ffe`` ``bank_adapt_i``
   * - ``levels_o``
     - out
     - ``nrx_levels_ctrl_t``
     - to ``nrx_levels`` ``adapt_i``
   * - ``owns_o``
     - out
     - logic [NRX_GROUPS-1:0]
     - group runs and owns its values; bit FFE to ``nrx_ffe`` ``adapt_owns_i``
   * - ``stat_o``
     - out
     - ``nrx_adapt_stat_t``
     - status

Registers
---------

The register block builds these fields on ``nrx_adapt_ctrl_t`` and
``nrx_adapt_stat_t``. Every status field is a registered output of the unit.

.. list-table::
   :header-rows: 1

   * - Field
     - Width
     - Reset
     - Access
     - Description
   * - ``freeze[g]``
     - 1 each
     - 0
     - RW
     - software freeze of group g
   * - ``step[g]``
     - 4 each
     - 4
     - RW
     - step shift of group g, a step of 2^-step coefficient LSB
   * - ``bank_interval``
     - 16
     - 256
     - RW
     - edges between bank burst starts, at least M
   * - ``settle_window``
     - 4
     - 8
     - RW
     - log2 of the applied updates in a settle window
   * - ``settle_limit``
     - 4
     - 2
     - RW
     - largest integer move in a good window
   * - ``settle_count``
     - 4
     - 4
     - RW
     - good windows in a row for ``settled``
   * - ``settle_errors``
     - 4
     - 4
     - RW
     - a good window has at most 2^(settle_window - settle_errors) large errors, 0 off
   * - ``blind``
     - 1
     - 0
     - RW
     - start-up mode, ORed with the sequencer's start-up bit in ``nrx_top``
   * - ``gear_step``
     - 4
     - 3
     - RW
     - step shift of every group while its gear runs
   * - ``gear_length``
     - 4
     - 12
     - RW
     - the first 2^gear_length applied updates after a load take ``gear_step``, 0 off
   * - ``running[g]``
     - 1 each
     - 0
     - R
     - ``owns_o[g]``
   * - ``settled[g]``
     - 1 each
     - 0
     - R
     - group g settled in its last window
   * - ``tap[t]``
     - 10 each
     - 0
     - R
     - integer part of C(t); 0 for the held taps and for t of T or above
   * - ``level[m]``
     - 8 each
     - -96, -32, 32, 96
     - R
     - integer part of Acc_L(m)
   * - ``target``
     - 9
     - 0
     - R
     - integer part of Acc_A

Pipeline
--------

.. list-table::
   :header-rows: 1

   * - Edge
     - Registered
   * - 3
     - signs of x of word n
   * - 4
     - s(n), g(n), signs of x of word n+1
   * - 5
     - the T signs xs(t) of the slot
   * - 6
     - y(k)
   * - 8
     - d(k), d(k-1), valid, seed
   * - 9
     - the signed step of every accumulator, from sgn(e), xs(t), lsign, the
       start-up signs and the shift of the gear, the written level index,
       the start-up bit and the large-error flag
   * - 10
     - accumulators, ``levels_o``, settle, large-error and gear counts
   * - 11
     - ``settled`` and the streak, when a window closed at 10

Verification
------------

The unit testbench (``dv/units/adapt``, tests ``adapt_unit_*``) keeps a
reference model of this note, which records every input by the edge it sits
before and computes the engine's state after each edge from those records.
It compares ``bank_o``, ``levels_o``, ``owns_o`` and the whole status on
every cycle in every run. The tests run at ``NRX_CFG_LR_P8``,
``NRX_CFG_LL_P8``, ``NRX_CFG_LL_P4`` (random only) and at P = 128 in both
builds.

.. list-table::
   :header-rows: 1

   * - Tests
     - What they drive
   * - ``adapt_unit_random*``
     - random x, y, decisions, tables and active banks, low-density words,
       freezes from both sources, steps, intervals, settle fields, start-up
       mode and gear fields, datapath resets and a port reset. The run fails
       unless every group loaded and updated, bursts completed and were cut,
       every accumulator saturated, ``settled`` rose and fell, an update was
       held on a low-density word, the taps and the levels took start-up
       updates and the target none, the gear ran and ended, a window failed
       on its large errors alone and a good window waited for its streak.
   * - ``adapt_unit_converge*``
     - the engine in a closed loop with ``nrx_ffe``, ``nrx_levels`` and
       ``nrx_dfe_la`` on PAM4 through an ISI channel made in the testbench
       (1, 0.45, 0.2, 0.1 at 22 LSB, or 1, 0.45, 0.1 at 26 LSB for the
       two-post-tap size, with 1 LSB of white noise). The ``_loss`` lines
       take instead the symbol-spaced pulse of the lane's channel model at
       12, 22 and 30 dB, typed into the testbench, with the first pre-cursor
       tap programmed as software would. The lane first runs frozen at the
       reset coefficients and must show symbol errors there. Every group then
       adapts from the reset values at once (the 22 and 30 dB lines and
       ``_startup`` lines start with 20,000 or 10,000 words in start-up mode,
       and the ``_sequencer`` line releases the groups in the sequencer's
       order, each until it settled). The ``_aid_open`` lines put the
       converged lane into start-up mode for 10,000 words, and no block of
       them may reach the drift phase. The last 5,000 words must have no symbol
       error and an error rms below 3 LSB, every group must report settled at
       the end, and no group may report settled in a block of 1,000 words
       whose symbol error rate is above 1e-3.
   * - ``adapt_unit_track*``
     - the same closed loop on the 22 and 30 dB pulses, started from the
       floating-point model's joint design for the channel (taps, levels and
       target typed in). The lane runs frozen for 3,000 words and then adapts
       every group for six windows of 3,000 words. The last window may have
       neither a larger error rms nor more symbol errors than the frozen one.
   * - ``adapt_unit_directed*``
     - the closed loop with an emulated register block: a write refused on
       each group while it runs, a strobe that reaches the FFE while it is
       owned and changes nothing, a register swap on the edge of the engine's
       swap giving one swap, an unfreeze after software moved every adapted
       tap, a level and the target by 25 to 40 LSB with no written value
       more than 1 LSB from the software value, a level write accepted on the
       edge at which ownership rises and then loaded, and the held taps
       keeping their software values.

The proof ``ffe_no_mix_adapt`` (``make formal-ffe_no_mix``) runs the FFE
no-mix checker with this engine as the adaptation writer at
``NRX_CFG_LL_P8``, as the FFE notes describe, with every control field of
the engine (start-up mode, gear and settle fields included) a free input.
Both its tasks pass (bounded to depth 12, k-induction at depth 6).

Start-up results
----------------

The unit closed loop (``make test TESTS='adapt_unit_converge*'``) gives these
figures at P = 128 with steps 4, a settle window of 256 updates, a limit of 2,
four good windows and at most 16 large errors a window. A block is 1,000
words, and the drift phase is every block with a symbol error rate above 1e-3.

.. list-table::
   :header-rows: 1

   * - Test
     - Start
     - Last drift block
     - First settled (FFE, target, levels)
     - Last 5,000 words
   * - ``adapt_unit_converge_loss12``
     - decision directed, every group
     - 35
     - 40,709, 39,942, 39,940 words
     - no error, rms 1.35 LSB
   * - ``adapt_unit_converge_loss12_startup``
     - 20,000 words in start-up mode
     - 20
     - 25,349, 24,609, 23,812 words
     - no error, rms 1.25 LSB
   * - ``adapt_unit_converge_loss22``
     - 20,000 words in start-up mode
     - 24
     - 32,261, 29,217, 28,420 words
     - no error, rms 1.44 LSB
   * - ``adapt_unit_converge_ll_loss22``
     - low-latency engine, 20,000 words in start-up mode
     - 24
     - 32,261, 28,449, 28,420 words
     - no error, rms 1.52 LSB
   * - ``adapt_unit_converge_loss22_sequencer``
     - the sequencer's order, 20,000 words in start-up mode (gear 2 for
       8,192 updates)
     - 22
     - 27,653, 30,729, 25,348 words
     - no error, rms 1.50 LSB
   * - ``adapt_unit_converge_loss30``
     - 20,000 words in start-up mode
     - every block
     - never
     - symbol error rate 0.37 (known failure)
   * - ``adapt_unit_converge_loss30_main128``
     - main cursor 128, first pre-cursor tap -88, 20,000 words in start-up
       mode
     - every block
     - never
     - symbol error rate 0.47 (known failure)

No group reported settled in a drift block of any of these runs. Words are
counted from the release of the groups. The ``_sequencer`` line keeps the
taps and the levels running through the start-up part and after it, and then
releases the target. Its FFE group settles soon after its gear ends (2^13
updates, 24,576 words). With gear 3 for 2^12 updates the same start settled
at 36,101 words. A gear restarts at every load, so a sequencer that freezes
and reloads the group after the start-up part gets a new gear there. The line
``adapt_unit_converge_loss22_plain_settle`` repeats the 22 dB start with the
plain movement rule (``settle_count`` 1, ``settle_errors`` 0): the level group
then reports settled after 3,076 words, while the symbol error rate is still
about one half, and a group reports settled in 32 drift blocks. The line
passes only if that check fires.

Start-up mode on an open eye costs a few symbols, because the sign-sign Sato
rule pushes the taps slightly inward. A converged lane put into start-up mode
for 10,000 words lost 3 symbols on the short channel
(``adapt_unit_converge_p128_aid_open``) and 1 on the 12 dB pulse
(``adapt_unit_converge_loss12_aid_open``) out of 1,280,000, with no block in
the drift phase, and the decision-directed steps after it returned to no
error.

Known limits
------------

The 30 dB pulse does not converge from the reset coefficients. With the main
cursor at 256 and the first pre-cursor tap held at -177, the cursor of the
equalized pulse is 0.46 of the channel's, about 4 LSB. The floating-point
model's design reaches its eye only with the first post-cursor tap at the top
of its range (511), which lifts the cursor through the channel's pre-cursor,
and neither error drives that tap there from zero: at the end of the run that
tap is at -89 and the levels at -11, -2, 6 and 13. Other runs of the same test
ended no better. With the target programmed to 128 before a 20,000-word
start-up phase (``+target0=128``) the lane ended at a = 128/128 on the evenly
spread levels -114, -37, 37 and 112 with a slicer error of 7.2 LSB rms, while
three decisions in four were wrong, and every group reported settled. With a
near 1 the decisions can follow another symbol sequence that fits the same
samples equally well, and no test on the slicer error or the levels can tell
that apart, so the settle rule does not catch it. With the target at 64 and
a 40,000-word start-up phase it also ended at 0.37. With the levels programmed to
the design's -41, -14, 14 and 41 (``+outer0=41``), the target at 127 and the
taps adapted alone from the reset bank it ended at 0.50. Started from the design,
the 30 dB lane still has symbol errors (``adapt_unit_track_loss30``, 2,012 in
384,000 symbols in its last window), so the test's error-free criterion is
out of reach at 1 LSB of noise in any case.

A lower main cursor does not help the start from reset either. The design
scaled so that no tap clips has its main cursor near 100 and a positive first
post-cursor tap. With the main cursor at 128 and the first pre-cursor tap
scaled to -88 (``adapt_unit_converge_loss30_main128``) the engine drives the
first post-cursor tap to -59 instead, the levels shrink to -4, 0, 4 and 6 on
the unit channel's 9-LSB cursor, and the run ends at a symbol error rate of
0.47. The same start at a main cursor of 96 ended at 0.59.

The converge lines program the held first pre-cursor tap as software would
(-26 at 12 dB, -84 at 22 dB). Left at its reset value of 0, with the same
start-up phase, the 12 dB pulse still ends without symbol errors but at an
error rms of 4.4 LSB, and the 22 dB pulse ends at a symbol error rate of 0.19
(the converge test with ``+first_pre=0``). At a fixed sampling phase the
engine cannot take the channel's first pre-cursor, so a cold start needs that
tap programmed or a phase at which the pre-cursor is small.

The start-up mode needs a still sampling phase. It cannot follow a frequency
offset.

Cold start at the top
---------------------

Under the sequencer the 22 dB cold starts
(``make test TEST_LIST=dv/tests_slow.list TESTS='top_adapt_cold_lr_loss22'``)
time out in the FFE step after the second search. A replay of the long-reach
trace through the lane model shows why. Both frequency searches, which run on
the closed eye of the reset taps and count against the reset levels, end at
the +300 ppm point on the 0 ppm line. The start-up mode and the
decision-directed steps then run on a phase that turns by 2.47 codes a word,
and no group can settle there. When a search does end on the line's point
and the eye is still half open, the clock recovery's integral path walks the
frequency away during the decision-directed FFE step while the target is held
at 0, because the first post-cursor that a = 0 leaves and the wrong decisions
bias the Mueller-Muller detector. So the run never gives the engine the
still phase that its unit tests have, and the sequencer's order and the clock
recovery's modes during the FFE step decide the outcome. The sequencer's note
gives the order in use. At a fixed phase the engine still needs a small first
pre-cursor. The low-latency engine at P = 128 on the 22 dB pulse ends without
symbol errors with the first pre-cursor tap at -84
(``adapt_unit_converge_ll_loss22``) and at a symbol error rate of 0.19 with
it at 0 (``adapt_unit_converge_ll_loss22_first_pre0``, a known failure), as
the long-reach one does.

Synthesis
---------

``make synth-unit UNIT=nrx_adapt`` synthesizes the long-reach engine at
P = 128 between port registers at the slow corner. It meets the 415.04 MHz
clock with 54.3 ps of endpoint slack (101.3 ps by the layout estimate) in
16,440 cells. The tightest path runs from the registered decisions through
the reference selection, the error and the start-up threshold compare to the
signed tap steps at edge 9. In ``make synth-nrx_top_ll`` the same stage
meets with 95.0 ps. ``make synth-nrx_top_lr`` has not been run with the
start-up mode.
