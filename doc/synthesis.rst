Synthesis and timing
====================

The lane is synthesized at the slow corner of the ASAP7 kit, with its regular
threshold cells, against one clock, the 415.04 MHz word clock (2409 ps). The
constraints are in ``syn/nrx.sdc``, and the tool and its settings are described
in the Tools note (Steps).

Constraints
-----------

===============================================  ==========================
Item                                             Value
===============================================  ==========================
clock ``clk`` on ``clk_i``                       2409 ps
input and output delay, maximum                  30% of the period (722.7 ps)
input and output delay, minimum                  50 ps
``rst_ni``                                       false path
recovery and removal at asynchronous reset pins  false path
maximum transition                               320 ps
===============================================  ==========================

The two false paths are the only exceptions and hold for synthesis alone,
because the port reset has no buffer tree before placement. The router's flow
builds the reset trees and times them. Synthesis does not time hold, so the
minimum delays act only in the router's flow.

Measurement
-----------

``make synth`` synthesizes both build tops at full size, and
``make synth-unit UNIT=<unit>`` one unit alone at P = 128 between port
registers. The unit tops bind ``NRX_CFG_LR``, except the look-ahead DFE, which
binds ``NRX_CFG_LL`` because it drives the PCS there. Each run gives two setup
slacks, and fails if either is negative:

- endpoint timing, with ideal clocks and wires by fan-out, including nets that
  still drive a hundred loads or more,
- the layout estimate, which adds wires by area, the clock tree and port
  buffers, and takes wide nets as buffered.

A stage is a register named without its indexes.

Results
-------

Each figure comes from one run of the make target on a clean export of the
commit given. ``make elab`` passes on both build tops at e19a11c.

========================  ======================================  =======  =========  ==========  ========  ========  =======================================================
Run                       Make target                             Commit   Cells      Area (um2)  Endpoint  Estimate  Worst path (endpoint timing)
========================  ======================================  =======  =========  ==========  ========  ========  =======================================================
Long-reach build          ``make synth-nrx_top_lr``               e19a11c  2,767,228  377,038     -20.5     +13.1     ``u_cdr.u_search.fail_q`` to ``u_cdr.freq_q``, fails
Low-latency build         ``make synth-nrx_top_ll``               e19a11c  684,958    96,396      +19.5     +42.1     ``u_cdr.u_search.fail_q`` to ``u_cdr.freq_q``
Sub-ADC correction        ``make synth-unit UNIT=nrx_adc_if``     8bb64b7  111,348    15,378      +240.5    +372.4    ``u_offset.value_q`` to ``copy_bias_q``
Gain loop                 ``make synth-unit UNIT=nrx_agc``        e19a11c  8,556      1,494       +660.1    +739.5    ``ctrl_q`` to ``vga_q``
FFE                       ``make synth-unit UNIT=nrx_ffe``        6ebddea  518,351    75,438      -424.4    +1.0      ``g_copy.sample_q`` to ``group_q``, fails
Level tables              ``make synth-unit UNIT=nrx_levels``     8bb64b7  2,841      489         +501.1    +534.0    ``target_q`` to ``snap_scaled_q``
Look-ahead DFE            ``make synth-unit UNIT=nrx_dfe_la``     8bb64b7  102,927    13,960      +311.4    +218.8    ``table_q`` to ``partial_q``
MLSE                      ``make synth-unit UNIT=nrx_mlse``       5ab2c8f  1,891,689  252,318     +69.4     +4.9      ``u_window.alpha_q`` to ``u_window.forward_q``
Clock recovery            ``make synth-unit UNIT=nrx_cdr``        e19a11c  107,469    14,863      +163.8    +56.1     ``u_detector.rows8_q`` to ``u_filter.integ_q``
Adaptation                ``make synth-unit UNIT=nrx_adapt``      e19a11c  16,440     2,877       +54.3     +101.3    ``u_error.symbol_s8_q`` to ``u_error.tap_delta_q``
Demap                     ``make synth-unit UNIT=nrx_demap``      8bb64b7  2,923      503         +1604.3   +1395.3   output register ``pcs_valid_o``
Monitor                   ``make synth-unit UNIT=nrx_mon``        8bb64b7  113,193    16,468      +175.2    +263.3    ``dec_q`` to ``u_snr.error_q``
Sequencer                 ``make synth-unit UNIT=nrx_seq``        e19a11c  1,820      305         +202.2    +228.8    ``acq_timer_q`` to ``acq_timer_q``
Register block            ``make synth-unit UNIT=nrx_regs``       e19a11c  9,617      1,843       +867.1    +799.5    ``decode_q`` to ``u_store.cdr_ctrl_q``
========================  ======================================  =======  =========  ==========  ========  ========  =======================================================

Slacks are in ps. The monitor row was run with the register-file macro's
Liberty added to ``SYNTH_LIBS``, without which the macro is built from
flip-flops (138,869 cells, +320.5 ps). The stages of the two builds under 150 ps of endpoint slack
(``make synth-nrx_top_lr`` and ``make synth-nrx_top_ll`` at e19a11c):

======================================================  ===============  ================
Stage                                                   Long-reach (ps)  Low-latency (ps)
======================================================  ===============  ================
``u_cdr.freq_q``                                        -20.5            +19.5
``u_cdr.u_search.best_q``                               +53.5            over 150
``u_cdr.u_search.fail_q``                               +54.6            over 150
``u_cdr.wrap_q``                                        +76.2            over 150
``u_cdr.u_detector.rows8_q``                            +77.2            over 150
``g_mlse.u_mlse.g_window.u_window.forward_q``           +85.7            -
``u_cdr.u_lock.total_q``                                +103.9           +132.4
``u_cdr.u_lock.sum_q``                                  +105.5           +133.7
``g_mlse.u_mlse.g_window.u_window.backward_q``          +118.0           -
``u_ffe.g_slot.u_slot.group_q``                         +135.2           +72.2
``g_mlse.u_mlse.g_segment.u_segment.g_level.prefix_q``  +136.3           -
``g_mlse.u_mlse.g_segment.u_segment.g_level.suffix_q``  +144.4           -
``u_adapt.u_error.tap_delta_q``                         over 150         +144.9
``u_adc_if.copy_bias_q``                                +145.5           over 150
======================================================  ===============  ================

Known issues
------------

- The long-reach build misses by 20.5 ps in the clock recovery's frequency
  stage (six endpoints of ``freq_q``, layout estimate +13.1 ps). The path runs
  through a carry ripple of about 24 full adders and a gate with 17 loads
  before the frequency register. It is open.
- The FFE alone misses by 424.4 ps by endpoint timing with a layout estimate
  of +1.0 ps. It keeps one sample copy for each pair of slots, and synthesis
  sizes the radix-4 recoding chain of each copy against the estimate, which
  puts less load on those nets than endpoint timing. The same RTL meets in
  both builds. It is open.
- Synthesis spends the slack left over on area, so the endpoint timing of a
  stage with many nets of 10 or more loads (the FFE tap sums, the frequency
  stage, the MLSE window) moves by 100 ps or more between runs after small
  changes elsewhere.
- The MLSE figures come from a run of the working tree at 5ab2c8f, and the
  MLSE files have not changed since. The sub-ADC correction, level tables,
  look-ahead DFE, demap and monitor were not run again, and their files have
  not changed since 8bb64b7.
