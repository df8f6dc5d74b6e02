Synthesis and timing
====================

The lane is synthesized at the slow corner of the ASAP7 kit, with its regular
threshold cells, against one clock, the 415.04 MHz word clock (2409 ps). The
constraints are in ``syn/nrx.sdc``, and the tool and its settings are described
in the Tools note (Steps).

Constraints
-----------

===============================================  ================================
Item                                             Value
===============================================  ================================
clock ``clk`` on ``clk_i``                       2409 ps
clock uncertainty, setup                         80 ps (30 ps jitter, 50 ps skew)
clock uncertainty, hold                          50 ps (skew)
input and output delay, maximum                  30% of the period (722.7 ps)
input and output delay, minimum                  50 ps
``rst_ni``                                       false path
recovery and removal at asynchronous reset pins  false path
maximum transition                               320 ps
===============================================  ================================

The word clock comes from the SerDes clock, so its period jitter counts
against setup. Before the clock tree the skew is not known, so both checks
also keep an allowance for it. The requirements give no figure for either,
and the values are customary allowances. Jitter does not enter a hold check,
because launch and capture come from the same edge.

The two false paths are the only exceptions and hold for synthesis alone,
because the port reset has no buffer tree before placement. The router's flow
builds the reset trees and times them. Synthesis does not time hold, so the
minimum delays act only in the router's flow.

Measurement
-----------

``make synth`` synthesizes both build tops at full size, and
``make synth-unit UNIT=<unit>`` one unit alone at P = 128. A unit top holds
the unit between port registers and is judged on the paths that start or end
inside the unit (``u_unit``). The paths of the harness alone are reported but
not judged. The FFE top builds its sample word from registers shaped like the
sub-ADC correction, as in the lane. The unit tops bind ``NRX_CFG_LR``, except
the look-ahead DFE, which binds ``NRX_CFG_LL`` because it drives the PCS
there. Each run gives two setup slacks, and fails if either is negative:

- endpoint timing, with ideal clocks and wires by fan-out, including nets that
  still drive a hundred loads or more,
- the layout estimate, which adds wires by area, the clock tree and port
  buffers, and takes wide nets as buffered.

The register-file macro of the monitor's histogram is taken from its Liberty
(and its LEF in the layout) only. Elaboration reads it as a black box, and its
simulation model is kept with the testbenches.

Results
-------

Slacks are in ps and include the clock uncertainty. ``make elab`` passes on
both build tops.

===========  =========================  =========  ==========  ========  ========  ================================================================
Build        Make target                Cells      Area (um2)  Endpoint  Estimate  Worst path (endpoint timing)
===========  =========================  =========  ==========  ========  ========  ================================================================
Long-reach   ``make synth-nrx_top_lr``  2,776,875  378,321     +6.6      +7.0      ``u_adapt.target_acc_q`` to ``u_adapt.target_acc_q``
Low-latency  ``make synth-nrx_top_ll``  696,342    97,866      +76.1     +54.8     ``u_dfe_la.symbol_q`` to ``u_cdr.u_detector.rows8_q``
===========  =========================  =========  ==========  ========  ========  ================================================================

Both builds were run on commit 882e726 with eight threads, on a machine
shared with other jobs, with a peak of 9.2 GB (long-reach) and 2.9 GB
(low-latency) of memory. The long-reach margin is thin: its worst path is
the ripple of about 23 full adders in the engine's target accumulator, a
unit the commit did not change, and the same path met by +33.7 ps on the
RTL before it, so runs move by that much. The worst path of the layout
estimate runs from ``u_ffe.active_q`` to a slot's ``group_q`` in the
long-reach build and from ``u_regs.decode_q`` to ``apb_rsp_o`` in the
low-latency build.

The adaptation engine decodes its run, load and apply enables from a copy of
the datapath reset register of its own, which synthesis is told to keep. The
shared datapath reset drives thousands of loads before any buffer, and
decoded from it the settle flag counts (``u_adapt.u_settle.flag_count_q``)
missed the cycle in the low-latency build. With the copy they have
+716.1 ps there and +492.1 ps in the long-reach build. The copy is cleared
by the synchronized reset, so it equals the lane's datapath reset on every
edge, and an assertion of the top checks this in simulation.

The loop filter's fast and slow settings are also kept apart, because
synthesis otherwise shares one shifter between them behind a select of
their gains, and ``u_cdr.u_filter.direct_q`` then missed in the long-reach
build.

==================  ===================================  ========  ========
Unit                Make target                          Endpoint  Estimate
==================  ===================================  ========  ========
Sub-ADC correction  ``make synth-unit UNIT=nrx_adc_if``  +158.7    +187.5
Gain loop           ``make synth-unit UNIT=nrx_agc``     +609.4    +663.5
FFE                 ``make synth-unit UNIT=nrx_ffe``     -428.6    +5.5
Level tables        ``make synth-unit UNIT=nrx_levels``  +558.2    +588.9
Look-ahead DFE      ``make synth-unit UNIT=nrx_dfe_la``  +244.7    +43.3
MLSE                ``make synth-unit UNIT=nrx_mlse``    -11.1     +8.0
Clock recovery      ``make synth-unit UNIT=nrx_cdr``     +186.6    +31.3
Adaptation          ``make synth-unit UNIT=nrx_adapt``   +73.0     +100.8
Demap               ``make synth-unit UNIT=nrx_demap``   +1817.8   +1697.2
Monitor             ``make synth-unit UNIT=nrx_mon``     +65.4     +305.2
Sequencer           ``make synth-unit UNIT=nrx_seq``     +339.6    +369.9
Register block      ``make synth-unit UNIT=nrx_regs``    +905.9    +777.3
==================  ===================================  ========  ========

