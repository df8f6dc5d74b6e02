nrx_agc
=======

The gain loop measures the raw ADC word, drives the VGA and CTLE codes of the
front end and decides signal detect. It sums the magnitudes and clipped
samples of every word over a window, and at the end of each window steps the
VGA code by at most one toward the amplitude target. A window over the clip
limit holds the code from stepping up, and clipping that persists steps it
down, so a high-crest signal settles at the highest code whose clipping stays
within the limit instead of hunting around it. Under the data-mode rule the
code steps only down, on the clip alarm (a window with more than four times
the clip limit of clipped samples), and in the lane's data mode also on a
window above the amplitude band, because every VGA step is a scale step that
the presets, the clock recovery and the adaptation must follow. A step up is
never taken there, so the code cannot hunt between two codes, but a code left
high by an overshoot in data mode comes back into the band. The sequencer
selects this rule from its preset step on (``agc_hold``), and software's data
mode selects it while the sequencer is disabled. The band step waits for data
mode (``band_down_i``), because before the phase lock the sampling phase
still turns, and on a flat line the window mean follows it above the band, so
the band would walk the code down while the presets and the search rely on
its scale. "Data mode"
below means ``data_mode_i``. The CTLE code follows the VGA code through a
table. Signal detect is decided word by word with two levels and two run
lengths.

Ports
-----

