nrx_adc_if
==========

The ADC interface registers the raw ADC word, removes the offset and gain
error of each sub-ADC and hands the corrected word x to the FFE. Three
background loops run beside the datapath. The offset loop drives the mean of
each sub-ADC's corrected samples to zero, and the gain loop drives each
sub-ADC's magnitude to that of sub-ADC 0 in the same word, both by sign LMS.
The skew loop estimates each sub-ADC's timing skew from the correlation with
its neighbours and drives a signed code to the front end. Sub-ADC 0 is the
reference of the gain and skew loops and is never stepped by them, so these
loops equalize the sub-ADCs and leave the common scale to the VGA and the
adaptation. A sub-ADC that is far off and stopped at a limit does not move the
others. The loops change only the values later words are corrected with,
never the latency.

S is the sub-ADC count, P the symbols per word and Q = P / S. Slot k comes
from sub-ADC j = k mod S.

Ports
-----

===============  ===  ======================  ============================================================
Port             Dir  Type                    Description
===============  ===  ======================  ============================================================
``clk_i``        in   logic                   word clock
``rst_ni``       in   logic                   synchronized port reset, resets offsets, gains, skew codes
``dp_rst_ni``    in   logic                   datapath reset, resets the valid pipeline, stops the loops
``adc_i``        in   ``word_t``              raw ADC word with its valid bit
``x_o``          out  ``word_t``              corrected word, registered at edge 2
``skew_code_o``  out  S x 6 bits              signed skew code of each sub-ADC
``clip_o``       out  8 bits                  clipped samples of the word in ``x_o``, 0 when invalid
``ctrl_i``       in   ``nrx_adcif_ctrl_t``    freezes, steps, written values and strobes
``hold_i``       in   logic                   the loop updates of this edge are skipped
``stat_o``       out  ``nrx_adcif_stat_t``    values in use, entries S and above 0
===============  ===  ======================  ============================================================

Correction
----------

The word registered at edge 1 is corrected at edge 2:

.. code-block:: text

   x(k) = sat8((((4*s(k) - off(j)) * gain(j)) + 1024) >>> 11)

with ``off`` in quarter LSB (8 bits signed) and ``gain`` with 1.0 = 512 (10
bits unsigned), the product exact. The clip count registered with x is the
number of raw samples equal to -128 or +127. The correction uses a copy of the
values one edge old, from which the bias ``1024 - off(j) * gain(j)`` of each
sub-ADC is formed once an edge. A value that changes at edge U is first used
at U+2, on the word registered at the ADC input at U+1. The copy registers
load at every edge and are not reset.

Calibration loops
-----------------

The loops take x at edge 2 and update at edge 5. Edge 3 forms, for every
sub-ADC j and exactly:

- ``V(j)``, the sum of x(k) over its Q slots,
- ``M(j)``, the sum of ``|x(k)|`` over them,
- ``E(j)``, the sum of ``c(k) = x(k-1) * x(k)`` over the pairs whose first
  sample is from j, minus the sum over the pairs whose second sample is from
  j. x(-1) is the last sample of the previous word, and c(0) is 0 when that
  word was not valid.

Edge 4 forms the requests:

======  ====================================  ===============================================
Loop    Request                               +1 means
======  ====================================  ===============================================
offset  ``sign(V(j))``                        reads above zero, offset rises
gain    ``sign(M(0) - M(j))``, 0 for j = 0    less magnitude than sub-ADC 0, gain rises
skew    ``sign(E(j))``, 0 for j = 0           closer to its later neighbour, samples late
======  ====================================  ===============================================

A positive skew code asks the front end to sample that sub-ADC earlier. The
gain of sub-ADC 0 changes only by a write, which sets the common gain of the
sub-ADCs.

======  =====================  ================  ===============================
Loop    Accumulator            Range             Value
======  =====================  ================  ===============================
offset  24 bits signed         -2^23 to 2^23-1   bits 23:16, 8 bits signed
gain    26 bits unsigned       0 to 2^26-1       bits 25:16, 10 bits unsigned
skew    22 bits signed         -2^21 to 2^21-1   bits 21:16, 6 bits signed
======  =====================  ================  ===============================

