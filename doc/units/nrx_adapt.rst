nrx_adapt
=========

The adaptation engine is one sign-sign LMS loop shared in time by four
groups: the FFE taps, the target A, the four levels and the gain group (the
main cursor and the first pre-cursor). Every word gives it one slot, at a
position that moves by one slot a word, and one turn in a fixed rotation of
three. From that slot it forms the error of the equalized sample against the
reference of the tentative decisions, and the groups of the turn take one
step in their accumulators. The taps reach the shadow bank in bursts at a
programmed interval, each ending with a swap request, and every level or
target step is written to ``nrx_levels``. The engine never stalls the
datapath.

The signal scale has one owner. While the gain group runs, the main cursor is
the lane's digital gain: it adapts like the other taps, the first pre-cursor
follows it at the ratio of the chosen preset, and the levels may not change
their common scale, so the two outer levels move by one common offset and
keep the design span 3D (D = ``NRX_SPACING`` = 24). While the gain group is
frozen, as when software writes the taps, the four levels adapt alone and
carry the scale.

A start-up mode opens the closed eye of a lossy channel from the reset
coefficients, where a decision-directed start would collapse the inner
levels. The taps then follow a reduced-constellation error that needs no
decision, the four levels move together as one scale (unless the gain group
owns it) and the target holds. A gear gives the FFE group a larger step for
its first updates after a load. The engine is the same in both builds, and A
is the MLSE target in LR and the DFE tap in LL (a = A/128).

Notation
--------

T is ``CFG.taps``, pre is ``CFG.pre_taps`` and P is ``CFG.par``. Tap t
multiplies x(k+pre-t). Tap pre (the main cursor) and tap pre-1 (the first
pre-cursor) belong to the gain group and the other T-2 taps to the FFE group,
except under preset 0's rules (below), where tap pre+1 (the first
post-cursor) moves to the gain group.
``sgn(v)`` is +1, 0 or -1. Edges are counted per word as in the architecture
notes.

Ports
-----

=================  ===  ==========================  =================================================
Port               Dir  Type                        Description
=================  ===  ==========================  =================================================
``clk_i``          in   logic                       word clock
``rst_ni``         in   logic                       synchronized port reset
``dp_rst_ni``      in   logic                       datapath reset, asserted and released at an edge
``x_i``            in   ``x_word_t``                corrected word as the FFE takes it, before edge 3
``y_i``            in   ``y_word_t``                equalized word, after edge 5
``dec_i``          in   ``dec_word_t``              tentative decisions of ``nrx_dfe_la``, after edge 7
``table_i``        in   ``nrx_level_table_t``       level tables of ``nrx_levels``
``low_density_i``  in   logic                       ``cdr_stat.low_density``, the word after edge 9
``active_i``       in   taps x ``NRX_COEF_W``       active bank of the FFE
``ctrl_i``         in   ``nrx_adapt_ctrl_t``        register fields
``seq_freeze_i``   in   ``NRX_GROUPS`` bits         sequencer freeze of each group
``data_step_i``    in   logic                       sequencer in data mode, for the FFE group's step
``preset_i``       in   ``NRX_PRESET_W`` bits       chosen preset, for the phase ties and preset 0
``bank_o``         out  ``nrx_bank_req_t``          to ``nrx_ffe`` ``bank_adapt_i``
``levels_o``       out  ``nrx_levels_ctrl_t``       to ``nrx_levels`` ``adapt_i``
``owns_o``         out  ``NRX_GROUPS`` bits         group runs and owns its values
``stat_o``         out  ``nrx_adapt_stat_t``        status, registered
=================  ===  ==========================  =================================================

Structure
---------

The engine is written as three modules. ``nrx_adapt`` is the one the lane
instantiates, and it holds the other two.

======================  ==============  ====================================================
Module                  Instance        Contents
======================  ==============  ====================================================
``nrx_adapt``                           ownership and load, update selection, gear, phase
                                        tie, accumulators, level and target writes, bank
                                        bursts, status
