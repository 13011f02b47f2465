Parameter buffer
================

The binner (``fsn_bin``) and the parameter-buffer manager (``fsn_pbm``) turn the stream of projected
triangles of a pass into the parameter buffer. Every triangle that touches at least one tile is
stored once, in a primitive block, and each tile that it touches gets an entry in its list. The
lists and blocks are written into a pool of 4 KB chunks that the driver gives (``pool_base``,
``pool_chunks``), and one 16-byte header per tile in the tile header array (``header_base`` of the
pass descriptor) gives the head and tail of each list. The tile scheduler reads the buffer back
after ``binning_done``.

All multi-byte fields are little-endian. Readers must ignore reserved fields. The units write them
as zero wherever they write the bytes around them, except byte 63 of a list segment, which is not
written.

Pool and pointers
-----------------

The pool is ``pool_chunks`` chunks of 4,096 bytes starting at ``pool_base``, which is 4 KB aligned.
Every pointer that the binner and the parameter-buffer manager write is a 32-bit pool offset in
units of 16 bytes, so the byte address is ``pool_base + 16 * pointer``. A pointer is valid when it
is below ``256 * pool_chunks``. Segment pointers are also multiples of 4 (64-byte aligned). A reader
must check both conditions for every pointer that it follows and report ``ERR_POINTER`` when one
fails.

Chunks are handed out in increasing order, starting with chunk 0 of the pool, and each chunk
belongs to exactly one of two append-only streams:

* the block stream, which holds render state records and primitive blocks,
* the segment stream, which holds list segments.

Nothing in the pool is freed before the pool is released as a whole (``pool_release``, or the
start of the next pass).

Tile header array
-----------------

The render target of width ``W`` and height ``H`` pixels is cut into tiles of ``T`` x ``T`` pixels,
with ``T`` = 32 in the large build and 16 in the small build. There are ``tiles_x = ceil(W / T)``
columns and ``tiles_y = ceil(H / T)`` rows, and tile (``tx``, ``ty``) has the index
``tiles_x * ty + tx``. Its header is the 16 bytes at ``header_base + 16 * index``.

.. list-table:: Tile header
   :header-rows: 1
   :widths: 14 20 66

   * - Bytes
     - Field
     - Meaning
   * - 0-3
     - ``head``
     - Pointer to the first segment of the list
   * - 4-7
     - ``tail``
     - Pointer to the last segment of the list
   * - 8-9
     - ``epoch``
     - Epoch (``ctrl.epoch``) of the binning that wrote the header
   * - 10
     - ``tail_count``
     - Bits 2:0, number of entry slots used in the tail segment (1 to 7)
   * - 11
     - ``spilled``
     - Bit 0, tile was spilled by a partial render of the pass
   * - 12-15
     - reserved
     -

The list of a tile exists only when ``epoch`` equals the current epoch. Otherwise the tile has no
primitive in this epoch, and its other fields are meaningless. The spilled flag counts when
``epoch`` is at or above the pass's ``first_epoch`` (unsigned 16-bit compare). Whenever the binner
rewrites a header whose spilled flag counts, it writes the flag back unchanged. The binner writes
headers only for tiles that received at least one entry in the current epoch, so the array is never
cleared per pass.

List segments
-------------

A list is a chain of 64-byte segments, each 64-byte aligned.

.. list-table:: List segment
   :header-rows: 1
   :widths: 14 20 66

   * - Bytes
     - Field
     - Meaning
   * - 8e to 8e+3
     - ``block``
     - Entry ``e`` (0 to 6): pointer to a primitive block
   * - 8e+4 to 8e+7
     - ``mask``
     - Entry ``e``: bit ``i`` set when triangle ``i`` of the block touches the tile
   * - 56-59
     - ``next``
     - Pointer to the next segment, valid in every segment but the tail
   * - 60-61
     - ``epoch``
     - Epoch in which ``next`` was written, valid in every segment but the tail
   * - 62
     - ``count``
     - Bits 2:0, number of entry slots used (1 to 7), valid in every segment but the tail
   * - 63
     - reserved
     -

In the tail segment the first ``tail_count`` slots of the header are used, and in any other
segment the first ``count`` slots. Slots beyond them are never written and hold any value. A
segment other than the tail holds fewer than 7 entries when its list was continued after a
tail-cache miss (see below). ``next``, ``epoch`` and ``count`` are written together, and a reader
may check ``epoch`` against the current epoch.

The triangles of a tile are, in order: the entries of its segments in chain order, and within one
entry the set bits of the mask from bit 0 upwards. This is submission order. Two entries that follow
each other may name the same block, and their masks are then disjoint.

A reader must stop and report ``ERR_CHAIN`` when a chain is longer than the number of segments in
the pool (``64 * pool_chunks``).

Primitive blocks
----------------

A primitive block holds 1 to 32 triangles of one state version and one draw. It is 16-byte aligned
and lies inside one chunk. Its layout is fixed by offsets from the block address, so the list
reader can fetch only the index records of the triangles in a mask, and then the span of vertex
records that they name.

