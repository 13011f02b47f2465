Synthesis
=========

Fussen-TBR is synthesized for one clock of 450 MHz (2,222 ps) at the slow corner of ASAP7, with
the regular-threshold standard cells (SS, NLDM) and the memory macros of the PDK. The
constraints are in ``syn/fsn.sdc``: the clock on ``clk_i``, 660 ps of input and output delay on
every other port, a BUFx2 driver on the inputs and a load of 2 fF on the outputs. The tool, its
script and its options are described in ``tools/README.rst``.

``make synth`` synthesizes the large and the small build (the tops ``fsn_top_large`` and
``fsn_top_small`` of ``rtl/fsn_large.f`` and ``rtl/fsn_small.f``) and then every unit alone, each
unit from the large build under the same constraints. A unit takes the build's struct types as
type parameters, so it is synthesized under a top that ``syn/unit_top.py`` writes into the build
folder, with the unit's ports and the build's configuration and no logic of its own. ``make synth-unit UNIT=fsn_tsched`` runs a single unit. Netlists and reports are
written to ``build/synth/NAME``, and the target ends with one table of all runs. These runs are
not part of CI.

Pass criterion
--------------

A run passes only when the setup slack is zero or more. The slack is timed over the whole
design with an estimate of the buffers, wire loads and clock tree that layout will add. A run
that has no such figure, as for a unit without any register, fails. The slack under ideal
clocks with unbuffered nets is also written to ``summary.txt`` (``ideal_slack``), but it does
not decide, because the wide enable and mask nets of the RAMs and pipelines are left to layout
for buffering. Hold is not timed before layout.

The synthesis tool builds every path only as fast as the clock needs and spends the rest of
the time on area. A slack of a few picoseconds is therefore the normal result and is no
measure of margin.

The whole builds keep each unit as a module of its own, so that the cells, registers and area
of every unit can be read from the same netlist. The unit runs time the unit's ports against
the 660 ps budgets, which leave 902 ps for a path from an input to an output. In the whole
build most such paths start and end at registers of the neighbouring units.

Results
-------

Figures from ``make synth-large`` and ``make synth-small``, run on the design with the clipper,
partial renders, spill, reload and load, before the two later changes listed at the end of this
section. Areas are in square micrometres and include the memory macros. Slacks are in
picoseconds, by the layout estimate that decides a run.

.. list-table::
   :header-rows: 1

   * - Run
     - Cells
     - Registers
     - Area
     - Slack
     - Latest path
   * - Large build (``synth-large``)
     - 2,196,136
     - 455,729
     - 412,361
     - -123
     - ``u_tsched.u_block_beats.hold_q`` to ``u_tsched.vmin_q``
   * - Small build (``synth-small``)
     - 1,212,667
     - 259,116
     - 206,237
     - -191
     - ``u_tsched.vmin_q`` to ``u_tsched.vmin_q``

.. list-table:: Units in the whole builds (``synth-large``, ``synth-small``)
   :header-rows: 1

   * - Unit
     - Cells, large
     - Registers, large
     - Area, large
     - Cells, small
     - Registers, small
     - Area, small
   * - ``fsn_cfe``
     - 30,634
     - 8,148
     - 5,079
     - 29,845
     - 7,874
     - 4,941
   * - ``fsn_pa``
     - 115,202
     - 29,070
     - 17,248
     - 115,753
     - 29,073
     - 17,285
   * - ``fsn_clip``
     - 192,038
     - 51,255
     - 29,693
     - 198,038
     - 51,259
     - 29,900
   * - ``fsn_bin``
     - 148,217
     - 35,202
     - 30,702
     - 146,992
     - 35,258
     - 30,841
   * - ``fsn_pbm``
     - 46,805
     - 11,376
     - 7,287
     - 45,775
     - 11,376
     - 7,320
   * - ``fsn_axi``
     - 22,648
     - 4,573
     - 3,433
     - 22,396
     - 4,572
     - 3,403
   * - ``fsn_tsched``
     - 40,271
     - 9,915
     - 9,596
     - 40,085
     - 9,843
     - 9,577
   * - ``fsn_setup``
     - 249,845
     - 31,393
     - 37,723
     - 246,173
     - 31,349
     - 37,205
   * - ``fsn_rast``
     - 244,150
     - 40,808
     - 33,616
     - 103,189
     - 19,556
     - 14,636
   * - ``fsn_zs``
     - 120,133
     - 11,598
     - 32,932
     - 31,025
     - 3,382
     - 8,384
   * - ``fsn_qord``
     - 315,782
     - 84,657
     - 64,736
     - 64,685
     - 17,226
     - 12,216
   * - ``fsn_bary``
     - 445,570
     - 117,304
     - 67,192
     - 111,790
     - 29,394
     - 16,817
   * - ``fsn_cbe``
     - 158,218
     - 4,980
     - 62,588
     - 17,700
     - 694
     - 7,678
   * - ``fsn_wout``
     - 66,385
     - 15,448
     - 10,518
     - 39,077
     - 8,258
     - 6,025

