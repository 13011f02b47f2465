Design review
=============

The architecture was reviewed before any RTL by working concrete cases through
it (operations that meet on the same state, full queues, and errors and resets
in mid-operation). Each fault below was shown by a failing case and fixed in
the architecture and this specification. Severity is high for a wrong image, a
lost quad or a hang, and medium for a missed performance target. A test marked
"not yet written" does not exist in the project yet.

.. list-table::
   :header-rows: 1
   :widths: 4 34 8 30 24

   * - #
     - failing case
     - severity
     - fix
     - test or run
   * - 1
     - A draw with discard makes its quads late, but their sample depths from
       the early stage are not kept and the shader returns none, so the late
       test has nothing to compare. Two-sided stencil at retirement lacks the
       facing bit.
     - high
     - Late depth storage per tag, written at the early stage, and the facing
       bit in the quad context.
     - ``tb_hiz_late_*``: discarding draws and shader depth over overlapping
       depth, with two-sided stencil on both windings, in D24S8 and D32F,
       with hierarchical Z on and off, per sample against the model.
   * - 2
     - A LESS draw at z = 0.3 covers a block while its quads wait for tags,
       then a GREATER draw at z = 0.6 is culled against the block's stale
       minimum of 1.0 although it is visible.
     - high
     - Loosening updates of hierarchical Z are applied when the rasterizer
       accepts a block, in rasterization order. Only tightening updates arrive
       later.
     - ``tb_hiz_stall_*``: a LESS writer over more quads than there are
       tags, with a slow shader, then a GREATER draw behind it, with
       hierarchical Z on and off. The test fails unless every tag was in
       flight.
   * - 3
     - A tile is evicted (segment and header written) and missed again 130
       cycles later. Its header read returns before the write lands, and the
       tile's earlier entries are lost.
     - high
     - The AXI unit holds a read that overlaps an outstanding write until the
       write's response.
     - Unit tests ``axi_random`` (read hold of the AXI unit), and
       ``bin_axi_hold`` with ``bin_axi_hold_small``: the binner through the
       AXI unit with late writes, early reads and 96 tiles in rotation.
       ``tb_axi_hold_small`` and ``tb_axi_hold_large`` (in ``make regress``):
       the same at the top level, on a target of more than 1,024 tiles so
       that tiles share a tail-cache entry. The unit tests and both builds of
       ``tb_axi_hold`` fail on a copy without the hold
       (``make bin-without``), the latter with wrong images and lost quads.
       A write that overlaps a read accepted before it also waits until the
       read's last beat is in, and ``axi_random`` has three directed cases of
       this, which fail when writes do not wait. The binner's AXI memory
       flags a read that leaves with or after an overlapping write that has
       no response. ``tb_axi_hold_small`` passes on seed 1.
   * - 4
     - A partial render spills a tile, and the binner then rewrites its header
       in the next epoch with the spilled flag clear. The final render clears
       the tile and loses its first draws.
     - high
     - The spilled flag counts from the pass's first epoch, and every header
       rewrite carries it.
     - Unit tests ``bin_random`` (header rewrites keep preloaded spilled
       flags), ``bin_partial`` and ``bin_partial_strip`` (flags set in each
       epoch are carried by the header rewrites of later epochs, on tiles with
       and without later draws). ``tb_partial_large`` and ``tb_partial_small``:
       partial renders, then draws on one spilled tile and none on the others,
       compared with the model and with the same stream on a pool that needs no
       partial render.
   * - 5
     - A 0.2 square-pixel triangle in a dense perspective mesh has a true
       determinant below the binary32 rounding error. It is culled as
       back-facing and leaves a hole.
     - high
     - Facing comes from the exact snapped area, and primitive assembly culls
       early only where the determinant exceeds its rounding bound.
     - Unit test ``geom_mesh``: dense meshes of sub-pixel triangles with
       back-face culling, every sample inside a front-facing mesh covered
       exactly once and the reversed mesh covering none.
   * - 6
     - A draw packet whose length field grows by two swallows the next header,
       so draws and vertex batches no longer pair up, and a swallowed end
       packet hangs the pass.
     - high
     - ``last`` frames every command packet, and every vertex carries its
       draw's sequence number.
     - Unit tests ``cfe_errors`` and ``cfe_random`` (malformed packets at the
       front end alone, among them wrong length fields and ``last``, also on
       the packet before the end packet), and the top-level tests
       ``tb_malformed_large``, ``tb_malformed_small`` and ``tb_fuzz_*`` with
       vertex batches.
   * - 7
     - A spurious return with a live tag blends garbage, and a real return
       with a corrupted tag never retires, so its position and tile never
       complete.
     - high
     - Generation bits in the tag, and an age watchdog that logs a lost quad,
       aborts the pass and reclaims the tags.
     - Unit tests ``qord_bogus_large`` and ``qord_bogus_small`` (returns with
       wrong generation, wrong lane and repeated tags at the ordering unit),
       and the top-level tests ``tb_bogus_*`` and ``tb_lost_*``, which check
       the log and idle within the specification's bound.
   * - 8
     - A one-tile target with a tiny pool reloads tile 0 before its spill
       writes have landed.
     - high
     - The read hold of finding 3, and a spill or flush ends only when all its
       write responses are back.
     - The one-tile run of ``tb_partial_*``: a 3-chunk pool, write latency
       300 to 400 and read latency 20 to 60.
   * - 9
     - A full-screen pair on an 8,192 x 8,192 target with a 4 MB pool fits in
       the large build but not in the small one, because a primitive reserved
       its space for every tile at once, so the builds disagree.
     - high
     - Resumable binning with reservation tile by tile. A primitive larger
       than the pool is drawn across partial renders and logged.
     - Unit tests ``bin_partial`` and ``bin_partial_small``: one stream with
       pools from 3 chunks upwards (none, one and up to 31 partial renders),
       each tile's triangles over the epochs equal to the exact overlap in
       both builds. ``tb_partial_*``: the same stream on both builds with pools
       of 3 to 16 chunks and 4,096, every image compared with the model, and
       ``tb_partial_span_*``: one primitive over more tiles than a 3-chunk pool
       can list.
   * - 10
     - After a reset in mid-traffic the epoch restarts, and an old header
       whose epoch matches is followed into overwritten chunks.
     - high
     - Header arrays are zeroed at allocation and after any reset, and every
       pointer and chain length read back is checked against the pool
       (epochs as in case 4 of the second table).
     - Unit tests ``cfe_reset`` (epoch back to 0 after a reset in traffic)
       and ``bin_axi_cut`` (resets in mid-pass, then a new pass on the same
       header array). ``tb_bin_abort_*``: a reset in mid-pass, then a pass on
       the same header array and pool. ``tb_bin_corrupt_*``: head, link and
       block pointers past the pool and a segment linked to itself, written
       into memory as the render starts.
   * - 11
     - Header, segment and block reads in series take 300 to 1,200 cycles
       against 512 cycles per tile, which caps the rate at 2.7 (large) and
       0.68 (small) quads per clock.
     - low
     - Header reads are streamed ahead, and the list reader works four tiles
       ahead.
     - ``tb_rate_large`` and ``tb_rate_small``: the quad-rate workload at
       memory latency 100 to 400.
   * - 12
     - Each tile re-reads about 10 KB of primitive blocks that it uses only in
       part, at least 624 cycles of reads against 512 per tile.
     - medium
     - Only the index records of the triangles in an entry's mask are
       fetched, then the span of vertices they use.
     - As finding 11, with each triangle pair drawn as its own strip: not yet
       written.
   * - 13
     - A header read, a segment write and a header write per tile visit need
       about 75 outstanding writes at the binner's target rate.
     - medium
     - A tail cache of 1,024 tiles, header reads only on its misses, segment
       appends by strobed writes, and a transaction budget per client.
     - ``bin_strip`` and ``bin_strip_small`` run the binner workload at memory
       latency 100 to 400. They measure 0.552 and 0.561 triangles per clock
       against 0.5, with no write client at its limit.
   * - 14
     - A quad whose return never comes keeps its position and tile busy, so
       the block never becomes idle.
     - high
     - The age watchdog of finding 7.
     - Unit tests ``qord_lost_large`` and ``qord_lost_small`` (a quad never
       returns, the loss is logged with an abort within the age window), and
       the top-level ``tb_lost_*`` and ``tb_lost_hiz_*`` (idle within 10,000
       cycles of the last AXI response after a lost quad, with hierarchical
       Z off and on).
   * - 15
     - With one-port macros and no write mask, the early depth
       read-modify-write halves a bank's rate, to 3.56 and 0.89 quads per
       clock on the quad-rate workload.
     - medium
     - Depth banks are 1R1W with early and late stages arbitrated. Color banks
       stay one-port, since a fully covered opaque retirement is one write and
       the shading bound (1.46 and 0.37 quads per clock) is below a bank's
       read-modify-write rate.
     - ``tb_rate_*`` for the quad-rate workload, and ``tb_blend_rate_*``:
       blended layers with the shader returning after 50 to 60 cycles, where
       retirement must reach the shading bound (known issue until blending is
       built).
   * - 16
     - Strips of tile-sized triangle pairs need about 80 bytes, a header read
       and two small writes per tile visit, above the write channel and the
       read budget at one triangle per two clocks whatever the merging.
     - medium
     - The rate target is measured on one-tile triangles with eight or more
       to a tile visit, and the pair workload is reported beside the bound
       that the memory interface sets on it. Headers are read 16 tiles at a
       time, and later misses in the window are answered from it.
     - ``bin_strip``, ``bin_pair`` and their small builds, with bytes, write
       bursts and header reads per triangle (:doc:`parameter_buffer`).
   * - 17
     - A header write waiting in the merge stage for a neighbour is overtaken
       by a header read of the same tile after a tail-cache miss, which
       returns the old header.
     - high
     - Reads are checked against the merge stage, a hit sends the waiting
       burst, and a render starts only when every binning write is answered.
     - ``bin_axi_hold``: a tile evicted and missed again while its header
       write waits in the merge stage, with late write responses. It also
       has not been shown to fail on a copy without the merge-stage check
       (known issue). ``tb_axi_hold_*`` runs the same pattern at the top
       level, and every ``tb_bin_*`` test checks that no render reads the pool
       while a binning write is unanswered. The pool is read only by the
       render, so the block buffers and the gather stage of segment writes
       need no read check of their own (:doc:`parameter_buffer`).
   * - 18
     - A block opened 600 bytes before its chunk end and filled by a list of
       clipped triangles runs past the chunk into a chunk of the other
       stream.
     - high
     - A triangle joins the open block only when its vertex records fit in
       the block's chunk. Each block is assembled in one of two block
       buffers, which hold the 96 vertex records that 32 triangles can have,
       and is written whole when it closes.
     - The decoders of the ``bin_*`` tests check that no block crosses its
       chunk and that no chunk holds both streams. ``pbm_alloc-write`` proved
       every block write inside a block chunk of the pool before the block
       buffers were built, and has not been run on them. At the top level,
       ``tb_bin_decode_*`` decodes every epoch of independent and clipped
       triangles on pools of 3 to 4,096 chunks with the same checks.
   * - 19
     - After a partial render the tail cache still points into a released
       chunk, and a later eviction overwrites the header that the spill wrote.
     - high
     - The flush writes back every header of the tail cache, and every
       release and abort invalidates the tail cache, the lines and the merge
       stage.
     - ``bin_partial_strip`` (tiles in the tail cache at every overflow) and
       ``bin_partial_abort`` (aborts in each step, then a new pass on the same
       header array). At the top level, ``tb_bin_tail_*`` (tiles in the tail
       cache at every overflow) and ``tb_bin_abort_*`` (a soft abort, then a
       new pass on the same header array).
   * - 20
     - A reset after 6 of 16 beats leaves the peer waiting for 10 beats, and an
       abort that empties the source leaves an issued burst without data.
     - high
     - A burst's address is requested only when all its beats are queued,
       an abort completes every requested burst, and ``rst_ni`` resets the
       peer too.
     - ``bin_axi_cut`` and ``bin_axi_cut_small``: aborts and resets while a
       write burst is half sent at the AXI port. ``tb_bin_abort_*``: a soft
       abort and a reset, each while a write burst is half sent at the top
       level's AXI port.

