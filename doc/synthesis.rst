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

Figures from ``make synth``. Areas are in square micrometres and include the memory macros.
Slacks are in picoseconds. The ideal-clock slack is given for reference only. In both builds
its worst path ends at the 64 write-mask pins of a register-file macro in the binner's line
cache (``u_bin.u_lines``), which one unbuffered gate drives.

.. list-table::
   :header-rows: 1

   * - Run
     - Cells
     - Registers
     - Area
     - Slack
     - Ideal-clock slack
   * - Large build (``synth-large``)
     - 509,169
     - 136,499
     - 87,856
     - 22
     - -1,965
   * - Small build (``synth-small``)
     - 478,639
     - 123,411
     - 82,126
     - 13
     - -2,028

The setup unit (``fsn_setup``) and the rasterizer (``fsn_rast``) are still placeholders with
tied-off outputs in the file lists. In both builds the units behind them (``fsn_qord``,
``fsn_zs``, ``fsn_bary``, ``fsn_cbe``, ``fsn_wout``) therefore receive constants and are mostly
or wholly removed, so the whole-build figures count the binning side in full and the render
side only in part. A unit with no cells left has a 0 in the table. The unit runs further below
give the size of each unit.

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
     - 25,996
     - 7,696
     - 4,512
     - 25,963
     - 7,626
     - 4,489
   * - ``fsn_pa``
     - 115,325
     - 29,053
     - 17,236
     - 115,689
     - 29,053
     - 17,248
   * - ``fsn_clip``
     - 141,278
     - 39,586
     - 21,518
     - 137,645
     - 39,586
     - 21,566
   * - ``fsn_bin``
     - 124,114
     - 29,259
     - 25,840
     - 125,715
     - 29,315
     - 26,093
   * - ``fsn_pbm``
     - 44,489
     - 10,553
     - 6,677
     - 43,158
     - 10,553
     - 6,698
   * - ``fsn_tsched``
     - 9,122
     - 1,724
     - 1,357
     - 9,179
     - 1,708
     - 1,366
   * - ``fsn_setup``
     - 0
     - 0
     - 0
     - 0
     - 0
     - 0
   * - ``fsn_rast``
     - 0
     - 0
     - 0
     - 0
     - 0
     - 0
   * - ``fsn_qord``
     - 25,478
     - 12,628
     - 4,263
     - 3,282
     - 1,621
     - 549
   * - ``fsn_zs``
     - 0
     - 0
     - 0
     - 0
     - 0
     - 0
   * - ``fsn_bary``
     - 0
     - 0
     - 0
     - 0
     - 0
     - 0
   * - ``fsn_cbe``
     - 4,139
     - 2,069
     - 3,627
     - 44
     - 20
     - 1,384
   * - ``fsn_wout``
     - 1,191
     - 275
     - 189
     - 1,186
     - 273
     - 189
   * - ``fsn_axi``
     - 16,273
     - 3,654
     - 2,505
     - 16,298
     - 3,654
     - 2,508
   * - ``fsn_top`` (glue)
     - 1,764
     - 2
     - 131
     - 480
     - 2
     - 35

For one run each of ``synth-large`` and ``synth-small``, the sources of ``fsn_setup`` and
``fsn_rast`` that are still being written were added to the lists with their new files. These
full-size builds give the figures below. The large one misses the clock. Its four latest paths
lie in ``fsn_setup`` (36 and 17 ps late) and ``fsn_rast`` (18 and 15 ps late). The estimate
lists only four paths, so paths of other units that are late by less than 15 ps would not show.

.. list-table::
   :header-rows: 1

   * - Full-size run
     - Cells
     - Registers
     - Area
     - Slack
   * - Large build
     - 1,947,180
     - 420,143
     - 376,820
     - -36
   * - Small build
     - 1,053,417
     - 227,738
     - 180,815
     - 18

.. list-table:: Units synthesized alone (``synth-fsn_NAME``, large configuration)
   :header-rows: 1

   * - Unit
     - Cells
     - Registers
     - Area
     - Slack
     - Ideal-clock slack
     - Latest path
   * - ``fsn_cfe``
     - 31,309
     - 8,991
     - 5,253
     - 12
     - -102
     - counter read length to counter read data
   * - ``fsn_pa``
     - 115,842
     - 29,065
     - 17,223
     - 5
     - -219
     - partial products of a binary32 multiply
   * - ``fsn_clip``
     - 140,756
     - 39,592
     - 21,471
     - 4
     - -251
     - ``delta_q`` to the partial product ``partial_low_q``
   * - ``fsn_bin``
     - 128,172
     - 30,320
     - 26,399
     - 5
     - -1,525
     - visit queue head to ``rd_data_ready_o``
   * - ``fsn_pbm``
     - 47,925
     - 11,772
     - 7,438
     - 7
     - -218
     - ``ctrl_i`` to the job queue
   * - ``fsn_tsched``
     - 31,419
     - 7,821
     - 6,212
     - 11
     - -225
     - ``pass_i`` to ``rd_req_o``
   * - ``fsn_qord``
     - 303,714
     - 84,751
     - 63,894
     - 7
     - -1,117
     - lane state ``state_q`` to the context RAM read register ``rdata_q``
   * - ``fsn_zs``
     - 118,147
     - 11,838
     - 32,779
     - 79
     - -274
     - ``zs_req_i`` to the first lane stage ``s1_q``
   * - ``fsn_bary``
     - 450,980
     - 118,532
     - 67,628
     - 7
     - -317
     - partial products of a binary32 multiply
   * - ``fsn_cbe``
     - 161,157
     - 4,981
     - 62,677
     - 41
     - -310
     - ``retire_i`` through the format conversion to the color bank registers
   * - ``fsn_wout``
     - 64,763
     - 15,448
     - 10,418
     - 67
     - -231
     - ``pass_i`` through the load engine's beat shape to ``rd_data_ready_o``
   * - ``fsn_axi``
     - 22,004
     - 4,615
     - 3,291
     - 29
     - -91
     - read hold to ``rd_req_ready_o``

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

Units that miss the clock
-------------------------

``fsn_setup`` and ``fsn_rast`` have no registers in the file lists, so ``make synth`` fails for
each of them with no timed path. Their sources that are still being written were synthesized
alone by the same script (``synth-unit``), with the unit's new files added to the list, and in
the full-size large build above.

.. list-table::
   :header-rows: 1

   * - Unit
     - Slack alone
     - Latest path alone
     - Slack in the full-size large build
   * - ``fsn_setup``
     - -45
     - ``u_plane.back1_ctx_q`` to a partial product ``part_q`` of ``fsn_setup_mul`` in
       ``u_plane.g_plane[1].g_vertex[2].u_y``
     - -36, from ``u_plane.g_plane[1].g_vertex[1].u_y.p_q`` to ``u_plane.back4_plane_y_q``
   * - ``fsn_rast``
     - 19
     - ``stage1_tri_q`` to ``stage2_depth_dy_q``
     - -18, from ``stage1_tri_q`` to ``stage2_depth_dy_q``

Every other unit meets the clock alone, and both builds of ``make synth`` meet it.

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
