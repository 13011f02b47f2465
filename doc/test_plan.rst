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

Test sets
---------

``make test`` runs every unit test and the top-level scenes on both builds, on the seeds of
their registration, and CI runs it. ``make regress`` runs the long scenes and further seeds.
For each of them a scene of ``make test`` exercises the same feature, as the table below
shows. Each test is registered once, in the ``test.mk`` of its folder, and a test whose name
is added to ``REGRESS_ONLY`` runs only in ``make regress``. ``make list-tests`` and
``make list-regress`` print the two sets. A test named on the command line
(``make test TESTS=...``) runs whichever set it belongs to. Tests named in ``SLOW_TESTS`` start
first, so that the longest runs do not come last.

.. list-table::
   :header-rows: 1
   :widths: 42 58

   * - Only in ``make regress``
     - In ``make test`` for the same feature
   * - ``tb_partial_*``, ``tb_partial_seed2_large``
     - ``partial_midway``, ``bin_decode``, ``bin_tail``, ``release_abort`` and ``rgba16f``,
       which render in part on pools of 3 to 6 chunks
   * - ``tb_partial_span_large``
     - ``tb_partial_span_small`` and ``partial_midway``
   * - ``tb_partial_error_seed2_*``
     - ``partial_error`` on seed 1
   * - ``tb_axi_hold_*``
     - The AXI unit test ``axi_random``, which needs the hold (see Parameter buffer)
   * - ``tb_blend_advanced_rgb565_*``, ``tb_blend_advanced_rgb10a2_*``,
       ``tb_blend_advanced_rgba16f_*``
     - ``blend_advanced_rgba8``, and the unit tests ``blend_advanced_large`` and
       ``blend_advanced_small`` on every format
   * - ``tb_large_limit_*``
     - ``large`` and ``sizes``
   * - ``tb_random_*`` on 10 seeds
     - The directed scenes and ``fuzz``
   * - ``tb_fuzz_long_*`` (2,000 streams a build)
     - ``fuzz`` and the kept streams ``tb_fuzz_seed*``
   * - The ``_hiz`` runs of ``list``, ``strip``, ``fan``, ``edges``, ``wmask``, ``sizes``,
       ``formats``, ``load``, ``malformed``, ``stretch``, ``lost``, ``bogus``, ``clip``,
       ``large``, ``reverse``, ``identity``, ``smoke``, ``backpressure``, ``partial``,
       ``partial_midway``, ``random`` and ``fuzz``
     - ``hiz_stall``, ``hiz_late``, ``hiz_reject``, ``bin_decode_hiz``, and the ``_hiz`` runs of
       ``depth``, ``stencil``, ``reset`` and ``reverse_depth``
   * - ``depth_random_start``, ``backpressure_random_start``
     - ``smoke_random_start`` and ``reset_random_start``
   * - ``tb_clip_mesh_long_*`` on 10 seeds
     - ``clip_mesh``, with one mesh of each kind and the kept corner ring

CI run time
~~~~~~~~~~~

``make ci``, which ``.ci/run`` calls, runs ``lint``, ``elab``, ``test``, ``coverage``,
``formal`` and ``mutants`` side by side under one job server, so that their runs share the
cores. Each target's log, exit code and processor time go to ``build/ci``. The processor time
counts the processes that the target waited for. The C++ compiles of the coverage builds join the
job server (``COVERAGE_BUILD_JOBS`` applies only outside it). The mutant runner takes jobs beyond
the server's (``JOBS``, three on eight cores), because the mutants' proofs are among the longest
single jobs. The runs of ``make test`` start in the order of ``SLOW_TESTS``, the longest first.

In the last full CI run (``make ci`` on eight cores of a host that other jobs also loaded),
the jobs of each target took the wall-clock seconds below, each job counted from its start to
its end.

.. list-table::
   :header-rows: 1
   :widths: 22 20 18 40

   * - Target
     - Jobs
     - Seconds in sum
     - Longest job
   * - ``test``
     - 275 runs
     - 14,361
     - ``tb_axi_outstanding_large``, 530 s
   * - ``coverage``, builds
     - 2 builds
     - 4,810 of wall time
     - the large build, 2,898 s
   * - ``coverage``, runs
     - 89 runs (54 now)
     - 12,129 (8,839 now)
     - ``tb_partial_midway_large``, 1,048 s (now ``tb_bin_corrupt_large``, 752 s)
   * - ``mutants``
     - 37 rows, 2 workers
     - 2,509 of wall time
     - the proof of ``M34``, stopped after 1,200 s
   * - ``formal``
     - 4 proofs
     - 1,686
     - ``qord_order-progress``, 597 s
   * - ``lint``
     - 6 tool runs and the format check
     - about 420 of wall time
     - Verilator on ``fsn_builds``, 230 s
   * - ``elab``
     - 2 runs
     - under 10
     -

A loaded host stretches every job, so these sums are upper bounds of processor time. In a run of
``make ci`` on this version at a load average of 50 to 65 from other jobs, ``lint`` took 383 s
of processor time against 2,813 s of wall time, ``elab`` 8 s against 72 s and ``mutants`` 914 s
against 2,505 s. The runs of ``make test`` in the last full run took about their processor time
(``tb_smoke_large`` 41 s against 40 s measured alone, ``tb_regs_large`` 8 s against 6 s), so
``make test`` needs about 12,000 to 14,000 s of processor time and ``make ci`` an estimated
25,000 to 33,000 s in all. That is 50 to 70 minutes on eight idle cores and 3.5 to 4.5 hours on
two. Half an hour on eight cores, and likewise 120 minutes on two, needs ``make ci`` cut to
about 14,000 s of processor time. The order and placement of jobs cannot give that. The 42 runs
of ``make test`` that took 95 s or more make up 62% of that target, so it needs shorter long
scenes, each still reaching the cover points and checks for which it is kept.