Six further cases are fixed in this specification.

.. list-table::
   :header-rows: 1
   :widths: 4 34 8 30 24

   * - #
     - failing case
     - severity
     - fix
     - test or run
   * - 1
     - A late quad's tightening of a block's hierarchical Z bound, computed
       from the depths before a newer draw loosened the bound at block
       acceptance, overwrites that loosening. The newer draw's quads are then
       culled although visible.
     - high
     - The hierarchical Z update rule of :doc:`quad_ordering`.
     - ``qord_hiz_tighten_large`` and ``qord_hiz_tighten_small`` (rasterizer
       with the testbench as depth unit). The large case fails on a copy
       without the numbering (``make hiz-numbering``).
   * - 2
     - A pass is aborted during its final render after some tiles and their
       signatures were written. In the next frame a tile whose new signature
       equals the stored one is skipped, although the target holds other data.
     - high
     - The ``write_all`` bit of the pass descriptor, which the driver sets for
       the first pass on a target and after any abort or reset.
     - ``tb_signature_abort_*``, which passes in the large build and is a known
       issue in the small one, where the frame after the abort renders the
       wrong quads. ``wout_large`` and ``wout_small`` (case signatures) write
       a target that no longer matches its still-matching signatures with
       ``write_all`` set, and every tile is written.
   * - 3
     - After snapping, one fan sub-triangle of a clipped polygon reverses.
       Culling it on its own sign leaves the neighbouring sub-triangles
       overlapping the adjacent triangle on the shared edge, so a sample is
       covered twice.
     - high
     - The polygon's diagonals are chosen after snapping from exact areas, so
       that no sub-triangle reverses (:doc:`geometry`).
     - ``geom_clip_reversed`` (unit test of the geometry path). No top-level
       test checks clipped triangles against the reference model yet.
   * - 4
     - A driver queues the next pass with a first epoch above the last one it
       knows, while the current pass still bins. A partial render of the
       current pass advances its epoch into the queued pass's range, so the
       queued pass reads the other pass's headers as current.
     - high
     - The block generates epochs itself, continuing from the last one used,
       and the descriptor has no epoch field.
     - Unit test ``cfe_epoch`` (epochs up to the last one, rejection, and a
       restart), and ``tb_partial_*`` and ``tb_bin_decode_*``, whose second
       pass is queued behind the partial renders of the first.
   * - 5
     - A draw that declares no discard returns a keep mask with cleared bits.
       As an early quad the mask cannot apply, but the same quad demoted to
       late behind a slow late quad would apply it, so the image depends on
       shader latency. Shader depth behaves the same way.
     - high
     - A keep mask or depth that the draw did not declare is ignored and
       logged as ``ERR_UNDECLARED``, for early and demoted quads alike.
     - Unit tests ``qord_random_large`` and ``qord_random_small`` (undeclared
       keep masks and depths among random returns, checked against their
       model and the log), and the directed case in ``qord_races_large`` and
       ``qord_races_small``.
   * - 6
     - A malformed end packet starts a discard that lasts until the next end
       packet, so the next pass is swallowed, and a command processor that
       stops sending leaves the block busy past the idle limit.
     - high
     - ``abort_o`` tells the command processor and the vertex source to drop
       the rest of the pass, the abort ends when the units have drained, and
       a begin packet always ends a discard.
     - Unit tests ``cfe_abort_idle`` (idle within 10,000 cycles while the rest
       of the pass is never sent) and ``cfe_errors`` (a malformed end packet
       followed by a valid pass), and the top-level ``tb_malformed_*``.

