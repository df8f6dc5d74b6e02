Synthesis and timing
====================

The lane is synthesized at the slow corner of the ASAP7 kit, with its regular
threshold cells, against one clock, the 415.04 MHz word clock (2409 ps). The
constraints are in ``syn/nrx.sdc``, and the settings of the run and the tool
that makes it are described in ``tools/README.rst``.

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
commit given, except the MLSE (below). The worst path is named by its
stages.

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
     - 6e55daa
     - 2,728,359
     - 373,698
     - -47.0
     - +39.9
     - ``u_ffe.history_q`` to ``u_ffe`` ``group_q`` of slot 0
     - **fails**
   * - Low-latency build
     - ``make synth-nrx_top_ll``
     - 8f08c2a
     - 667,002
     - 94,683
     - +25.6
     - +68.8
     - ``u_ffe.history_q`` to ``u_ffe`` ``group_q`` of slot 0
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
     - 8f08c2a
     - 8,449
     - 1,480
     - +727.8
     - +807.6
     - port register ``ctrl_q`` to ``clip_total_q``
     - meets
   * - FFE
     - ``make synth-unit UNIT=nrx_ffe``
     - 1e2f5ee
     - 450,832
     - 68,915
     - +63.5
     - +10.1
     - port register ``x_q`` (valid) to ``group_q`` of slot 127
     - meets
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
     - 8f08c2a
     - 107,181
     - 14,842
     - +101.2
     - +38.8
     - ``u_search.fail_q`` to ``freq_q``
     - meets
   * - Adaptation
     - ``make synth-unit UNIT=nrx_adapt``
     - 8f08c2a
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
     - 8f08c2a
     - 1,645
     - 276
     - +304.2
     - +321.4
     - ``acq_timer_q`` to ``acq_timer_q``
     - meets
   * - Register block
     - ``make synth-unit UNIT=nrx_regs``
     - 8bb64b7
     - 9,593
     - 1,834
     - +866.2
     - +692.4
     - ``decode_q`` to ``u_store.cdr_ctrl_q``
     - meets

The stages of the full builds under 150 ps:

.. list-table::
   :header-rows: 1
   :widths: 60 14 14

   * - Stage
     - Long-reach (ps)
     - Low-latency (ps)
   * - ``u_ffe.g_slot.u_slot.group_q``
     - -47.0
     - +25.6
   * - ``u_cdr.freq_q``
     - +59.0
     - +54.8
   * - ``u_cdr.u_filter.direct_q``
     - +64.1
     - over 150
   * - ``g_mlse.u_mlse.g_window.u_window.forward_q``
     - +96.6
     -
   * - ``u_cdr.wrap_q``
     - over 150
     - +120.5
   * - ``g_mlse.u_mlse.g_segment.u_segment.g_level.arg_q``
     - +137.7
     -
   * - ``g_mlse.u_mlse.g_segment.u_segment.g_level.prefix_q``
     - +137.7
     -
   * - ``u_cdr.u_detector.rows8_q``
     - over 150
     - +141.3

In the FFE alone the tap sums at edge 4 (``group_q``) are the only stage under
150 ps. Every other unit has more than 150 ps in each stage, except the
adaptation engine (``u_error.tap_delta_q``, +54.3 ps), the clock recovery
(``freq_q``, +101.2 ps) and the MLSE, whose run gave only its worst path.


Known issues
------------

- The long-reach build misses the clock by 47.0 ps in the FFE at edge 4
  (``u_ffe.history_q[63]`` to ``g_slot[0].u_slot.group_q[117]``, eight
  endpoints in slots 0 to 7, all from that register), while its layout
  estimate is +39.9 ps. Synthesis forms the radix-4 selects of each history
  sample once and shares them between the slots that read the sample. On this
  path the register drives 91 loads, an inverter 86 loads at a 392 ps slew and
  the select gate 62 loads at 413 ps, both above the 320 ps limit. The layout
  estimate takes such nets as buffered by the layout, so the sizing does not
  see them. The same stage has +25.6 ps in the low-latency build and +63.5 ps
  in the FFE alone. Copies of the sample registers per group of slots, written
  in the RTL, do not split this fan-out, because synthesis joins registers
  that load equal values. Registering the radix-4 selects of the samples at
  edge 3 would start these nets at registers, but the FFE no-mix proof does
  not decide within its bound on a recoded form of the products (FFE unit
  note). A fan-out limit in the synthesis script would make synthesis buffer
  these nets itself, but it changes every run and has not been tried. It is
  open.
- Synthesis sizes every stage against the layout estimate and spends the time
  left over on area, so the estimate of a large block ends a few picoseconds
  above zero, and the endpoint timing of a stage whose late path starts on a
  wide net moves by 100 ps or more between runs after small changes
  elsewhere. The FFE tap sums, the clock recovery's frequency and detector
  stages and the MLSE window are such stages. The worst path of the FFE alone
  starts at the valid register of the unit top, whose look-ahead gate feeds
  the three-product group of slots 125 to 127.
- The low-latency build ran at 8f08c2a and the long-reach build at 6e55daa.
  The RTL is the same at both commits.
- The MLSE unit was not run again. Its figures come from a run of the working
  tree at 5ab2c8f, which may have held uncommitted work of other units. The
  MLSE files have not changed since that commit.
