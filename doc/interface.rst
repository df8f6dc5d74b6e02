Interface
=========

The lane has one clock, ``clk_i``, and every port is sampled or driven at its
rising edge. The APB port runs on the same clock as the datapath. All inputs
are sampled at a rising edge and all outputs come from registers, except
``apb_rsp_o.prdata`` and ``apb_rsp_o.pslverr``, which are decoded from
registered state in the access phase, ``irq_o``, which is the AND-OR of
two registers, and ``vga_code_o`` and ``ctle_code_o``, which select between
register fields and the gain loop's code register.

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
     - VGA code. ``agc.CTRL.VGA_CODE`` while ``ENABLE`` is 0 or
       ``VGA_MANUAL`` is 1, else the gain loop's code.
   * - ``ctle_code_o``
     - out
     - 4
     - CTLE code. ``agc.CTRL.CTLE_CODE`` while ``ENABLE`` is 0 or
       ``CTLE_MANUAL`` is 1, else ``agc.CTLE_TABLE`` entry ``VGA code >> 3``.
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
clock-recovery loop, the calibration loops, the gain loop's statistics and
signal detect, the sequencer (in ``IDLE``), the monitor's word pipeline and
every adaptation group (frozen) in reset while APB stays live. The codes,
both coefficient banks, the levels, the target, the adaptation accumulators,
the counters and the histogram keep their values.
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
     - hold their values, APB can still change them, the gain loop does not
       step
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
* the register is marked DP in the register map and the datapath is in reset,
  that is ``dp_rst_n`` is low before edge W. These are ``cdr.FREQ_LOAD``
  (the frequency accumulator holds in that reset), ``agc.STATUS`` and
  ``agc.AMPLITUDE`` (signal detect and the statistics are held in it) and
  every ``seq`` register but ``CTRL``, ``TIMEOUT`` and ``ACQ_LIMIT`` (the
  sequencer is held in ``IDLE``). The monitor, the adaptation engine and the
  codes answer during the datapath reset.

A read has no side effect except on an RC register and on a histogram bin,
and a read that ends with PSLVERR has none. Status registers return the unit's
state after the previous edge.

Histogram bins
~~~~~~~~~~~~~~

A read of ``hist.BIN[b]`` reads bin 64 m + b of the histogram RAM, where m is
``mon.HIST_WINDOW.LEVEL``. The register block asks for the bin in every cycle
with PSEL high, PWRITE low, PENABLE low or PREADY low, and a word-aligned
PADDR from 0xC00 to 0xCFC. It asks in the setup
cycle, the cycle that ends with edge S = W-1, so the RAM reads it at S and
PRDATA carries it in the access phase without a wait state. The monitor skips
the histogram sample whose RAM read falls at S. While PREADY is low after the
port reset, the request is repeated in every cycle of the waiting transfer,
and the last one is the cycle before its completing edge.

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
     - ``adapt.STATUS.RUNNING[0]``
   * - ``levels.LEVEL[m]``
     - level adaptation
     - ``adapt.STATUS.RUNNING[2]``
   * - ``levels.TARGET``
     - target adaptation
     - ``adapt.STATUS.RUNNING[1]``

The group's state before edge W decides. An adaptation group g runs after
edge E when, before E, the datapath was out of reset, its software freeze
``adapt.CTRL.FREEZE_*`` was 0 and the sequencer's freeze of g was 0. So a
write that clears a freeze bit at W lets the group own its values after W+1,
and the next transfer, completing at W+2 at the earliest, is refused. The
software freeze bits are all clear after reset. While ``seq.CTRL.ENABLE`` is 0
the sequencer freezes every group unless ``seq.CTRL.ADAPT_MANUAL`` is 1, so a
lane stays still after reset until software either enables the sequencer or
sets ``ADAPT_MANUAL`` and runs the groups with its own freeze bits.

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
   * - every other read-write field (``adc_if.CTRL``, the ``agc``, ``adapt``,
       ``mon`` and ``seq`` fields, the margins, the ``cdr`` fields,
       ``demap.CTRL``)
     - at the unit's input after W. Most units sample them at W+1, and the
       unit notes give the exceptions (the adaptation step size, for example,
       is decoded one edge ahead and first used at W+2)
   * - the clock recovery's ``MANUAL``, ``FREEZE``, ``FAST``,
       ``INTEGRAL_EN`` and ``SEARCH`` (``cdr.CTRL``), ``LOCK_ERROR`` and
       ``GAIN_TRIM`` (``cdr.DENSITY``) and ``cdr.LOCK.LIMIT``, and
       ``seq.CTRL.ENABLE``, ``TRIM_MANUAL``, ``seq.BLIND_WORDS`` and
       ``adapt.CTRL.FREEZE_FFE`` as they select these fields
     - at the clock recovery's input after W+1, because these eight fields
       pass a register in the sequencer at every edge. ``cdr.EFFECTIVE`` and
       ``cdr.EFFECTIVE_TRIM`` show them from W+1 on
   * - ``vga_code_o``, ``ctle_code_o`` from a manual code or the CTLE table
     - change at W
   * - ``adc_if.CORR[i]``, ``ffe.SHADOW[t]``, ``ffe.SWAP``,
       ``levels.LEVEL[m]``, ``levels.TARGET``, ``cdr.FREQ_LOAD``,
       ``mon.CMD``, ``seq.RESTART``
     - strobe in the cycle after W, the unit acts at W+1
   * - a histogram bin read
     - RAM read port taken at W-1

