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

``make pnr`` is the release check of layout. It lays out every unit of ``PNR_UNITS`` in
``pnr/units.mk``, proves the routed netlist of each unit equal to its RTL with ``make eqcheck
UNIT=fsn_NAME NETLIST=FILE`` (:doc:`signoff`), and then runs ``make gate-test`` and ``make
gate-reset`` on the small build's synthesized netlist. Its last output is one table with a row
for each unit: the figures and the result of the layout, the proof's verdict, and the wall times
of the layout and of the proof, each with the synthesis ahead of it. The gate-level results
follow the table. ``make pnr`` fails in any of these cases:

* a layout misses the pass criterion below or leaves no reports,
* a proof ends in any verdict but equivalent, leaves no result, or was not run because the layout
  left no routed netlist,
* a gate-level run fails or cannot start,
* a unit of ``SYNTH_UNITS`` is not in ``PNR_UNITS``.

A failure stops no other step, so every unit is laid out and proved and the target fails at the
end. A unit added to both lists with a ``PNR_CFG_NAME`` needs nothing else.

``make pnr-unit UNIT=fsn_pbm`` lays out one unit, and ``make pnr-table`` prints the layout table
alone. The run folder is ``build/pnr/fsn_NAME``, with the flow's ``logs``, ``reports`` and
``results`` below it, the routed netlist in ``results/asap7/fsn_NAME_unit/base/6_final.v`` and
the log of the proof in ``proof.log``. The synthesized netlist and the unit's top are kept in
``build/synth/layout_fsn_NAME`` and ``build/synth/tops``.

The layouts run one after the other, each on 3 cores (``PNR_CORES``). The proof of a unit starts
when its layout ends and runs beside the next layout on 2 threads (``EQ_THREADS``), and at most
two steps run at once (``PNR_JOBS``), so at most one layout and one proof, or two proofs, share
the machine. The synthesis ahead of each step takes ``SYNTH_THREADS``
threads, by default as many as the machine has cores. On 8 cores, after ``make synth``, the whole
``make pnr`` passed in 98 minutes. Its 14 steps of synthesis and layout took 71 minutes one after
the other (``layout s`` in the table of ``make pnr-table``, from 93 s for ``fsn_bary`` to 842 s
for ``fsn_cbe``), the proofs took 25 to 3,070 s each, the depth unit's beside the layouts, and the
three gate-level runs took 28, 43 and 11 s. Its largest process peaked at 10.5 GiB of resident
memory. On the AXI master alone, in a run of the design before the last change of the
rasterizer, ``make pnr PNR_UNITS=axi SYNTH_UNITS=axi`` (the second setting keeps the other units
from counting as left out) took 5 minutes on an idle machine: 165 s of synthesis and layout, 52 s
of synthesis and proof, and the three gate-level runs on a current netlist.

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
     - The platform gives each memory macro one timing library, at the typical corner (TT,
       0.7 V, 25 C), which is read at both corners.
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
   * - ``POST_FINAL_REPORT_TCL``
     - ``pnr/signoff.tcl``
     - Writes ``signoff.rpt`` with the figures below.

Constraints
-----------

Every unit is constrained by ``pnr/layout.sdc``, which reads ``syn/fsn_unit.sdc``, the file of
the unit runs of synthesis. That file sets the clock of 2,222 ps (450 MHz) on ``clk_i`` and a
maximum and a minimum delay on every input and output, with the port budgets given in
:doc:`synthesis`. Minimum delays are 50 ps on inputs and 0 on outputs. A unit's ``rst_ni`` is
the synchronized reset of the top, driven by the last register of the reset synchronizer, so it
has the input delay of a registered port (550 ps), and its release into the asynchronous pins of
the unit's reset registers is timed by the recovery and removal checks, which are on in every
step. Until the placement repair buffers it, the reset net drives several thousand pins
unbuffered, so the report of the floorplan shows recovery paths that miss by far more than a
period. After the clock tree, clocks are propagated.

