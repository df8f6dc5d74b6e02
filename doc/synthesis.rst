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

Every port, resets included, carries a minimum and a maximum delay. Before
placement only data pins are timed, because the reset nets have no buffer
tree until the layout builds one. Both false paths are written for that reason
and hold for synthesis alone. Synthesis does not time hold, so the minimum
delays act only in the router's flow.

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
zero. The endpoint timing of such a block is then 100 to 200 ps worse wherever
a late path starts on a wide net. A run fails if either slack is negative, and
names the path.

A stage below is a register named without its indexes, for example
``partial_q`` for every bit of ``partial_q[k][h]``. The port registers of the
unit tops meet the clock in every run and are not listed.

Unit results
------------

Look-ahead DFE (``make synth-unit UNIT=nrx_dfe_la``): 102,756 cells, 3,464
registers, 13,853 um2. Layout estimate +127.8 ps.

.. list-table::
   :header-rows: 1

   * - Stage (edge)
     - Register
     - Worst slack (ps)
   * - speculative compare, prefix levels 1 to 4 (6)
     - ``partial_q``, ``flag_q``
     - +281.8, +603.8
   * - prefix levels 5 to 7, resolution (7)
     - ``symbol_q``, ``out_flag_q``, ``seed_q``
     - +1071.1, +952.1, +1184.9

The edge 6 stage had been reported at -351 ps before this run, with the layout
estimate at +51 ps at the time. The run here meets it on both figures, so the
prefix split is unchanged. Its estimate margin (+127.8 ps) is the smallest of
the units that pass.

FFE (``make synth-unit UNIT=nrx_ffe``): 452,508 cells, 20,618 registers,
67,504 um2. Layout estimate +15.1 ps. **Fails** on endpoint timing.

.. list-table::
   :header-rows: 1

   * - Stage (edge)
     - Register
     - Worst slack (ps)
   * - word and history (3)
     - ``word_q``, ``history_q``
     - +2239.8, +1798.9
   * - products, group sums of four taps (4)
     - ``group_q``
     - -195.8
   * - group sum, rounding, saturation (5)
     - ``y_q``
     - +709.9
   * - coefficient banks
     - ``shadow_q``, ``active_q``
     - +1430.3, +1390.9

The failing path runs from ``history_q[47]`` to ``g_slot[4].u_slot.group_q``.
About 1.1 ns of it is the fan-out of the sample register (69 loads, then 108
through one inverter, at slews of 300 to 460 ps, above the library limit of
320 ps), and the rest is a ripple carry chain that synthesis chose under the
estimate.

Sub-ADC correction (``make synth-unit UNIT=nrx_adc_if``), under the
transition limit: 99,535 cells, 10,675 registers, 13,730 um2. Worst slack
+51.0 ps (``gain_q``), layout estimate +14.2 ps.

.. list-table::
   :header-rows: 1

   * - Stage (edge)
     - Register
     - Worst slack (ps)
   * - offset and gain correction (2)
     - ``x_sample_q``
     - +77.0
   * - gain, offset and skew loops
     - ``gain_acc_q``, ``gain_q``, ``offset_acc_q``, ``offset_q``,
       ``skew_sum_q``, ``skew_acc_q``, ``skew_q``
     - +84.6, +51.0, +226.4, +199.9, +163.7, +53.8, +53.9
   * - level and magnitude sums
     - ``level_total_q``, ``magnitude_total_q``
     - +671.9, +790.3

Before the RTL change the same run gave -86.3 ps at ``x_sample_q`` (from
``gain_q[2]``), with 79,929 cells and 11,456 um2. Synthesis had taken the
gain as the recoded operand of the product, so each gain bit reached the
partial products of its four slots through nets of 50 loads, and then added
the product with a ripple. Synthesis joins registers that hold equal values,
so copies of the gain register do not survive. The correction is now written
as rows: the radix-4 digits of the sample and of the offset choose multiples
of the gain (4 x gain and -gain), and the rows, the rounding half and the
sign corrections are reduced to a sum and a carry row before one add. No
subtraction precedes the product. This costs 25% more cells and 20% more
area in the unit. Two variants were slower and were not kept: the offset
rows formed once per sub-ADC (-75.2 ps at ``x_sample_q``, 4% fewer cells)
and a carry-select final add (-118.0 ps).

