# Fussen-TBR

Fussen-TBR is the tile binner and ordered raster back end of a mobile GPU, written in
SystemVerilog. A render pass is binned into per-tile lists in memory, then rendered tile by
tile at 4x MSAA into on-chip buffers. Shaded quads come back from the shader in any order and
retire in submission order per sample position, and each finished tile is written once.

One RTL gives two builds through the parameter `CFG` of `fsn_top`, a value of the configuration
struct `fsn_cfg_t`:

| build | file list | tile | quads per clock | render targets | quads in flight |
|---|---|---|---|---|---|
| large | `rtl/fsn_large.f` (top `fsn_top_large`) | 32x32 | 4 | 4 | 256 |
| small | `rtl/fsn_small.f` (top `fsn_top_small`) | 16x16 | 1 | 2 | 64 |

Both run 4x MSAA on one 450 MHz clock, with ASAP7 as the target library.

## Block diagram

```
 command 64b ──► fsn_cfe ──draws──► fsn_pa ──► fsn_clip ──► fsn_bin ◄──► fsn_pbm
 APB4 ◄────────► registers,           ▲                        │            │
 irq, abort_o ◄─ error log          vertex 160b                │ lists      │ blocks
                                                               ▼            ▼
                 ┌──────────────────────────────────── fsn_axi (AXI4 master, 128b) ──► DRAM
                 ▼                                             ▲            ▲
             fsn_tsched ──► fsn_setup ──► fsn_rast             │            │
                                             │                 │            │
                                             ▼                 │            │
 quad dispatch ◄── fsn_bary ◄──────── fsn_qord ◄──► fsn_zs     │            │
 quad return ──────────────────────►  (tags, interlock,        │            │
                                       reorder, watchdog)      │            │
                                             │                              │
                                             ▼                              │
                                          fsn_cbe ──► fsn_wout ─────────────┘
```

## Features that work

- One RTL for both builds: every size follows the `CFG` parameter, and the structs whose widths
  depend on the build reach the units as type parameters (`doc/interface.rst`).
- Command packets with `last` framing, validation of every field, the 8-slot versioned state
  table, pass sequencing through binning, partial renders and the final render, abort and drain
  with `abort_o`, an error log that keeps every entry until it is full, counters, DRAM access-time
  accounting and the interrupt (`doc/commands.rst`, `doc/registers.rst`). A pass whose `PASS_END`
  was accepted bins and renders in full whatever follows it. Errors between passes, such as a
  stray `DRAW` after a `PASS_END`, are logged once and discarded without aborting a pass or
  raising `abort_o`, and primitive assembly drops the vertices of discarded draws by their
  sequence number (`doc/commands.rst`, Errors between passes). A draw that is offered no vertex
  for `VERTEX_LIMIT` cycles (4,096 after reset) is reported as malformed and the pass aborts, so a
  draw whose vertices never come cannot hold the block (`doc/geometry.rst`).
- The surface check of every `PASS_BEGIN`: the byte ranges of the enabled render targets, their
  signature arrays and colour spill surfaces, the depth spill surface, the tile header array and
  the pool are compared pairwise in a pipeline of about 20 cycles, and a pass whose surfaces
  overlap or run past the 40-bit address space is rejected with `ERR_OVERLAP` and does not start.
  Both builds take the same ranges, so they accept and reject alike (`doc/commands.rst`, Surface
  check).
- Triangle lists, strips and fans with restart, provoking vertex, non-finite and frustum
  rejection, early culling above a stated rounding bound, the correctly rounded reciprocal of w,
  viewport transform, snapping to 16.8 and facing from the exact snapped area.
- Clipping against the near and far planes and the guard band into fans of up to 9 vertices, with
  canonical intersections, positive w, fan diagonals chosen after snapping from exact areas, ear
  clipping where no fan qualifies, and barycentrics in the original triangle. Every two
  sub-triangles of a polygon are separated, so a polygon that snaps across itself covers no sample
  twice (`doc/geometry.rst`).
- Binning with exact edge-against-tile tests, 64 write-combining lines, the 1,024-entry tail
  cache, a merge stage for header writes, segment and link writes of neighbouring tiles gathered
  into shared bursts, header reads 16 tiles at a time, primitive blocks with vertex de-duplication
  and vertex records of 18 bytes (26 with barycentrics) assembled in two on-chip block buffers and
  written whole, state records, segments and headers
  with epochs, and the AXI master's ordering of writes against reads. Reservation is made tile by
  tile, and after a partial render the pool is released whole and binning resumes at the failing
  tile, so any pool from 3 chunks upwards gives the same image (`doc/parameter_buffer.rst`).
- Tile walk in rectangular Morton order with headers read ahead, the segment chains of up to four
  tiles read ahead of the fetch, masked index records and vertex spans fetched up to four tiles
  ahead with up to 16 reads in flight, pointer and chain checks, the render-side state cache, and
  reload of spilled tiles and the render target's load operation through write-out before a tile
  starts.
- Setup with exact edge functions and the top-left rule, exact depth planes through one reciprocal
  per triangle, 8x8 block rasterization with 4x MSAA coverage, scissor and viewport. The
  rasterizer's walk runs up to four blocks ahead of its group stage, so a triangle's first group
  follows the previous triangle's last group in the next cycle.
