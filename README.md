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

- Command packets with `last` framing, validation of every field, the 8-slot versioned state
  table, pass sequencing, abort and drain with `abort_o`, the error log, counters, DRAM
  access-time accounting and the interrupt (`doc/commands.rst`, `doc/registers.rst`).
- Triangle lists, strips and fans with restart, provoking vertex, non-finite and frustum
  rejection, early culling above a stated rounding bound, the correctly rounded reciprocal of w,
  viewport transform, snapping to 16.8 and facing from the exact snapped area.
- Binning with exact edge-against-tile tests, 64 write-combining lines, the 1,024-entry tail
  cache, a merge stage for header writes, primitive blocks with vertex de-duplication, state
  records, segments and headers with epochs, and the read-after-write hold in the AXI master.
  Binning resumes after a partial render from the failing tile, with the pool released whole.
- Tile walk in rectangular Morton order with headers read ahead, segments, masked index
  records and vertex spans fetched up to four tiles ahead with up to 16 reads in flight,
  pointer and chain checks, and the render-side state cache.
- Setup with exact edge functions and the top-left rule, exact depth planes through one
  reciprocal per triangle, 8x8 block rasterization with 4x MSAA coverage, scissor and viewport.
- Quad ordering with tags and generation bits, the per-position interlock, reorder storage,
  early, late and demoted quads, bogus-tag checks and the age watchdog. Depth and stencil on
  D24S8 and D32F with two-sided stencil.
- Perspective-correct barycentrics, RGBA8 color write with write masks, and write-out of
  resolved and per-sample RGBA8 targets clipped at their edges.
- In write-out, the spill of a tile's color, depth and stencil with the header's spilled flag,
  and the reload channel, which fills a free tile buffer from the spill or by the render
  target's load operation (`doc/memory.rst`), and RGB10A2 and RGB565 (with its ordered dither)
  tile buffers beside RGBA8. Only the unit tests `color_large` and `color_small` exercise these
  so far (see the known issues).

The specification starts at `doc/index.rst`. The register header is `sw/fsn_regs.h`.

## Running

The test command is `make check` (lint, elaboration check, tests and the planted-fault table),
which `.ci/run` runs after installing what it needs; it ends with one `N passed, N failed`
line. `make test TESTS=name` runs one test, and each test leaves its log in
`build/test/<name>/`. Outside CI, `make regress` runs the long random top-level tests,
`make formal` the bounded proofs, `make synth` the synthesis of both builds and of each unit,
and `make model` the protocol models (it needs the Debian package `rumur`). The tools behind
each step, and their versions, are listed in `tools/README.rst`.

## Measured results

| figure | target | measured | make target |
|---|---|---|---|
| primitive assembly, vertices per clock | 1 | 1.000 | `make test TESTS=geom_rate` |
| projection, triangles per clock | 0.5 | 0.667 | `make test TESTS=geom_rate` |
| clipping, sub-triangles per clock once a polygon's vertices are known | 0.5 | 1.0 | `make test TESTS=geom_rate` |
| binner, one-tile triangles per clock, eight a tile visit, memory latency 100 to 400 | 0.5 | 0.413 large, 0.485 small | `make test TESTS="bin_strip bin_strip_small"` |
| binner, the same with memory latency 10 to 30 | | 0.596 large, 0.598 small | `make test TESTS="bin_strip_fast bin_strip_fast_small"` |
| binner, tile-sized pairs, memory latency 100 to 400 (bound 0.16 to 0.26, `doc/parameter_buffer.rst`) | | 0.115 large, 0.128 small | `make test TESTS="bin_pair bin_pair_small"` |
| setup and rasterizer, triangles per clock, one quad each | 0.5 | 0.870 both builds | `make test TESTS="raster_rate_large raster_rate_small"` |
| rasterizer, quads per clock on tile-sized triangle pairs | | 3.702 large, 0.994 small | `make test TESTS="raster_rate_large raster_rate_small"` |
| ordering and depth units alone, quads per clock, shader latency 50 to 300 | | 3.97 large, 0.99 small | `make test TESTS="qord_rate_large qord_rate_small"` |
| list reads in flight at memory latency 100 to 400, at most and on average | 16 list reads | 14 and 7.0 (both builds) | `make test TESTS="tsched_large tsched_small"` |
| system quad rate on the opaque workload | 3.6 large, 0.9 small | not measured | |
| system quad rate on the opaque workload | 3.6 large, 0.9 small | 0.435 large, 0.114 small | `make test TESTS="tb_rate_large tb_rate_small"` |
| clock, 2,222 ps at the slow corner | met | see `doc/synthesis.rst` | `make synth` |