``nrx_adapt_error``     ``u_error``     slot, error and signed steps, edges 3 to 9
``nrx_adapt_settle``    ``u_settle``    settle windows, spacing test, good-window rule,
                                        reference copies and ``settled``
======================  ==============  ====================================================

Each module is in ``rtl/`` in a file of its own name. ``nrx_adapt_settle``
takes the run, load, apply and preset 0 bits of every group, the word's
large-error, flip and decision flags from ``u_error`` and the integer parts
of the accumulators, and returns ``settled``. The rule that puts a tap in
the FFE or the gain group is written in both ``nrx_adapt`` and
``nrx_adapt_settle``, and a change must be made in both.

Pipeline
--------

====  =========================================================================
Edge  Registered
====  =========================================================================
3     signs of x of word n
4     s(n), g(n), signs of x of word n+1
5     the T signs xs(t) of the slot
6     y(k)
8     d(k), d(k-1), valid, seed
9     signed step of every accumulator, written levels, start-up and coupling
      bits, large-error, decision and polarity-change flags
10    accumulators, ``levels_o``, settle, flag and gear counts
11    ``settled`` and the streak, when a window closed at 10
====  =========================================================================

The window length and the bounds of the settle test are registered from
``settle_window`` and ``settle_errors`` at every edge, whatever the word, so
a write of either field at edge W is first used at W+2, by the window count
and by the settle test alike.

Slot and group
--------------

The slot counter s (modulo P) and the turn counter g (modulo 3) advance at
every edge with ``dp_rst_ni`` high and are 0 while it is low. Word n takes the
values held before its edge 4. Turn 0 is the FFE and gain groups, 1 the target
and 2 the levels. The gain group shares the FFE turn, because a rotation of
four would share a factor with P and leave each group a quarter of the slots.
After a datapath reset the word whose edge 4 is the first edge with
``dp_rst_ni`` high has slot 0 and turn 0. Because 3 and P have no common
factor, each group sees every slot once in 3P words. A turn that falls on an
invalid or low-density word, or on a group that is not loaded, is lost.

Error
-----

For word n with slot k = s(n):

.. code-block:: text

   d1    = d(k),  d0 = d(k-1)       for k = 0, the seed
   r     = reference[d0][d1]        10 bits signed
   e     = y(k) - r                 11 bits signed, exact
   lsign = sgn(level[d0])
   xs(t) = sgn(x(k+pre-t))          from the x words of n-1, n and n+1

``reference``, ``level`` and ``threshold`` are the fields of ``table_i`` held
before edge 9 of the word. The seed is the last decision of the last valid
word before word n since the datapath reset, and 0 if there was none. A
sample of a word whose ``x_i.valid`` was low, and every sample before the
first valid word after a datapath reset, counts as 0.

Update
------

The update of word n is applied at its edge 10 to each group of its turn
when ``dec_i.valid`` of the word was high, ``low_density_i`` was low before
edge 10, and the group is loaded and still runs before edge 10. ``step`` is
2^(15 - shift) accumulator LSBs, with the shift of the group taken before
edge 9 (so a step written at edge W is first used at W+2). The word is
coupled when the gain group ran before its edge 9.

======  ==================================================  ==========================================================
Group   Decision directed (``blind`` 0 before edge 9)       Start-up mode (``blind`` 1)
======  ==================================================  ==========================================================
FFE     every FFE tap: C(t) = sat(C(t) - sgn(e)·xs(t)       every FFE tap: C(t) = sat(C(t) - sato·xs(t)·step)
        ·step)
gain    C(pre) = sat(C(pre) - sgn(e)·xs(pre)·step),         C(pre) = sat(C(pre) - sato·xs(pre)·step),
        C(pre-1) by the phase tie                           C(pre-1) by the phase tie