.. list-table:: Primitive block
   :header-rows: 1
   :widths: 22 78

   * - Offset
     - Contents
   * - 0
     - Block header, 16 bytes
   * - 16 + 4i
     - Index record of triangle ``i`` (0 to 31)
   * - 144 + S j
     - Vertex record ``j``, with the vertex stride ``S`` = 18 bytes, or 26 bytes in a block with
       barycentrics

.. list-table:: Block header
   :header-rows: 1
   :widths: 14 20 66

   * - Bytes
     - Field
     - Meaning
   * - 0-3
     - ``state``
     - Pointer to the render state record of the block's triangles
   * - 4
     - ``triangles``
     - Number of triangles (1 to 32)
   * - 5
     - ``vertices``
     - Number of vertex records (3 to 96)
   * - 6
     - ``bary``
     - Bit 0, the vertex records carry barycentrics (``S`` = 26)
   * - 7
     - reserved
     -
   * - 8-9
     - ``draw_id``
     - Draw id of the block's triangles
   * - 10-11
     - ``epoch``
     - Epoch in which the block was written
   * - 12-15
     - reserved
     -

.. list-table:: Index record (32 bits)
   :header-rows: 1
   :widths: 14 20 66

   * - Bits
     - Field
     - Meaning
   * - 6:0
     - ``v0``
     - Vertex record of the triangle's vertex 0 (the provoking vertex)
   * - 14:8
     - ``v1``
     - Vertex record of vertex 1
   * - 22:16
     - ``v2``
     - Vertex record of vertex 2
   * - 24
     - ``front_facing``
     - Facing of the triangle
   * - 25
     - ``clipped``
     - The triangle came out of the clipper

.. list-table:: Vertex record
   :header-rows: 1
   :widths: 14 20 66

   * - Bytes
     - Field
     - Meaning
   * - 0-2
     - ``x``
     - Snapped x, 16.8 fixed point relative to the render target origin, 24-bit two's complement
   * - 3-5
     - ``y``
     - Snapped y, as ``x``
   * - 6-9
     - ``z``
     - Window z, binary32
   * - 10-13
     - ``inv_w``
     - 1/w, binary32
   * - 14-17
     - ``handle``
     - Attribute handle of the vertex
   * - 18-21
     - ``bary0``
     - Blocks with barycentrics only: ``bary[0]`` of the vertex, binary32
   * - 22-25
     - ``bary1``
     - Blocks with barycentrics only: ``bary[1]`` of the vertex, binary32

The snapped coordinates are 24 bits wide in the triangle record, and projection keeps them within
[-16384, 16384 - 2^-8] pixels, so ``x`` and ``y`` are stored exactly. A reader sign-extends them
from bit 23. Fields are not aligned to 4 bytes. A record can touch three 16-byte beats (record 1 of
a block with barycentrics takes bytes 170 to 195), and a field can cross a beat boundary, so
writers and readers place and cut records at byte granularity. The bytes between the last record
and the end of the block's last beat are written as zero.

A triangle is stored without barycentrics when its vertices carry exactly the barycentrics of an
unclipped triangle, (0, 0) for vertex 0, (1.0, 0) for vertex 1 and (0, 1.0) for vertex 2 (binary32
patterns 0x00000000 and 0x3F800000). The reader then restores these values from the vertex position
in the triangle. Any other triangle goes into a block with barycentrics, whose records keep them.
Index records beyond ``triangles`` are written as zero.

Each vertex is stored once per block as far as consecutive triangles share it: a vertex of a
triangle that is equal in every stored field to a vertex of the previous triangle in the same block
reuses that record. This covers the shared vertices of strips and fans (and of clipper fans). Other
repeated vertices may be stored twice.

Render state records
--------------------

A render state record is 64 bytes, 16-byte aligned, in the block stream. It holds the slot's
``fsn_render_state_t`` as a 512-bit little-endian integer: bit ``k`` of the packed struct is bit
``k mod 8`` of byte ``k / 8``, and bits 448 to 511 are zero. Inside each field the sub-fields follow
the packed order of the package, the first declared in the highest bits.

.. list-table:: Render state record
   :header-rows: 1
   :widths: 20 80

   * - Bits
     - Field
   * - 447:392
     - ``scissor`` (``x0`` in 447:434, ``y0``, ``x1``, ``y1`` in 405:392)
   * - 391
     - ``scissor_enable``
   * - 390:335
     - ``viewport_rect``
   * - 334:328
     - ``depth``
   * - 327:255
     - ``stencil``
   * - 254:2
     - ``blend`` (``target[3]`` to ``target[0]`` in 254:131, ``constant`` in 130:3, ``dither`` in 2)
   * - 1:0
     - ``flags`` (``shader_depth`` in 1, ``may_discard`` in 0)

