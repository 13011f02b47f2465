Synthesis
=========

Fussen-TBR is synthesized for one clock of 450 MHz (2,222 ps) at the slow corner of ASAP7, with
the regular-threshold standard cells (SS, NLDM) and the memory macros of the PDK. The whole builds
are constrained by ``syn/fsn.sdc``: the clock on ``clk_i``, 660 ps of input and output delay on
every other port of the block, a BUFx2 driver on the inputs and a load of 2 fF on the outputs.
The unit runs are constrained by ``syn/fsn_unit.sdc``, whose port budgets are given below. The
tool, its script and its options are described in ``tools/README.rst``.

``make synth`` synthesizes the large and the small build (the tops ``fsn_top_large`` and
``fsn_top_small`` of ``rtl/fsn_large.f`` and ``rtl/fsn_small.f``) and then every unit alone, each
unit from the large build. A unit takes the build's struct types as type parameters, so it is
synthesized under a top that ``syn/unit_top.py`` writes into the build folder, with the unit's
ports and the build's configuration and no logic of its own. ``make synth-unit UNIT=fsn_tsched``
runs a single unit. Netlists and reports are written to ``build/synth/NAME``, and the target ends
with one table of all runs. It fails when any run misses the clock or leaves no clock figure. The
runs go one after the other with ``SYNTH_THREADS`` threads each, by default as many as the machine
has cores. On 8 cores plain ``make synth`` took 21 minutes (Whole builds below). These runs are not part of CI.

Pass criterion
--------------

A run passes only when the setup slack is zero or more. The slack is timed over the whole
design with an estimate of the buffers, wire loads and clock tree that layout will add. The unit
runs are given the clock. The whole builds are built with the period freed down to the clock of
``syn/fsn.sdc``, which is its floor: a shorter period earns nothing, so a build that reaches the
clock is built for it. Such a run passes only when the period that it reaches is no longer than
the clock and the estimate's slack at that period is zero or more (``period`` and ``slack`` in
``summary.txt``). Under the free period the estimate counts clock skews and a clock slew of
30.5 ps that a given clock counts as 0, paths from the inputs start later (855 ps against 362 ps
in the small build), and the inputs get a stronger buffer (``tools/README.rst``). The reason for
the free period is in Whole builds below. A run
that has no such figure, as for a unit without any register, fails. The slack under ideal
clocks with unbuffered nets is also written to ``summary.txt`` (``ideal_slack``), but it does
not decide, because the wide enable and mask nets of the RAMs and pipelines are left to layout
for buffering. Hold is not timed before layout.

The synthesis tool builds every path only as fast as the clock needs and spends the rest of
the time on area. A slack of a few picoseconds is therefore the normal result and is no
measure of margin. Where it judges the clock out of reach, missed by more than 15%, the tool builds
every path for the period that it judges in reach instead, so the latest paths of such a run are
mostly adds that were built slow on purpose. ``make sta-large`` and ``make sta-small`` time the netlist of a whole
build again under the same libraries and constraints, with data pins only, and list the 20 worst
paths with the units that they start and end in (``build/sta/NAME/table.txt``).

Port budgets of the units
-------------------------

A path that crosses from one unit into the next is timed in the unit runs in two halves, from
a register to the output of the first unit and from the input of the second to a register.
Both halves fit in one cycle together only when the output delay of the first unit and the
input delay of the second add up to the clock period at least. Every boundary between units
therefore has budgets that add up to 2,222 ps. A unit that meets its own budgets cannot then
make a path of the whole build miss through its ports, apart from the wires and fan-out that
the unit run does not see. A path from an input of a unit straight to an output has no time
left under these budgets, so such a path must go through a register.

.. list-table::
   :header-rows: 1

   * - Ports
     - Input delay
     - Output delay
     - Reason
   * - Every port between units not named below
     - 1,111
     - 1,111
     - Half the period on each side.
   * - ``ctrl``, ``pass`` and ``state`` of the front end, ``rstate`` of the tile scheduler,
       ``setup_ready`` of the rasterizer, ``zs_req_valid`` and ``zs_req`` of quad ordering,
       ``zs_rsp_valid`` and ``zs_rsp`` of the depth unit, ``events_i`` of the front end
     - 550
     - 1,672
     - Driven straight from registers, or through one gate.
   * - ``events_o`` of every unit
     - 1,111
     - 600
     - The top adds the event counts of all units and registers the sums.
   * - ``rd_req_valid`` and ``rd_req`` between the readers and the AXI master, ``setup_valid``
       and ``setup`` between setup and the rasterizer, ``beat_valid`` and ``beat`` between the
       rasterizer and quad ordering
     - 1,622
     - 600
     - The receiver takes the request straight into a register.
   * - Ports of the block (command, vertex, APB, dispatch, return, AXI, ``irq_o``, ``abort_o``)
     - 660
     - 660
     - As in the whole builds.

Delays are in picoseconds. Minimum delays are 50 ps on inputs and 0 on outputs everywhere.

Margin check
------------

Because every path is built only as fast as the clock needs, a unit run does not show how much
time a path has to spare. ``syn/fsn_unit_margin.sdc`` holds the unit constraints with 222 ps of
setup uncertainty added, a tenth of the period. A unit that passes under it
(``make synth-unit UNIT=fsn_setup SYNTH_UNIT_SDC=syn/fsn_unit_margin.sdc``) keeps 222 ps on every
path of the unit run. ``syn/fsn_margin.sdc`` adds 50 ps to the constraints of the whole builds.

The margin is a tenth of the period because a smaller one did not survive the whole builds.
Units that met the margin of 50 ps alone had paths that were 54 to 143 ps late in the whole
builds (the runs of the whole builds under Results under the unit budgets), from the fan-out and
wires that a unit run does not see and from the spread between runs of the synthesis tool. The
margin is still no bound, so the whole builds must be run as well.

Least period
------------

``make synth-least-small`` and ``make synth-least-large`` synthesize a whole build with the
period left free, where each 1% of the period is worth 100% of the area, so that every path is
built about as fast as the cells allow. The input and output delays of the constraints count as
shares of the period. The run reports the least period that the build reaches by the layout
estimate and the latest paths of that estimate (``summary.txt`` and ``worst.txt`` in
``build/synth/least_NAME``), and ``make synth-least-unit UNIT=fsn_NAME`` does the same for one
unit under the unit budgets. ``make synth-least`` runs both builds this way and prints a table
of their periods and latest paths, and fails when either run leaves no period. These runs are a
report and are not part of ``make synth``. The pass criterion stays with the runs of ``make synth``,
whose floor is the clock of 2,222 ps.

.. list-table::
   :header-rows: 1

   * - Run
     - Cells
     - Registers
     - Area
     - Least period
     - Latest path
   * - ``make synth-least-small``
     - 1,658,379
     - 293,675
     - 297,721
     - 1,940
     - ``u_cbe`` a bank's fixed-point conversion (``held_q`` to ``u_serial.convert_fixed_q``)

This run is of the design before the rasterizer's sample depth offsets were added in six parts
(Timing changes in the RTL), and was not repeated after that change. The small build reached
1,940 ps there when built for speed alone. Its next latest paths were the
binner's fetch (``u_visits.head_q`` to ``u_fetch.usable_q``, 6.6 ps later than the first), and
the block's ports kept 300 ps and more. An earlier design, before the rasterizer's depth steps
and position products were kept as sum and carry rows (Timing changes in the RTL), reached
2,269 ps, set by those depth steps. ``make synth-least-large`` was
stopped unfinished after 37 minutes on a loaded machine, so the large build's least period is not
known.

Whole builds
------------

``make synth-large`` and ``make synth-small`` were run on this design, with the period freed
down to the clock. ``make sta-small`` was
run on the small build's netlist of an earlier design, and ``make sta-large`` was stopped
unfinished.

.. list-table::
   :header-rows: 1

   * - Run
     - Cells
     - Registers
     - Area
     - Slack
     - Latest path
   * - ``make synth-large``
     - 3,246,327
     - 628,559
     - 656,748
     - 24.5
     - ``u_cbe`` a bank's fixed-point conversion (``held_q`` to ``u_serial.convert_fixed_q``)
   * - ``make synth-small``
     - 1,524,829
     - 295,202
     - 285,242
     - 60.0
     - ``u_setup`` a step of the reciprocal (``u_div.divisor_q`` to ``u_div.rem_q``)

Both builds reach the clock, the floor of the period, and meet it with 24.5 ps (large) and
60.0 ps (small) to spare. The small build's next latest paths are setup's barycentric plane
(65.4 ps), the binner's edge products (74.0 ps) and the interpolants of the rasterizer's lane
(75.0 ps), and its latest path from a port, the shader return into quad ordering's return
ring, keeps 211.0 ps. The large build's latest path from a port, the shader return into quad
ordering's tag state, keeps 179.6 ps. Both runs are of this design, and so are the unit runs of
plain ``make synth`` (Results under the unit budgets gives the margin runs).

Given the clock itself, in place of the free period, the design before the last change of the
rasterizer met with 28 ps to spare in the large build
(3,273,074 cells, area 643,890) and missed by 434 ps in the small build (1,522,929 cells, area
278,583). Synthesis judged the small build's clock out of reach and built every path only as fast
as it judged in reach, so its latest path was a step of setup's reciprocal built as a ripple of
about forty full adders, although every unit of that build met the clock alone under the unit
budgets with the margin (all but the clipper, 0.9 ps short) and the build reached 1,940 ps with
the period free. Rewriting that divider step with its differences in parts moved the miss to a
rasterizer sum, 557 ps, and the rewrite was not kept. Wide adds that fill a stage are where the
whole builds differ most from the unit runs, because synthesis builds each only as fast as it
judges the clock needs. The sums of setup and the products of the rasterizer's lanes are
therefore added in parts of at most 30 bits, or kept as sum and carry rows into the next stage
(Timing changes in the RTL).

Plain ``make synth`` on 8 cores took 21 minutes: 11 for the large build, 4 for the small build
and 6 for the 14 units. The large build's synthesis reported a peak of 11,812 MB of memory and
the small build's 5,533 MB. Given the clock, in runs of the design before the last change of the
rasterizer, the builds had taken 8 and 5 to 6 minutes with three threads.