Once the clock is propagated, the registers of a unit see the latency of the clock tree, up to
about 300 ps at WC. A port delay taken from the ideal clock edge would then reach every register that
much early, and the hold repair would pad every input by the latency of the tree. The layout
constraints therefore take every input and output delay from the clock pin of one register of
the unit (``-reference_pin``, the first clock pin in name order), with the values of
``syn/fsn_unit.sdc``. While the clock is ideal this pin has no latency, and once the tree is
built its arrival follows the tree, as that of the driving and receiving registers in a whole
build does. The skew of the chosen register against the other registers of the unit enters
every port path. In primitive assembly the chosen pin sees the clock 267 ps after the edge at WC,
while the worst pair of the clock skew report is a register at 278 ps and the write clock of a
memory macro at 92 ps (``reports/asap7/fsn_pa_unit/base/6_finish.rpt``).

Pass criterion
--------------

``pnr/check.py`` reads the reports of a run and passes it only when all of the following hold:

* the flow ended without error,
* no setup, hold, recovery or removal endpoint has a negative slack at WC or at BC,
* the recovery and the removal check each have at least one timed endpoint at each corner,
* every signal net with two or more pins has wire,
* the router left no DRC violation, by the last count of its log, and ``5_route_drc.rpt``
  lists the same number,
* the routed netlist and the GDS were written.

A missing report, line or figure fails the run, and so does a line of ``signoff.rpt`` that is
given twice. ``signoff.rpt`` is written by the final report
step after extraction, and gives for each corner and each of setup and hold the worst slack,
the total negative slack, the count of failing endpoints and of timed endpoints. These figures
include the recovery and removal paths. The worst recovery and removal slack of each corner is
also given alone, over the asynchronous pins of the registers, with its failing and timed
endpoints. The report also counts the signal nets without wire, and the cells and the area
without taps, decaps and fill.

At BC the timer leaves out one timing arc of ``XOR2x1``, ``XOR2x2``, ``XNOR2x1`` and
``XNOR2x2``, and warns of it in the logs of every unit that uses them. The fast library gives
these cells an unconditional arc from ``A`` to ``Y`` beside the two arcs conditioned on ``B``,
and the slow library, to which the cells are linked, has only the conditional ones. The
conditional arcs are timed at both corners. This was read from the libraries and the logs and
not traced further.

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
     - ``FSN_CFG_REDUCED``
     - ``lanes``, ``tags``, ``render_targets``, ``tile_size``
     - Past 40,000 cells at every configuration (46,557 large, 42,422 small and 40,142
       reduced), so it is laid out at the smallest.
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
     - Below 40,000 cells in the small build (39,825).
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

Each unit is laid out by ``make pnr-unit UNIT=fsn_NAME`` with the settings above, and the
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
     - ``FSN_CFG_REDUCED``
     - 40,142
     - 49,915
     - 7,370
     - 346.9
     - 36.9
     - 452.3
     - 25.7
     - 0
     - pass
   * - ``fsn_pbm``
     - ``FSN_CFG_LARGE``
     - 35,832
     - 43,714
     - 8,675
     - 77.6
     - 38.0
     - 417.2
     - 27.4
     - 0
     - pass
   * - ``fsn_zs``
     - ``FSN_CFG_SMALL``
     - 39,825
     - 48,503
     - 12,215
     - 199.5
     - 59.3
     - 431.8
     - 33.8
     - 0
     - pass
   * - ``fsn_pa``
     - ``FSN_CFG_LARGE``
     - 54,026
     - 57,570
     - 9,951
     - 222.5
     - 43.4
     - 447.4
     - 20.0
     - 0
     - pass
   * - ``fsn_axi``
     - ``FSN_CFG_LARGE``
     - 31,625
     - 35,535
     - 5,053
     - 107.0
     - 52.7
     - 346.5
     - 32.8
     - 0
     - pass
   * - ``fsn_bary``
     - ``FSN_CFG_SMALL``
     - 41,284
     - 44,416
     - 8,131
     - 374.7
     - 32.1
     - 750.9
     - 19.8
     - 0
     - pass
   * - ``fsn_tsched``
     - ``FSN_CFG_REDUCED``
     - 66,575
     - 83,835
     - 24,114
     - 117.0
     - 37.5
     - 460.9
     - 13.5
     - 0
     - pass
   * - ``fsn_qord``
     - ``FSN_CFG_REDUCED``
     - 59,258
     - 67,698
     - 10,805
     - 203.8
     - 34.1
     - 389.7
     - 25.1
     - 0
     - pass
   * - ``fsn_wout``
     - ``FSN_CFG_REDUCED``
     - 76,339
     - 83,901
     - 12,366
     - 141.3
     - 52.8
     - 404.8
     - 20.4
     - 0
     - pass
   * - ``fsn_bin``
     - ``FSN_CFG_REDUCED``
     - 93,487
     - 106,602
     - 20,553
     - 124.0
     - 24.8
     - 379.4
     - 28.3
     - 0
     - pass

