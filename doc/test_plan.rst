Test plan
=========

The block is verified against one transaction-level reference model written from this
specification. Unit tests cover the units whose function is hard to reach from the ports:
the common library, the front end, the geometry path, the binner and parameter-buffer manager,
the tile scheduler, setup and the rasterizer, quad ordering with depth, the perspective divide,
the color write with write-out, and the AXI master. The top-level tests run both builds with
models of the command processor, the vertex source, the shader cluster (latency 50 to 300
cycles, any return order) and DRAM (latency 100 to 400 cycles). Every test is self-checking,
runs on a fixed seed, and ends with a ``PASS`` line or a failure.

Top-level tests
---------------

Each name below runs as ``tb_<name>_large`` and ``tb_<name>_small``. A testbench selects its
build with the define ``TB_SMALL`` in its file list and passes the configuration to the block
it instantiates, so the RTL is compiled without any define.

.. list-table::
   :header-rows: 1
   :widths: 18 82

   * - Test
     - Stimulus and check
   * - ``regs``
     - Register reset values, identification, access rules, and an access in the first cycle
       after reset
   * - ``smoke``, ``list``, ``strip``, ``fan``
     - Passes of each topology with restart and provoking vertex, images compared per sample
       with the model, dispatched coverage and barycentrics checked
   * - ``edges``
     - Shared-edge meshes and a fan whose shared edges cross sample points, no sample covered
       twice or missed
   * - ``depth``, ``stencil``, ``wmask``
     - Every depth compare function, two-sided stencil and write masks
   * - ``sizes``
     - Targets of 1x1, non-power-of-two and large sizes
   * - ``formats``, ``load``
     - The other color formats and the load operation
   * - ``malformed``, ``fuzz``, ``stretch``
     - Malformed packets of every kind, seeded corruption, and discarded stretches, with the
       error log and the abort protocol
   * - ``pool``
     - A pool below the minimum, rejected at the start of its pass
   * - ``reset``, ``backpressure``
     - Reset in mid-traffic, and stalls on every port
   * - ``axi_read_error``, ``axi_write_error``
     - Injected SLVERR and DECERR, the log and idle within 10,000 cycles of the last response
   * - ``lost``, ``bogus``
     - A lost quad caught by the watchdog, and returns with unknown, repeated, wrong-generation
       and wrong-lane tags
   * - ``signature``
     - The smoke scene with the tile signatures checked
   * - ``partial``
     - One stream of 336 independent triangles on a 64 x 32 target and a queued second pass,
       run on pools of 3 to 8 chunks and of 4,096 chunks. Every run is compared with the
       model, and the ``partial_render`` counter must equal the count of ``ERR_POOL_OVERFLOW``
       entries (none of these small triangles may give ``ERR_POOL_PRIMITIVE``) and account
       for ``LAST_EPOCH``. The pool of 4,096 chunks gives no partial
       render, some pool gives exactly one, and no pool gives fewer than its vertex records
       alone force (two on 3 chunks). The last draw falls on one tile, so the other spilled
       tiles have no work in the final epoch. A one-tile target with a 3-chunk pool then runs
       with write latency 300 to 400 and read latency 20 to 60.
   * - ``partial_span``
     - A triangle over a target 129 large tiles wide and one row high on a 3-chunk pool, so
       that the pool runs out in the middle of its walk, with ``ERR_POOL_PRIMITIVE`` for each
       further partial render within it. Only the small build runs in ``make test``.
   * - ``partial_midway``
     - 96 small triangles on the first tile fill most of a 3-chunk pool, then one triangle
       over a row of 72 tiles runs it out partway along its walk. A pool error entry must
       name that triangle's draw and a tile other than its first.
   * - ``partial_error``, ``partial_reset``
     - An AXI error on a spill write and on a reload read, and a reset during a spill and
       during a reload, each followed by a pass that is checked
   * - ``clip``
     - A vertex at w = 0 (and -0) with the others behind the eye, a plane through w = 0,
       fans whose spokes run through sample points cut by the near, far and guard-band
       planes (and the same fan unclipped, as a control), grids across all three, and slivers
       that snap to zero area. Three passes probe the rarer rules: unclipped triangles on a
       viewport that reaches past 8,192 and is clamped to the guard band, a cut that leaves a
       NaN x with a finite w, and a sliver that one plane takes to 10 vertices. Besides the
       comparison with the model, every sample of a planar mesh inside its depth range must
       be covered exactly once, and none outside it. The barycentrics of clipped quads are
       checked against float64 on their sub-triangle, and each sub-triangle vertex's
       barycentrics are traced back through the original triangle to within one pixel of
       its snapped position.
   * - ``large``
     - A viewport of 8,192 x 8,192 over a small target, with vertices on and just inside
       the guard band
   * - ``reverse``
     - Eight layers in one draw over one tile. The shader model holds the quads of one
       position and returns them youngest first, and the test fails unless at least two
       groups were reversed.
   * - ``rate``
     - The opaque quad-rate workload (below), with the image checked and the rate printed
   * - ``identity``
     - One stream run with two shader-latency seeds. The images must match the model and each
       other, and each image's CRC-32 is printed as an ``IMAGE_CRC`` line, which
       ``make image-compare`` compares between the builds (``IMAGES=partial`` does the same
       for the pools of ``partial``).
   * - ``fuzz``
     - Five seeded malformed streams, each on a freshly reset block (see Malformed streams)
   * - ``bin_decode``
     - Independent, near-clipped and sliver triangles and a strip on a 96 x 64 target, and a
       second pass queued behind the first, on pools of 4,096, 6, 4 and 3 chunks. Some pool must
       give exactly one partial render and some pool two or more. The parameter buffer is
       checked as described under Parameter buffer.
   * - ``axi_hold``
     - Write responses 300 to 600 cycles late and read data after 5 to 20, on a target of 128 x 9
       tiles. Tiles ``n`` and ``n + 1024`` share a line and a tail-cache entry, and 96 such tiles
       take turns for three rounds, so that each visit reads a header whose write the previous
       visit caused. A second pass then loads one tile of the first pass's target. Only the
       small build runs in ``make test``, because the large build's target holds four times
       the samples.
   * - ``bin_tail``
     - Tiles 0 to 3 and 64 to 67, which share lines in pairs, take turns on a 4-chunk pool, so
       that one tile of each pair is in the tail cache at every overflow. Two or more partial
       renders are required.
   * - ``bin_abort``
     - A soft abort while a write burst is half sent at the AXI port, in binning after a
       partial render, then a pass on the same header array with partial renders of its own.
       The abort is written as soon as the burst is seen half sent. Every draw of the first
       pass changes state, so the command port keeps pace with binning and the second pass has
       not begun at the abort. The per-sample update log is not checked in this stream,
       because the model has no quads for the aborted pass whose partial render updated the
       same tiles. Then a reset while a burst is half sent,
       and a pass on the same header array and pool, with the array zeroed as the driver must
       do after a reset and the pool left as the reset found it.
   * - ``bin_corrupt``
     - As the final render starts, the head pointer of a tile, the link of its first segment
       and the block pointer of its last entry are set past the pool, and in a fourth stream a
       segment is linked to itself. ``ERR_POINTER`` (``ERR_CHAIN`` for the loop) must be logged
       with the pass aborted.