Segment chains read ahead and write-out's write limit
-----------------------------------------------------

The change of :doc:`performance` was reviewed from its text by a reviewer who
had no part in it. No fault was shown, and the six cases that the text left
open were settled as follows. A second review, of the RTL, showed the
faults of rows 7 to 9, and the AXI master's unit test showed row 6.

.. list-table::
   :header-rows: 1
   :widths: 4 34 8 30 24

   * - #
     - case
     - severity
     - fix or reason
     - test or run
   * - 1
     - An abort with segment reads of several slots in flight, then the next
       render starting while they return, among block and vertex beats of
       the same ID.
     - high
     - The read port keeps the kind of every read in flight, and each segment
       read's slot waits in a queue, so a late segment is dropped. The next
       render starts only after the front end's drain, which waits until the
       scheduler has no read in flight. The text now says so.
     - ``tsched_abort_large`` and ``tsched_abort_small``: aborts at twelve
       points of a list read with reads in flight, each followed by a checked
       render. That render starts only once the scheduler is idle, so no test
       returns a segment after the next start.
   * - 2
     - A segment read returns SLVERR or DECERR while other slots have reads in
       flight.
     - high
     - The chain of that slot reads no further, the fetch reports the error
       when it reaches the segment, and the abort empties every slot as in
       case 1.
     - ``tsched_segment_error_*`` (the error on a segment read of a tile
       ahead while four slots read, then a checked render),
       ``tsched_large``, ``tsched_small`` and ``tb_axi_read_error_*``.
   * - 3
     - A tile with a chain of four or more segments at latency 400, and a
       segment linked to itself.
     - medium
     - Each further segment costs one latency, which the text now says. The
       chain-length bound is checked before every segment read, with the
       same count as the fetch, which reports ``ERR_CHAIN`` at the same
       segment.
     - ``tsched_long_chains_*`` (lists of up to nine segments at latency 100
       to 400), ``tb_bin_corrupt_*`` (a self-linked segment gives
       ``ERR_CHAIN``).
   * - 4
     - A reset with segment reads in flight.
     - high
     - The slots and the read queue are reset with the block, and ``rst_ni``
       resets the AXI peer too, so no segment of before the reset returns.
     - ``tsched_reset_slots_*`` (a reset with three slots reading, then a
       checked pass), ``tb_reset_*``, ``tb_partial_reset_*`` and
       ``tsched_random_init``.
   * - 5
     - Tiles without a list in the current epoch, and reloads behind
       write-out's writes.
     - medium
     - A tile without a list in the epoch takes a slot but sends no read.
       Reads and writes have separate limits, and a reload never overlaps a
       write in flight, because spills are answered before the next render
       starts.
     - ``tb_partial_*`` (spilled tiles with and without new work, reloaded
       in the final render).
   * - 6
     - Write-out's write budget is raised to 32, the master's whole limit.
       With one client at 32, the read-after-write phase of the AXI master's
       unit test reads stale data.
     - high
     - The data was newer than expected, not stale. The master let a write
       go once an overlapping earlier read had left on AR, and the slave
       completed the write before it sent the read data. The fault does not
       depend on the budget, as the unit test also failed with 16 on seeds 2,
       3 and 5. A write now waits for the last beat of every overlapping
       earlier read of another unit. The binner's own reads keep the earlier
       rule, because the binner holds back read data while its write waits,
       which deadlocked ``bin_axi_cut_small`` under the stricter one. The
       budget is 32.
     - ``axi_random`` (random reads and writes of different units over one
       another, a check of every AW against the reads with beats to come, and
       a directed case that fails without the fix), ``bin_axi_cut_small``,
       ``tb_axi_outstanding_*``.
   * - 7
     - Write-out's read budget is raised to 32 for loads and reloads at long
       memory latency, but the outstanding-burst scene shows at most 16 reads
       of its ID.
     - medium
     - The load engine's queue of read owners holds 16 reads, which already
       set its limit, so the budget stays at 16 and the text says so.
     - ``tb_axi_outstanding_*`` prints the most reads of each ID and checks
       each against its budget.
   * - 8
     - The text said that a late segment is dropped also after the next render
       has started. That cannot occur, and the list reader would miss the
       start pulse in its drain if it did.
     - medium
     - The text now gives the front end's drain as the guarantee and the
       generation bit as a second guard.
     - ``tsched_abort_*``, aborts with reads in flight, each followed by a
       checked render.
   * - 9
     - An abort meets a segment read that waits for ready. The read is
       withdrawn, against the hold assertions of the fetch, of the scheduler
       and of the AXI master's read port, which has no abort input. A DECERR
       that ends the render does the same.
     - medium
     - A stop drops only the reads not yet offered. The header walk, the
       segment chain, the fetch and the list reader's state read keep an
       offered read until it is taken, and its data is dropped as that of
       any read of the stopped render.
     - ``tsched_abort_offer_*`` (fails on a copy without the fix).
       ``tb_axi_errors_small`` passes in the simulator. Its run in the
       coverage build, which showed the fault, has not been repeated.

