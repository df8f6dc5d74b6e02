Synthesis and timing
====================

The lane is synthesized at the slow corner of the ASAP7 kit, with its regular
threshold cells, against one clock, the 415.04 MHz word clock (2409 ps). The
constraints are in ``syn/nrx.sdc``, and the settings of the run and the tool
that makes it are described in the Tools note of the tools folder.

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

Every port, resets included, carries a minimum and a maximum delay.
Synthesis does not time hold, so the minimum delays act only in the router's
flow. The transition limit keeps synthesis from leaving wide nets unbuffered
for the layout.

Timing exceptions
-----------------

The two false paths are the only exceptions, and both hold for synthesis
alone:

- ``rst_ni`` is cut because the port reset has no buffer tree before
  placement, so its arrival at thousands of reset pins cannot be timed yet.
- Recovery and removal checks at asynchronous reset pins are cut for the same
  reason. The router's flow builds the reset trees and times both.

Measurement
-----------

``make synth`` synthesizes each shipped build top (``nrx_top_lr`` and
``nrx_top_ll``) at full size. ``make synth-unit UNIT=nrx_ffe`` synthesizes one
unit alone at P = 128 between port registers (``syn/nrx_syn_*.sv``). The unit
tops bind ``NRX_CFG_LR``, the larger configuration, except the look-ahead DFE,
which binds ``NRX_CFG_LL`` because it drives the PCS there.

Each run gives two setup slacks:

- endpoint timing, which times the netlist as it stands with ideal clocks and
  wires by fan-out, including nets that still drive a hundred loads or more
- the layout estimate, which adds wires by area, the clock tree and port
  buffers, and takes wide nets as buffered by the layout

A run fails if either slack is negative, and names the path. A stage is a
register named without its indexes, for example ``group_q`` for every bit of
``g_slot[k].u_slot.group_q[b]``.

Results
-------

Each figure comes from one run of the make target on a clean export of the
commit given, except the MLSE (see the known issues). The worst path is named by its stages. ``make elab`` passes on both
build tops at e19a11c.

.. list-table::
   :header-rows: 1
   :widths: 14 26 8 10 9 9 9 30 7

   * - Run
     - Make target
     - Commit
     - Cells
     - Area (um2)
     - Endpoint (ps)
     - Estimate (ps)
     - Worst path (endpoint timing)
     - Result
   * - Long-reach build
     - ``make synth-nrx_top_lr``
     - e19a11c
     - 2,767,228
     - 377,038
     - -20.5
     - +13.1
     - ``u_cdr.u_search.fail_q`` to ``u_cdr.freq_q``
     - **fails**
   * - Low-latency build
     - ``make synth-nrx_top_ll``
     - e19a11c
     - 684,958
     - 96,396
     - +19.5
     - +42.1
     - ``u_cdr.u_search.fail_q`` to ``u_cdr.freq_q``
     - meets
   * - Sub-ADC correction
     - ``make synth-unit UNIT=nrx_adc_if``
     - 8bb64b7
     - 111,348
     - 15,378
     - +240.5
     - +372.4
     - ``u_offset.value_q`` to ``copy_bias_q``
     - meets
   * - Gain loop
     - ``make synth-unit UNIT=nrx_agc``
     - e19a11c
     - 8,556
     - 1,494
     - +660.1
     - +739.5
     - port register ``ctrl_q`` to ``vga_q``
     - meets
   * - FFE
     - ``make synth-unit UNIT=nrx_ffe``
     - 6ebddea
     - 518,351
     - 75,438
     - -424.4
     - +1.0
     - ``g_copy.sample_q`` to ``group_q`` of slot 80
     - **fails**
   * - Level tables
     - ``make synth-unit UNIT=nrx_levels``
     - 8bb64b7
     - 2,841
     - 489
     - +501.1
     - +534.0
     - ``target_q`` to ``snap_scaled_q``
     - meets
   * - Look-ahead DFE
     - ``make synth-unit UNIT=nrx_dfe_la``
     - 8bb64b7
     - 102,927
     - 13,960
     - +311.4
     - +218.8
     - port register ``table_q`` to ``partial_q``
     - meets
   * - MLSE
     - ``make synth-unit UNIT=nrx_mlse``
     - 5ab2c8f
     - 1,891,689
     - 252,318
     - +69.4
     - +4.9
     - ``u_window.alpha_q`` to ``u_window.forward_q`` of window 7
     - meets
   * - Clock recovery
     - ``make synth-unit UNIT=nrx_cdr``
     - e19a11c
     - 107,469
     - 14,863
     - +163.8
     - +56.1
     - ``u_detector.rows8_q`` to ``u_filter.integ_q``
     - meets
   * - Adaptation
     - ``make synth-unit UNIT=nrx_adapt``
     - e19a11c
     - 16,440
     - 2,877
     - +54.3
     - +101.3
     - ``u_error.symbol_s8_q`` to ``u_error.tap_delta_q``
     - meets
   * - Demap
     - ``make synth-unit UNIT=nrx_demap``
     - 8bb64b7
     - 2,923
     - 503
     - +1604.3
     - +1395.3
     - output register ``pcs_valid_o``
     - meets
   * - Monitor
     - ``make synth-unit UNIT=nrx_mon``
     - 8bb64b7
     - 113,193
     - 16,468
     - +175.2
     - +263.3
     - port register ``dec_q`` to ``u_snr.error_q``
     - meets
   * - Sequencer
     - ``make synth-unit UNIT=nrx_seq``
     - e19a11c
     - 1,820
     - 305
     - +202.2
     - +228.8
     - ``acq_timer_q`` to ``acq_timer_q``
     - meets
   * - Register block
     - ``make synth-unit UNIT=nrx_regs``
     - e19a11c
     - 9,617
     - 1,843
     - +867.1
     - +799.5
     - ``decode_q`` to ``u_store.cdr_ctrl_q``
     - meets

