Navy-RXDSP architecture
=======================

Navy-RXDSP equalizes, detects and retimes one PAM4 lane of 106.25 Gb/s. It
runs on one clock, the 415.04 MHz word clock, which also runs the APB port.
Every cycle it takes one ADC word of P samples (P is 128 in the product) and
hands the PCS one word of P decided symbols a fixed number of cycles later.
Nothing in the datapath stalls and there is no elastic buffer, so the latency
is a property of the pipeline and never of the traffic.

.. code-block:: text

   adc word --> nrx_adc_if --> nrx_ffe --+--> nrx_dfe_la --+------------> nrx_demap --> pcs word
   (P x 8b)     offset/gain    2 banks   |   tentative or  | (LL build)      ^
       ^        skew codes               |   final         |                 |
       |                                 +--> nrx_mlse ----+-----------------+ (LR build)
   interp code <-- nrx_cdr <---------------------------------+
   vga/ctle    <-- registers (manual)   nrx_levels --> thresholds and references
   apb <--> nrx_regs <--> every unit

Builds and configuration
------------------------

Both builds come from ``nrx_top``, parameterized by the configuration struct
``nrx_cfg_t`` of ``nrx_pkg``. Every width and count in the RTL derives from it
or from the fixed widths of the package. ``nrx_top_lr`` and ``nrx_top_ll`` bind
the two shipped configurations.

.. list-table::
   :header-rows: 1

   * - Build
     - FFE
     - Decisions to the PCS
     - Tentative decisions
     - N (edges)
     - Limit
   * - long-reach (``NRX_CFG_LR``)
     - 24 taps, 3 pre-cursor
     - ``nrx_mlse``
     - ``nrx_dfe_la``
     - 15
     - 16 words
   * - low-latency (``NRX_CFG_LL``)
     - 12 taps, 3 pre-cursor
     - ``nrx_dfe_la``
     - ``nrx_dfe_la``
     - 7
     - 9 words

The proof configurations (``NRX_CFG_LR_P8``, ``NRX_CFG_LL_P8`` and
``NRX_CFG_LL_P4``) use a smaller P, fewer sub-ADCs, taps and a shorter MLSE
sub-block. The pipeline depth does not depend on P, so they have the same N as
the product. Elaboration stops unless ``nrx_cfg_valid`` holds, which requires
among other rules that the sub-ADC count and the sub-block length divide P and
that the width fields equal the fixed widths of the package.

Both builds equalize to the partial-response target 1+aD. The FFE leaves only
the term a.x(k-1), which the MLSE resolves in LR and the look-ahead DFE in LL.
In LR the DFE still runs, because the clock recovery needs decisions long
before the MLSE gives them.

Number formats
--------------

All samples, levels and coefficients are two's complement. Rounding is half
up, done by adding half an LSB and shifting right arithmetically. Saturation
clamps to the signed range of the result width.

.. list-table::
   :header-rows: 1

   * - Quantity
     - Width
     - Scale
   * - ADC sample s
     - 8
     - ADC LSB
   * - corrected sample x
     - 8
     - ADC LSB
   * - FFE coefficient c
     - 10
     - 1.0 = 256
   * - equalized sample y
     - 8
     - ADC LSB
   * - level L(0..3)
     - 8
     - y LSB
   * - target a (register value A)
     - 8
     - a = A/128
   * - speculative threshold, MLSE reference
     - 10
     - y LSB
   * - MLSE branch metric
     - 8 (saturated at 255)
     - y LSB
   * - MLSE path metric
     - 14
     - y LSB

A symbol is carried as its level index: 0, 1, 2 and 3 stand for the levels
-3, -1, +1 and +3.

Words, slots and latency
------------------------

Slot m of a word (0 to P-1) is the m-th symbol in time, and slot P-1 of word n
is followed by slot 0 of word n+1. Slot m comes from sub-ADC m mod S, where S
is the sub-ADC count.

