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
  assembled in two on-chip block buffers and written whole, state records, segments and headers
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
scene of `make test` that stands for each. Every top-level test also runs the proof checkers of
the chunk allocator and the quad interlock as concurrent assertions (`doc/formal.rst`).

Outside CI, `make synth` runs the synthesis of both builds and of each unit, `make pnr` lays
out the units one at a time at the slow and fast corners and checks each run's reports
(`doc/layout.rst`), `make eqcheck UNIT=fsn_<unit>` proves a unit's synthesized or routed
netlist equal to its RTL, `make gate-test` and `make gate-reset` run the small build's
synthesized netlist (`doc/signoff.rst`), and `make model` runs the protocol models (it needs the
Debian package `rumur`). The tools behind each step, and their versions, are listed in
`tools/README.rst`.

## Measured results

| figure | target | measured | make target |
|---|---|---|---|
| primitive assembly, vertices per clock | 1 | 1.000 | `make test TESTS=geom_rate` |
| projection, triangles per clock | 0.5 | 0.661 | `make test TESTS=geom_rate` |
| clipping, sub-triangles per clock once a polygon's vertices are known | 0.5 | 1.0 | `make test TESTS=geom_rate` |
| clipper, clocks to the first sub-triangle of a 9-vertex polygon, and of a triangle that crosses the near plane alone | | 752 and 241 (262 each in a run of such triangles) | `make test TESTS=geom_rate` |
| projection of a strip with 1% and 5% of its triangles crossing the near plane, triangles per clock | | 0.260 and 0.077 | `make test TESTS=geom_rate` |
| binner alone, one-tile triangles per clock, eight a tile visit, memory latency 100 to 400, each write client with a write channel of its own | 0.5 | 0.552 large, 0.561 small | `make test TESTS="bin_strip bin_strip_small"` |
| the same, bytes and write bursts per triangle | | 37.1 and 0.158 large, 34.6 and 0.142 small | `make test TESTS="bin_strip bin_strip_small"` |
| binner alone, the same with memory latency 10 to 30 | | 0.557 large, 0.561 small | `make test TESTS="bin_strip_fast bin_strip_fast_small"` |
| binner alone, tile-sized pairs, memory latency 100 to 400 (bound 0.23 and 0.27 at the block's one write channel, `doc/parameter_buffer.rst`) | | 0.278 large, 0.264 small | `make test TESTS="bin_pair bin_pair_small"` |
| binner at the top level, one-tile triangles per clock over the binning pass on 60 x 8 and 120 x 8 tiles, memory latency 100 to 400 | 0.5 | 0.447 large, 0.445 small (0.217 and 0.216 with the manager held to 8 writes) | `make test TESTS="tb_bin_rate_large tb_bin_rate_small"` |
| setup and rasterizer, triangles per clock, one quad each | 0.5 | 0.870 both builds | `make test TESTS="raster_rate_large raster_rate_small"` |
| rasterizer, quads per clock on tile-sized triangle pairs (4,608 cycles at the least) | | 3.753 large, 0.994 small | `make test TESTS="raster_rate_large raster_rate_small"` |
| ordering and depth units alone, quads per clock, shader latency 50 to 300 | | 3.97 large, 0.99 small | `make test TESTS="qord_rate_large qord_rate_small"` |
| list reads in flight at memory latency 100 to 400, at most and on average | 16 | 14 and 7.0 | `make test TESTS="tsched_large tsched_small"` |
| system quad rate on the opaque workload, sustained from the first dispatch to the last retirement on 10 x 8 tiles | 3.6 large, 0.9 small | 3.765 large, 0.996 small | `make test TESTS="tb_rate_large tb_rate_small"` |
| the same over the whole pass, from the first list read to the last write response | | 3.609 large, 0.964 small | `make test TESTS="tb_rate_large tb_rate_small"` |
| color updates, quads per clock on one target: RGBA8 opaque, RGBA8 blended, RGBA16F opaque, RGBA16F blended | 4 and 2 large, 1 and 0.5 small, for a 32-bit target opaque and with a read | 4.00, 1.99, 2.01, 0.93 large; 1.00, 0.51, 0.50, 0.23 small | `make test TESTS="color_blend_large color_blend_small"` |
| blending workload, quads retired per clock against the shading bound of 1.46 and 0.37 (measured with write-out's budget at 16) | at the bound | 1.834 large, 0.490 small | `make test TESTS="tb_blend_rate_large tb_blend_rate_small"` |
| advanced blend equations, clocks per sample | reduced rate | 27.0 to 131.2 in both builds | `make test TESTS="blend_advanced_large blend_advanced_small"` |
| write-out, resolved RGBA8, 128-bit beats per clock after a tile's first quad row, and over the tile | 1 | 1.000 and 0.973 large, 1.000 and 0.955 small | `make test TESTS="wout_large wout_small"` |
| write-out on per-sample RGBA16F targets (every target of the build), memory latency 100 to 400, bytes per clock over the pass and lowest over a tile | 14.4 | 15.88 and 15.90 large, 15.48 and 15.74 small | `make test TESTS="tb_wout_rate_large tb_wout_rate_small"` |
| AXI bursts outstanding at once, reads and writes | 32 and 32 | 32 and 32 in both builds | `make test TESTS="tb_axi_outstanding_large tb_axi_outstanding_small"` |
| line and branch coverage of rtl/ by the top-level scenes of the coverage set, every cover point hit | 90% on each build | 97.8% lines and 96.2% branches on each build, every unit above 90% (clipper 94.1% and 91.4%), every cover point hit but `return_stalled` (known issues) | `make coverage` |
| bounded proofs of the chunk allocator and the quad interlock (depth 12, 12, 14 and 15) | | 399, 605, 470 and 668 s of wall time beside the other targets of `make ci` | `make formal` |
| clock, 2,222 ps at the slow corner, whole builds (the large run without the last rasterizer and ordering changes, the small one also without the depth-step split and the multiplier change) | met | missed by 1,021 ps large and 644 ps small | `make synth-large`, `make synth-small` |
| clock, units alone under the unit port budgets with 50 ps margin (`doc/synthesis.rst`) | met | met by axi 34, bin 45, wout 3, setup 32, zs 74, pa 21, cfe 6 and pbm 20 ps (the last five before the latest changes elsewhere); missed by rast 16 and cbe 81 ps (cbe from the small build); tsched, clip, bary and qord last run before later changes | `make synth-unit UNIT=fsn_<unit> SYNTH_UNIT_SDC=syn/fsn_unit_margin.sdc` |
| layout, unit by unit at WC and BC, 450 MHz: every net routed, no DRC violation, no negative setup or hold slack (`doc/layout.rst`) | met | met by fsn_cfe (43,571 cells, worst setup 100.1 ps at WC) and fsn_pa (56,382 cells, 86.2 ps); fsn_pbm (435 DRC) and fsn_zs at the small configuration (2,129 DRC) fail; other units not laid out | `make pnr-unit UNIT=fsn_<unit>`, `make pnr-table` |
| equivalence of a unit's netlist with its RTL | proved | routed fsn_cfe (296 s); synthesized fsn_axi, fsn_pa, fsn_bary, fsn_zs, fsn_wout, fsn_qord, fsn_setup and fsn_tsched, each before the latest changes of its unit | `make eqcheck UNIT=fsn_<unit>` |
| gate level: the small build's synthesized netlist (1.4 M cells) in the smoke scene, from drawn values and from unknown values, and its control outputs known after a 10-cycle reset from unknown values | pass | pass from drawn values and after reset, on a netlist synthesized before the ordering, AXI master and assembly changes of the same landing; from unknown values only with a change to the binner that was taken out again (known issues) | `make gate-test`, `make gate-reset` |

The quad-rate scene prints each tile's timeline and every unit's stall cycles by cause, and
`doc/performance.rst` gives the breakdown. On the 6 x 4 tile scene that it used before (one
frame that reads 43,312 bytes in 467 bursts in both builds and writes 125,440 bytes in 963 bursts
large and 51,712 bytes in 562 bursts small), the access time by the model of `doc/memory.rst` is
what `ACCESS_TIME` reports for the DRAM timing registers that the test sets (283,634,730 and
518,221,620 units), and the testbench checks it per pass against its own count of the AXI
traffic. These byte and access-time figures were not measured again on the 10 x 8 tile scene.

## Known issues

- The binner misses its rate at the top level (0.447 large and 0.445 small triangles a clock
  against 0.5, `tb_bin_rate_*`, a known failure). Alone, where each of its two write clients has a
  write channel of its own, it meets it. The block has one write channel of 16 bytes a clock, and
  the binner workload writes 33.8 to 37.1 bytes a triangle, which bounds the top level below 0.48
  triangles a clock. The gather stage's unstrobed beats raise that traffic from 30.8 to 37.1 bytes
  a triangle (large). Reads are not checked against the block buffers and the gather stage, as the
  plan has it. Nothing reads the pool while binning, and a render starts only once every binning
  write is answered, which `doc/parameter_buffer.rst` states instead. No test shows that the
  binner's checks of header reads against its merge stage and its queued header writes are needed,
  and `make bin-without` has not been run since the block buffers. The binner may take one more
  triangle in the cycle of a failure, which no test aims at.
- The AXI master holds a write until the last beat of every overlapping earlier read of another
  unit. The binner's and write-out's writes wait for their own reads only until AR, and those
  units order the two themselves. The top-level memory model reads data at AR, so only the unit
  test `axi_random` can show a write overtaking a read. The read channel has one skid buffer, so a
  client that holds back read data, as the binner does while its own write waits, stalls every
  client's reads. That could hang a binner write that waits for another unit's read, which needs
  overlapping memory regions that the specification forbids. It was found by reading and has no
  test.
- Timing: neither whole build meets 2,222 ps (missed by 1,021 ps large and 644 ps small, `make
  synth-large` and `make synth-small`, on older trees; a synthesis of the small build for the
  gate-level runs missed by 812 ps on a tree before the AXI master's write queue, with its latest
  path in setup). This is the third attempt. Synthesis relaxes every path once one misses by more
  than 15%, so the reported paths are slowed adds that meet the clock alone, and the path that
  first misses has not been found. Under the unit port budgets the colour back end (small build)
  misses by 81 ps on its buffer port and retire lanes, which take a request through to their ready
  in the same cycle, and the rasterizer by 16 ps on a lane's depth sum. The best whole-build
  figure is still -97 ps (large), from before blending, hierarchical Z and the present write-out.
- Layout (`make pnr-unit`, `doc/layout.rst`): only the front end and primitive assembly are laid
  out clean. The buffer manager and the depth unit fail the route at the pins of the
  `fakeregfile_128x64` macro, 131 of whose 210 pins lie closer than the 72 nm wide-metal spacing
  to the macro's own power straps (every fake macro of the PDK has such pins). With each 128-word
  memory mapped onto two `fakeregfile_64x64` both routed clean in a run on a modified copy, which
  is not in the RTL. The AXI master is not laid out because its synthesis misses the clock, and
  the setup, clipper, binner, tile scheduler, rasterizer (119,752 cells even at the small
  configuration), quad ordering, barycentric, colour back end and write-out units are not laid
  out. The layout's port delays are taken from one register's clock pin, whose skew against the
  rest of the unit enters every port path.
- Equivalence has not been run for the binner, colour back end, clipper, buffer manager and
  rasterizer, and the units' proofs were run before their latest changes. Only the front end's
  routed netlist is proved. Every proof lets an unknown of the RTL take any value. The gate-level
  smoke scene does not check the update log, because the testbench's probes cannot bind to the
  netlist, and the wiring of `fsn_top` is checked only by that scene. The specification gives no
  minimum reset length, and the tests hold reset for 10 cycles.
- The small build's netlist started at unknown values (`gate_smoke_x_small`, `make gate-test`, a
  known failure) passed only while the binner compared its header window with the read queue's
  head just when a read waited. That qualification hung the binner's unit test `bin_partial`
  together with the binner's timing changes and was taken out again, so the unknown head of the
  empty queue again reaches the merge stage's run close on the gates. On silicon that head holds a
  stale window, which can close a merge run early.
- A changed tile whose signature is compared is still read twice by write-out (554 cycles large,
  `wout_large`), because the staging buffer of the plan is not built. A tile's stored-signature
  read that shares a 16-byte word with the previous tile's signature write waits for that write's
  response, which can slow compared tiles. That was found by reading the design and has no test.
- A clipped polygon that crosses itself after snapping may be cut incompletely, as
  `doc/geometry.rst` specifies. The lobe wound against the polygon's sign is then not covered,
  samples of a left-out last triangle are covered once where the polygon winds zero times, and
  when no ear qualifies the rest of the polygon is culled, which can leave a gap (once in 15,000
  random triangles with a vertex just outside a guard-band corner). Near a fold within a few
  subpixels of a shared vertex, two neighbours may still both cover a sample; that is reasoned,
  not tested. `tb_clip_slivers_*` checks only that no sample of such a polygon is covered twice.
  The refused-apex and refused-ear paths are reached only by the unit test `geom_clip_cut`.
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
- The quad ordering unit's rule that the 14 quads which can hold a tag before dispatch stay below
  a lane's tags holds in both builds (64 tags a lane) but is not checked at elaboration, and the
  proofs' wrapper, with 4 tags a lane, breaks it. The Murphi pipeline model has no hold queue.
  `qord_interlock_sim` now orders quads by dispatch and no longer checks that dispatch follows
  submission order.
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
- Planted faults (`dv/mutants/mutants.tsv`, deliberate test bugs applied to copies): M05, M06,
  M07, M13, M19, M20 and M21 left the table when their lines were rewritten, and M31 to M37 were
  drawn in their place, so 30 are live. M27, M30 and M34 are proved equivalent on their own
  modules with the rest of the block cut away, by SymbiYosys miters with abc, because the
  partitioning of eqy had not finished after 10 minutes. The miters start both copies from zero
  registers. On a loaded machine the proofs of M30 and M34 ran past their 20-minute limit. M24 and
  M35 are waived with their reasons (`dv/mutants/dispositions.tsv`): M35, the binner's
  pool-release flag set instead of cleared on an abort, is equivalent only at block level, where
  the flag is cleared at the next pass start before it is read.
- Coverage (`make coverage`, Verilator) runs a set of 27 scenes on each build, each kept because
  it alone hit a line, branch or cover point in a run of the former set of 45. In a `.ci/run` of
  the set every cover point but `return_stalled` was hit. That point was hit before only by the
  large build's `bin_corrupt`, and `tb_return_stall`, which holds returns back on purpose and
  passes in the simulator, stops at its watchdog under Verilator (not traced), so the point is a
  listed coverage miss. Functions that return are left out of the figures, because Verilator 5.052
  counts no coverage on them.
- The block holds `ret_ready_o` low only in the first cycle after a reset (both builds) and, in
  the large build, while a return lane's queue of bogus-tag errors is full. The specification
  requires the hold only after a reset, and blending alone never holds a return
  (`tb_return_stall_*`).
- `make regress` was run only in part on this design: `tb_partial_span_large` passed (17.6
  minutes), `tb_fuzz_long_small` seeds 1 to 4 (400 of 400 streams after the fix of the discard
  mark, seed 2 run again), `tb_fuzz_long_large` seed 2 (100 of 100) and `tb_clip_slivers_long_*`
  seeds 1 to 3 on both builds passed. The other seeds and the other long scenes were not run.
- No 8,192 x 8,192 target is simulated, since its write-out alone is 256 MB. The width and height
  limits are tested in `make regress` (`tb_large_limit_*`).
- CI is far above its aim of half an hour. A `.ci/run` on this machine's 8 cores took 73 minutes
  of checks, and its targets used about 530 minutes of processor time (tests 367, coverage 123,
  mutants 19, formal 16, lint 5), so a 2-core machine would need about four and a half hours, past
  CI's limit of 120 minutes. About 40 long top-level scenes hold most of the tests' time, and they
  would have to be shortened. This was the second attempt at the time.
- Weaknesses of the checks: the update-log comparison covers order, draw, triangle and pass or
  fail per sample, not stored values (the image checks those), and it leaves out a failing depth
  test wherever hierarchical Z may have rejected the quad; the `LAST_EPOCH` check takes the number
  of partial renders from the block's own counter, which is checked against the pool entries of
  the error log; the tile counters are checked with one target only; clear elision is checked
  through the images only; the AXI order cases check the order of the address handshakes, not read
  data. With hierarchical Z on, an early depth test in which no sample passes cannot be traced to
  a dispatch, so it can stand in for a lost failing test of another triangle at the same sample.
  Two triangles swapped the same way at every sample they share would pass the update-log pairing
  and be caught only by the images.
- Under heavy load the simulator restarts long large-build scenes at a lower optimisation level
  after an internal fault, and such runs can pass their wall-clock limit.
- A reload or spill of depth waits word by word until the depth bank's pipeline is empty. Its
  effect on the rate has not been measured.
- Area: the colour back end holds 45% of the large build's area and 37% of its registers (`make
  synth-large`). Each bank blends RGBA16F with 40 binary32 adders and 32 multipliers, about 290 in
  the large build, which the stated four clocks per blended RGBA16F quad and target need. In quad
  ordering, the colours of a quad are copied through the read and retiring FIFOs (about 32,800
  registers), and the hold queues add about 18 Kbit of flops in the large build, not yet measured
  by synthesis. The reciprocal copies its divisor and triple through every stage (12,037 registers
  in `fsn_bary`). The state table of the command front end (4,352 bits) stays in flops, above the
  4,096-bit guideline, because every unit reads all eight state sets at once. The register groups
  of every unit are assessed in `doc/synthesis.rst`.
- Past the 600-line split guideline: `fsn_qord_lane.sv` (726 lines), `fsn_top.sv` (635, wiring
  only), `fsn_clip_poly.sv` (634, of which 561 are logic) and `fsn_pbm.sv` (632). The splits of
  the clipper's polygon stage, the front end's parser, primitive assembly, the binner's tile stage
  and the manager have no equivalence proof. Their unit tests gave the same logs, cycle counts
  included.
