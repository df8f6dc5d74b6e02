nrx_agc
=======

The gain loop measures the raw ADC word, drives the VGA and CTLE codes of the
front end and decides signal detect. It sums the magnitudes and the clipped
samples of every word, accumulates them over a window of words, and at the end
of each window steps the VGA code by at most one toward the amplitude target.
A window with too many clipped samples holds the code from stepping up, and
clipping that persists over the following windows steps it down, so a
high-crest signal settles at the highest code whose clipping stays within the
limit instead of hunting on it. The CTLE code follows the VGA code through a programmed table. Signal detect
is decided word by word from the mean magnitude of the word, with two levels
and two run lengths for hysteresis.

Ports
-----

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Type
     - Description
   * - ``clk_i``
     - in
     - logic
     - word clock
   * - ``rst_ni``
     - in
     - logic
     - synchronized port reset, active low, resets everything
   * - ``dp_rst_ni``
     - in
     - logic
     - datapath reset, active low, synchronous, resets the statistics and
       signal detect and keeps the codes
   * - ``adc_i``
     - in
     - ``word_t``
     - raw ADC word and its valid bit, the value that the input register of
       the lane takes at edge 1
   * - ``run_i``
     - in
     - logic
     - the loop may step the VGA code (from the sequencer)
   * - ``hold_i``
     - in
     - logic
     - the word at edge 10 is left out of the window (from the sequencer)
   * - ``ctrl_i``
     - in
     - ``nrx_agc_ctrl_t``
     - register fields
   * - ``vga_code_o``
     - out
     - 6 bits
     - VGA code
   * - ``ctle_code_o``
     - out
     - 4 bits
     - CTLE code
   * - ``stat_o``
     - out
     - ``nrx_agc_stat_t``
     - status fields

Pipeline
--------

Edges are counted from edge 1, the edge at which the lane registers the ADC
word. The unit takes its own copy of the word at edge 1. G is 16, or P when P
is below 16.

.. list-table::
   :header-rows: 1

   * - Edge
     - Registered result
   * - 1
     - valid bit, magnitude ``|s(k)|`` of every slot (8 bits unsigned, 0 to
       128) and clip flag (``s(k)`` equal to -128 or +127)
   * - 2
     - magnitude sum and clip count of every group of G slots
   * - 3
     - word sum ``A`` (log2(P) + 8 bits) and word clip count ``C``
       (log2(P) + 1 bits)
   * - 4 to 9
     - delay line of the valid bit, A and C
   * - 10
     - window accumulators, window count, window totals, signal detect
   * - 11
     - amplitude and clip count of a window that ended at edge 10
   * - 12
     - settled flag, clip hold, VGA code

The delay line puts the word at edge 10 beside the low-density flag that the
clock recovery registers for the same word at edge 9, which the sequencer turns
into ``hold_i``. A word that is not valid changes nothing at edge 10. A valid
word at edge 10 always updates signal detect, and enters the window only when
``hold_i`` is low.

Window and update rule
----------------------

The window is ``2^window`` words, with ``window`` sampled at edge 10. At each
edge 10 with a valid word and ``hold_i`` low:

.. code-block:: text

   Asum' = Asum + A          log2(P) + 23 bits, exact
   Csum' = Csum + C          log2(P) + 16 bits, exact
   n'    = n + 1             16 bits
   end   = n' >= 2^window

On an edge with ``end`` set, the totals ``Asum'`` and ``Csum'`` and the value
of ``window`` are registered as the window result, and ``Asum``, ``Csum`` and
``n`` restart from 0. A word left out by ``hold_i`` or not valid neither
accumulates nor counts. Changing ``window`` in mid-window takes effect at the
next edge 10, so a smaller value ends the window at once.

At the edge after a window end (edge 11 of its last word) the result is
registered, and ``stat_o.amplitude`` and ``stat_o.clips`` load:

.. code-block:: text

   amplitude = min(65535, floor(Asum_total * 2^8 / 2^(window + log2(P))))
   clips     = min(Csum_total, 65535)

The amplitude has 8 fraction bits. It can only reach the saturation when
``window`` was lowered in mid-window. At the next edge (edge 12 of the last
word) the decision is taken from these registered values and the clip hold,
with ``target``, ``clip_limit`` and ``run_i`` sampled at edge 12:

.. code-block:: text

   band      = target * 8                                       target/32 in amplitude units
   high      = amplitude > target * 256 + band
   low       = amplitude < target * 256 - band
   over      = clips > clip_limit
   clear     = clips == 0
   sum       = max(0, excess + clips - clip_limit)              exact
   persists  = sum > 2 * clip_limit
   down      = high or (over and persists)
   up        = low and not over and not clip_hold
   settled'  = not down and not up

The loop runs at an edge when ``vga_manual_eff`` is low (``enable`` high and
``vga_manual`` low) and ``run_i`` is high. The settled flag, the clip hold and
the VGA code follow these rules, in order:

#. If ``skip`` is set, it clears, neither the code nor the settled flag
   changes, and the window is not decided for the clip hold below. This leaves
   out the window in which the previous step reached the front end.
#. Otherwise the settled flag loads ``settled'``.
#. If the loop runs, ``down`` lowers the code by one and ``up`` raises it by
   one, clamped to 0 and 63. When the code changes, ``skip`` is set.

The clip hold is a flag of its own, with a 3-bit count of clean windows in a
row. Both are updated at every edge, by the first rule that applies:

.. code-block:: text

   datapath reset low, or the loop does not run     clip_hold' = 0, clean' = 0
   decided window with over                         clip_hold' = 1, clean' = 0
   decided window with clips > 0                    clean' = 0
   decided window with clear, clean == 7            clip_hold' = 0, clean' = 0
   decided window with clear                        clean' = clean + 1
   otherwise                                        both hold

A decided window is one whose result is at edge 12 with ``skip`` low. The
hold is therefore released by the eighth decided window in a row without a
clipped sample.

The clip excess ``excess`` (9 bits) sums the clipped samples above the limit
over the decided windows since the last step, and is updated at every edge by
the first rule that applies:

.. code-block:: text

   datapath reset low, or the loop does not run     excess' = 0
   decided window with down or up                   excess' = 0
   decided window                                   excess' = sum
   otherwise                                        excess' = excess

A window with ``down`` or ``up`` clears the excess even when the code cannot
move (at 0 or 63). The excess never exceeds 510, because a value above
``2 * clip_limit`` is only kept by a window within the limit, which does not
raise it.

A higher VGA code is a higher gain. Clipping wins over a low mean, so an
overshoot that clips more than three times ``clip_limit`` a window is stepped
down even when the mean magnitude is below the target, one step every second
window, and a smaller excess steps it down once it has built up over a few
windows. The band of plus or minus target/32 is wider than one VGA step
(0.25 dB, 2.9%), so a steady signal does not dither between two codes. The
skipped window covers the loop delay (11 edges and the front-end delay) only
when ``window`` is at least 4.

Clip hold
---------

The raw ADC word of a lossy channel is the line signal before equalization,
whose peaks stand 2.7 (12 dB) to 4.4 (30 dB) times above its mean magnitude.
At the reset target of 64 such a signal clips 7% to 11% of its samples, far
above the reset clip limit of 16 in 8,192. Without the hold the two rules pull
in opposite directions: the code that meets the clip limit has a mean below
the band, so the loop steps up, the next window clips, and it steps down
again, one step every second window for as long as the loop runs.

The clip hold removes that limit cycle. A decided window over the clip limit
sets it, and while it is set the loop does not step up, so the code never
climbs back into clipping, and the settled flag reads 1 because neither step
is requested.

The step down waits for the clip excess, a running sum of each window's clip
count minus the limit, floored at 0 (a cumulative-sum test). Near the clipping
level the clip count of a window varies widely, so on a lossy line a window
over the limit still comes now and then at the highest code whose mean clip
count is within it. If each such window stepped the code down, the hold would
keep the lower code, the next chance window would lower it again, and the
loop would walk down, away from its target, for as long as it runs. With the
excess, a code whose mean clip count is below the limit keeps the sum near 0
and stays, and a code whose mean is above it builds the sum up and steps down
after a few windows, so the loop ends on the highest code that the clip limit
allows.

Eight clean windows in a row release the hold, so a signal that weakens, or an
overshoot that has been stepped well below the clipping level, gives the loop
back its amplitude target. A single clean window would not do, because near
the clipping level a window holds only a few clipped samples and a window
without any is common, whereas eight in a row are rare there. The hold is
also released whenever the loop stops running (a manual code, ``enable``
low, or ``run_i`` low, which the sequencer drives in ``IDLE``, ``DETECT`` and
``FAIL`` and while it is disabled without its manual bit), so a relock starts
without it. On a signal that never clips (the flat channel) the hold is never set and
the loop behaves as before.