At edge 5 each accumulator adds its request times 2^step (the loop's step
field before edge 5) and saturates, when before edge 5 the loop's freeze bit
is 0 and its run flag set, the word was valid and ``hold_i`` is 0. A value
moves by at most one an update, and ``stat_o`` and ``skew_code_o`` change at
edge 5. The update at U uses the word registered at the ADC input at U-4, and
its result is first used on the word registered at U+1.

Each loop's run flag is set at every edge from its freeze bit and cleared by
the datapath reset. At an edge with the freeze bit 0 and the run flag clear,
the loop's fractions clear and nothing updates, so an unfreeze at W clears at
W+1, may update from W+2 and never steps a value. An offset or gain write
loads at W+1, keeps the fraction, and is first used on the word registered at
W+2. The register block refuses it while the loop runs, so a write and an
update never meet. The skew codes have no write.

The freeze bits in ``ctrl_i`` are the ones in use, not the register fields.
While the sequencer is enabled with ``seq.CTRL.ADC_MANUAL`` at 0 it drives all
three freezes by its state (sequencer notes, Sub-ADC loops), and otherwise
they come from ``adc_if.CTRL``.

Reset and registers
-------------------

``rst_ni`` sets every offset to 0, every gain to 512 and every skew code to 0.
The datapath reset clears the valid pipeline and the run flags and keeps the
values and codes. The fractions and the sum registers are not reset. The fields
are in the register map (Block adc_if). The freeze bits reset to 1 and the
steps to 10. ``CORR`` reads return ``stat_o``.

Results
-------

``make test TESTS='adc_if_unit*'`` compares every corrected word, clip count
and value with a reference written from this note, on every edge, and checks
each loop's direction on a known error, that the gain of sub-ADC 0 stays at
its written 512, the load rule on unfreeze and datapath reset, and the hold.
The offset and skew directions are checked on three tones with the gain loop
frozen, and the gain direction on words of equal magnitude (Known limits).
In its far-off case sub-ADC 1 has +40 LSB of offset and a gain of 0.45, beyond
its range. It must reach offset +127 and gain 1023 within 1,400 words while
every other sub-ADC keeps its offset within +-8 quarter LSB and its gain
within 512 +-16 on every word. The refused writes are covered by the register
block's testbench, and a ``CORR`` write while the sequencer runs the offset
loop by ``top_seq_agc_data_mode_ll_p8``.

``make test TESTS=top_adc_gain_equalize_ll_p8`` draws a gain mismatch within
+-2% and an offset within +-2 LSB for every sub-ADC on a flat line that needs
the VGA to climb, runs the offset and gain loops beside the VGA loop for
16,384 words, the last 4,096 in data mode, and checks the trace against the
model on every edge. The VGA code must not move over the 4,096 words before
data mode, after which the gain loop must read settled, nor in data mode. At
the end the product of each sub-ADC's gain and its front-end gain must be
within 1% of sub-ADC 0's, the gain of sub-ADC 0 must read 512 and each offset
must be within 4 quarter LSB of four times the front end's. Each seed draws
its own mismatch. Seeds 1 and 2 end within 0.27% and 0.52% of sub-ADC 0's
gain, from drawn spreads of 1.34% and 2.32% against it.

Known limits
------------

- The lane's acquisition and data-mode bounds hold for a mismatch within
  +-2 LSB offset, +-2% gain and +-0.02 UI skew (Start-up scheme, Sequencer).
  The offset and gain loops start with the gain step, and a larger offset or
  gain error is not yet corrected by the first survey of the frequency
  search.
- The skew loop converges slowly at its reset step. In the mismatch run of the
  lane the spread of the sampling instants fell only from 0.069 to 0.061 UI.
  That figure rests on the testbench front end, which moves a sub-ADC's
  sampling instant by ``skew_code_ui`` (1/256 UI in that run) a code step.
- A sub-ADC 0 that is far off in gain takes the common gain of every sub-ADC
  with it, and the VGA and the adaptation then make up the scale.
- On a signal of a few fixed tones the magnitude sums of two sub-ADCs in one
  word differ on average, because the tone phases at the word starts follow a
  few paths. In the model the gain loop then settled up to 2% off sub-ADC 0
  on the unit testbench's tones, and the skew codes followed the gain errors.
  Random data has no such bias.