The measures taken, with the figures that decided them:

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Measure
     - Figures
   * - Coverage set of 27 scenes in place of 45
     - The runs of the 45 scenes took 12,129 s in the last full CI run, and those of the 27
       that are kept 8,839 s. The longest run left out was ``partial_midway`` on the large
       build (1,048 s).
   * - Proofs of equivalent mutants in the workers of their rows
     - The three proofs ran one after another once every row had run: 134 s, 589 s and a
       stop after 1,200 s, which is 1,923 s of the 2,509 s that the target took.
   * - A mutant's test stopped at its first failing seed
     - ``cfe_random`` runs four seeds and ``geom_basic`` three. The four rows of
       ``geom_basic`` took 51 to 62 s each in the recorded mutant run, all three seeds
       included.
   * - Rows and runs started longest first
     - In the last full CI run, 42 runs of ``make test`` took 95 to 530 s each, against a
       median of 23 s.

Two further means were measured and not taken:

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Means
     - Figures
   * - One compile of the simulator for every scene of a build
     - The simulator can run several scenes from one compile. The top-level testbench takes
       about 1.6 s of processor time to compile (one run of ``regs`` against four from one
       compile: 4.9 s and 14.8 s), while the median run of ``make test`` took 23 s. Across
       its 275 runs that saves about 7 minutes of processor time, about 3% of the target,
       and the runs of one build would end together as one job.
   * - Lower optimisation or another compiler for the coverage build
     - Verilator already splits the large build into 341 files (208 MB of C++), and its
       largest functions have 18,000 to 90,000 lines. The cold code is compiled at ``-O0``
       and the rest at ``-O1``. A 3.1 MB file of the model took 11.4 s at ``-O1``, 7.2 s at
       ``-O0`` and 16.0 s with clang 14 at ``-O1``. The run time at ``-O0`` was not
       measured, and the runs take more processor time than the compile, so ``-O1`` stays.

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
   * - ``odd_edge``
     - A per-sample pass on target 0 and the last target that ends in an odd column, then a
       resolved pass on target 0 alone, in RGBA8 (width ``2T + 3``, one row) and in RGBA16F
       (width ``T + 1``, three rows)
   * - ``malformed``, ``fuzz``, ``stretch``
     - Malformed packets of every kind, seeded corruption, and discarded stretches, with the
       error log and the abort protocol
   * - ``pool``
     - A pool below the minimum, rejected at the start of its pass
   * - ``surfaces``
     - Passes whose surfaces overlap or wrap, each rejected with ``ERR_OVERLAP`` and followed
       by a pass that must render, and surfaces that touch, which render (see Surface check)
   * - ``reset``, ``backpressure``
     - Reset in mid-traffic for the shortest time that :doc:`interface` allows, and stalls on
       every port
   * - ``axi_read_error``, ``axi_write_error``
     - Injected SLVERR and DECERR, the log and idle within 10,000 cycles of the last response
   * - ``lost``, ``bogus``
     - A lost quad caught by the watchdog, and returns with unknown, repeated, wrong-generation
       and wrong-lane tags
   * - ``signature``
     - The smoke scene with the tile signatures checked
   * - ``signature_frames``
     - Four frames on one target: the first with ``write_all``, the same frame without it
       (every tile skipped), the frame with two tiles changed (exactly those written) and the
       same with ``write_all`` (every tile written). Before each later frame the target bytes
       are inverted in memory, so a skipped tile must keep them and a written one must not.
       ``tile_written`` and ``tile_skipped`` must equal the model's counts.
   * - ``signature_abort``
     - A frame, then one whose final render takes an AXI error on a target write, then the
       first frame with ``write_all`` (the model's image) and again without it (every tile
       skipped)
   * - ``blend_<format>``
     - For each format, 75 draws of overlapping strips in which every factor meets every
       equation as source and destination, for color and alpha, then 15 draws per sample and
       15 with only some targets enabled. Blend enables differ per target, with write masks,
       the constant color and dither on RGB565. Then 12 translucent layers over every sample.
   * - ``blend_advanced_<format>``
     - Each advanced equation with one target in both layouts on a 12x8 target, as half of
       its own 2x2 pixel block and one random triangle, with a write mask on every fifth
       equation and dither on RGB565 in the first layout. Then two targets with an advanced
       equation, which are refused. After the run the model's update log is counted per
       equation and layout, and the test fails, naming both, when an equation blended no
       sample.
   * - ``blend_rate``
     - The quad-rate workload with blending and no depth test, the shader returning after
       50 to 60 cycles. Retirement must reach 1.46 quads per clock (large) and 0.37 (small).
   * - ``rgba16f``
     - RGBA16F in both layouts with clear and load, blended draws, a sparse pass, and the
       filler stream on a pool of 4 chunks, whose tiles spill and reload
   * - ``clear_elision``
     - Each fixed-point format in both layouts with most 8x8 blocks never written, over
       targets that hold a pattern, one of them loading, and a pass without draws
   * - ``hiz_stall``
     - A LESS writer over more quads than there are tags with a slow shader, then a GREATER
       draw behind it, with hierarchical Z on and off
   * - ``hiz_late``
     - Discarding draws and shader depth over overlapping depth, with two-sided stencil, in
       both depth formats, with hierarchical Z on and off
   * - ``hiz_reject``
     - A near occluder and eight layers behind it. ``quads_rasterized`` and ``hiz_reject``
       must add up to the model's quads, with ``hiz_reject`` zero when hierarchical Z is off
       and above zero when it is on.
   * - ``<name>_hiz``
     - The directed scenes above with hierarchical Z forced on in every ``DEPTH`` packet
       (``+HIZ=1``), each compared with the model. Test sets lists those that run only in
       ``make regress``.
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
       NaN x with a finite w, and a sliver through three corners of the guard band. Besides the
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
   * - ``wout_rate``
     - Write-out's bandwidth on per-sample RGBA16F targets (see Write-out bandwidth and binner
       rate)
   * - ``bin_rate``
     - The binner's rate on one-tile strips, with the parameter buffer decoded (see Write-out
       bandwidth and binner rate)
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
   * - ``bin_decode_hiz``
     - The ``bin_decode`` stream with hierarchical Z forced on (``+HIZ=1``), so that the
       bounds meet tiles reloaded after each partial render. The rasterizer's assertion that
       a bound's low stays at most one step above its high must hold throughout.
   * - ``axi_hold``
     - Write responses 300 to 600 cycles late and read data after 5 to 20, on a target of 128 x 9
       tiles. Tiles ``n`` and ``n + 1024`` share a line and a tail-cache entry, and 96 such tiles
       take turns for three rounds, so that each visit reads a header whose write the previous
       visit caused. A second pass then loads one tile of the first pass's target. Both builds
       run in ``make regress``.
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
   * - ``axi_errors``
     - DECERR on the third read burst, then on a freshly reset block SLVERR on the second write
       burst, each with its log entry, the abort and the interrupt checked. With
       ``axi_read_error`` and ``axi_write_error`` every response meets every channel.
   * - ``axi_outstanding``
     - Per-sample RGBA16F targets that load, under 256 small triangles on 6 x 4 tiles, and a
       second pass that bins behind the first, with memory answering after 1,000 to 1,100
       cycles. The most bursts outstanding, in all and per AXI ID, are printed. The test fails
       unless 32 reads and 32 writes are outstanding at some time, or when an ID exceeds the
       budget of its unit (8, 16 and 16 reads, 16, 8 and 16 writes).
   * - ``return_stall``
     - Six blended layers over per-sample RGBA16F targets, with the shader returning after 1
       to 4 cycles on every lane without gaps and write responses after 1,500 to 2,000 cycles.
       Then, with the block idle and the log not read, 24 returns a lane of tags not in flight
       on every lane in every cycle: the log must hold 16 ``ERR_TAG_UNKNOWN`` entries with its
       overflow flag set. Then a return on every lane offered through a reset, which the block
       must hold in the first cycle after it and then take and log as ``ERR_TAG_UNKNOWN``, and
       the smoke scene on the reset block. The test fails unless some return meets
       ``ret_ready_o`` low. The reset is the only case in which :doc:`interface` requires it,
       and the other two show whether the block holds returns while blending or logging.
   * - ``scissor``
     - One pass for each scissor edge, placed off the quad and tile grid, a scissor on tile
       boundaries that leaves one tile (with triangles lying only in removed tiles), an inner
       scissor that reaches past a viewport whose corner lies inside a tile, empty scissors
       (``x0 = x1``, ``y0 = y1``, and one beyond the target), and a disabled scissor with a
       small rectangle
   * - ``clip_planes``
     - A triangle across each of the six clip planes alone, at ``w`` of 1 and 2.5, triangles with
       vertices on the guard band and 1/1,024 past it, two planes at each corner, 9-vertex
       polygons in both windings under each cull mode, and a viewport of 8,192 x 8,192 whose
       guard band is 2 ``w``
   * - ``clip_ears``
     - The near-clipped strips of the geometry generator's ``reversed`` and ``nofan`` streams,
       whose snapped polygons need a fan from a later vertex or ear clipping, drawn with a
       viewport of 256 x 256 over a 128 x 128 target
   * - ``clip_slivers``
     - Strips ``(b, c, a, e)`` on a 64 x 64 target whose shared edge from ``c`` to ``a`` is cut by
       the near plane (``c`` just in front of it, ``a`` behind), by the guard band (``a`` just
       past it, ``b`` a fraction of a pixel off the line from ``c`` to ``a``), or by both with a
       small ``w`` at ``a``, 12 strips of each kind with up to a third of them chosen among
       those that the reference clipper cuts into ears. Besides the comparison of every quad with
       the model, the dispatched samples are checked against the snapped outlines that the model
       keeps: no sample of one triangle is covered twice, a triangle whose outline neither
       crosses nor touches itself covers a sample exactly where the outline winds once round it,
       and in a strip of such triangles every sample is covered as often as the outlines wind
       round it in all. The test fails if no outline crosses or touches itself.
       ``clip_slivers_long`` runs 60 strips of each kind on ten seeds in ``make regress``.
   * - ``clip_mesh``
     - Closed meshes on a 32 x 32 target, one draw each, that cover the whole target: open fans
       from a point just outside a guard-band corner whose ring runs just beyond the far side of
       the target, fans round a sample point whose ring passes just outside the four guard-band
       corners, fans round a point of the target and open fans from a point behind the eye or
       exactly at ``w = 0``, and grids whose inner lines run through sample points and whose
       outer lines lie past the guard band or behind the eye, with one line at ``w = 0``. Each
       mesh is a triangulation of a plane tangent to the sphere of directions, with every vertex
       scaled by its own positive factor, so every ray through the target meets exactly one
       triangle. Every second mesh of a kind has a depth plane that crosses the near and far
       planes inside the target. The others keep their depth in range out to the guard band,
       and their vertices near it are scaled by 2^-8 to 2^8. Those of a crossing mesh stay within
       a factor of 4. The corner fans are chosen among candidates that the reference clipper
       judges, one of them with a polygon cut incompletely (no ear qualifies, or the last three
       vertices are left out), and the test fails unless such a polygon, a vertex behind the eye
       and one at ``w = 0`` are drawn. Corner rings whose depth stays in range are chosen among
       candidates with two or more polygons cut into ears, or else the last candidate is kept.
       The first pass also draws the corner ring of ``corner_ring``. Besides the comparison of every quad
       with the model, the dispatched coverage of each mesh is counted per sample of the target:
       no sample may be covered twice, a sample more than 1.5 pixels inside the depth range must
       be covered once and one as far outside it not at all, and every count must equal the
       model's and the winding of the model's snapped outlines. ``clip_mesh_long`` runs six
       meshes of each kind, six of them with such a polygon, on ten seeds in ``make regress``.
   * - ``corner_ring``
     - A corner ring kept from the mesh campaign, drawn alone as one fan of eight triangles on a
       32 x 32 target. One rim vertex lies just outside the lower left guard-band corner, and its
       two neighbours on the rim are scaled some 2^14 times above it. Every sample of the target
       must be covered exactly once, with the counts of ``clip_mesh``.
   * - ``stray_draw``
     - Passes of one strip, each followed by a stray ``DRAW`` with the next sequence number. The
       command and vertex drivers hold the stray header and the pass's last vertex and let
       them go in turn, so that the header is taken from ten cycles ahead of that vertex to ten
       cycles behind it, and also ahead of the last two and four vertices. Other cases leave
       out the stray's vertices, hold them until the next pass's first draw has been taken, or
       add a second draw to the discarded stretch. Every pass must render in full against the
       model, each stray must be logged once as ``ERR_PHASE`` with ``abort`` clear, ``abort_o``
       must never rise, and each offset from -10 to 10 cycles must have been reached.
   * - ``short_draw``
     - A draw whose vertices stop two short of its count, then ``PASS_END``, with no later
       vertex. The block must not go idle. ``CONTROL.SOFT_ABORT`` is then written, the abort must
       drain without another vertex, and a following pass, sent only then with the driver's
       numbering continued, must render without a log entry.
   * - ``release_abort``
     - A pass on a 3-chunk pool renders in part, and the first write burst after binning has
       resumed gets SLVERR, so the pass aborts with the release of the pool pending in the
       binner. The next pass overflows the same pool in turn, with the parameter buffer
       decoded.
   * - ``vport_abort``
     - Seven passes aborted by a packet with an unknown opcode and seven by
       ``CONTROL.SOFT_ABORT``, each while a draw waits after two of its six vertices. The vertex
       source then offers the rest of that draw and the vertices of a later draw, whose ``DRAW``
       packet the command processor has dropped, in every cycle of the abort. It decides in each
       cycle from ``abort_o`` of that cycle, and stops so that its last vertex is taken 3 to 0
       cycles before the last abort cycle (each offset must be reached for both kinds). The next
       pass's vertices follow 1 to 3 cycles after the last abort cycle, before its ``PASS_BEGIN``
       is sent. Every aborted pass must leave its target untouched, every next pass must render in
       full against the model, and the log must hold the unknown opcodes alone. A vertex of the
       dropped draw that the block took as if no abort had been asserted would wait for a header
       and end the next pass's first draw as malformed.
   * - ``vport_limit``
     - ``VERTEX_LIMIT`` is set to 64, and a list draw and a strip are paused three times, each
       time after a vertex that completes no triangle, for exactly 63 cycles without a vertex
       offered. The pass must render in full without a log entry. The same stream paused for
       exactly 64 cycles must log one ``ERR_VERTEX_COUNT`` with ``abort`` set, ``info[32]`` set and
       the draw's ``draw_id`` and ``seq``, and a pass sent after the abort must render without
       another entry.
   * - ``vport_rate``
     - A strip of 1,200 vertices right of the frustum, which primitive assembly culls, is offered
       in every cycle from 100 cycles after its ``DRAW`` header is taken. It must be taken at 0.99
       vertices a clock or more, counted from its first vertex to its last. The rest of the
       stream, visible draws in two passes, is offered with each cycle before a vertex left idle
       with probability one half, and must render against the model.
   * - ``replay_mask``, ``replay_depth``, ``replay_flags``
     - A pool of 3 chunks, a 32 x 32 RGBA8 target with D24S8, depth ``LESS`` with writes and the
       early test, and 40 list draws of 8 triangles of two to six pixels a side. Every draw has a
       state version of its own that differs from its neighbours: a ``BLEND_TARGET`` packet with
       another write mask, a ``DEPTH`` packet with another function (``LESS`` to ``ALWAYS``), or
       other declared shader-depth and discard flags. Six vertices of the first draw are shared
       with the triangle before, which by the block layout moves the first overflow from the
       first triangle of draw 13 to its fourth, so that one draw has triangles reserved on both
       sides of a pool release. The pool must overflow at least twice, the image must equal the
       model's, and no log entry but the pool's may appear.
   * - ``dispatch_age``
     - ``AGE_LIMIT`` is drawn from 300 to 600, and six strips that cover a 32 x 32 target are
       drawn, each nearer than the last, so that every quad is dispatched. The shader holds
       ``disp_ready_i`` low on every lane for 1.5 age limits at a time with windows of 40 cycles
       between, and returns every quad 10 to 40 cycles after its handshake. A quad must have waited
       at the port for longer than the age limit, ``abort_o`` must never rise, the log must stay
       empty, and the pass must render against the model.
   * - ``dispatch_count``
     - The same pass with ``AGE_LIMIT`` 3,000, the port held for 300 cycles at a time with 40 to
       120 cycles of ready between, and ``quads_dispatched`` read every 5 to 80 cycles. Every read
       must equal the testbench's count of dispatch handshakes up to four clocks before its setup
       phase, at least five reads must fall in a stall with a quad waiting, and the count after
       the pass must equal the handshakes.
   * - ``counter_lag``
     - Two frames on one 32 x 32 RGBA8 target with a pool of 3 chunks, each a pass of 36 list draws
       of 8 small triangles with three full-target layers between them, hierarchical Z on, and a
       third of the draws with shader depth or discard. After every sixth draw come two triangles
       under ``CULL_BOTH``, and one triangle each with two equal vertices, outside the frustum, with
       a NaN coordinate and across the far plane. The second frame repeats the first without
       ``write_all`` on a spoiled target, so every tile is skipped. The dispatch port is held for
       300 cycles at a time, shader latency is 50 to 300 cycles, memory latency 100 to 400, and the
       AXI ready and response signals stall 30% of the time. Every counter of :doc:`registers` is
       read at random, and back to back for a few clocks after the events that a rare counter may
       count, 2,000 or more reads a frame. Each read of a counter that the table times at a
       handshake must equal the testbench's count of those handshakes at exactly the lag given. For
       ``quads_retired``, ``quads_rasterized``, ``tile_skipped``, ``tile_written`` and
       ``tile_rendered`` those are handshakes between units that the testbench's probes see, and
       ``quads_early_killed`` is checked against the quads that quad ordering drops after an early
       result with no passing sample, counted over its lanes. The final values must agree with each
       other, with the model's triangle, quad, write and skip counts and with the pool entries of
       the log, no read may fall below an earlier read of its counter, and both frames must render
       against the model. The log lists, for every counter, the lags that fit all of its reads.
   * - ``skid_abort``
     - Six pairs of passes. The first pass of a pair has one strip of four vertices, and its
       command stream waits after ``PASS_BEGIN``, so that the vertex port takes two vertices that
       wait with no draw open. ``CONTROL.SOFT_ABORT`` is written 0 to 40 cycles after the pass has
       left ``PHASE_IDLE``. The source holds a vertex that it presents during the abort until it is
       taken and presents no other vertex of the pass, and the command stream drops the ``DRAW``
       and ``PASS_END``. The second pass has one strip of four vertices with the next sequence
       number and must render in full against the model. Vertices presented while ``abort_o`` is
       asserted are dropped from the model. At least one pair must meet an abort of one cycle with
       two vertices taken before it and one after it.

