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
step after extraction, and gives for each corner and each of setup and hold the worst negative
slack, the total negative slack, the count of failing endpoints and of timed endpoints. It also
counts the signal nets without wire, and the cells and the area without taps, decaps and fill.

Configurations
--------------

Every unit below 40,000 cells in the large build is laid out at ``FSN_CFG_LARGE``. The depth
unit is laid out at ``FSN_CFG_SMALL`` (one lane, tiles of 16 pixels, 64 tags), where it is below
40,000 cells. Primitive assembly reads no field of ``fsn_cfg_t``, so no configuration makes it
smaller, and it is laid out whole. ``pnr/units.mk`` gives the configuration of each unit.

Results
-------

Each unit was laid out by ``make pnr-unit UNIT=fsn_NAME`` with the settings above, and the
table was printed by ``make pnr-table``. Cells and area are those of the final layout without
taps, decaps and fill, and the synthesized count is that of the netlist that the flow read.
Areas are in square micrometres and include the memory macros, slacks in picoseconds. WNS and
TNS are 0 where no endpoint fails.

.. list-table::
   :header-rows: 1

   * - Unit
     - Configuration
     - Cells (synthesized)
     - Cells (layout)
     - Area
     - Setup WC (WNS / TNS)
     - Hold WC (WNS / TNS)
     - Setup BC (WNS / TNS)
     - Hold BC (WNS / TNS)
     - DRC
     - Result
   * - ``fsn_cfe``
     - ``FSN_CFG_LARGE``
     - 34,200
     - 43,571
     - 6,326
     - 0 / 0
     - 0 / 0
     - 0 / 0
     - 0 / 0
     - 0
     - pass
   * - ``fsn_pbm``
     - ``FSN_CFG_LARGE``
     - 35,959
     - not counted
     -
     - not extracted
     -
     -
     -
     - 435
     - fail (DRC)
   * - ``fsn_zs``
     - ``FSN_CFG_SMALL``
     - 38,826
     - not reached
     -
     - not reached
     -
     -
     -
     - 2,129
     - fail (DRC, one net unrouted)
   * - ``fsn_pa``
     - ``FSN_CFG_LARGE``
     - 52,696
     - 56,382
     - 9,750
     - 0 / 0
     - 0 / 0
     - 0 / 0
     - 0 / 0
     - 0
     - pass
   * - ``fsn_axi``
     - ``FSN_CFG_LARGE``
     - 23,637
     - not reached
     -
     - not reached
     -
     -
     -
     -
     - fail (synthesis misses the clock by 394 ps)

The front end passes with 100.1 ps of setup slack and 39.6 ps of hold slack left at WC, and
392.7 ps and 34.5 ps at BC, with every one of its 14,350 endpoints timed at both corners.
Primitive assembly passes with 86.2 ps and 37.6 ps at WC, and 478.0 ps and 19.9 ps at BC, over
10,863 endpoints, and routes clean with its eight memory macros.

Before the port delays were taken from a register clock pin, the hold repair padded the inputs
of both units by the latency of the tree. Primitive assembly then had 60,880 cells and missed
setup at WC by 5.8 ps on paths from ``vertex_i`` to ``stage_q``, behind eight hold buffers, and
the front end had 47,101 cells.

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

Units not laid out
------------------

The rasterizer has 119,752 cells even at ``FSN_CFG_SMALL`` and missed the clock by 18 ps in that
synthesis, and no smaller configuration is defined. The AXI master reads only the request counts
of ``fsn_cfg_t``, which are the same in both builds, and is listed in ``pnr/units.mk`` at
``FSN_CFG_LARGE``. Its synthesis for the layout had 23,637 cells and missed the clock by 394 ps
on a path from ``wr_req_i`` to ``wr_req_ready_o``, and ``make pnr-unit UNIT=fsn_axi`` stops
there, before the layout. Setup, the clipper, the binner, the tile scheduler, quad ordering, the
barycentric unit, the colour back end and write-out were not laid out. Setup has 234,125 cells
in the large build and reads only the tile size of the configuration, and it was not synthesized
at ``FSN_CFG_SMALL``. The binner and write-out miss the clock already in synthesis under the unit
budgets (:doc:`synthesis`).

