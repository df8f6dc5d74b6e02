Interface
=========

The lane has one clock, ``clk_i``, which also runs the APB port. Every input
is sampled at a rising edge and every output comes from a register, except
``apb_rsp_o.prdata`` and ``pslverr`` (decoded from registered state in the
access phase), ``irq_o`` (the AND-OR of two registers), and ``vga_code_o`` and
``ctle_code_o`` (a selection between register fields and the gain loop's code
register). P is the symbols per word and S the sub-ADC count (128 and 32 in
both builds). Edges follow the pipeline table of the architecture notes: edge
1 registers an ADC word and edge N+1 its PCS word.

Ports
-----

=====================  ===  =====  =============================================================
Port                   Dir  Width  Timing and meaning
=====================  ===  =====  =============================================================
``clk_i``              in   1      word clock, 415.04 MHz (2409 ps)
``rst_ni``             in   1      port reset, active low, asserted asynchronously, released
                                   through two flops at edge R
``adc_valid_i``        in   1      the word on ``adc_data_i`` is valid, sampled at edge 1
``adc_data_i``         in   P x 8  sample m in bits 8m+7:8m, two's complement, from sub-ADC
                                   m mod S, sampled at edge 1
``interp_code_o``      out  6      interpolator code, 64 steps a UI, at most 4 steps a word
``vga_code_o``         out  6      ``agc.CTRL.VGA_CODE`` while ``ENABLE`` is 0 or ``VGA_MANUAL``
                                   is 1, else the gain loop's code
``ctle_code_o``        out  4      ``agc.CTRL.CTLE_CODE`` while ``ENABLE`` is 0 or
                                   ``CTLE_MANUAL`` is 1, else ``agc.CTLE_TABLE`` entry
                                   ``VGA code >> 3``
``skew_code_o``        out  S x 6  signed skew code of sub-ADC j in bits 6j+5:6j, at most one
                                   step a word
``pcs_valid_o``        out  1      PCS word valid, high only in data mode
``pcs_data_o``         out  2P     slot m in bits 2m+1 (first bit) and 2m, registered at N+1
``pcs_flag_o``         out  P      reliability flag of each slot
``pcs_slip_o``         out  1      a slip lies in front of slot 0 of this word
``pcs_slip_repeat_o``  out  1      1 for a repeated symbol, 0 for a dropped one
``apb_req_i``          in   -      APB4 ``psel``, ``penable``, ``pwrite``, ``paddr`` (12),
                                   ``pprot`` (3, ignored), ``pwdata`` (32), ``pstrb`` (4)
``apb_rsp_o``          out  -      APB4 ``pready``, ``prdata`` (32), ``pslverr``
``irq_o``              out  1      level, active high, OR of ``lane.IRQ_STATUS`` AND
                                   ``lane.IRQ_ENABLE``
=====================  ===  =====  =============================================================

Resets
------

The port reset ``rst_ni`` resets the whole lane and holds the datapath reset
until edge R. The datapath leaves the port reset at R+1, so the first ADC word
taken is the one registered at R+2. The datapath reset is the field
``lane.CTRL.DP_RESET``, registered once more, so the datapath enters reset at
edge W+1 of the write that sets it and leaves at W+1 of the write that clears
it. It holds the pipeline, the clock-recovery loop, the calibration loops, the
gain loop's statistics and signal detect, the sequencer (in ``IDLE``), the
monitor's word pipeline and every adaptation group (frozen), while APB stays
live. The codes, both banks, the levels, the target, the adaptation
accumulators, the counters and the histogram keep their values. After the
release the first valid PCS word carries the first valid ADC word registered
after it, N edges later.

=======================================  ===========  ==============  ==================================
Port                                     Reset value  Port reset      Datapath reset
=======================================  ===========  ==============  ==================================
``adc_valid_i``, ``adc_data_i``          -            ignored         ignored, no word enters
``interp_code_o``, ``skew_code_o``       0            0               hold
``vga_code_o``, ``ctle_code_o``          0            0               hold, APB can change them, the
                                                                      gain loop does not step
``pcs_valid_o``                          0            0               0
``pcs_slip_o``, ``pcs_slip_repeat_o``    0            0               0
``pcs_data_o``, ``pcs_flag_o``           not reset    undefined       undefined
``apb_rsp_o.pready``                     0            0               1
``apb_rsp_o.pslverr``, ``prdata``        0            0               as for any access
``irq_o``                                0            0               follows the status bits, which
                                                                      datapath events no longer set