Tests of several streams reset the block before each stream and start the model, the
monitors and their queues afresh, and the watchdog counts from the start of each stream.

With hierarchical Z on, the model still logs a failing depth test for every quad that the rule
may reject. Where the design has fewer updates at a sample, such tests are left out so that
the rest line up. An update that the testbench can trace to a dispatch only stands for a model
entry of the same draw and the same vertex handles, because two failing triangles of one draw
can both be optional where the design tested only one of them. An early test that no sample
passes leads to no dispatch, so it cannot be traced, and it can stand in for a lost failing
test of another triangle at the same sample.

``tb_large_limit_*`` (``make regress``) draws on targets of 8,192 x 16 and 16 x 8,192, with a
sliver along the whole target and vertices on the guard band. ``tb_random_*`` runs a random
scene on 10 seeds.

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
pass listed it. The bytes between a block's last vertex record and the end of its last beat
must be zero.

The binner and the parameter-buffer manager send a write beat without strobes only in the gaps
of a block's index beats, a header run or a gathered window. Every top-level test therefore fails
when such a beat into the pool or a header array of the stream is the first or the last beat of
its burst, or has no strobed beat on one side in it. ``bin_rate`` also fails when such a beat
lies in a block header, a vertex record or a state record of the decoded lists.

``make bin-without`` also runs ``tb_axi_hold_*`` on a copy of the sources whose AXI unit never
holds a read, a deliberate test bug, and passes only when the test fails there. Both builds
fail there with wrong images, and the large build takes about 16 minutes.