Sequencer
---------

The lane starts unattended. After the port reset, a single write of 1 to
``seq.CTRL.ENABLE`` (``seq.CTRL`` = 0x1) brings it to data mode, with every
other register at its reset value. The software freeze bits reset to 0 and
the gain loop resets enabled on its own VGA code (``agc.CTRL.ENABLE`` 1,
``VGA_MANUAL`` 0), so the sequencer alone runs and holds the gain loop and
the adaptation groups, and it drives the clock recovery's gain trim from the
learned level spacing.

While ``ENABLE`` is 1 the sequencer drives the clock recovery's ``MANUAL``
(0), ``FREEZE``, ``FAST``, ``INTEGRAL_EN``, ``SEARCH``, ``LOCK_ERROR``,
``LOCK_LIMIT`` and, unless ``seq.CTRL.TRIM_MANUAL`` is 1, ``GAIN_TRIM``. It
also drives the data mode, the gain loop's run bit, the adaptation freezes,
the adaptation start-up aid and the update hold, as its unit note gives them
for each state. ``ADAPT_MANUAL`` has no effect. The gain shifts and leads,
the density floor, the frequency load, the search grid, the dwell, the
phase-lock window and threshold (``cdr.PHASE_LOCK``) and the length of the
start-up aid (``seq.BLIND_WORDS``) always come from the registers. The
register fields keep the software values, and ``cdr.EFFECTIVE``,
``cdr.EFFECTIVE_TRIM`` and ``seq.STATUS`` show what the units use. The
sequencer's lock limit is 65535 while ``seq.BLIND_WORDS`` is not 0 and
``adapt.CTRL.FREEZE_FFE`` is 0, and ``cdr.LOCK.LIMIT`` otherwise.

While ``ENABLE`` is 0 the sequencer stays in ``IDLE`` and software drives the
lane. The clock recovery takes ``cdr.CTRL`` and ``cdr.DENSITY`` (its gain trim
included, whatever ``TRIM_MANUAL`` holds), the demapper takes
``demap.CTRL.DATA_MODE``. The gain loop's run command and the adaptation
freezes follow ``ADAPT_MANUAL``:

* ``ADAPT_MANUAL`` = 0 (reset): the sequencer freezes every group and its run
  command holds the gain loop, so ``seq.STATUS.ADAPT_FREEZE`` reads 7 and
  ``seq.STATUS.AGC_RUN`` reads 0. Nothing adapts, whatever the software
  freeze bits hold, and the VGA code stays at the loop's own value (0 after
  reset) while ``agc.CTRL.ENABLE`` is 1 and ``VGA_MANUAL`` is 0. A manual
  code (``ENABLE`` 0 or ``VGA_MANUAL`` 1) still drives the port.
* ``ADAPT_MANUAL`` = 1: the sequencer freezes no group and its run command
  is 1, so the software freeze bits and ``agc.CTRL`` decide alone. Software
  that runs the engine or the gain loop without the sequencer writes
  ``seq.CTRL`` = 0x2 first.

Signal detect and loss of signal run whatever the run command is. The sub-ADC
calibration loops are not under the sequencer, and their freeze bits
(``adc_if.CTRL``) reset to 1 and are left to software.

A group's effective freeze is always its software bit OR the sequencer's
freeze, and a sequencer step whose group is frozen by software ends at once.

The driven gain trim follows the rule of the sequencer's unit note (Gain
trim), which gives the spacing used, the edge at which it is registered and
the bound of each trim value. It is reset to 1 by the port reset only, the
value of the reset levels, and the datapath reset does not change it.

The adaptation engine runs in its start-up mode while ``adapt.START.BLIND`` or
the sequencer's aid (``seq.STATUS.ADAPT_BLIND``) is set. The sequencer's aid is
0 while ``seq.CTRL.ENABLE`` is 0. The other ``adapt.START`` fields (step gear,
settle count and error limit) always come from the register.

Event counters
--------------

