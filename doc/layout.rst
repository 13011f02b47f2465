Layout
======

Fussen-TBR is laid out unit by unit. The whole builds (3.1 M cells large and 1.4 M small) are far
past the 40,000 cells up to which a block is laid out whole, so each unit is placed and routed
alone, from the same flow settings and the same constraints. Every unit is synthesized under its own top, as in
:doc:`synthesis`, and then taken through the stock OpenROAD-flow-scripts flow on ASAP7 from
floorplan to GDS. A unit that still has more than 40,000 cells is laid out at a reduced
configuration of ``fsn_cfg_t``, where one makes it smaller. The tools that run each step are listed in ``tools/README.rst``.

Running the flow
----------------

``make pnr`` lays out every unit of ``PNR_UNITS`` in ``pnr/units.mk`` one after the other and
then prints the table of results. ``make pnr-unit UNIT=fsn_pbm`` runs one unit. The run folder
is ``build/pnr/fsn_NAME``, with the flow's ``logs``, ``reports`` and ``results`` below it and
the routed netlist in ``results/asap7/fsn_NAME_unit/base/6_final.v``. The synthesized netlist
and the unit's top are kept in ``build/synth/layout_fsn_NAME`` and ``build/synth/tops``. A run
takes 3 cores (``PNR_CORES``).

Settings
--------

``pnr/config.mk`` is the one flow configuration of every unit.

.. list-table::
   :header-rows: 1

   * - Setting
     - Value
     - Reason
   * - ``CORNERS``
     - ``WC BC``
     - Slow corner (SS, 0.63 V, 100 C) and fast corner (FF, 0.77 V, 25 C). ``CORNER = WC``
       selects the slow libraries wherever the flow reads a single corner.
   * - ``WC_LIB_FILES``, ``BC_LIB_FILES``
     - the platform's RVT NLDM libraries of the corner and ``ADDITIONAL_LIBS``
     - The memory macros have one timing library, which is read at both corners.
   * - ``ADDITIONAL_LEFS``, ``ADDITIONAL_LIBS``
     - every fakeram and fakeregfile macro of ``rtl/macro``
     -
   * - ``MACRO_PLACE_HALO``
     - 2 2
     - Halo in micrometres around every macro. The macro placer keeps it on the pin side of
       a macro and leaves 0.135 um on the other sides
       (``results/asap7/fsn_NAME_unit/base/2_2_floorplan_macro.tcl``).
   * - ``GDS_ALLOW_EMPTY``
     - ``fake.*``
     - The macros have no layout of their own.
   * - ``CORE_UTILIZATION``, ``PLACE_DENSITY``
     - 45 %, 0.60
     -
   * - ``PLACE_PINS_ARGS``
     - ``-min_distance 1 -min_distance_in_tracks``
     - A unit has several thousand ports, more than its die takes at every second track.
   * - ``PRE_*_TCL`` of floorplan, macro placement and placement
     - ``pnr/data_pins.tcl``
     - Recovery and removal checks are switched off until the clock tree is built, because
       the asynchronous resets are unbuffered until the placement repair. From the clock
       tree on, every check is timed.
   * - ``POST_FINAL_REPORT_TCL``
     - ``pnr/signoff.tcl``
     - Writes ``signoff.rpt`` with the figures below.

Constraints
-----------

Every unit is constrained by ``pnr/layout.sdc``, which reads ``syn/fsn_unit.sdc``, the file of
the unit runs of synthesis. That file sets the clock of 2,222 ps (450 MHz) on ``clk_i`` and a
maximum and a minimum delay on every input and output, with the port budgets given in
:doc:`synthesis`. Minimum delays are 50 ps on inputs and 0 on outputs. ``rst_ni`` is
asynchronous and has no timing relation to the clock. After the clock tree, clocks are
propagated.

Once the clock is propagated, the registers of a unit see the latency of the clock tree, up to
about 300 ps at WC. A port delay taken from the ideal clock edge would then reach every register that
much early, and the hold repair would pad every input by the latency of the tree. The layout
constraints therefore take every input and output delay from the clock pin of one register of
the unit (``-reference_pin``, the first clock pin in name order), with the values of
``syn/fsn_unit.sdc``. While the clock is ideal this pin has no latency, and once the tree is
built its arrival follows the tree, as that of the driving and receiving registers in a whole
build does. The skew of the chosen register against the other registers of the unit enters
every port path. In primitive assembly the chosen pin sees the clock 308 ps after the edge at WC,
while the worst pair of the clock skew report is a register at 310 ps and the read clock of a
memory macro at 102 ps (``reports/asap7/fsn_pa_unit/base/6_finish.rpt``).