Clock recovery (``make synth-unit UNIT=nrx_cdr``), under the transition
limit: 68,233 cells, 5,798 registers, 9,037 um2. Worst slack -51.6 ps
(``prop_q``), layout estimate +41.0 ps. **Fails** on endpoint timing at
edge 9.

.. list-table::
   :header-rows: 1

   * - Stage (edge)
     - Register
     - Worst slack (ps)
   * - slot weights (7)
     - ``weight_q``
     - +1744.4
   * - detector rows, carry-save group sums (8)
     - ``group_q``
     - +87.8
   * - loop filter (9, 10)
     - ``prop_q``, ``integ_q``, ``freq_q``, ``phase_q``
     - -51.6, -2.6, +198.1, +701.0
   * - frequency search
     - ``grid_mag_q``, ``search_locked_q``
     - +838.4, +1402.4
   * - slicer and density
     - ``slicer_fail_q``, ``toggles_q``
     - +476.6, +855.2

These figures include the rounded integral term. The bit below the integral
shift is registered at edge 9 beside ``integ_q`` and enters the frequency sum
at edge 10 as its carry. The run before it gave -56.7 ps at ``prop_q``,
-14.4 ps at ``integ_q``, +336.0 ps at ``freq_q`` and +620.1 ps at
``phase_q``, with 68,254 cells, 5,797 registers and 9,030 um2.

Before the RTL change the same run gave -198.1 ps at ``group_q`` (from
``dec_q[272]``, the port register of the tentative decisions) and -49.9 ps at
``freq_q``, with 56,969 cells, 4,641 registers and 7,753 um2. Edge 8 then held
the table selection, two 8 by 10 bit products per slot and a 16-term group
sum that synthesis built as a ripple of full adders. The sum is now regrouped
by reference (see the clock recovery unit page, Timing), so edge 8 holds one
product per slot, with the early weight as the radix-4 digits, and a
full-adder tree that ends in carry-save rows. The weights add 1,152
registers, and the unit grew by 20% in cells and 16% in area, while the
number of products per word fell from 2P to P + 1.

The frequency accumulator failed in the low-latency build (see below) on the
grid step and on the lock test of the search. The candidates are now clamped
before the search decision selects one, the grid value is clamped case by
case, and the lock test compares the unsaturated failure sum beside the dwell
compares. With the grid change alone the unit run left ``freq_q`` at
-168.6 ps (from ``dwell_q`` through the lock test), and with all three it
gives +336.0 ps.

Edge 9 adds the 16 carry-save rows of the groups, then shifts and clamps.
Its slack moved between runs with small changes elsewhere in the unit: +75.8
ps with the first version of the change, then -144.1, -8.7 and -56.7 ps
(the last with the proportional clamp compared on the unshifted sum).
Synthesis builds the 16-row sum as a chain of full adders sized against the
layout estimate, so the stage has no margin of its own. It stays open in the
unit run.

We tried to register the gated sum with kp, ki and the integral enable at
edge 9, and shift and clamp at edge 10, which leaves the loop length alone.
Edge 9 then gave between -6.1 and +28.1 ps (``gated_sum_q``), but edge 10
failed in every variant, so none was kept:

- shift and clamp at edge 10 as they were: -157.6 ps at ``wrap_q`` from
  ``kp_q``, through the limit shift, the clamp compare and the phase add
- the clamp limits shifted at edge 9 and registered: -165.6 ps at
  ``freq_q`` from ``ki_q``, through the integral shift and the frequency add
- the shifts also selected by one-hot registers: -79.1 ps at ``phase_q``,
  from the clamp compare
- a phase sum formed for each clamp outcome and selected by the compare:
  -119.4 ps at ``wrap_q``