The slack under ideal clocks (``ideal_slack``) of the large build is -803.7 ps, on a full adder
of write-out's drain that drives 11 pins. Under a given clock synthesis builds buffer trees for such nets
itself, and under the free period it leaves those with a tenth of the period to spare to layout,
which counts them in the estimate. The whole builds are not laid out, so no layout checks that
buffering. The open timer (``make sta-small``)
reports
a worst slack of -54,095 ps on the netlist, on the unbuffered net of the reset synchronizer into
the data pins of the tile scheduler's chain registers, a net that only layout buffers, so it
gives no figure that bears on the clock before layout.

The sections below that give older unit runs with ``SYNTH_SDC=syn/fsn_margin.sdc`` were taken
under 660 ps budgets on every port of the unit, which left 902 ps for a path from an input to an
output and 1,562 ps for each half of a path across a boundary.

Results under the unit budgets
------------------------------

Each unit was synthesized alone from the large build under the unit budgets with the margin of
222 ps, ``make synth-unit UNIT=fsn_NAME SYNTH_UNIT_SDC=syn/fsn_unit_margin.sdc``, and the colour
back end from the small build with ``SYNTH_UNIT_BUILD=small`` added. A slack of 0 or more keeps
the margin against the clock on every path. A registered output of a unit (``ctrl``, ``pass``,
``rstate``, ``setup_ready`` and the depth requests and answers) keeps its 550 ps under the margin,
which is taken off the receiving unit alone, because a register's clock-to-output time and one
gate use up that budget and no change of the RTL can shorten them. Areas are in square
micrometres and include the memory macros, and slacks are in picoseconds by the layout
estimate.

.. list-table::
   :header-rows: 1

   * - Unit
     - Cells
     - Registers
     - Area
     - Slack
     - Latest path
   * - ``fsn_cfe``
     - 46,728
     - 11,973
     - 7,594
     - 11
     - the clock period register into the read term of the access time (``u_regs.t_ck_q`` to
       ``u_counters.read_data_q``)
   * - ``fsn_pa``
     - 54,330
     - 10,109
     - 9,620
     - 1
     - low half of a binary32 product of the determinant test (``s1_b`` to ``s2_low``)
   * - ``fsn_clip``
     - 156,248
     - 35,035
     - 24,481
     - 3
     - low half of a binary32 product of the vertex projection, ``u_ndc_y.s1_b`` to
       ``u_ndc_x.s2_low``
   * - ``fsn_bin``
     - 141,122
     - 33,249
     - 35,794
     - 30
     - the header array's beat address to the read request (``header_beat_q`` to ``rd_req_o``)
   * - ``fsn_pbm``
     - 35,506
     - 7,828
     - 7,944
     - 26
     - ``ctrl_i`` to ``pbm_req_ready_o``
   * - ``fsn_tsched``
     - 81,154
     - 21,245
     - 24,753
     - 5
     - read data into a vertex bound of the snoop (``rd_data_i`` to ``u_fetch.u_snoop.vmax_q``)
   * - ``fsn_setup``
     - 232,585
     - 26,309
     - 36,166
     - 27
     - a step of the reciprocal (``u_div.triple_q`` to ``u_div.rem_q``)
   * - ``fsn_rast``
     - 412,652
     - 69,434
     - 58,074
     - 39
     - a lane's sum of the y sample offsets into its corner depth (``s1_depth_y_sum_q`` to
       ``s2_depth_q``)
   * - ``fsn_qord``
     - 378,344
     - 107,463
     - 76,031
     - 10
     - ``zs_req_ready_i`` to a pending count of a lane's tag table (``u_tags.pending_q``)
   * - ``fsn_zs``
     - 178,888
     - 24,254
     - 49,509
     - 66
     - ``s2_valid_q`` of a lane to ``status_o``
   * - ``fsn_bary``
     - 165,913
     - 34,177
     - 30,265
     - 4
     - low half of a binary32 product (``s1_b`` to ``s2_low`` of a lane's ``u_mul``)
   * - ``fsn_cbe`` (1)
     - 372,437
     - 64,665
     - 63,149
     - 25
     - a bank's slot to the tile hand-over (``u_bank.slot_q`` to ``tile_ready_valid_o``)
   * - ``fsn_wout``
     - 84,726
     - 17,595
     - 14,052
     - 21
     - the pass descriptor through the read stage's pick into the depth buffer request
       (``pass_i`` to ``zbuf_req_o``)
   * - ``fsn_axi``
     - 31,690
     - 5,581
     - 4,742
     - 0
     - ``rd_req_i`` to the burst end of the read hold (``u_rd.hold_end_q``)

(1) The colour back end was synthesized from the small build
(``SYNTH_UNIT_BUILD=small``), because its large build had 1,260,665 cells in its last run. Its
large build was not run under the unit budgets. The rasterizer's small build
(``SYNTH_UNIT_BUILD=small``) gave 152,405 cells, 29,072 registers and an area of 21,672 and met
with 10 ps to spare, on the edge offsets (``stage2_edge_a_q`` to ``stage3_edge_off_q``). Both
rasterizer runs are of this design. The other rows were taken before the rasterizer's last
change, which touched no other unit.

Under the margin of 222 ps and the registered-output budget of 550 ps minus that margin, the
front end missed by 71 ps, the tile scheduler by 47 ps, the rasterizer by 48 ps (both builds),
quad ordering by 71 ps and the depth unit by 52 ps, each only on a register that drives a
registered output straight. The list reader now drives its render item from the registers of
its triangle queue.
The binner and write-out met after the changes listed under Timing changes in the RTL. A run of
the binner of this tree before them missed by 250 ps, with 32,478 registers, on ``err_valid_o``
and ``triangle_ready_o`` from the visit queue, on ``events_o``, on the header base to
``rd_req_valid_o`` and on the edge products and differences of its setup stage. The changes add
724 registers, 647 of them in the spare triangle register of setup. Write-out missed by 140 ps in
an earlier run, as it passed ``cbuf_req_ready_i`` through to ``rd_data_ready_o``, and by 32 ps
inside its CRC. Under the margin of 222 ps it missed by 119 ps, on the data term and the state
update of the CRC, which synthesis had built as chains of some 40 xor gates, and then by 79 ps
on ``rd_data_ready_o``, which followed the surface state of the load. Both were changed (Timing
changes in the RTL).

The colour back end used to take a buffer request and a retirement through to their ready in
the same cycle (``cbuf_req_i`` to ``cbuf_req_ready_o``, -83 ps, and ``retire_valid_i`` to
``retire_ready_o``, -78 ps), and its ``status_o.idle`` followed ``retire_valid_i`` (-74 ps).
The previous run, from the small build, had no path from an input to an output left (see
Timing changes in the RTL). A run before its clear flags were registered missed by 286 ps,
from ``clear_target_i`` to ``clear_flags_o``.

Under the margin of 222 ps the colour back end missed by 175 ps, on one path only. The ready of
a retirement (``retire_ready_o``) was high when the lane's stage register was empty or was taken
by its bank in that cycle, and the bank's input ready is decoded from the quad that it holds
(``held_q``), through a net of 50 loads. The stage register is now a skid register of two
entries on each lane, whose ready is a register, and the run in the table meets with 26 ps to
spare.

Under the margin of 50 ps the rasterizer had met in both builds, with 12 ps (large) and 5 ps
(small) to spare. Under the margin of 222 ps its walk and lanes were split further (Timing changes
in the RTL): the walk steps each edge from registers, a prepare stage forms the first block of an
item, and every stage of a lane holds one two-input add.

The AXI master used to accept a write request through its read-clash compares and its arbiter in
the same cycle, so ``wr_req_ready_o`` followed ``wr_req_i`` and missed by 599 ps. Write requests
now enter a queue of two entries per client whose ready is a register, and the clash is decided
from there a cycle later (see the ordering rules of the AXI port in the interface manual). The
first two runs after that change missed by 23 ps and 7 ps on ``rd_req_ready_o``, whose path now
also compares each read hold with the queued writes. The burst ends of the queued writes and of
the read holds are therefore added before they are registered, which puts a 9-bit add between
``rd_req`` and its register. The third run met with 28 ps to spare (31,282 cells). The table
gives the fourth, taken after every write client's budget was raised to 32, which deepens the
slot queues of the binner and the manager. Under ideal clocks (``ideal_slack``, which does not
decide) that run is 15 ps late from ``wr_rsp_ready_i`` into the manager's slot queue and 9 ps
late on the add behind ``rd_req``.

Under the margin of 222 ps that RTL missed by 55 ps, from the read hold to ``rd_req_ready_o``,
since the ready also followed the issue of the held request through the clash compares and the
arbiter. The ready of a read client now follows its hold register alone, so a client hands over
at most one read every two cycles. The run in the table meets with 0.2 ps to spare, on the 9-bit
add behind ``rd_req_i``, and its next latest path runs from the AXI response to ``mem_stats_o``
(16 ps).

The latest path of ``fsn_pa`` was a carry-propagate add of a binary32 product, which synthesis
built as a ripple of full adders and then missed by 7 ps. Its low half is now added behind the
multiplier tree, where time is left. Under the margin of 50 ps the unit then kept 21 ps, with the
vertex port (``vertex_i`` to ``vertex_ready_o``) as its latest path. That port now has a skid
register (Timing changes in the RTL), and under the margin of 222 ps the unit keeps 4 ps, on the
low half of a product of the determinant test. The barycentric unit keeps 4 ps under the same
margin, on the low half of a product of its perspective divide.

The whole builds of this tree were run once each, by ``make synth-small`` and
``make synth-large``, and their latest paths listed by ``make synth-paths RUN=small`` and
``make synth-paths RUN=large``.

.. list-table::
   :header-rows: 1

   * - Run
     - Cells
     - Registers
     - Area
     - Slack
     - Latest path
   * - Small build, with the rasterizer's input skid, group pick register and first sample
       offsets, and the event register of the top
     - 1,425,021
     - 260,142
     - 244,115
     - -644
     - ``u_rast`` sample depth offsets of four inputs (``stage1_tri_q`` to
       ``stage2_depth_off_q``)
   * - Large build, with the rasterizer's depth steps and the change of the binary32 product
       as well, but not yet the ready register of the rasterizer nor the two changes of
       ``fsn_qord``
     - 3,054,243
     - 561,746
     - 585,003
     - -1,021
     - ``u_setup/u_plane`` sum of the vertex products of a plane (``p_q`` of ``u_y`` to
       ``back4_plane_y_q``)
   * - Small build, after the retire stages and the always-ready buffer port of the colour back
       end and the split sample depth add of the rasterizer
     - 1,480,293
     - 278,316
     - 255,303
     - -606
     - ``u_setup/u_plane`` last add of a vertex product (``carry_q`` to ``p_q`` of ``u_x``)

The small build missed by more than 15%, so synthesis relaxed every path. Its latest path was
the four-input sum of the first sample offsets of the rasterizer, which the rasterizer now takes
as one add of two registered depth steps. The next latest paths of that run were the block's own
vertex port, from ``vertex_i`` to ``vertex_ready_o`` (-143 ps) and into the assembly registers of
``fsn_pa`` (-54 ps), a path that meets with 21 ps to spare in the unit run. None of the 16
paths that its estimate listed, four in each group, crossed between two units.

The large build missed by more than 15% as well, by 1,021 ps, against 854 ps before these
changes, so its latest paths are again adds that synthesis built slow on purpose: the three-input
sum of the vertex products of a perspective plane in ``fsn_setup_plane`` and the last add of one
of those products, which meet with 32 ps to spare in the unit run of ``fsn_setup``. The next
latest path of that run was the vertex port of the block (``vertex_i`` to ``vertex_ready_o``,
-65 ps). The estimate lists at most four paths of each kind, so it does not show which path
first missed by more than 15%, and none of its 16 paths crossed between two units. Its table of
operators plans sums of a 24 x 10 product of 75 bits with outputs at 5.2 to 5.6 ns, more than
two periods, in both builds. They are in the fixed-point blend (``fsn_cbe_fixed``). Synthesized
alone once, by the synthesis script under ``syn/fsn_unit.sdc`` without the margin and outside
the make targets, that module met the clock with 23 ps to spare and planned the same operators
with outputs at about 1.9 ns, so the late plan of the whole builds
follows their relaxed aim and does not point to the path that missed first. That path is still
unknown. The remainder of the blend's rounding was changed from a product with the channel
maximum to a shift and a subtract before this was seen, and the change stays, as it is exact.

The last small build missed by 606 ps, so synthesis relaxed every path again. Its four latest
paths between registers are adds that it built as ripple chains on purpose, the last add of a
setup product (-606 ps) and of an edge gradient (-579 ps) and the depth steps of the
rasterizer's sample offsets (-592 ps and -590 ps), and all four meet with the margin in the
unit runs of the table above. The block's vertex port (``vertex_i`` to ``vertex_ready_o``,
-112 ps) is again its only late path that starts at a port. None of the 16 paths crossed
between two units. Under
ideal clocks with unbuffered nets (``ends.txt``, which does not decide), 805 of the latest 1,000
ends lie on paths inside the binner, setup, the rasterizer, quad ordering and the clipper, 180
are tag states of quad ordering reached from the block's return port (``ret_i``), and 15 start in
the parameter-buffer manager and end in the binner. The path that first missed by more than 15%
is still not known from these reports.