## Known issues

- The system quad rate targets are not yet measured at the top level, because the workload test
  is not written.
- The list reader's own work, not memory, now bounds its rate. It takes a vertex span at one beat a
  clock and then emits the entry's triangles at four clocks each, one entry after another, so on
  the latency render of `tsched_*` it gives 5,435 triangles in 72,581 cycles with read data on 52%
  of the cycles. A run instrumented by hand counted about 4,300 of those cycles in which it waited
  for memory.
- The binner misses its rate at realistic memory latency (0.413 and 0.485 triangles per clock
  against 0.5, `bin_strip`). The large build is held by the binner's segment and link writes,
  the small one by the manager's block writes. Block buffers are not built.
- Timing: with setup and the rasterizer in, the large build misses 2,222 ps by 36 ps on the
  multipliers of `fsn_setup`, which alone misses by 27 ps (large) and 11 ps (small) (`make synth`).
- Partial renders are built in the front end, the tile scheduler, the binner and the
  parameter-buffer manager, and write-out can spill and reload a tile, each tested in its unit
  tests (`cfe_partial*`, `tsched_*`, `bin_partial*`, `color_*`). The scheduler's side of the
  reload channel is tied off in `fsn_top`, so no top-level test runs a partial render yet.
- The system quad rate misses its targets on the opaque workload (0.435 and 0.114
  against 3.6 and 0.9 quads per clock, `tb_rate_*`). The render phase takes about 5,000 cycles
  a tile, whose eight layers lie in eight primitive blocks. That is about one memory latency a
  block, which fits the list reader's one-at-a-time fetches below. The images are correct.
- The list reader streams tile headers ahead, but fetches each segment, primitive block and
  vertex span one at a time, so it does not yet keep 16 reads in flight.
- The binner misses its rate at realistic memory latency (0.091 and 0.104 triangles per clock
  against 0.5, `bin_strip`): it sends about one write burst per triangle, and 32 outstanding
  writes at 250 cycles carry only 0.13 bursts per clock.
- Timing: with setup and the rasterizer in, the large build misses 2,222 ps by 36 ps on the
  multipliers of `fsn_setup`, which alone misses by 27 ps (large) and 11 ps (small) (`make synth`).
- Timing: `make synth-small` misses 2,222 ps by 211 ps on the rasterizer's depth-gradient path
  (`u_rast` from `stage1_tri_q` to `stage2_depth_dy_q`). The same path came 6 ps short with the
  error log before its rewrite, while the elaborated `fsn_rast` is unchanged, so synthesis settles
  this path differently as other units change, and the path needs a shorter stage.
- Partial renders are not built. A pool overflow aborts the pass with `ERR_POOL_OVERFLOW` or
  `ERR_POOL_PRIMITIVE`, and spill and reload are absent. `tb_partial_*`, `tb_partial_span_*`,
  `tb_partial_error_*` and `tb_partial_reset_*` fail for this reason.
- A clipped polygon that intersects itself after snapping is cut into ears, and its last
  triangle is sent whatever its sign. In `geom_clip_nofan` one such last triangle has the
  opposite sign and covers a sample that the neighbouring triangle also covers, so the test fails.
- Hierarchical Z is not built, so `hiz_enable` has no effect.
- RGB565, RGB10A2, RGBA16F and blending are not built and are refused with `ERR_COMBINATION`, and
  `tb_formats_*` fails for this reason. The load operation is accepted and the tile scheduler asks
  for each load, but write-out does not load yet, so the tiles start cleared and `tb_load_*` fails
  on the image.