Codes
-----

.. code-block:: text

   vga_manual_eff  = not enable or vga_manual
   ctle_manual_eff = not enable or ctle_manual
   vga_code_o      = vga_manual_eff  ? ctrl.vga_code  : vga_q
   ctle_code_o     = ctle_manual_eff ? ctrl.ctle_code : ctle_table[vga_code_o[5:3]]

Both outputs are combinational from the register fields and the code register
``vga_q``, so a manual code follows its field at the same edge as the field.
While ``vga_manual_eff`` is high, ``vga_q`` loads ``ctrl.vga_code`` at every
edge, so the loop starts from the manual code when it takes over and the code
does not step. While the loop is enabled and ``run_i`` is low, ``vga_q``
holds. The CTLE table entry is chosen by the top three bits of the VGA code on
the port, so the CTLE code can only change with the VGA code or with a write of
the table, and it holds whenever the VGA code holds.

Signal detect
-------------

Each valid word at edge 10 is compared with the two levels, scaled by P so
that no divide is needed:

.. code-block:: text

   high_word = A >= detect_level * P
   low_word  = A <  loss_level * P
   high_run' = high_word ? min(high_run + 1, 65535)  : 0     16 bits
   low_run'  = low_word  ? min(low_run + 1, 131071)  : 0     17 bits
   loss      = low_word and low_run' > max(loss_time, 2048)
   detect    = high_word and high_run' >= detect_time
   sd'       = loss ? 0 : detect ? 1 : sd

Signal detect asserts on the word that completes a run of ``detect_time``
words at or above ``detect_level`` (a value of 0 acts as 1), and deasserts on
the word that makes a run of words below ``loss_level`` longer than both
``loss_time`` and 2,048 words. A word between the two levels breaks both runs.
The lower bound of 2,048 is fixed, so a run of one inner level for 2,000 words
never deasserts signal detect whatever the registers hold. If ``loss_level``
is set above ``detect_level``, loss wins on a word that meets both. Signal
detect does not depend on ``hold_i``, ``run_i`` or ``enable``.

Hold in data mode
-----------------

The sequencer drives ``hold_i`` in data mode for every word whose transition
density was below the clock-recovery floor (the low-density flag of that
word). Such a word is left out of the window, so a long run of one level
neither moves the window nor changes the amplitude total, and the VGA and CTLE
codes cannot move during it. The code can only change at edge 12 of a word
that entered the window.

Reset
-----

.. list-table::
   :header-rows: 1

   * - State
     - ``rst_ni`` low
     - ``dp_rst_ni`` low
   * - ``vga_q``
     - 0
     - holds
   * - pipeline valid bits, window accumulators and count, window end and result
       strobes, ``skip``
     - 0
     - 0
   * - ``high_run``, ``low_run``, signal detect, settled flag, clip hold,
       clean count, clip excess
     - 0
     - 0
   * - ``stat_o.amplitude``, ``stat_o.clips``
     - 0
     - 0
   * - magnitude, group and word sums
     - not reset (qualified by the valid bits)
     - not reset

The datapath reset is synchronous and acts at every edge that samples
``dp_rst_ni`` low. While it is low no word enters the statistics and ``vga_q`` only
follows a manual code, so the codes hold unless software writes them.

Registers
---------

The fields are in ``nrx_agc_ctrl_t`` and ``nrx_agc_stat_t``. The register
block holds the reset values.

