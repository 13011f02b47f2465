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
  with `abort_o`, an error log that keeps every entry until it is full, counters, DRAM
  access-time accounting and the interrupt (`doc/commands.rst`, `doc/registers.rst`). A pass
  whose `PASS_END` was accepted bins and renders in full whatever follows it. Errors between
  passes, such as a stray `DRAW` after a `PASS_END`, are logged once and discarded without
  aborting a pass or raising `abort_o`, and primitive assembly drops the vertices of discarded
  draws by their sequence number (`doc/commands.rst`, Errors between passes).
- Triangle lists, strips and fans with restart, provoking vertex, non-finite and frustum
  rejection, early culling above a stated rounding bound, the correctly rounded reciprocal of w,
  viewport transform, snapping to 16.8 and facing from the exact snapped area.
- Clipping against the near and far planes and the guard band into fans of up to 9 vertices,
  with canonical intersections, positive w, fan diagonals chosen after snapping from exact
  areas, ear clipping where no fan qualifies, and barycentrics in the original triangle. Every
  two sub-triangles of a polygon are separated, so a polygon that snaps across itself covers no
  sample twice (`doc/geometry.rst`).
- Binning with exact edge-against-tile tests, 64 write-combining lines, the 1,024-entry tail
  cache, a merge stage for header writes, segment and link writes of neighbouring tiles gathered
  into shared bursts, header reads 16 tiles at a time, primitive blocks with vertex
  de-duplication assembled in two on-chip block buffers and written whole, state records,
  segments and headers with epochs, and the read-after-write hold in the AXI master. Reservation is made tile by tile, and after a partial
  render the pool is released whole and binning resumes at the failing tile, so any pool from
  3 chunks upwards gives the same image (`doc/parameter_buffer.rst`).
- Tile walk in rectangular Morton order with headers read ahead, the segment chains of up to four
  tiles read ahead of the fetch, masked index records and vertex spans fetched up to four tiles
  ahead with up to 16 reads in flight, pointer and
  chain checks, the render-side state cache, and reload of spilled tiles and the render target's
  load operation through write-out before a tile starts.
- Setup with exact edge functions and the top-left rule, exact depth planes through one
  reciprocal per triangle, 8x8 block rasterization with 4x MSAA coverage, scissor and viewport.
- Quad ordering with tags and generation bits, the per-position interlock, reorder storage,
  early, late and demoted quads, bogus-tag checks and the age watchdog. Depth and stencil on
  D24S8 and D32F with two-sided stencil.
- Hierarchical Z: a minimum and maximum depth per 8x8 block of each tile buffer, loosened as
  the rasterizer accepts quads and tightened later by the depth unit with a per-block count, so
  that a stale tightening is dropped. Quads that must fail the depth test and leave stencil alone
  are rejected before dispatch and counted in `hiz_reject` (`doc/quad_ordering.rst`).
- Perspective-correct barycentrics, and the color back end: every blend equation and factor of
  OpenGL ES 3.2 with the constant color, per-target enables and write masks, fixed-point formats
  blended in unsigned normalized arithmetic with the stated rounding, RGBA16F in binary32
  rounded once, the 4x4 ordered dither of RGB565, and forwarding between updates of one quad.
  The advanced equations (multiply to HSL luminosity) run on a micro-programmed binary32 unit
  with the correctly rounded reciprocal and square root, at a reduced rate (`doc/numerics.rst`).
- Tile buffers in RGBA8, RGB565, RGB10A2 and RGBA16F (two words a quad) for every target of the
  build, double-buffered, with per-quad clear flags.
- Write-out of resolved and per-sample targets in all four formats clipped at their edges, with
  the box filter of `doc/numerics.rst`, clear elision of quads never written, CRC-32 tile
  signatures with compare and skip and the `write_all` bit, the spill of a tile's color, depth
  and stencil at full precision with the header's spilled flag, and the reload from a spill or
  a load of the target (`doc/memory.rst`).
- FIFOs and RAMs over 4,096 bits sit in the RAM wrappers, which map them to the PDK's macros,
  except the command front end's state table (see known issues).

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
scene of `make test` that stands for each. Outside CI, `make synth` runs the synthesis of both
builds and of each unit, and `make model` the protocol models (it needs the Debian package
`rumur`). The tools behind each step, and their versions, are listed in `tools/README.rst`.