Draws left waiting for vertices
-------------------------------

The long fuzz run showed the first case below on the small build (seed 2,
streams 78 and 84). The second was a known issue of the block. Both left a
draw open with nothing more to arrive on the vertex port, so the pass held
until a soft abort.

.. list-table::
   :header-rows: 1
   :widths: 4 34 8 30 24

   * - #
     - case
     - severity
     - fix or reason
     - test or run
   * - 1
     - A ``DRAW`` whose ``seq`` has a flipped bit lies ahead of its vertices,
       which are dropped as left over. The pass aborts with the discard mark
       at the corrupted number, the next pass's vertices that arrive before
       their header lie behind the mark and are dropped, and its draw waits
       for ever.
     - high
     - A cut draw that dropped left-over vertices sets the mark to the newest
       left-over number, and its own number is dropped only exactly until an
       open draw takes a vertex (:doc:`geometry`, Discard mark).
     - ``tb_fuzz_seed2_stream78_small``, ``tb_fuzz_seed2_stream84_small``
   * - 2
     - A draw whose vertices stop short of its count, with no later vertex,
       waits for ever.
     - high
     - The vertex wait limit (``VERTEX_LIMIT``) ends such a draw as malformed,
       and the pass aborts.
     - ``tb_short_draw_*``, which checks the limit's log entry and that the
       next pass renders.

Hold queue, read and write order, and vertex wait limit
-------------------------------------------------------

Three changes were reviewed by a reviewer who had no part in them: the hold
queue of the ordering lane (:doc:`quad_ordering`), the AXI master's order of a
write behind an overlapping read (:doc:`interface`, AXI master), and the
vertex wait limit and cut number of primitive assembly (:doc:`geometry`,
Discard mark and Vertex rules). Each case below was worked through cycle by
cycle against the text and the RTL. Each unit test named was run once, with
seed 1. The ordering unit's testbench now reports the hold queue's largest
fill, its fill when an abort rises, and the cycles in which it is full while
the lane has no free tag. Of the ordering unit tests that were run, only
``qord_bogus_small`` and ``qord_stall_abort_small`` filled the queue while
the lane had no free tag, and only ``qord_stall_abort_*`` had a full queue at
an abort. The rasterizer's walk ahead was not reviewed. One fault was shown
(row 12). It is not fixed, and its test is a known failure.

.. list-table::
   :header-rows: 1
   :widths: 4 34 8 30 24

   * - #
     - case
     - severity
     - fix or reason
     - test or run
   * - 1
     - An abort while the hold queue is full and a quad is on offer to the
       shader.
     - high
     - No fault. Under the abort the answers and the hold queue, late quads
       with tags included, drain one quad a cycle without joining a chain, the quad on offer stays until
       it is taken, and the tags are reclaimed only once the lane is empty,
       hold queue included.
     - ``qord_stall_abort_*``, in which the shader takes no quad from the
       lost quad's dispatch until 50 cycles into the abort, so every hold
       queue is full at the abort, and a checked pass follows.
   * - 2
     - A reset in the middle of a tile.
     - high
     - No fault. The hold queue is reset with the other queues of the lane.
     - ``qord_reset_small``
   * - 3
     - Hierarchical Z or the early test kills quads while earlier quads of
       the same position wait in the hold queue.
     - high
     - No fault. A killed quad has no tag and changes nothing at
       retirement, and the quads that pass leave the hold queue in
       rasterization order, so every chain is built as before. The depth of
       a held early quad was written at the early stage.
     - ``qord_hiz_tighten_small``, ``qord_races_small``,
       ``qord_random_small``
   * - 4
     - A late quad (blended or depth-writing) behind an early-killed quad of
       the same position, and an early quad behind a held late quad.
     - high
     - No fault. The late quad takes its tag and raises the position's
       pending count at the early stage, so a later quad of the position is
       demoted although the late quad has not yet joined the chain.
     - ``qord_races_small``, ``qord_random_small``
   * - 5
     - Two tile buffers alternating, with quads of both in the hold queue.
     - high
     - No fault. Tail entries and pending counts are kept per buffer. A
       buffer's count of quads in flight drops for a kill at the early stage
       and for a retirement, and its tile is reported done only at zero, so a
       held quad keeps its buffer from being reused.
     - ``qord_random_small`` (eight tiles on two buffers)
   * - 6
     - Every tag taken, the hold queue full and the shader slow.
     - high
     - No fault in either build. At most 14 undispatched quads hold a tag,
       and every dispatched quad is older than each held one, so it retires
       and gives its tag to the early quad at the head. A late quad takes a
       tag in the cycle of a dispatch only when two are free. The rule that
       the 14 stay below a lane's tags is not checked at elaboration, so a
       build with 14 or fewer tags a lane would build and could hang.
     - ``qord_bogus_small`` and ``qord_stall_abort_small``, whose hold
       queues were full with no free tag in 1 and 4 cycles. The exhaustion
       phase of ``qord_random_small``, which holds
       every return, did not fill the queue.
   * - 7
     - A bogus tag and a lost tag.
     - high
     - No fault. The return checks are unchanged, and a quad's age starts
       when it joins its chain, so a held quad is never overdue.
     - ``qord_bogus_small``, ``qord_lost_small``
   * - 8
     - A write-out write overlapping its own reload read of the same address.
     - high
     - No fault. The write waits only until the read's AR, but a spill of a
       tile follows its reload through ``reload_done`` and the render. A
       signature write shares its beat with three other tiles' signatures
       and writes only its own bytes.
     - ``axi_random``
   * - 9
     - The binner's header write against its own header read in flight.
     - high
     - No fault. Each header read waits until the header writes pushed
       before it are accepted, and a header write pushed after it makes the
       binner's copy of the window stale, so the old and the written data
       are both handled.
     - ``bin_axi_hold_small``, ``bin_abort_small``
   * - 10
     - An abort with writes waiting for the last beats of reads of another
       unit.
     - high
     - No fault shown. Offered reads are never withdrawn and every issued
       read returns its last beat. The read channel has one skid buffer, so
       a client that holds back read data stalls the reads of every client.
       A binner write that waited for another unit's read while the binner
       held back its own data would therefore hang, but the binner's writes
       meet other units' reads only where memory regions overlap, which is
       not allowed, and binning stops while a render runs.
     - ``axi_random``, ``tsched_abort_offer_small``. Worked through from
       the RTL only.
   * - 11
     - A soft abort in the cycle in which the vertex wait limit is reached.
     - high
     - No fault. The abort wins, so the draw is cut without a log entry and
       its number becomes the mark.
     - ``geom_limit_abort``
   * - 12
     - A pass's last draw whose vertices pause beyond the wait limit (64
       cycles in the test). The limit ends it as malformed and the pass
       aborts, as the text says. The draw's next vertex comes after the
       abort, and the first draw of the next pass takes it as left over,
       logs ``ERR_VERTEX_COUNT`` and aborts that pass too.
     - high
     - The draw's ``ITEM_DRAW_END`` is out before the abort rises, so the
       draw was not cut and set no mark. A draw that the limit ends now sets
       the mark and the cut number as a cut draw does (:doc:`geometry`,
       Discard mark).
     - ``geom_limit_late``
   * - 13
     - A stray ``DRAW`` followed by a cut draw with left-over vertices.
     - high
     - No fault. The stray header sets the mark, and the cut draw moves it
       to its newest left-over number and keeps its own number as the cut
       number, which the next open draw's first vertex clears.
     - ``geom_stray``, ``geom_abort_cut``. The top-level fuzz tests of this
       case were not run in this review.
   * - 14
     - Sequence numbers that wrap through zero, and a mark 32,767 numbers
       behind a draw.
     - high
     - No fault. The mark is compared modulo 2\ :sup:`16` and cleared by the
       first later vertex taken.
     - ``geom_errors``, ``geom_stray``