A record is written before the first block that refers to it. The geometry-side slot of a triangle
names its state version while draws reuse the slot, so a new record is written whenever a triangle's
slot differs from the slot of the previous binned triangle, and after every pool release. The front
end reports each slot that it fills with a new state (``slot_fill_valid_o``), and a fill of the slot
of the last record also makes the next triangle write a new record, because the slot then holds a
later draw's state.

Allocation
----------

The block stream places objects back to back at 16-byte alignment inside its current chunk, and
takes the next free chunk of the pool when an object does not fit in the rest of it. A block is
opened with room for its header and all 32 index records (144 bytes) and grows by one vertex record
at a time. A triangle joins the open block when the block has the same slot, draw id and vertex
stride, holds fewer than 32 triangles, and its new vertex records fit in the block's chunk.
Otherwise the open block is closed and a new block is opened for it, after a new state record when
one is needed. The segment stream hands out the 64 segments of its current chunk in address order
and then takes the next free chunk.

The binner makes two kinds of reservation, and each one either succeeds in full or changes
nothing.

* Before a triangle enters a block, its state record (when one is needed), its block bytes and
  vertex records are allocated. The reservation succeeds only when at least one segment is still
  available afterwards (free slots in the current segment chunk, or a free chunk). This keeps the
  first entry of every admitted triangle possible.
* A segment reservation allocates one segment and succeeds while one is available.

Once a reservation has failed, every later reservation fails until the pool is started again. The
binner keeps up to two segments allocated ahead of need and refills them as they are used, so that
an entry that opens a segment does not wait for the manager. It requests them only in
``PHASE_BIN``, from the clock after the pool starts, so that no request reaches the manager while
the pool is unsampled or starting. The failure point is the first entry
that needs a segment when no spare is left and the last refill failed, or the first triangle whose
reservation failed, whichever comes first in binning order. Spares that are left at the end of the
pass or of an epoch are never linked and stay unused.

The pool starts again when binning of a pass begins (``phase`` enters ``PHASE_BIN`` from any phase
but ``PHASE_PARTIAL``) and on every ``pool_release``. Binning that returns to ``PHASE_BIN`` from a
partial render keeps the pool of the release.

A pool too small for one block chunk and one segment chunk cannot hold a triangle. The front end
rejects such a pool at the start of the pass. From 3 chunks upwards every pool renders the same
image, because the first triangle after a release always finds its block, its state record and one
segment.

Binning rules
-------------

A triangle has snapped vertices ``P0``, ``P1`` and ``P2`` (16.8 fixed point, 1/256 pixel units).
Its doubled area is ``A = (X1 - X0) * (Y2 - Y0) - (X2 - X0) * (Y1 - Y0)``. A triangle with
``A = 0`` touches no tile. For edge ``i`` (from ``Pi`` to ``Pi+1``, indices modulo 3) the edge
function is

.. code-block:: none

   E_i(x, y) = sign(A) * ((X[i+1] - X[i]) * (y - Y[i]) - (Y[i+1] - Y[i]) * (x - X[i]))

which is positive inside the triangle and zero on its edge. All arithmetic is exact.

The clamp rectangle of a triangle is the intersection of the render target (0 to ``W``, 0 to
``H``), the slot's ``viewport_rect`` and, when ``scissor_enable`` is set, its ``scissor``. The
rectangles are in pixels with ``x1`` and ``y1`` exclusive.

The standard 4x pattern places every sample between 32 and 224 (in 1/256 pixel) of its pixel, in
both axes. The sample rectangle of tile (``tx``, ``ty``) is therefore

.. code-block:: none

   256 T tx + 32  <=  x  <=  256 T tx + 256 T - 32,   and likewise in y

and no sample of the tile lies outside it. The tile receives the triangle when all of these hold:

1. ``floor((min(Xi) + 31) / 256T) <= tx <= floor((max(Xi) - 32) / 256T)``, and likewise in y,
   which is the overlap of the triangle's bounding box with the sample rectangle,
2. ``x0 / T <= tx <= (x1 - 1) / T`` for the clamp rectangle (integer division), and likewise in y,
   with no tile when ``x1 <= x0`` or ``y1 <= y0``,
3. for every edge, ``E_i`` is zero or positive at the corner of the sample rectangle where it is
   largest.

Conditions 1 and 3 are the separating-axis test of the closed triangle against the closed sample
rectangle, so a tile is listed exactly when the closed triangle and the sample rectangle share a
point of the 1/256 grid. Two rules make the test conservative, and no others. Every edge is treated
as closed, because the top-left rule covers samples on top and left edges. The sample rectangle
stands for the tile's samples, so a triangle that reaches the rectangle only between samples is
listed and receives no coverage. A triangle whose vertices lie on tile boundaries (a strip of
tile-sized triangles) touches only the tiles that it covers.

The binner walks the candidate tiles of condition 1 and 2 in rows from the top, and from left to
right within a row. A triangle's entries reach every tile in submission order, since the binner
finishes each triangle's walk before the next triangle's first entry.

Write combining and the tail cache
----------------------------------