## Measured results

| figure | target | measured | make target |
|---|---|---|---|
| primitive assembly, vertices per clock | 1 | 1.000 | `make test TESTS=geom_rate` |
| projection, triangles per clock | 0.5 | 0.661 | `make test TESTS=geom_rate` |
| clipping, sub-triangles per clock once a polygon's vertices are known | 0.5 | 1.0 | `make test TESTS=geom_rate` |
| clipper, clocks to the first sub-triangle of a 9-vertex polygon, and of a triangle that crosses the near plane alone | | 752 and 241 (262 each in a run of such triangles) | `make test TESTS=geom_rate` |
| projection of a strip with 1% and 5% of its triangles crossing the near plane, triangles per clock | | 0.260 and 0.077 | `make test TESTS=geom_rate` |
| binner, one-tile triangles per clock, eight a tile visit, memory latency 100 to 400 | 0.5 | 0.552 large, 0.561 small | `make test TESTS="bin_strip bin_strip_small"` |
| the same, bytes and write bursts per triangle | | 37.1 and 0.158 large, 34.6 and 0.142 small | `make test TESTS="bin_strip bin_strip_small"` |
| binner, the same with memory latency 10 to 30 | | 0.557 large, 0.561 small | `make test TESTS="bin_strip_fast bin_strip_fast_small"` |
| binner, tile-sized pairs, memory latency 100 to 400 (bound 0.23 and 0.27 at the block's one write channel, `doc/parameter_buffer.rst`) | | 0.278 large, 0.264 small | `make test TESTS="bin_pair bin_pair_small"` |
| setup and rasterizer, triangles per clock, one quad each | 0.5 | 0.870 both builds | `make test TESTS="raster_rate_large raster_rate_small"` |
| rasterizer, quads per clock on tile-sized triangle pairs | | 3.702 large, 0.994 small | `make test TESTS="raster_rate_large raster_rate_small"` |
| ordering and depth units alone, quads per clock, shader latency 50 to 300 | | 3.97 large, 0.99 small | `make test TESTS="qord_rate_large qord_rate_small"` |
| list reads in flight at memory latency 100 to 400, at most and on average | 16 | 14 and 7.0 | `make test TESTS="tsched_large tsched_small"` |
| system quad rate on the opaque workload, sustained from the first dispatch to the last retirement on 10 x 8 tiles | 3.6 large, 0.9 small | 2.883 large, 0.892 small | `make test TESTS="tb_rate_large tb_rate_small"` |
| the same over the whole pass, from the first list read to the last write response | | 2.768 large, 0.864 small | `make test TESTS="tb_rate_large tb_rate_small"` |
| color updates, quads per clock on one target: RGBA8 opaque, RGBA8 blended, RGBA16F opaque, RGBA16F blended | 4 and 2 large, 1 and 0.5 small, for a 32-bit target opaque and with a read | 4.00, 1.99, 2.01, 0.93 large; 1.00, 0.51, 0.50, 0.23 small | `make test TESTS="color_blend_large color_blend_small"` |
| blending workload, quads retired per clock against the shading bound of 1.46 and 0.37 | at the bound | 1.838 large, 0.493 small | `make test TESTS="tb_blend_rate_large tb_blend_rate_small"` |
| advanced blend equations, clocks per sample | reduced rate | 27.0 to 131.2 in both builds | `make test TESTS="blend_advanced_large blend_advanced_small"` |
| write-out, resolved RGBA8, 128-bit beats per clock after a tile's first quad row, and over the tile | 1 | 1.000 and 0.973 large, 1.000 and 0.955 small | `make test TESTS="wout_large wout_small"` |
| AXI bursts outstanding at once, reads and writes | 32 and 32 | 32 and 24 in both builds | `make test TESTS="tb_axi_outstanding_large tb_axi_outstanding_small"` |
| line and branch coverage of rtl/ by the 45 top-level scenes of the coverage set, every cover point hit | 90% on each build | 97.9% lines and 96.4% branches large, 97.8% and 96.3% small, every unit above 90% (clipper 94.1% and 91.4%) | `make coverage` |
| bounded proofs of the chunk allocator and the quad interlock (depth 12, 12, 14 and 15) | | 728 s of processor time | `make formal` |
| clock, 2,222 ps at the slow corner, whole builds (the large run without the last rasterizer and ordering changes, the small one also without the depth-step split and the multiplier change) | met | missed by 1,021 ps large and 644 ps small | `make synth-large`, `make synth-small` |
| clock, units alone under the unit port budgets with 50 ps margin, each run before the binner, manager, front-end, clipper and write-out changes of the same landing were merged | met | met by rast 25, setup 32, zs 74, pa 21, cfe 6 and pbm 20 ps; missed by axi 391, bin 192 and wout 140 ps; tsched, clip, bary and qord last run before later changes (`doc/synthesis.rst`); cbe not run | `make synth-unit UNIT=fsn_<unit> SYNTH_UNIT_SDC=syn/fsn_unit_margin.sdc` |

The quad-rate scene prints each tile's timeline and every unit's stall cycles by cause, and
`doc/performance.rst` gives the breakdown. On the 6 x 4 tile scene that it used before (one
frame that reads 43,312 bytes in 467 bursts in both builds and writes 125,440 bytes in 963 bursts
large and 51,712 bytes in 562 bursts small), the access time by the model of `doc/memory.rst` is
what `ACCESS_TIME` reports for the DRAM timing registers that the test sets (283,634,730 and
518,221,620 units), and the testbench checks it per pass against its own count of the AXI
traffic. These byte and access-time figures were not measured again on the 10 x 8 tile scene.

## Known issues

- The system quad rate misses its targets on the opaque workload (2.883 and 0.892 against 3.6 and
  0.9 quads per clock, sustained, `tb_rate_*`). The images are correct. The best figures, 3.174
  and 0.889, were measured with write-out's write budget at 32, which is back at 16 (see the AXI
  item below). The breakdown of the large build's loss at 16 was not measured. With the segment
  chains read ahead, the rasterizer with the ordering unit behind it is otherwise the slowest
  step, at 689 and 651 cycles a tile against 544 and 576 cycles of work. The first layer of a tile has more visible
  quads than the build has tags, so its last quads wait for shader returns, and the quads of later
  layers that the early test will kill queue behind them (`doc/performance.rst`). This is the
  third attempt at the rate.