The units of the first two runs are listed below, from ``units.txt`` of each run. A whole
build has one slack, given above, and no slack of its own for each unit.

.. list-table:: Units in the whole builds of this tree
   :header-rows: 1

   * - Unit
     - Cells, small
     - Registers, small
     - Area, small
     - Cells, large
     - Registers, large
     - Area, large
   * - ``fsn_cfe``
     - 30,563
     - 8,082
     - 5,035
     - 31,611
     - 8,498
     - 5,241
   * - ``fsn_pa``
     - 53,254
     - 9,922
     - 9,497
     - 52,475
     - 9,699
     - 9,371
   * - ``fsn_clip``
     - 152,276
     - 35,005
     - 24,136
     - 150,941
     - 34,699
     - 23,917
   * - ``fsn_bin``
     - 119,689
     - 26,414
     - 27,640
     - 117,611
     - 26,358
     - 27,385
   * - ``fsn_pbm``
     - 35,542
     - 7,062
     - 5,455
     - 34,440
     - 7,062
     - 5,371
   * - ``fsn_axi``
     - 22,478
     - 4,585
     - 3,353
     - 22,403
     - 4,586
     - 3,354
   * - ``fsn_tsched``
     - 48,513
     - 12,725
     - 11,030
     - 49,666
     - 13,281
     - 11,295
   * - ``fsn_setup``
     - 240,869
     - 25,308
     - 36,427
     - 238,525
     - 25,340
     - 36,369
   * - ``fsn_rast``
     - 126,396
     - 21,306
     - 17,119
     - 348,979
     - 58,354
     - 48,356
   * - ``fsn_zs``
     - 38,220
     - 4,656
     - 9,403
     - 173,563
     - 24,006
     - 41,430
   * - ``fsn_qord``
     - 63,574
     - 17,304
     - 12,192
     - 313,326
     - 84,963
     - 64,193
   * - ``fsn_bary``
     - 41,565
     - 8,701
     - 7,628
     - 165,211
     - 34,164
     - 30,212
   * - ``fsn_cbe``
     - 376,179
     - 64,690
     - 63,692
     - 1,270,454
     - 214,093
     - 265,457
   * - ``fsn_wout``
     - 75,696
     - 14,362
     - 11,474
     - 84,798
     - 16,613
     - 13,010

Earlier results
---------------

Figures from ``make synth-large`` and ``make synth-small``, run on the design with blending,
RGBA16F, hierarchical Z, the write-out of one beat per clock and the carry-save multipliers, just
before the register audits described under Pipeline registers and storage. Areas are in square
micrometres and include the memory macros. Slacks are in picoseconds, by the layout estimate
that decides a run.

.. list-table::
   :header-rows: 1

   * - Run
     - Cells
     - Registers
     - Area
     - Slack
     - Latest path
   * - Large build (``synth-large``)
     - 3,078,349
     - 571,489
     - 587,500
     - -854
     - ``u_setup/u_plane`` product of a vertex (``carry_q`` to ``p_q``)
   * - Small build (``synth-small``)
     - 1,392,482
     - 261,427
     - 238,538
     - -741
     - ``u_rast`` depth step (``stage1_tri_q`` to ``stage2_depth_dx_q``)

Both runs miss the clock by more than 15%, and synthesis then aims every path at the period it
can reach instead of the clock. The carry-propagate adds on the latest paths were therefore
built as ripple chains of full adders, while the same adds meet the clock in the runs of their
units alone. The path that first misses by that much has not been identified. Every unit of the
same tree met the clock alone (the table below and the audit sections), except the rasterizer
and the binner, which missed by 55 ps and 27 ps, so the misses of the whole builds do not come
from any one unit's own logic. The best figure of
a whole build remains the -97 ps of an earlier large run, taken before blending, hierarchical Z
and the present write-out were built.

.. list-table:: Units synthesized alone from the same tree (large build, ``make synth-unit``)
   :header-rows: 1

   * - Unit
     - Cells
     - Registers
     - Slack
   * - ``fsn_setup``
     - 234,434
     - 25,352
     - 21
   * - ``fsn_cbe``
     - 1,260,665
     - 211,882
     - 46
   * - ``fsn_zs``
     - 177,016
     - 24,246
     - 92
   * - ``fsn_wout``
     - 82,636
     - 16,613
     - 55
   * - ``fsn_tsched``
     - 49,112
     - 13,319
     - 0.3
   * - ``fsn_rast``
     - 343,894
     - 57,472
     - -55

The front-end units, ``fsn_bary`` and ``fsn_qord`` were run alone as part of the register audits,
whose sections give their figures before and after the changes.

The clipper was run alone (``make synth-unit UNIT=fsn_clip``) after its cut of self-crossing
polygons gained the separation tests and ``fsn_clip_poly`` was split into the plane, fan and ear
modules. It has 154,615 cells and 35,172 registers and meets the clock with 30 ps to spare. Its
latest path is a normalized-device multiply in ``fsn_clip_vertex``, outside the polygon logic.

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
     - 31,472
     - 8,498
     - 5,236
     - 30,209
     - 8,082
     - 5,015
   * - ``fsn_pa``
     - 52,702
     - 9,922
     - 9,459
     - 53,203
     - 9,922
     - 9,513
   * - ``fsn_clip``
     - 161,664
     - 39,642
     - 25,161
     - 162,040
     - 39,642
     - 25,239
   * - ``fsn_bin``
     - 132,063
     - 31,307
     - 28,588
     - 133,338
     - 31,363
     - 28,697
   * - ``fsn_pbm``
     - 34,548
     - 7,062
     - 5,381
     - 35,158
     - 7,062
     - 5,421
   * - ``fsn_axi``
     - 22,418
     - 4,574
     - 3,348
     - 22,556
     - 4,573
     - 3,364
   * - ``fsn_tsched``
     - 49,910
     - 13,281
     - 11,294
     - 48,056
     - 12,725
     - 11,006
   * - ``fsn_setup``
     - 240,170
     - 25,340
     - 36,354
     - 242,694
     - 25,308
     - 36,637
   * - ``fsn_rast``
     - 363,602
     - 57,517
     - 49,715
     - 123,679
     - 21,235
     - 16,759
   * - ``fsn_zs``
     - 174,922
     - 24,006
     - 41,459
     - 38,484
     - 4,656
     - 9,434
   * - ``fsn_qord``
     - 309,395
     - 84,963
     - 64,367
     - 63,556
     - 17,304
     - 12,193
   * - ``fsn_bary``
     - 172,565
     - 36,880
     - 31,530
     - 43,150
     - 9,230
     - 7,881
   * - ``fsn_cbe``
     - 1,248,935
     - 211,882
     - 262,561
     - 319,919
     - 55,961
     - 55,808
   * - ``fsn_wout``
     - 83,823
     - 16,613
     - 13,020
     - 76,297
     - 14,362
     - 11,550

The ten largest register groups of the large build, counted from its netlist by register name
with the generate indices folded, are these. Each array among them holds less than 4,096 bits,
so it stays in flops.

