nrx_demap
=========

The demapper turns a word of decided symbols into the PCS word. It undoes the
optional 1/(1+D) mod 4 precoding, maps each symbol to its Gray bit pair,
carries the reliability flags, and places the slip indication on the right
word through a fixed delay line. Decisions come from ``nrx_mlse`` in LR and
``nrx_dfe_la`` in LL. The precoding, Gray and flag rules are those of the
architecture notes (Datapath arithmetic).

Ports
-----

===========  ===  =====================  ===========================================================
Port         Dir  Type                   Description
===========  ===  =====================  ===========================================================
``clk_i``    in   logic                  word clock
``rst_ni``   in   logic                  datapath reset, active low
``dec_i``    in   ``dec_word_t``         decisions and flags, registered at edge N
``wrap_i``   in   ``nrx_wrap_t``         wrap event, registered with the code at edge C
``ctrl_i``   in   ``nrx_demap_ctrl_t``   ``precode_en`` and ``data_mode``, sampled at edge N+1
``pcs_o``    out  ``pcs_word_t``         PCS word, registered at edge N+1
===========  ===  =====================  ===========================================================

Operation
---------

With ``precode_en`` set the Gray value of slot k is ``(d(k) + d(k-1)) mod 4``
and its flag the OR of the flags of slots k and k-1. For slot 0 the symbol and
flag of slot -1 are those of slot P-1 of the last valid decision word since
the datapath reset, 0 if none. They update on every valid decision word,
whatever ``precode_en`` and data mode hold, and an invalid word leaves them.
With ``precode_en`` clear the Gray value is the decision and the flag passes
unchanged. Gray values 0 to 3 go to ``data[2m+1:2m]`` as 00, 01, 11 and 10.
``pcs_o.valid`` is set only for a valid decision word in data mode, and the
data and flags of an invalid word are undefined. A change of either field
applies from one whole PCS word on.

Slip
----

The wrap event registered at edge C runs down a delay line of
``nrx_slip_delay(CFG)`` = 1 + D + N edges, D being ``afe_delay``. The PCS word
registered at C + 1 + D + N carries ``slip`` and ``slip_repeat`` equal to the
wrap direction (1 for a carry, a repeated symbol, 0 for a borrow, a dropped
one), which is the word whose slot 0 is the first symbol sampled with the new
code. Every wrap appears on exactly one PCS word, whatever the spacing of
wraps. ``slip`` and ``slip_repeat`` are defined on every word, invalid ones
included, and ``slip_repeat`` is 0 whenever ``slip`` is 0.

=================  ===  ==  =============
Configuration      D    N   Delay (edges)
=================  ===  ==  =============
``NRX_CFG_LR``     3    15  19
``NRX_CFG_LL``     3    7   11
``NRX_CFG_LR_P8``  1    15  17
``NRX_CFG_LL_P8``  0    7   8
``NRX_CFG_LL_P4``  2    7   10
=================  ===  ==  =============

``rst_ni`` clears ``pcs_o.valid``, ``slip``, ``slip_repeat``, the delay line
and the carried symbol and flag. A wrap registered before or during the
datapath reset never reaches a PCS word, and no valid word is affected,
because the clock recovery is held in the same reset. ``pcs_o.data`` and
``flag`` are not reset. The fields are in the register map (Block demap).

Results
-------

``make test TESTS=demap_unit`` runs both builds and checks the Gray map, the
precoding inverse with its carried symbol and flag, data mode and the slip
delay at every front-end delay from 0 to 3.