- Write-out through a staging buffer is not built, because the measured buffer-pair stalls were
  small (1,612 cycles over the large build's 80-tile pass, none in the small one). A changed tile
  whose signature is compared is still read twice (553 cycles large, `wout_large`). Write-out's
  rate on a per-sample RGBA16F target at memory latency 100 to 400 has not been measured. A
  tile's stored-signature read that shares a 16-byte word with the previous tile's signature
  write waits for that write's response, which can slow compared tiles. That was found by
  reading the design and has no test.
- With a write budget of 32 for one client, the AXI master's unit test (`axi_random`) read stale
  data in its read-after-write phase, and the cause has not been found. Write-out's budget is
  therefore 16 writes, and `tb_axi_outstanding_*` reaches 32 reads but only 24 writes (a known
  failure), because the binner's writes and write-out's never overlap. At the top level no client
  other than write-out writes during a render, but the fault stands until it is understood.
- An abort withdraws a list read of the tile scheduler that is still waiting for ready, which the
  hold assertions of the scheduler, its fetch and the AXI master's read port forbid
  (`tsched_abort_offer_*`, a known failure). The read was never accepted, so no data is lost. The
  coverage build's run of `tb_axi_errors_small` reaches the same withdrawal on a DECERR, and is a
  known failure too.
- Timing: neither whole build meets 2,222 ps (missed by 1,021 ps large and 644 ps small,
  `make synth-large` and `make synth-small`). This is the third attempt. Synthesis relaxes every
  path once one misses by more than 15%, so the latest reported paths are slowed adds that meet
  the clock alone, and the path that first misses has not been found. The open static timer
  gives no usable paths before layout (`make sta-large`), because unbuffered nets of high fan-out
  dominate. Under the unit port budgets the AXI master misses by 391 ps on its write-request
  ready, which follows the request through the read-clash compare (a skid register there would
  let a later read overtake the write that it holds), and the binner and write-out miss by 192 ps
  and 140 ps on paths to their neighbours. The best whole-build figure is still -97 ps (large),
  from before blending, hierarchical Z and the present write-out.
- The binner meets its rate in its unit tests, where each of its two write clients has a write
  channel and 32 outstanding writes of its own. At the top level the AXI master budgets the binner
  16 and the manager 8 outstanding writes, which by the figures of `doc/parameter_buffer.rst`
  bounds the top level near 0.2 to 0.3 triangles per clock on the binner workload. That is
  computed, not measured. The gather stage's unstrobed beats raise the binner workload's traffic
  from 30.8 to 37.1 bytes a triangle (large). Reads are not checked against the block buffers and
  the gather stage, as the plan has it. Nothing reads the pool while binning, and a render starts
  only once every binning write is answered, which `doc/parameter_buffer.rst` states instead. No
  test shows that the binner's checks of header reads against its merge stage and its queued
  header writes are needed, and `make bin-without` has not been run since the block buffers.
- A clipped polygon that crosses itself after snapping may be cut incompletely, as
  `doc/geometry.rst` specifies. The lobe wound against the polygon's sign is then not covered,
  samples of a left-out last triangle are covered once where the polygon winds zero times, and
  when no ear qualifies the rest of the polygon is culled, which can leave a gap (once in 15,000
  random triangles with a vertex just outside a guard-band corner). Near a fold within a few
  subpixels of a shared vertex, two neighbours may still both cover a sample; that is reasoned,
  not tested. `tb_clip_slivers_*` checks only that no sample of such a polygon is covered twice,
  and its CI form was not run against the clipper before the separation rule.
  `tb_clip_slivers_long_*` has not been run. The refused-apex and refused-ear paths are reached
  only by the unit test `geom_clip_cut`.
- The clipper works on one polygon at a time, so a scene of many near-clipped triangles is slow
  (the clipper rows above).
- Vertices are matched to draws by the `DRAW` sequence number, which the driver must advance by 1
  to 32,767 and which is not checked. A stray `DRAW` whose number is far ahead makes the next
  pass's early vertices be dropped, and that draw then stays open until a soft abort. Vertices
  sent for a `DRAW` that was swallowed into another packet make the next draw malformed unless
  they are at or behind the discard mark. The reference model drops discarded draws' vertices by
  sequence number over the whole run rather than through the discard mark, which agrees for
  correctly numbered streams only. The stray scene places its offsets exactly only with no
  driver gaps and short latencies.
- A draw whose vertices stop before its count, with no later vertex, stays open until a soft
  abort, which drains it, and the next pass renders (`tb_short_draw_*`).
- Hierarchical Z drops a tightening whenever a depth-writing quad of its block is still in
  flight, which limits how often bounds tighten. Every quad that can write depth counts as
  loosening, which is wider than the plan's rule. `make model` checks this rule, and its replay
  `model-hiz-unmoved` shows that counting only quads that move the bound would apply a stale
  tightening (covered by `qord_hiz_tighten_*`). The message model took 277 s of its 300 s limit
  with two checker threads on a loaded machine. The depth unit's side of the per-block count has
  no unit test.
- The proofs of `make formal` are bounded, at depth 12 for the chunk allocator's two tasks, 14 for
  the quad interlock and 15 for its 4-clock progress bound (`doc/formal.rst`). abc pdr left the
  interlock undecided after 25 minutes, and k-induction at depth 6 fails its induction step,
  because the checkers are not tied to the registers of the design by invariants. The proof
  properties run as concurrent SVA in `pbm_alloc_sim` and `qord_order_sim`, not in the
  top-level tests, whose spoofed tags and large pools break the checkers' assumptions.
- Planted faults (`dv/mutants/mutants.tsv`, deliberate test bugs applied to copies): M05, M06,
  M07, M13, M19, M20 and M21 left the table when their lines were rewritten, and M31 to M37 were
  drawn in their place, so 30 are live. M27, M30 and M34 are proved equivalent on their own
  modules with the rest of the block cut away, by SymbiYosys miters with abc, because the
  partitioning of eqy had not finished after 10 minutes. The miters start both copies from zero
  registers. M24 and M35 are waived with their reasons (`dv/mutants/dispositions.tsv`): M35, the
  binner's pool-release flag set instead of cleared on an abort, is equivalent only at block
  level, where the flag is cleared at the next pass start before it is read.
- Coverage (`make coverage`, Verilator) was measured in a `.ci/run` on the tree before write-out's
  write budget went back to 16 and the self-test vectors were fixed. Its run of
  `tb_axi_errors_small` failed on the scheduler fault above (the fetch withdraws a waiting list
  read on the DECERR), so that run is a known failure and its data is not merged. Every cover
  point was hit there. `COVERAGE_KNOWN_MISSES` still lists the binner, the clipper and three cover
  points, which that run met. Functions that return are left out of the figures, because Verilator
  5.052 counts no coverage on them.
- The block holds `ret_ready_o` low only in the first cycle after a reset (both builds) and, in
  the large build, while a return lane's queue of bogus-tag errors is full. The specification
  requires the hold only after a reset, and blending alone never holds a return
  (`tb_return_stall_*`).
- `tb_partial_span_large` runs only in `make regress`, because the large build's spills of a
  triangle over 129 tiles outlast CI's time, and it is listed as a known failure. `make regress`
  was not run on this design. `tb_partial_midway_*` covers the pool running out partway along a
  primitive in both builds.
- The long fuzz run (`tb_fuzz_long_*`) last covered all 4,000 of its seeded malformed streams
  before the rule for errors between passes changed, 1,998 of 2,000 correct on the large build
  and 1,996 of 2,000 on the small one. The failing streams are kept as tests of their own
  (`tb_fuzz_seed*`), which pass. It has not been run since.
- No 8,192 x 8,192 target is simulated, since its write-out alone is 256 MB. The width and
  height limits are tested in `make regress` (`tb_large_limit_*`).
- CI has the six targets, but `.ci/run` is far above its aim of half an hour. On this 8-core
  machine its tests took 79 minutes, its planted faults 41 and its coverage about 85 with the
  builds, on a loaded machine. On a 2-core machine it would pass the 120-minute limit.
- Weaknesses of the checks: the update-log comparison covers order, draw, triangle and pass or
  fail per sample, not stored values (the image checks those), and it leaves out a failing
  depth test wherever hierarchical Z may have rejected the quad; the `LAST_EPOCH` check takes
  the number of partial renders from the block's own counter, which is checked against the
  pool entries of the error log; the tile counters are checked with one target only; clear
  elision is checked through the images only; the AXI order cases check the order of the address
  handshakes, not read data. With hierarchical Z on, an early depth test in which no sample
  passes cannot be traced to a dispatch, so it can stand in for a lost failing test of another
  triangle at the same sample. Two triangles swapped the same way at every sample they share
  would pass the update-log pairing and be caught only by the images.
- Under heavy load the simulator restarts long large-build scenes at a lower optimisation level
  after an internal fault, and such runs can pass their wall-clock limit (`tb_clip_large` and
  `tb_malformed_large` needed 1,500 s at a load average above 45).
- A reload or spill of depth waits word by word until the depth bank's pipeline is empty. Its
  effect on the rate has not been measured.
- Area: the colour back end holds 45% of the large build's area and 37% of its registers
  (`make synth-large`). Each bank blends RGBA16F with 40 binary32 adders and 32 multipliers,
  about 290 in the large build, which the stated four clocks per blended RGBA16F quad and target
  need. In quad ordering, the colours of a quad are copied through the read and retiring FIFOs
  (about 32,800 registers). The reciprocal copies its divisor and triple through every stage
  (12,037 registers in `fsn_bary`). The state table of the command front end (4,352 bits) stays
  in flops, above the 4,096-bit guideline, because every unit reads all eight state sets at once.
  The register groups of every unit are assessed in `doc/synthesis.rst`.
- Past the 600-line split guideline: `fsn_qord_lane.sv` (692 lines), `fsn_clip_poly.sv` (634,
  of which 561 are logic) and `fsn_pbm.sv` (632). The splits of the clipper's polygon stage, the
  front end's parser, primitive assembly, the binner's tile stage and the manager have no
  equivalence proof. Their unit tests gave the same logs, cycle counts included.