Latency is counted in clock edges. Edge 1 of a word is the edge that registers
it at the ADC input. The PCS word carrying the same slots is registered at
edge N+1, so slot m of ADC word n is always slot m of PCS word n+N. The table
gives the edge at which each step registers its result.

.. list-table::
   :header-rows: 1

   * - Step
     - LR edge
     - LL edge
   * - ADC input register
     - 1
     - 1
   * - offset and gain correction
     - 2
     - 2
   * - FFE look-ahead (waits for the next word)
     - 3
     - 3
   * - FFE products, first half of the adder tree
     - 4
     - 4
   * - FFE second half, rounding and saturation
     - 5
     - 5
   * - DFE speculative compare, prefix levels 1 to 4
     - 6
     - 6
   * - DFE prefix levels 5 to 7, resolution
     - 7
     - 7
   * - MLSE branch metrics
     - 6
     -
   * - MLSE segment trees, one min-plus level a cycle
     - 7 to 10
     -
   * - MLSE wait for the next word's first segment
     - 11
     -
   * - MLSE boundary vectors
     - 12
     -
   * - MLSE forward and backward metrics
     - 13
     -
   * - MLSE window sums, margins, best boundary pair
     - 14
     -
   * - MLSE tree descent, reliability flags
     - 15
     -
   * - demap and PCS output register
     - 16
     - 8

Every word-rate bus carries a valid bit, which is low while the pipeline
behind it fills after a reset and for every word that entered with
``adc_valid_i`` low. A word whose valid bit is low is taken as a word of zero
samples by the filters and windows of its neighbours (FFE history and
look-ahead, MLSE warm-up and traceback). The DFE and the precoding inverse
carry their last symbol across such a word unchanged.

Datapath arithmetic
-------------------

The steps below define the bit-accurate behaviour. Unit sections add the
adaptive parts.

Correction
   ``x = sat8((((4*s - off) * gain) + 1024) >>> 11)`` per sample, with the
   offset ``off`` of the sample's sub-ADC in quarter LSB (8 bits signed) and
   its gain ``gain`` with 1.0 = 512 (10 bits unsigned).

FFE
   ``y(k) = sat8((sum over t of c(t) * x(k + pre - t) + 128) >>> 8)`` for the
   taps t = 0 to T-1, where ``pre`` is the pre-cursor count and tap ``pre`` is
   the main cursor. The sum is exact, and k runs over the slot stream across
   word boundaries.

Level tables
   ``aL(h) = (A * L(h) + 64) >>> 7``, thresholds
   ``T(m) = (L(m) + L(m+1)) >>> 1`` for m = 0 to 2, speculative thresholds
   ``ST(h, m) = T(m) + aL(h)`` and references ``R(i, j) = L(j) + aL(i)``, all
   exact in their widths. The reset levels are -96, -32, 32 and 96, and the
   reset target is 0.

Look-ahead DFE
   ``d(k)`` is the number of thresholds m for which ``y(k) > ST(d(k-1), m)``.
   The reliability flag of a slot is set when ``|y(k) - ST(d(k-1), m)|`` is
   below the programmed margin for any m. The symbol before the first slot of
   a word is the last decision of the previous valid word, and symbol 0 after
   a reset.

Demap
   With precoding enabled, the Gray value is ``g(k) = (d(k) + d(k-1)) mod 4``
   and the flag of a slot is the OR of the flags of slots k and k-1, else
   ``g(k) = d(k)``. Gray values 0, 1, 2 and 3 map to the bit pairs 00, 01, 11
   and 10, with slot m in PCS data bits 2m+1 (first bit) and 2m.

Clock recovery and slips
------------------------