=================  ===  ===================  ===============================================================
Port               Dir  Type                 Description
=================  ===  ===================  ===============================================================
``clk_i``          in   logic                word clock
``rst_ni``         in   logic                synchronized port reset, active low
``dp_rst_ni``      in   logic                datapath reset, synchronous, resets statistics and signal detect
``adc_i``          in   ``word_t``           raw ADC word and valid bit, as the lane registers it at edge 1
``run_i``          in   logic                the loop may step the VGA code (sequencer)
``hold_i``         in   logic                the word at edge 10 is left out of the window (sequencer)
``data_mode_i``    in   logic                data-mode rule, sampled at edge 12 (sequencer's ``agc_hold``)
``band_down_i``    in   logic                the rule also steps down above the band, sampled at edge 12 (sequencer's ``data_mode``)
``ctrl_i``         in   ``nrx_agc_ctrl_t``   register fields
``vga_code_o``     out  6 bits               VGA code
``ctle_code_o``    out  4 bits               CTLE code
``stat_o``         out  ``nrx_agc_stat_t``   status fields
=================  ===  ===================  ===============================================================

Pipeline
--------

G is 16, or P when P is below 16.

=======  ========================================================================
Edge     Registered
=======  ========================================================================
1        valid bit, ``|s(k)|`` of every slot (0 to 128), clip flag (s = -128 or +127)
2        magnitude sum and clip count of every group of G slots
3        word sum A (log2(P) + 8 bits) and clip count C (log2(P) + 1 bits)
4 to 9   delay line of valid, A and C
10       window accumulators and count, window totals, signal detect
11       amplitude and clip count of a window that ended at 10
12       settled flag, clip hold, clip excess, VGA code
=======  ========================================================================

The delay line puts the word at edge 10 beside the clock recovery's
low-density flag of the same word, which the sequencer turns into ``hold_i``.
An invalid word changes nothing at edge 10. A valid word always updates signal
detect and enters the window only with ``hold_i`` low. The sequencer raises
``hold_i`` in its data mode only, not for the whole data-mode rule from the
preset step on (sequencer notes, What each state drives).

Window and step
---------------

At each edge 10 with a valid word and ``hold_i`` low, with ``window`` sampled
there:

.. code-block:: text

   Asum' = Asum + A,  Csum' = Csum + C,  n' = n + 1       exact, n 16 bits
   end   = n' >= 2^window

At ``end`` the totals and ``window`` are registered and the sums restart. A
smaller ``window`` written mid-window ends it at once. At edge 11:

.. code-block:: text

   amplitude = min(65535, floor(Asum_total * 2^8 / 2^(window + log2(P))))   8 fraction bits
   clips     = min(Csum_total, 65535)

At edge 12, with ``target``, ``clip_limit``, ``run_i``, ``data_mode_i`` and
``band_down_i`` sampled there:

.. code-block:: text

   band     = target * 8
   high     = amplitude > target * 256 + band
   low      = amplitude < target * 256 - band
   over     = clips > clip_limit
   clear    = clips == 0
   sum      = max(0, excess + clips - clip_limit)
   persists = sum > 2 * clip_limit
   alarm    = clips > 4 * clip_limit
   down     = data_mode ? (band_down and high) or alarm : high or (over and persists)
   up       = low and not over and not clip_hold and not data_mode
   settled' = not (down and code > 0) and not (up and code < 63)

A code held at an end of its range counts as settled. A flat line stays at
code 0 above the gain loop's target of 28 (Start-up scheme, ADC range), and
its gain step would otherwise last to its timeout.

The loop runs when ``vga_manual_eff`` is low and ``run_i`` is high. At edge 12
of a window, in order:

#. if ``skip`` is set it clears, and neither the code nor the settled flag
   changes (the window in which the previous step reached the front end),
#. otherwise the settled flag loads ``settled'`` and the window is decided,
#. if the loop runs, ``down`` lowers the code by one and ``up`` raises it,
   clamped to 0 to 63, and a change sets ``skip``.

The settled flag clears at every edge where the loop does not run, so it
only describes windows decided with the loop running. The sequencer ends its
gain step on this flag. Before the enable a test or software can hold a manual
data mode, in which the code never steps up, and a window decided there would
read settled at any amplitude below the band and end the gain step at once.

The clip hold and its 3-bit count of clean windows, and the 9-bit clip
excess, follow the first rule that applies at every edge:

.. code-block:: text

   datapath reset, or loop not running      clip_hold' = 0, clean' = 0, excess' = 0
   data mode                                excess' = 0
   decided window with over                 clip_hold' = 1, clean' = 0
   decided window with clips > 0            clean' = 0
   decided window with clear, clean == 7    clip_hold' = 0, clean' = 0
   decided window with clear                clean' = clean + 1

   decided window with down or up           excess' = 0
   decided window                           excess' = sum

and otherwise hold. The eighth decided window in a row without a clipped
sample releases the hold, and a step clears the excess even at code 0 or 63.
Outside data mode one window with more than three times ``clip_limit``
clipped samples steps the code down at once, and windows closer to the limit
step it once their excess sums past twice the limit. In data mode the lower
band edge and the excess are ignored, so a weaker line leaves the code alone
and a window that clips up to four times the limit, within the band, does not
move it. The band of target/32 either side of the target is wider than two VGA
steps (0.25 dB each), so a steady signal does not dither. From above, in data
mode, the code stops up to two codes higher than a start from below settles.
The skipped window covers the loop delay only when ``window`` is at least 4.

Codes
-----

.. code-block:: text

   vga_manual_eff  = not enable or vga_manual
   ctle_manual_eff = not enable or ctle_manual
   vga_code_o      = vga_manual_eff  ? ctrl.vga_code  : vga_q
   ctle_code_o     = ctle_manual_eff ? ctrl.ctle_code : ctle_table[vga_code_o[5:3]]

Both outputs follow their fields at the same edge. While ``vga_manual_eff`` is
high ``vga_q`` loads ``ctrl.vga_code`` at every edge, so the loop takes over
without a step, and while the loop is enabled with ``run_i`` low ``vga_q``
holds.

Signal detect
-------------

.. code-block:: text

   high_word = A >= detect_level * P
   low_word  = A <  loss_level * P
   high_run' = high_word ? min(high_run + 1, 65535)  : low_word ? 0 : high_run
   low_run'  = low_word  ? min(low_run + 1, 131071)  : 0
   loss      = low_word and low_run' > max(loss_time, 2048)
   detect    = high_word and high_run' >= detect_time          0 acts as 1
   sd'       = loss ? 0 : detect ? 1 : sd

The levels form a hysteresis. A word between them leaves the high run as it
is and breaks the low run, so signal detect needs ``detect_time`` words at or
above the detect level with no word below the loss level among them, and loss
needs a run of words below the loss level alone. Loss wins on a word that
meets both. The fixed bound of 2,048 keeps a 2,000-word run of one inner level
from dropping signal detect whatever the registers hold. Signal detect does
not depend on ``hold_i``, ``run_i`` or ``enable``.

The high run is held rather than broken because a weak line gives words
between the levels in normal operation. Before the clock recovery runs the
sampling phase moves through the UI at up to 200 ppm, and near the eye's edge
the word mean of the flat line with the 45 GHz limit at a unit symbol of
12 LSB falls below the reset detect level, for about a tenth of the words at
P = 128. At P = 8 a word of inner levels alone has a mean of 12 LSB on the
same line. Under a rule that broke the run on such words the run never
reached the reset detect time of 256.

Gaussian noise with a mean magnitude of 12 LSB, 4 below the reset detect
level, never asserts signal detect (100,000 words at P = 8 and 20,000 at
P = 128, ``make test-model``). Noise within about 2 LSB of the detect level is
a different matter at P = 128. Its word mean rarely reaches the level, but it
never falls below the loss level either, so the run grows slowly and can
complete after some thousand words. The effective detect level for a steady
input is therefore up to about 2 LSB below the field.

Reset
-----

``rst_ni`` clears ``vga_q`` and everything below. The datapath reset acts at
every edge that samples it low and clears the valid bits, the window
accumulators, count and result strobes, ``skip``, both runs, signal detect,
the settled flag, the clip hold, the clean count, the excess, ``amplitude``
and ``clips``, and ``vga_q`` holds unless a manual code drives it. The
magnitude and sum registers are not reset. ``stat_o.settled`` reads 1 while
``vga_manual_eff`` is high, and the codes and that case follow the fields at
once. The fields and their reset values are in the register map (Block agc).

Results
-------

=================================================  ===============================================  ===============================
Check                                              Make target                                      Result
=================================================  ===============================================  ===============================
unit testbench, P = 8, seeds 1 to 3, random start  ``make test TESTS='agc_unit*'``                  every edge equals the reference
unit testbench, P = 128                            ``make test TESTS=agc_unit_full_width``          every edge equals the reference
data mode in the lane, LL, P = 8                   ``make test TESTS=top_seq_agc_data_mode_ll_p8``  passes
synthesis alone, P = 128, slow corner              ``make synth-unit UNIT=nrx_agc``                 figures in the synthesis notes
=================================================  ===============================================  ===============================

After a random section the testbench runs directed cases through a front-end
model that applies the code after three words at 0.25 dB a step:

- closed loop from code 0, settling at code 38 to 43,
- an overshoot from a manual code of 63, stepping down within the clip limit
  without losing signal detect,
- 2,000 words of one inner level with the hold (no code move, no loss) and
  without it (the code moves),
- silence with a loss time of 100 (loss exactly on the 2,049th word) and the
  signal's return (detect exactly at the detect time),
- a second loss and a return in which every third word lies between the
  levels and the 61st word is below the loss level (detect exactly with the
  high word that completes the detect time after that word),
- a 22 dB lossy line where clipping starts near code 47: no step up after the
  first window over the limit, end at code 42 to 50 with the hold set, at most
  one move and settled on 80% of the edges of the last 30 windows,
- an overshoot on the same line (at least 10 steps down, within 2 codes of the
  settled code), and the line 6 dB weaker (hold released, at least 10 codes
  up),
- data mode at code 40 on a line 3 dB weaker (no move in 1,000 edges, the
  last 500 of them on a weaker line still with 32 clipped samples a window
  against a clip limit of 16), then a clipping burst (at least one step down
  and none up), then out of data mode (the code climbs).

The run must also see a step down by the clip rule alone, at least 5 steps
up blocked by the hold, in data mode with the loop running both a decided
window over the clip alarm and one over the limit but not the alarm, a step
down in data mode above the band without the alarm, and a window decided in
data mode with the loop enabled and ``run_i`` low.