Colour back end lanes, binner failure report, AXI queue and memory banks
------------------------------------------------------------------------

Seven RTL changes were read against their parents by a reviewer who had no
part in them. They are the binner's failure report and window compare, the
AXI master's overlap function and write queue entry, the 1R1W memory built from
64-word banks, the colour back end's retire stage and always-ready buffer port,
the rasterizer's split depth add, and the elaboration check of the tag rule in
quad ordering. For the colour back end, ``fsn_qord``,
``fsn_qord_lane`` and ``fsn_qord_reorder`` were read for every path that hands
a quad to retirement. The other units' callers were not read beyond the
signals named below, and no change was checked by the equivalence checker in
this review. The testbench changes of the same commits were read, and their
document changes only where a row cites them. Each case was worked through
from the RTL, and the tests named in the last column were run on the changed
code once, with seed 1, where the column says so. No fault of the RTL was
shown.

.. list-table::
   :header-rows: 1
   :widths: 4 34 8 30 24

   * - #
     - case
     - severity
     - fix or reason
     - test or run
   * - 1
     - The binner's line stage meets a failed reservation (``VisitFail``, a
       visit with its fail bit, or a full line without a segment after a
       failed one) while a returned header of another line waits to merge,
       with room in the write queue. The sequencer enters overflow mode on
       that visit, but before the change the error was held back by any
       waiting merge, so the pass spilled without ``ERR_POOL_OVERFLOW`` or
       ``ERR_POOL_PRIMITIVE``.
     - high
     - No fault after the change. The error now waits on the same condition
       as the sequencer's visit branch (``merge_blocks_visit``), so a merge
       of a header outside the lines, which the sequencer serves first,
       still holds both back, and the four visit kinds all reach the error
       or no overflow. A merge of another line applied in the same cycle
       only moves that line. The new assertion that overflow mode is never
       entered without the error covers every entry, including the one from
       the segment decision.
     - ``bin_partial_small`` and ``bin_partial_abort_small`` pass on this
       landing in this review.
   * - 2
     - The binner's header window compare while no header read is queued,
       when the head of the read queue is old or, at gate level, unknown.
     - high
     - No fault. A read is offered only while it is queued (``read_valid_o``
       implies ``queued_o``), and an offered read stays until it is taken,
       so every read that leaves is still checked against the merge stage
       and held while it hits. Without a queued read, the compare only
       closed merge runs early, which no longer happens. The new assertion
       that the hit and the close are never unknown is the only check of the
       gate-level case in RTL simulation.
     - ``bin_axi_hold_small`` passes on this landing in this review. The
       merge-stage check itself has still not been shown to fail on a copy
       without it (known issue of finding 17 of the first table).
   * - 3
     - The AXI master's three beat-range compares (read hold against pending
       writes, write against reads of other units, younger read against
       queued writes) replaced by ``fsn_beats_overlap``.
     - high
     - No fault. Each call passes the page, first beat and end of one burst
       and then of the other, the test is symmetric in the two bursts, and
       the widths equal those of the ports (page of ``ADDR_W`` - 12 bits,
       first beat of 8, end of 9). The 4 KB rule that the 9-bit end relies on
       is asserted at every request port of both channels.
     - ``axi_random`` passes on this landing in this review.
   * - 4
     - The AXI master's write queue kept as an entry of request, beat end and
       older reads, in each of its moves (push into an empty queue, push
       behind an entry, pop with and without a second entry, pop and push in
       one cycle) and at reset.
     - high
     - No fault. Every branch writes the same fields as before. On a pop the
       second entry moves whole and its older-read mask is then cleared by
       the reads taken in that cycle, as before, because the later field
       assignment overrides the whole-entry move. The incoming entry takes
       ``read_kept`` exactly as the separate array did.
     - ``axi_random``, as row 3.
   * - 5
     - A 128-word 1R1W memory as two banks of ``fakeregfile_64x64``, with a
       read of one bank and a write of the other in one cycle, a read and a
       write of one word, and cycles without a read.
     - high
     - No fault. Each bank has its own enables, the read data is selected by
       the bank number registered at the read, and a read of the word being
       written returns the old word, as in one macro and in the flops. In a
       cycle without a read the selected macro model drives unknown data,
       as the one-bank build did, so a caller must keep read data itself.
       The macro area of such a memory rises from 46,474 to 79,104 (units
       of 0.01 um2 per 64-bit column, halo included), which
       :doc:`layout` states per build.
     - ``common_ram`` passes on this landing in this review. It checks that
       a 128-word 1R1W memory takes two banks.
   * - 6
     - The colour back end drops its lane-to-bank arbiter, and lane *l* feeds
       bank *l* (bank = ``{quad_y[0], quad_x[0]}``), on the rule that quad
       ordering retires every quad on the lane of its bank. Worked through
       for every path that hands a quad to retirement, in both builds:
       dispatch from the hold queue, early and late kills, late quads with
       the depth unit's pass mask, returns with a tag of another lane, an
       abort with retirements waiting, and the retire register's spare
       entry.
     - high
     - No fault. A quad enters lane *l* only from beat slot *l*, whose bank
       ``fsn_qord`` asserts at its input. Its tag, context and retirement
       stay in that lane, because the tag index carries the lane number, a
       return with another lane's tag is dropped as ``ERR_TAG_LANE``, and
       retirements leave only from the lane's own retiring queue with the
       position stored at dispatch. An early-killed quad never takes a tag
       and never retires. A late quad whose samples all fail retires on its
       lane with an empty mask. Under an abort no quad enters the retire
       register, its spare entry is dropped, and the quad already in it is
       handed over on its lane. The small build and the reduced layout
       configuration have one lane and one bank. The back end now asserts
       the rule at its input as well.
       Both checks are simulation assertions only. A quad that the
       rasterizer put on another lane would now be written into the wrong
       bank in silicon, where the arbiter used to route it by position,
       although the position interlock of quad ordering would already be
       wrong for it.
     - ``tb_release_abort_small`` (an abort with the pool's release
       pending) and ``tb_partial_reset_large`` (resets during a spill and a
       reload) pass on the change, with every assertion on, in this review,
       and so does ``color_large``, whose quads now come on the lane of their
       bank. The other colour unit tests were not run in this review.
   * - 7
     - The tile buffer port is always ready, on the rule that write-out never
       meets the blend engine on one buffer. Worked through for a tile handed
       over with blend writes still scheduled (an RGBA16F target blended
       before a fixed-point one), the second read of an RGBA16F quad, a
       reload into a free buffer while the other buffer blends, and an abort
       with a retirement in the new stage register.
     - high
     - No fault shown. A tile is now handed to write-out only when its
       buffer's count of quads in the back end is zero and no slot of any
       bank holds a write to that buffer. The second read of an RGBA16F quad
       follows an issue that fills two slots, so it is covered by the same
       condition. The count is raised when a quad enters the stage register,
       so a staged quad keeps its buffer busy, and the idle status waits for
       the stage to empty. The rule is checked by a new assertion in each
       bank (``read_valid_i`` never meets ``engine_use`` of its buffer).
       Before the change, a tile could be handed over while its RGBA16F
       write was still scheduled, and the old ready only stalled write-out
       in cycles of a port clash, so a read could take the word before that
       write. :doc:`synthesis` still lists the back end's ready and idle
       paths as failing and the skid registers as not made.
     - ``tb_rgba16f_large`` passes on the change in this review, with the
       tests of row 6. Write-out's own ordering of reloads against tile
       starts, which the rule also rests on, was taken from :doc:`memory`
       and not read in the RTL.
   * - 8
     - The rasterizer lane's 68-bit sample depth add split into a lower half
       and two upper sums, one with the carry in.
     - high
     - No fault. Both operands and the result are 68 bits unsigned, the
       upper sum is picked by the lower half's carry, and the carry out of
       the top is dropped as in the plain add, so the result is the same
       sum modulo 2\ :sup:`68` for every input.
     - ``raster_random_large`` and ``raster_random_small`` pass on the change
       in this review.
   * - 9
     - The rule that a lane's pending queue (6 quads) and hold queue (8)
       hold fewer quads than its tags, which row 6 of the previous table
       found unchecked at elaboration. Worked through for a lane whose hold
       queue has an early quad at its head and every other tag held by late
       quads that wait for dispatch.
     - high
     - No fault. At most 6 late quads wait in the pending queue and 7 behind
       the early head, and the quad on offer to the shader and every
       dispatched quad give their tags back without waiting for the held
       quads, so a lane with more than 13 tags always frees one. Elaboration
       of ``fsn_qord`` now stops where the two queues hold as many quads as
       a lane's tags or more, one tag stricter than needed. Both builds have
       64 tags a lane, and the reduced layout configuration has 16.
     - Lint of the small build on a copy with 14 tags stops with the check's
       message, in this review. Synthesis and the other elaborating tools
       were not run on that copy.

