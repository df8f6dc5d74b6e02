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

Slacks are in ps. ``make elab`` passes on both build tops.

===========  =========================  =========  ==========  ========  ========  =============================================
Build        Make target                Cells      Area (um2)  Endpoint  Estimate  Worst path (endpoint timing)
===========  =========================  =========  ==========  ========  ========  =============================================
Long-reach   ``make synth-nrx_top_lr``  2,775,251  378,029     +16.6     +16.4     ``u_rst_sync.sync_q[1]`` to ``u_adapt.copy_q``
Low-latency  ``make synth-nrx_top_ll``  697,206    97,785      +114.8    +70.9     ``u_cdr.u_filter.prop_q`` to ``u_cdr.u_lock.total_q``
===========  =========================  =========  ==========  ========  ========  =============================================

Both builds were run before the engine's last three changes, which clear
its bank timer only when a burst starts, compare the timer ahead of the live
groups and split the level sums. The long-reach build was also run before the change that registers
the settle window's bounds one edge ahead of their use. Without the bounds
the low-latency build missed the clock by 57.0 ps by endpoint timing from the
``settle_window`` field of the adapt control register to
``u_adapt.u_settle.settled_q``, and that stage now has +249.4 ps. The long-reach worst path ends at the engine's copy of the
active bank, which a burst after a cut reads. The datapath reset reached it
through the live groups, the interval formed from them and the timer's
comparison. The timer is now compared from registers alone, and the live
groups pick one result, so the copy's stage has +835.7 ps in the unit run
(``make synth-unit UNIT=nrx_adapt``). The worst
path of the layout estimate runs from ``u_ffe.active_q`` to a slot's
``group_q`` in both. The clock
recovery's wrap is taken from the ends of the code range, which moved the
long-reach path from ``u_cdr.phase_q`` to ``u_cdr.wrap_q`` from -2.6 ps to
well inside the clock.

==================  ===================================  =========  =========
Unit                Make target                          Endpoint   Estimate
==================  ===================================  =========  =========
Sub-ADC correction  ``make synth-unit UNIT=nrx_adc_if``  +240.5     +372.4
Gain loop           ``make synth-unit UNIT=nrx_agc``     +454.1     +517.9
FFE                 ``make synth-unit UNIT=nrx_ffe``     -416.6     +5.0
Level tables        ``make synth-unit UNIT=nrx_levels``  +638.4     +674.0
Look-ahead DFE      ``make synth-unit UNIT=nrx_dfe_la``  +311.4     +218.8
MLSE                ``make synth-unit UNIT=nrx_mlse``    +69.4      +4.9
Clock recovery      ``make synth-unit UNIT=nrx_cdr``     +245.6     +53.9
Adaptation          ``make synth-unit UNIT=nrx_adapt``   +50.0      +69.6
Demap               ``make synth-unit UNIT=nrx_demap``   +1897.8    +1777.2
Monitor             ``make synth-unit UNIT=nrx_mon``     +368.0     +355.3
Sequencer           ``make synth-unit UNIT=nrx_seq``     +270.3     +305.4
Register block      ``make synth-unit UNIT=nrx_regs``    +638.5     +450.2
==================  ===================================  =========  =========

The clock recovery, sequencer, gain loop, MLSE, adaptation and register block
rows were run on the final RTL, and the other units, whose own files did not change
in the last round, on the tree before it. The adaptation's worst path runs
from ``u_error.pair_s8_q`` to ``u_error.tap_delta_q`` by both endpoint timing
and the layout estimate, and the MLSE's from ``alpha_q`` to ``forward_q`` of
a window.

Gate level
----------

``make gate CFG=<configuration>`` synthesizes the lane at one proof
configuration (``NRX_CFG_LL_P8`` by default) and simulates the netlist from an
unknown start. Two tests run on it. The reset check requires every control
output to be known after the port reset (PCS valid, the codes, PREADY,
PSLVERR, the interrupt and the slip). The flat link test compares its trace
with the bit-accurate model (400 PCS words). Both pass at ``NRX_CFG_LL_P8`` on the final RTL.
The table gives the netlist that ``make gate`` synthesizes at each
configuration it takes. The gate-level runs are not part of CI.

=================  =======  ========
Configuration      Cells    Endpoint
=================  =======  ========
``NRX_CFG_LL_P8``  59,516   +49.0
``NRX_CFG_LR_P8``  134,669  +90.7
``NRX_CFG_LL_P4``  43,142   +151.7
=================  =======  ========

Two faults planted in copies of the netlist were both caught. The same reset
check runs on the RTL in CI (``top_reset_known_*``).

Layout
------

``make pnr`` lays out each build whole at its smallest proof configuration
(``nrx_layout_lr`` at ``NRX_CFG_LR_P8``, 136,054 cells, and ``nrx_layout_ll``
at ``NRX_CFG_LL_P4``, 44,048 cells, on the final RTL) and runs to GDS. The shipped builds (2.77
and 0.68 million cells) are far beyond what the router takes, and the
pipeline depth is the same at every P. Both layouts share one configuration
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
``nrx_layout_lr``  slow    160,102 of 160,102  0    +140.9  +45.4
``nrx_layout_lr``  fast                             +593.7  +18.0
``nrx_layout_ll``  slow    51,645 of 51,645    0    +362.8  +53.4
``nrx_layout_ll``  fast                             +677.0  +16.4
=================  ======  ==================  ===  ======  =====

Both reached GDS from the final RTL. Neither run is part of CI.

Equivalence
-----------

``make pnr-equiv`` proves each routed netlist equivalent to its RTL, and both
pass on the final RTL. The check of clock and reset nets for glitches is turned off, because
the last stage of the reset synchronizer has no partner of its own with the
registers free in the routed netlist.

Known issues
------------

- The FFE alone misses by endpoint timing, from ``g_copy[9].sample_q`` to
  ``g_slot[18].u_slot.group_q``. The same RTL meets in both builds (FFE notes,
  Known limits).
- Synthesis spends the slack left over on area, so the endpoint timing of a
  stage with many nets of 10 or more loads (the FFE tap sums, the frequency
  stage, the MLSE window, the engine's start-up error) moves by 100 ps or
  more between runs after small changes elsewhere. The engine's endpoint
  timing on ``u_error.tap_delta_q`` went from +226.1 to +50.0 ps when only
  the bank timer and the level sums of ``nrx_adapt`` changed.
- Only the proof configurations are laid out. The P = 128 builds are not.
- The macro has one typical Liberty view, read at both corners.
- Metal 5 is blocked along the macro's edges, because the kit's abstract puts
  its metal 4 pins 0.024 um from the ends of its supply rails.
- No sign-off DRC or LVS was run on the GDS. The DRC counts above are the
  router's own.
- The equivalence proofs run with the clock and reset glitch check off (see
  Equivalence).