The ten largest register groups of the large build, counted from its netlist by register name,
were these. All but the write-out store were the flop rings of ``fsn_fifo``.

.. list-table::
   :header-rows: 1

   * - Registers
     - Unit
     - Group
   * - 31,744
     - ``fsn_bary``
     - numerator FIFO of each lane (``u_numerator_fifo``)
   * - 31,744
     - ``fsn_bary``
     - result FIFO of each lane (``u_result_fifo``)
   * - 19,773
     - ``fsn_pa``
     - triangle queue (``u_queue``)
   * - 19,716
     - ``fsn_bary``
     - payload FIFO of each lane (``u_payload_fifo``)
   * - 12,636
     - ``fsn_qord``
     - retiring FIFO of each lane (``u_retiring``)
   * - 12,150
     - ``fsn_clip``
     - output queue (``u_queue``)
   * - 10,640
     - ``fsn_qord``
     - pending FIFO of each lane (``u_pending``)
   * - 9,704
     - ``fsn_qord``
     - read FIFO of each lane (``u_read``)
   * - 8,192
     - ``fsn_wout``
     - quad-row sample store (``samples_q``)
   * - 7,296
     - ``fsn_qord``
     - quad context of each lane (``u_context``)

Two changes followed these runs, and the whole builds have not been synthesized again since:

* ``fsn_fifo`` now keeps a ring of more than 4,096 bits in ``fsn_ram_1r1w``, which maps it to
  the PDK's register-file macros, so eight of the ten groups above left the flops. For
  ``fsn_bary`` alone, ``make synth-fsn_bary`` went from 445,898 cells and 117,756 registers
  (slack 4) to 163,821 cells and 36,828 registers (slack 5).
* The two worst paths were shortened in the RTL (below). ``make synth-fsn_tsched`` still misses
  by 195 ps, on paths that start at its input ports with their 660 ps budget, and
  ``make synth-fsn_rast`` missed by 14 ps in the large build (a three-input 68-bit add of the
  lane) and met the clock with 56 ps in the small one.
* Hierarchical Z was added to the rasterizer and the depth unit. ``make synth-unit
  UNIT=fsn_rast`` (large build) then met the clock with 7 ps, at 331,333 cells, 57,472
  registers and an area of 47,497. Its worst paths are the beat output and the same lane add
  (9 ps). A first run, with tightenings taken from the port straight into the bound update and
  the event counts left combinational, missed by 548 ps on the tightening path (ideal clocks)
  and by 107 ps on the event port, so both are now registered. The small build and the depth
  unit were not synthesized again.

Timing changes in the RTL
-------------------------

These paths missed the clock and were shortened in the RTL. Each unit's own tests pass after the
change.

.. list-table::
   :header-rows: 1

   * - Module
     - Path
     - Change
   * - ``fsn_f32_mul``
     - 24x12-bit partial products, 183 ps late in ``fsn_bary``, where the wires of a large die
       are counted
     - Three 24x8-bit partial products, added in the following stage. The latency is
       unchanged.
   * - ``fsn_bin_walk``
     - 56-bit edge step from ``step_x_q`` to ``edge_q``, 103 ps late
     - Carry-select sum of two 28-bit halves. The walk still steps one tile per cycle.
   * - ``fsn_bin_setup``
     - sum of the partial products (``product_q3`` to ``first_sum_q4``), 0.4 ps late in the
       large build
     - Carry-select sum of two halves above the low bits.
   * - ``fsn_wout``
     - ``pass_i`` through the pitch product and the 4 KB split to ``wr_req_o`` and
       ``wr_data_o``, 114 ps late
     - The row geometry is registered, and a burst is offered from the second cycle of
       ``WOUT_REQUEST``. This costs one cycle per burst.
   * - ``fsn_tsched``
     - lowest and highest vertex index of a block beat (``hold_q`` to ``vmin_q``), a chain of
       12 compare-and-select steps, 123 ps late in the large build
     - ``fsn_tsched_span`` compares every pair at once and selects directly. The cycle timing
       is unchanged.
   * - ``fsn_rast``
     - depth steps (``stage1_tri_q`` to ``stage2_depth_dy_q``), a 66-bit product in one
       stage, 211 ps late in the small build
     - Three times each coefficient is registered a stage earlier, so each step is one add.

Units that miss the clock
-------------------------

Neither whole build meets the clock in the runs above (-123 ps large, -191 ps small), on the
list reader path that has since been shortened. The whole builds must be synthesized again to
confirm it. Of the units synthesized alone after the changes, ``fsn_tsched`` misses by 195 ps
from its input ports. ``fsn_rast`` met the clock by 7 ps in its last run, a margin within the
spread of the estimate, since its lane add missed by 14 ps in the run before.

Timing exceptions
-----------------

.. list-table::
   :header-rows: 1

   * - Exception
     - Reason
   * - ``set_false_path -from [get_ports rst_ni]``
     - ``rst_ni`` is asserted asynchronously and reaches only the reset synchronizer, so the
       port has no timing relation to ``clk_i``. The release from the synchronizer is still
       timed by the recovery and removal checks.

No other exception is set, and the clock is never relaxed to meet a path.