The binner holds 64 open tile lists, one per line, each line holding the tail segment of one tile.
Tile index ``n`` maps to line ``n mod 64``. An entry appended to an open list is written into the
line. When the entry's block is the block of the line's last entry, the triangle's bit is set in
that entry instead. When the tail segment is full, a new segment is allocated, the full segment is
written with its ``next`` pointer, and the line continues with the new segment.

A line is written out (evicted) when another tile needs it, and at the end of the pass. The write
covers the 16-byte beats that hold the entries added since the segment was last written, with byte
strobes on those entries, and the last beat when ``next``, ``epoch`` and ``count`` are written.

The state of an evicted tile (head, tail, tail count, spilled flag) is kept in a direct-mapped tail
cache of 1,024 entries, indexed by the tile index modulo 1,024. A tile that returns and finds its
entry appends to its tail segment again. When the tail cache entry holds another tile, that tile's
header is written, and the returning tile's header is read only in these cases:

* the entry held another tile in the current epoch, so the returning tile may have a list already,
* the epoch is above ``first_epoch``, so the returning tile's header may carry the spilled flag.

The read does not stall the binner. The tile starts a new segment at once. When the read returns
and the header holds a list of the current epoch, ``next`` of the old tail segment is written to
point to the new segment, with ``count`` set to the header's ``tail_count``, and the list keeps its
old head. The old tail segment may then
contain unused slots. The spilled flag of the read header is kept when it counts.

Header writes pass through a merge stage that holds the headers of one 256-byte window of the header
array (16 tiles). A header of the same window joins it, and a later header of the same tile replaces
the earlier one. The stage sends its headers as one burst, from the lowest to the highest header it
holds, with no strobe on the beats between them that hold none. It does so when a header of another
window arrives, when all 16 are held, when a waiting header read names one of them, when the flush
reaches its end, and after 64 clocks without a new header.

A header read fetches the 256-byte window of the header array that holds the tile's header, as one
burst of up to 16 beats, clamped to the first and the last tile of the array. The binner keeps the
headers of the last window it read. A later read of a tile in that window takes its header from
there, in its turn among the reads, unless the binner has queued a write of that header since the
window read was requested from the AXI unit, or had queued one that had not yet reached the merge
stage at that time. Any other read fetches its window. A requested read stays requested until the
AXI unit takes it, and a header write of the window that the binner queues meanwhile can reach
memory before or after the read, so the read's copy of that header is not used.

A window is read only when every header write that the binner queued before the request has
reached the merge stage, no header of the window waits there, and every burst that has left the
stage has been accepted by the AXI unit. The AXI unit then holds the read until the response of any
earlier write that overlaps it. While a tile waits for its header read, its tail-cache entry is not
replaced, and a tile that needs the entry waits for the read. The kept window is forgotten on every
``pool_release``, at the start of a pass and on ``abort``.

The binner and the manager are divided into the modules below. In the tile stage,
``fsn_bin_tile`` decodes each visit and passes the decoded requests to the others, and each of them
owns its storage.

.. list-table:: Modules of the binner and the manager
   :header-rows: 1

   * - Module
     - Contents
   * - ``fsn_bin``
     - Triangle tags, manager requests and answers, the replay after a release, and the queues
       between the stages
   * - ``fsn_bin_setup``, ``fsn_bin_walk``
     - Edge setup and clamp rectangle, and the walk over the candidate tiles
   * - ``fsn_bin_tile``
     - Visit decode, the tail-cache decision, the entry written into a line and failure handling
   * - ``fsn_bin_sequence``
     - State machine of the tile stage: visits, header merges, the flush and pass-end scans, abort
   * - ``fsn_bin_lines``
     - Open lines, their lookup by visit, merge and flush scan, and their allocation
   * - ``fsn_bin_tail``
     - Tail cache entries, their valid bits and the read and write ports
   * - ``fsn_bin_items``
     - Segment, link and header items of a commit, and the queue to the writer
   * - ``fsn_bin_buffers``
     - List of free line buffers, filled after reset and after an abort
   * - ``fsn_bin_spares``
     - Segments reserved ahead of need, and the flush request
   * - ``fsn_bin_fetch``
     - Header reads and the kept window
   * - ``fsn_bin_writes``
     - Write path: ``fsn_bin_write`` (beats of an item), ``fsn_bin_merge`` (header merge stage),
       ``fsn_bin_gather`` (gather stage) and the burst former
   * - ``fsn_pbm``
     - Request stage, allocator, open block, index records and the job queue
   * - ``fsn_pbm_vertices``, ``fsn_pbm_place``
     - Vertex records and their match with the triangle ahead, and the placement of a new state
       record and block
   * - ``fsn_pbm_pack``
     - Vertex packing into the block buffers, and the writer of closed blocks and state records
   * - ``fsn_pbm_burst``
     - Burst former of both units

Pass end
--------

