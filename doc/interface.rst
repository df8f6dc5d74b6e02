Interface
=========

The lane has one clock, ``clk_i``, and every port is sampled or driven at its
rising edge. The APB port runs on the same clock as the datapath. All inputs
are sampled at a rising edge and all outputs come from registers, except
``apb_rsp_o.prdata`` and ``apb_rsp_o.pslverr``, which are decoded from
registered state in the access phase, and ``irq_o``, which is the AND-OR of
two registers.

P is the symbols per word and S the sub-ADC count of the configuration (128
and 32 in both shipped builds). Edge numbers follow the pipeline table of the
architecture notes (edge 1 registers an ADC word, edge N+1 its PCS word).

Ports
-----

.. list-table::
   :header-rows: 1
   :widths: 18 6 10 66

   * - Port
     - Dir
     - Width
     - Timing and meaning
   * - ``clk_i``
     - in
     - 1
     - Word clock, 415.04 MHz (2409 ps).
   * - ``rst_ni``
     - in
     - 1
     - Port reset, active low. Asserts asynchronously. Its release is
       synchronized by two flops, so the lane leaves reset at the second rising
       edge after ``rst_ni`` rises (edge R below).
   * - ``adc_valid_i``
     - in
     - 1
     - The word on ``adc_data_i`` is valid. Sampled at edge 1 of the word.
   * - ``adc_data_i``
     - in
     - P x 8
     - ADC word, sample m in bits 8m+7 to 8m, two's complement. Slot m comes
       from sub-ADC m mod S. Sampled at edge 1.
   * - ``interp_code_o``
     - out
     - 6
     - Interpolator code, 64 steps a UI. Changes at most 4 steps a word.
   * - ``vga_code_o``
     - out
     - 6
     - VGA code, from ``agc.CTRL.VGA_CODE``.
   * - ``ctle_code_o``
     - out
     - 4
     - CTLE code, from ``agc.CTRL.CTLE_CODE``.
   * - ``skew_code_o``
     - out
     - S x 6
     - Skew code of each sub-ADC, signed, sub-ADC j in bits 6j+5 to 6j.
       Changes by at most one a word.
   * - ``pcs_valid_o``
     - out
     - 1
     - The PCS word is valid. High only in data mode.
   * - ``pcs_data_o``
     - out
     - 2P
     - PCS data, slot m in bits 2m+1 (first bit) and 2m. Registered at edge
       N+1.
   * - ``pcs_flag_o``
     - out
     - P
     - Reliability flag of each slot.
   * - ``pcs_slip_o``
     - out
     - 1
     - A slip lies in front of slot 0 of this word.
   * - ``pcs_slip_repeat_o``
     - out
     - 1
     - Direction of the slip: 1 for a repeated symbol, 0 for a dropped one.
   * - ``apb_req_i``
     - in
     - struct
     - AMBA APB4 request: ``psel``, ``penable``, ``pwrite``, ``paddr`` (12
       bits), ``pprot`` (3), ``pwdata`` (32) and ``pstrb`` (4).
   * - ``apb_rsp_o``
     - out
     - struct
     - AMBA APB4 response: ``pready``, ``prdata`` (32) and ``pslverr``.
   * - ``irq_o``
     - out
     - 1
     - Interrupt, active high, level. The OR over the bits of
       ``lane.IRQ_STATUS`` AND ``lane.IRQ_ENABLE``.

Resets
------

There are two resets. The port reset ``rst_ni`` resets the whole lane. The
datapath reset is the register field ``lane.CTRL.DP_RESET``. It is registered
once more, so the datapath enters reset at edge W+1 of the write that sets it
and leaves at edge W+1 of the write that clears it. It holds the pipeline, the
clock-recovery loop and the calibration loops in reset while APB stays live.
The port reset also holds the datapath reset until edge R.

.. list-table::
   :header-rows: 1
   :widths: 20 12 34 34

   * - Port
     - Reset value
     - During the port reset
     - During the datapath reset
   * - ``adc_valid_i``, ``adc_data_i``
     - (input)
     - ignored
     - ignored, no word enters the pipeline
   * - ``interp_code_o``
     - 0
     - 0
     - holds its value
   * - ``vga_code_o``, ``ctle_code_o``
     - 0
     - 0
     - hold their values, APB can still change them
   * - ``skew_code_o``
     - 0
     - 0
     - hold their values
   * - ``pcs_valid_o``
     - 0
     - 0
     - 0
   * - ``pcs_slip_o``, ``pcs_slip_repeat_o``
     - 0
     - 0
     - 0
   * - ``pcs_data_o``, ``pcs_flag_o``
     - not reset
     - undefined, qualified by ``pcs_valid_o``
     - undefined, qualified by ``pcs_valid_o``
   * - ``apb_rsp_o.pready``
     - 0
     - 0
     - 1
   * - ``apb_rsp_o.pslverr``, ``prdata``
     - 0
     - 0
     - as for any access, see below
   * - ``irq_o``
     - 0
     - 0
     - follows the status bits, which datapath events no longer set

After a datapath reset the pipeline refills, and the first valid PCS word is
the one carrying the first valid ADC word registered after the release. The
latency N does not change.

APB
---

The register port is an AMBA APB4 slave without wait states. A transfer
completes at the first edge W of its access phase at which PSEL, PENABLE and
PREADY are high. ``pprot`` is ignored.

* PREADY is low while the port reset is asserted and for one more edge. It
  rises at edge R+1, so the first transfer can complete at edge R+2. A
  transfer that started while PREADY was low waits and completes then.
* From R+1 on, PREADY is high in every cycle and every transfer completes in
  its first access cycle.
* PRDATA and PSLVERR are valid in the access phase and are 0 outside it.
  PRDATA is 0 on a write and on a transfer that ends with PSLVERR.