Quad rate
---------

The workload covers 10 x 8 tiles with eight layers of tile-sized triangle pairs, drawn front to
back with depth LESS and writes, early depth on, hierarchical Z off, one resolved RGBA8 target
and D24S8. The shader latency is drawn from 50 to 300 cycles and the memory latency from 100
to 400, and no port model stalls. The sustained rate is the count of quads dispatched plus those
killed early, divided by the cycles from the first dispatch to the last retirement, and the
whole-pass rate divides the same count by the cycles from the first read of the pool to the
last AXI response of the pass. Both are printed with a timeline of every tile and the stall
cycles of each unit by cause (:doc:`performance`). The test fails when the sustained rate is
below its target of 3.6 quads per clock (large) or 0.9 (small), when the cycles of the pass
outside the sustained window reach 5% of it, or when the pass renders in part.

Tile signatures are checked twice. The testbench compares each stored signature with the
model's CRC-32, and after the run ``dv/scripts/check_signatures.py`` recomputes every one with
``zlib.crc32`` over the bytes that the model expects the tile to write.

Write-out bandwidth and binner rate
-----------------------------------

Both tests count handshakes at the AXI and vertex ports only. Memory answers after 100 to 400
cycles, no port model stalls, and each image is compared with the model.

``wout_rate`` covers 3 x 2 tiles (large) or 6 x 4 tiles (small) with one opaque pair, on every
render target of the build, each per-sample RGBA16F. Each write burst is assigned to its tile by
its address, and its data beats are taken from the write data channel in the order of the
write addresses. A tile's bandwidth is its bytes divided by the cycles from its first beat to
its last, and the pass's bandwidth is every beat of the channel in the cycles from the first
target beat to the last. The test fails when the pass or any tile is below 14.4 bytes a clock,
90% of the 16-byte channel.