Every unit of the table routed with no DRC violation and no unrouted net, and met setup, hold,
recovery and removal at both corners. The clipper, setup, the rasterizer and the colour back end
are given under Large units.

Seven units of the table stay past 40,000 cells at their configuration. Primitive assembly and
the barycentric unit read no field that a smaller configuration lowers. The front end, the tile
scheduler, quad ordering, write-out and the binner are past 40,000 cells at ``FSN_CFG_REDUCED``
as well, and were laid out there. Of these units the binner is the largest, with 93,487 cells.

The flow repeats itself. A unit laid out again from the same RTL and settings gives a routed
netlist that is identical byte for byte.

Before the port delays were taken from a register clock pin, the hold repair padded the inputs
of the front end and primitive assembly by the latency of the tree. Primitive assembly then had
60,880 cells and missed setup at WC by 5.8 ps on paths from ``vertex_i`` to ``stage_q``, behind
eight hold buffers, and the front end had 47,101 cells. The tile scheduler, laid out while its
128-word memories still took ``fakeregfile_128x64``, had 1,468 DRC violations after six rounds of
the detailed route, 1,219 of them M4 spacing, and the run was stopped there. With the same
memories in two banks of ``fakeregfile_64x64`` it routed clean.

Reset release
~~~~~~~~~~~~~

The release of ``rst_ni`` into the asynchronous pins of the registers is timed by the recovery
and removal checks. The table gives the worst slack of each check at both corners for every
unit, the four of Large units included, as ``make pnr-table`` prints them, with the number of
asynchronous pins that are timed. That number is the same for both checks and both corners.
Slacks are in picoseconds.

.. list-table::
   :header-rows: 1

   * - Unit
     - Timed asynchronous pins
     - Recovery WC
     - Removal WC
     - Recovery BC
     - Removal BC
   * - ``fsn_pbm``
     - 406
     - 1,347.7
     - 92.5
     - 1,521.4
     - 70.2
   * - ``fsn_cfe``
     - 7,866
     - 594.3
     - 145.8
     - 1,149.9
     - 89.4
   * - ``fsn_zs``
     - 886
     - 1,165.0
     - 201.7
     - 1,432.2
     - 121.3
   * - ``fsn_pa``
     - 308
     - 1,458.8
     - 100.3
     - 1,570.9
     - 71.1
   * - ``fsn_axi``
     - 4,157
     - 934.6
     - 144.2
     - 1,310.1
     - 94.0
   * - ``fsn_bary``
     - 80
     - 1,403.9
     - 46.1
     - 1,537.7
     - 44.8
   * - ``fsn_tsched``
     - 9,894
     - 610.0
     - 160.2
     - 1,157.7
     - 109.9
   * - ``fsn_qord``
     - 1,572
     - 1,216.8
     - 34.1
     - 1,457.0
     - 41.6
   * - ``fsn_wout``
     - 1,029
     - 1,058.8
     - 112.3
     - 1,368.5
     - 74.3
   * - ``fsn_bin``
     - 3,251
     - 871.9
     - 250.4
     - 1,287.9
     - 143.8
   * - ``fsn_clip``
     - 424
     - 922.5
     - 25.7
     - 1,307.2
     - 38.2
   * - ``fsn_setup``
     - 42
     - 1,508.5
     - 49.7
     - 1,589.7
     - 47.7
   * - ``fsn_rast``
     - 910
     - 1,258.0
     - 188.7
     - 1,466.2
     - 111.6
   * - ``fsn_cbe``
     - 1,030
     - 965.7
     - 33.1
     - 1,319.3
     - 38.5