On ``ITEM_PASS_END`` the open block is closed, every open line is written, a header is written for
every tile in a line or the tail cache, and ``binning_done`` is asserted when every write of both
units has received its response. It stays asserted until the next pass starts (``phase`` enters
``PHASE_BIN``, or ``pool_release``) or the pass is aborted. Items behind ``ITEM_PASS_END`` wait at
the input until then. Every state slot that the pass held is released before ``binning_done`` is
asserted (see Overflow and partial renders).

Overflow and partial renders
----------------------------

When a reservation fails, the binner stops at the failure point and takes no new item from the
next cycle on. The entry that failed and every entry behind it stay queued, and the tile walk
pauses at its position. The binner logs the error with ``abort`` clear and asserts ``overflow``
until ``flush`` is seen. The
error is ``ERR_POOL_PRIMITIVE`` when the failing triangle is the first triangle reserved after the
last ``pool_release`` of the pass, which is the triangle that was being binned at that release, so
it fills the pool by itself. Otherwise it is ``ERR_POOL_OVERFLOW``. ``info`` holds the triangle's
``draw_id`` in bits 33:18 and, in bits 17:0, the tile of the failing entry, or the first candidate
tile of the walk when the triangle's own reservation failed.

The flush starts at once. It closes the open block, writes every open line, and writes the header
of every tile in a line or the tail cache, with the spilled flag that the tile carries. Writing may
begin before ``flush`` is asserted. ``flush_done`` is asserted while ``flush`` is asserted and every
write of both units has received its response. Every entry written before the failure point is then
in the buffer, and no entry after it.

After the partial render the front end pulses ``pool_release`` and advances ``epoch``. Both units
then start the pool again, and the binner clears its tail cache and its lines (which the flush has
already emptied). The binner keeps a copy of every triangle whose reservation was requested and whose
walk has not yet passed the failure point. On ``pool_release`` it reserves these triangles again in
their order, starting with the failing one, so their blocks and a state record are written again in
the new epoch. Entries that were already queued for the walk take the new block and index, and the
walk resumes at the failure point. Every tile therefore receives every triangle exactly once and in
submission order, summed over the epochs of the pass. The lists of an epoch begin in new segments,
and a tile's header from an earlier epoch is read only for its spilled flag.

A triangle reserved again takes its state record from its geometry state slot once more, so the
binner holds a draw's slot until no triangle of the draw can be reserved again. The draw's
``ITEM_DRAW_END`` leaves setup into a queue of four, with the tag that the next triangle will take,
and the slot is released (``slot_release_valid_o``) when the oldest triangle whose walk has not
passed the failure point is at that tag or later. Triangles pass the failure point in tag order,
each when the tile stage takes its last entry. A fifth draw end waits in setup, which then takes no
new item. An abort empties the queue without releases, since the front end clears every slot's
count.

The spilled flag of a tile is set by write-out during a partial render, with a byte-strobed write of
byte 11 of the header. A header that the binner writes in a later epoch of the pass carries the flag
of the header it read, as described in the tail-cache section.

Abort
-----

On ``abort`` both units drop their triangles, lines, open block, block buffers, gather windows and
queued reservations without writing them, clear the tail cache and the copies kept for a replay,
finish every burst already started, wait for every outstanding read and write response, and then
assert ``idle``. Writes already queued for the burst former are completed. An abort has the same effect in binning, in the
flush and during a replay after ``pool_release``. ``abort`` must stay asserted until both units are
idle. A request between the two units can be withdrawn in the first cycle of an abort, because the
manager takes no request while ``abort`` is asserted.

Neither unit logs a write or read error response. The AXI unit logs it and aborts the pass.

Interface between the units
---------------------------

The binner sends requests (``fsn_bin_req_t``) in order, and the parameter-buffer manager answers
each one with one response (``fsn_pbm_rsp_t``) in order, which repeats the request's ``kind``. The
manager takes one request a clock. Triangle reservations may run up to four ahead of the tile walk,
and the binner takes every response at once. The binner numbers its triangle requests with a 4-bit
tag and files each response under its tag, and an entry on its way to the lines reads its block
pointer, index and failure from there. A replay after ``pool_release`` reuses the tags of the
triangles that it reserves again, so at most 9 triangles are ever between their request and their
last entry.

.. list-table:: Requests
   :header-rows: 1
   :widths: 20 80

   * - ``kind``
     - Action and response
   * - ``PBM_TRIANGLE``
     - Reserve and store ``triangle``. Response: block ``pointer`` and ``index`` of the triangle in
       it, ``first`` when it is the first triangle admitted since the pool started, or ``fail``.
   * - ``PBM_SEGMENT``
     - Reserve one segment. Response: segment ``pointer``, or ``fail``.
   * - ``PBM_FLUSH``
     - Close the open block and wait for every write response. Response when done.

Memory traffic
--------------