=======================================  ===========  ==============  ==================================

APB
---

The port is an APB4 slave without wait states. A transfer completes at the
first edge W of its access phase with PSEL, PENABLE and PREADY high.

- PREADY is low during the port reset and for one more edge, and rises at
  R+1, so the first transfer completes at R+2. A transfer started while
  PREADY was low waits and completes then. From R+1 on every transfer
  completes in its first access cycle.
- PRDATA and PSLVERR are valid in the access phase and 0 outside it. PRDATA is
  0 on a write and on a transfer that ends with PSLVERR.
- A read has no side effect except on an RC register and a histogram bin, and
  a refused read has none. Status registers return the state after the
  previous edge.

A transfer ends with PSLVERR and changes nothing when:

- the address is beyond 0xCFF, in a gap, at an array entry beyond the build's
  count, or in the ``mlse`` block of the LL build,
- ``paddr[1:0]`` is not 0,
- a write reaches an RO or RC register,
- a write strobes a byte lane that holds a field owned by a running group
  (Owned values),
- the register is marked DP in the register map and the datapath reset is
  asserted before W. These are ``cdr.FREQ_LOAD``, ``agc.STATUS``,
  ``agc.AMPLITUDE`` and every ``seq`` register but ``CTRL``, ``TIMEOUT`` and
  ``ACQ_LIMIT``. The monitor, the engine and the codes answer during the
  datapath reset.

A write changes only the byte lanes whose ``pstrb`` bit is set, and the other
bits of a field keep their present value. A register that sends a strobe to a
unit (a tap, a level, the target, a sub-ADC offset or gain, the frequency)
sends it for each field with at least one strobed lane, with the value merged
from ``pwdata`` and the present value. A W1C or W1P bit whose lane is not
strobed counts as 0. A write with ``pstrb`` 0 changes nothing and ends without
error unless another rule applies.

A read of ``hist.BIN[b]`` reads bin 64 m + b of the histogram RAM, m being
``mon.HIST_WINDOW.LEVEL``. The register block requests the bin in every cycle
with PSEL high, PWRITE low, PENABLE or PREADY low and a word-aligned PADDR from
0xC00 to 0xCFC, so the RAM reads it at S = W-1 and PRDATA carries it without a
wait state. While PREADY is low after the port reset the request repeats, and
the last one is in the cycle before the completing edge.

Owned values
------------

A value that a running adaptation group updates belongs to that group, and
APB can read it but not write it.

===========================  =====================  ===========================================================
Fields                       Group                  Running while
===========================  =====================  ===========================================================
``adc_if.CORR[i].OFFSET``    sub-ADC offset loop    offset freeze in use 0 (``seq.STATUS.ADC_FREEZE[24]``),
                                                    datapath out of reset
``adc_if.CORR[i].GAIN``      sub-ADC gain loop      gain freeze in use 0 (``seq.STATUS.ADC_FREEZE[25]``),
                                                    datapath out of reset
``ffe.SHADOW[t]``            FFE or gain group      ``adapt.STATUS.RUNNING[0]`` or ``RUNNING[3]``
``levels.TARGET``            target adaptation      ``adapt.STATUS.RUNNING[1]``
``levels.LEVEL[m]``          level adaptation       ``adapt.STATUS.RUNNING[2]``
===========================  =====================  ===========================================================

The FFE and gain groups share the shadow bank, so while either runs every
shadow tap is refused, the main cursor and the first pre-cursor included.

The group's state before W decides. A group runs after edge E when, before E,
the datapath was out of reset and both its software freeze
``adapt.CTRL.FREEZE_*`` and the sequencer's freeze were 0. A write that clears
a freeze bit at W therefore lets the group own its values after W+1, and the
next transfer (W+2 at the earliest) is refused.

The sub-ADC gain loop never steps the gain of sub-ADC 0, which the others
follow. Software sets that common gain with a write of ``adc_if.CORR[0]``
while the loop is frozen.

Field timing
------------

A field held in the register block has its new value after W. A strobe is
registered, so the state behind it changes at W+1. Since the next transfer
completes at W+2 at the earliest, a read after a write returns the written
value. The unit notes give the word that first uses a field.