- Quad ordering with tags and generation bits, the per-position interlock, reorder storage, early,
  late and demoted quads, bogus-tag checks and the age watchdog. Quads that the early depth test
  kills leave at once, past those that wait for a tag in each lane's hold queue of 8
  (`doc/quad_ordering.rst`). Depth and stencil on D24S8 and D32F with two-sided stencil.
- Hierarchical Z: a minimum and maximum depth per 8x8 block of each tile buffer, loosened as the
  rasterizer accepts quads and tightened later by the depth unit with a per-block count, so that a
  stale tightening is dropped. Quads that must fail the depth test and leave stencil alone are
  rejected before dispatch and counted in `hiz_reject` (`doc/quad_ordering.rst`).
- Perspective-correct barycentrics, and the color back end: every blend equation and factor of
  OpenGL ES 3.2 with the constant color, per-target enables and write masks, fixed-point formats
  blended in unsigned normalized arithmetic with the stated rounding, RGBA16F in binary32 rounded
  once, the 4x4 ordered dither of RGB565, and forwarding between updates of one quad. The advanced
  equations (multiply to HSL luminosity) run on a micro-programmed binary32 unit with the
  correctly rounded reciprocal and square root, at a reduced rate (`doc/numerics.rst`).
- Tile buffers in RGBA8, RGB565, RGB10A2 and RGBA16F (two words a quad) for every target of the
  build, double-buffered, with per-quad clear flags.
- Write-out of resolved and per-sample targets in all four formats clipped at their edges, with
  the box filter of `doc/numerics.rst`, clear elision of quads never written, CRC-32 tile
  signatures with compare and skip and the `write_all` bit, the spill of a tile's color, depth and
  stencil at full precision with the header's spilled flag, and the reload from a spill or a load
  of the target (`doc/memory.rst`).
- One AXI4 master of 128 bits for every client, with up to 32 reads and 32 writes outstanding
  under a budget per client (32 writes for each write client, sharing the limit). A write is
  ordered at its handshake into a two-deep queue of its client, and one that overlaps an earlier
  read of another unit waits for that read's last beat. A read once offered stays offered through
  an abort (`doc/interface.rst`).
- FIFOs and RAMs over 4,096 bits sit in the RAM wrappers, which map them to the PDK's macros,
  except the command front end's state table (see known issues). A 1R1W memory deeper than 64
  words is built from banks of `fakeregfile_64x64` or `fakeregfile_32x46`, because the pins of
  `fakeregfile_128x64` fail the detailed route at the macro's own power straps (`doc/layout.rst`,
  Units with memory macros).
- The block needs `rst_ni` low for at least one cycle of a running clock (`doc/interface.rst`).
- No output of the block follows an input in the same cycle. The command and vertex ports take up
  to two words into a skid register of two entries, whose ready is a register, and the APB port
  answers from registers (`doc/interface.rst`).

The specification starts at `doc/index.rst`. The register header is `sw/fsn_regs.h`.

## Running

The test command is `make ci`, which `.ci/run` runs after installing what it needs. It runs lint
(with the formatting check), the elaboration check, the tests, line and branch coverage, the
bounded proofs and the planted-fault table side by side under one job server of as many jobs as
there are cores, and ends with one `N passed, N failed` line. Each target's log is in `build/ci/`,
and `make check` runs the same targets one after another. `make test` runs the unit tests and the
top-level scenes of both builds, and `make test TESTS=name` runs one test, leaving its log in
`build/test/<name>/`. `make regress` runs the long scenes and further seeds named in
`REGRESS_ONLY` (`make list-regress`), and the test plan (`doc/test_plan.rst`, Test sets) names the
scene of `make test` that stands for each. Every top-level test also runs the proof checkers of
the chunk allocator and the quad interlock as concurrent assertions (`doc/formal.rst`).

Outside CI, `make synth` synthesizes both builds with the period freed down to the clock, and
each unit at the clock, and fails unless every run meets it (`doc/synthesis.rst`). On 8 cores it
took 21 minutes, and the large build's synthesis reported a peak of 11,812 MB of memory.
`make synth-least` reports the least period of both builds and decides nothing about the clock.