The interpolator code is six bits at 64 steps a UI. A code step of +1 moves
the sampling instant 1/64 UI later, so slot m of a word is sampled code/64 UI
after its nominal instant, with the code taken modulo 64. The code register
loads at an edge C,
and the ADC word registered at edge C+1+D is the first sampled with the new
code, where D is the exact front-end delay ``afe_delay`` of the configuration
(0 to 3 words, 3 in the shipped builds).

The code is the integer part of the phase accumulator modulo 64. A carry out
of the code (63 to 0) puts the first sample with the new code 1/64 UI after
the last sample with the old code, so one transmitted symbol is sampled twice
(a repeat). A borrow (0 to 63) leaves almost two UI between the two samples,
so one transmitted symbol is never sampled (a drop). A transmitter slower than
the local clock drives the code up and gives repeats, and a faster one drives
it down and gives drops. The wrap is registered with the
code at edge C and runs down a delay line of 1+D+N edges, so the slip
indication and its direction appear on the PCS word whose slot 0 is the first
symbol sampled with the new code. No other event moves the slot alignment.

The equalizer and the decision path treat the repeated or the missing symbol
as an ordinary neighbour, so the decision in slot 0 of the slip word sees
intersymbol interference that the target does not describe and can be wrong,
and an error there can propagate through the decision feedback. The expected
error burst of a slip is the last 4 slots of the word in front of it and the
first 4 slots of the slip word. Outside this window the PCS stream, aligned by
the slips, carries the transmitted symbols as it does without a slip.

The loop from the ADC input register to a new code takes at most 9 edges
(code at edge 10), against the limit of 12 words.

Resets
------

``rst_ni`` is asynchronous and active low. Its release is synchronized in
``nrx_rst_sync``. It resets every control register and valid bit. Wide
datapath registers are not reset, because valid bits qualify them.

The datapath reset is a register field. It is registered once more before it
reaches the datapath, so it asserts and releases at a clock edge, and it holds
the datapath pipeline and the clock-recovery loop in reset while APB stays
live. The interpolator, VGA and CTLE codes, both coefficient banks, the sub-ADC
corrections, the levels and the target are reset by ``rst_ni`` only, so a
datapath reset keeps them. While a part of the block is in reset its ports
accept nothing. PREADY stays low until the synchronized reset has been
released, an APB access to state held in the datapath reset ends with PSLVERR,
and the PCS valid bit is low.

Register timing
---------------

An APB write completes at the edge W that samples PSEL, PENABLE and PREADY
high, and a register field holds its new value after W. Strobe fields (a bank
swap, a tap or level write) are registered, so the state behind them changes
at edge W+1. Each unit section gives the edge at which a word samples the
fields it uses.

Ownership of shared values
--------------------------

The FFE shadow bank, the levels and the target each have one owner at a time.
A group belongs to the adaptation engine while it runs, that is while neither
its software freeze bit nor the sequencer's freeze holds it. An APB write to a
value owned by the engine ends with PSLVERR and changes nothing. When a group
is unfrozen, its accumulators load from the active values with their fractions
cleared, so an unfreeze never steps a coefficient. An APB swap and an
adaptation swap on the same edge make one swap. A bank swap and a relock on
the same word both take effect, because a relock never touches the banks.

Adaptation
----------

One sign-sign LMS engine (``nrx_adapt``) is shared in time by the FFE taps
(all but the main cursor and the first pre-cursor), the target a and the four
levels. It takes one slot a word at a rotating position, forms the error
y - (L(d) + a.L(d-1)) from the tentative decisions, and updates accumulators
with a fraction below each value. Every group has a step size, a freeze and a
settle flag.

- A start-up mode opens a closed eye from the reset coefficients. The taps
  take a reduced-constellation error against the outer threshold of the
  sample's sign, the four levels move together as one scale, and the target
  holds. The sequencer runs it at the start of the FFE step when the first
  frequency search found a closed eye.
- A step gear uses a larger step for the first updates after a group is
  released.
- A group reports settled only after a run of windows in which no value moved
  beyond a limit, few slicer errors were large and the levels stayed evenly
  spread.