``bin_rate`` draws the workload of the binner's unit test ``bin_strip``. Each strip runs along
one tile row with four vertex columns a tile, so a tile visit brings eight triangles that touch
that tile alone. Bands of two rows are drawn twice, and then whole layers cover every row (two
layers large, one small). Each strip is a draw of its own behind a depth packet, so every draw
has a new state version. The target is as wide as that of ``bin_strip`` (60 tiles large, 120
small) but only eight tile rows high, so fewer tiles are visited than the tail cache holds. The
strips are two pixels high, so they touch the same tiles as strips a tile high while the render
stays short. The viewport is 2,048 pixels wide and high, so every vertex lands exactly on the
subpixel grid.

The binning pass runs from the first vertex accepted to the last write response before the
first read of the pool. The rate over the cycles from the first vertex to the last is printed
too, with the write bytes and bursts a triangle and the writes outstanding on each AXI ID while
binning. The write data of the binning pass is also printed in bytes a triangle by what it
holds: vertex records, index records, block headers, state records, list segments, links (the
last 8 bytes of a segment) and tile headers, with the kind taken from the address of each byte in
the decoded lists. A beat without strobes counts whole as an unstrobed beat, and the other bytes
of a beat count by their address whether strobed or not, so the kinds add up to the write data.
The test fails when the rate over the binning pass is below 0.5 triangles a clock, or
unless the model lists every triangle on exactly one tile and every tile of the target. The
parameter buffer is decoded and compared as described in Parameter buffer.