target  Acc_A = clamp(Acc_A + sgn(e)·lsign·step)            none, the turn is lost and counts toward nothing
levels  not coupled or d1 = 1, 2:                           not coupled: Acc_L(0) -= 3·gain·step, Acc_L(1) -=
        Acc_L(d1) = sat(Acc_L(d1) + sgn(e)·step)            gain·step, Acc_L(2) += gain·step, Acc_L(3) +=
        coupled and d1 = 0, 3: Acc_L(0) and Acc_L(3) both   3·gain·step, each sat. Coupled: none, the turn is lost
        += sgn(e)·step, or neither if either would          and counts toward nothing.
        saturate
======  ==================================================  ==========================================================

with, in start-up mode:

.. code-block:: text

   z    = e + level[d1]                               13 bits signed (= y(k) - aL(d0))
   Th   = threshold[0] if z < 0, else threshold[2]    so z = 0 takes threshold[2]
   sato = sgn(z - Th)
   gain = sgn(e) if d1 >= 2, else -sgn(e)

A word with e = 0, or a tap with xs(t) = 0, changes nothing but still counts
as applied (for the settle window, the gear and the level and target writes).
The start-up level rule keeps the outer levels at three times the inner ones
and scales all four about the sample's reference, so the outer levels cannot
be abandoned while the inner ones collapse. A change of scale is what the gain
group owns, so while it runs the start-up level turns are lost and the main
cursor opens the eye instead.

Phase tie
---------

The first pre-cursor is tied to the main cursor at the ratio of the preset
chosen by the sequencer, which holds the sampling phase where the preset's
channel has its best phase. With each gain update it moves by 2^12 (1/8 LSB):

.. code-block:: text

   C(pre-1) = sat(C(pre-1) + 2^12·sgn(p(-1)·c(0) - p(0)·c(-1)))

where p(-1) and p(0) are the first pre-cursor and main cursor of preset
``preset_i`` and c(-1), c(0) the integer parts of C(pre-1) and C(pre). The
sign is registered at every edge from the values held before it, so the
update at edge E uses the integer parts and ``preset_i`` held before E-1. The
gain group updates at most every third edge, so these are its current values
unless it was loaded at E-1. Preset 0 (p(-1) = 0) drives the first
pre-cursor to 0. The two products are of 10-bit values and the rule has no
divide.

============  ===========  ==========  ===========  ==========
Preset        LR p(-1)     LR p(0)     LL p(-1)     LL p(0)
============  ===========  ==========  ===========  ==========
0, flat       0            96          0            96
1, 12 dB      -15          224         -15          226
2, 22 dB      -52          321         -54          329
3, 30 dB      -103         464         -105         474
============  ===========  ==========  ===========  ==========

Every configuration takes its values from the generated preset package. Those
of the proof configurations are not specified.

Preset 0
--------

Preset 0 is built for the flat lines, where the first pre-cursor's tie alone
barely holds the phase, so two more rules hold while ``preset_i`` is 0 and the
gain group runs (F below):

- The first post-cursor is tied to the main cursor in the same way, at
  preset 0's ratio of 0. With each gain update it moves by 2^12 towards 0:

  .. code-block:: text

     C(pre+1) = sat(C(pre+1) - 2^12·sgn(c(1)))

  which is the rule above with p(1) = 0 and p(0) > 0, so it needs no
  multiply. The sign is registered at every edge as for the first
  pre-cursor. The FFE group skips the tap, the gain group's load loads it,
  its settle test moves to the gain group, and bursts copy it with the gain
  group's taps.
- The target is held. A target turn still counts for the settle windows, so
  the target group can settle, but Acc_A keeps its loaded value (the preset's
  target) and no target write is presented.

While the gain group is frozen, as when software owns the scale and the taps,
both rules are off and the FFE group and the target adapt as usual. F is
formed from ``preset_i`` and the run bits held before the edge, and a burst
keeps the tap membership of its start.

Gear and data-mode step
-----------------------

The FFE group counts its applied updates since its load in a 16-bit count G,
0 after the load edge and after every unloaded edge, saturating at 2^15. Its
update uses

.. code-block:: text

   shift = gear_step   if gear_length != 0 and G < 2^gear_length
           data_step   else if data_step_i
           step[FFE]   otherwise