Tests of several streams reset the block before each stream and start the model, the
monitors and their queues afresh, and the watchdog counts from the start of each stream.

``make regress`` adds ``tb_random_*`` on 10 seeds, ``tb_large_limit_*`` (targets of 8,192 x 16
and 16 x 8,192 with a sliver along the whole target and vertices on the guard band),
``tb_partial_span_large``, ``tb_axi_hold_large`` and ``tb_fuzz_long_*`` on 20 seeds.

Parameter buffer
----------------

The tests ``bin_*`` and ``axi_hold`` decode the parameter buffer from the DRAM model at the
start of every render, which is the first read of the pool after binning writes to it. At that
point no write to the pool may be unanswered. The rendering pass is the one whose header array
holds the newest epoch, and that epoch's lists are followed through headers, segments, index
records, vertex records and state records as :doc:`parameter_buffer` describes. The decoder
checks every pointer against the pool, chain lengths, segment and block epochs, that a block
stays inside its chunk, and that no chunk holds both segments and blocks. After the run the
triangles of each tile, summed over the epochs of its pass, must equal the exact overlap of the
model in submission order, with vertices, handles, facing, draw id and state record. Each tile
listed after a partial render must carry the spilled flag exactly when an earlier epoch of the
pass listed it.

``make bin-without`` also runs ``tb_axi_hold_*`` on a copy of the sources whose AXI unit never
holds a read, a deliberate test bug, and passes only when the test fails there. Both builds
fail there with wrong images, and the large build takes about 16 minutes.

