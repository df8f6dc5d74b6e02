Navy-RXDSP architecture
=======================

Navy-RXDSP equalizes, detects and retimes one PAM4 lane of 106.25 Gb/s. It
runs on one clock, the 415.04 MHz word clock, which also runs the APB port.
Every cycle it takes one ADC word of P samples (128 in the product) and hands
the PCS one word of P decided symbols a fixed number of cycles later. Nothing
in the datapath stalls and there is no elastic buffer, so the latency is a
property of the pipeline and never of the traffic.

.. code-block:: text

   adc word --> nrx_adc_if --> nrx_ffe --+--> nrx_dfe_la --+------------> nrx_demap --> pcs word
   (P x 8b)     offset/gain    2 banks   |   tentative or  | (LL build)      ^
       ^        skew codes               |   final         |                 |
       |                                 +--> nrx_mlse ----+-----------------+ (LR build)
   interp code <-- nrx_cdr <---------------------------------+
   vga/ctle    <-- nrx_agc (gain loop)  nrx_levels --> thresholds and references
   apb <--> nrx_regs <--> every unit

Builds and configuration
------------------------

Both builds come from ``nrx_top``, parameterized by the configuration struct
``nrx_cfg_t`` of ``nrx_pkg``, from which every width and count derives.
``nrx_top_lr`` and ``nrx_top_ll`` bind the two shipped configurations.

============================  =====================  ====================  ===================  =========  ========
Build                         FFE                    Decisions to the PCS  Tentative decisions  N (edges)  Limit
============================  =====================  ====================  ===================  =========  ========
long-reach (``NRX_CFG_LR``)   24 taps, 3 pre-cursor  ``nrx_mlse``          ``nrx_dfe_la``       15         16 words
low-latency (``NRX_CFG_LL``)  12 taps, 3 pre-cursor  ``nrx_dfe_la``        ``nrx_dfe_la``       7          9 words
============================  =====================  ====================  ===================  =========  ========

The proof configurations (``NRX_CFG_LR_P8``, ``NRX_CFG_LL_P8``,
``NRX_CFG_LL_P4``) use a smaller P, fewer sub-ADCs and taps and a shorter MLSE
sub-block, with the same N, because the pipeline depth does not depend on P.
Elaboration stops unless ``nrx_cfg_valid`` holds, which requires among other
rules that the sub-ADC count and the sub-block length divide P.

Both builds equalize to the partial-response target 1+aD. The FFE leaves only
the term a.x(k-1), which the MLSE resolves in LR and the look-ahead DFE in LL.
In LR the DFE still runs, because the clock recovery and the engine need
decisions long before the MLSE gives them.

Number formats
--------------

All values are two's complement. Rounding is half up (add half an LSB, shift
right arithmetically), and saturation clamps to the signed range of the
result width. A symbol is carried as its level index 0 to 3, for -3, -1, +1
and +3.

====================================================  ===================  ========================
Quantity                                              Width                Scale
====================================================  ===================  ========================
ADC sample s, corrected sample x, equalized sample y  8                    ADC LSB
FFE coefficient c                                     10                   1.0 = 256
level L(0..3)                                         8                    y LSB
target a (register A)                                 9                    a = A/128, -2 to 255/128
speculative threshold, MLSE reference                 10                   y LSB
MLSE branch metric                                    8, saturated at 255  y LSB
MLSE path metric                                      14                   y LSB
====================================================  ===================  ========================

Words, slots and latency
------------------------

Slot m of a word (0 to P-1) is the m-th symbol in time, and slot P-1 of word n
is followed by slot 0 of word n+1. Slot m comes from sub-ADC m mod S. Edge 1
of a word registers it at the ADC input, and its PCS word is registered at edge
N+1, so slot m of ADC word n is slot m of PCS word n+N.

==============================================  =======  =======
Step                                            LR edge  LL edge
==============================================  =======  =======
ADC input register                              1        1
offset and gain correction                      2        2
FFE look-ahead (waits for the next word)        3        3
FFE products, first half of the adder tree      4        4
FFE second half, rounding and saturation        5        5
DFE speculative compare, prefix levels 1 to 4   6        6
DFE prefix levels 5 to 7, resolution            7        7
MLSE branch metrics                             6
MLSE segment trees, one min-plus level a cycle  7 to 10
MLSE wait for the next word's first segment     11
MLSE boundary vectors                           12
MLSE forward and backward metrics               13
MLSE window sums, margins, best boundary pair   14
MLSE tree descent, reliability flags            15
demap and PCS output register                   16       8
==============================================  =======  =======

Every word-rate bus carries a valid bit, low while the pipeline refills after
a reset and for every word that entered with ``adc_valid_i`` low. Filters and
windows take an invalid word as zero samples (FFE history and look-ahead, MLSE
warm-up and traceback), and the DFE and the precoding inverse carry their last
symbol across it unchanged.

Datapath arithmetic
-------------------