The nine counters sit in the monitor. Every counter is 32 bits and saturates
at 0xFFFFFFFF. The event counters (clips, swaps, wraps, slips, flags) add the
events that the units present before each edge: the clipped samples of a word
(edge 2 of the word at the ADC interface), a bank swap, a code wrap, a slip
indication on a valid PCS word and the reliability flags of a valid PCS word.
An event presented before edge E is in the count read after E. When the
datapath reset asserts after edge R, the clips, slip and flags presented before
R+1 are dropped, because the valid bits behind them clear with the reset, while
a code wrap registered at R and a bank swap still count at R+1 (the code did
step at the front end). The PRBS and eye counters follow the pipeline of the
monitor's unit note. ``lane.SNAPSHOT``
captures and clears all nine together.

Interrupts
----------

A bit of ``lane.IRQ_STATUS`` is set at edge E by its source as it stands
before E and stays set until software writes 1 to it. ``irq_o`` is high while
any status bit and its enable bit are both set.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Bit
     - Set at edge E when, before E
   * - ``CLIP``, ``SWAP``, ``WRAP``, ``SLIP``
     - the event is presented (as for the counters)
   * - ``SATURATED``
     - the monitor's saturate strobe is high, that is a counter became
       0xFFFFFFFF at E-1
   * - ``SEQ_FAIL``, ``RELOCK``, ``SEQ_DATA``
     - the sequencer's strobe is high (it entered ``FAIL``, relocked on loss
       of signal, or entered ``DATA`` at E-1)
   * - ``PRBS_LOST``
     - the monitor's loss-of-lock strobe is high
   * - ``PRBS_LOCK``, ``SNR_DONE``, ``SIGNAL_DETECT``
     - the level (PRBS locked, SNR sums ready, signal detect) is 1 and was 0
       before E-1
   * - ``SIGNAL_LOST``
     - signal detect is 0 and was 1 before E-1

Every source but ``CLIP``, ``SWAP``, ``WRAP``, ``SLIP`` and ``SATURATED`` is
also gated by the datapath reset, so no such bit is set at an edge with
``dp_rst_n`` low before it, and entering the datapath reset sets nothing. The
copies of the levels follow at every edge.

Requests that meet
------------------