.. list-table::
   :header-rows: 1
   :widths: 55 45

   * - Fields
     - Takes effect
   * - ``lane.CTRL.DP_RESET``
     - reset asserts or releases at W+1
   * - ``lane.IRQ_ENABLE``, clearing ``lane.IRQ_STATUS``
     - after W, ``irq_o`` follows after W
   * - ``lane.SNAPSHOT``, reading an RC counter
     - at W
   * - other read-write fields
     - at the unit's input after W, mostly sampled at W+1 (the engine's step
       is decoded one edge ahead and first used at W+2)
   * - ``cdr.CTRL`` ``MANUAL``, ``FREEZE``, ``FAST``, ``INTEGRAL_EN`` and
       ``SEARCH``, the clock recovery's sweep and trust fields, and
       ``seq.CTRL.ENABLE`` as it selects them
     - at the clock recovery's input after W+1, through the sequencer's drive
       register. ``cdr.EFFECTIVE`` shows them from W+1
   * - ``vga_code_o``, ``ctle_code_o`` from a manual code or the table
     - change at W
   * - ``adc_if.CORR[i]``, ``ffe.SHADOW[t]``, ``ffe.SWAP``,
       ``levels.LEVEL[m]``, ``levels.TARGET``, ``cdr.FREQ_LOAD``,
       ``mon.CMD``, ``seq.RESTART``
     - strobe in the cycle after W, the unit acts at W+1
   * - histogram bin read
     - RAM read port taken at W-1

Sequencer and software
----------------------

After the port reset a single write of 0x1 to ``seq.CTRL`` brings the lane to
data mode with every other register at its reset value. The software freeze
bits reset to 0 and the gain loop resets enabled on its own code
(``agc.CTRL.ENABLE`` 1, ``VGA_MANUAL`` 0).

While ``ENABLE`` is 1 the sequencer drives the clock recovery's ``MANUAL``
(0), ``FREEZE``, ``FAST``, ``INTEGRAL_EN``, ``SEARCH``, sweep and trust
fields, as well as data mode, the gain loop's run bit and its data-mode rule
(from the preset step on), the adaptation freezes,
the preset loads, the update hold and the choice of the FFE group's
data-mode step ``adapt.START.DATA_STEP`` (sequencer notes, What each state
drives). Unless ``seq.CTRL.ADC_MANUAL`` is 1 it also drives the sub-ADC
offset, gain and skew freezes (sequencer notes, Sub-ADC loops). The register
fields keep the software values. The lock error, the lock limit, the gain
trim, the gain shifts and leads, the density floor, the frequency load, the
search grid and dwell and ``cdr.PHASE_LOCK`` always come from the registers.

The sequencer's preset step loads presets into both FFE banks and the target,
and the grid levels into the level table (sequencer notes, Preset scan), so an unattended start-up, and every relock
from data mode, replaces the taps and the target that software or the engine
left. ``seq.CTRL.PRESET_FORCE`` with ``PRESET`` loads one preset without the
scan. Software that programs its own taps, levels and target writes them once
``seq.STATUS.STATE`` reads ``FREQ``, while every group is still frozen, or
runs the lane with ``ENABLE`` at 0.
The engine ties its taps to the preset of the last load
(``seq.STATUS.PRESET``, 0 after reset), also while ``ENABLE`` is 0. On
preset 0 a running gain group therefore also ties the first post-cursor and
holds the target (engine notes, Preset 0). With the gain group running, the
target adapts only after the sequencer has loaded another preset.

While ``ENABLE`` is 0 the sequencer stays in ``IDLE`` and loads no preset. The
clock recovery takes ``cdr.CTRL`` and ``cdr.DENSITY``, the demapper and the
gain loop's data-mode rule take ``demap.CTRL.DATA_MODE``, and ``ADAPT_MANUAL``
decides the rest:

- 0 (reset): the sequencer freezes every group and holds the gain loop
  (every bit of ``seq.STATUS.ADAPT_FREEZE`` set, ``AGC_RUN`` 0). The VGA code
  stays at the loop's own value, and a manual code still drives the port.
- 1: no sequencer freeze and the run command is 1, so the software freeze
  bits and ``agc.CTRL`` decide alone. Software that runs the engine or the
  gain loop without the sequencer writes ``seq.CTRL`` = 0x2 first.