Malformed streams
-----------------

A malformed stream is one random pass with one bit of a header, state or draw word, or a
``last`` flag, flipped, followed by a clean pass. Each stream runs on a freshly reset block and
counts as correct when every check of the model passes, so a corrupted stream must end either
in the model's image or in the error that the model predicts. A stream that is not idle within
300,000 cycles counts as failed and is followed by a reset. A run prints its share of correct
streams and lists the failures, and fails when the share is below 99%.
In one stream of eight, chosen by a hash of the stream's seed rather than the random generator,
the random pass also has two of its surfaces sharing one 16-byte word or one surface wrapping,
so that the model predicts ``ERR_OVERLAP`` for it unless the flipped bit changes that.
A concurrent assertion of the design that fails during a stream fails the run through the
simulator's exit code, but it is not charged to the stream, so the printed share does not count
it.
``tb_fuzz_long_*`` runs 100 streams on each of 20 seeds, 2,000 a build.
A stream of that run that once failed is kept in ``make test`` as a case of its own
(``tb_fuzz_seed<seed>_stream<n>_<build>``), which runs that one stream on the build and seed
where it failed.

Surface check
-------------

The model rejects a ``PASS_BEGIN`` by the rule of :doc:`commands` (Surface check) and expects
its ``ERR_OVERLAP`` entry with the packet's position as info. ``surfaces`` builds its cases
from the surfaces of a scene, which never overlap, and moves one or two of them:

* Every pair of the six kinds (render target, signature array, color spill surface, depth
  spill surface, tile header array and pool) sharing exactly one 16-byte word, the lower
  surface alternating between the two kinds of a pair, and target, signature array and color
  spill surface each against the same kind of the other target.
* Each kind but the pool ending one word past the top of the 40-bit address space.
* A tile header array inside the padding of the first row of a target.

Each rejected pass is 80 x 48 pixels with two targets, so that its signature array takes
60 bytes and its last word is only partly used, and it holds a draw whose vertices must be
dropped. A 32 x 32 pass follows each one and must render. Streams hold six cases, so that the
error log never fills, and each stream must log exactly one ``ERR_OVERLAP`` per case. The
last stream adds two passes that render: one whose surfaces lie back to back below and above
the pool, each starting where the one before ends, and one whose target ends exactly at the
top of the address space. The pool is a register of the stream, so it is never moved and
never wraps here.

Color and write-out unit test
-----------------------------

``color_large`` and ``color_small`` connect the color back end, the depth unit and write-out
to a memory model with random stalls, late write responses and in-order read data, and check
every byte of memory after each render against a per-sample model. Every render of the targets
sets ``write_all``, and the signature entry of every tile is checked against a CRC-32 that the
testbench computes from the expected bytes.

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
   * - abort
     - An abort held until the units are idle, 0 to 1,500 cycles after the first write beat of
       a final render, of a render reloaded from a spill and of a spill, with and without
       stalls. Every byte outside the signature arrays must hold its old value or the image's,
       every write burst taken after the abort must lie in the tile that write-out held, every
       buffer taken must be released with its writes answered, and the next pass without a
       reset must be exact

Blending unit test
------------------

``color_blend_large`` and ``color_blend_small`` drive the color back end alone. After each
tile they read every word of every enabled target back through the tile-buffer port, both
words of an RGBA16F quad, and compare each sample with the reference model's blend
functions and write mask applied in the order the retirements were taken.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Case
     - Stimulus and check
   * - equations
     - On each format, the slot states step through every basic equation against every source
       and destination factor on color and alpha, with random constant colors, dither and
       shader colors that include NaN, infinities, negatives and values above 1. The test
       fails if any pair of equation and factor was never met.
   * - masks
     - Mixed formats over the targets, random write masks and partial coverage, and a stream
       confined to four quads so that updates of one quad word meet often
   * - forwarding
     - One quad retired twelve times in a row with blending, on RGBA8, RGB10A2 and RGBA16F.
       The test fails if no update took its destination from the write port.
   * - reload
     - RGBA16F quads written through the tile-buffer port in both words beside quads still
       clear, then blended over
   * - advanced
     - Every advanced equation on each format with one target, random coverage, write masks
       and dither, through the shared advanced unit
   * - rate
     - The update rates of the color update rate table in :doc:`numerics`, each checked against
       its floor

Write-out unit test
-------------------

``wout_large`` and ``wout_small`` drive write-out alone. A model of the tile buffers holds both
words of every RGBA16F quad and a clear flag for every quad, answers reads a cycle later, and
counts any read of a quad whose flag is set. The expected bytes come from a per-sample model,
with the RGBA16F resolve computed by the binary32 functions of the reference model, and every
byte of memory is compared after each render.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Case
     - Stimulus and check
   * - CRC
     - 300 messages of 1 to 12 beats, with partial beats of 2 to 14 bytes anywhere, whose
       CRC-32 ``dv/scripts/gen_crc_vectors.py`` takes from Python's ``zlib.crc32``. Both the
       testbench's CRC and the signature unit must match every vector.
   * - rate
     - Whole tiles of one resolved RGBA8 target without stalls. The beats after the first quad row
       of each tile must move at one a clock, and a tile must take at most 512 cycles. The same
       tiles are then rendered with signatures compared, every tile changed and then none.
   * - RGBA16F
     - Resolved and per-sample RGBA16F targets clipped at the right and bottom edges and a
       one-pixel column, with infinities, NaNs, subnormals and negative values, 20% of the quads
       cleared, and stalls on every port
   * - formats
     - RGB565 and RGB10A2 beside each other, resolved and per sample, with cleared quads
   * - all clear
     - Every quad of every target cleared, so the tile buffer is never read
   * - spill
     - A partial render of an RGBA16F target beside RGBA8 targets and depth, at 8 bytes a
       sample, with the headers' spilled flags
   * - reload and load
     - RGBA16F targets, resolved and per sample, beside RGB565, filled by the load engine from
       their spills and from the targets (clipped at the edges), then written out and compared
   * - signatures
     - A scene written with ``write_all``, the same scene without it (no write burst, every
       target counted in ``tile_skipped``), one sample changed (that tile written, the rest
       skipped), a signature array overwritten with random values (every tile written), and
       the target overwritten while the array still matches, with ``write_all`` (every tile
       written)
   * - abort
     - An abort 3 and 700 cycles after the first tile is taken and 0 to 300 cycles after the
       first write beat, while targets are compared with random stored signatures and written.
       The remaining tiles are handed over during the abort and must be released unwritten,
       every byte outside the signature arrays must hold its old value or the image's, every
       burst after the abort must lie in the tile held at it, and a pass under ``write_all``
       must follow exactly
   * - odd edge
     - Per-sample targets that end in an odd column (RGBA8 of ``2T + 3`` x 1 on every target,
       RGBA16F of ``T + 1`` x 3 on target 0), each followed by a resolved RGBA8 target of
       ``T`` x ``T``, without stalls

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

