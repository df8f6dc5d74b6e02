nrx_adc_if
==========

The ADC interface registers the raw ADC word, removes the offset and gain
error of each sub-ADC and hands the corrected word x to the FFE. Three
background loops run beside the datapath. The offset loop drives the mean of
each sub-ADC's corrected samples to zero, and the gain loop drives the mean
magnitude of each sub-ADC's corrected samples to a programmed target, both
with sign LMS. The skew loop estimates each sub-ADC's timing skew from the
correlation with its neighbours and drives a signed code to the analog front
end. The loops never touch the datapath latency. They only change the values
that later words are corrected with.

Each sub-ADC is regulated against a fixed reference of its own, never against
the other sub-ADCs, so a sub-ADC that is far off (and stopped at the limit of
its offset or gain) does not move the others.

S is the sub-ADC count and P the symbols per word, with Q = P / S samples of
each sub-ADC in a word. Slot k of a word comes from sub-ADC j = k mod S. Edges
are counted from edge 1, which registers the word at the ADC input.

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
     - freezes, step sizes, gain target, written values and their strobes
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

The word registered at edge 1 is corrected at edge 2:

``x(k) = sat8((((4*s(k) - off(j)) * gain(j)) + 1024) >>> 11)``

with the offset ``off`` in quarter ADC LSB (8 bits signed) and the gain with
1.0 = 512 (10 bits unsigned). The product is exact and ``sat8`` clamps to -128
and +127. The clip count registered with x at edge 2 is the number of raw
samples s(k) equal to -128 or +127.

The correction uses a copy of the values that is one edge old. At every edge
a correction register of each sub-ADC loads the offset and gain held before
that edge, and the correction at edge E uses the copy held before E. A value
that changes at edge U (by a loop update or a write) is therefore first used
at edge U+2, on the word registered at the ADC input at edge U+1.

We keep the copy because the bias ``1024 - off(j) * gain(j)`` of each
sub-ADC is formed from it once per edge and registered beside the gain, so
each of the P slots only adds one bias to its sample times four times the
gain. The input register at edge 1 holds each sample already recoded into
its radix-4 digits. The result is the same number as the formula above. The
copy registers load at every edge, the reset included, and are not reset
themselves.

Calibration loops
-----------------

All three loops take the word in x at edge 2 and update at edge 5. Sums and
products below are exact.

Edge 3 forms, for every sub-ADC j, the level sum V(j), the magnitude sum M(j)
and the skew sum E(j) of the word:

- ``V(j)`` is the sum of x(k) over the Q slots k of sub-ADC j.
- ``M(j)`` is the sum of ``|x(k)|`` over the same slots.
- Each neighbouring pair (k-1, k) has the product ``c(k) = x(k-1) * x(k)``.
  ``E(j)`` is the sum of c(k) over the pairs whose first sample is from
  sub-ADC j (k-1 mod S = j), minus the sum of c(k) over the pairs whose second
  sample is from sub-ADC j (k mod S = j).
- For k = 0, x(-1) is the last sample of the word that x held one edge earlier.
  If that word was not valid, c(0) is 0.

Edge 4 forms one request for each loop and sub-ADC, each +1, 0 or -1, with
``T`` the gain target field (``ctrl_i.gain_target``, 8 bits unsigned) as held
before edge 4:

.. list-table::
   :header-rows: 1
   :widths: 14 30 56

   * - Loop
     - Request
     - Meaning of +1
   * - offset
     - ``sign(V(j))``
     - sub-ADC j reads above zero, so its offset rises
   * - gain
     - ``sign(Q*T - M(j))``
     - sub-ADC j has less mean magnitude than T, so its gain rises
   * - skew
     - ``sign(E(j))``, and 0 for j = 0
     - sub-ADC j is closer to its later neighbour, so it samples late

The skew loop compares neighbours, so it needs a reference: sub-ADC 0 is
never stepped and keeps the code last reset, and the others converge to it.
The offset and gain loops have no reference sub-ADC, because each regulates to
a fixed level.

Each value has a fraction register of 16 bits below its LSB, and the value and
its fraction form the loop's accumulator:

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

At edge 5 every accumulator of a loop adds its request times 2^step, where
step is the loop's step field (0 to 15) as held before edge 5, and saturates
to its range, when all of these hold before edge 5:

- the loop's freeze bit is 0 and its run flag is set (see below),
- the word whose request is used was valid,
- ``hold_i`` is 0.