.. list-table::
   :header-rows: 1
   :widths: 20 20 60

   * - Unit
     - Client
     - Traffic
   * - ``fsn_bin``
     - ``RD_BIN``
     - Header reads on tail-cache misses, up to 16 beats each
   * - ``fsn_bin``
     - ``WR_BIN``
     - Segment writes, link writes and header writes
   * - ``fsn_pbm``
     - ``WR_PBM``
     - Blocks and state records

Both units combine writes to consecutive addresses into INCR bursts of up to 16 beats (256 bytes),
never crossing a 256-byte boundary and so never a 4 KB one. Beats without strobes are sent in two
places only, and always between two beats with strobes of the same burst: between the headers of a
run of the merge stage and between the writes of a gathered window. Splitting a run or a window at
such a gap would save data beats but cost an AW burst, which takes one of the 32 writes outstanding
for the whole write latency. A burst is requested once all its beats are queued, so the AXI unit is
given an address only for a burst whose data is complete, and an abort or a reset never leaves a
burst half sent on the port (an abort lets every requested burst finish). An open burst is closed by
a beat at another address, by the end of its 256 bytes, by the end of a run of the header merge
stage or of a window of the gather stage, by the end of a flush, or after an idle time of 64 clocks
in the binner and 256 clocks in the manager.

Block buffers
~~~~~~~~~~~~~

The manager assembles a primitive block in one of two block buffers while the block before it is
written from the other. A buffer holds the vertex section of one block, 156 beats (2,496 bytes, 96
records of 26 bytes), and both sit in one 1R1W RAM of 312 beats. The header fields and the index
records of both blocks are kept in registers. Vertex records are packed into beats as their
triangles are admitted, and each beat is written to the buffer once.

When a block closes, it is written whole and in address order: the header, the eight beats of index
records, then its vertex beats. The index beats are written whole, with zero in the records past the
block's last triangle, so the block leaves as one run of beats with strobes on every byte. A state
record needed by the next block is written after the closed block, and the next block follows the
record, so the block stream reaches the burst former in address order and consecutive blocks and
records of a chunk share full bursts. A triangle that opens a block waits while the buffer it needs
is still being written. A block never outgrows its buffer, because 32 triangles have at most 96
vertex records.

Gather stage
~~~~~~~~~~~~

The binner's segment and link writes pass a gather stage that holds two 256-byte windows of the pool
(four segments each). A write to a held window is merged into it byte by byte, and a later byte
replaces an earlier one. A window is sent as one burst, from its lowest to its highest beat that
holds a write, with no strobe on the beats between. It is sent when a write lands in its last
segment, when a write needs a third window (the older one goes), after 64 clocks without a write,
and during the flush and the pass end. A write to a window that is being sent waits until it has
gone. Segments are handed out in address order and the next tile row evicts the lines of the row
before it in order, so the segment writes of neighbouring tiles share a window, and so do their link
writes. Header runs of the merge stage pass the gather stage unchanged, and no window is sent while
a run is on its way.

Neither the block buffers nor the gather stage is checked against reads. The binner reads only the
header array, and the tile scheduler reads the pool only after ``binning_done`` or ``flush_done``,
which wait until every write of both units has been answered. An abort drops both.

Verification
------------

The testbench (``dv/unit/bin``) runs both units against a memory model whose writes land and answer
100 to 400 clocks after their data and whose reads answer 20 to 120 clocks after the request,
unless a test sets other figures. A read that overlaps a write already requested waits for that
write, as in the AXI unit. After the pass the testbench decodes the parameter buffer from the memory
model, following every header, segment and block as this section describes, and compares each
tile's triangles, with their vertices, state record, facing and draw id, against an overlap model
written from the binning rules above. It also checks pointers, chain lengths, chunk ownership, burst
limits and the address range of every write.

The partial-render tests play the front end. On ``overflow`` the testbench asserts ``flush``, waits
for ``flush_done``, checks that no write is outstanding, decodes the epoch (chunk ownership included)
and checks that the entries in the buffer so far are exactly those before the failure point and
that the error entry names it. It then sets the spilled flag of every tile with a list in the epoch,
fills the released pool with random bytes, pulses ``pool_release`` with the next epoch and returns to
``PHASE_BIN``. At the pass end the triangles of each tile, summed over the epochs, must equal the
overlap model, and every listed tile must carry the spilled flag exactly when an earlier epoch of
the pass spilled it.