Compact vertex records, overlapping surfaces and registered ports
-----------------------------------------------------------------

Three changes were reviewed from their text before their RTL, against the requirements and this
specification: vertex records with 24-bit coordinates and a gather stage without beats lacking
strobes, the rejection of overlapping surfaces when a pass begins, and a register behind every
ready and output of the block.

.. list-table::
   :header-rows: 1
   :widths: 4 34 8 30 24

   * - #
     - failing case
     - severity
     - fix
     - test or run
   * - 1
     - On the binner workload the four segments of a gathered window take their entries at the
       same beat offset, and link writes land at beats 3, 7, 11 and 15, so sending each run of
       strobed beats as its own burst makes every write a burst. At 0.5 triangles a clock the
       binner and the manager would need 57 writes outstanding at 400 clocks (large build)
       against the 32 of the block.
     - medium
     - A gathered window stays one burst, so its gaps still send beats without strobes. Splitting at
       every gap measured 0.365 triangles a clock (large build) against 0.470 with whole windows.
     - ``tb_bin_rate_*`` give bytes and bursts a triangle by kind and the cycles each write client
       is at its limit (:doc:`parameter_buffer`, Binner rate at the top level).
   * - 2
     - The merge stage's header runs send beats without strobes between the headers they hold,
       so a rule that no such beat is sent does not hold as stated.
     - low
     - The merge stage keeps one run per window, and :doc:`parameter_buffer` states which gaps send
       beats without strobes. Every other beat without strobes fails a top-level test.
     - ``tb_bin_rate_*`` count the beats without strobes by kind.
   * - 3
     - With a stride of 26 bytes a record can touch three beats (record 1 is bytes 170 to 195),
       and fields cross beat boundaries (z of record 4 at bytes 254 to 257).
     - low
     - Records are packed and extracted at byte granularity over three beats.
     - ``bin_block`` and ``tsched_small``: blocks of 96 records with and without barycentrics, masks
       that pick every beat offset, records compared field by field.
   * - 4
     - Range sizes taken from the larger of the two builds' needs reject passes that the sizes
       of the present specification allow, such as a pool placed right after the 1 MiB header
       array of an 8,192 x 8,192 target in the large build.
     - high
     - The larger sizes are the specified sizes in both builds: the header array takes
       16 * ceil(W / 16) * ceil(H / 16) bytes, the signature array 4 * ceil(W / 16) *
       ceil(H / 16), and the spill surfaces are sized with tiles of 32 (:doc:`memory`).
     - ``tb_surfaces_*``: every pair of surface kinds sharing one 16-byte word, wrapping surfaces, a
       surface in a row's padding, and touching surfaces that render, against the model.
       ``cfe_overlap`` and ``cfe_small_overlap`` at the unit.
   * - 5
     - Pitch times height is more than a target touches. Two targets that are the left and
       right halves of one image share no byte but would be rejected.
     - medium
     - A target occupies its rows up to the last written byte of its last row, rounded up to
       16 bytes (:doc:`memory`).
     - ``tb_surfaces_*``: every pair of surface kinds sharing one 16-byte word, wrapping surfaces, a
       surface in a row's padding, and touching surfaces that render, against the model.
       ``cfe_overlap`` and ``cfe_small_overlap`` at the unit.
   * - 6
     - An APB write to the pool registers while the check runs would let a pass bin into a pool
       that was never checked.
     - medium
     - The pool registers are sampled once, when the last word of ``PASS_BEGIN`` is accepted,
       and that sample feeds the size check, the overlap check and the pass.
     - ``cfe_overlap``: pool registers written in the cycles of the check.
   * - 7
     - A ``PASS_BEGIN`` that logs ``ERR_PHASE`` against the open pass before it could start its
       own pass unchecked.
     - medium
     - Every ``PASS_BEGIN`` that starts a pass is checked.
     - ``cfe_overlap``: an overlapping ``PASS_BEGIN`` inside an open pass.
   * - 8
     - The code of the new error, the code of a wrapping range and the word index of the log
       entry were not given, so a model could not predict the entry.
     - low
     - ``ERR_OVERLAP`` for both, with the word index of the last word (:doc:`commands`).
     - ``tb_surfaces_*``: every pair of surface kinds sharing one 16-byte word, wrapping surfaces, a
       surface in a row's padding, and touching surfaces that render, against the model.
       ``cfe_overlap`` and ``cfe_small_overlap`` at the unit.
   * - 9
     - With a register behind the vertex port, a vertex of a later draw taken in the last cycle
       of ``abort_o`` reaches the draw matching after the abort has ended, meets the next pass's
       first draw and makes it malformed.
     - medium
     - A vertex taken while ``abort_o`` is asserted is dropped at the register's input.
     - ``geom_abort_tail`` and ``tb_vport_abort_*``: vertices of a later draw offered up to the last
       cycle of ``abort_o`` and after it, then a pass that must render with no log entry.
   * - 10
     - With the register, the vertex wait limit would fire one cycle early.
     - low
     - The wait count restarts while a vertex is offered or held in the register.
     - ``tb_vport_limit_*``: pauses of ``VERTEX_LIMIT`` - 1 cycles render and of ``VERTEX_LIMIT``
       end the pass. The first register design reached the limit two cycles late and was corrected.
   * - 11
     - A registered ready on the command port would take a ``PASS_BEGIN`` header while the
       previous pass still renders, against the stated rule of the command port.
     - low
     - The command port already took words into a skid register of two entries. :doc:`commands` and
       :doc:`interface` now say that a waiting ``PASS_BEGIN`` is held there, and that ``PASS_DONE``
       or the idle status marks the end of a pass.
     - Specification change only. The front end's unit tests and ``tb_stretch_*`` check the port's
       handshakes.

