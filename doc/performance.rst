Performance
===========

A tile is rendered by a chain of units that work on different tiles at the
same time. The list fetch reads the tile's header, its segments, the index
records of its entries and their vertex spans. The list reader turns them into
triangles for setup, the rasterizer emits quads, the depth unit tests them
early, the shader returns the visible ones, and the color back end retires
them. Write-out then moves the finished tile to memory. A tile holds one of the
two buffer pairs (color with depth and stencil) from its ``RITEM_TILE_START``
until write-out releases it, so each pair must turn around within two tiles'
time for the rasterizer never to wait for a buffer.

Quad-rate workload
------------------

The workload and its checks are given in :doc:`test_plan` (Quad rate). Each of
its eight layers covers a tile with two triangles, and the quads on their
shared diagonal are rasterized for both, so a tile has 576 quads in the small
build and 2,176 in the large one. The rasterizer issues one group of quads a
cycle (2x2 quads in the large build, one quad in the small one), and a
triangle pair takes 72 groups in both builds, because the groups on the
diagonal are issued for both triangles. That is 576 rasterizer cycles a tile,
and the targets of 0.9 and 3.6 quads per clock allow 640 and 604 cycles. Two
figures are reported:

* the sustained rate, the quads dispatched plus those killed early, divided by
  the cycles from the first dispatch of the pass to its last retirement;
* the whole-pass rate, the same quads divided by the cycles from the first read
  of the pool to the last AXI response of the pass.

The sustained rate is the one held against the targets. It leaves out the first
tile's four dependent list reads and the last tile's write-out, and the scene
must be large enough that these two ends together stay below 5% of its window,
which the test checks.

Measured rates
--------------

.. list-table:: Quad rate on the 10 x 8 tile scene with seed 1
   (``make test TESTS="tb_rate_large tb_rate_small"``)
   :header-rows: 1

   * - figure
     - target
     - large
     - small
   * - sustained, quads per clock
     - 3.6 and 0.9
     - 3.769
     - 0.997
   * - whole pass, quads per clock
     -
     - 3.606
     - 0.961
   * - cycles outside the sustained window, share of it
     - below 5%
     - 4.5%
     - 3.7%
   * - mean cycles from tile start to tile start
     - 604 and 640
     - 582
     - 578

Both builds meet their targets, with write-out's budget at 32 writes. The
rasterizer needs 576 cycles a tile in both builds, because the groups on the
shared diagonal are only partly covered, so a triangle pair takes 72 groups,
and the tiles now follow each other at that pace. The image is checked against
the model in every run.

Write-out bandwidth
-------------------

Write-out sends every pixel row of a tile's surface as one burst, so a per-sample RGBA16F row
is a burst of 1,024 bytes (large) or 512 bytes (small), and up to 32 such bursts can await
their responses. The scene ``wout_rate`` (:doc:`test_plan`) measures the bandwidth on the
write data channel with every render target of the build in that format.

.. list-table:: Write bandwidth on per-sample RGBA16F targets at memory latency 100 to 400,
   seed 1 (``make test TESTS="tb_wout_rate_large tb_wout_rate_small"``)
   :header-rows: 1

   * - figure
     - target
     - large
     - small
   * - bytes a clock over the pass
     - 14.4
     - 15.88
     - 15.48
   * - bytes a clock over a tile, mean and lowest
     - 14.4
     - 15.90 and 15.90
     - 15.74 and 15.74

Both builds meet the target with write-out's budget of 32 writes outstanding. With a budget of
16 they gave 15.88 and 15.34 over the pass, so 16 bursts of a row already cover the memory
latency. The scene covers 6 large and 24 small tiles.

Tile timeline
-------------

