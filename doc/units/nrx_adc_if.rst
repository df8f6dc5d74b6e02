nrx_adc_if
==========

The ADC interface registers the raw ADC word, removes the offset and gain
error of each sub-ADC and hands the corrected word x to the FFE. Three
background loops run beside the datapath. Two of them trim each sub-ADC's
offset and gain toward the lane average with sign LMS, and the third estimates
each sub-ADC's timing skew from the correlation with its neighbours and drives
a signed code to the analog front end. The loops never touch the datapath
latency: they only change the values that later words are corrected with.

S is the sub-ADC count and P the symbols per word. Slot k of a word comes from
sub-ADC j = k mod S. Edges are counted from edge 1, which registers the word at
the ADC input.

Ports
-----

.. list-table::
   :header-rows: 1
   :widths: 18 8 22 52

   * - Port
     - Dir
     - Type
     - Description
   * - ``clk_i``
     - in
     - logic
     - word clock
   * - ``rst_ni``
     - in
     - logic
     - synchronized port reset, resets the offsets, gains and skew codes
   * - ``dp_rst_ni``
     - in
     - logic
     - datapath reset, resets the valid pipeline and stops the loops
   * - ``adc_i``
     - in
     - ``word_t``
     - raw ADC word with its valid bit
   * - ``x_o``
     - out
     - ``word_t``
     - corrected word, registered at edge 2
   * - ``skew_code_o``
     - out
     - S x 6 bits
     - skew code of each sub-ADC, signed
   * - ``clip_o``
     - out
     - 8 bits
     - clipped samples of the word in ``x_o``, 0 for an invalid word
   * - ``ctrl_i``
     - in
     - ``nrx_adcif_ctrl_t``
     - freezes, step sizes, written values and their strobes
   * - ``hold_i``
     - in
     - logic
     - high: the loop updates of this edge are skipped
   * - ``stat_o``
     - out
     - ``nrx_adcif_stat_t``
     - offsets, gains and skew codes in use, entries S and above are 0

Correction
----------

The word registered at edge 1 is corrected at edge 2 with the values held
before edge 2:

``x(k) = sat8((((4*s(k) - off(j)) * gain(j)) + 1024) >>> 11)``

with the offset ``off`` in quarter ADC LSB (8 bits signed) and the gain with
1.0 = 512 (10 bits unsigned). The clip count registered with x at edge 2 is
the number of raw samples s(k) equal to -128 or +127.

Calibration loops
-----------------

All three loops take the word in x at edge 2 and update at edge 6. Sums and
products below are exact.

Edge 3 forms, for every sub-ADC j, the level sum V(j), the magnitude sum M(j)
and the skew sum E(j) of the word:

- ``V(j)`` is the sum of x(k) over the slots k of sub-ADC j.
- ``M(j)`` is the sum of ``|x(k)|`` over the same slots.
- Each neighbouring pair (k-1, k) has the product ``c(k) = x(k-1) * x(k)``.
  ``E(j)`` is the sum of c(k) over the pairs whose first sample is from
  sub-ADC j (k-1 mod S = j), minus the sum of c(k) over the pairs whose second
  sample is from sub-ADC j (k mod S = j).
- For k = 0, x(-1) is the last sample of the word that x held one edge earlier.
  If that word was not valid, c(0) is 0.

Edge 4 forms the lane totals ``V = sum of V(j)`` and ``M = sum of M(j)``.
Edge 5 forms one direction a loop and sub-ADC, each +1, 0 or -1:

.. list-table::
   :header-rows: 1
   :widths: 14 36 50

   * - Loop
     - Direction
     - Meaning of +1
   * - offset
     - ``sign(S*V(j) - V)``
     - sub-ADC j reads above the lane average, so its offset rises
   * - gain
     - ``sign(M - S*M(j))``
     - sub-ADC j has less amplitude than the lane average, so its gain rises
   * - skew
     - ``sign(E(j))``
     - sub-ADC j is closer to its later neighbour, so it samples late