Hierarchical Z unit tests
-------------------------

These tests run setup and the rasterizer alone (``tb_raster``), with the testbench in the
depth unit's place. Expected rejections follow the rule of :doc:`quad_ordering` (section
Hierarchical Z), and every quad that the rule rejects is also checked to fail the depth test
of the exact conversion of :doc:`numerics` against the clear value.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Test
     - Case
   * - ``raster_hiz_d24_*``, ``raster_hiz_d32f_*``
     - Random triangles over a clear value of 0.5 in D24S8 and D32F. State slot ``k`` tests
       with compare function ``k`` and writes nothing, and back faces have a stencil
       ``depth_fail_op`` of ``INCR``. The emitted quads must be exactly those that the rule
       keeps (back faces are never rejected in D24S8), ``hiz_reject`` must count the others,
       and ``LESS``, ``GREATER`` and ``EQUAL`` must each reject at least one quad.
   * - ``qord_hiz_tighten_*``
     - The tightening case of :doc:`quad_ordering` (section Counterexamples) on one tile. Draw
       1 (``LESS``, 0.5) and draw 2 (``ALWAYS``, 0.9) cover the tile, then a tightening to
       0.5 numbered before draw 2 arrives. Every quad of draw 3 (``LESS``, 0.7) must be
       emitted. A tightening to 0.7 numbered after draw 3 must then apply, so that every quad
       of draw 4 (``LESS``, 0.8) is rejected and counted. ``make hiz-numbering`` runs the
       large case on a copy of the rasterizer whose tightenings ignore the count (a
       deliberate test bug) and passes only if draw 3 fails.

The large build of ``qord_hiz_tighten`` runs D24S8 and the small build D32F. The depth unit's
side of the numbering (folding, counts and parity) is exercised only by top-level scenes with
hierarchical Z on.

Coverage
--------