with every value as it stood before edge 9. Every load restarts the gear.
``data_step_i`` is the sequencer's data mode, and it is 0 while the sequencer
is disabled, so software keeps ``step[FFE]`` in its own data mode. The other
groups always take their own step. The reset values give the taps 1/4 LSB
for 2,048 updates, 1/16 LSB after them and 1/64 LSB in data mode, the main
cursor and the levels 1/32 LSB and the target 1/2048. The small data-mode
step reduces the dither of the sign-sign taps (Start-up scheme, Sequencer).

Accumulators
------------

Every accumulator is signed with 15 fraction bits and saturates at the limits
of its width (the top value has an all-ones fraction). The integer part is
``floor(Acc / 2^15)``, which the engine writes and reports. An update of
Acc_A is clamped to ``target_min``·2^15 and ``target_max``·2^15 (-0.25 and
7/8 at reset), taking ``target_min`` when the sum is below it and otherwise
``target_max`` when the sum is above that, with the limits held before edge
10. The limits lie within the range, so the clamp also saturates.

===================  ===========================  ===========  ===============
Accumulator          Integer width                Total width  Integer range
===================  ===========================  ===========  ===============
C(t), every tap      10 (1.0 = 256)               25           -512 to 511
Acc_A                9 (a = A/128)                24           -256 to 255
Acc_L(m)             8 (y LSB)                    23           -128 to 127
===================  ===========================  ===========  ===============

Freeze and ownership
--------------------

Group g runs while ``run(g) = dp_rst_ni and not ctrl_i.freeze[g] and not
seq_freeze_i[g]``. ``owns_o[g]`` after edge E is ``run(g)`` before E, and
``stat_o.running`` equals it. The register block refuses an APB write to the
group's values (``LEVEL[m]``, ``TARGET``) completing at W with ``owns_o[g]``
high before W. The FFE and gain groups share the shadow bank, which
``nrx_top`` marks owned while either runs.

Let U be the edge after which ``owns_o[g]`` rises. At the load edge U+4 the
group loads C(t) from ``active_i`` and Acc_A and Acc_L(m) from ``table_i``, as
held after U+3, with zero fractions, so every APB write and swap accepted
before U is in the loaded values and an unfreeze never steps a coefficient.
An update that falls on the load edge is dropped.

When ``run(g)`` is low before an edge F, the group is unloaded at F: no update
or load at F, ``owns_o[g]`` falls after F and its strobes are low after F. The
accumulators keep their values. A datapath reset holds every group frozen and
clears the engine's valid bits and seed.

Bank writes and swap
--------------------