Signal detect and loss of signal run whatever the run command is. The sub-ADC
loops take the freeze bits of ``adc_if.CTRL``, which reset to 1. The engine is
in start-up mode while ``adapt.START.BLIND`` is set.

Event counters and interrupts
-----------------------------

The nine monitor counters are 32 bits and saturate at 0xFFFFFFFF. The event
counters (clips, swaps, wraps, slips, flags) add the events presented before
each edge: the clipped samples of a word at its edge 2, a bank swap, a code
wrap, a slip on a valid PCS word and the flags of a valid PCS word. An event
presented before E is in the count read after E. When the datapath reset
asserts after edge R0, clips, slips and flags presented before R0+1 are
dropped, while a wrap registered at R0 and a bank swap still count at R0+1.
The PRBS and eye counters follow the monitor's pipeline. ``lane.SNAPSHOT``
captures and clears all nine together.

A bit of ``lane.IRQ_STATUS`` is set at E by its source as it stands before E
and stays set until software writes 1 to it.

=========================================  ==========================================================
Bit                                        Set at E when, before E
=========================================  ==========================================================
``CLIP``, ``SWAP``, ``WRAP``, ``SLIP``     the event is presented
``SATURATED``                              a counter became 0xFFFFFFFF at E-1
``SEQ_FAIL``, ``RELOCK``, ``SEQ_DATA``     the sequencer's strobe is high (``FAIL`` entered, relock
                                           on loss of signal, ``DATA`` entered at E-1)
``PRBS_LOST``                              the monitor's loss-of-lock strobe is high
``PRBS_LOCK``, ``SNR_DONE``                the level is 1 and was 0 before E-1
``SIGNAL_DETECT``                          signal detect is 1 and was 0 before E-1
``SIGNAL_LOST``                            signal detect is 0 and was 1 before E-1
=========================================  ==========================================================

Every source but ``CLIP``, ``SWAP``, ``WRAP``, ``SLIP`` and ``SATURATED`` is
gated by the datapath reset, so no such bit is set at an edge with the reset
asserted before it, and entering the reset sets nothing.

Requests that meet
------------------

W is the completing edge of an APB transfer and S the edge that ends the setup
cycle of a histogram read.

=====================================================  ============================================================
Requests on one edge or resource                       Outcome
=====================================================  ============================================================
APB write to a value of a group running before W       PSLVERR, nothing changes, the group keeps the value.
APB write at W, group starts running after W           The write reaches the unit at W+1 and the engine loads four
                                                       edges after taking ownership, so the written value is
                                                       loaded. No coefficient steps.
APB swap and engine swap on one edge                   One swap, which includes the engine's last tap write.
APB swap while the FFE or gain group runs              Taken, copying the shadow bank as it stands.
APB shadow write and an engine swap at W+1             The write is in the copy.
Freeze during an engine bank burst                     The burst ends at the first edge E before which a group it
                                                       copied no longer runs. The write presented before E is
                                                       taken and stays in the shadow bank. No swap is taken, also
                                                       when E is the edge of the last write. The next burst
                                                       rewrites every tap before its swap, those of the frozen
                                                       groups with their active values.
A swap and a relock                                    Both take effect, because a relock edge loads no preset and
                                                       the sequencer never touches the datapath reset.
A preset load and a tap write or a swap on one edge    The preset is taken in both banks, the APB write and swap
                                                       are lost. An engine write or swap cannot meet a load,
                                                       because the sequencer loads only in ``PRESET`` and on
                                                       the edge into ``FREQ``, with every group frozen since
                                                       ``DETECT``.
A preset load and a level or target write on one edge  The grid levels and the preset's target are taken.
APB and engine write of one field of the levels        Cannot happen (a write is refused while owned and the engine
                                                       loads four edges after taking ownership). Should both
                                                       arrive, the engine's value is taken.
Tap, level, target or sub-ADC write in datapath reset  Accepted and kept.
Access to a DP register in datapath reset              PSLVERR, nothing changes.
Access to the monitor in datapath reset                Accepted, only the word pipeline is held.
RC counter read at W and an increment on W             The read returns the count before W, and the counter
                                                       restarts from the increment of W.
Saturated counter, increment and read-to-clear         The read returns 0xFFFFFFFF and the counter restarts from
                                                       the increment. Without the read it stays saturated.