The testbench records, for every tile, the cycle at which its tile record is
offered to the list reader, its tile start, its first and last quad beat into
the ordering unit, its last retirement, the start of its write-out and the
release of its buffers. The tables give the means over every tile but the
first, and the stalls summed over the pass, on a scene of 6 x 4 tiles with
seed 1 (``make test TESTS="tb_rate_large tb_rate_small"``). The first column is
the design with segment chains read one tile at a time and 16 writes in flight
for write-out, the others the design described below. The large build was not
timed before the change.

.. list-table:: Mean cycles a tile
   :header-rows: 1

   * - step
     - small, before
     - small
     - large
   * - tile start to first quad
     - 308
     - 423
     - 272
   * - first to last quad
     - 665
     - 653
     - 681
   * - last quad to last retirement
     - 8
     - 8
     - 8
   * - write-out
     - 266
     - 85
     - 355
   * - tile start to buffer release
     - 1,249
     - 1,170
     - 1,317
   * - tile to tile
     - 795
     - 656
     - 688
   * - first tile, tile record to first quad
     - 1,202
     - 1,002
     - 1,162

.. list-table:: Stall cycles by cause over the pass
   :header-rows: 1

   * - cause
     - small, before
     - small
     - large
   * - fetch waiting for a segment read
     - 18,913
     - 647
     - 848
   * - list reader waiting for vertex data
     - 9,069
     - 12
     - 19
   * - list reader holding an item that setup does not take
     - 4,168
     - 9,861
     - 10,292
   * - ordering unit unable to take a quad, summed over lanes
     - 1,555
     - 1,872
     - 2,547
   * - tile record held because both buffer pairs are busy
     - 0
     - 0
     - 455
   * - write-out holding a burst address at its transaction budget
     - 4,305
     - 0
     - 1,948

.. list-table:: Rates on the 6 x 4 tile scene, quads per clock
   :header-rows: 1

   * - figure
     - small, before
     - small
     - large
   * - sustained
     - 0.742
     - 0.893
     - 3.215
   * - whole pass
     - 0.667
     - 0.804
     - 2.851

Read one tile at a time, the two segments of a tile cost two memory latencies
of up to 400 cycles in series, since each segment holds the pointer to the next
and the scheduler's reads return in order. The fetch spent nearly the whole
pass waiting for them, and the list reader then waited for the vertex spans
behind them. The time a tile was about the same in both builds for that reason.
Once the chains are read ahead, the list reader waits for setup instead, and
the rasterizer with the ordering unit behind it is the slowest step, at 653 and
681 cycles a tile against 576.

The ordering unit and the rasterizer then lost two more amounts, which are
now removed.

* The first layer of a tile has more visible quads than the build has tags
  (272 against 256, and 72 against 64), so its last quads wait for the first
  returns of the shader, 50 cycles or more. The quads of the next layers, which
  the early test kills, used to wait behind them. They now leave at the early
  stage while the visible quads wait in the hold queue (:doc:`quad_ordering`,
  Tags).
* The rasterizer lost a few cycles at the start of some triangles. The walk
  tests one 8x8 block a cycle and used to hand every live block straight to the
  group stage, so the empty blocks at the end of one triangle and at the start
  of the next left the group stage idle (see Rasterizer walk).

.. list-table:: Mean cycles a tile and stalls on the 10 x 8 tile scene with
   seed 1 and write-out's budget at 16, before and after these two changes
   (``make test TESTS="tb_rate_large tb_rate_small"``)
   :header-rows: 1

   * - figure
     - large, before
     - large
     - small, before
     - small
   * - first to last quad
     - 684
     - 575
     - 647
     - 577
   * - tile to tile
     - 759
     - 745
     - 650
     - 580
   * - write-out
     - 726
     - 750
     - 274
     - 303
   * - beat held by the ordering unit, over the pass
     - 6,166
     - 2
     - 5,719
     - 158
   * - sustained rate, quads per clock
     - 2.883
     - 2.937
     - 0.892
     - 0.996

Rasterizer walk
---------------