Pass criterion
--------------

``pnr/check.py`` reads the reports of a run and passes it only when all of the following hold:

* the flow ended without error,
* no setup or hold endpoint has a negative slack at WC or at BC,
* every signal net with two or more pins has wire,
* the router left no DRC violation, by the last count of its log, and ``5_route_drc.rpt``
  lists the same number,
* the routed netlist and the GDS were written.

A missing report, line or figure fails the run. ``signoff.rpt`` is written by the final report
step after extraction, and gives for each corner and each of setup and hold the worst slack,
the total negative slack, the count of failing endpoints and of timed endpoints. It also
counts the signal nets without wire, and the cells and the area without taps, decaps and fill.

Configurations
--------------

A unit is laid out at the largest configuration of ``fsn_pkg`` that keeps it below 40,000
cells, or at the smallest where none does, and ``pnr/units.mk`` gives the configuration of
each unit. Units below 40,000 cells in
the large build are laid out at ``FSN_CFG_LARGE``. A unit that the small build brings below
40,000 cells is laid out at ``FSN_CFG_SMALL``, and every other unit at ``FSN_CFG_REDUCED``,
which no build uses. Where a unit reads no field that the smaller configuration lowers, it is
laid out at the larger one, and it is then past 40,000 cells.

.. list-table:: ``FSN_CFG_REDUCED`` against the small build
   :header-rows: 1

   * - Field
     - ``FSN_CFG_SMALL``
     - ``FSN_CFG_REDUCED``
   * - ``tile_size``
     - 16
     - 16
   * - ``lanes``
     - 1
     - 1
   * - ``render_targets``
     - 2
     - 1
   * - ``tags``
     - 64
     - 16
   * - ``open_lists``
     - 64
     - 8
   * - ``tail_entries``
     - 1,024
     - 64
   * - ``list_reads``
     - 16
     - 4
   * - ``tiles_ahead``
     - 4
     - 2
   * - ``axi_reads``, ``axi_writes``
     - 32
     - 32

Tiles of 16 pixels are the smallest that the 8x8 blocks of hierarchical Z take, and the tile
scheduler needs two tiles ahead. Both builds and ``FSN_CFG_REDUCED`` are elaborated by
``make lint-builds``, but no test runs at ``FSN_CFG_REDUCED``. A layout at it therefore shows
that the logic of the unit can be placed, routed and timed, not that the unit works at that
size.

The fields below are those that the RTL of a unit names. The widths of the structs at its ports
follow the configuration as well.

.. list-table:: Configuration of each unit
   :header-rows: 1

   * - Unit
     - Configuration
     - Fields read in the unit's RTL
     - Reason
   * - ``fsn_cfe``
     - ``FSN_CFG_LARGE``
     - ``lanes``, ``tags``, ``render_targets``, ``tile_size``
     - Below 40,000 cells in the large build.
   * - ``fsn_pbm``
     - ``FSN_CFG_LARGE``
     - none
     - Below 40,000 cells.
   * - ``fsn_axi``
     - ``FSN_CFG_LARGE``
     - ``axi_reads``, ``axi_writes``
     - Below 40,000 cells. Both fields are the same in every configuration.
   * - ``fsn_pa``
     - ``FSN_CFG_LARGE``
     - none
     - No configuration makes it smaller, so it is laid out whole, past 40,000 cells.
   * - ``fsn_bary``
     - ``FSN_CFG_SMALL``
     - ``lanes``
     - One lane is the least, so it is laid out whole, just past 40,000 cells.
   * - ``fsn_zs``
     - ``FSN_CFG_SMALL``
     - ``lanes``, ``tags``, ``tile_size``
     - See Units with memory macros.
   * - ``fsn_tsched``
     - ``FSN_CFG_REDUCED``
     - ``list_reads``, ``tiles_ahead``, ``tile_size``
     - Past 40,000 cells in the small build, and still past at the reduced configuration.
   * - ``fsn_qord``
     - ``FSN_CFG_REDUCED``
     - ``lanes``, ``tags``, ``render_targets``, ``tile_size``
     - As above.
   * - ``fsn_wout``
     - ``FSN_CFG_REDUCED``
     - ``render_targets``, ``tile_size``
     - As above.
   * - ``fsn_bin``
     - ``FSN_CFG_REDUCED``
     - ``open_lists``, ``tail_entries``, ``tile_size``
     - As above.
   * - ``fsn_clip``, ``fsn_setup``, ``fsn_rast``, ``fsn_cbe``
     - ``FSN_CFG_REDUCED``
     - ``tile_size`` (not the clipper), ``lanes`` (the rasterizer and the colour back end),
       ``render_targets`` (the colour back end)
     - Past 40,000 cells at every configuration (Large units).