Edge W is the completing edge of an APB transfer, S the edge that ends the
setup cycle of a histogram read, and E an edge of the datapath.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Requests on one edge or resource
     - Outcome
   * - APB write at W to a tap, a level or the target while its adaptation
       group runs before W, or to a sub-ADC offset or gain while its loop runs
     - The write ends with PSLVERR and nothing changes. The group keeps the
       value.
   * - APB write accepted at W while the group starts running after W
     - The write reaches the unit at W+1, and the engine loads its
       accumulators from the values in use four edges after it took
       ownership, so the written value is the one loaded. Nothing is lost and
       no coefficient steps.
   * - APB swap and an adaptation swap on one edge
     - One swap, which includes the engine's last tap write.
   * - APB swap while the FFE group runs
     - Taken. It copies the shadow bank as it stands.
   * - APB write to a shadow tap and a swap at the same edge W+1 (an
       adaptation swap)
     - The write is included in the copy.
   * - A freeze in the middle of an engine bank burst
     - The burst ends, the taps already written stay in the shadow bank and
       no engine swap follows.
   * - A swap and a relock
     - Both take effect. The swap is neither lost nor split, because the
       sequencer never touches the banks or the datapath reset.
   * - Read of an RC counter (edge W) and an increment on W
     - The read returns the count before W. The counter restarts from the
       increment of W, which is never lost and appears in the next read.
   * - A saturated counter, an increment and a read-to-clear on one edge
     - The read returns 0xFFFFFFFF and the counter restarts from the
       increment. Without the read it stays at 0xFFFFFFFF.
   * - ``SNAPSHOT.CAPTURE`` at W and an increment on W
     - The snapshot takes the count before W, the live counter adds the
       increment.
   * - ``SNAPSHOT.CAPTURE`` and ``CLEAR`` together at W and an increment on W
     - The snapshot takes the count before W, the live counter restarts from
       the increment of W.
   * - Clearing an ``IRQ_STATUS`` bit at W and its source on W
     - The bit stays set.
   * - APB read of a histogram bin (RAM read at S) and a histogram update
     - The read takes the RAM read port. The sample whose RAM read falls at S
       is skipped and never counted. A sample that writes its bin at S is in
       the value read.
   * - APB read of a histogram bin while a histogram clear runs
     - The read returns 0. Samples whose write falls in the clear are
       dropped.
   * - ``mon.CMD.HIST_CLEAR`` while a clear runs
     - The clear starts again from bin 0.
   * - ``mon.CMD.SNR_START`` while a window runs
     - The sums clear and a new window starts. The old window never
       completes.
   * - ``mon.PRBS_POLY`` written while the checker is locked
     - The checker unlocks (``PRBS_LOST``), builds its masks for 2P edges,
       then seeds and locks again.
   * - ``seq.RESTART`` and the acquisition limit on one edge
     - The restart wins: ``DETECT``, both timers cleared, no failure and no
       interrupt.
   * - ``seq.RESTART`` and loss of signal on one edge
     - The restart wins, no relock.
   * - ``seq.RESTART`` in ``FAIL``
     - ``DETECT`` with the timers cleared, ``FAILED`` clears.
   * - Acquisition limit and loss of signal on one edge
     - ``FAIL`` with cause 2 (acquisition limit) and ``SEQ_FAIL``, no relock.
   * - Acquisition limit and the end of a step on one edge
     - ``FAIL`` with cause 2.
   * - Loss of signal and a step timeout on one edge
     - Relock to ``DETECT``, no failure.
   * - The end of a step and its timeout on one edge
     - The next step.
   * - Loss of signal in ``FAIL``
     - No change, the failure is held.
   * - Signal detect rising in ``FAIL``, or on the failing edge
     - ``DETECT`` at the first edge in ``FAIL`` with signal detect high, the
       acquisition timer cleared.
   * - ``seq.CTRL.ENABLE`` cleared and any other request
     - ``IDLE``, and the register fields drive the lane. The freezes and the
       gain-loop run command then follow ``ADAPT_MANUAL`` as written by the
       same transfer, so clearing ``ENABLE`` with ``ADAPT_MANUAL`` at 0 sets
       the sequencer's freeze of every group and clears its run command
       after W, and the groups and the gain loop stop after W+1.
   * - ``seq.CTRL.ADAPT_MANUAL`` and the sequencer's freezes and gain-loop
       run command
     - While ``ENABLE`` is 1 the sequencer's commands are those of its state,
       and ``ADAPT_MANUAL`` only changes the stored value. While ``ENABLE``
       is 0 the field sets (0) or clears (1) the sequencer's freeze of every
       group and clears (0) or sets (1) its run command after W, and the
       groups and the gain loop stop or may start after W+1.
   * - The sequencer's gain trim and ``cdr.DENSITY.GAIN_TRIM``
     - The sequencer's trim while ``ENABLE`` is 1 and ``TRIM_MANUAL`` is 0,
       the register field otherwise. A write to ``GAIN_TRIM`` only changes the
       stored value while the sequencer's trim is used.
       ``cdr.EFFECTIVE_TRIM`` shows the trim in use.
   * - The sequencer and software on the clock-recovery mode fields
     - While the sequencer is enabled it drives them, and a write to their
       fields in ``cdr.CTRL`` or ``cdr.DENSITY`` only changes the stored
       value, which is used again once ``ENABLE`` is 0. A write to ``cdr.LOCK`` takes
       effect unless the sequencer's lock limit of 65535 applies (see
       Sequencer). The gains and the other fields always come from the
       registers.
   * - Sequencer freeze and software freeze of a group
     - The group runs only when both are clear, whether or not the sequencer
       is enabled. A step whose group is frozen by software ends one edge
       after it is entered.
   * - ``adapt.START.BLIND`` and the sequencer's start-up aid
     - The engine is in its start-up mode while either is set. Clearing the
       register bit does not end the sequencer's aid.
   * - A manual gain code and the gain loop
     - The manual code drives the port at once, and the loop's code register
       follows the manual VGA code, so the loop starts from it without a
       step.
   * - APB level or target write and an engine write of the same field on
       one edge of ``nrx_levels``
     - Cannot happen, because a write is refused while the group owns the
       field and the engine loads four edges after taking it. Should both
       arrive, the engine's value is taken.
   * - ``cdr.FREQ_LOAD`` (frequency load at W+1), the search and the integral
       path
     - The load wins over the search grid and the integral update of that
       edge. The datapath reset wins over the load, which is refused with
       PSLVERR anyway.
   * - ``cdr.PHASE_LOCK`` written while a phase-lock window runs
     - The window is tested with the ``WINDOW`` and ``THRESHOLD`` of its
       testing edge. A ``WINDOW`` written below the words already counted in
       the window ends that window only after its 15-bit count wraps, so
       software should change it while the search, manual mode or freeze
       holds the window clear.
   * - APB write to a tap, a level or the target during the datapath reset
     - Accepted and kept, because the banks, levels and target are reset by
       the port reset only.
   * - APB write to ``adc_if.CORR[i]`` and the datapath reset
     - The write is accepted, because the loops do not run in reset. The value
       is kept through the reset.
   * - APB access to a DP register during the datapath reset
     - PSLVERR, nothing changes.
   * - APB access to the monitor during the datapath reset
     - Accepted. Only the monitor's word pipeline is held.

.. include:: registers.rst