The stages of the full builds under 150 ps, both at e19a11c:

.. list-table::
   :header-rows: 1
   :widths: 60 14 14

   * - Stage
     - Long-reach (ps)
     - Low-latency (ps)
   * - ``u_cdr.freq_q``
     - -20.5
     - +19.5
   * - ``u_cdr.u_search.best_q``
     - +53.5
     - over 150
   * - ``u_cdr.u_search.fail_q``
     - +54.6
     - over 150
   * - ``u_ffe.g_slot.u_slot.group_q``
     - +135.2
     - +72.2
   * - ``u_cdr.wrap_q``
     - +76.2
     - over 150
   * - ``u_cdr.u_detector.rows8_q``
     - +77.2
     - over 150
   * - ``g_mlse.u_mlse.g_window.u_window.forward_q``
     - +85.7
     - -
   * - ``u_cdr.u_lock.total_q``
     - +103.9
     - +132.4
   * - ``u_cdr.u_lock.sum_q``
     - +105.5
     - +133.7
   * - ``g_mlse.u_mlse.g_window.u_window.backward_q``
     - +118.0
     - -
   * - ``g_mlse.u_mlse.g_segment.u_segment.g_level.prefix_q``
     - +136.3
     - -
   * - ``g_mlse.u_mlse.g_segment.u_segment.g_level.suffix_q``
     - +144.4
     - -
   * - ``u_adapt.u_error.tap_delta_q``
     - over 150
     - +144.9
   * - ``u_adc_if.copy_bias_q``
     - +145.5
     - over 150


Known issues
------------

- The long-reach build misses the clock by 20.5 ps in the clock recovery's
  frequency stage (``u_cdr.u_search.fail_q[0]`` to ``u_cdr.freq_q[5]``, six
  endpoints of ``freq_q`` under zero), while its layout estimate is +13.1 ps.
  The path runs through a carry ripple of about 24 full adders, then a gate
  with 17 loads, before the frequency register. The clock recovery alone meets
  with +163.8 ps, and the same stage has +19.5 ps in the low-latency build.
  The FFE tap sums, which missed by 47.0 ps at 6e55daa, have +135.2 ps. It is
  open.
- The FFE alone misses the clock by 424.4 ps by endpoint timing, while its
  layout estimate is +1.0 ps (4,983 endpoints of ``group_q`` under zero). Its
  RTL holds one copy of the samples for each pair of slots (FFE unit note), so
  no sample or select net drives the products of more than two slots. With
  these copies, synthesis builds the radix-4 recoding of each copy as a chain
  of about 15 gates before the tap sums, mostly the smallest inverters and
  AND-OR gates with 9 to 20 loads, and sizes it against the layout estimate.
  The estimate puts less load on such nets than endpoint timing (9.5 fF
  against 13.4 fF on an inverter that drives 15 pins), and the difference adds
  up along the chain: the path that the estimate gives +1.0 ps has -297.5 ps
  by endpoint timing. The same RTL gives the tap sums +135.2 ps in the
  long-reach build and +72.2 ps in the low-latency build.
  Without the copies the FFE alone met (+63.5 ps at 1e2f5ee) and the
  long-reach build missed by 47.0 ps at 6e55daa. With one copy for every four
  slots the long-reach build missed by 25.9 ps in the FFE (a clean export of
  848873a with the FFE of 7741246). A variant with groups of two taps at
  edge 4, not committed, still missed alone by 346.9 ps with an estimate of
  +67.8 ps, so the miss does not come from the depth of the tap sums. A fan-out
  limit or heavier wires per pin in the synthesis estimate (settings of the
  synthesis script) have not been tried. It is open.
- Synthesis sizes every stage against the layout estimate and spends the time
  left over on area, so the estimate of a large block ends a few picoseconds
  above zero, and the endpoint timing of a stage whose late path runs through
  many nets of 10 or more loads moves by 100 ps or more between runs after
  small changes elsewhere. The FFE tap sums, the clock recovery's frequency
  stage and the MLSE window are such stages.
- The MLSE unit was not run again. Its figures come from a run of the working
  tree at 5ab2c8f, which may have held uncommitted work of other units. The
  MLSE files have not changed since that commit.
- The sub-ADC correction, level tables, look-ahead DFE, demap and monitor
  were not run again. Their own files have not changed since 8bb64b7, and the
  shared package has only gained fields of other units since.