- At a programmed interval the engine writes its integer taps to the shadow
  bank and requests a swap. Level and target changes reach ``nrx_levels``,
  which switches all its tables at one word boundary.

Gain control and signal detect
------------------------------

- The VGA code moves by at most one step per update, toward the amplitude
  target, and the CTLE code comes from its register or table. A window over
  the clip limit sets a clip hold, which blocks steps up until eight clean
  windows in a row, so a lossy line with a high crest factor settles below
  the clipping code. The code steps down on clipping only once the clip
  excess, summed over windows, passes twice the limit, so a chance window
  near the clipping level does not walk the code down.
- The loop resets enabled on its own code. A disabled sequencer holds it
  unless software sets the manual bit of the sequencer.
- In data mode the gain loop and the sub-ADC offset and gain updates hold on
  every word whose transition density is below the clock-recovery floor. A
  long run of one level then changes neither the gain nor the corrections.
- Signal detect asserts after the amplitude has stayed above its threshold for
  the programmed time. Loss of signal needs the amplitude below the lower
  threshold for more than 2,048 words, which is longer than the 2,000-word
  run of one level the lane must ride through.

Frequency and phase acquisition
-------------------------------

A proportional loop cannot pull in 200 ppm through its delay, so the clock
recovery searches the frequency. The search surveys a grid of about 50 ppm
over +-300 ppm once, dwelling at each point and counting the slots whose
slicer error exceeds the lock error, then walks the grid back to the point
with the lowest count and locks after a repeated dwell there comes close to
that count. Some channels give the proportional loop a false null about half
a UI from the eye centre, so a repeated dwell that fails kicks the phase by
half a UI and dwells once more before the survey starts again. The phase lock is set when the net proportional movement of a
window of live words stays below a threshold, and the sequencer's phase step
ends on it.

Sequencer
---------

- The sequencer (``nrx_seq``) runs signal detect, gain, frequency search,
  phase, FFE adaptation, levels, target and then data mode. Each step ends on
  its own condition or on its timeout, and a step whose adaptation group is
  frozen by software ends at once. A phase timeout returns to the search.
- An unattended start-up needs only the enable. The software freeze bits
  reset to running and the gain loop resets enabled, and the sequencer
  freezes and releases each group itself. While disabled it holds every
  adaptation group and the gain loop, unless software sets its manual bit,
  so a lane without the sequencer stays still after reset.
- While it runs, the sequencer drives the clock recovery's lock error and
  gain trim from the learned level spacing.
- When the first search finds a closed eye, the FFE step starts with the
  engine's start-up mode for a programmed number of words and then returns
  once to the search, because the frequency found on a closed eye can be
  wrong. When it finds an open eye the aid and the second search are
  skipped.
- The target runs with the taps and the levels from the FFE step on, so the
  FFE never equalizes the whole channel against a target held at 0.
- Loss of signal in any acquisition or data state starts a relock at signal
  detect, and wins over a step timeout on the same edge.
- An acquisition timer starts when acquisition starts, is not cleared by a
  relock and is cleared in data mode. Its expiry is a failure and raises the
  interrupt. Expiry wins over loss of signal on the same edge.
- Failure is held whatever loss of signal does. It is left by a software
  restart or by a new assertion of signal detect (a rising edge seen while in
  failure), and both clear the acquisition timer. A transmitter that starts
  late therefore relocks the lane without a reset.
- Relock never resets the datapath pipeline, so the latency does not move.

Monitor
-------

The histogram store of the monitor (``nrx_mon``) is a 1R1W RAM behind a
wrapper with read-modify-write forwarding. An APB read of a
bin takes the read port for one cycle and that word's histogram sample is
skipped. The reference slicer for eye margin offsets the speculative
thresholds selected by the previous tentative decision, because the plain
thresholds disagree with the decisions on a large share of symbols once a is
above zero.