.. list-table::
   :header-rows: 1

   * - Field
     - Bits
     - Reset
     - Description
   * - ``enable``
     - 1
     - 1
     - the loop drives the codes that are not manual
   * - ``vga_manual``
     - 1
     - 0
     - ``vga_code`` drives the VGA port
   * - ``ctle_manual``
     - 1
     - 1
     - ``ctle_code`` drives the CTLE port
   * - ``vga_code``
     - 6
     - 0
     - manual VGA code
   * - ``ctle_code``
     - 4
     - 0
     - manual CTLE code
   * - ``ctle_table``
     - 8 x 4
     - 0
     - CTLE code for each value of the VGA code's top three bits
   * - ``target``
     - 8
     - 64
     - mean magnitude target, ADC LSB
   * - ``window``
     - 4
     - 6
     - log2 of the words in a window
   * - ``clip_limit``
     - 8
     - 16
     - clipped samples a window above which the code steps down
   * - ``detect_level``
     - 8
     - 16
     - mean magnitude of a detect word, ADC LSB
   * - ``loss_level``
     - 8
     - 8
     - mean magnitude below which a word is low, ADC LSB
   * - ``detect_time``
     - 16
     - 256
     - run of detect words that asserts signal detect
   * - ``loss_time``
     - 16
     - 4096
     - run of low words that deasserts it (at least 2,049 words apply)
   * - ``stat_o.vga_code``, ``stat_o.ctle_code``
     - 6, 4
     - 0
     - the codes on the ports
   * - ``stat_o.amplitude``
     - 16
     - 0
     - mean magnitude of the last window, 8 fraction bits
   * - ``stat_o.clips``
     - 16
     - 0
     - clipped samples of the last window, saturated
   * - ``stat_o.signal_detect``
     - 1
     - 0
     - signal detect
   * - ``stat_o.clip_hold``
     - 1
     - 0
     - the clip hold, so the loop does not step up
   * - ``stat_o.settled``
     - 1
     - 0
     - the last decided window needed no step, or ``vga_manual_eff`` is high
       (``enable`` low or ``vga_manual`` high). With the reset fields the
       loop owns the code, so it reads 0 after reset

The status fields are registered except the codes and the manual case of
``settled``, which follow the fields at once.

Timing
------

The magnitude at edge 1 is an inversion and an increment of one sample. The
group sums at edge 2 are a four-level adder tree of 8 to 12 bits, and edge 3
adds at most 8 group sums. The window add at edge 10 (30 bits at P = 128) is the longest
carry chain. The shift of edge 11 and the band compares of edge 12 each start
from a register. The clip excess of edge 12 (an 18-bit add, a subtract of the
limit and a compare with twice the limit) sets the worst path of the unit,
from the clip-limit field to the VGA code.

Verification
------------

.. list-table::
   :header-rows: 1

   * - Check
     - How it is run
     - Result
   * - unit testbench at P = 8, seeds 1 to 3, and once from a random start
       state
     - ``make test TESTS='agc_unit*'``
     - every edge matches the reference (codes, amplitude, clips, signal
       detect, settled, clip hold)
   * - unit testbench at P = 128, seed 5
     - ``make test TESTS=agc_unit_full_width``
     - every edge matches the reference
   * - synthesis alone at P = 128, slow corner
     - ``make synth-unit UNIT=nrx_agc``
     - 8,556 cells, worst slack +660.1 ps (clip limit through the clip
       excess to the VGA code)

The reference in the testbench is written from this page and steps one edge
at a time. The run has a random section (register fields, words of every
scale, clipped words, invalid words, hold, run, both resets) and then
directed sections with a front-end model that applies the VGA code after three
words at 0.25 dB a step:

- closed loop from code 0 to the target, which must end settled at code 38
  to 43;
- overshoot, where a manual code of 63 clips the ADC and the loop takes over
  and must step down and settle within the clip limit without losing signal
  detect;
- 2,000 words of one inner level held as in data mode, with no code movement
  and no loss of signal, and the same run without the hold, which must move
  the code;
- silence with a loss time of 100, where signal detect must fall exactly on
  the 2,049th silent word at edge 10, and the return of the signal, where it
  must rise exactly on the word that completes the detect time.

- a lossy line, PAM4 through the sampled pulse of a 22 dB channel (peaks 3.7
  times the mean magnitude) at a level where the target needs code 66 and
  clipping starts near code 47, with windows of 8,192 samples and a clip limit
  of 16. The loop climbs from code 40, and after the first window over the
  limit it must take no step up, end at code 42 to 50 with the hold set, move
  at most once and read settled on at least 80% of the edges of the last 30
  windows. A limit cycle would move the code every second window.
- on the same line, an overshoot from a manual code of 63 handed back to the
  loop, which must step down at least 10 times, end within 2 codes of the
  settled code, move at most once and read settled on at least 80% of the
  edges of the last 10 windows, without losing signal detect;
- the same line 6 dB weaker, where the hold must be released and the code
  must rise at least 10 codes.

It also requires at least one step down by the clip rule alone (a mean within
the band and too many clipped samples) and at least 5 decided windows whose
step up the hold blocked.