Results
-------

Each unit was laid out by ``make pnr-unit UNIT=fsn_NAME`` with the settings above, and the
figures are those that ``make pnr-table`` prints from its reports. Cells and area are those of
the final layout without taps, decaps and fill, and the synthesized count is that of the netlist
that the flow read. Areas are in square micrometres and include the memory macros. Each slack is
the worst over every timed endpoint of its corner and check, in picoseconds.

.. list-table::
   :header-rows: 1

   * - Unit
     - Configuration
     - Cells (synthesized)
     - Cells (layout)
     - Area
     - Setup WC
     - Hold WC
     - Setup BC
     - Hold BC
     - DRC
     - Result
   * - ``fsn_cfe``
     - ``FSN_CFG_LARGE``
     - 34,389
     - 43,851
     - 6,350
     - 112.5
     - 42.5
     - 399.7
     - 34.4
     - 0
     - pass
   * - ``fsn_pbm``
     - ``FSN_CFG_LARGE``
     - 35,807
     - 44,050
     - 9,201
     - 176.5
     - 34.1
     - 391.5
     - 29.1
     - 0
     - pass
   * - ``fsn_zs``
     - ``FSN_CFG_REDUCED``
     - 39,887
     - 48,756
     - 11,562
     - 133.8
     - 53.0
     - 424.8
     - 33.5
     - 0
     - pass
   * - ``fsn_pa``
     - ``FSN_CFG_LARGE``
     - 53,044
     - 56,287
     - 9,748
     - 58.7
     - 48.5
     - 460.6
     - 18.7
     - 0
     - pass
   * - ``fsn_axi``
     - ``FSN_CFG_LARGE``
     - 31,766
     - 35,569
     - 5,085
     - 175.0
     - 50.4
     - 330.9
     - 31.2
     - 0
     - pass
   * - ``fsn_bary``
     - ``FSN_CFG_SMALL``
     - 41,106
     - 44,038
     - 8,105
     - 383.8
     - 30.8
     - 762.8
     - 18.4
     - 0
     - pass
   * - ``fsn_tsched``
     - ``FSN_CFG_REDUCED``
     - 52,540
     - 65,677
     - 15,181
     - 128.4
     - 20.5
     - 428.6
     - 20.9
     - 0
     - pass
   * - ``fsn_qord``
     - ``FSN_CFG_REDUCED``
     - 58,758
     - 67,627
     - 10,786
     - 157.4
     - 47.4
     - 371.0
     - 19.9
     - 0
     - pass
   * - ``fsn_wout``
     - ``FSN_CFG_REDUCED``
     - 77,525
     - 85,190
     - 12,621
     - 80.5
     - 44.5
     - 404.8
     - 16.5
     - 0
     - pass
   * - ``fsn_bin``
     - ``FSN_CFG_REDUCED``
     - 93,178
     - 105,601
     - 20,454
     - 27.1
     - 15.8
     - 308.2
     - 23.4
     - 0
     - pass

Every unit of the table routed with no DRC violation and no unrouted net, and met setup and hold
at both corners. The clipper, setup, the rasterizer and the colour back end are given under
Large units. The rows of the buffer manager and the depth unit come from runs of the same
command on a tree with the same RTL of those units.

Six units of the table stay past 40,000 cells at their configuration. Primitive assembly and the
barycentric unit read no field that a smaller configuration lowers. The tile scheduler, quad
ordering, write-out and the binner are past 40,000 cells at ``FSN_CFG_REDUCED`` as well, and
were laid out there. Of these units the binner is the largest, with 93,178 cells.

Before the port delays were taken from a register clock pin, the hold repair padded the inputs
of the front end and primitive assembly by the latency of the tree. Primitive assembly then had
60,880 cells and missed setup at WC by 5.8 ps on paths from ``vertex_i`` to ``stage_q``, behind
eight hold buffers, and the front end had 47,101 cells. The tile scheduler, laid out while its
128-word memories still took ``fakeregfile_128x64``, had 1,468 DRC violations after six rounds of
the detailed route, 1,219 of them M4 spacing, and the run was stopped there. With the same
memories in two banks of ``fakeregfile_64x64`` it routed clean.