``SNAPSHOT.CAPTURE`` at W and an increment on W        The snapshot takes the count before W, the counter adds the
                                                       increment.
``CAPTURE`` and ``CLEAR`` at W, increment on W         The snapshot takes the count before W, the counter restarts
                                                       from the increment.
Clearing an ``IRQ_STATUS`` bit and its source on W     The bit stays set.
Bin read (RAM read at S) and a histogram update        The read takes the port, and the sample whose RAM read falls
                                                       at S is skipped. A sample that writes its bin at S is in the
                                                       value read.
Bin read during a histogram clear                      Returns 0. Samples whose write falls in the clear are
                                                       dropped.
``mon.CMD.HIST_CLEAR`` during a clear                  The clear starts again from bin 0.
``mon.CMD.SNR_START`` during a window                  The sums clear and a new window starts, the old one never
                                                       completes.
``mon.PRBS_POLY`` written while locked                 The checker unlocks (``PRBS_LOST``), builds its masks for 2P
                                                       edges, then seeds and locks again.
``cdr.FREQ_LOAD``, the search and the integral path    The load (at W+1) wins. The datapath reset wins over the
                                                       load, which is refused anyway.
``cdr.CTRL.SWEEP`` with ``MANUAL`` or a kick           ``MANUAL`` wins over ``SWEEP``, and ``SWEEP`` over the search
                                                       kick and the tracking kick. The frequency holds from the
                                                       first sweep edge unless a load or a search point loads it.
``cdr.CTRL.TRUST`` and ``cdr.FREQ_LOAD``               The load wins. Otherwise a word with more than
                                                       ``DENSITY.TRUST_LIMIT`` failures leaves the frequency as it
                                                       was, and its proportional and direct terms still move the
                                                       code. After two phase-lock windows in a row that fail the
                                                       movement test the same way with every word over the limit,
                                                       every word updates the frequency until the next test.
``cdr.PHASE_LOCK`` written during a window             The window is tested with the fields of its testing edge. A
                                                       ``WINDOW`` below the words already counted ends that window
                                                       only after its 15-bit count wraps.
Sequencer and software on the CDR mode fields          While ``ENABLE`` is 1 the sequencer drives them and a write
                                                       only changes the stored value. A write to ``cdr.LOCK`` or
                                                       ``cdr.DENSITY`` always takes effect.
Sub-ADC freeze written to ``adc_if.CTRL``              Stored without effect while ``ENABLE`` is 1 and
while the sequencer drives it                          ``ADC_MANUAL`` is 0. The stored bit takes effect when
                                                       ``ENABLE`` falls or ``ADC_MANUAL`` rises.
``adc_if.CORR`` write while the sequencer runs the     PSLVERR, nothing changes (Owned values).
offset or gain loop
Sequencer freeze and software freeze of a group        The group runs only when both are clear. A group that
                                                       software froze counts as settled for the end of ``ADAPT``.
``seq.CTRL.PRESET_FORCE`` written during the scan      ``PRESET`` ends at the next edge with a load of ``PRESET``.
``seq.CTRL.ENABLE`` cleared with any request           ``IDLE``. The freezes and run command follow the
                                                       ``ADAPT_MANUAL`` of the same transfer after W, so the groups
                                                       and the gain loop stop or may start after W+1.
``ADAPT_MANUAL`` and the sequencer's commands          No effect on the commands while ``ENABLE`` is 1.
Manual gain code and the gain loop                     The manual code drives the port at once and the loop's code
                                                       register follows it, so the loop restarts from it without a
                                                       step.
``seq.RESTART`` and the limit or loss of signal        The restart wins: ``DETECT``, timers cleared, no failure, no
                                                       interrupt, no relock.
``seq.RESTART`` in ``FAIL``                            ``DETECT``, timers cleared, ``FAILED`` clears.
Acquisition limit and loss of signal or step end       ``FAIL`` with cause 2 (limit) and ``SEQ_FAIL``, no relock.
Loss of signal and a step timeout                      Relock to ``DETECT``, no failure.
The end of a step and its timeout                      The next step.
Loss of signal in ``FAIL``                             No change.
Signal detect rising in ``FAIL`` or on failing edge    ``DETECT`` at the first edge in ``FAIL`` with signal detect
                                                       high, the acquisition timer cleared.
=====================================================  ============================================================

.. include:: registers.rst