The walk tests one 8x8 block of the triangle's bounding box a cycle, and the
group stage issues one group of a live block a cycle. Live blocks pass from
the walk to the group stage through a queue of four blocks, and go straight
to the group stage when the queue is empty. The walk therefore steps over
empty blocks while the group stage issues the groups of earlier ones, and the
first group of a triangle follows the last group of the previous triangle in
the next cycle. A queued block carries no triangle. The first block of each
triangle is marked, and the walk keeps its triangle until the group stage has
taken that block, so at most two triangles are in the walk and group stages at
once. On the rate scene the rasterizer issues a group in every cycle of a
tile (``raster_rate_large`` measures 17,408 quads of tile-sized triangle pairs
in 4,638 cycles, where 4,608 is the least).

List reader
-----------

The list reader works on three consecutive entries of a tile at once, in a
block stage, a loader and an emitter. The block stage takes an entry record
and the block's beats, writes the index records into one of three index banks
and keeps the span of the masked triangles. The loader takes the entry from
the block stage, finds the block's state record in the state cache or reads
it, and cuts the vertex span into one half of the vertex table. It then hands
the half to the emitter and goes on with the next entry in the other half.
The emitter takes the triangles of its half in mask order, reads the three
vertex records of a triangle in one cycle from three copies of the vertex
table, and places the triangle in a queue from which setup takes it. A read is
issued only when the queue has room for it and for the read in flight, so the
emitter sends one triangle a clock for as long as setup takes one.

.. list-table:: List reader storage
   :header-rows: 1

   * - Store
     - Size
     - Kind
   * - Index banks
     - 3 banks of 32 records of 26 bits
     - flops
   * - Vertex table
     - 3 copies of 2 halves of 96 records of up to 26 bytes
     - RAM
   * - Triangle queue
     - 3 triangles
     - flops

The block beats of one entry are taken while the loader waits for the vertex
beats of the one before, so the loader needs about one cycle for each vertex
beat and a few more an entry, plus the read of a state record that is not
cached. A strip of 30 triangles with 32 vertex records of 18 bytes takes up to 38
vertex beats, so it loads in about 41 cycles while the entry before it is
emitted in 30. Setup holds an offered one-quad triangle in at most 5 cycles of
a pass of the setup rate scene, so on such triangles the loader, not setup,
sets the rate.

Vertex beat buffer
~~~~~~~~~~~~~~~~~~

Vertex beats wait between the read port and the loader in a buffer of 384
beats. A vertex read is sent only when the buffer has room for its whole
burst, and each beat keeps its room until the loader takes it, so the buffer
must cover one in-order read latency at the loader's pace. At one triangle
every two clocks a strip of 30 needs its 38 beats in 60 cycles, about 0.63
beats a clock, against reads that return in order after 100 to 400 cycles.
The buffer keeps no last or error flag, which the loader does not read, so a
beat fits two RAM slices.

With 256 beats a vertex read waited for room in most of the render, the
16 reads in flight were seldom all in use, and the loader often waited for
beats. The setup rate scene prints, for each of its streams,
the stall counts of the whole pass. The table gives those of its stream at
memory latency 100 to 400 with seed 1
(``make test TESTS="tb_setup_rate_large tb_setup_rate_small"``).

.. list-table:: Setup rate scene at memory latency 100 to 400
   :header-rows: 1

   * - figure
     - large, 256 beats
     - large
     - small, 256 beats
     - small
   * - one-quad triangles a clock (target 0.5)
     - 0.494
     - 0.547
     - 0.499
     - 0.568
   * - cycles from the first to the last change of ``quads_rasterized``
     - 4,878
     - 4,401
     - 4,830
     - 4,236
   * - cycles with a vertex read queued without beat room
     - 4,400
     - 110
     - 4,468
     - 133
   * - cycles with 16 reads in flight
     - 393
     - 3,003
     - 400
     - 2,699
   * - cycles of the loader in a vertex span
     - 4,590
     - 4,106
     - 4,548
     - 3,939
   * - of these, cycles without a vertex beat on hand
     - 1,404
     - 861
     - 1,369
     - 679