Sub-ADC 0 is the reference of all three loops, and its three directions are
always 0. The loops compare every sub-ADC with the lane average, so without a
reference the common mode of the values would take a random walk (in the gain
loop it climbs while one sub-ADC is above the average and drives the lane into
clipping). Sub-ADC 0 keeps the value last written or reset, and the others
converge to it.

Each value has an accumulator with 16 more bits below its LSB. At edge 6, if
the loop runs, the word is valid and ``hold_i`` is low, every accumulator of the loop adds its
direction times 2^step, where step is the loop's step field (0 to 15), and
saturates:

.. list-table::
   :header-rows: 1
   :widths: 14 18 34 34

   * - Loop
     - Accumulator
     - Range
     - Value
   * - offset
     - 24 bits signed
     - -2^23 to 2^23-1
     - bits 23:16, 8 bits signed
   * - gain
     - 26 bits unsigned
     - 0 to 2^26-1
     - bits 25:16, 10 bits unsigned
   * - skew
     - 22 bits signed
     - -2^21 to 2^21-1
     - bits 21:16, 6 bits signed

The value register loads the new value (the accumulator's top bits, rounded
down) at the same edge 6. So the ADC word registered at edge 6 of a word is the
first word corrected with the values that this word updated, and
``skew_code_o`` changes at edge 6. A step is at most half an LSB of the value,
so a value moves by at most one a word.

A positive skew code asks the front end to sample that sub-ADC earlier. The
testbench front-end model moves sub-ADC j's sampling instant earlier as its
code rises.

Running, freezing and writes
----------------------------

Each loop has a run flag, set at every edge from its freeze bit and cleared by
the datapath reset. At an edge where the freeze bit reads 0:

- if the run flag is clear, every accumulator of the loop loads its value with
  the fraction cleared, and nothing is updated at that edge;
- if the run flag is set, the accumulators update as above.

So after an APB write clears a freeze bit at edge W, the accumulators load at
W+1 and the first update can happen at W+2. An unfreeze and a release of the
datapath reset never step a value. Freezing takes effect at the edge after the
write. A frozen loop holds its values and ignores its accumulators.

The register block writes an offset or a gain with a strobe in the cycle after
the APB write, and the value loads at edge W+1. It refuses such writes with
PSLVERR while the loop runs (freeze bit 0 and the datapath out of reset), so a
write and an update never meet. The skew codes have no write.

Reset
-----

``rst_ni`` sets every offset to 0, every gain to 512 and every skew code to 0.
The datapath reset clears the valid pipeline and the run flags and keeps the
values and the skew codes, so the codes driven to the front end hold. The
accumulators and the sample registers are not reset: a running loop reloads
its accumulators when the datapath reset is released.

Registers
---------

The fields live in ``adc_if.CTRL`` and ``adc_if.CORR[i]`` (read and write) and
``adc_if.SKEW[i]`` (read only), as given in the register map of the interface
document. ``CORR`` reads return ``stat_o``, the values in use.

.. list-table::
   :header-rows: 1
   :widths: 30 14 56

   * - Field
     - Reset
     - Used at
   * - ``OFFSET_FREEZE``, ``GAIN_FREEZE``, ``SKEW_FREEZE``
     - 1
     - edge 6 of the loop, the edge after the write completes
   * - ``OFFSET_STEP``, ``GAIN_STEP``, ``SKEW_STEP``
     - 10
     - edge 6 of the loop
   * - ``CORR[i].OFFSET``, ``CORR[i].GAIN``
     - 0, 512
     - loaded at W+1, first used by the word registered at the ADC input at
       W+1

Verification
------------

The unit testbench (``dv/units/adc_if``) compares every corrected word, clip
count and value update with a reference written in the testbench from this
note. It checks the direction in which each loop moves on a word stream with a
known offset, gain or skew error, the load rule on unfreeze and datapath
reset, and the refused writes are covered by the register block testbench.