Synthesis built the clamp compare and the phase add as carry chains in
series, so the 600 ps that ``phase_q`` had to spare did not cover them.

Level tables (``make synth-unit UNIT=nrx_levels``): 2,709 cells, 910
registers, 471 um2. Worst slack +672.4 ps (``snap_scaled_q``), layout estimate
+723.5 ps. Every other stage has more than 1.6 ns.

Demap (``make synth-unit UNIT=nrx_demap``): 2,922 cells, 1,202 registers,
502 um2. Worst slack of the unit's own registers +1778.1 ps (``data_q``),
layout estimate +1395.3 ps.

Register block (``make synth-unit UNIT=nrx_regs``), under the transition
limit: 6,350 cells, 2,385 registers, 1,116 um2. Worst slack +707.5 ps
(``snap_q``), then +722.2 ps (``irq_status_q``) and +749.0 ps (``count_q``),
layout estimate +597.2 ps.

Before the RTL change the same run gave +181.3 ps at ``irq_status_q`` and
+242.6 ps at ``count_q``. In the low-latency build these paths start at the
APB port, and the clear of a counter by a read (decoded from the bus) ran
through the 32-bit saturating add and the maximum compare. The clear now only
selects the increment at the end, the saturation interrupt is decided from
the low byte and the all-ones prefix of the upper bits, and the saturating add
carries the low byte's carry into the upper bits through a prefix taken from
the register alone. A first version without the last step left ``count_q`` at
-12.6 ps in the unit run, because synthesis built the 32-bit add as a ripple
with the saturation at its end.

MLSE (``make synth-unit UNIT=nrx_mlse``), under the transition limit:
1,891,857 cells, 291,766 registers, 252,313 um2. Worst slack +67.3 ps
(``u_window.backward_q``), layout estimate +1.0 ps (``alpha_q`` to
``forward_q``). The window and segment stages are listed below, and every
other stage has more than 800 ps.

.. list-table::
   :header-rows: 1

   * - Edge
     - Register
     - Worst slack (ps)
   * - 7 to 10
     - segment ``suffix_q``, ``prefix_q``, ``arg_q``
     - +144.9, +151.8, +184.0
   * - 12
     - ``beta_q``, ``alpha_q``
     - +893.1, +897.7
   * - 13
     - ``backward_q``, ``forward_q``, ``pair_q``
     - +67.3, +79.1, +945.9
   * - 14
     - ``margin_q``, ``pair_index_q``
     - +295.1, +1136.2
   * - 15
     - ``symbol_q``, ``flag_q``
     - +1078.8, +1771.8

Before the window change the same run gave 1,895,521 cells, -136.0 ps at
``margin_q`` (from ``sum_q``), -124.1 ps at ``pair_index_q`` and -43.5 ps at
``sum_q`` (from ``alpha_q`` and ``beta_q``), with a layout estimate of
+1.1 ps. In this unit synthesis builds the compares and adds as ripple
chains, so every compare or add in series costs a whole chain. The forward
and backward metrics are now registered apart at edge 13 and summed at edge
14, where the margins come from all differences of the four sums at once and
the best pair from all its comparisons at once. A first version that added alpha and beta to the prefix
and suffix entries at edge 12 and kept the sums at edge 13 left ``sum_q`` at
-152.4 ps (from the new edge 12 registers through the minima and the add),
so it was not kept. The long-reach build under Full builds was run before the
window change.

Full builds
-----------

Low-latency build (``make synth-nrx_top_ll``, part of ``make synth``), under
the transition limit: 481,383 cells, 24,812 registers, 67,202 um2. Worst slack
+16.2 ps (``u_adc_if.skew_sum_q``), layout estimate +33.3 ps. The stages under
300 ps are listed below, and every other stage has more.