.. list-table::
   :header-rows: 1

   * - Registers
     - Unit
     - Group
   * - 32,504
     - ``fsn_cbe``
     - operands beside the binary32 blend pipeline of each bank (``u_float.side_q``)
   * - 14,080
     - ``fsn_rast``
     - hierarchical Z bounds (``u_hiz.bound_q``)
   * - 12,636
     - ``fsn_qord``
     - retiring FIFO of each lane (``u_retiring``)
   * - 10,660
     - ``fsn_qord``
     - pending FIFO of each lane (``u_pending``)
   * - 10,240
     - ``fsn_zs``
     - hierarchical Z candidates of each lane (``cand_q``)
   * - 9,712
     - ``fsn_qord``
     - read FIFO of each lane (``u_read``)
   * - 7,174
     - ``fsn_qord``
     - quad context of each lane (``u_context``)
   * - 6,280
     - ``fsn_cbe``
     - quad held for its targets in each bank (``held_q``)
   * - 5,824
     - ``fsn_cbe``
     - fixed-point blend sums of each bank (``u_fixed.sum_q``)
   * - 5,824
     - ``fsn_cbe``
     - fixed-point blend sums of each bank (``u_fixed.sum3_q``)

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
       are counted. Later, with three 24x8-bit partial products, 141 ps late in a synthesis of
       the advanced blend unit alone, between the first and the second stage.
     - The partial products are reduced to carry-save form in the second stage
       (``fsn_mul_tree``) and added once in the third. The latency is unchanged.
   * - ``fsn_setup_mul``
     - In the large build, ``back1_f_q`` of ``fsn_setup_plane`` through a fan-out tree of about
       130 ps and a 50x11-bit slice product to ``part_q`` of ``u_c`` (97 ps late). In the small
       build, the sum of the shifted slice products (``part_q`` to ``p_q`` of ``u_ey_dx`` in
       ``fsn_setup_edge``, 71 ps late).
     - ``fsn_mul_tree`` forms radix-4 partial products and reduces them with 3:2 counters to a
       sum and a carry word, which are registered. The second stage is one carry-propagate add.
       The latency is unchanged.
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
   * - ``fsn_tsched``
     - ``pass_i`` and ``ctrl_i`` through the header address product, the pool address adds and
       the pointer compares to ``rd_req_o`` and the block queue, 174 ps late alone
     - The pass and pool figures are registered at the unit's inputs, as they hold still
       through a render. The walk registers its header request, so a header read leaves a
       cycle later. Segment and state record addresses are added a cycle before their reads,
       and a segment shifts down one entry at a time instead of being read through a mux.
       The pool base is 4 KB aligned, so only its bits above 11 take part in a pool address.
   * - ``fsn_rast``
     - depth steps (``stage1_tri_q`` to ``stage2_depth_dy_q``), a 66-bit product in one
       stage, 211 ps late in the small build. Later the add of an x and a y step into a sample
       offset (``stage2_depth_step_x_q`` to ``stage3_depth_off_q``), 0.6 ps late under the
       margin in the small build. Later still that add, in four parts of 17 bits each built as a
       ripple, 1.2 ps late in the plain unit run.
     - Each step is a product of the coefficient and a constant odd factor, kept as sum and
       carry rows (``fsn_mul_tree``) and registered. The four rows of an x and a y step are
       reduced to two and added once in the next stage, in six parts of 12 bits over words
       padded to 72 bits, each part formed for both carries of the part below.
   * - ``fsn_rast_walk``
     - block test of the walk (``walk_by_q`` through the three edge sums of a block) to
       ``setup_ready_o``, 393 ps late in a unit run under the port budgets of the units. In the
       whole builds the same ready sets the stall of every stage of ``fsn_setup``.
     - A skid register in front of the load stage takes a triangle that arrives while the walk
       stalls, and ``setup_ready_o`` comes straight from a register that follows the skid. A
       triangle still enters the load stage in the cycle after its handshake. During an abort
       the skid is cleared and ready returns a cycle later.
   * - ``fsn_rast_lane``
     - three-input sums of the corner depth and the x and y sample offsets (``s2_depth_q`` to
       ``s3_depth_q``), 36 ps late under the margin
     - The rasterizer adds the x and the y offset of each of the 16 samples once for all lanes,
       so a lane adds one offset to its corner value. The edge offsets are added in the same
       way. The eight depth steps of each axis are registered a stage earlier as constant
       multiples of the coefficient, so that each depth offset is one add (952 more registers).
       The latency is unchanged.
   * - ``fsn_rast_walk``
     - group pick (``group_mask_q``) through the lane's first products to ``s1_interp_x_q``,
       35 ps late under the margin
     - The pick is held in a register of its own (``group_pick_q``), loaded with the mask.
   * - ``fsn_qord_lane``
     - ready of the colour back end (``retire_ready_i``) through the retire register to the
       late depth answers (``zs_rsp_ready_o``), 137 ps late under the unit budgets
     - The retire output holds a second quad, and a quad leaves the retiring queue when that
       spare place is free, so ``retire_ready_i`` reaches only the output registers. The
       latency is unchanged.
   * - ``fsn_cbe_fixed``
     - the remainder of the rounding division, from a product of the quotient and the channel
       maximum, whose width follows the format
     - The product is a shift and a subtract, as the maximum is 2^bits - 1. Not measured on its
       own path. The module met the clock alone with 23 ps to spare in the run described under
       Results under the unit budgets (111,713 cells, 12,154 registers).
   * - ``fsn_f32_mul``
     - last add of the product (``s2_sum`` to ``s3_product``), 7 ps late under the margin in
       ``fsn_pa``
     - The low 24 bits are added behind the multiplier tree and their carry is registered, so
       the last add has 24 bits. The latency is unchanged.
   * - ``fsn_top``
     - event outputs that follow a handshake in the same cycle (``item_ready_i`` to
       ``events_o`` of ``fsn_tsched``), through the event merge to the counters
     - The merged events are registered in the top. The counters see every event one cycle
       later.
   * - ``fsn_wout_load``
     - ready of the colour and depth buffer ports (``cbuf_req_ready_i``) through the output
       register of a reload to ``rd_data_ready_o``, 140 ps late under the unit budgets. After
       that change, ``rd_data_valid_i`` (51 ps late) and the formats of ``pass_i`` (93 ps late)
       to the same output.
     - The buffer words leave through a skid buffer (``fsn_skid``), so the ports' ready reaches
       only its registers. The read data ready no longer waits for its valid, and the format
       and layout of each surface are registered when the reload is accepted. The latency is
       unchanged.
   * - ``fsn_wout_crc``
     - data term of a beat (``align_data_q`` to ``term_q``), a 128-bit xor tree, 32 ps late
       under the unit budgets
     - Each 32-bit word of the beat is advanced alone into a register of its own, and the four
       are summed in the next stage. A pass ends one cycle later, which adds one cycle to every
       tile that is written, compared or skipped (``wout_large`` and ``wout_small``).
   * - ``fsn_cbe``, ``fsn_wout_fill``
     - clear flags of a quad row, from ``clear_target_i`` of the colour back end through the
       flag select to ``clear_flags_o``, 286 ps late in the small build under the unit budgets
     - The colour back end registers the flags, which then answer the row asked for a cycle
       earlier. The fill begins a row only once the row that it asks for has stood a cycle,
       and returns to row 0 at the end of a pass, so that the first row of the next pass is
       asked for before it starts. By the design, a row that takes one cycle costs one more, which
       no test measures. The rates of
       ``wout_large`` and ``wout_small`` are unchanged.
   * - ``fsn_bin``
     - the visit at the head of the visit queue through the tail and line lookups of
       ``fsn_bin_tile`` to ``err_valid_o`` (247 ps late) and ``events_o`` (27 ps late), and
       ``pass_i.header_base`` through the header window to ``rd_req_valid_o`` (79 ps late)
     - ``err_valid_o``, ``err_o`` and ``events_o`` are registered, so an overflow is logged and
       its entries are counted one cycle later. The header base is registered, as it holds
       still through a pass.
   * - ``fsn_bin_setup``
     - the halt of a failing visit (137 ps late) and then the ready of the manager
       (``pbm_req_ready_i``, 92 ps late) through the advance of the setup pipeline to
       ``triangle_ready_o``
     - The halt reaches setup from a register, so setup can take one more triangle in the cycle
       of a reservation failure. That triangle is handled as the triangles that were already in
       setup at the failure. A spare register takes a triangle that arrives while the pipeline stalls,
       and ``triangle_ready_o`` follows only that register, the halt and the pass end.
   * - ``fsn_bin_setup``
     - partial products of the edge values (``dx_q2`` and ``dy_q2`` to ``product_q3``, 85 ps
       late) and the difference of the two sums (``first_sum_q4`` to ``edge_q5``, 77 ps late)
     - Each product is formed at the width of its operands (27 x 15 and 27 x 13 bits) and then
       sign-extended, and the difference is a carry-select pair of halves. The latency is
       unchanged.
   * - ``fsn_cbe``
     - ``retire_valid_i`` and the quad position through the lane arbiter of each bank to
       ``retire_ready_o`` (78 ps late) and to ``status_o.idle`` (74 ps late), in the small build
       under the unit budgets
     - Each lane takes its retirement into a stage register, whose ready follows only that
       register and the bank's own state, and the idle flag reads the stage registers. Quad
       ordering retires every quad on the lane of its bank, so lane b feeds bank b and the
       arbiters are gone. A retirement reaches its bank one cycle later.
   * - ``fsn_cbe``
     - ``cbuf_req_i.buffer`` through the bank's check for a blend access to the same buffer to
       ``cbuf_req_ready_o``, 83 ps late in the small build under the unit budgets
     - Write-out reads a buffer only after its tile is handed over and loads one only before its
       tile starts, so its requests never meet the blend engine on one buffer. The port is
       ready in every cycle after the first one out of reset, and the check is an assertion of
       the bank. The read latency stays at one cycle, as write-out expects.
   * - ``fsn_rast_lane``
     - sample depth, the 68-bit sum of the quad corner and a sample offset (``s2_depth_q`` to
       ``s3_depth_q``), 16 ps late in the large build under the margin
     - The upper half is added for both carries of the lower half and picked by that carry. The
       latency is unchanged.
   * - ``fsn_wout_crc``
     - data term (``align_data_q`` to ``term_q``) and state update (``state_q`` to ``state_q``),
       119 ps late under the margin of 222 ps, built as chains of xor gates from the bytewise
       loop
     - The set of input bits of each output bit is worked out at elaboration, and each bit is the
       parity of its set, which synthesis builds as a balanced tree. The latency is unchanged.
   * - ``fsn_wout_read``
     - the surface state of the load (``con_surface_q``) to ``rd_data_ready_o``, 79 ps late under
       the margin of 222 ps
     - The read data enters a skid register of two entries, whose ready is a register. Read data
       reaches the load one cycle later.
   * - ``fsn_cbe``
     - the held quad of a bank (``held_q``) through the bank's input ready and the take of the
       stage register to ``retire_ready_o``, 175 ps late in the small build under the margin of
       222 ps
     - The stage register of each lane is a skid register of two entries, and
       ``retire_ready_o`` follows only its registers. A retirement still reaches its bank one
       cycle after it is taken.
   * - ``fsn_pa``
     - ``vertex_i`` through the sequence number compares to ``vertex_ready_o``, a path from an
       input of the block to an output, 143 ps late in the small build
     - A skid register of two entries takes the vertices, and ``vertex_ready_o`` follows only its
       registers. The vertex rules act on its head, one cycle later. The rate stays one vertex
       a clock (``geom_rate``).
   * - ``fsn_axi_rd``
     - the read hold through the clash compares and the arbiter to ``rd_req_ready_o``, 55 ps
       late under the margin of 222 ps
     - The ready follows the hold register alone, so a read client hands over at most one read
       every two cycles.
   * - ``fsn_setup_plane``, ``fsn_setup_edge``
     - Plane and edge product sums (``sum_q`` to ``p_q``) and a plane's vertex products to
       ``back4_plane_y_q``, 88 to 126 ps late in a least-period run of the small build
     - The multipliers leave their products in carry-save form, each plane sum reduces its rows in
       one stage and adds them over the next two, and the edge differences, area and gradient sums
       add a stage later. Setup's latency grows from 34 to 35 cycles.
   * - ``fsn_clip_area``, ``fsn_clip``
     - Fan corners to the area's edge vectors (``apex_q`` to ``delta_q``), 112 ps late in the same
       run
     - The picked corners are registered before the edge vectors, and the area products stay in
       carry-save form up to the difference. The fan area takes 4 clocks instead of 3.
   * - ``fsn_rast_walk``
     - ``load_q`` to ``walk_reach_q`` and ``walk_bx_q`` to ``walk_row_step_q``, 150 and 88 ps late
       in the same run
     - Each edge is stepped from registers at the current block and at the first block of its row,
       and a prepare stage between load and walk clips the pixel rectangle and forms the first
       block.
   * - ``fsn_rast_lane``
     - Three-input interpolant add (``s2_interp_q`` to ``s3_interp_q``), 343 ps late in a small
       build at 2,700 ps, and ``stage1_tri_q`` to ``s2_interp_q``
     - Each stage holds one add: the sum of the position products, then the plane constant, then
       the offset. The pixel offsets are formed once for all lanes, and the leading-zero count has a
       stage of its own. The lane takes 7 stages instead of 6.
   * - ``fsn_qord_lane``, ``fsn_qord_tags``
     - ``ctrl_i`` abort to ``zs_rsp_ready_o``, 115 ps late under the margin, and the free-tag pair
       test
     - A late quad leaves the retiring queue only into a free retire register, also in an abort. The
       two-free-tags test is a tree and the retirement index an OR of the one-hot grant.
   * - ``fsn_zs``
     - Fan-out of the bank pipeline's valid bits to ``zbuf_req_ready_o``, 59 ps late under the
       margin
     - The free flag of the write-out port is a register.
   * - ``fsn_cfe``
     - ``u_seq.phase_q`` to ``ctrl_o.abort`` and the error reports into the log, 102 ps late under
       the margin
     - ``ctrl_o`` phase, abort and ``render_partial`` come from registers of their own, error
       reports are registered before the log, the 48-bit totals add in three parts, and a draw
       header enters only an empty output register.
   * - ``fsn_cfe_regs``
     - ``psel`` and ``penable`` to ``prdata`` and ``pslverr``, an input-to-output path of the block
     - The read data and error are driven from the ready register.
   * - ``fsn_pbm_pack``
     - ``op_beat_q`` to the read address of the block-buffer macros, 662 ps late in a least-period
       run of the large build
     - The read address is a register a beat ahead that feeds the buffer directly.
   * - ``fsn_setup_sum``
     - upper half of a plane sum with the carry of its lower half (``back4_low_carry_q`` to
       ``back5_total_q``), 23 ps late in the large build, built as a ripple of about forty full
       adders. The edge gradients and the depth coefficients' products had the same form.
     - The two rows are added in four parts, whose sums, carries out and propagate flags are
       registered, and the carries between the parts are resolved after the register. No add
       is wider than 30 bits. The latency is unchanged.
   * - ``fsn_setup``
     - ``setup_ready_i`` through the enable of every pipeline register to ``item_ready_o``, 7 ps
       late under the margin
     - An input skid register takes an item that arrives while the pipeline stalls, and
       ``item_ready_o`` follows only that register, the reset release and the abort. The
       latency is unchanged.
   * - ``fsn_rast_lane``
     - the walk's pick through the quad position's fan-out and the position products of a lane
       (``group_bx_q`` to ``s1_interp_x_q``), 29 to 78 ps late in the large build, with the last
       add of each product built as a ripple of about 45 full adders
     - The position products of the edges, the depth and the interpolants are kept as sum and
       carry rows (``fsn_mul_tree``), and the four rows of an x and a y product are reduced to
       two and added in the next stage. The latency is unchanged.