Line and branch coverage of ``rtl/`` is measured in Verilator, because the simulator counts
neither. ``make coverage`` builds the top-level testbench once for each build with line
coverage, assertions and the cover points below, runs the tests of ``COVERAGE_TESTS`` in
``dv/coverage/coverage.mk`` with seed 1 (each build's runs start once its build is done),
merges the passing runs of each build with ``verilator_coverage`` and writes the report to
``build/coverage/report.txt``. Verilator draws its own random numbers, so a seed gives other
scenes there than in the simulator. The unit tests are not run for coverage. CI runs the target
beside the others, so that its runs share the cores with those of ``make test``.

The coverage set holds 27 of the top-level scenes, on both builds. A scene is kept only when its
run hits a line, branch or cover point that no other kept run hits. The set was chosen from the
per-run data of a coverage run of a former set of 45 scenes, by taking at each step the scene
with the most points not yet hit per second of its run, and then leaving out every chosen scene
whose points the others all hit. The 18 scenes that were dropped (among them
``partial_midway``, ``reset``, ``fuzz``, ``depth`` and ``clear_elision``) still run in
``make test``. A change of the design or of a scene can move a point to a scene outside the set,
and the report then shows it as missed.

A line counts as covered when a statement on it has run. A branch is every point that Verilator
5.052 places on an arm of an ``if``, a ``case`` item or a side of a conditional operator, and
the false side of an ``if`` without an ``else`` has a point only in some blocks. Continuous
assignments carry no point, so a unit written mostly in ``assign`` statements (``fsn_bary``) is
hardly measured. The functions of the RTL packages carry no point either, apart from the body of
``fsn_beats_overlap``, so the advanced blend equations of ``fsn_cbe_advanced_pkg`` and the other
package functions are not measured. Functions that only compute parameters (the xor masks of
``fsn_wout_crc``, the tree sizes of ``fsn_mul_tree``) run while Verilator elaborates the design,
so their lines read 0 and count as missed. The macro models (``rtl/macro``) and the lint tops
(``rtl/lint``) are not counted. Every further exclusion is a row of
``dv/coverage/exclusions.tsv`` with its reason. In Verilator 5.052 a ``return`` jumps past the
counters of the blocks that enclose it, and the counter of a function's body counts every call.
Every block inside a function that holds a ``return`` at any depth (an ``if`` or ``case`` arm, a
loop body) is therefore left out, and so are the lines of a function's body after its first
``return``. The other arms of those functions and the sides of a conditional operator are
counted.

The goal is 90% of the lines and 90% of the branches of every unit and of the total, on each
build. A cover point counts when either build hits it. The target fails when a run fails or
does not finish, when a unit or a total is below the goal, when a cover point is never hit, or
when an exclusion matches nothing. A miss that is listed in ``COVERAGE_KNOWN_MISSES``
(``dv/known_failures.mk``) with its reason is printed as a known issue instead, and so is a
failed run of a test listed in ``KNOWN_FAILURES``, unless it ran out of time.

Cover points
~~~~~~~~~~~~

The cover points are ``cover property`` statements on the ports of ``fsn_top``, bound into it
from ``dv/coverage/fsn_cov_points.sv``. The simulator does not read that file.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Cover point
     - Event
   * - ``cmd_stalled``, ``vertex_stalled``
     - ``cmd_valid_i`` or ``vertex_valid_i`` held while ready is low
   * - ``dispatch_stalled``, ``return_stalled``
     - A dispatch or return lane valid while its ready is low
   * - ``axi_read_stalled``, ``axi_write_stalled``
     - ``ar_valid`` or ``w_valid`` held while ready is low
   * - ``dispatch_all_lanes``, ``return_all_lanes``
     - A transfer on every lane in one cycle
   * - ``axi_reads_at_limit``, ``axi_writes_at_limit``
     - 32 reads or 32 writes outstanding
   * - ``axi_read_slverr``, ``axi_read_decerr``, ``axi_write_slverr``, ``axi_write_decerr``
     - Each error response on each channel
   * - ``apb_slverr``
     - An APB access completed with ``pslverr``
   * - ``irq_raised``, ``abort_raised``
     - A rising edge of ``irq_o`` or ``abort_o``
   * - ``reset_with_reads_in_flight``, ``reset_with_writes_in_flight``
     - Reset asserted while AXI reads or writes are outstanding
   * - ``apb_setup_at_reset_release``
     - An APB setup phase in the cycle in which reset is released

The corner cases of the requirements (a vertex at w = 0, a fan whose edges cross sample points,
the pool running out partway along a primitive, returns in reverse order, a sliver that snaps to
zero area) are given by the stimulus of the directed tests ``clip``, ``edges``, ``partial_midway`` and
``reverse``. The last two also fail when the case does not occur.

Results
~~~~~~~

The last complete measurement is the ``make coverage`` of a CI run of the former set of 45
scenes, on the design before write-out's write budget went back from 32 to 16. Every run of both
builds passed but the small build's ``axi_errors``, which is a known failure of the coverage
build (``KNOWN_FAILURES``) and is left out of the figures. Every unit met the goal on both builds.

.. list-table::
   :header-rows: 1
   :widths: 20 20 20 20 20

   * - Unit
     - Large lines %
     - Large branches %
     - Small lines %
     - Small branches %
   * - ``axi``
     - 98.2
     - 93.9
     - 98.2
     - 93.9
   * - ``bary``
     - 100.0
     - 100.0
     - 100.0
     - 100.0
   * - ``bin``
     - 96.4
     - 96.3
     - 96.4
     - 96.5
   * - ``cbe``
     - 98.9
     - 96.7
     - 99.1
     - 96.4
   * - ``cfe``
     - 98.5
     - 97.3
     - 98.5
     - 97.3
   * - ``clip``
     - 94.1
     - 91.4
     - 94.1
     - 91.4
   * - ``common``
     - 100.0
     - 98.5
     - 99.6
     - 97.4
   * - ``pa``
     - 97.2
     - 95.3
     - 97.2
     - 95.3
   * - ``pbm``
     - 99.5
     - 98.7
     - 99.5
     - 98.7
   * - ``qord``
     - 99.3
     - 99.2
     - 98.3
     - 97.7
   * - ``rast``
     - 99.8
     - 98.2
     - 99.8
     - 98.2
   * - ``setup``
     - 99.1
     - 97.7
     - 99.1
     - 97.7
   * - ``top``
     - 100.0
     - 100.0
     - 100.0
     - 100.0
   * - ``tsched``
     - 96.1
     - 95.1
     - 96.1
     - 95.1
   * - ``wout``
     - 99.7
     - 96.9
     - 99.7
     - 97.1
   * - ``zs``
     - 100.0
     - 100.0
     - 100.0
     - 100.0
   * - total
     - 97.9
     - 96.4
     - 97.8
     - 96.3

Every one of the 21 cover points was hit. ``axi_reads_at_limit`` was hit by ``bin_tail``,
``bin_decode`` and ``rgba16f``, ``axi_writes_at_limit`` by ``bin_tail``, ``bin_corrupt``,
``clip`` and others, and ``return_stalled`` only by the large build's ``bin_corrupt``. All of
these scenes are in the present set. In the first run of that set, after the ordering unit's
hold queue came in, every cover point but ``return_stalled`` was hit, and both builds reached
97.8% of lines and 96.2% of branches. ``return_stall``, the scene that holds returns back on
purpose, passed in the simulator but stopped at its watchdog under Verilator. Verilator runs a
nonblocking write of a static task only once the task waits, and then took the lane index of
the scene's writes past the last lane, so no return was offered. The scene now builds its
returns in locals and writes each port whole. Run on the coverage builds of a later ``.ci/run``,
it passed on both builds and hit ``return_stalled`` 3 times (small) and 90 times (large), so it
is back in the set and the point is no longer a listed miss. With
write-out's budget at 16, 32 writes are outstanding only when the binner's or the manager's
writes add to write-out's, so ``axi_writes_at_limit`` is the cover point most likely to be lost.

The largest runs of lines missed on both builds, as the report lists them:

.. list-table::
   :header-rows: 1
   :widths: 50 15 35

   * - Lines
     - Count
     - Stimulus that would reach them
   * - ``rtl/bin/fsn_bin_items.sv``, 98 to 107
     - 10
     - A tile list that fills its segment while its line is evicted
   * - ``rtl/tsched/fsn_tsched_list.sv``, 272 to 278
     - 7
     - Not analysed
   * - ``rtl/cfe/fsn_cfe_seq.sv``, 130 to 135
     - 6
     - A partial render with the epoch counter at its largest value (``ERR_RANGE``)
   * - ``rtl/clip/fsn_clip_fan.sv``, 359 to 364
     - 6
     - Not analysed
