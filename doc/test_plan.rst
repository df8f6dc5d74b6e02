Test plan for the units not yet built
=====================================

The gain loop, the adaptation engine, the monitor and the sequencer are not
built yet. Their rules are in the architecture notes, and the tests below are
owed by the landing that builds each unit. Every case that a review of the plan
found is named in the design review table.

Sequencer
---------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Test
     - What it must show
   * - bounded progress (proof)
     - From reset, with loss of signal and every lock indication free on every
       edge and small timer values, the sequencer reaches data mode or failure
       within the stated depth. A bounded proof states its depth.
   * - intermittent signal
     - Signal detect asserts and loss of signal returns before each step
       ends. The lane must end in failure when the acquisition timer expires,
       and raise the interrupt.
   * - late transmitter
     - The far transmitter is off at power-up, so the acquisition timer
       expires and the lane enters failure. Failure must hold while loss of
       signal lasts. When the transmitter starts, the new signal-detect
       assertion must leave failure, clear the acquisition timer and bring the
       lane to data mode without a reset.
   * - expiry against loss of signal
     - The acquisition timer expires on the edge that loss of signal asserts.
       The lane must enter failure.
   * - frozen group
     - A step whose adaptation group is frozen by software ends at once.
   * - relock and bank swap
     - A bank swap and a relock on the same word both take effect, and the
       marker latency after the relock equals N.

Gain loop and signal detect
---------------------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Test
     - What it must show
   * - one level at an inner level
     - In data mode on the flat channel, 2,000 words of level +1 arrive. The
       VGA and CTLE codes and the sub-ADC corrections must not move, loss of
       signal must not assert, and the lane must stay in data mode. A run at
       an outer level alone does not show a false relock, so the inner level
       is required.
   * - loss of signal
     - Loss of signal asserts only after the amplitude has stayed below the
       lower threshold for more than 2,048 words, and signal detect asserts
       with hysteresis.
   * - clipping after overshoot
     - The ADC clips after an AGC overshoot, and the loop recovers without a
       relock.

Adaptation
----------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Test
     - What it must show
   * - ownership
     - APB writes to a bank, a level or the target while its group runs end
       with PSLVERR and change nothing, on every group.
   * - unfreeze
     - Software writes a tap with the group frozen and unfreezes it. No
       coefficient steps on the unfreeze.
   * - held taps
     - The main cursor and the first pre-cursor tap are never adapted.
   * - bit-exact with adaptation frozen
     - The lane trace matches the model with every group frozen, and with
       each group running on its own.

Monitor
-------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Test
     - What it must show
   * - histogram under traffic
     - Every bin is read over APB while the link runs and compared with the
       model, including the samples skipped by the reads.
   * - eye margin
     - The eye-margin count is zero at zero offset on a clean channel at
       a = 0.5, and rises with the offset as the model predicts.
   * - counters
     - A read-to-clear on the edge of an increment loses nothing.