The multiplier change was measured on ``fsn_setup`` from the large build. Areas are in square
micrometres, and slacks in picoseconds by the layout estimate.

.. list-table::
   :header-rows: 1

   * - Run
     - Cells
     - Registers
     - Area
     - Slack
   * - ``make synth-unit UNIT=fsn_setup``, slice products
     - 249,526
     - 31,418
     - 37,694
     - -0.4
   * - ``make synth-unit UNIT=fsn_setup``, carry-save products
     - 243,429
     - 29,468
     - 37,859
     - 12
   * - The same with ``SYNTH_SDC=syn/fsn_margin.sdc``
     - 243,320
     - 29,468
     - 37,851
     - 1, so 51 against the clock
   * - With three stage groups removed (below), ``SYNTH_SDC=syn/fsn_margin.sdc``
     - 231,722
     - 25,352
     - 35,886
     - 31, so 81 against the clock

With the carry-save products, the latest paths of the unit are the carry-propagate adds of the
second stage (``sum_q`` and ``carry_q`` to ``p_q``), which start at registers with a fan-out of
one or two.

The float multiplier was checked through ``fsn_pa``, which holds four of them.
``make synth-unit UNIT=fsn_pa SYNTH_SDC=syn/fsn_margin.sdc`` gave 53,565 cells, 9,922 registers
and an area of 9,506, and met the clock with 1 ps to spare, so 51 ps against the clock. Its
latest path is the carry-propagate add of a float multiplier (``s2_carry`` to ``s3_product``).
The advanced blend unit, where the miss was seen, has not been synthesized alone since.

Units that missed the clock alone
---------------------------------

Under the 660 ps budgets the rasterizer missed by 17 ps after its issue register was removed
(55 ps before), on the lane paths and on the path from the walk's block test to
``setup_ready_o``, and ``fsn_tsched`` met by less than 1 ps. Under the present unit budgets the
rasterizer meets with the margin in both builds, and ``setup_ready_o`` leaves from a register
with more than 50 ps to spare. The binner, which missed by 27 ps,
met by 48 ps after its audit. The present figures are under Results under the unit budgets.

Pipeline registers and storage
------------------------------

A pipeline register is kept only where the logic on its two sides would not fit in one cycle
together, and every storage array over 4,096 bits sits behind ``fsn_ram_1r1w`` or
``fsn_ram_1rw``. The register counts below are taken by register name from the netlist of
``make synth-unit UNIT=fsn_setup`` (large build), with the carry-save multipliers and before
any stage was removed.

.. list-table:: Register groups of ``fsn_setup``
   :header-rows: 1

   * - Group
     - Registers
     - Needed
   * - Input item and its copies beside the edge arithmetic (``front0_item_q`` to
       ``front4_item_q``)
     - 2,380
     - As a delay of five stages. The fields that only pass through could be written to the
       context ring from the first stage instead.
   * - Edge, area and gradient arithmetic, with its multipliers (``fsn_setup_edge``)
     - 4,199
     - Yes. Every stage holds a product, a wide sum or a compare, beside small copies such as
       ``depth0``.
   * - Context before the ring (``front5_ctx_q``)
     - 1,151
     - No. It was mostly a copy of the fourth stage, with only the flat rule computed behind
       it, and was removed (below).
   * - Area reciprocal (``fsn_setup_div``, 21 digit stages)
     - 3,323
     - Yes, one radix-4 digit per stage. The divisor and its triple are copied through every
       stage (2,000 registers).
   * - Context ring (32 entries)
     - none, in ``fsn_ram_1r1w``
     - Yes
   * - Ring read data (``read_ctx_q``, ``read_recip_q``)
     - 1,196
     - Yes, the read data of the macros.
   * - Vertex values (``ring_rdata``, ``q_man_q``, ``bary_q_q`` and their shifts)
     - 1,346
     - The products are needed. ``ring_rdata`` (866) only waits beside them.
   * - Plane multipliers (``sum_q``, ``carry_q``, ``p_q``)
     - 7,763
     - Yes, one half of a product per stage.
   * - Context copies beside the plane stages (``back1_ctx_q`` to ``back6_ctx_q``)
     - 3,415
     - As a delay. They could be read from the ring later instead.
   * - Plane sums, depth coefficients and their copies (``back1_f_q`` to ``back6_*``)
     - 3,239
     - The sums are needed. The copies of the last stage (888) only waited for the corner
       products, and were removed (below).
   * - Output register (``out_q``)
     - 1,414
     - No, removed (below).

Two stages of ``fsn_setup`` were removed, and its latency fell from 36 to 34 cycles with one
triangle per clock as before. The output register is gone, so the depth-plane sum at the end
feeds the rasterizer's load register directly. The corner products of the depth plane now
start from the rounded coefficients before they are registered, so the stage that only waited
for them is gone as well. The context ring is written from the fourth front stage, flat rule
included, and read one entry further back, so the context copy in front of it is gone too.
The area still enters the divider from its own register.