- Write-out reads a quad row of the tile buffer and only then writes its two pixel rows, so it
  does not reach one beat per clock. A resolved 32x32 RGBA8 tile (256 beats) takes 596 cycles,
  above the 512 rasterizer cycles of a tile in the quad-rate workload, and a spill moves about
  0.74 beats per clock (`make test TESTS=color_large`, first pass and first spill, with no
  memory stalls).
- A reload or spill of depth waits, word by word, until the depth bank's pipeline is empty,
  because the depth unit's buffer port shares the bank with the quads of the other buffer. Its
  effect on the quad rate has not been measured.
- Hierarchical Z is not built, so `hiz_enable` has no effect.
- RGBA16F and blending are not built. They, RGB565, RGB10A2 and the load operation are refused
  with `ERR_COMBINATION`, although RGB565 with its dither, RGB10A2 and the load operation are
  built in the color back end and write-out and pass the unit tests `color_large` and
  `color_small`. The top-level tests `tb_formats_*` and `tb_load_*` fail for this reason.
- Tile signatures, the signature compare and clear elision are not built. `tb_signature_*` fails.
- The proofs are bounded (depth 12 to 15). Unbounded runs did not finish within 15 minutes.
- Of the 30 planted faults in `dv/mutants/mutants.tsv`, M27 (ordering lane) and M30
  (rasterizer) survive their tests. Both change a default that is always overwritten or masked,
  but no equivalence proof finished within 20 minutes on these units, so the two rows stay out
  of `make mutants` until one does. Two other survivors are waived with their reasons, and M21
  left the table when a timing fix removed its line. M06's line went with the list reader's
  one-at-a-time fetch, so `make mutants` reports it as removed.
  of `make mutants` until one does. Two other survivors are waived with their reasons, M21
  left the table when a timing fix removed its line, and M05 (write-out) left it when the
  depth read of the spill rewrote its line.
- After the change to configuration type parameters, the planted-fault runner reports M04
  (color back end) as an error, because it elaborates `fsn_cbe` with the default `retire_t`,
  which has no fields.
- Line and branch coverage are not measured yet, and random-initial-state runs are made only by
  hand in some unit tests.
- The robustness target is not met on the streams run so far: seed 1 of `tb_fuzz_long_*`
  (100 malformed streams a build) ends 99 of 100 streams correctly in the large build and 97
  in the small one, under 99% together. The 2,000 streams a build of `make regress` have not
  been run in full. The failures fall into three cases. A `PASS_END` whose `last` is missing is
  the unsettled case of `tb_stretch_*`, and in an earlier run of these streams two such
  streams were still not idle after 300,000 cycles. A draw whose `seq` is corrupted so that its
  vertices read as left over is ended by the block's abort, while the model keeps it open
  into the next pass, takes that pass's vertices as left over and predicts a second
  `ERR_VERTEX_COUNT`. A blend packet whose enable bit is set gives `ERR_COMBINATION` at the
  next draw, which the model does not predict. `tb_fuzz_small` fails on its first two streams
  for the first two reasons.
- The width and height limits (8,192 x 16 and 16 x 8,192 targets) are tested only in
  `make regress` (`tb_large_limit_*`, which passes), because a run takes about 4 minutes in
  the large build and 1.5 in the small one. No 8,192 x 8,192 target is simulated, since its
  write-out alone is 256 MB.
- Line and branch coverage are not measured yet. Random-initial-state runs are made by four
  top-level tests (`tb_*_random_start_*`) and by hand in some unit tests.
- The 2,000 seeded malformed streams of the robustness target have not been run
  (`make regress` holds 25 seeds of the fuzz test).
- The error log can drop an entry when one source reports twice within its capture window; the
  overflow flag is then set.
- No test shows that the binner's checks of header reads against its merge stage and its queued
  header writes are needed. The AXI master's own hold is shown needed (`make bin-without`).
- No test shows that the binner needs the AXI master's read-after-write hold: a binner without
  the wait for earlier header writes still passed its tests.
- Area is large in places (`fsn_bary` about 451,000 cells, `fsn_qord` about 304,000 in the
  large build, `make synth`), and `fsn_tsched.sv` is past the 600-line split guideline.
  `fsn_bin_tile.sv` still holds about 620 lines of logic after its header reads and spare
  segments moved into modules of their own.