Otherwise the accumulator is unchanged, apart from the fraction clear
described below.
A request of 0 leaves it unchanged too. The value is the top of the
accumulator, so ``stat_o`` and ``skew_code_o`` change at edge 5. A step is at
most half an LSB of the value, so a value moves by at most one an update, and
saturation leaves the value at its end of the range with the fraction all ones
(top end) or zero (bottom end).

So the update at edge U uses the word registered at the ADC input at edge U-4,
and its result is first used on the word registered at the ADC input at edge
U+1.

``hold_i`` acts only on the update of its own edge. It is the sequencer's hold
for low-transition words in data mode, and the loops do not care which word it
was derived from.

A positive skew code asks the front end to sample that sub-ADC earlier. The
testbench front-end model moves sub-ADC j's sampling instant earlier as its
code rises.

Running, freezing and writes
----------------------------

Each loop has a run flag, set at every edge from its freeze bit and cleared by
the datapath reset. At an edge where the freeze bit reads 0:

- if the run flag is clear, every fraction register of the loop is cleared,
  and nothing is updated at that edge;
- if the run flag is set, the accumulators update as above.

So after an APB write clears a freeze bit at edge W, the fractions clear at
W+1 and the first update can happen at W+2. An unfreeze and a release of the
datapath reset never step a value. Freezing takes effect at the edge after the
write. A frozen loop holds its values and fractions.

The register block writes an offset or a gain with a strobe in the cycle after
the APB write, and the value loads at edge W+1 and is first used on the word
registered at the ADC input at W+2. A write leaves the fraction as it is,
which the next unfreeze clears. The register block refuses such writes with
PSLVERR while the loop runs (freeze bit 0 and the datapath out of reset), so a
write and an update never meet. The skew codes have no write.

Reset
-----

``rst_ni`` sets every offset to 0, every gain to 512 and every skew code to 0.
The datapath reset clears the valid pipeline and the run flags and keeps the
values and the skew codes, so the codes driven to the front end hold. The fractions and the sample
and sum registers are not reset: a running loop clears its fractions when the
datapath reset is released.

Registers
---------

The fields live in ``adc_if.CTRL`` and ``adc_if.CORR[i]`` (read and write) and
``adc_if.SKEW[i]`` (read only), as given in the register map of the interface
document. The gain target T is the gain loop's own amplitude target
``agc.GAIN.TARGET``, so the sub-ADC gains and the VGA aim at one level.
``CORR`` reads return ``stat_o``, the values in use by the loops (the
correction uses them one edge later, as above).

.. list-table::
   :header-rows: 1
   :widths: 30 14 56

   * - Field
     - Reset
     - Used at
   * - ``OFFSET_FREEZE``, ``GAIN_FREEZE``, ``SKEW_FREEZE``
     - 1
     - edge 5 of the loop, the edge after the write completes
   * - ``OFFSET_STEP``, ``GAIN_STEP``, ``SKEW_STEP``
     - 10
     - edge 5 of the loop
   * - ``agc.GAIN.TARGET`` (T)
     - 64
     - edge 4 of the loop, as held before that edge (from W+1 on)
   * - ``CORR[i].OFFSET``, ``CORR[i].GAIN``
     - 0, 512
     - loaded at W+1, first used by the word registered at the ADC input at
       W+2

A target of 64 is the mean magnitude of PAM4 at the reset levels (-96, -32,
32 and 96), so a sub-ADC without error keeps a gain of 512 there.

Verification
------------

The unit testbench (``dv/units/adc_if``) compares every corrected word, clip
count and value with a reference written in the testbench from this note, on
every edge. It checks the direction in which each loop moves on a word stream
with a known offset, gain or skew error, the load rule on unfreeze and
datapath reset, and the hold input. The refused writes are covered by the
register block testbench.

One sub-ADC far off. The front-end model gives sub-ADC 1 an offset of +40 LSB
and a gain of 0.45, which its offset and gain cannot correct (they need 160
quarter LSB and a gain of 1138). Every other sub-ADC has no error and starts
at offset 0 and gain 512. The samples have a magnitude of 64 with random signs,
half of each sub-ADC's samples in a word positive, and a uniform dither of up
to one LSB either way, with a target of 64 and step 15 in both loops. The test
requires that sub-ADC 1 reaches offset +127 and gain 1023 within 1,400 words
and that, on every word after the loops start, every other sub-ADC keeps its
offset within +-8 quarter LSB and its gain within 512 +-16 (about 3%). An
offset below one LSB of x barely changes x, so a sub-ADC without error rests
anywhere within about one ADC LSB (4 quarter LSB), and the offset band is twice
that.
