nrx_levels
==========

The levels unit holds the four level estimates L(0..3) and the target
register A (a = A/128), and builds from them the tables that the look-ahead
DFE, the MLSE and the clock recovery use. The tables leave on ``table_o`` as
one ``nrx_level_table_t``, and the whole struct changes at one edge.

Table formulas
--------------

All values are two's complement and exact in their widths. L is 8 bits
signed and A is 9 bits signed, so a covers -2 to 255/128. ``aL(h)`` lies in
-255 to 256, and a threshold or reference stays within 384 in magnitude.

.. list-table::
   :header-rows: 1

   * - Value
     - Formula
     - Width
   * - ``aL(h)``, h = 0 to 3
     - ``(A * L(h) + 64) >>> 7``
     - 10 (internal)
   * - ``threshold[m]``, m = 0 to 2
     - ``(L(m) + L(m+1)) >>> 1``
     - 8
   * - ``spec_threshold[h][m]``
     - ``threshold[m] + aL(h)``
     - 10
   * - ``reference[i][j]``
     - ``L(j) + aL(i)``
     - 10

``table_o.level`` and ``table_o.target`` carry the L and A from which the
table was built. These 31 derived values and the copies of L and A always come
from one snapshot of the registers.

Writes and timing
-----------------

A write request (``nrx_levels_ctrl_t``) arrives from the registers on
``apb_i`` and from the adaptation engine on ``adapt_i``. The strobes
``level_write[i]`` and ``target_write`` act at the next edge S. Every level
whose strobe is set takes ``level_value``. The registers register their
strobes, so for an APB write completing at edge W, S = W+1.

.. list-table::
   :header-rows: 1

   * - Edge
     - Registered
   * - S
     - L(i) or A
   * - S+1
     - snapshot of L and A, the products ``aL(h)`` and the thresholds
   * - S+2
     - the whole table on ``table_o``

The pipeline runs every cycle, so ``table_o`` after edge E is always the table
of the registers as they stood after edge E-2. Writes on consecutive edges give
one table per edge, each from its own snapshot. There is no multiplier per
slot, and the four products are formed once per snapshot.

When both sources write the same level or the target at one edge, the
adaptation value is taken. Writes to different fields at one edge both take
effect. The register block refuses APB writes to a group that the adaptation
engine owns, so this case only arises when ownership changes.

Status
------

``stat_o.level`` and ``stat_o.target`` show the registers (after S), and
``stat_o.threshold`` shows ``table_o.threshold`` (after S+2).

Reset
-----

``rst_ni`` alone resets the unit, and a datapath reset keeps it. The reset
values and the table they give are below.

.. list-table::
   :header-rows: 1

   * - Value
     - Reset
   * - L(0..3)
     - -96, -32, 32, 96
   * - A
     - 0
   * - ``threshold[0..2]``
     - -64, 0, 64
   * - ``spec_threshold[h][m]``
     - ``threshold[m]``
   * - ``reference[i][j]``
     - L(j)

Ports
-----

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Description
   * - ``clk_i``
     - in
     - word clock
   * - ``rst_ni``
     - in
     - asynchronous reset
   * - ``apb_i``
     - in
     - level and target writes from the registers
   * - ``adapt_i``
     - in
     - level and target writes from the adaptation engine
   * - ``table_o``
     - out
     - levels, target and tables (``nrx_level_table_t``)
   * - ``stat_o``
     - out
     - registers and thresholds (``nrx_levels_stat_t``)

Registers
---------

The register block builds these fields on ``nrx_levels_ctrl_t`` and
``nrx_levels_stat_t``.

.. list-table::
   :header-rows: 1

   * - Field
     - Access
     - Description
   * - ``LEVEL[i].VALUE``, i = 0 to 3
     - RW
     - a write strobes ``level_write[i]`` with ``level_value``, and ends with
       PSLVERR while ``levels_owned_i`` is high; a read returns
       ``stat.level[i]``
   * - ``TARGET.VALUE``
     - RW
     - a write strobes ``target_write`` with ``target_value``, and ends with
       PSLVERR while ``target_owned_i`` is high; a read returns
       ``stat.target``
   * - ``THRESHOLD[m].VALUE``, m = 0 to 2
     - R
     - ``stat.threshold[m]``

Verification
------------

The unit testbench (``make test``, test ``levels_unit``) writes random levels
and targets from both sources, often on consecutive edges and on the same
field at one edge, and includes the extreme products (a.L(h) of +256 and
-255). On every cycle it compares all 31 table values, the copies of L and A
and the status with the formulas above, applied to its own model of the
registers two edges earlier, so a table that mixes two snapshots or switches
on another edge fails. A port reset in mid-run is included.