The memory macros have one timing library, so their timing is the same at both corners.

Large units
-----------

The clipper, setup, the rasterizer and the colour back end are past 40,000 cells in both builds,
and no value of ``fsn_cfg_t`` brings any of them below it. Their arithmetic is sized by the
numerics of the specification, not by the configuration. Each is laid out whole at
``FSN_CFG_REDUCED``, the smallest configuration that the RTL elaborates for the units that read
it.

``FSN_CFG_REDUCED`` is a constant of ``rtl/fsn_pkg.sv`` that no build uses. It has tiles of 16
pixels, one lane and one render target, and 16 tags, 8 open lists, 64 tail entries, 4 list reads
and 2 tiles ahead, with 32 reads and 32 writes outstanding as in both builds. ``make lint-builds``
elaborates and lints ``fsn_top`` at it beside the two builds. Tiles of 8 pixels are refused by the
rasterizer, whose block index of hierarchical Z would have no bits, and one tile ahead is refused
by the list reader. No other field is checked at elaboration. The fields that none of these
four units reads are set with a margin above the least values that elaborate (4 tags, 2 open
lists, 16 tail entries and 2 list reads). No test runs at this configuration.

.. list-table::
   :header-rows: 1

   * - Unit
     - Fields read
     - Cells, small build
     - Cells, ``FSN_CFG_REDUCED``
   * - ``fsn_clip``
     - none
     - 152,276
     - 153,709
   * - ``fsn_setup``
     - ``tile_size``
     - 240,869
     - 231,623
   * - ``fsn_rast``
     - ``tile_size``, ``lanes``
     - 126,396
     - 118,570
   * - ``fsn_cbe``
     - ``tile_size``, ``lanes``, ``render_targets``
     - 376,179
     - 360,768

The small build's counts are those of its units in :doc:`synthesis`. The reduced counts are
those of the synthesis that ``make pnr-unit`` runs before the layout.

.. list-table:: Results at ``FSN_CFG_REDUCED``
   :header-rows: 1

   * - Unit
     - Cells (layout)
     - Area
     - Setup WC (worst)
     - Hold WC (worst)
     - Setup BC (worst)
     - Hold BC (worst)
     - DRC
     - Result
   * - ``fsn_clip``
     - 164,259
     - 25,308
     - 160.0
     - 28.1
     - 406.3
     - 17.0
     - 0
     - pass
   * - ``fsn_setup``
     - 256,288
     - 38,070
     - 172.3
     - 47.0
     - 406.7
     - 15.1
     - 0
     - pass
   * - ``fsn_rast``
     - 129,952
     - 17,745
     - 107.3
     - 51.3
     - 381.8
     - 24.5
     - 0
     - pass
   * - ``fsn_cbe``
     - not reached
     -
     -
     -
     -
     -
     -
     - fail (synthesis misses the clock by 85 ps)

Each row was taken by ``make pnr-unit UNIT=fsn_NAME``. The worst slacks are those of
``signoff.rpt``, in picoseconds and positive, and the units that pass have no failing endpoint
at either corner and every net routed. The clipper has 36,244 timed endpoints,
10 ``fakeregfile_32x46`` and 2 ``fakeregfile_64x64`` macros, setup 28,135 endpoints and 25
``fakeregfile_32x46`` macros, and the rasterizer 23,485 endpoints and no macro.

The colour back end stops in synthesis, which misses the clock on paths from port to port:
``cbuf_req_i`` to ``cbuf_req_ready_o`` by 85.0 ps, ``retire_valid_i`` to ``status_o`` by
75.8 ps and ``retire_valid_i`` to ``retire_ready_o`` by 59.5 ps. Its worst path between
registers has 5.1 ps to spare. At this configuration it takes 16 ``fakeram7_128x64`` macros in
place of the ``fakeram7_256x256`` of the builds.