The FFE and gain groups share the bursts. A tap group is live at an edge when
it is loaded and runs before it. A bank timer counts the edges with a live
tap group, saturating at 65535, and is 0 after an edge at which neither tap
group runs, either loads or a burst starts. A burst writes L taps, the taps of
the live groups (T-2 and 2, or T-3 and 3 under preset 0's rules, or all T),
or all T taps after a cut (below). With M the longest burst the live groups
can have (T-2 for the FFE group alone, 3 for the gain group alone, T for
both, and T while a cut is pending or a burst of all T taps runs) and
I = max(``bank_interval``, M), it starts at edge B when a tap group is live
and the timer before B is I-1 or more. No burst starts at an edge at which a
burst is cut or a tap group loads. A change of preset inside a burst
therefore never starts the next burst before it ends. At B the engine copies
the integer parts of the C(t) of the groups live at B as they stood before
B, and the values on ``active_i`` before B for the other taps. After edge B+i
(i = 0 to L-1) it presents ``write``, the i-th tap of the burst in increasing
tap index and its copied value, and with the last write also ``swap``. The
FFE writes the taps at B+1 to B+L and swaps at B+L, the last write included,
so the first word equalized with the new bank is the one whose edge 3 is
B+L. ``bank_o`` is zero when no burst runs.

A burst is cut at an edge E before which a group it copied no longer runs,
or at which either tap group loads, because its copy predates the load. The
write presented before E is still taken at E and stays in the shadow bank,
but ``swap`` is low in the cycle before E. A freeze read before B+L, the edge
of the last write, therefore gives no swap either. From the cut until a burst
ends with its swap, a cut is pending, and every burst that starts then
writes all T taps, those of the groups not live at its start with their
active values, so a swap never activates a tap that a cut burst left in the
shadow bank. A burst that starts on the edge of that swap still writes all
T taps. A burst of all T taps also overwrites a shadow value that APB wrote
without a swap. With the gain group frozen the bursts are those of the FFE
group alone, and the main cursor and the first pre-cursor keep their values.

Level and target writes
-----------------------

An applied level update presents ``level_write[m]`` and the new integer part
of Acc_L(m) in ``level_value[m]`` after its edge 10, for m = d1 when decision
directed, for m = 0 and 3 together on a coupled outer update, and for
m = s(n) mod 4 in start-up mode (so the table follows the accumulators within
four level turns). The other values are 0. An applied target update presents ``target_write`` and the
integer part of Acc_A. ``nrx_levels`` registers the value at the next edge S,
its tables change after S+2, and the first word whose decisions use them has
its edge 6 at S+3. A level and the target are never written on one edge.

Settle status
-------------

``settled[g]`` reports that group g has stopped moving and that its eye is
open. A word's large-error flag is set when ``4·|e| > level[2] - level[1]``
(the decision-directed e in both modes, spacings as in ``nrx_level_spacing``).
An update flips when d1 >= 2 differs from d0 >= 2. Each group keeps one
16-bit counter a flag (large error, flip and a decision on each level m).
The window is 2^``settle_window`` applied updates. An applied update at edge E
closes it when the 16-bit count before E is 2^``settle_window`` - 1 or more,
with ``settle_window`` read before E-1, and the count restarts. The window's
counts including E are kept as W_large, W_flip and W_level(m), and W_outer =
W_level(0) + W_level(3). At E+1, with W = 2^``settle_window`` and
``settle_errors`` read before E, and every other field and ``run`` read before
E+1:

.. code-block:: text

   still   = no integer part of the group differs from its reference copy
             by more than settle_limit
   even    = every spacing s(m) = level[m+1] - level[m] is above 0 and
             2·s(i) >= s(j) for all i, j
   span    = run(gain) is low, or |level[3] - level[0] - 3D| <= D/8
   below   = target < target_max
   mixed   = W/4 <= W_outer <= W - W/4 and W/4 <= W_flip <= W - W/4
   shares  = 3·W <= 20·W_level(m) <= 7·W for every m (15% to 35%)
   good    = still and (settle_errors = 0 or
                        (W_large <= (W >> settle_errors) and even and span
                         and below and mixed and shares))
   streak  = good ? min(streak + 1, 15) : 0
   settled = good and streak >= settle_count

and the reference copy takes the integer parts. The shift is done in 16 bits.
``level`` and ``target`` are those of ``table_i``. ``settle_errors`` 0 turns
every test but ``still`` off, and
``settle_count`` 0 and 1 both need one good window. After a load the counts
and the streak are 0, the reference copy holds the loaded values and
``settled`` is 0. Unloading clears them, and a window that closed at E is
dropped when the group is unloaded at E+1.

With the reset fields (windows of 256 updates, limit 2, four windows,
``settle_errors`` 6) this is the rule of the start-up scheme: slicer failures
(the large errors, ``4·|e|`` above the inner spacing, D/4 at the design spacing)
at most 1/64 of the updates, every level 15% to 35% of the decisions, the
outer span within D/8 of 3D, the main cursor moved by at most 2 LSB and a
below 7/8. The span holds by construction while the gain group runs, and while
it is frozen the levels carry the channel's scale, so the span is tested only
while it runs.

The decision tests reject a wrong eye that the large-error test passes. Near
a = 1 the decisions can follow another sequence that fits the samples, such as
d(k) = s(k) +- (-1)^k·delta, and a collapsed level set gives few outer
decisions. Scrambled data gives about half of each, and a quarter on each
level. The rule was checked on the word-rate model (model test
``test_settle_rule.py`` in ``make test``), which rejects every window of the
reproduced wrong eye, of the alternating sequence at a = 1 and of two
collapsed level sets, and settles within 8 windows, at least 95% of them good,
on the designed flat, 12 and 22 dB eyes.

Reset
-----

``rst_ni`` clears every control register. The reset value of C(t) is 0, of
Acc_A 0 and of Acc_L -36, -12, 12 and 36, each with a zero fraction, and the
datapath reset keeps them. Ownership, loads, the bank timer and burst, and the
settle, flag, streak and gear counts clear one edge after
``dp_rst_ni`` falls. The slot and turn counters, the valid pipeline and the
seed are 0 while it is low. The software freeze bits reset to 0, and the
disabled sequencer then holds every group through ``seq_freeze_i``. The
register fields and their reset values are in the register map (Block adapt).

Results
-------

=============================================================  ====================================================  ======================================================
Check                                                          Make target                                           Result
=============================================================  ====================================================  ======================================================
reference model on every cycle, random stimulus, every branch  ``make test TESTS='adapt_unit_random*'``              pass at LR P = 8, LL P = 8 and 4, P = 128
freeze on each write of a burst, no swap, whole active banks   ``make test TESTS='adapt_unit_freeze_burst*'``        pass at LR P = 8 (preset 0) and LL P = 8 (preset 1)
cut at each write, interval 0, next burst by the timer rule     ``make test TESTS='adapt_unit_cut_timer*'``           pass at LR P = 8 (preset 0) and LL P = 8 (preset 1)
preset 0 on a settled gain group, FFE group never loaded       ``make test TESTS='adapt_unit_reset_ref'``            pass at LR P = 8, settled held at the window end
register block emulated: refusals, swaps, unfreezes            ``make test TESTS='adapt_unit_directed*'``            pass, no written value more than 1 LSB off
closed loop from the reset coefficients                        ``make test TESTS='adapt_unit_converge*'``            table below
closed loop from the design at 22 and 30 dB                    ``make test TESTS='adapt_unit_track*'``               pass, last window no worse than frozen
FFE no-mix with the engine as writer                           ``make formal-ffe_no_mix``                            proved
synthesis alone, LR, P = 128, slow corner                      ``make synth-unit UNIT=nrx_adapt``                    meets: +50.0 ps endpoint, +69.6 ps estimate, 21,797 cells
=============================================================  ====================================================  ======================================================

The synthesis row's worst path, by both endpoint timing and the layout
estimate, runs from ``u_error.pair_s8_q`` to ``u_error.tap_delta_q``, through
the start-up error into a tap's signed step. Three structures keep late or
long logic off the register inputs:

- The first post-cursor's accumulator forms the sum with its FFE step and
  the sum with its tie side by side, and F selects between them after
  saturation. F is decoded from the datapath reset and the freezes, and when
  it chose the step ahead of the adder the run failed by 72.4 ps on the
  path above.
- The bank timer is compared from registers alone with the interval of each
  set of live groups, and the live groups, decoded the same way, pick one
  result. When they formed the interval ahead of the comparison, the path
  from the harness's ``dp_rst_q`` to ``copy_q`` was the worst at +118.7 ps.
  The copy's stage now has +835.7 ps.
- A level sum is split below the step's sign bit, and the upper part and
  its overflow are formed for both carries of the lower part. The hold of
  the outer pair then waits on a 17-bit carry instead of the whole 23-bit
  sum. The stage had +69.3 ps as a whole sum and has +548.3 ps split.

The harness registers every input of the engine, ``data_step_i`` included.

The converge lines run the engine with ``nrx_ffe``, ``nrx_levels`` and
``nrx_dfe_la`` at P = 128 on the symbol-spaced pulse of the lane's channel
model, with steps 4, a settle window of 256 updates, limit 2, four good
windows and at most 16 large errors a window. The gain group is frozen and
the first pre-cursor tap programmed, except on the ``_gain`` lines, where the
gain group runs with steps 5 and ties the first pre-cursor to the preset
given. The last 5,000 words must have no symbol error and an error rms below
3 LSB, every running group must be settled at the end, and no group may
settle in a 1,000-word block above SER 1e-3. On the ``_gain`` lines the outer
span must end at exactly 72. Words count from the release.

==============================================  ========================================  ==========================================  ===============================
Line                                            Start                                     First settled (FFE, target, levels, gain)   Last 5,000 words
==============================================  ========================================  ==========================================  ===============================
``adapt_unit_converge_loss12``                  decision directed                         7,685, 6,918, 6,148                         no error, 1.29 LSB rms
``adapt_unit_converge_loss12_startup``          20,000 words start-up                     25,349, 24,609, 23,812                      no error, 1.35 LSB rms
``adapt_unit_converge_gain_loss12``             decision directed, preset 1               17,669, 17,670, 17,668, 22,277              no error, 1.40 LSB rms
``adapt_unit_converge_loss22``                  20,000 words start-up                     32,261, 27,681, 27,652                      no error, 1.37 LSB rms
``adapt_unit_converge_ll_loss22``               LL, 20,000 words start-up                 29,957, 26,913, 26,884                      no error, 1.54 LSB rms
``adapt_unit_converge_loss22_sequencer``        sequencer's order, gear 2 for 8,192       28,421, 31,497, 25,348                      no error, 1.46 LSB rms
``adapt_unit_converge_loss30``                  20,000 words start-up                     never                                       SER 0.35, known failure
``adapt_unit_converge_loss30_main128``          main cursor 128, pre-cursor -88           never                                       SER 0.48, known failure
``adapt_unit_converge_loss30_target128``        target a = 128/128                        never                                       wrong eye, 285,547 errors in 640,000
==============================================  ========================================  ==========================================  ===============================

On ``adapt_unit_converge_gain_loss12`` the main cursor ends at 160 and the
first pre-cursor at -11, the ratio -15/224 of preset 1. On the short channels
of ``adapt_unit_converge_gain`` (LR, P = 8) and ``_gain_ll`` (LL, P = 8),
whose unit symbol is 22 and 26 LSB at a main cursor of 256, the gain group
brings the main cursor to 143 and 123 and keeps the span at 72. Both run on
preset 1 (first pre-cursors -6 and -13), because their first post-cursor is
large and preset 0 would tie it to 0.

``adapt_unit_converge_loss22_plain_settle`` passes only if the plain movement
rule lets a group settle at a high error rate. The ``_aid_open`` lines put a
converged lane into start-up mode for 10,000 words and lose 3 and 7 symbols
in 1,280,000. ``adapt_unit_converge_ll_loss22_first_pre0`` (first pre-cursor
tap at 0) ends at SER 0.21 and is a known failure.
``adapt_unit_converge_loss30_target128`` ends on a wrong eye (levels -12, -3,
6 and 15, a = 83/128) and passes when no group settles on it.

Known limits
------------

- The 30 dB pulse does not converge from the reset coefficients, because the
  design needs the first post-cursor tap at the top of its range and neither
  error drives it there from zero.
- The decision tests assume scrambled data. With ``settle_errors`` set, a
  pattern with fewer than a quarter of its decisions outer, fewer than a
  quarter changing polarity, or a level outside 15% to 35% of the decisions,
  never settles.
- The phase tie takes the first pre-cursor of the preset, not of the channel,
  so with the FFE group running alone a cold start still needs that tap
  programmed or a phase with a small pre-cursor.
- ``nrx_top`` drives ``preset_i`` from the sequencer's last preset load,
  which is 0 after the port reset. Until the sequencer loads another preset,
  a running gain group therefore takes preset 0's rules: the first pre-cursor
  and the first post-cursor are driven towards 0 and the target is held.
- The outer pair holds when either outer level would saturate, so the span is
  kept but the pair stops following the signal at the ends of the range.
- The start-up mode needs a still sampling phase.