The units were run on the RTL before the gain loop's last change, with the
loop filter's settings kept apart, so the gain loop's row does not include
the data-mode band rule. The MLSE was run one merge earlier, on the same
MLSE files. The adaptation's worst path runs from ``u_error.pair_s8_q`` to
``u_error.tap_delta_q`` by both endpoint timing and the layout estimate, and
the MLSE's from ``alpha_q`` to ``forward_q`` of a window.

Gate level
----------

``make gate CFG=<configuration>`` synthesizes the lane at one proof
configuration (``NRX_CFG_LL_P8`` by default) and simulates the netlist from an
unknown start. Two tests run on it. The reset check requires every control
output to be known after the port reset (PCS valid, the codes, PREADY,
PSLVERR, the interrupt and the slip). The flat link test compares its trace
with the bit-accurate model (400 PCS words). The gate-level runs are not part
of CI.

=================  =======  ========  ========  ===============
Configuration      Cells    Endpoint  Estimate  Result
=================  =======  ========  ========  ===============
``NRX_CFG_LL_P8``  67,153   +68.1     +24.6     both tests pass
``NRX_CFG_LR_P8``  142,758  +24.8     +68.2     both tests pass
``NRX_CFG_LL_P4``  50,937   +113.6    +73.5     both tests pass
=================  =======  ========  ========  ===============

All three configurations were run on commit 882e726. The reset check found every control output known on each of its
3,016 edges, and in every link test the 400 PCS words match the model with no
symbol error. At ``NRX_CFG_LR_P8`` the worst path runs from the detector's rows into the
loop filter's ``prop_q`` (+24.8 ps).
Before the start-up redesign, two faults planted in copies of the netlist
were both caught. The same reset check runs on the RTL in CI
(``top_reset_known_*``).

Layout
------

``make pnr`` lays out each build whole at its smallest proof configuration
(``nrx_layout_lr`` at ``NRX_CFG_LR_P8`` and ``nrx_layout_ll`` at
``NRX_CFG_LL_P4``) and runs to GDS. The shipped builds (2.78 and 0.70
million cells) are far beyond what the router takes, and the pipeline depth
is the same at every P. Both layouts share one configuration
(``pnr/config.mk``) and one constraint file (``pnr/nrx.sdc``), which has
separate minimum and maximum delays on every port and times the reset from
the clock tree on. The clock is propagated after the clock tree, so the
layout's uncertainty leaves out the skew allowance. It is 50 ps for setup
(30 ps jitter and a margin of 20 ps) and 20 ps for hold (the margin).
``pnr/check_layout.py`` fails on an unrouted net, a routing violation or a
negative slack at either corner.

=================  ======  ==================  ===  ======  =====
Layout             Corner  Nets routed         DRC  Setup   Hold
=================  ======  ==================  ===  ======  =====
``nrx_layout_lr``  slow    171,002 of 171,002  0    +324.9  +34.9
``nrx_layout_lr``  fast                             +658.5  +4.8
``nrx_layout_ll``  slow    60,190 of 60,190    0    +368.6  +42.1
``nrx_layout_ll``  fast                             +654.7  +7.1
=================  ======  ==================  ===  ======  =====

Both layouts reached GDS from commit 882e726 and passed the layout check.
Their netlists have the cells and synthesis slacks of the gate-level rows at
the same configurations, and the placed designs cover 21,855 and 8,288 um2
at 43% and 42% utilization. ``make pnr`` took 34 minutes for both, their
equivalence proofs included, on a machine loaded by other jobs. Neither run
is part of CI. The timer skips the XOR2 and XNOR2 A-to-Y arcs of the fast
corner's library that the slow corner's cells lack (STA-1122); their
conditional arcs remain, and the fast-corner hold slacks of +4.8 and +7.1 ps
may leave out those arcs.

Equivalence
-----------

``make pnr-equiv`` proves each routed netlist equivalent to its RTL. Both
passed on commit 882e726. The proofs include the engine's copy of the datapath reset
register. The check of clock and reset nets for glitches is turned off,
because the last stage of the reset synchronizer has no partner of its own
with the registers free in the routed netlist.

Known issues
------------

- At ``NRX_CFG_LL_P8`` synthesis warns that it has joined bit 21 of the loop
  filter's kept fast and slow terms into one net. That bit is the sign of the
  integral term, which equals the sign of the detector sum in both settings,
  so the nets are equal by design. The builds and the other proof
  configurations gave no such warning.
- The long-reach build meets by 17.1 ps by the layout estimate, at a slot's
  ``group_q`` in the FFE, and the low-latency build by 23.5 ps, at
  ``u_cdr.u_filter.direct_q``. These margins are within the movement between
  runs noted below.
- The FFE alone misses by endpoint timing (-428.6 ps), from a sample copy to
  a slot's ``group_q``. The same RTL meets in both builds (FFE notes, Known
  limits).
- The MLSE alone misses by 11.1 ps by endpoint timing, from ``alpha_q`` to
  ``forward_q`` of a window. That stage meets in the long-reach build.
- Synthesis spends the slack left over on area, so the endpoint timing of a
  stage with many nets of 10 or more loads (the FFE tap sums, the frequency
  stage, the MLSE window, the engine's start-up error, the datapath reset's
  loads) moves by 100 ps or more between runs after small changes elsewhere.
- Only the proof configurations are laid out. The P = 128 builds are not.
- The macro has one typical Liberty view, read at both corners.
- Metal 5 is blocked along the macro's edges, because the kit's abstract puts
  its metal 4 pins 0.024 um from the ends of its supply rails.
- No sign-off DRC or LVS was run on the GDS. The DRC counts above are the
  router's own.
- The equivalence proofs run with the clock and reset glitch check off (see
  Equivalence).