Every strip entry reads a block of 9 beats and a vertex span of 37 or 38
beats. With 384 beats the vertex reads seldom wait for room. All 16 reads are
then in flight for much of the render, and the loader still waits for beats in
861 (large) and 679 (small) cycles of the pass. At memory latency 10 to 30 the
scene reaches 0.640 and 0.633, and the loader has a beat on hand in 94% and
93% of the cycles of its spans. In the tile scheduler's own test at memory latency 100 to 400
(``make test TESTS="tsched_large tsched_small"``) the reads in flight average
13.1, against 10.4 with 256 beats, and its 64 tiles take 46,683 cycles
against 53,359.

An index bank is held from its block read until its last triangle is read,
and a half of the vertex table from the end of its span until then. Banks and
halves are used in turn, so triangles leave in list order. The block stage
takes a tile's entries only after its start, the loader takes a tile end or a
fault record only when the block stage is empty, and the tile start and end
items are offered only when the emitter and its queue are empty. A fault in a
block header, or one that the fetch reports, is logged once the queue is
empty. An abort or a read error clears the banks and halves, and nothing more
enters the queue, but a triangle in the queue stays offered until setup takes
it. A half's state slot is never evicted while the half waits or is emitted,
because a slot stays held until every tile that used it has been retired and
loader and emitter work in the same tile. When every slot is held, the loader
waits for the emitter and the pipeline below to empty before the state cache
is flushed.

Segment chains read ahead
-------------------------

The fetch holds up to ``tiles_ahead`` tiles of the walk in slots, each with
room for two segments of its chain. A tile is taken into a slot as soon as its
header has arrived and a slot is free. The read of its first segment is sent
at once, and the read of each further segment as soon as the one before has
returned and one of the slot's two segment buffers is free. Each slot has at
most one segment read in flight, and the oldest tile's read goes first. The
fetch walks each chain from the slot buffers in order, and a slot is freed when
the fetch takes the next tile.

The slots apply the pointer and chain-length checks of the fetch before every
segment read, and read nothing past a pointer that fails them, so the fetch
reports the fault at the same segment as before. A chain longer than two
segments costs one memory latency for each further segment, because a slot's
third read waits until the fetch has taken its first segment. A segment read
that returns an error ends the reads of its chain, and the fetch reports the
error when it reaches that segment.

The scheduler's reads share one AXI ID and return in order, and the read port
keeps the kind of every read in flight, so segment beats are told apart from
block and vertex beats. The slot of each segment read waits in a queue in
request order, with the generation of its render, which toggles at every
render start. A stop or an abort empties the slots but not this queue, so a
segment that returns afterwards is dropped. The next render cannot start before
the last of them has returned, because the front end leaves its drain only when
every unit is idle, and the scheduler is idle only when no read is in flight
and the queue is empty. The generation bit is a second guard, which no render
of this design reaches. A reset clears the slots and the queue, and resets the
AXI peer too.

The four slots hold eight segments of 512 bits (4 Kbit in flops) in both
builds, and the segment reads share the scheduler's ``list_reads`` reads in
flight with the block and vertex reads.

Buffer turnaround
-----------------