Quad rate
---------

The workload covers 6 x 4 tiles with eight layers of tile-sized triangle pairs, drawn front to
back with depth LESS and writes, early depth on, hierarchical Z off, one resolved RGBA8 target
and D24S8. The shader latency is drawn from 50 to 300 cycles and the memory latency from 100
to 400, and no port model stalls. The rate is the count of quads dispatched plus those killed
early, divided by the cycles from the first read of the pool to the last AXI response of the
pass. The targets are 3.6 quads per clock (large) and 0.9 (small). A rate below its target is
printed and fails the test.

Malformed streams
-----------------

A malformed stream is one random pass with one bit of a header, state or draw word, or a
``last`` flag, flipped, followed by a clean pass. Each stream runs on a freshly reset block and
counts as correct when every check of the model passes, so a corrupted stream must end either
in the model's image or in the error that the model predicts. A stream that is not idle within
300,000 cycles counts as failed and is followed by a reset. A run prints its share of correct
streams and lists the failures, and fails when the share is below 99%.
``tb_fuzz_long_*`` runs 100 streams on each of 20 seeds, 2,000 a build.

Color and write-out unit test
-----------------------------

``color_large`` and ``color_small`` connect the color back end, the depth unit and write-out
to a memory model with random stalls, late write responses and in-order read data, and check
every byte of memory after each render against a per-sample model.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Case
     - Stimulus and check
   * - write
     - Retired quads with random coverage and write masks, written resolved and per sample,
       clipped at the target's edges, with and without backpressure
   * - spill
     - Every enabled target and depth of every tile spilled, the header's spilled flag set with
       the other header bytes unchanged, and each buffer released before ``render_done``
   * - reload
     - Tiles reloaded from a spill that carries new depth, rendered again and spilled again,
       then reloaded and written to the targets, for D24S8 and D32F
   * - load
     - Resolved and per-sample targets loaded, clipped at the edges, with targets that clear
       beside targets that load
   * - errors
     - A write response error during a spill and a read error during a reload, with two reads
       in flight and stalls on every port, and the render still complete
   * - formats
     - RGB10A2 and RGB565 beside RGBA8, with random dither, through write, spill, reload and
       load
   * - reset
     - A reload offered in the first cycle after reset, and a reset in the middle of a load and
       of a spill, followed by exact passes

Clipper unit tests
------------------

The geometry unit tests compare the clipper bit for bit with vectors from an independent Python
model that computes every binary32 step with softfloatpy.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Test
     - Stimulus and check
   * - ``geom_clip``
     - A vertex exactly at w = 0 with the others behind the eye, neighbouring triangles whose
       shared cut edges give identical vertices, and polygons of up to 9 vertices
   * - ``geom_clip_reversed``
     - A near-clipped polygon whose fan would reverse a sub-triangle after snapping is split
       along other diagonals, and the shared edge with its neighbour covers each sample once
   * - ``geom_clip_ears``
     - Strips of polygons that no fan vertex qualifies for, cut into ears
   * - ``geom_clip_nofan``
     - The same strips with the generator's check that no sample is covered twice, which fails
       on a polygon that crosses itself after snapping (a known issue)

Planned tests
-------------

These tests belong to features that are not built yet. Each is named by the case it must show.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Test
     - Case
   * - ``qord_hiz_tighten``
     - A late tightening of a block's hierarchical Z bound, computed before a newer loosening, is
       dropped, and a later visible draw is not rejected (:doc:`quad_ordering`)
   * - ``tb_signature_abort``
     - A pass aborted during write-out, followed by passes with and without ``write_all``, never
       skips a tile whose memory differs from its stored signature