The setup and hold figures of the layout include these checks, so a removal check can set the
worst hold slack of a unit. At WC this is so for quad ordering and the clipper, whose
worst hold slack equals their worst removal slack.

Units with memory macros
------------------------

Every 1R1W memory over 4,096 bits is built from ``fakeregfile_64x64`` and ``fakeregfile_32x46``
macros, in banks where it is deeper than the macro (:doc:`library`). ``fakeregfile_128x64`` is
not used, because the detailed route leaves violations at its pins. Its signal pins are squares
of 24 nm on M4 at the edge of the macro, and its M4 power straps, 96 nm wide, begin 48 nm inside
that edge and repeat every 384 nm. M4 needs 72 nm between a wire wider than 24 nm and any other
shape, at any parallel run length. 131 of the 210 signal pins of ``fakeregfile_128x64`` lie
closer than 72 nm to one of its straps, so a wire or via that lands on such a pin breaks the
spacing to the strap. In ``fakeregfile_64x64`` and ``fakeregfile_32x46`` the straps begin 96 nm
inside the edge and every pin is 72 nm or more from them.

With ``fakeregfile_128x64`` the buffer manager (six macros) and the depth unit at
``FSN_CFG_SMALL`` (ten) ended the detailed route with the violations below. The markers of
``5_route_drc.rpt`` were mapped into the frame of the macro that they lie on, and counted as at a
pin when they lie within 30 nm of its centre line. Every marker at a pin lay at a
``fakeregfile_128x64``.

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

Three changes of the layout were tried with that macro, and none closed the route. Moving each
macro by less than a pitch so that its pins sit on the M5 tracks gave ``fsn_pbm`` 1,049
violations after five rounds. Letting the detailed route leave the tracks left 392 violations
and one net unrouted. Keeping the vias inside the M4 pins still left more than 1,600 violations
on ``fsn_zs`` after six rounds.

With banks of ``fakeregfile_64x64`` both units route clean and meet timing at WC and BC. Every
memory that took ``fakeregfile_128x64`` now takes twice as many ``fakeregfile_64x64``. These
memories are in the binner, the buffer manager, the tile scheduler, the depth unit and, in the
large build only, write-out. The table gives the macros of the whole builds, counted in the flat
netlists of ``make registers-large`` and ``make registers-small``, and their area from the LEF
outlines.

.. list-table::
   :header-rows: 1

   * - Build
     - Macros with ``fakeregfile_128x64``
     - Macros now
     - Macro area with ``fakeregfile_128x64``
     - Macro area now
   * - Large
     - 373
     - 458
     - 154,969
     - 170,887
   * - Small
     - 177
     - 228
     - 42,313
     - 51,864

Areas are in square micrometres. The 85 ``fakeregfile_128x64`` of the large build became 170
``fakeregfile_64x64`` and the 51 of the small build 102, which adds 15,917 and 9,550 square
micrometres. Every other macro is unchanged. The whole builds of :doc:`synthesis` were
synthesized with the two-bank memories.

After synthesis the depth unit has 39,825 cells at ``FSN_CFG_SMALL``, below the limit of
40,000, and is laid out there with 28 ``fakeregfile_64x64``. The buffer manager is laid out with
10 ``fakeregfile_64x64`` and 4 ``fakeregfile_32x46``. Both rows are in Results.

One-port memories
~~~~~~~~~~~~~~~~~

The one-port wrapper uses the ``fakeram7_*`` and ``fakeram_*`` macros. The tile buffers of the
colour back end are the only one-port memories over 4,096 bits. They take ``fakeram7_256x256``,
32 of them in the large build and 4 in the small, and 16 ``fakeram7_128x64`` at
``FSN_CFG_REDUCED``. The pins of both macros lie as close to their M4 straps as those of
``fakeregfile_128x64`` (327 of 523 and 87 of 138 signal pins are closer than 72 nm), and the
same holds for every other fakeram macro. Their M4 obstruction differs, because it covers the
whole macro, where that of the register files leaves the first 100 nm at the pin edge free.

The colour back end is far past 40,000 cells at every configuration, so each of the two macros
was tried alone. Two test tops outside the repository, each holding one ``fsn_ram_1rw`` with
registers on every port, were laid out once each through the makefile's ``pnr-fsn_NAME`` target
with the settings above. Both routed clean, with every pin of their macros wired and no failing
endpoint at WC or BC.