.. code-block:: text

   correction     x = sat8((((4*s - off) * gain) + 1024) >>> 11)
                  off in quarter LSB (8 bits signed), gain 1.0 = 512 (10 bits unsigned)
   FFE            y(k) = sat8((sum over t of c(t) * x(k + pre - t) + 128) >>> 8)
   level tables   aL(h) = (A * L(h) + 64) >>> 7
                  T(m) = (L(m) + L(m+1)) >>> 1                 m = 0 to 2
                  ST(h, m) = T(m) + aL(h),  R(i, j) = L(j) + aL(i)
   DFE            d(k) = number of m with y(k) > ST(d(k-1), m)
                  flag when |y(k) - ST(d(k-1), m)| < margin for any m
   demap          g(k) = (d(k) + d(k-1)) mod 4 with precoding, else d(k)
                  flag with precoding = flag(k) OR flag(k-1)
                  Gray 0, 1, 2, 3 -> bits 00, 01, 11, 10 in data[2m+1:2m]

The FFE sum is exact and runs across word boundaries. The reset levels are
the grid levels -36, -12, 12 and 36 of the design spacing D = 24, and the
reset taps and target are those of preset 0 (main cursor 96, a = -5/128).
The symbol before the first slot of a word is the last decision of the
previous valid word, and 0 after a reset.

Clock recovery and slips
------------------------

The interpolator code has 64 steps a UI. A step of +1 moves the sampling
instant 1/64 UI later. The code register loads at an edge C, and the ADC word
registered at C+1+D is the first sampled with the new code, D being the exact
front-end delay ``afe_delay`` of the configuration (0 to 3, 3 in the shipped
builds). The loop from the ADC input register to a new code takes 9 edges, so
with D = 3 a correction reaches the ADC 12 words later, the limit.

The code is the integer part of the phase accumulator and the held term,
modulo 64. While the loop tracks with a frequency under 10 ppm, the code has a
hysteresis of one step at the wrap. A code from 0 to 3 goes no lower than 0
while the loop's own code (the phase sum with the new direct term) reads 63,
and a code from 60 to 63 goes no higher than 63 while it reads 0. The code
then moves toward the loop's code by at most 4 steps a word, and the
difference goes into the held term, so the code stays the integer part of the
accumulator and the held term. A line whose eye centre rests at the wrap
therefore slips only when the loop moves a whole step past it, not on every
dither of the direct term. A carry (63 to 0) samples one symbol twice (a
repeat), and a borrow (0 to 63) never samples one (a drop). A slower
transmitter gives repeats and a faster one drops. The wrap runs down a delay
line of 1+D+N edges, so the slip indication and its direction appear on the
PCS word whose slot 0 is the first symbol sampled with the new code. No other
event moves the slot alignment. The expected error burst of a slip is the last
4 slots of the word in front of it and the first 4 of the slip word, and
outside it the PCS stream carries the transmitted symbols.

Resets and ownership
--------------------

``rst_ni`` is asynchronous, its release synchronized in ``nrx_rst_sync``, and
it resets every control register and valid bit. Wide datapath registers are
not reset, because valid bits qualify them. The datapath reset is a register
field that asserts and releases at an edge and holds the pipeline and the
loops while APB stays live. The codes, both banks, the sub-ADC corrections,
the levels and the target are reset by ``rst_ni`` only.

The shadow bank, the levels and the target each have one owner at a time. A
group belongs to the adaptation engine while neither its software freeze nor
the sequencer's freeze holds it, APB writes to its values are refused, and an
unfreeze loads the accumulators from the active values, so it never steps a
coefficient. The interface gives every rule and the outcome where requests
meet (Interface, Requests that meet).

Loops and sequencing
--------------------

One sign-sign LMS engine, shared in time, adapts the FFE taps, the target
and the four levels. The main cursor is the lane's digital gain and adapts in
a gain group with its own freeze, and the first pre-cursor is tied to it at
the ratio of the chosen preset, which holds the sampling phase. While the
gain group runs the levels keep the design span 3D, so the scale has one
owner. The gain loop steps the VGA code toward a mean ADC magnitude of 28,
below clipping, and in data mode it and the sub-ADC loops hold on
low-density words. In data mode the VGA code steps only down, and only when a
window's clip count exceeds four times the clip limit.

The sequencer runs the start-up under an acquisition timer that a relock
does not clear: signal detect, the gain step, a scan of four FFE presets
while the clock recovery sweeps the phase, a frequency search on a 50 ppm
grid (a proportional loop cannot pull in 200 ppm through its delay), phase
lock, adaptation and data mode. A relock never resets the datapath, so the
latency does not move. The sequencer also schedules the sub-ADC loops, the
offset and gain loops from the gain step on and the skew loop from the
adaptation step on, and the clock recovery's integral trust gate from the
adaptation step on. Each is specified in its unit note, and the scheme and
its numbers come from the note Start-up scheme.