A buffer pair is busy from the tile start to the end of write-out. Of the 1,170
and 1,317 cycles that this takes, 423 and 272 pass between the tile start and
the tile's first quad, while the rasterizer still works on the tile before.
That part shrinks when the buffers are short, because the list reader then
starts the tile later, so the pairs turn around in about 50 cycles plus the
rasterizer's time plus write-out. In the runs of the tables above write-out
could keep 32 writes in flight, and it took 85 cycles a small tile and 355 a
large one, where the 32 bursts of a tile wait for responses at a memory
latency of 100 to 400. Its budget is 32 writes. With it the sustained rates on
the 10 x 8 tile scene are 3.769 (large) and 0.997 (small), and the whole-pass
rates 3.606 and 0.961 (``make test TESTS="tb_rate_large tb_rate_small"``).
With a budget of 16 they were 2.937 and 0.996, and 2.807 and 0.963. A large tile
then held its buffer pair for about 1,500 cycles, 750 of them in write-out, so
the pairs turned around every 745 cycles while the rasterizer needs 576.
A render, partial or final, starts only when every binning write has been
answered, and binning resumes only when the render has ended. The load engine keeps up to 16 reads in flight, the depth of its queue of
read owners. Its reads and write-out's writes have separate limits, and a reload reads another tile, or a
spill surface whose writes were answered before the render started, so the
read-after-write hold of the AXI master does not hold a reload behind
write-out.

Write-out through a staging buffer, which would compute the CRC while it copies
the tile out of its buffer and release the buffer before the bursts are sent,
is not built. On this workload the two buffer pairs held a tile record for 455
cycles over the large pass and none in the small one, against about 2,000
cycles of ordering stalls.

Clipper
-------

The clipper works on one polygon at a time, and each of its steps waits for the one before. A
triangle that crosses the near plane alone enters as 3 vertices and leaves as a polygon of 4,
cut into two sub-triangles. The table gives the clocks of each of its steps, averaged over the
220 such triangles of ``make test TESTS=geom_rate``. The testbench counts the clocks in each
state of ``fsn_clip_poly`` and of its fan stage (``fsn_clip_fan``) from the start of a job to
its first sub-triangle, and the clocks from there to the start of the next job in the list of 40
such triangles.

.. list-table:: Steps of a triangle that crosses the near plane alone
   :header-rows: 1

   * - step
     - unit in use
     - clocks
   * - near plane, distances and decision
     - none (the distance is ``z``)
     - 5
   * - near plane, walk of the 3 edges
     - none
     - 3
   * - near plane, two intersections
     - ``fsn_clip_cut``
     - 88
   * - far plane and the four guard-band planes, distances and decision, 17 each
     - ``fsn_clip_plane``
     - 85
   * - vertex check
     - none
     - 1
   * - projection of the 4 vertices, in two groups
     - projection pipeline
     - 40
   * - removal of repeated vertices
     - none
     - 5
   * - fan from vertex 0, areas of its triangles and decision
     - ``fsn_clip_area``
     - 8
   * - fan from vertex 0, areas of its ray pairs and decision
     - ``fsn_clip_area``
     - 7
   * - first sub-triangle
     - output queue
     - 1
   * - total to the first sub-triangle
     -
     - 243
   * - second sub-triangle, end of the job, start of the next
     -
     - 2
   * - total per triangle in a run
     -
     - 245

The list of 40 such triangles took 264 clocks per triangle, because its first triangle passes the
projection pipeline before its job starts and its last sub-triangles still have to leave. Three
quarters of the time go to the plane steps. The two intersections are computed one after the
other by a cut unit that takes one at a time, and the five planes that the triangle does not
cross still take their distances, one plane after another.

Between consecutive polygons the following steps could overlap, because they use different units
and the later polygon needs nothing from the earlier one:

* the plane steps of the next polygon (distances, walk and intersections), while the present one
  is checked, projected and cut into sub-triangles, which takes 64 clocks here in which the plane
  and cut units stand idle;
* the projection of the next polygon, while the fan of the present one is chosen and sent.

Each overlap needs a second copy of the state that the step holds, that is the polygon being
clipped and the snapped polygon. With the first overlap alone, a run of such triangles would be
bounded by the 181 clocks of the plane steps instead of 245, a figure worked out from the table
and not measured. Inside one polygon, the two intersections of a plane could overlap if the cut
unit took a new edge before the last one is done, and the distances against the planes that come
before any cut depend only on the vertices of the triangle, so they could be issued together
instead of one plane after another.
