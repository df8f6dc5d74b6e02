nrx_levels
==========

The levels unit holds the four level estimates L(0..3) and the target register
A (a = A/128), and builds from them the tables that the look-ahead DFE, the
MLSE, the clock recovery and the monitor use. The tables leave on ``table_o``
as one ``nrx_level_table_t``, and the whole struct changes at one edge. The
levels reset to the design spacing D = ``NRX_SPACING`` = 24 y LSB.

Ports
-----

============  ===  ===============================================================
Port          Dir  Description
============  ===  ===============================================================
``clk_i``     in   word clock
``rst_ni``    in   asynchronous reset
``apb_i``     in   level and target writes from the registers
``adapt_i``   in   level and target writes from the engine
``preset_i``  in   the sequencer's preset load (``nrx_preset_cmd_t``)
``table_o``   out  levels, target and tables (``nrx_level_table_t``)
``stat_o``    out  registers and thresholds (``nrx_levels_stat_t``)
============  ===  ===============================================================

Tables
------

L is 8 bits signed and A 9 bits signed, so a covers -2 to 255/128, ``aL(h)``
lies in -255 to 256 and every threshold or reference within 384 in magnitude.
All values are exact.

==========================  ================================  =====
Value                       Formula                           Width
==========================  ================================  =====
``aL(h)``, h = 0 to 3       ``(A * L(h) + 64) >>> 7``         10
``threshold[m]``, m = 0..2  ``(L(m) + L(m+1)) >>> 1``         8
``spec_threshold[h][m]``    ``threshold[m] + aL(h)``          10
``reference[i][j]``         ``L(j) + aL(i)``                  10
==========================  ================================  =====

``table_o.level`` and ``table_o.target`` carry the L and A the table was built
from, and all of it comes from one snapshot.

Writes and timing
-----------------

The strobes ``level_write[i]`` and ``target_write`` of either source act at the
next edge S, with ``level_value[i]`` or ``target_value``. Each level has its
own value, so the engine can move both outer levels at one edge and keep
their span exact in every table. The register block sends one value to all
four. An APB write completing
at W gives S = W+1. L or A is registered at S, the snapshot, the products and
the thresholds at S+1, and the whole table appears on ``table_o`` at S+2, so
``table_o`` after edge E is always the table of the registers after E-2, one
table an edge. When both sources write the same field at one edge the engine's
value is taken, and writes to different fields both take effect. A preset
load at S sets the four levels to the grid levels -36, -12, 12 and 36 and A to
the preset's target, over both sources, so every preset of the scan is scored
on the design spacing.
``stat_o.level`` and ``stat_o.target`` show the registers after S, and
``stat_o.threshold`` the table after S+2.

``rst_ni`` alone resets the unit, to L = -36, -12, 12, 36 and A = -5, the
target of preset 0, which give thresholds -24, 0, 24 and the speculative
thresholds and references formed from them as in operation. The datapath
reset keeps it. The fields are in the register map (Block levels).

Results
-------

``make test TESTS=levels_unit`` writes random levels and targets from both
sources, each level with its own value, often on consecutive edges and on one field at one edge, with the
extreme products (+256 and -255) and a port reset in mid-run. On every cycle it
compares all 31 table values, the copies of L and A and the status with the
formulas applied to its own model of the registers two edges earlier, so a
table that mixes two snapshots or switches on another edge fails.
