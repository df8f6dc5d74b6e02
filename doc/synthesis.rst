Synthesis and timing
====================

The lane is synthesized at the slow corner of the ASAP7 kit, with its regular
threshold cells, against one clock, the 415.04 MHz word clock (2409 ps). The
constraints are in ``syn/nrx.sdc`` and the settings of the run are described
in ``tools/README.rst``.

Constraints
-----------

.. list-table::
   :header-rows: 1

   * - Item
     - Value
   * - clock ``clk`` on ``clk_i``
     - 2409 ps
   * - input and output delay, maximum
     - 30% of the period (722.7 ps)
   * - input and output delay, minimum
     - 50 ps
   * - ``rst_ni``
     - false path
   * - recovery and removal at asynchronous reset pins
     - false path
   * - maximum transition
     - 320 ps (the library's default limit)

Every port, resets included, carries a minimum and a maximum delay. The two
false paths are the only timing exceptions. Before placement only data pins
are timed, because the reset nets have no buffer tree until the layout builds
one, so both hold for synthesis alone and the router's flow times the resets.
Synthesis does not time hold, so the minimum delays act only in the router's
flow. The transition limit keeps synthesis from leaving wide nets unbuffered
for the layout.

Measurement
-----------

``make synth`` synthesizes each shipped build top (``nrx_top_lr`` and
``nrx_top_ll``) at full size. ``make synth-unit UNIT=nrx_ffe`` synthesizes one
unit alone at P = 128 inside a top of port registers (``syn/nrx_syn_*.sv``).
The unit tops bind ``NRX_CFG_LR``, the larger configuration, except the
look-ahead DFE, which binds ``NRX_CFG_LL`` because it drives the PCS there.
Netlists and reports go to ``build/syn/TOP``.

Each run gives two setup slacks:

- endpoint timing, which times the netlist as it stands with ideal clocks and
  wires by fan-out, including nets that still drive a hundred loads or more
- the layout estimate, which adds wires by area, the clock tree and port
  buffers, and takes wide nets as buffered by the layout

Synthesis sizes the logic against the layout estimate and spends any time left
over on area, so the estimate of a large block ends a few picoseconds above
zero, and the endpoint timing of a stage whose late path starts on a wide net
can move by 100 ps or more between runs after small changes elsewhere. A run
fails if either slack is negative, and names the path.

A stage below is a register named without its indexes, for example
``partial_q`` for every bit of ``partial_q[k][h]``.

Results
-------

Each figure comes from one run of the make target at the commit given. The
other units were still changing while these runs were made, so a later commit
can give other figures.

.. list-table::
   :header-rows: 1
   :widths: 16 30 9 11 9 9 9 9 8

   * - Run
     - Make target
     - Commit
     - Cells
     - Registers
     - Area (um2)
     - Endpoint (ps)
     - Estimate (ps)
     - Result
   * - Long-reach build
     - ``make synth-nrx_top_lr``
     - caf6789
     - 2,710,803
     - 342,559
     - 371,345
     - -10.0
     - +7.5
     - **fails**
   * - Low-latency build
     - ``make synth-nrx_top_ll``
     - 428f340
     - 654,140
     - 44,035
     - 93,249
     - +116.6
     - +67.6
     - meets
   * - Sub-ADC correction
     - ``make synth-unit UNIT=nrx_adc_if``
     - 356f30e
     - 111,348
     - 10,929
     - 15,378
     - +240.5
     - +372.4
     - meets
   * - Gain loop
     - ``make synth-unit UNIT=nrx_agc``
     - 428f340
     - 8,420
     - 2,844
     - 1,477
     - +459.3
     - +545.6
     - meets
   * - FFE
     - ``make synth-unit UNIT=nrx_ffe``
     - 520cb1d
     - 455,407
     - 20,619
     - 68,219
     - -187.9
     - +0.5
     - **fails**
   * - Level tables
     - ``make synth-unit UNIT=nrx_levels``
     - 428f340
     - 2,841
     - 921
     - 489
     - +501.1
     - +534.0
     - meets
   * - Look-ahead DFE
     - ``make synth-unit UNIT=nrx_dfe_la``
     - 896f9df
     - 102,927
     - 3,464
     - 13,960
     - +311.4
     - +218.8
     - meets
   * - MLSE
     - ``make synth-unit UNIT=nrx_mlse``
     - 5ab2c8f
     - 1,891,689
     - 291,766
     - 252,318
     - +69.4
     - +4.9
     - meets
   * - Clock recovery
     - ``make synth-unit UNIT=nrx_cdr``
     - 428f340
     - 98,359
     - 7,566
     - 13,798
     - +188.5
     - +71.6
     - meets
   * - Adaptation
     - ``make synth-unit UNIT=nrx_adapt``
     - 428f340
     - 14,569
     - 5,295
     - 2,597
     - +134.6
     - +156.5
     - meets
   * - Demap
     - ``make synth-unit UNIT=nrx_demap``
     - 428f340
     - 2,923
     - 1,202
     - 503
     - +1604.3
     - +1395.3
     - meets
   * - Monitor
     - ``make synth-unit UNIT=nrx_mon``
     - 428f340
     - 113,193
     - 18,705
     - 16,468
     - +175.2
     - +263.3
     - meets
   * - Sequencer
     - ``make synth-unit UNIT=nrx_seq``
     - 428f340
     - 1,420
     - 582
     - 242
     - +257.6
     - +277.0
     - meets
   * - Register block
     - ``make synth-unit UNIT=nrx_regs``
     - 428f340
     - 9,289
     - 4,243
     - 1,778
     - +609.3
     - +452.9
     - meets

The stages of the long-reach build under 150 ps:

.. list-table::
   :header-rows: 1
   :widths: 60 20

   * - Stage
     - Worst slack (ps)
   * - ``u_cdr.rows8_q``
     - -10.0
   * - ``g_mlse.u_mlse.g_window.u_window.forward_q``
     - +34.2
   * - ``u_cdr.slicer_fail_q``
     - +61.1
   * - ``u_ffe.g_slot.u_slot.group_q``
     - +73.3
   * - ``g_mlse.u_mlse.g_window.u_window.backward_q``
     - +115.4
   * - ``u_cdr.wrap_q``
     - +142.1
   * - ``g_mlse.u_mlse.g_segment.u_segment.g_level.prefix_q``
     - +142.3

The stages of the low-latency build under 150 ps:

.. list-table::
   :header-rows: 1
   :widths: 60 20

   * - Stage
     - Worst slack (ps)
   * - ``u_cdr.slicer_fail_q``
     - +116.6
   * - ``u_cdr.rows8_q``
     - +138.2
   * - ``u_ffe.g_slot.u_slot.group_q``
     - +138.3

The sub-ADC correction alone, every stage of the unit under 700 ps:

.. list-table::
   :header-rows: 1
   :widths: 60 20

   * - Stage
     - Worst slack (ps)
   * - ``copy_bias_q``
     - +240.5
   * - ``x_sample_q``
     - +423.8
   * - ``u_offset.value_q``
     - +455.3
   * - ``u_gain.value_q``
     - +497.5
   * - ``skew_sum_q``
     - +558.3
   * - ``u_offset.fraction_q``
     - +558.6
   * - ``skew_carry_q``
     - +582.8
   * - ``u_skew.value_q``
     - +616.3
   * - ``u_gain.fraction_q``
     - +619.4
   * - ``u_skew.fraction_q``
     - +627.4

The sub-ADC loops update at edge 5 from requests registered at edge 4, and
each value steps its 16-bit fraction and carries at most one into the value,
so the loop that missed the clock in the long-reach build (the gain, from its
direction register) is no longer a long add followed by a clamp. The
correction at edge 2 adds the selected multiples of four times the gain to a
per-sub-ADC bias registered one edge earlier, on samples that are registered
as radix-4 digits at edge 1. In the long-reach build the sub-ADC stages have
+184.6 ps (``x_sample_q``), +194.5 ps (``copy_bias_q``) and +339.5 ps (the
gain values) or more.

Known issues
------------

- The long-reach build misses the clock by 10.0 ps at edge 8 of the clock
  recovery (``u_cdr.rows8_q[39][15]``, from the look-ahead DFE's output
  register ``u_dfe_la.symbol_q[219]``). The same stage has +138.2 ps in the
  low-latency build and meets in the clock recovery alone, so it is one of the
  stages that move with the rest of the design (below). It is open.
- The FFE alone misses the clock by 187.9 ps at edge 4 (``group_q`` of slot
  127, from the sample port register ``x_q[1024]``), while its layout estimate
  is +0.5 ps. The sample register drives 15 loads and then an inverter of 17
  before the products, and synthesis adds the group with a ripple. The same
  stage meets in both full builds (+73.3 ps long-reach, +138.3 ps
  low-latency), where the sample comes from the sub-ADC correction instead of
  a port register.
- Synthesis sizes every stage against the layout estimate, so the endpoint
  timing of a stage within about 100 ps of zero can move by 100 ps or more
  between runs after changes elsewhere. In the long-reach build these are the
  clock-recovery detector stage (``rows8_q``, ``slicer_fail_q``), the MLSE
  window (``forward_q`` +34.2 ps) and the FFE group sums (+73.3 ps). Each
  layout estimate of a full build is within 70 ps of zero.
- The figures come from the shared working tree at the time of each run,
  whose last commit is given, and may include work of other units that was not
  yet committed. The MLSE unit was run at 5ab2c8f. A later run was stopped to
  give the long-reach build the memory it needs, because the two did not fit
  in the machine's 24 GiB together.