Slot release, dispatch age, abort drops and the list reader
-----------------------------------------------------------

Five changes were reviewed from their text before their RTL, by working cases through the
specification and the RTL they change: the release of a state slot only once no triangle of its
draw can be reserved again, the age of a tag counted from its dispatch handshake, the drop of every
vertex that the vertex port holds or takes during an abort, write-out's handling of an abort in
the final render, and a list reader that loads the next entry while it emits the current one.
The list reader's change was reviewed in an earlier form with two entry banks, and the rows below
give the fix that the built design takes.

.. list-table::
   :header-rows: 1
   :widths: 4 34 8 30 24

   * - #
     - failing case
     - severity
     - fix
     - test or run
   * - 1
     - The manager knows a state version only by its slot number. D1 takes slot 0, every triangle
       of D2 (slot 1) is culled, the command stream pauses until D1's slot is released, and D3
       takes slot 0 with a new write mask. D3's first request names slot 0, which the manager's
       last record also names, so no record is written and D3 is written with D1's mask. A
       generation bit carried with the slot would return to the same value after two fills.
     - high
     - The front end reports every fill of a slot, and a fill of the slot of the manager's last
       record makes the next request write a new record and open a new block
       (:doc:`parameter_buffer`, Render state records).
     - ``tb_slot_reuse_*``: D2 culled by facing and by the scissor, with D1 and D3 under one
       ``draw_id`` and under two, against the model. ``bin_partial_state`` at the unit.
   * - 2
     - A dispatch report applied by tag index alone starts the age of another quad. A bogus
       return retires a quad that still waits for the port, its tag is taken again by a quad
       behind it, and the first quad's report then starts the second one's age, so a stall of
       1.5 age limits declares it lost.
     - high
     - The report carries the tag's generation, is applied only to a linked tag of that
       generation that is not yet dispatched, and changes no tag state, so a return in the cycle
       of the report is kept.
     - ``qord_wait_*`` at the unit, with returns in the cycle after the handshake and bogus returns
       for quads still waiting. ``tb_bogus_stall_*`` and ``tb_dispatch_age_*`` at the top level.
   * - 3
     - With the age counted from the handshake, a dispatch port that stops taking quads is never
       reported, and a soft abort does not drain either, because the barycentric unit still
       offers the quads in its queues.
     - high
     - The barycentric unit takes the abort. It withdraws its offer and drops every quad it holds
       while the abort is asserted, and no quad is dispatched then (:doc:`interface`, Handshakes
       and Quad dispatch).
     - ``tb_disp_stuck_*`` and ``tb_disp_stuck_full_*``: ready held low after some returns, with
       the queues full in the second, a soft abort that must drain within the idle bound, then a
       pass that renders. ``bary_*`` at the unit.
   * - 4
     - A registered dispatch report counted in quad ordering would add a clock to the counter's
       lag.
     - low
     - The barycentric unit counts the handshakes and registers the count itself. The lag of
       ``quads_dispatched`` is stated in :doc:`registers`, Counters.
     - ``tb_dispatch_count_*``: every read during port stalls equals the handshakes at that lag.
   * - 5
     - With drop flags on the skid entries alone, a one-cycle abort with two vertices held keeps
       the vertex presented during the abort, because the full skid takes it only after the
       abort, and the next pass's first draw is malformed.
     - medium
     - A vertex still presented when the abort falls is dropped when the port takes it
       (:doc:`geometry`, Vertex rules).
     - ``geom_abort_skid`` at the unit, aborts of 1 to 3 cycles with 0 to 2 vertices held.
       ``tb_skid_abort_*`` and ``tb_vport_abort_short_*`` at the top level.
   * - 6
     - The vertex source's rule for the vertices of the next pass was not stated, and a source
       that presents them while the previous pass can still be aborted loses them.
     - low
     - :doc:`interface`, Interrupt and abort, states that such vertices are dropped and that a
       source presents a pass's vertices only after the previous pass has ended.
     - Specification change only.
   * - 7
     - Write-out sends burst addresses ahead of their data, and the AXI master sends write data in
       the order of the addresses of every client. Stopping after the burst under way leaves
       accepted addresses without data, so the write channel stalls for every client and the
       abort never drains.
     - high
     - Write-out finishes the surface under way, which gives every accepted address its data,
       writes no further surface of that tile and releases every tile handed to it unwritten
       (:doc:`interface`, Meeting points).
     - ``tb_final_abort_*``: soft aborts 0 to 1,500 cycles into the final render, three passes
       without a reset, every byte sent held against the image. ``color_*`` and ``wout_*`` at
       the unit.
   * - 8
     - Setting the clear flags of a buffer once at the abort lets quads still retiring and a cut
       reload write the buffer after it, so the next pass's first tile in it shows old colours.
     - high
     - The flags of every buffer that write-out does not hold are set in every cycle of the
       abort, and those of the held buffer when write-out releases it.
     - ``tb_partial_abort_*``: aborts during a spill reload and a load, each followed by a pass
       that leaves quads of every tile uncovered, against the model.
   * - 9
     - A write-out that stops taking reload requests during an abort would keep the tile
       scheduler from going idle.
     - medium
     - The reload engine takes and answers every request during an abort, as :doc:`interface`,
       Reload channel, requires.
     - ``tb_partial_abort_*``.
   * - 10
     - Signatures of an aborted tile with a finished first target are written before the abort,
       so they cannot be said to be left unwritten.
     - low
     - Signatures stay undefined after an abort (:doc:`interface`, Meeting points).
     - No test checks signatures after an abort.
   * - 11
     - A read error on the next entry's block beats would clear the queue of triangles that
       setup has not yet taken, withdrawing an offered item before the abort reaches setup.
     - low
     - A drain keeps the queued triangles on offer and lets no new one in, and a loader fault is
       logged once the queue is empty.
     - ``tsched_block_error_*`` at the unit: a failed block read while setup holds triangles on
       offer.
   * - 12
     - A vertex table of two halves of 128 records in three copies holds six times the bits of
       the old table, where a block has at most 96 records.
     - low
     - Each half holds 96 records, so a copy is 192 words.
     - ``tsched_*`` and the tile scheduler's synthesis run (:doc:`synthesis`).