.. list-table::
   :header-rows: 1

   * - Unit
     - Register
     - Worst slack (ps)
   * - ``nrx_adc_if``
     - ``skew_sum_q``, ``gain_acc_q``, ``gain_q``, ``x_sample_q``,
       ``skew_q``, ``skew_acc_q``, ``offset_q``, ``offset_acc_q``
     - +16.2, +24.0, +25.4, +57.1, +128.1, +129.1, +258.1, +261.4
   * - ``nrx_cdr``
     - ``group_q``, ``prop_q``, ``integ_q``, ``fail_q``, ``freq_q``
     - +121.4, +188.0, +202.0, +248.9, +276.8
   * - ``nrx_ffe``
     - ``group_q`` (12 taps)
     - +124.6
   * - ``nrx_dfe_la``
     - ``partial_q``
     - +188.9

The register block has +355.5 ps at ``count_q`` and +646.4 ps at
``irq_status_q``. The cells and area include the changes to the clock
recovery, the sub-ADC correction and the register block described under the
unit results.

Before those changes, and without the transition limit, the build gave
-272.1 ps from the DFE output register ``u_dfe_la.symbol_q[138]`` into
``u_cdr.group_q[8][20]``, -188.7 ps at ``u_regs.irq_status_q``, -25.1 ps at
``u_cdr.freq_q``, -5.2 ps at ``u_regs.count_q`` and -4.0 ps at
``u_adc_if.x_sample_q``, with 452,765 cells and 63,637 um2. A build with all
changes but the lock test of the search gave +49.1 ps (``x_sample_q``), and one
before the grid change gave -111.9 ps at ``u_cdr.freq_q`` (from the register
block's control fields through the grid step). The low-latency build is
about 480,000 cells, not a million.

Long-reach build (``make synth-nrx_top_lr``), under the transition limit,
after the MLSE window change: 2,551,835 cells, 322,388 registers,
347,041 um2. Worst slack -122.7 ps (``u_adc_if.gain_q``, from
``gain_dir_q``), layout estimate +0.5 ps. **Fails** on the endpoint figure.
The stages under 0 ps are the sub-ADC gain loop (``gain_q`` -122.7,
``gain_acc_q`` -69.1), the sub-ADC skew sum (``skew_sum_q`` -11.1) and the
clock-recovery edge 9 (``integ_q`` -22.2, ``prop_q`` -17.7). The MLSE window
meets, with +81.8 ps at ``forward_q`` as its worst stage, and
``x_sample_q`` has +22.7 ps.

The run before the MLSE window change gave 2,561,222 cells and -149.4 ps at
``g_mlse.u_mlse.g_window[5].u_window.margin_q``, with the gain loop at
-36.9 ps. The gain loop moves by about 90 ps between the two runs without any
change to its RTL.

Open timing work
----------------

The results of the sub-ADC correction, the clock recovery, the register block
and the low-latency build were measured under the transition limit. The
others were measured before it was added. With the limit, and with no change
to the RTL, the FFE unit run (``make synth-unit UNIT=nrx_ffe``) gives 454,503
cells and 68,082 um2, and meets on both figures: endpoint timing +29.2 ps
(``group_q``), layout estimate +8.9 ps, ``y_q`` +708.8 ps. The look-ahead
DFE, level tables and demap units and the long-reach build must still be
measured under the limit.

We also tried group sums of two taps in place of four in the FFE, without the
limit. That left the edge 4 stage at -22.5 ps with 67% more registers, so it
was not kept.

Synthesis sizes every stage against the layout estimate, so a stage whose
late path starts on a wide net, or whose sums synthesis builds as a chain,
can move by 100 ps or more between runs after small changes elsewhere in the
unit. Still open:

- clock recovery edge 9 (``prop_q``, ``integ_q``), -51.6 ps in the unit run
  and +188.0 ps in the low-latency build before the integral term was
  rounded. Moving the shift and clamp to edge 10 failed there (see the unit
  results)
- the long-reach build: the sub-ADC gain loop, the skew sum and the
  clock-recovery edge 9 (see Full builds). The gain loop path was not
  changed, and it also failed once in a low-latency run (-34.8 ps) that met
  in the later ones.