The unit then holds 25,352 registers (``make synth-unit UNIT=fsn_setup
SYNTH_SDC=syn/fsn_margin.sdc``), 6,066 fewer than before the multiplier change. Its latest
path to an output, from the corner products through the depth-plane sum to ``setup_o``, has
128 ps to spare in that run against the 660 ps output budget.

The delays that the table marks as movable to the context ring (up to about 5,500 registers)
are still in flops.

The units below were measured in the same way, each by its own run of ``make synth-unit
UNIT=fsn_NAME SYNTH_SDC=syn/fsn_margin.sdc`` on the large build (four lanes). A stage counts as
needed when the logic in front of it and the logic behind it would not fit in one cycle
together with the 50 ps of margin. This was judged from the operators on the two sides and the
path reports of the runs. Only the removed stages were checked by a run without them.

Barycentric interpolation
~~~~~~~~~~~~~~~~~~~~~~~~~

The reciprocals and multipliers of ``fsn_bary`` are the shared ``fsn_f32_recip`` and
``fsn_f32_mul``, four reciprocals and eight multipliers in each lane.

.. list-table:: Register groups of ``fsn_bary``
   :header-rows: 1

   * - Group
     - Registers
     - Needed
   * - Reciprocal digit stages (``stage_rem``, ``stage_quotient``)
     - 7,934
     - Yes, one radix-4 digit per stage.
   * - Divisor and its triple beside the digit stages (``stage_divisor``, ``stage_triple``)
     - 9,360
     - Yes while the digit recurrence is kept, because every stage subtracts them from its
       own remainder.
   * - Class and exponent beside the digit stages (``stage_class``, ``stage_exp``)
     - 2,677
     - As a delay. They could wait in a ring beside the recurrence.
   * - Reciprocal input and output (``s1_*``, ``last_*``, ``result_o``)
     - 1,761
     - Yes. Normalization comes in front of the recurrence, and rounding and packing behind
       it.
   * - Multiplier operands (``s1_*``)
     - 1,770
     - Yes. A subnormal operand is normalized in front of them.
   * - Multiplier carry-save form (``s2_*``)
     - 3,360
     - Yes. The partial-product tree and the 48-bit sum do not fit in one cycle.
   * - Product (``s3_*``)
     - 1,984
     - Yes. The 48-bit sum is the latest path of the unit.
   * - Normalized product and result (``s4_*``, ``result_o``)
     - 2,292
     - Yes, denormalization and then rounding.
   * - Numerator FIFO, head and bypass (``u_numerator_fifo``)
     - 2,140
     - No, removed (below).
   * - Payload FIFO, head and bypass (``u_payload_fifo``)
     - 1,396
     - Yes. ``fsn_fifo`` covers the read latency of its RAM with these two registers.
   * - Result FIFO, head and bypass (``u_result_fifo``)
     - 2,140
     - Yes, as for the payload.
   * - Credit count (``in_flight_q``)
     - 24
     - Yes

The numerators wait for a reciprocal of fixed latency (16 cycles). They are now written into a
RAM ring (``u_numerator_ring``) at every accept, and the ring is read 15 entries behind its
write pointer, which moves every cycle. The read data is therefore the numerator of the
reciprocal that leaves in the same cycle. The ring uses the same register-file macros as the
FIFO did, and latency and throughput are unchanged. The unit then holds 34,710 registers and
meets the clock with 17 ps to spare (10 ps before). Both figures are from ``make synth-unit
UNIT=fsn_bary SYNTH_SDC=syn/fsn_margin.sdc``.

The copies of the divisor, triple, class and exponent inside the reciprocal (12,037 registers)
are the largest remaining delay. Removing them needs a change of ``fsn_f32_recip``, which the
clipper and the colour back end also use, and has not been made.

Quad ordering
~~~~~~~~~~~~~

The run of ``fsn_qord`` met the clock with 12 ps to spare. Every array below holds less than
4,096 bits in each lane, so it stays in flops.

.. list-table:: Register groups of ``fsn_qord``
   :header-rows: 1

   * - Group
     - Registers
     - Needed
   * - Input skid buffer (``u_beat``)
     - 9,828
     - Yes. It registers ``beat_ready_o``, which would otherwise depend on the tags and FIFOs
       of every lane.
   * - Pending FIFO (``u_pending``, 6 entries of 535 bits)
     - 12,912
     - Yes, as storage for the round trip of the early depth test at one quad per cycle. The
       interpolants and handles only wait in it.
   * - Early answer FIFO (``u_answer``)
     - 424
     - Yes
   * - Depth request register (``op_q``) and outstanding count
     - 3,839
     - Yes, the registered request port.
   * - Dispatch register (``early_q``)
     - 2,184
     - Yes, the registered dispatch port behind the search for a free tag.
   * - Quad context store (``u_context``, 64 entries of 28 bits)
     - 7,298
     - Yes, storage.
   * - Read register and read FIFO (``u_read``, 3 entries of 1,214 bits)
     - 14,616
     - Yes. Three entries keep the selection at one quad per cycle across the read latency of
       the reorder RAM. The colours only wait in it.
   * - Retiring FIFO (``u_retiring``, 4 entries of 1,053 bits)
     - 16,880
     - Yes, as storage for the retirements that wait for the depth unit's answer. The colours
       only wait in it.
   * - Retire register (``retire_q``)
     - 4,212
     - Yes, the registered retirement port, which takes the depth unit's pass mask.
   * - Chain tails and pending counts (``tail_q``, ``pending_q``)
     - 7,168
     - Yes, tag table.
   * - State of each tag (``state_q``, ``gen_q``, ``head_q``, ``late_q``, ``buffer_q``,
       ``pos_q``, ``succ_q``, ``age_q``)
     - 5,136
     - Yes, tag table.
   * - Arbiters, error FIFOs and counters
     - 560
     - Yes

No group of ``fsn_qord`` is a pipeline stage that could go, so none was removed. The colours of
a quad are copied from the reorder RAM through the read FIFO and the retiring FIFO into the
retire register, which takes about 32,800 registers in the large build. They could stay in the
reorder RAM and be read at retirement if a tag were freed when the depth unit answers rather
than at issue. That changes the life of a tag and the number of tags in use, and has not been
done.

The tag table and the reorder storage of each lane now sit in modules of their own
(``fsn_qord_tags`` and ``fsn_qord_reorder``) with the logic unchanged. The run after that
split gave the same 305,115 cells, 85,057 registers and 12 ps of slack.

Rasterizer
~~~~~~~~~~

The run of ``fsn_rast`` missed the clock by 53 ps under the margin constraints, on the path from
the walk's block test to ``setup_ready_o``. The same tree missed by 55 ps on that path under
``syn/fsn.sdc`` (``make synth-unit UNIT=fsn_rast``). An earlier tree had met the clock by 7 ps,
a margin within the spread of the estimate.

.. list-table:: Register groups of ``fsn_rast``
   :header-rows: 1

   * - Group
     - Registers
     - Needed
   * - Load register (``load_q``)
     - 1,403
     - Yes. The clip to viewport, scissor and surface is computed behind it.
   * - Walk triangle (``walk_tri_q``)
     - 1,387
     - Yes. It holds the triangle for every block of the walk.
   * - Walk reach and steps (``walk_reach_q``, ``walk_col_step_q``, ``walk_row_step_q``)
     - 1,335
     - Yes. With the multiples of the edge gradients taken in advance, the block test needs
       one three-input add, and it is already on the latest control path.
   * - Group stage (``group_tri_q``, ``group_mask_q`` and the block position)
     - 1,397
     - Yes. It holds the groups of a block while the walk moves on.
   * - Issue register (``issue_tri_q``, ``issue_col_q``, ``issue_row_q``)
     - 1,395
     - No. It only copied the group stage and was removed (below).
   * - Triangle at the first lane stage (``stage1_tri_q``, ``stage1_depth_x3_q``,
       ``stage1_depth_y3_q``)
     - 1,511
     - Yes. The group stage may hold the next triangle by then.
   * - Sample offsets (``stage2_*``)
     - 2,794
     - Yes, the products of the gradients with the sample offsets.
   * - Beat fields beside the lanes (``stage_beat_q``, five stages)
     - 700
     - As a delay. The unit has no RAM that could hold them.
   * - Lane stage 1 (position times gradients)
     - 1,536
     - Yes, a multiply.
   * - Lane stage 2 (edges and planes at the quad corner)
     - 1,869
     - Yes, three-input adds of up to 100 bits.
   * - Lane stage 3 (sample coverage, sample depths, pixel interpolants)
     - 7,802
     - Yes, three-input adds. The depth add is the latest path of the lanes.
   * - Lane stage 4 (depth clamp, interpolant magnitudes)
     - 8,009
     - Yes, a 100-bit negation.
   * - Lane stage 5 (normalization, depth range per pixel)
     - 6,502
     - Yes, a leading-zero count and a shift.
   * - Lane output (``quad_q``, ``low_q``, ``high_q``)
     - 5,152
     - Yes. Rounding to binary32 comes in front of it and the hierarchical Z test behind it.
   * - Hierarchical Z bounds (``bound_q``, 32 entries of 110 bits in each lane)
     - 14,080
     - Yes, storage that is read in the output cycle.
   * - Registered tightenings (``tight_q``)
     - 468
     - Yes, because a tightening taken from the port missed the clock (Results).
   * - Clear bound, held decision, counts and control
     - 132
     - Yes

The lanes now take the picked group's position and the group stage's triangle directly, so the
issue register is gone and the rasterizer's latency is one cycle shorter. The unit then holds
56,077 registers. It misses the clock by 9 ps under the margin constraints, on a sample-depth
add of the lanes, and by 17 ps under ``syn/fsn.sdc``, on the depth range of the lanes, where it
missed by 53 ps and 55 ps before. The path from the pick into the first lane stage is not among
the latest paths that either run lists. The split of ``fsn_rast`` into ``fsn_rast_walk`` and
``fsn_rast_cull`` left the netlist as it was, with the same cells, registers and area under
``syn/fsn.sdc``.

In the whole large build (``make synth-large``), the walk's block test also reaches the read
address of the setup unit's context ring through ``setup_ready_o``.

Register audit of the front end
-------------------------------