Units with memory macros
------------------------

The buffer manager and the depth unit end the detailed route with violations at the pins of their
``fakeregfile_128x64`` macros, and the cause lies in the abstract of that macro. Its signal pins
are squares of 24 nm on M4 at the edge of the macro, and its M4 power straps, 96 nm wide, begin
24 nm inside that edge and repeat every 384 nm. M4 needs 72 nm between a wire wider than 24 nm
and any other shape, at any parallel run length. 131 of the 210 signal pins of
``fakeregfile_128x64`` lie closer than 72 nm to one of its straps, so a wire or via that lands
on such a pin breaks the spacing to the strap. In ``fakeregfile_64x64`` and
``fakeregfile_32x46`` the straps begin 96 nm inside the edge and every pin is 72 nm or more from
them, and primitive assembly, with eight ``fakeregfile_64x64`` macros, routes clean. Every
fakeram macro of ``rtl/macro`` has pins closer than 72 nm to its straps as well (between 19 and
327 of them), so a unit that uses one of them is expected to fail the route in the same way.

.. list-table::
   :header-rows: 1

   * - Unit
     - DRC
     - At a pin closer than 72 nm to a strap
     - At other pins or between pins
     - Elsewhere
   * - ``fsn_pbm``
     - 435
     - 406
     - 27
     - 2
   * - ``fsn_zs``
     - 2,129
     - 1,818
     - 285
     - 26

The markers of ``5_route_drc.rpt`` were mapped into the frame of the macro that they lie on, and
counted as at a pin when they lie within 30 nm of its centre line. Every marker at a pin lies
at a ``fakeregfile_128x64``. The orientation and halo of the macro, the routing layers and the
power grid around it leave the distance between a pin and a strap of the same macro unchanged,
so they were not tried. Three changes were tried before the cause was found, and none closed
the route:

* moving each macro by less than a pitch so that its pins sit on the M5 tracks, which gave
  ``fsn_pbm`` 1,049 violations after five rounds, most of them between the wires and the macro
  obstructions, against 386 after four rounds without the move, when it was stopped,
* letting the detailed route leave the tracks, which left 392 violations on ``fsn_pbm`` and one
  net unrouted,
* keeping the vias inside the M4 pins, which still left more than 1,600 violations on
  ``fsn_zs`` after six rounds, when it was stopped.

The fix lies in the choice of macros. In a run on a copy of the RTL in which
``macro_count`` of ``rtl/common/fsn_ram_pkg.sv`` offers only the first two register file macros,
so that a memory of 128 words takes two banks of ``fakeregfile_64x64``, ``fsn_pbm`` was laid out
with no DRC violation and no failing endpoint at WC or BC. It had 35,807 cells after synthesis,
44,050 cells and 9,201 square micrometres after layout, and 176.5 ps of setup slack and 34.1 ps
of hold slack at WC. ``fsn_zs`` at ``FSN_CFG_SMALL`` took 28 ``fakeregfile_64x64`` macros in
that copy and was laid out clean as well, with no failing endpoint at WC or BC, 91.1 ps of setup
slack and 53.9 ps of hold slack at WC, 49,125 cells and 12,265 square micrometres, but its
synthesis had 40,031 cells, just past the limit of 40,000. Both runs used the layout constraints
above. The RTL still offers ``fakeregfile_128x64``, because the change moves the macros of every
memory of 128 words in both builds.

The depth unit also overflows the global route in places
(``reports/asap7/fsn_zs_unit/base/congestion.rpt``), and its route ends with one net unrouted,
which stops the flow before the final report. Without a clean route the flow does not extract
parasitics, so these units have no timing of the final layout. Their timing after global
route, with the wires estimated, is given by
``reports/asap7/fsn_NAME_unit/base/5_global_route.rpt``: ``fsn_pbm`` had no setup violation
there, with 247.65 ps of setup slack at worst, and ``fsn_zs`` had no setup violation and one
hold violation. The depth unit was laid out under ``syn/fsn_unit.sdc`` alone, before the port
delays were taken from a register clock pin, and the buffer manager under both. The first run
of the buffer manager ended with 407 violations, 353 of them at the pins closer than 72 nm to a strap.