`make pnr` is the release check of layout. It lays out every unit of `PNR_UNITS`
(`pnr/units.mk`) at the slow and fast corners from one flow configuration and one SDC, proves each
routed netlist equal to its RTL (`make eqcheck`), and then runs the small build's synthesized
netlist at gate level (`make gate-test`, `make gate-reset`, `doc/signoff.rst`). It fails when a
layout misses the pass criterion of `doc/layout.rst`, when a proof does not end equivalent, when a
gate-level run fails, when any of these cannot run, and when a unit of `SYNTH_UNITS` is left out
of `PNR_UNITS`. Every unit is still attempted after a failure, and the target ends with one table
of each unit's layout, proof and wall times. The gate-level runs reuse the netlist of `make
synth` while its run finished and no file of `rtl/fsn_small.f` is newer.

The whole builds are far past 40,000 cells, so the layout runs unit by unit. The buffer
manager, the AXI master and primitive assembly are laid out at the large build's configuration,
the barycentric unit and the depth unit at the small build's, and every other unit at
`FSN_CFG_REDUCED` (tiles of 16, one lane, one render target, 16 tags), a configuration that no
build uses, because the small build leaves them past 40,000 cells. `make pnr-unit
UNIT=fsn_<unit>` lays out one unit.

One layout runs at a time on 3 cores (`PNR_CORES`), and the proof of each unit runs beside the
next layout on 2 threads (`EQ_THREADS`), with at most two such steps at once (`PNR_JOBS`). The
synthesis ahead of each step takes `SYNTH_THREADS`, by default every core. On 8 cores, after
`make synth`, the whole `make pnr` passed in 98 minutes: the 14 steps of synthesis and layout took
71 minutes one after the other, the proofs 25 to 3,070 s each (the depth unit's the longest, beside
the layouts), and the three gate-level runs 28, 43 and 11 s. Its largest process peaked at 10.5 GiB of
resident memory. On the AXI master alone (`make pnr PNR_UNITS=axi SYNTH_UNITS=axi`), in a run of
the design before the last change of the rasterizer, it took 5 minutes on an idle machine, with a
current gate-level netlist. The small build's synthesis, run first where the gate-level netlist is
not current, reported a peak of 5,533 MB in `make synth`.

`make model` runs the protocol models (it needs the Debian package `rumur`). The tools behind each
step, and their versions, are listed in `tools/README.rst`.

## Measured results

| figure | target | measured | make target |
|---|---|---|---|
| primitive assembly, vertices per clock | 1 | 1.000 | `make test TESTS=geom_rate` |
| projection, triangles per clock | 0.5 | 0.661 | `make test TESTS=geom_rate` |
| clipping, sub-triangles per clock once a polygon's vertices are known | 0.5 | 1.0 | `make test TESTS=geom_rate` |
| clipper, clocks to the first sub-triangle of a 9-vertex polygon, and of a triangle that crosses the near plane alone | | 754 and 243 (264 each in a run of such triangles, 245 in steady state) | `make test TESTS=geom_rate` |
| projection of a strip with 1% and 5% of its triangles crossing the near plane, triangles per clock | | 0.259 and 0.077 | `make test TESTS=geom_rate` |
| binner alone, one-tile triangles per clock, eight a tile visit, memory latency 100 to 400, each write client with a write channel of its own | 0.5 | 0.551 large, 0.557 small | `make test TESTS="bin_strip bin_strip_small"` |
| the same, bytes and write bursts per triangle | | 35.7 and 0.155 large, 33.2 and 0.140 small | `make test TESTS="bin_strip bin_strip_small"` |
| binner alone, the same with memory latency 10 to 30 | | 0.558 large, 0.557 small | `make test TESTS="bin_strip_fast bin_strip_fast_small"` |
| binner alone, tile-sized pairs, memory latency 100 to 400 (bound 0.23 and 0.27 at the block's one write channel, `doc/parameter_buffer.rst`) | | 0.273 large, 0.260 small | `make test TESTS="bin_pair bin_pair_small"` |
| binner at the top level, one-tile triangles per clock over the binning pass on 60 x 8 and 120 x 8 tiles, memory latency 100 to 400 | 0.5 | 0.469 large, 0.466 small at 32.0 and 32.2 bytes a triangle (0.447 and 0.445 at 33.5 and 33.8 with vertex records of 20 bytes) | `make test TESTS="tb_bin_rate_large tb_bin_rate_small"` |
| setup and rasterizer alone, fed by a testbench, triangles per clock, one quad each | | 0.870 both builds | `make test TESTS="raster_rate_large raster_rate_small"` |
| setup and rasterizer at the top level, one-quad triangles per clock from the first to the last change of `quads_rasterized` on 2 x 2 tiles, memory latency 100 to 400 and 10 to 30 | 0.5 | 0.547 large and 0.568 small at latency 100 to 400, 0.640 large and 0.633 small at 10 to 30 | `make test TESTS="tb_setup_rate_large tb_setup_rate_small"` |
| rasterizer, quads per clock on tile-sized triangle pairs (4,608 cycles at the least) | | 3.753 large, 0.994 small | `make test TESTS="raster_rate_large raster_rate_small"` |
| ordering and depth units alone, quads per clock, shader latency 50 to 300 | | 3.97 large, 0.99 small | `make test TESTS="qord_rate_large qord_rate_small"` |
| list reads in flight at memory latency 100 to 400, at most and on average | 16 | 16 and 13.1 | `make test TESTS="tsched_large tsched_small"` |
| system quad rate on the opaque workload, sustained from the first dispatch to the last retirement on 10 x 8 tiles | 3.6 large, 0.9 small | 3.769 large, 0.997 small | `make test TESTS="tb_rate_large tb_rate_small"` |
| the same over the whole pass, from the first list read to the last write response | | 3.608 large, 0.961 small | `make test TESTS="tb_rate_large tb_rate_small"` |
| color updates, quads per clock on one target: RGBA8 opaque, RGBA8 blended, RGBA16F opaque, RGBA16F blended | 4 and 2 large, 1 and 0.5 small, for a 32-bit target opaque and with a read | 4.00, 2.03, 2.01, 0.94 large; 1.00, 0.50, 0.50, 0.23 small | `make test TESTS="color_blend_large color_blend_small"` |
| blending workload, quads retired per clock against the shading bound of 1.46 and 0.37 (measured with write-out's budget at 16) | at the bound | 1.851 large, 0.492 small | `make test TESTS="tb_blend_rate_large tb_blend_rate_small"` |
| advanced blend equations, clocks per sample | reduced rate | 27.0 to 131.2 in both builds | `make test TESTS="blend_advanced_large blend_advanced_small"` |
| write-out, resolved RGBA8, 128-bit beats per clock after a tile's first quad row, and over the tile | 1 | 1.000 and 0.973 large, 1.000 and 0.955 small | `make test TESTS="wout_large wout_small"` |
| write-out on per-sample RGBA16F targets (every target of the build), memory latency 100 to 400, bytes per clock over the pass and lowest over a tile | 14.4 | 15.87 and 15.90 large, 15.46 and 15.72 small | `make test TESTS="tb_wout_rate_large tb_wout_rate_small"` |
| AXI bursts outstanding at once, reads and writes | 32 and 32 | 32 and 32 in both builds | `make test TESTS="tb_axi_outstanding_large tb_axi_outstanding_small"` |
| line and branch coverage of rtl/ by the top-level scenes of the coverage set, every cover point hit | 90% on each build | 97.5% lines and 96.2% branches on each build, every unit above 90% (clipper 94.3% and 91.4%), every cover point hit, in the last `.ci/run` | `make coverage` |
| bounded proofs of the chunk allocator and the quad interlock (depth 12, 12, 14 and 15) | | 292, 325, 159 and 376 s of wall time beside the other targets of `make ci` | `make formal` |
| clock, 2,222 ps at the slow corner, whole builds | met | met by 24.5 ps large (3,246,327 cells, 656,748 um2, latest path a colour bank's fixed-point conversion) and by 60.0 ps small (1,524,829 cells, 285,242 um2, latest path a step of setup's reciprocal), each built with the period freed down to the clock; the small build's least period was 1,940 ps before the last change of the rasterizer, and was not measured since (`doc/synthesis.rst`) | `make synth-large`, `make synth-small`, `make synth-least-small` |
| clock, units alone under the unit port budgets with 222 ps margin, a tenth of the period (`doc/synthesis.rst`) | met | met by every unit: cfe 11, pa 1, clip 3, bin 30, pbm 26, tsched 5, setup 27, rast 39 (large) and 10 (small), qord 10, zs 66, bary 4, cbe 25 (small build), wout 21 and axi 0 ps | `make synth-unit UNIT=fsn_<unit> SYNTH_UNIT_SDC=syn/fsn_unit_margin.sdc` |
| layout, unit by unit at WC and BC, 450 MHz: every net routed, no DRC violation, no negative setup or hold slack (`doc/layout.rst`) | met | met by all 14 units, and none has a negative recovery or removal slack either. Cells after layout and worst setup slack at WC: at the large configuration fsn_pbm (43,714, 77.6 ps), fsn_axi (35,535, 107.0) and fsn_pa (57,570, 222.5); at the small one fsn_bary (44,416, 374.7) and fsn_zs (48,503, 199.5); at `FSN_CFG_REDUCED` fsn_cfe (49,915, 346.9), fsn_tsched (83,835, 117.0), fsn_qord (67,698, 203.8), fsn_wout (83,901, 141.3), fsn_bin (106,602, 124.0), fsn_clip (165,613, 144.7), fsn_setup (252,207, 169.4), fsn_rast (161,105, 112.5) and fsn_cbe (387,881, 192.4); worst hold slack 13.5 ps (fsn_tsched at BC), worst removal slack 25.7 ps (fsn_clip at WC) and worst recovery slack 594.3 ps (fsn_cfe at WC) | `make pnr-unit UNIT=fsn_<unit>`, `make pnr-table` |
| equivalence of a unit's netlist with its RTL, at its layout configuration | proved | routed netlists of all 14 units proved equal to their RTL, in 25 to 3,070 s of proof in the last `make pnr`: the colour back end (387,881 cells) in 673 s and the depth unit (48,503 cells) in 3,070 s, the longest | `make eqcheck UNIT=fsn_<unit> NETLIST=<routed netlist>` |
| gate level: the small build's synthesized netlist in the smoke scene, from drawn values and from unknown values, and its control outputs known after the shortest reset (one cycle) from unknown values | pass | pass, all three (3,812, 3,812 and 310 cycles), on the netlist of 1,524,829 cells that `make synth-small` gives for this design, in the last `make pnr` | `make gate-test`, `make gate-reset` |

The quad-rate scene prints each tile's timeline and every unit's stall cycles by cause, and
`doc/performance.rst` gives the breakdown. On the 6 x 4 tile scene that it used before (one
frame that reads 43,312 bytes in 467 bursts in both builds and writes 125,440 bytes in 963 bursts
large and 51,712 bytes in 562 bursts small), the access time by the model of `doc/memory.rst` is
what `ACCESS_TIME` reports for the DRAM timing registers that the test sets (283,634,730 and
518,221,620 units), and the testbench checks it per pass against its own count of the AXI
traffic. These byte and access-time figures were not measured again on the 10 x 8 tile scene.

## Known issues

- The binner misses its rate at the top level (0.469 large and 0.466 small triangles a clock
  against 0.5 over the binning pass, `tb_bin_rate_*`, a known failure). Alone, where each of its
  two write clients has a write channel of its own, it meets it. The block has one write channel
  of 16 bytes a clock, busy in about 94% of the pass, and the workload writes 32.0 (large) and
  32.2 (small) bytes a triangle, against 33.5 and 33.8 with vertex records of 20 bytes
  (`doc/parameter_buffer.rst`, Binner rate at the top level). Of these, 4.1 bytes a triangle are
  beats without strobes in the gaps of the gathered windows and header runs. Sending each run of
  strobed beats as a burst of its own gave 0.365 (large), because the bursts then need more
  writes outstanding than the block has, so the windows keep their gaps. Index records of 3
  bytes and header writes at one a clock at the end of the pass are the next savings, and neither
  is built. From the first vertex to the last, the pass bins 0.505 (large) and 0.502 (small)
  triangles a clock, and the end of the pass writes every tile's header after the last vertex.
  Reads are not checked against the block buffers and the gather stage, as the
  plan has it. Nothing reads the pool while binning, and a render starts only once every binning
  write is answered, which `doc/parameter_buffer.rst` states instead. No test shows that the
  binner's checks of header reads against its merge stage and its queued header writes are needed,
  and `make bin-without` has not been run since the block buffers. The binner may take one more
  triangle in the cycle of a failure, which no test aims at.
- A possible hang after a reset during a reload (`tb_partial_reset_*`, still listed as known
  failures, blocks the release until traced). On the previous design both builds' runs stopped
  after the reset that falls while a spilled tile is reloaded, with the simulator at full load and
  no simulated cycle to show, and ended at their wall-clock limit. On this design both passed in
  the last `.ci/run` (83 s large, 41 s small). The cause was never traced, so the runs stay listed
  until it is.
- A malformed draw goes unreported in `tb_malformed_shifted_large` (a known failure), which
  passed before the vertex port took its skid register. The stream's draw 12, which the model
  finds malformed, is taken by the block without `ERR_VERTEX_COUNT`, and its pass renders where
  the model expects it aborted. The cause has not been traced, and the same scene without the
  shift and the small build pass. A malformed stream that renders is a robustness fault, which
  blocks the release.
- The binner's unit test `bin_partial_tight` fails in the large build (a known failure). On a
  pool of 5 chunks with triangles up to 480 pixels, the log entry of the sixth overflow names tile
  88, where the testbench expects tile 84, the first tile of the failing triangle not yet
  written. No other check of the run fails, so the lists and the resume agree with the testbench,
  and the cause (the binner or the testbench's expectation) has not been traced. The small build
  passes it.
- The AXI master holds a write until the last beat of every overlapping earlier read of another
  unit. The binner's and write-out's writes wait for their own reads only until AR, and those
  units order the two themselves. The top-level memory model reads data at AR, so only the unit
  test `axi_random` can show a write overtaking a read. The read channel has one skid buffer, so a
  client that holds back read data, as the binner does while its own write waits, stalls every
  client's reads. That could hang a binner write that waits for another unit's read, which needs
  overlapping memory regions, and a pass whose surfaces overlap is now rejected when it begins
  (`tb_surfaces_*`). The hang itself was found by reading and has no test.
- Timing: the small build meets 2,222 ps only when synthesis frees the period down to the clock
  (`make synth-small` 60.0 ps, and `make synth-large` 24.5 ps the same way). Given the clock itself,
  on the design before the last change of the rasterizer, synthesis judged the small build's clock
  out of reach and built every path only as fast as it judged in reach, so it missed by 434 ps.
  Setup's divider step, rewritten with its differences in parts, only moved that miss (557 ps, on a
  rasterizer sum), and that rewrite was not kept. Under the free period the slack is the layout
  estimate's at the clock, with the skews and clock slew of that mode. Synthesis builds every path
  only as fast as it judges the clock needs, so a small change of the RTL can move the slack by tens
  of picoseconds. Some wide adds still fill a stage and could be built slow in the same way: setup's
  corner depth (a 68-bit add behind three levels of full adders), its edge and area adds (51 bits),
  and the rasterizer's edge offsets, which are the latest path of the rasterizer's small-build
  margin run (10 ps). None is among the latest paths of the whole builds' last runs. The large
  build's least period was not measured, because its run did not finish within 37 minutes on a
  loaded machine. Every unit passes its margin check (`doc/synthesis.rst`) from the large build,
  where the margin row above takes them. From the small build (`SYNTH_UNIT_BUILD=small`) the clipper
  misses its margin by 0.9 ps, on its partial sums into a difference (`partial_sum_q` to
  `difference_q`), and the other 13 units meet it, by 0.2 ps (the AXI master) to 48.6 ps (setup).
  The rasterizer's figure (10 ps) is of this design, and the others were taken before its last
  change, which touched no other unit.
- The top's own logic belongs to no unit and is laid out by nothing: the reset synchronizer, the
  register of the merged events with its adders, and the AND of six units' idle flags that tells
  the tile scheduler the render side is empty (141 cells in `make synth-small`). Its paths are timed
  only in the whole builds' synthesis. Moving it into a unit of its own was tried: the idle AND,
  which joins half-period budgets on both sides, had no time of its own under the unit budgets,
  and the drawn-start scenes failed with the synchronizer moved, so the move was not kept.
- Layout (`make pnr-unit`, `doc/layout.rst`): not every unit is below 40,000 cells at its layout
  configuration. Primitive assembly (54,026 cells) and the barycentric unit (41,284) read no field
  that a smaller configuration lowers, and the front end, the tile scheduler, quad ordering,
  write-out, the binner, the clipper, setup, the rasterizer and the colour back end (up to
  362,587 cells) stay past 40,000 at `FSN_CFG_REDUCED`, the smallest configuration that
  elaborates. Each was laid out whole at those sizes. `FSN_CFG_REDUCED` is elaborated and linted
  (`make lint-builds`) but no test runs at it. The layout's port delays are taken against the
  first clock pin in name order among the unit's registers (`pnr/layout.sdc`), not against the
  clock source, so the skew of that one register against the rest of the unit enters every port
  path. At BC the timer leaves out the unconditional arc from `A` to `Y` of the XOR2 and XNOR2
  cells, which the fast library has and the slow one lacks, and times only their conditional
  arcs. The colour back
  end's fakeram macros have pins as close to their power straps as those of `fakeregfile_128x64`,
  and route clean all the same, for a reason not traced. The two-bank memories add 15,917 um2 of
  macro area to the large build and 9,550 um2 to the small one (`doc/layout.rst`).
- The platform gives each memory macro a single timing library, at the typical corner (TT, 0.7 V,
  25 C), and no slow or fast one. The layout reads that library at both WC and BC
  (`pnr/config.mk`), and synthesis reads it beside the slow-corner cells. Setup through a macro
  at WC and hold through a macro at BC are therefore timed with typical figures, and the margins
  of the macro paths at the two corners are not known.
- Equivalence (`make eqcheck`, `doc/signoff.rst`): the routed netlists of every unit are proved
  equal to their RTL, but the synthesized netlists that the layouts read were not checked on their
  own. The depth unit's proof took 3,070 s of its budget of 3,600 s on a shared machine in the last `make pnr`, far longer
  than those of larger units, so it can end undecided on a busier one, which fails `make pnr`. A
  fault far from the outputs can end undecided rather than with a counterexample, as a planted
  fault in a copy of a netlist did. Every proof lets an unknown of the RTL take any value. The gate-level smoke scene does not
  check the update log, because the testbench's probes cannot bind to the netlist, and the wiring of
  `fsn_top` is checked only by that scene.
- The tile counters of `doc/registers.rst`, Counters, are checked with one render target only
  (`tb_counter_lag_*`). `tile_written` and `tile_skipped` are timed at write-out's buffer
  release, which follows a written tile's last write data beat by 7 to 10 clocks in that scene,
  so their lag behind the AXI port varies and no read of them is checked against that port.
  One run does not always pin the lag of `tile_rendered`. A frame of the scene has 4 tile ends on
  the large build and 16 on the small one, and on seeds 1 to 4 the reads of a single frame fit
  lags as wide as 3 to 5 clocks, so a lag one clock off can pass a run (`make test` runs seed 1).
  On each build the frames of seeds 1 to 4 taken together fit only four clocks.
- The lags of `bin_entry`, `tri_binned`, the four cull counters, `tri_needs_clip`,
  `partial_render` and `hiz_reject` are not measured, because no port or probe shows their
  events. `tb_counter_lag_*` checks only their final values and that no read falls below an
  earlier one. The culls and `tri_needs_clip` are counted behind queues, and no single lag after
  the handshake of a triangle's last vertex fits their reads in every frame.
- The proof properties' simulation runs `pbm_alloc_sim` and `qord_order_sim` are registered after
  the test set of `make test` is fixed, so no target runs them. `pbm_alloc_sim` fails when run by
  name, with its stimulus check ("stimulus too thin") and no assertion failure, and
  `qord_order_sim` passes.
- A changed tile whose signature is compared is still read twice by write-out (554 cycles large,
  `wout_large`), because the staging buffer of the plan is not built. A tile's stored-signature
  read that shares a 16-byte word with the previous tile's signature write waits for that write's
  response, which can slow compared tiles. That was found by reading the design and has no test.
- A clipped polygon that crosses itself after snapping may be cut incompletely, as
  `doc/geometry.rst` specifies. The lobe wound against the polygon's sign is then not covered,
  samples of a left-out last triangle are covered once where the polygon winds zero times, and when
  no ear qualifies the rest of the polygon is culled, which can leave a gap. Each cut starts from
  the endpoint nearer the plane, so a far endpoint no longer moves a cut vertex by pixels, but
  snapping can still make a polygon near a guard-band corner cross itself. An ear of such a polygon
  can then cover a sample in a thin wedge where the polygon winds zero times and a neighbour covers
  it too, so that the sample is covered twice. That was found by reasoning and no test has shown it.
  The mesh campaign (`tb_clip_mesh_*`) keeps corner fans with polygons whose last three vertices are
  left out and finds every sample of its target covered once. It no longer reaches the cut where no
  ear qualifies, which only the unit test `geom_clip_cut` reaches, together with the refused-apex
  and refused-ear paths. `tb_clip_slivers_*` checks only that no sample of such a polygon is covered
  twice.
- No test reaches the clipper's cull of a polygon that a plane would take past 9 vertices
  (`overflow_q` in `fsn_clip_poly`), and no triangle is known that reaches it with each cut started
  from the endpoint nearer the plane. The sliver of the `clip` scene and of the reference vectors is
  cut to 8 vertices. The clipper's coverage figures were not measured again after the change of the
  cut.
- The clipper works on one polygon at a time, so a scene of many near-clipped triangles is slow
  (the clipper rows above).
- Vertices are matched to draws by the `DRAW` sequence number, which the driver must advance by 1
  to 32,767 and which is not checked. A stray `DRAW` whose number is far ahead makes the next
  pass's early vertices be dropped, and the vertex wait limit then ends that pass's draw as
  malformed, so the pass aborts with an error instead of rendering. Vertices sent for a `DRAW`
  that was swallowed into another packet make the next draw malformed unless they are at or behind
  the discard mark. The reference model drops discarded draws' vertices by sequence number over
  the whole run rather than through the discard mark, which agrees for correctly numbered streams
  and for the corrupted numbers that the kept fuzz streams carry.
- A vertex source that pauses for longer than `VERTEX_LIMIT` cycles (4,096 after reset) within a
  draw aborts its pass, which software avoids by raising the limit or writing 0 to turn it off.
- Hierarchical Z drops a tightening whenever a depth-writing quad of its block is still in flight,
  which limits how often bounds tighten. Every quad that can write depth counts as loosening,
  which is wider than the plan's rule. `make model` checks this rule, and its replay
  `model-hiz-unmoved` shows that counting only quads that move the bound would apply a stale
  tightening (covered by `qord_hiz_tighten_*`). The depth unit's side of the per-block count has
  no unit test.
- The quad ordering unit's rule that the quads which can hold a tag before dispatch (14) stay
  below a lane's tags stops elaboration where it is broken. The proofs' wrapper, with 4 tags a
  lane, breaks it and is not stopped, because it instantiates the lane alone. The Murphi pipeline
  model has no hold queue. `qord_interlock_sim` now orders quads by dispatch and no longer checks
  that dispatch follows submission order.
- The colour back end takes each lane's retirements into the bank of that lane, because quad
  ordering retires every quad on the lane of its bank, and its tile buffer port is always ready,
  because write-out never uses a buffer while the blend engine does. Both rules are checked by
  simulation assertions only (`fsn_qord`, `fsn_cbe`, `fsn_cbe_bank`). A retirement now reaches
  its bank one cycle later than before.
- The proofs of `make formal` are bounded, at depth 12 for the chunk allocator's two tasks, 14 for
  the quad interlock and 15 for its 4-clock progress bound (`doc/formal.rst`). With invariants
  that tie the interlock's checker to the lane's registers, k-induction at depth 2 passed its
  first induction step and was stopped undecided on the second, and abc pdr was stopped undecided
  at frame 13 (`make formal-run-qord_order-induct`). The invariants do not cover the hold queue,
  and the allocator has none. The proof checkers run as concurrent SVA in every top-level test of
  both builds (`dv/tb/fsn_tb_proof_binds.sv`), with forged shader tags allowed, an allocator model
  of 4,096 chunks (a larger pool fails the test) and a progress bound of 96 clocks in which no
  output of the lane is held back. That progress property ends where a quad leaves its chain, so a
  stall in the retirement path (mutant M25) is caught only by the testbench's watchdog.
- Planted faults (`dv/mutants/mutants.tsv`, deliberate test bugs applied to copies): rows whose
  lines moved or were reworded are followed through `dv/mutants/moves.tsv` and run again (M06,
  M07, M09, M13, M19 and M20), and M05, M11 and M21 are listed there as gone, with the commits that
  removed their logic. A row that is neither found nor listed fails the target. The replacements
  M31 to M37 stay, so 34 rows are live. In the last `.ci/run` `make mutants` took 936 s: 28
  caught, 3 gone, M24 and M35 waived with their reasons (`dv/mutants/dispositions.tsv`), and M07,
  M27, M30 and M34 proved equivalent. M19's branch was no longer reached once the vertex records
  took 18 bytes, and it is caught by the unit test `bin_partial_big`. M27, M30 and M34 are proved by SymbiYosys miters
  with abc on their own modules with the rest of the block cut away, starting both copies from
  zero registers. M07 is proved on the vertex table by k-induction at depth 2 with invariants
  written for it, each proved as well, and under the assumption that the stride changes only
  when a span starts after the last one has taken all its records, which the list reader keeps
  and no proof checks. M35, the binner's pool-release flag set instead of cleared on an abort, is
  equivalent only at block level, where the flag is cleared at the next pass start before it is
  read. M30's proof is the longest job (814 s in the last run).
- Coverage (`make coverage`, Verilator) runs a set of 29 scenes on each build, each kept because it
  alone hit a line, branch or cover point, and the surface scene, added without such a run because
  it alone reaches every pair compare of the surface check. Verilator 5.052 miscounts the blocks
  of a function that hold a `return` and the lines of a function's body after its first `return`,
  so those are left out of the figures (`dv/coverage/exclusions.tsv`). The depth lane's compares
  and stencil operations, the fixed-point blend factors and the front end's reserved-field masks,
  whose case items each return, are among them and are not measured. The functions of the RTL
  packages carry no coverage point, apart from the body of `fsn_beats_overlap`, so the advanced
  blend equations of `fsn_cbe_advanced_pkg` are not measured either. The other arms of functions
  that return are all hit on both builds, except one arm of the depth lane's conversion of shader
  depth. No top-level scene gives a shader depth that is rounded into a fixed-point depth format,
  because the shader model's depth values are four special values (-0.5, NaN, -0 and 1.5) or bit
  patterns below 2^24, which are denormals and the smallest normals and give 0 in those formats.
- The block holds `ret_ready_o` low only in the first cycle after a reset (both builds) and, in
  the large build, while a return lane's queue of bogus-tag errors is full. The specification
  requires the hold only after a reset, and blending alone never holds a return
  (`tb_return_stall_*`).
- `make regress` has never been run in full on this design. A run on the tree of the previous
  landing was stopped after 72 minutes at a load average of 45 to 55, having reached 18 of its 70
  tests: 19 runs passed, and `tb_clip_hiz_large` ran past its 600 s wall-clock limit (it passed
  alone in 253 s, and its limit is now 1,200 s). The small build's hierarchical-Z runs of edges,
  fans, formats, identity, lists, load, lost and malformed passed alone. Earlier, on a slightly
  older design, `tb_partial_span_large`, `tb_fuzz_long_small` seeds 1 to 4, `tb_fuzz_long_large`
  seed 2 and `tb_clip_slivers_long_*` seeds 1 to 3 passed. The fuzz, random, partial,
  large-limit and most hierarchical-Z runs were not reached on this design.
- No 8,192 x 8,192 target is simulated, since its write-out alone is 256 MB. The width and height
  limits are tested in `make regress` (`tb_large_limit_*`).
- CI runs past its aim of half an hour, and would run past its limit on a 2-core machine. The
  last `.ci/run` on this machine's 8 cores took 73 minutes of checks and ended with 371 passed and
  0 failed, with the four runs of the known failures reported as such. Its targets used about 555
  minutes of processor time (tests 381, coverage 135, mutants 21, formal 12, lint 6), against 230
  minutes and 28 minutes of checks in the run before it. Two top-level scenes run alone on both
  designs took the same time (`tb_smoke_large` 23 s on each, `tb_rate_large` 73 s and 76 s), so
  the cause of the longer run was not traced. The simulator runs several threads for each test,
  which the job count of `make test` does not bound, so a run with `JOBS=2` can keep more than
  two cores busy, and the long top-level scenes hold most of the tests' time.
- Weaknesses of the checks: the update-log comparison covers order, draw, triangle and pass or fail
  per sample, not stored values (the image checks those), and it leaves out a failing depth test
  wherever hierarchical Z may have rejected the quad; the `LAST_EPOCH` check takes the number of
  partial renders from the block's own counter, which is checked against the pool entries of the
  error log; clear elision is checked through the images only; the AXI order cases check the order
  of the address handshakes, not read data. With hierarchical Z on, an early depth test in which no
  sample passes cannot be traced to a dispatch, so it can stand in for a lost failing test of
  another triangle at the same sample. Two triangles swapped the same way at every sample they share
  would pass the update-log pairing and be caught only by the images.
- Under heavy load the simulator restarts long large-build scenes at a lower optimisation level
  after an internal fault, and such runs can pass their wall-clock limit.
- A reload or spill of depth waits word by word until the depth bank's pipeline is empty. Its
  effect on the rate has not been measured.
- Area: the colour back end holds 42% of the large build's area and 36% of its registers (`make
  synth-large`). Each bank blends RGBA16F with 40 binary32 adders and 32 multipliers, about 290 in
  the large build, which the stated four clocks per blended RGBA16F quad and target need. In quad
  ordering, the colours of a quad are copied through the read and retiring FIFOs (about 32,800
  registers), and the hold queues add about 18 Kbit of flops in the large build, not yet measured
  by synthesis. The reciprocal copies its divisor and triple through every stage (12,037 registers
  in `fsn_bary`). The state table of the command front end (4,352 bits) stays in flops, above the
  4,096-bit guideline, because every unit reads all eight state sets at once. The register groups
  of every unit are assessed in `doc/synthesis.rst`.
- Past the 600-line split guideline: `fsn_qord_lane.sv` (726 lines), `fsn_top.sv` (659, wiring
  and the top's own logic below), `fsn_clip_poly.sv` (634, of which 561 are logic) and `fsn_pbm.sv` (632). The splits of
  the clipper's polygon stage, the front end's parser, primitive assembly, the binner's tile stage
  and the manager have no equivalence proof. Their unit tests gave the same logs, cycle counts
  included.