A transfer ends with PSLVERR, and changes nothing, in each of these cases:

* the address lies beyond 0xCFF, in a gap between registers, at an array
  entry beyond the build's count, or in the ``mlse`` block of the LL build;
* the address is not word aligned (``paddr[1:0]`` not 0);
* a write reaches a register of access RO or RC;
* a write strobes a byte lane holding a field owned by a running group, see
  below;
* the register is marked DP in the register map and the datapath is in reset
  (``cdr.FREQ_LOAD``, because the frequency accumulator holds in that reset).

A read has no side effect except on an RC register, and a read that ends with
PSLVERR has none. Status registers return the unit's state after the previous
edge.

Byte strobes
~~~~~~~~~~~~

A write changes only the byte lanes whose ``pstrb`` bit is set. The other bits
of a field keep their current value, as a read would return it. A register
whose write sends a strobe to a unit (a tap, a level, the target, a sub-ADC
offset or gain, the frequency) sends it for each field that has at least one
byte lane strobed, with the value merged from ``pwdata`` and the current value.
A field with no strobed lane is not written and no strobe is sent for it. A
W1C or W1P bit with its lane not strobed counts as a 0. A write with ``pstrb``
all 0 changes nothing and ends without error unless another rule applies.

Owned values
~~~~~~~~~~~~

A value that a running adaptation group updates belongs to that group, and
APB can read it but not write it.

.. list-table::
   :header-rows: 1
   :widths: 30 30 40

   * - Fields
     - Group
     - Running while
   * - ``adc_if.CORR[i].OFFSET``
     - sub-ADC offset loop
     - ``adc_if.CTRL.OFFSET_FREEZE`` is 0 and the datapath is out of reset
   * - ``adc_if.CORR[i].GAIN``
     - sub-ADC gain loop
     - ``adc_if.CTRL.GAIN_FREEZE`` is 0 and the datapath is out of reset
   * - ``ffe.SHADOW[t]``
     - FFE adaptation
     - the adaptation engine owns the shadow bank
   * - ``levels.LEVEL[m]``
     - level adaptation
     - the level group of the adaptation engine runs
   * - ``levels.TARGET``
     - target adaptation
     - the target group of the adaptation engine runs

The adaptation engine is not built in this release, so its groups never run
and only the sub-ADC loops can refuse a write. The rule is given here for the
engine to follow. The group's state before edge W decides.

Field timing
------------

A register field held in the register block has its new value after edge W
and drives its unit from then on. A strobe is registered, so the state behind
it changes at edge W+1. Because the next transfer completes at W+2 at the
earliest, a read after a write always returns the written value. The unit
notes give the word that first uses a field.

.. list-table::
   :header-rows: 1
   :widths: 44 56

   * - Fields
     - Takes effect
   * - ``lane.CTRL.DP_RESET``
     - datapath reset asserts or releases at W+1
   * - ``lane.IRQ_ENABLE``, clearing ``lane.IRQ_STATUS``
     - after W, ``irq_o`` follows after W
   * - ``lane.SNAPSHOT``, reading an RC counter
     - at W
   * - ``adc_if.CTRL``, ``agc.CTRL``, ``dfe.MARGIN``, ``mlse.MARGIN``,
       ``cdr.CTRL``, ``cdr.DENSITY``, ``cdr.SEARCH``, ``cdr.LOCK``,
       ``demap.CTRL``
     - at the unit's input after W, so the unit first uses them at W+1
   * - ``vga_code_o``, ``ctle_code_o``
     - change at W
   * - ``adc_if.CORR[i]``, ``ffe.SHADOW[t]``, ``ffe.SWAP``,
       ``levels.LEVEL[m]``, ``levels.TARGET``, ``cdr.FREQ_LOAD``
     - strobe in the cycle after W, state changes at W+1

Event counters
--------------

Every counter is 32 bits and saturates at 0xFFFFFFFF. It adds the events that
its unit presents before each edge: the clipped samples of a word (edge 2 of
the word at the ADC interface), a bank swap, a code wrap, a slip indication
on a valid PCS word and the reliability flags of a valid PCS word. An event
presented before edge E is in the count read after E. A counter that reaches
its maximum sets ``lane.IRQ_STATUS.SATURATED``.

Requests that meet
------------------

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Requests on one edge
     - Outcome
   * - APB write and a running adaptation group on a tap, a level, the
       target, a sub-ADC offset or gain
     - The write ends with PSLVERR and nothing changes. The group keeps the
       value.
   * - APB swap and an adaptation swap
     - One swap.
   * - A swap and a relock
     - Both take effect. The swap is neither lost nor split.
   * - Read of an RC counter (edge W) and an increment on W
     - The read returns the count before W. The counter restarts from the
       increment of W, which is never lost and appears in the next read.
   * - ``SNAPSHOT.CAPTURE`` at W and an increment on W
     - The snapshot takes the count before W, the live counter adds the
       increment.
   * - ``SNAPSHOT.CAPTURE`` and ``CLEAR`` together at W and an increment on W
     - The snapshot takes the count before W, the live counter restarts from
       the increment of W.
   * - Clearing an ``IRQ_STATUS`` bit at W and its event on W
     - The bit stays set.
   * - APB read of a histogram bin and a histogram update
     - The read takes the RAM port, and the histogram sample of that word is
       skipped. The monitor is not built in this release.
   * - APB write to ``adc_if.CORR[i]`` and the datapath reset
     - The write is accepted, because the loops do not run in reset. The value
       is kept through the reset.
   * - APB access to a DP register during the datapath reset
     - PSLVERR, nothing changes.
   * - APB write to a shadow tap and a swap at the same edge W+1 (an
       adaptation swap)
     - The write is included in the copy.

.. include:: registers.rst