The register groups of the six front-end units were counted by name from the netlists of
``make synth-unit UNIT=fsn_NAME SYNTH_THREADS=1`` (large build, ``syn/fsn.sdc``), on the
design before the changes described below. The ``fsn_axi`` run already had the change to
``fsn_axi_rd`` that keeps its client index within its arrays, which adds or removes no
register. A stage
is needed when the logic on its two sides would not fit in one cycle of 2,222 ps with the
50 ps of the margin check.

.. list-table:: Unit runs before the changes
   :header-rows: 1

   * - Unit
     - Cells
     - Registers
     - Area
     - Slack
   * - ``fsn_cfe``
     - 34,286
     - 8,570
     - 5,570
     - 10
   * - ``fsn_pa``
     - 53,520
     - 9,922
     - 9,501
     - 3
   * - ``fsn_clip``
     - 162,652
     - 39,642
     - 25,255
     - 17
   * - ``fsn_bin``
     - 131,943
     - 31,307
     - 28,807
     - -27
   * - ``fsn_pbm``
     - 34,304
     - 7,062
     - 5,317
     - 29
   * - ``fsn_axi``
     - 22,940
     - 4,624
     - 3,406
     - 33

The earlier figures of 51,000 registers for the clipper and 29,000 for primitive assembly
were taken before the FIFOs over 4,096 bits moved into RAM macros. Both queues named in the
largest groups above (``u_queue`` of ``fsn_clip`` and of ``fsn_pa``) are now in
``fsn_ram_1r1w``, and only their head and write-through registers remain in flops.

.. list-table:: Register groups of ``fsn_clip``
   :header-rows: 1

   * - Group
     - Registers
     - Needed
   * - Float stages of the three projection lanes (``u_ndc_*``, ``u_scale_*``, ``u_offset_*``,
       ``u_snap_*``)
     - 8,584
     - Yes. Each stage holds part of a product, a sum or a shift.
   * - Reciprocal of w in each lane (``u_recip``, 16 stages)
     - 4,074
     - Yes, one digit group per stage. The divisor and its triple are copied through every
       stage.
   * - Vertex x, y and z beside the reciprocal (``u_xyz``, 16 stages)
     - 4,608
     - As a delay. Each lane holds 1,536 bits, below the RAM limit, so it stays in flops.
   * - 1/w and window z beside the later stages (``u_inv_w``, ``u_z``)
     - 2,304
     - As a delay, as above.
   * - Item fields beside the lanes (``u_meta``, 36 stages)
     - 4,245
     - As a delay. At 4,212 bits it was over the RAM limit. It now sits in a RAM ring
       (below).
   * - Item copies beside the area products (``delta_meta_q`` to ``area_meta_q``)
     - 476
     - No. Removed (below).
   * - Vertex copies beside the area products (``delta_vertex_q`` to ``area_vertex_q``)
     - 1,320
     - As a delay of four stages. The vertices go to the output queue with the area decision.
   * - Area arithmetic (``delta_q``, ``partial_*_q``, ``product_q``, ``area_*_q``)
     - 345
     - Yes. Each stage holds a difference, a half product, the full product or the compare.
   * - Polygon storage (``polygon_q``, ``snapped_q``, ``distance_q``)
     - 5,328
     - Yes. Two polygons of 9 vertices are cut in place, and the snapped fan is compacted in
       place. Each array is below the RAM limit.
   * - Edge cut (``u_cut``, with its reciprocal)
     - 3,238
     - Yes
   * - Other polygon logic (``u_fan`` with its area unit and ear clipping, ``u_out`` and the
       control state)
     - 2,259
     - Yes. The figure was taken before the apex search kept the area signs of its ray pairs
       (56 bits in use) and ear clipping the corners of the sub-triangles it has sent (72 bits).
   * - Output queue head and write-through (``u_queue``)
     - 928
     - Yes. The queue of 28 entries is in RAM macros.
   * - Output register (``triangle_o``)
     - 647
     - Yes. The queue head and the polygon output are merged into it.
   * - Clipping jobs (``u_job``) and depth range (``u_depth_range``)
     - 1,082
     - Yes
   * - Other control and constants
     - 204
     - Yes

.. list-table:: Register groups of ``fsn_bin``
   :header-rows: 1

   * - Group
     - Registers
     - Needed
   * - Triangle beside the setup arithmetic (``triangle_q`` of ``fsn_bin_setup``, 7 stages)
     - 4,529
     - As a delay. Over the RAM limit, and now in a RAM ring (below).
   * - Setup arithmetic (``fsn_bin_setup``)
     - 3,462
     - Yes. Each stage holds a difference, a product half, a sum or the walk descriptor. The
       unit misses the clock on its sum of partial products (``first_sum_q4`` to
       ``edge_q5``).
   * - Open lines of 64 tile lists (``line_*`` of ``fsn_bin_lines``)
     - 10,374
     - Yes, as storage. Nine arrays of at most 2,048 bits each, so each is below the RAM
       limit. The lines are read at three indices in a cycle (visit, flush scan and merge) and
       written in the visit's own cycle, which a one-port macro cannot serve.
   * - Tail cache valid bits (``tail_valid_q`` of ``fsn_bin_tail``)
     - 1,024
     - Yes. The tail entries themselves are in ``fsn_ram_1r1w``.
   * - Header fetch (``u_fetch``)
     - 2,761
     - Yes. Its returned header data waits here for the merge.
   * - Item queue (``fsn_bin_items``), spare buffer list (``fsn_bin_buffers``) and control of ``fsn_bin_tile``
     - 2,000
     - Yes
   * - Merge stage (``u_merge``)
     - 2,112
     - Yes. It holds the write that waits for a neighbouring header.
   * - Walk queue and walk (``u_walks``, ``u_walk``)
     - 2,470
     - Yes. The walk steps one tile per cycle from its registered edges.
   * - Answers of the manager (``answer_q``) and visit queue
     - 808
     - Yes
   * - Block writer and burst queue (``u_write``, ``u_burst``)
     - 1,704
     - Yes
   * - Other control
     - 63
     - Yes

.. list-table:: Register groups of ``fsn_pa``
   :header-rows: 1

   * - Group
     - Registers
     - Needed
   * - Float multipliers and adders of the determinant test (``fsn_pa_det``)
     - 5,937
     - Yes. Each stage holds part of a product or a sum.
   * - Vertex values beside the determinant arithmetic (``u_carry_*``)
     - 1,462
     - As a delay of 11 stages, in three pieces below the RAM limit.
   * - Triangle queue head and write-through (``u_queue``), decision queue
     - 1,139
     - Yes. The queue is in RAM macros.
   * - Output register (``prim_o``)
     - 502
     - It is a copy of the queue head. It was kept, because without it ``prim_valid_o`` would
       follow the abort and the cull decision in the same cycle, and a transfer that waits
       for ready must not be withdrawn.
   * - Assembly state (``stage_q``, ``hub_q``, ``older_q``, ``newer_q``)
     - 705
     - Yes. They hold the vertices that strips and fans reuse.
   * - Vertex skid (``u_vertex_skid``, ``drop_q``, ``presented_drop_q``), added after this count
     - 359
     - Yes. Two vertices of 177 bits, two flags and a count of two bits, so that
       ``vertex_ready_o`` comes from a register and an abort drops the vertices it held.
   * - Other control
     - 177
     - Yes

.. list-table:: Register groups of ``fsn_pbm``
   :header-rows: 1

   * - Group
     - Registers
     - Needed
   * - Write jobs (``job_queue_q``, 8 entries)
     - 2,087
     - Yes
   * - Index records of the open blocks (``index_q``, two banks)
     - 1,472
     - Yes, as storage. Each bank is 1,024 bits.
   * - Current and previous vertices (``vertex_q``, ``previous_q``)
     - 1,269
     - Yes. Shared vertices of strips and fans are found by comparing with them.
   * - Render state and its record (``render_q``, ``record_data_q``)
     - 928
     - Yes. The record holds still while it is packed, and the next triangle may load a new
       state.
   * - Packer and burst staging (``u_pack``, ``u_burst``, ``u_rsp``)
     - 1,118
     - Yes
   * - Other control
     - 188
     - Yes

.. list-table:: Register groups of ``fsn_cfe``
   :header-rows: 1

   * - Group
     - Registers
     - Needed
   * - Versioned state table (``table_q`` of ``fsn_cfe_slots``, 8 sets)
     - 4,352
     - Yes, as storage. It is over the RAM limit and stays in flops, because every unit reads
       all eight sets at once through its ``state_i`` port.
   * - Pass descriptor and state set being parsed (``pass_q``, ``state_q``)
     - 1,528
     - Yes
   * - Error log entries (``log_q``)
     - 848
     - Yes
   * - Counters and their totals (``fsn_cfe_counters``)
     - 940
     - Yes
   * - Input skid buffer, registers, sequencer and slot counts
     - 902
     - Yes

.. list-table:: Register groups of ``fsn_axi``
   :header-rows: 1

   * - Group
     - Registers
     - Needed
   * - Addresses of the outstanding reads (``u_addr_fifo`` of each client)
     - 1,639
     - Yes. The address of a failing burst is logged with its error.
   * - Pending writes seen by the read hold (``entry_*_q``)
     - 1,600
     - Yes
   * - Read hold and AR register (``hold_q``, ``ar_o``)
     - 195
     - Yes
   * - Skid buffers of R and W (``u_r_skid``, ``u_w_skid``)
     - 568
     - Yes. They register ready towards the bus.
   * - Write order, AW and slot FIFOs, errors and counts
     - 622
     - Yes

No stage of ``fsn_cfe``, ``fsn_pbm`` or ``fsn_axi`` could be removed, since each of their
groups is state, storage or a handshake register.

Two delays over the RAM limit moved into RAM rings, and the latency of both units is
unchanged:

* The item fields of ``fsn_clip`` wait in a ring of 64 entries in ``fsn_ram_1r1w`` until the
  area decision, four stages past the projection lanes, so the four item copies beside the
  area products are gone. ``fsn_pa_delay`` now keeps any delay over 4,096 bits in such a
  ring, which writes one entry and reads the entry of ``DEPTH - 1`` cycles before in every
  cycle. The projection flag that starts a polygon vertex has a delay of its own to the first
  area stage.