Clip cut from the nearer endpoint
---------------------------------

The cut of each clip plane now starts from the endpoint whose distance is the smaller in
magnitude. The change was reviewed against this specification and the clipper's RTL by working
the shared edge in both directions, ties, signed zeros, a vertex at ``w = 0``, the barycentrics,
the per-edge choice for the closing edge and the corner ring, with binary32 arithmetic.

.. list-table::
   :header-rows: 1
   :widths: 4 34 8 30 24

   * - #
     - failing case
     - severity
     - fix
     - test or run
   * - 1
     - When the difference of the two distances overflows, the reciprocal gives zero and the cut
       vertex is the outside endpoint. A triangle with a vertex at ``z = 2e38, w = 1`` and one at
       ``w = 3e38`` is then sent with depths far beyond the far plane, where the old rule culled
       it.
     - medium
     - A cut starts from the inside endpoint when either distance reaches 2\ :sup:`127`, as before
       the change (:doc:`geometry`, Triangles that need clipping).
     - The reference-vector generator draws that triangle and fails when a clipped depth is out of
       range. ``tb_ref_selftest`` and the clipper's vectors.
   * - 2
     - The sliver that a plane took to 10 vertices is cut to 8 under the new rule, so no test
       reaches the cull of a polygon longer than 9 vertices.
     - low
     - None found. A search of 200,000 perturbations of the sliver reached 10 vertices under
       neither rule. The miss is listed among the known issues.
     - None. The cull's path is reached by no test.

Setup's input skid
------------------

Setup's item port takes an item into a skid register while the pipeline stalls, so that its
ready comes from registers (:doc:`synthesis`, Timing changes in the RTL). The change was read
against its parent and against the list reader by a reviewer who had no part in it. The cases
worked through were steady flow, stalls of one cycle and of many, a stall that ends in the cycle
in which the skid would fill, items with gaps, an abort with the skid empty, full, or full in
the cycle the pipeline moves on, an item that arrives in the abort cycle, and an abort during the
release of reset. A model of the control equations alone was run over 200 random seeds of
20,000 cycles with stalls, gaps, aborts and resets, and no item was lost, repeated or taken out
of order. The list reader's tile starts and ends and its state drain use the handshake alone,
and setup's idle includes the skid.

.. list-table::
   :header-rows: 1
   :widths: 4 34 8 30 24

   * - #
     - failing case
     - severity
     - fix
     - test or run
   * - 1
     - The first assertion on the skid restated the assignment of ``item_ready_o`` and could not
       fail.
     - low
     - It is replaced by a property that an item which arrives during a stall is held in the
       skid in the next cycle.
     - The assertions run in every top-level test, among them ``tb_setup_rate_*`` and
       ``tb_backpressure_*``.
   * - 2
     - The skid's data register loaded the port's item in every cycle in which the skid was
       empty, about 670 bits switching with no use.
     - low
     - It loads only while a valid item is offered.
     - ``geom_*`` and the top-level tests.
   * - 3
     - ``ctrl.abort`` still reaches ``item_ready_o`` through one gate, a path from an input to
       an output of setup.
     - low
     - None. The abort comes straight from a register of the front end, and the path is timed
       under the control port's budget of 550 ps. Dropping the term would hold ready low for the
       first cycle of an abort with a full skid.
     - ``make synth-unit UNIT=fsn_setup SYNTH_UNIT_SDC=syn/fsn_unit_margin.sdc``
