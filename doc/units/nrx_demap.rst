nrx_demap
=========

The demapper turns a word of decided symbols into the PCS word. It undoes the
optional 1/(1+D) mod 4 precoding, maps each symbol to its Gray bit pair, carries
the reliability flags, and places the slip indication on the right word
through a fixed delay line. Decisions come from ``nrx_mlse`` in LR and from
``nrx_dfe_la`` in LL. The precoding, Gray and flag rules are those of the
architecture notes (Datapath arithmetic, Demap). This page adds what a
bit-accurate model needs beyond them.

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
     - datapath reset, active low
   * - ``dec_i``
     - in
     - ``dec_word_t``
     - decisions and flags, registered at edge N
   * - ``wrap_i``
     - in
     - ``nrx_wrap_t``
     - wrap event, registered with the interpolator code at edge C
   * - ``ctrl_i``
     - in
     - ``nrx_demap_ctrl_t``
     - precoding enable and manual data mode
   * - ``pcs_o``
     - out
     - ``pcs_word_t``
     - PCS word, registered at edge N+1

Operation
---------

The decisions arrive at edge N (15 in LR, 7 in LL) and the PCS word registers
one edge later, at edge N+1 (16 in LR, 8 in LL). The whole unit is one stage.

With ``precode_en`` set, the Gray value of slot k is
``(d(k) + d(k-1)) mod 4`` and its flag is the OR of the input flags of slots k
and k-1. For slot 0, d(-1) and the flag of slot -1 are the symbol and flag of
slot P-1 of the last valid decision word since the datapath reset, and 0 for
both if there was none. These carried values update on every valid decision
word, whether precoding is enabled or not and whether or not the block is in
data mode, so enabling precoding in mid-stream uses the true previous symbol.
A decision word whose valid bit is low leaves them unchanged. With
``precode_en`` clear the Gray value is the decision and the flag passes
unchanged.

The Gray value of slot m is placed in ``data[2m+1:2m]`` as 00, 01, 11 and 10
for the values 0 to 3, and the slot's flag in ``flag[m]``.

``pcs_o.valid`` is set only for a valid decision word in data mode. The data
and flag fields of a word whose valid bit is low are not defined, and a model
must not compare them.

Control timing
--------------

``precode_en`` and ``data_mode`` are sampled at edge N+1, the edge that
registers the PCS word, so a word uses the values held after its edge N. A
change of either field therefore applies from one whole PCS word on.

Slip
----

The wrap event registered at edge C runs down a delay line of
``nrx_slip_delay(CFG)`` = 1 + D + N edges, where D is ``afe_delay``. The PCS
word registered at edge C + 1 + D + N carries ``slip`` set and ``slip_repeat``
equal to the wrap direction (1 for a carry, where one symbol was sampled twice,
0 for a borrow, where one was dropped). That is the word whose slot 0 is the
first symbol sampled with the new code.

.. list-table::
   :header-rows: 1

   * - Configuration
     - D
     - N
     - Delay (edges)
   * - ``NRX_CFG_LR``
     - 3
     - 15
     - 19
   * - ``NRX_CFG_LL``
     - 3
     - 7
     - 11
   * - ``NRX_CFG_LR_P8``
     - 1
     - 15
     - 17
   * - ``NRX_CFG_LL_P8``
     - 0
     - 7
     - 8
   * - ``NRX_CFG_LL_P4``
     - 2
     - 7
     - 10

The delay line holds 1 + D + N - 1 stages in front of the PCS register, so
every wrap appears on exactly one PCS word, whatever the spacing of wraps.
``slip`` and ``slip_repeat`` are defined on every word, including words whose
valid bit is low, and ``slip_repeat`` is 0 whenever ``slip`` is 0. The slip
event counter counts only slips on valid words.

The delay line is control state and is cleared by the datapath reset. A wrap
registered before the datapath reset asserts, or while it is asserted, never
reaches the PCS word. The clock recovery is held in the same reset and the
pipeline refills afterwards, so no valid PCS word is affected.

Reset
-----

``rst_ni`` is the datapath reset.

.. list-table::
   :header-rows: 1

   * - Register
     - Reset value
   * - ``pcs_o.valid``
     - 0
   * - ``pcs_o.slip``, ``pcs_o.slip_repeat``
     - 0
   * - slip delay line
     - all stages clear
   * - carried symbol
     - 0
   * - carried flag
     - 0

``pcs_o.data`` and ``pcs_o.flag`` are datapath registers and are not reset.

Registers
---------

.. list-table::
   :header-rows: 1

   * - Field (``nrx_demap_ctrl_t``)
     - Width
     - Reset
     - Access
     - Description
   * - ``precode_en``
     - 1
     - 0
     - read-write
     - undo 1/(1+D) mod 4 precoding
   * - ``data_mode``
     - 1
     - 0
     - read-write
     - manual data mode, which lets valid words reach the PCS