.. list-table::
   :header-rows: 1

   * - Memory
     - Macros
     - Cells (synthesized)
     - Cells (layout)
     - Die
     - DRC after the first round
     - DRC at the end
   * - 512 x 256
     - 2 ``fakeram7_256x256``
     - 1,313
     - 1,957
     - 117 um square
     - 67
     - 0 after five rounds
   * - 128 x 128
     - 2 ``fakeram7_128x64``
     - 533
     - 1,001
     - 46 um square
     - 10
     - 0 after one round

The pins of these two macros therefore do not fail the route as those of ``fakeregfile_128x64``
do, at least at the low density of a test top. Why the obstruction makes the difference was not
traced. The colour back end is laid out with its 16 ``fakeram7_128x64`` at ``FSN_CFG_REDUCED``
(Large units), and ``fakeram7_256x256`` only in its test top. The other fakeram macros are used
by no memory and were not laid out.

The memory macros have one timing library, at the typical corner, so their timing is the same at
both corners. Setup through a macro at WC and hold through a macro at BC are timed with the
typical figures, and the margins of these paths at the slow and fast corners are not known.

Large units
-----------

The clipper, setup, the rasterizer and the colour back end are past 40,000 cells in both builds,
and no value of ``fsn_cfg_t`` brings any of them below it. Their arithmetic is sized by the
numerics of the specification, not by the configuration. Each is laid out whole at
``FSN_CFG_REDUCED``, the smallest configuration that the RTL elaborates for the units that read
it.

``FSN_CFG_REDUCED`` (Configurations) is elaborated and linted as a whole ``fsn_top`` by ``make
lint-builds`` beside the two builds. Tiles of 8 pixels are refused by the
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
     - 158,432
     - 155,990
   * - ``fsn_setup``
     - ``tile_size``
     - 243,982
     - 229,606
   * - ``fsn_rast``
     - ``tile_size``, ``lanes``
     - 150,506
     - 149,745
   * - ``fsn_cbe``
     - ``tile_size``, ``lanes``, ``render_targets``
     - 387,139
     - 362,587

The small build's counts are those of its units in the last run of ``make synth-small``
(``units.txt``). The reduced counts are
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
     - 165,613
     - 25,592
     - 144.7
     - 25.7
     - 399.3
     - 15.6
     - 0
     - pass
   * - ``fsn_setup``
     - 252,207
     - 38,086
     - 169.4
     - 42.5
     - 486.5
     - 20.6
     - 0
     - pass
   * - ``fsn_rast``
     - 161,105
     - 22,015
     - 112.5
     - 49.5
     - 365.6
     - 22.7
     - 0
     - pass
   * - ``fsn_cbe``
     - 387,881
     - 59,013
     - 192.4
     - 27.6
     - 627.0
     - 14.7
     - 0
     - pass

Each row was taken by ``make pnr-unit UNIT=fsn_NAME`` and printed by ``make pnr-table``. The
worst slacks are those of ``signoff.rpt``, in picoseconds and positive, and every unit has no
failing endpoint at either corner and every net routed. Their recovery and removal slacks are
given under Reset release.

.. list-table::
   :header-rows: 1

   * - Unit
     - Timed endpoints
     - Memory macros
   * - ``fsn_clip``
     - 36,832
     - 10 ``fakeregfile_32x46``, 2 ``fakeregfile_64x64``
   * - ``fsn_setup``
     - 29,117
     - 25 ``fakeregfile_32x46``
   * - ``fsn_rast``
     - 31,318
     - none
   * - ``fsn_cbe``
     - 66,313
     - 16 ``fakeram7_128x64``

The timed endpoints are counted for setup and for hold at each corner, and all four counts are
the same.

Before its retirements took a stage register and its tile buffer port became always ready
(:doc:`synthesis`), the colour back end stopped in synthesis on paths from port to port, the
worst ``cbuf_req_i`` to ``cbuf_req_ready_o`` at -85.0 ps. At ``FSN_CFG_REDUCED`` it takes 16
``fakeram7_128x64`` macros in place of the ``fakeram7_256x256`` of the builds.