* The triangle copy of ``fsn_bin_setup`` waits in a ring of 8 entries in ``fsn_ram_1r1w``.
  Each advance of the stage pipeline writes one entry. The entry of the last stage is read
  in every cycle, because the macro does not hold its read data, and kind, slot and draw id
  stay in a narrow flop pipeline for the stage controls.

.. list-table:: Unit runs after the changes
   :header-rows: 1

   * - Run
     - Cells
     - Registers
     - Area
     - Slack
   * - ``make synth-unit UNIT=fsn_clip SYNTH_SDC=syn/fsn_margin.sdc``
     - 153,686
     - 35,005
     - 24,158
     - 51, so 101 against the clock
   * - ``make synth-unit UNIT=fsn_bin``
     - 119,317
     - 26,854
     - 27,914
     - 48
   * - ``make synth-unit UNIT=fsn_bin SYNTH_SDC=syn/fsn_margin.sdc``
     - 120,245
     - 26,854
     - 27,944
     - 36, so 86 against the clock
   * - ``make synth-unit UNIT=fsn_cfe SYNTH_SDC=syn/fsn_margin.sdc``
     - 34,402
     - 8,570
     - 5,575
     - 4, so 54 against the clock
   * - ``make synth-unit UNIT=fsn_axi SYNTH_SDC=syn/fsn_margin.sdc``
     - 22,210
     - 4,632
     - 3,378
     - 56, so 106 against the clock

The runs of ``fsn_cfe`` and ``fsn_axi`` include only the bounded index reads. The clipper
lost 4,637 registers and the binner 4,453. The ring of the clipper takes two
``fakeregfile_64x64`` macros and the ring of the binner 15 ``fakeregfile_32x46`` macros, which
the areas include. The latest path of the clipper is now the area product of the polygon
(``u_area.high_q`` to ``product_q``). The binner, which missed the clock by 27 ps before, now
meets it. Its latest path under the margin is again a sum of partial products of the
setup (``first_sum_q4`` to ``area_q5``). The removed triangle copy shared the stage enable of
that path, but the reason for the gain was not traced further.

Not changed, and still open:

* The versioned state table of ``fsn_cfe`` (4,352 bits) is a storage array over the RAM limit
  in flops. Moving it needs a copy or a read port of the table for each unit that reads a
  set.
* The open lines of ``fsn_bin_lines`` hold 10,374 bits in flops as nine arrays, each below the
  limit.
* The delays of the projection lanes of ``fsn_clip`` (6,912 registers) and of the
  determinant test of ``fsn_pa`` (1,462 registers) stay in flops, as each of them is below
  the RAM limit. Whether a ring in a register-file macro would take less area was not
  measured.

Register audit of the back end
------------------------------

The register groups of ``fsn_cbe``, ``fsn_wout``, ``fsn_zs`` and ``fsn_tsched`` were counted in
the elaborated builds (``make registers-large``, ``make registers-small``), as register bits
before synthesis removes the bits that nothing reads. A ``make synth-large`` of the design just
before the audit, whose logic the later module splits do not change, gives the synthesized
counts beside them, read from its netlist by register name. That run missed the clock by 854 ps,
so its timing and area stand for a relaxed clock, but its registers do not depend on it. In it
the colour back end took 262,561 of the build's 587,500 square micrometres and 211,882 of its
571,489 registers. The figures of the whole-build synthesis in Results were taken before
blending, hierarchical Z and the present write-out were built. No register was removed by this
audit. The list reader was pipelined after the audit. Its two rows in the tile scheduler's table
give the declared widths and the counts in the netlist of ``make synth-unit UNIT=fsn_tsched``,
and the tile scheduler's totals below were not counted again.

.. list-table:: Register bits by unit
   :header-rows: 1

   * - Unit
     - Large, elaborated
     - Large, synthesized
     - Small, elaborated
   * - ``fsn_cbe``
     - 241,641
     - 211,882
     - 64,584
   * - ``fsn_zs``
     - 24,306
     - 24,006
     - 4,726
   * - ``fsn_wout``
     - 18,194
     - 16,613
     - 15,953
   * - ``fsn_tsched``
     - 15,452
     - 13,281
     - 15,452

.. list-table:: Largest register groups of the colour back end, large build
   :header-rows: 1

   * - Group
     - Elaborated
     - Synthesized
     - Needed
   * - Binary16 blend pipeline of each bank (``u_float``), arithmetic
     - 4 x 26,166
     - 89,256
     - Yes. Each bank holds 40 binary32 adders (24 of them form one minus a factor operand),
       32 binary32 multipliers, 16 roundings to binary16 and 40 exact widenings, so the large
       build holds about 290 adders and multipliers. They take one pixel (four samples) per
       clock, which is what the four clocks per blended RGBA16F quad and target of Color update
       rate in Render numerics need, because the bank spends those clocks on its two reads and
       two writes. With two samples per clock the unit would need half of them, and such a
       quad would take eight clocks. No requirement fixes the RGBA16F rate, so that is a choice
       for the specification, and it was not made here. The four one-minus adders of the blend
       constant could be replaced by one computation per pass, which would save 16 adders of
       the large build.
   * - Operands beside the blend pipeline (``u_float.side_q``, 21 stages)
     - 4 x 10,143
     - 32,504
     - In part. The source and destination are read again at the last stage for the write mask
       and the minimum and maximum equations. The blend constant is read last at stage 6, so
       synthesis drops its 14 later copies (1,792 bits a bank).
   * - Fixed-point blend pipeline (``u_fixed``)
     - 4 x 12,744
     - 48,651
     - Yes. Each of its four stages holds the products or sums of 16 samples and 4 channels,
       and the stored word travels beside them for the write mask.
   * - Quad held for its targets, results and destination words (``held_q``, ``result_q``,
       ``float_word_q``, ``dest_low_q``, ``dest_high_q``)
     - 4 x 4,642
     - 17,032
     - Yes. A quad is updated one target after the other, and an RGBA16F quad word is read and
       written as two halves.
   * - Serial path to the advanced unit (``u_serial``)
     - 4 x 2,324
     - 8,852
     - Yes, one quad of samples on its way to the advanced unit and back.
   * - Clear flags (``cleared_q``)
     - 2,048
     - 2,048
     - Yes, one bit per quad, target and buffer.

.. list-table:: Largest register groups of write-out, large build
   :header-rows: 1

   * - Group
     - Elaborated
     - Synthesized
     - Needed
   * - RGBA16F resolve (``u_fill.u_resolve``), 8 channels of 4 widenings, 3 binary32 adds and a
       rounding
     - 8,487
     - 7,207
     - Yes. A 128-bit beat holds two RGBA16F pixels, so 8 channels a clock keep write-out at
       one beat per clock.
   * - First pixel row of a reload (``u_read.u_load.first_row_q``)
     - 4,096
     - 4,096
     - Yes. A quad word needs both pixel rows, and memory returns them one after the other.
       The array is exactly at the 4,096-bit limit, so it stays in flops.
   * - Row gathering of the fill (``spread_q``, ``fixed_q``, ``lower_q``, ``gather_q``)
     - 2,304
     - 2,304
     - Yes, one quad row of beats in the order the row store takes them.
   * - Drain to the AXI master (``u_drain``)
     - 1,247
     - 1,042
     - Yes, burst and beat queues and the CRC.

.. list-table:: Largest register groups of the depth unit, large build
   :header-rows: 1

   * - Group
     - Elaborated
     - Synthesized
     - Needed
   * - Hierarchical Z fold of each bank (``u_hiz``)
     - 4 x 3,100
     - 12,400
     - Yes. One candidate for each of the 32 blocks of a bank (16 blocks of each buffer), and a
       tile start clears the 16 of its buffer in one cycle. The candidates stay below the
       4,096-bit limit.
   * - Test pipeline of each bank (``s1_q``, ``s2_q``, ``s3_word_q``, ``port_rdata_o``)
     - 4 x 2,549
     - 10,060
     - Yes. Each stage holds a 640-bit quad word or its request.
   * - Write-out port slot (``slot_q``)
     - 650
     - 650
     - Yes, one quad word from write-out or reload while its bank is busy.

.. list-table:: Largest register groups of the tile scheduler, large build
   :header-rows: 1

   * - Group
     - Elaborated
     - Synthesized
     - Needed
   * - Render-side state cache (``u_list.u_slots``)
     - 4,490
     - 4,490
     - Yes. Eight state versions can be in flight, one record each.
   * - Records towards the list reader (``u_fetch.u_records``, 16 entries)
     - 2,590
     - 1,182
     - Yes, the records fetched ahead of the reader. The 128-bit header field of a record is
       read only in part, and synthesis keeps only the bits that are read.
   * - Block spans and their ranges (``u_fetch.u_snoop``)
     - 2,224
     - 2,147
     - Yes. The span queue has one entry for each block read in flight, and the range queue
       one for each block that fits in the block beat buffer.
   * - Index banks of the list reader (``u_list.index_q``)
     - 2,496
     - 2,208
     - Yes, the 32 index records of each of the three entries in the reader. The top bit of
       each vertex index is never read, since a block holds at most 96 vertex records.
   * - Triangle queue of the list reader (``u_list.u_queue``)
     - 1,941
     - 1,940
     - Yes, three triangles, so that the emitter sends one a clock while setup takes one.
   * - Block and vertex read queues and the segment (``u_blocks``, ``u_vertices``,
       ``segment_data_q``)
     - 1,945
     - 1,817
     - Yes, the queued block and vertex reads and the 64-byte segment being walked.

Timing exceptions
-----------------

.. list-table::
   :header-rows: 1

   * - Exception
     - Reason
   * - ``set_false_path -from [get_ports rst_ni]``, in the constraints of the whole builds only
     - The block's ``rst_ni`` is asserted asynchronously and reaches only the reset synchronizer,
       so the port has no timing relation to ``clk_i``.

The release of the synchronized reset into the reset registers of the block is timed in the
layouts of the units, which are the only runs with a buffered reset net. There the unit's
``rst_ni`` is the synchronizer's output and carries the input delay of a registered port
(550 ps, ``syn/fsn_unit.sdc``), and the sign-off checks recovery and removal at both corners
(:doc:`layout`). The timing of a whole build's netlist leaves recovery and removal out, because
its reset net is not buffered before layout, so the wire from the synchronizer to each unit is
timed in no run.

No other exception is set, and the clock is never relaxed to meet a path.