.. list-table:: Tests (each also in the small build, with the suffix ``_small``)
   :header-rows: 1
   :widths: 22 78

   * - Test
     - Stimulus
   * - ``bin_list``
     - two passes of 800 random triangles on a 300 x 200 target, random viewport and scissor
       clamps, degenerate and clipped triangles, vertices shared with the previous triangle
   * - ``bin_block``
     - 40 draws of up to 32 triangles with three vertex records each, clipped and unclipped, so
       that blocks of 96 records with and without barycentrics are decoded field by field and
       their padding is checked
   * - ``bin_random``
     - 3,100 triangles up to 2,000 pixels on 1920 x 1080, ``epoch`` above ``first_epoch`` with
       stale and spilled headers in memory, input and memory backpressure
   * - ``bin_pingpong``
     - triangles alternating between tiles that share a line and a tail-cache entry
   * - ``bin_partial``
     - 750 random triangles on 640 x 480 with pools of 256 chunks (no partial render), one chunk less
       than that pass used (one partial render), 12, 6, 4 and 3 chunks (several), and triangles over
       the whole target that fill the smaller pools by themselves
   * - ``bin_partial_big``
     - the same with triangles up to 480 pixels on pools of 6 and 13 chunks, whose lists fill
       their lines before the blocks fill the pool, so that a full line meets a failed segment
       reservation with no spare segment left
   * - ``bin_partial_tight``
     - the same on pools of 5 and 7 chunks (a known failure of the large build, see the README)
   * - ``bin_partial_strip``
     - strips and tiles that share a line and a tail-cache entry on 1920 x 1080 in a pool of 12
       chunks, with tiles in the tail cache at every overflow
   * - ``bin_partial_state``
     - draws of one to six triangles, each with its own state, on 640 x 480 with pools of 4 and 6
       chunks, two or more partial renders each. Slots are taken as the front end takes them, and
       a slot is given the next draw's state as soon as it is released. One draw in four bins
       nothing, with 20 to 40 triangles outside the target, so that some slot is filled again while the manager's
       last record names it, which the test requires at least once
   * - ``bin_partial_abort``
     - aborts on overflow, after ``flush_done`` and right after ``pool_release``, each followed by a
       new pass on the same header array with partial renders of its own
   * - ``bin_abort``
     - three aborts at random points in a pass, each to idle, then a full pass
   * - ``bin_strip``
     - binner workload below, memory at 100 to 400 clocks each way, 32 writes outstanding per unit
   * - ``bin_strip_fast``
     - binner workload, memory at 10 to 30 clocks
   * - ``bin_pair``
     - strips of tile-sized triangle pairs, memory as for ``bin_strip``
   * - ``bin_axi_hold``
     - both units through the AXI unit into an AXI memory with writes answered after 300 to 600
       clocks, reads after 5 to 20 and no read hold of its own, which fails a read that leaves
       with or after an overlapping write that has no response. Pairs of tiles that share a line and
       a tail-cache entry, 96 tiles in rotation, and half the returns right after the other tile of
       the pair took the entry, while its header write waits in the merge stage
   * - ``bin_axi_cut``
     - as ``bin_axi_hold`` with slow write data, three aborts and three resets each while a write
       burst is half sent at the AXI port, then a full pass

``make bin-without`` runs ``bin_axi_hold`` on a copy of the sources whose AXI unit never holds a
read, a deliberate test bug, and passes only when the test fails there. It fails on both builds,
with a tile whose triangles differ from those sent.

The binner workload covers the 1920 x 1080 target row by row with strips of one-tile triangles.
Each strip runs along a tile row with four vertex columns a tile, so a tile visit holds eight
triangles, every triangle adds one vertex, and the eight entries of a visit combine into one list
entry. Pairs of rows are drawn twice, then the whole target once or twice more, so that lines are
evicted and the tail cache both hits and misses. The pair workload is the same with one vertex
column a tile, so a visit holds two tile-sized triangles. The rate counts triangles from the first
to the last one taken at the input.

.. list-table:: Binner rate (target 0.5 triangles a clock on the binner workload)
   :header-rows: 1
   :widths: 30 14 14 14 14 14

   * - Make target
     - Triangles a clock
     - Bytes written a triangle
     - Write bursts a triangle (binner, manager)
     - Header reads a triangle
     - Clocks a write client was at its limit
   * - ``run-bin_strip``
     - 0.551
     - 35.7
     - 0.057, 0.098
     - 0.005
     - none
   * - ``run-bin_strip_small``
     - 0.557
     - 33.2
     - 0.042, 0.098
     - 0.006
     - none
   * - ``run-bin_strip_fast``
     - 0.558
     - 35.7
     - 0.055, 0.098
     - 0.005
     - none
   * - ``run-bin_strip_fast_small``
     - 0.557
     - 33.2
     - 0.042, 0.098
     - 0.006
     - none
   * - ``run-bin_pair``
     - 0.273
     - 68.2
     - 0.207, 0.101
     - 0.019
     - none
   * - ``run-bin_pair_small``
     - 0.260
     - 58.0
     - 0.152, 0.099
     - 0.023
     - none

Bytes count every beat sent, including the beats without strobes inside a gathered window, and a
burst counts once whatever its length. The vertex records of 18 bytes took 1.4 bytes a triangle off
``run-bin_strip`` (37.1 before) and ``run-bin_strip_small`` (34.6 before). A client's writes are
answered in order, so with 32 outstanding a write is held close to the longest latency rather than
the mean, and one client carries between 0.08 (400 clocks) and 0.13 (250 clocks) write bursts a
clock.

On the binner workload both units reach the target at memory latency 100 to 400, and neither client
reaches its limit of outstanding writes. The rates at 10 to 30 clocks are the same within 1 %, so
the binner itself, not memory, sets them. The manager's blocks leave in full bursts of 16 beats, and
the manager writes 25.2 bytes a triangle (26.6 with vertex records of 20 bytes). The binner's
segment writes of four neighbouring tiles, and likewise their link writes, share one burst, so it
sends 0.05 (large) and 0.04 (small) bursts a triangle where it sent 0.19 and 0.13 with one burst a
write, and a window split at its gaps would come close to that again. Header reads hardly count once
a window serves the next 15 tiles of a row, provided that the tile visits behind a window read are
not held: the binner queues up to 16 header reads and 32 returned headers.

The pair workload is bounded by the memory interface. Its traffic is 68.2 (large) and 58.0 (small)
bytes a triangle, so the single write channel of 16 bytes a clock at the top level bounds it at
0.23 and 0.28 triangles a clock. In the unit tests each unit has a write data channel of its own,
and the bound of the binner's write bursts, 0.21 and 0.15 a triangle against 0.08 to 0.13 a clock,
is 0.38 to 0.62 (large) and 0.53 to 0.86 (small), above the measured rate. Header reads (0.02 a
triangle) do not bound it.

Binner rate at the top level
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

At the top level the binner and the manager share the block's one write channel of 16 bytes a
clock and the AXI master's 32 outstanding writes with write-out. The scene ``bin_rate``
(:doc:`test_plan`) bins the binner workload on 60 x 8 tiles (large) and 120 x 8 tiles (small),
every tile visited four times, and counts triangles from the first vertex to the last write
response before the render. The table gives the write data of that pass a triangle by what it
holds (``make test TESTS="tb_bin_rate_large tb_bin_rate_small"``), before the vertex records took
18 bytes and the pass-end scan two cycles a tile, and after. A beat without strobes counts whole
as unstrobed, and the other bytes of a beat count as the record that holds them.

.. list-table:: Bytes written a triangle on the top-level binner workload
   :header-rows: 1
   :widths: 30 14 14 14 14

   * - Kind
     - Large, before
     - Large, after
     - Small, before
     - Small, after
   * - Vertex records
     - 21.58
     - 19.70
     - 21.57
     - 19.71
   * - Index records
     - 4.07
     - 4.72
     - 4.08
     - 4.68
   * - Block headers
     - 0.54
     - 0.59
     - 0.53
     - 0.58
   * - State records
     - 0.13
     - 0.13
     - 0.07
     - 0.07
   * - Segments
     - 2.13
     - 2.21
     - 2.08
     - 2.21
   * - Links
     - 0.01
     - 0.04
     - 0.00
     - 0.00
   * - Tile headers
     - 0.50
     - 0.50
     - 0.80
     - 0.80
   * - Unstrobed beats
     - 4.54
     - 4.06
     - 4.65
     - 4.15
   * - All
     - 33.50
     - 31.95
     - 33.77
     - 32.20
   * - Write bursts a triangle
     - 0.140
     - 0.140
     - 0.140
     - 0.140
   * - Triangles a clock, binning pass
     - 0.447
     - 0.469
     - 0.445
     - 0.466
   * - Triangles a clock, first to last vertex
     - 0.486
     - 0.505
     - 0.487
     - 0.502

The unstrobed beats are the gaps of the gathered windows. A tile row moves in step, so the four
neighbouring segments of a window take their new entry at the same beat offset, and a window leaves
as 13 beats of which 4 hold writes. The index beats past a block's last triangle, which went without
strobes before, now carry zero records and count as index records. The channel carries data on about
94 % of the cycles of the pass, so the rate follows the bytes. Every tile is still in the tail cache
at the pass end and gets its header then, after the last vertex: the small build's pass ended 3,693
cycles after its last vertex at three cycles a tile for that scan, and ends 2,891 cycles after it at
two.

Known limits
------------

* The top-level scene ``bin_rate`` misses the target of 0.5 triangles a clock, with 0.469 (large)
  and 0.466 (small) over the binning pass
  (``make test TESTS="tb_bin_rate_large tb_bin_rate_small"``). From the first vertex to the last
  they reach 0.505 and 0.502. The block writes 32.0 (large) and 32.2 (small) bytes a triangle, of which 4.1 and 4.2
  are the gaps of gathered windows, and the tile headers of the pass end follow the last vertex at
  half the channel's rate. Sending the runs of a window as bursts of their own costs the AW bursts
  that the 32 outstanding writes at 400 clocks cannot carry, so the windows stay whole.
* No test shows that the check of a window read against the merge stage, the wait for runs on their
  way to the AXI unit, the exclusion of headers whose writes had not reached the merge stage, or the
  dropping of a kept header when it is written are needed: the tests that could see them passed on
  copies without each. A tile leaves the tail cache only when another tile takes its entry, and
  that tile's own read moves the kept window elsewhere first, which hides most of these cases.
  Only the AXI unit's own hold is shown needed (``make bin-without``).
