Interface
=========

Fussen-TBR is the tile binner and ordered raster back end of a mobile GPU. It
takes a command stream and a vertex stream, dispatches shaded quads to the
shader cluster and takes their results back in any order, and writes finished
tiles to memory through one AXI4 master. Everything is on one clock.

A render pass runs in phases. During binning, commands and vertices flow
through the geometry path, and every triangle is written once to a parameter
buffer in memory and referenced from the list of each tile it touches. When the
parameter-buffer pool fills during binning, a partial render draws every tile
that has work, spills its samples to memory and releases the pool, and binning
resumes. The final render then draws every tile in Morton order into on-chip
tile buffers at 4x MSAA, reloading spilled tiles first, and writes each tile
once, resolved or per sample, with a CRC-32 signature. The next pass starts
binning when the final render of the previous one has ended.

One RTL gives two builds through the parameter ``CFG`` of ``fsn_top``, a
value of the configuration struct ``fsn_cfg_t``: ``FSN_CFG_LARGE`` or
``FSN_CFG_SMALL``. The two builds produce bit-identical images from the same
input.

.. list-table:: Builds
   :header-rows: 1

   * - ``fsn_cfg_t`` field or derived width
     - large
     - small
   * - ``tile_size`` (pixels on a side)
     - 32
     - 16
   * - ``lanes`` (dispatch and return lanes, quads per clock)
     - 4
     - 1
   * - ``render_targets``
     - 4
     - 2
   * - ``tags`` (quads in flight)
     - 256
     - 64
   * - tag index bits (clog2 of ``tags``) and generation bits (``TAG_GEN_W``)
     - 8 and 2
     - 6 and 2
   * - ``open_lists`` (binner write combining)
     - 64
     - 64
   * - ``tail_entries`` (binner tail cache)
     - 1,024
     - 1,024
   * - ``list_reads`` (list reads in flight)
     - 16
     - 16
   * - ``tiles_ahead`` (list reader lookahead)
     - 4
     - 4
   * - ``axi_reads`` and ``axi_writes`` (outstanding)
     - 32 and 32
     - 32 and 32
   * - state versions in flight (package constant ``STATE_SETS``)
     - 8
     - 8

Both builds run 4x MSAA only, with render targets of 1 to 8,192 pixels on each
side. The numerics are in :doc:`numerics`, the memory layouts in :doc:`memory`,
the command packets in :doc:`commands` and the registers in :doc:`registers`.

Build selection
~~~~~~~~~~~~~~~

Every size in the RTL follows ``CFG``. Each unit takes ``parameter fsn_cfg_t
CFG`` (default ``FSN_CFG_LARGE``) and derives its widths from it in local
parameters, and the package holds no constant that depends on the build. The
number of state versions is fixed at 8 in both builds, so it is the package
constant ``STATE_SETS`` rather than a field of ``fsn_cfg_t``, and ``slot_t``
is sized from it.

The structs whose widths depend on the build are declared once, as typedefs
of the parameterized class ``fsn_pkg::fsn_types #(CFG)``. ``fsn_top`` takes
them as ``typedef fsn_types#(CFG)::tag_t tag_t`` and hands them to the units
as type parameters, and no unit names the class itself.

.. list-table:: Typedefs of ``fsn_types``
   :header-rows: 1

   * - typedef
     - carries
     - follows
   * - ``tag_t``
     - shader tag
     - ``tags``
   * - ``dispatch_t``, ``return_t``
     - quad dispatch and return ports
     - ``tags``, ``render_targets``
   * - ``quad_t``, ``raster_beat_t``
     - rasterizer output
     - ``tile_size``, ``lanes``
   * - ``early_quad_t``, ``retire_t``
     - ordering unit towards the perspective divide and the color back end
     - ``tags``, ``tile_size``, ``render_targets``
   * - ``zs_req_t``, ``zs_rsp_t``
     - ordering unit to and from the depth unit
     - ``tags``, ``tile_size``
   * - ``hiz_tighten_t``
     - hierarchical Z tightening, depth unit to rasterizer
     - ``tile_size``
   * - ``setup_t``
     - setup output with its tile-sized box
     - ``tile_size``

A build is selected by its top. ``fsn_top_large`` and ``fsn_top_small``
instantiate ``fsn_top`` with ``FSN_CFG_LARGE`` and ``FSN_CFG_SMALL`` and have
the same ports. The file lists ``rtl/fsn_large.f`` and ``rtl/fsn_small.f``
differ only in which of the two they add to ``rtl/fsn_rtl.f``, and lint, the
elaboration check and synthesis take the build's top. No define selects a
build, so both can be elaborated in one compilation. ``make lint-builds``
does that with ``rtl/lint/fsn_builds.sv``, which instantiates ``fsn_top``
with each value and connects ports of the widths in the port table below, so
that a size that does not follow ``CFG`` fails lint. A port added to
``fsn_top`` must be added to both build tops.

Clock and reset
---------------

``clk_i`` is the only clock (450 MHz target). APB, AXI and every stream are
synchronous to it.

``rst_ni`` is active low. It is asserted asynchronously and released
synchronously inside the block. It must be held low for at least one cycle of
``clk_i``, so that at least one rising edge of ``clk_i`` finds it low, and
``clk_i`` must run while it is low and through its release. Every control
register is reset asynchronously, so one cycle is enough, and the internal
reset lasts until the second rising edge after the release. While it is
asserted, and in the first cycle after its synchronized release, no port
accepts a transfer: ``cmd_ready_o``, ``vertex_ready_o``, ``ret_ready_o`` and
``pready`` are low, and every valid output (``disp_valid_o``, AXI
``aw_valid``, ``w_valid``, ``ar_valid``) as well as ``irq_o`` and ``abort_o``
are low. ``pready`` stays low one cycle longer than the stream readies, in
the second cycle after the release as well, because it is registered from the
access and from the front end's active flag. An APB access that starts in
those cycles waits in its access phase until ``pready`` rises.

A reset loses every pass, queue, counter, error log entry and register value
(registers return to the reset values of :doc:`registers`). The last-used
epoch returns to 0, so every tile header array must be zeroed again before the
next pass uses it (see Epochs). The AXI slave must be reset together with the
block, because AXI4 has no way to abandon outstanding transactions. The
shader cluster should be reset with the block or drained first. A return that
arrives after the reset for a quad dispatched before it is checked like any
other and is dropped as ``ERR_TAG_UNKNOWN`` when its index is not in flight,
but one that matches a live tag and generation of the new pass is taken
(:doc:`quad_ordering`).

Ports
-----

.. list-table:: Ports of ``fsn_top``
   :header-rows: 1

   * - port
     - dir
     - type
     - large
     - small
     - protocol
   * - ``clk_i``
     - in
     - logic
     - 1
     - 1
     - clock
   * - ``rst_ni``
     - in
     - logic
     - 1
     - 1
     - asynchronous reset, active low
   * - ``cmd_valid_i``, ``cmd_i``, ``cmd_ready_o``
     - in
     - ``fsn_cmd_t``
     - 65
     - 65
     - valid/ready stream
   * - ``vertex_valid_i``, ``vertex_i``, ``vertex_ready_o``
     - in
     - ``fsn_vertex_t``
     - 177
     - 177
     - valid/ready stream
   * - ``disp_valid_o``, ``disp_o``, ``disp_ready_i``
     - out
     - ``dispatch_t`` per lane
     - 4 x 419
     - 1 x 417
     - valid/ready stream per lane
   * - ``ret_valid_i``, ``ret_i``, ``ret_ready_o``
     - in
     - ``return_t`` per lane
     - 4 x 1179
     - 1 x 665
     - valid/ready stream per lane
   * - ``apb_req_i``, ``apb_rsp_o``
     - in, out
     - ``fsn_apb_req_t``, ``fsn_apb_rsp_t``
     - 54, 34
     - 54, 34
     - APB4 completer
   * - ``axi_req_o``, ``axi_rsp_i``
     - out, in
     - ``fsn_axi_req_t``, ``fsn_axi_rsp_t``
     - 282, 150
     - 282, 150
     - AXI4 manager
   * - ``irq_o``
     - out
     - logic
     - 1
     - 1
     - level, active high
   * - ``abort_o``
     - out
     - logic
     - 1
     - 1
     - level, active high

Every struct is a SystemVerilog packed struct of ``fsn_pkg``, so its first
field occupies the most significant bits. Packed arrays have element 0 in the
least significant bits. The command, vertex, APB and AXI structs are type
parameters of ``fsn_top`` with these defaults. ``dispatch_t`` and
``return_t`` are the typedefs of ``fsn_types #(CFG)``.

Handshakes
~~~~~~~~~~

Every stream transfers a word in a cycle where valid and ready are both high.
A sender that raises valid keeps it high, and its data unchanged, until the
transfer. A receiver may raise or drop ready at any time and may wait for
valid before raising it. The block follows these rules on its outputs and
requires them on its inputs, with one exception. While ``abort_o`` is asserted
the dispatch port may withdraw an offered quad without a transfer, and such a
quad is never dispatched. Lanes of the dispatch and return ports are
independent streams.

No output of the block depends on an input in the same cycle. Every ready
and every other output is driven from registers of the block, at most through
gates that combine those registers, so a path from an input port ends at a
register. A port whose acceptance depends on what it is offered, such as the
vertex port, whose rules read the offered ``seq``, therefore takes words into a
skid register of two entries first. Such a port takes up to two words while
the logic behind it waits, and holds them inside until that logic takes them.
The command port and the vertex port work this way.

Command port
~~~~~~~~~~~~

.. list-table:: ``fsn_cmd_t``
   :header-rows: 1

   * - field
     - bits
     - meaning
   * - ``data``
     - 64
     - packet word, header first
   * - ``last``
     - 1
     - asserted on the final word of every packet

The packets, their fields and their checks are specified in :doc:`commands`.

Vertex port
~~~~~~~~~~~

.. list-table:: ``fsn_vertex_t``
   :header-rows: 1

   * - field
     - bits
     - meaning
   * - ``x``, ``y``, ``z``, ``w``
     - 4 x 32
     - clip-space position, binary32
   * - ``handle``
     - 32
     - attribute handle, passed to the shader unchanged (``0xFFFFFFFF`` is the
       restart marker in a draw with restart enabled)
   * - ``last``
     - 1
     - asserted on the final vertex of a draw
   * - ``seq``
     - 16
     - draw sequence number, equal to that of the draw's ``DRAW`` packet

The vertices of a draw arrive in order, and the vertices of different draws in
the order of their ``DRAW`` packets, numbered as :doc:`commands` requires.
The vertex source may send or leave out the vertices of a ``DRAW`` packet
that the command front end discards, such as a stray ``DRAW`` after a pass's
``PASS_END``. The block drops them by ``seq`` without a log entry. How
vertices are matched to draws, and what a mismatch does, is specified in
:doc:`geometry`.

Quad dispatch
~~~~~~~~~~~~~

.. list-table:: ``dispatch_t``
   :header-rows: 1

   * - field
     - bits (large, small)
     - meaning
   * - ``tag.gen``
     - 2
     - generation of the tag
   * - ``tag.idx``
     - 8, 6
     - tag index
   * - ``quad_x``, ``quad_y``
     - 12 each
     - quad position in the render target, the quad's top-left pixel is
       ``(2*quad_x, 2*quad_y)``
   * - ``coverage``
     - 16
     - samples to shade, bit ``4*pixel + sample`` with ``pixel = 2*dy + dx``
   * - ``handle[0..2]``
     - 3 x 32
     - attribute handles of the original triangle, ``handle[0]`` the provoking
       vertex
   * - ``front_facing``
     - 1
     - facing of the triangle
   * - ``draw_id``
     - 16
     - draw id of the ``DRAW`` packet
   * - ``bary[pixel][k]``
     - 4 x 2 x 32
     - perspective-correct barycentrics at the pixel center, binary32,
       ``bary[p][0]`` the weight of ``handle[1]`` and ``bary[p][1]`` of
       ``handle[2]``

Every pixel of the quad carries barycentrics, also a pixel without coverage.
The coverage holds the covered samples that survived the early depth and
stencil test (see :doc:`quad_ordering`), and a quad with none left is never
dispatched. A quad that hierarchical Z rejects is never dispatched either, and
the image is the same with hierarchical Z on and off. Quads of one triangle are dispatched in rasterization order on
each lane, and the lanes are independent, so a receiver must not assume any
order between lanes.

No quad is dispatched while ``abort_o`` is asserted. When it rises, every
quad of the aborted pass that has not yet been dispatched is dropped, and a
quad offered in that cycle is withdrawn without a transfer. The shader cluster
may hold ``disp_ready_i`` low for any time, which is not an error. The pass
then waits for the port, and a soft abort (``CONTROL.SOFT_ABORT``) ends it
without a transfer on the port.

Quad return
~~~~~~~~~~~

.. list-table:: ``return_t``
   :header-rows: 1

   * - field
     - bits (large, small)
     - meaning
   * - ``tag``
     - 10, 8
     - the dispatched tag, unchanged
   * - ``color[target][pixel][channel]``
     - 4 x 4 x 4 x 16, 2 x 4 x 4 x 16
     - binary16 color, channel 0 red to 3 alpha, ignored for targets not
       enabled
   * - ``keep``
     - 16
     - a sample whose bit is clear is discarded, bits of samples outside the
       dispatched coverage are ignored
   * - ``depth[pixel]``
     - 4 x 32
     - shader-written depth, binary32, for all four samples of the pixel
   * - ``depth_valid``
     - 1
     - ``depth`` is valid

Tags are allocated by the block. Lane ``i`` carries only tags whose index is
congruent to ``i`` modulo the lane count, and a quad must return on the lane
it was dispatched on. The generation of a tag index advances when its quad
retires and when an abort reclaims it, so a late return of an earlier quad on
the same index can be told from the live one. A quad may return at any time
after its dispatch, in any order relative to other quads, and the block accepts
returns also during an abort. The effect of a return on color, depth and
stencil follows :doc:`numerics` and the ordering rules of :doc:`quad_ordering`.

A draw declares in its ``DRAW`` packet whether the shader may discard and
whether it writes depth. A keep mask or a depth that the draw did not declare
is ignored and logged (``ERR_UNDECLARED``), so the image never depends on
shader latency. A draw that declares shader depth and returns ``depth_valid``
clear uses the interpolated depth for that quad.

APB port
~~~~~~~~

.. list-table:: ``fsn_apb_req_t`` and ``fsn_apb_rsp_t``
   :header-rows: 1

   * - field
     - bits
     - meaning
   * - ``psel``, ``penable``, ``pwrite``
     - 1 each
     - APB4 control
   * - ``paddr``
     - 12
     - byte address, bits 1:0 are ignored
   * - ``pwdata``
     - 32
     - write data
   * - ``pstrb``
     - 4
     - write strobes
   * - ``pprot``
     - 3
     - ignored
   * - ``pready``
     - 1
     - ends the access phase, wait states are allowed
   * - ``prdata``
     - 32
     - read data
   * - ``pslverr``
     - 1
     - error response

The register map, the use of ``pstrb``, the accesses that return ``pslverr``
and the side effects of reads and writes are specified in :doc:`registers`.

AXI4 port
~~~~~~~~~

.. list-table:: ``fsn_axi_req_t`` and ``fsn_axi_rsp_t``
   :header-rows: 1

   * - channel
     - fields (bits)
     - values driven by the block
   * - AW, AR (``fsn_axi_ax_t``)
     - ``id`` (6), ``addr`` (40), ``len`` (8), ``size`` (3), ``burst`` (2),
       ``cache`` (4), ``prot`` (3)
     - ``size`` 4 (16 bytes), ``burst`` INCR, ``cache`` ``0b0011``, ``prot``
       0, ``addr`` 16-byte aligned
   * - W (``fsn_axi_w_t``)
     - ``data`` (128), ``strb`` (16), ``last`` (1)
     - partial beats use ``strb``
   * - B (``fsn_axi_b_t``)
     - ``id`` (6), ``resp`` (2)
     -
   * - R (``fsn_axi_r_t``)
     - ``id`` (6), ``data`` (128), ``resp`` (2), ``last`` (1)
     -

Each channel has its own valid and ready (``aw_valid``, ``aw_ready``, and so
on). Data is little-endian: byte ``b`` of a beat is ``data[8*b+7:8*b]``.

- A burst is 1 to 256 beats of 16 bytes and never crosses a 4 KB boundary.
- At most 32 read bursts (address accepted, last beat not yet received) and
  32 write bursts (address accepted, response not yet received) are
  outstanding.
- Each internal client uses its own ID, one for reads and one for writes, so
  responses of one client come back in order and the slave may reorder
  responses of different IDs.
- Each client has a budget of outstanding bursts within those limits: reads
  8 for the binner (ID 0), 16 for the tile scheduler (ID 1) and 16 for
  write-out (ID 2), and writes 32 for each of the binner (ID 0), the
  parameter-buffer manager (ID 1) and write-out (ID 2). The write budgets
  therefore share the master's limit of 32 rather than divide it.
- Overlapping bursts take effect in the order in which the master accepted
  them from its clients. A read is not issued on AR until every overlapping
  write accepted before it, or in the same cycle, has received its response.
  A write is not accepted while an overlapping read accepted before it is
  still waiting for AR, or, if the read belongs to another unit, has beats to
  come, because AXI does not order a read and a write, and the slave could
  complete the write first. The binner and write-out order their own reads
  and writes (the binner drops its copy of a header that it writes while the
  header is read), so a write of theirs waits for their own reads only until
  AR. A read therefore returns the data of every overlapping write that was
  accepted before it, and of no write of another unit accepted after it.
- A write request is taken into a queue of two entries for its client, whose
  ready comes from a register, and it is compared with the reads from the
  next cycle on. Its handshake on the queue is the point at which it is
  accepted in the rules above. A read accepted in the same cycle or later
  waits for the queued write, and the write waits only for the reads that
  were already held or issued at its handshake. A write therefore reaches
  AW one cycle later than a request that is ready at once, and a client can
  still hand over one write a cycle.
- ``SLVERR`` and ``DECERR`` on any beat or response are errors (see Errors).
  ``EXOKAY`` is never requested and is taken as ``OKAY``.
- A read beat or write response whose ID the master never issued is taken
  and dropped, and it reaches no client. Such a transfer breaks the protocol,
  and the simulation flags it by an assertion.
- The slave may accept write data before or after its address, as AXI4
  allows.

Interrupt and abort
~~~~~~~~~~~~~~~~~~~

``irq_o`` is the OR of the status bits enabled in the interrupt enable
register (:doc:`registers`). It stays asserted until software clears the
status bits or their enables.

``abort_o`` is a level towards the command processor and the vertex source,
asserted exactly while ``ctrl_o.abort`` is, that is while a pass is aborted.
It rises when the block aborts a pass and falls when the abort has drained,
that is when every unit is idle again. While it is asserted the command
processor and the vertex source must drop the rest of the aborted pass, its
packets and its vertices, including any already queued, because the idle bound
below depends on it. A command processor that is inside a packet as
``abort_o`` rises finishes that packet up to its word with ``last`` and then
drops whole packets up to the next ``PASS_BEGIN``, because framing follows
``last`` alone and a packet left open would swallow the next ``PASS_BEGIN``
without a log entry. The block accepts and discards whatever they still
present, and every vertex presented while ``abort_o`` is asserted is dropped.
A vertex of a later pass that is presented while ``abort_o`` is asserted is
dropped too, and so is one that the vertex port holds in its skid register when
``abort_o`` rises. Because a pass can be aborted until it has ended, the vertex
source must present a pass's vertices only after the previous pass has ended
(``PASS_DONE`` or ``ABORT_DONE``). Both are bits of ``IRQ_STATUS``
(:doc:`registers`), so a vertex source learns of them from the software that
reads them. Vertices of a later pass presented earlier can be lost
when the previous pass is aborted, and the later pass's first draw is then
malformed.
After ``abort_o`` falls the block goes on discarding command words up to the
pass's ``PASS_END`` or the next ``PASS_BEGIN`` header, whichever comes first.
A ``PASS_BEGIN`` header always ends a discard. Framing follows ``last`` alone,
so the words of a packet whose ``last`` is missing are never headers, and a
malformed ``PASS_END`` ends its discard with its own final word. Words after
that are checked as usual, also while ``abort_o`` is still asserted. The block
is idle while it waits. State packets before the end of the discard are
discarded too, so after an abort the driver sends the state of the next pass
after its ``PASS_BEGIN``. A vertex of the aborted pass that the vertex source
still presents after ``abort_o`` has fallen is dropped when its ``seq`` is at
or behind the discard mark of :doc:`geometry`.

An error between passes (a stray ``DRAW`` after a ``PASS_END``, any other
malformed packet outside a pass, or a rejected ``PASS_BEGIN``) is logged and
discarded but aborts no pass, so it does not assert ``abort_o``. A pass whose
``PASS_END`` has been accepted renders in full whatever follows it on either
port (:doc:`commands`, section Errors between passes).

Render passes
-------------

The driver starts a pass with a ``PASS_BEGIN`` packet that holds the pass
descriptor (``fsn_pass_t``). The pool (base and size in 4 KB chunks) and the
age limit are registers. The pool is sampled once, when the front end parses
the final word of the ``PASS_BEGIN`` (:doc:`commands`, Pass sequence), and the
age limit when the pass starts.

Epochs
~~~~~~

Tile headers carry a 16-bit epoch, and a header counts only when its epoch is
current, so a tile header array is never cleared between passes. The block
generates epochs itself. Each pass, and each partial render within it, takes
the epoch after the last one used, which ``LAST_EPOCH`` reports, so the
descriptor has no epoch field. Epoch 0 is never used, and the first pass after
a reset takes epoch 1.

The driver must zero a tile header array when it allocates it, after any reset
of the block, and before the epoch would wrap. A pass that would need epoch
65,536 is rejected with ``ERR_RANGE``, and one whose partial render would need
it is aborted with ``ERR_RANGE``. The epoch counter can be restarted at 0
through the control register while the block is idle, after every header array
has been zeroed (:doc:`commands`, :doc:`registers`).

Tile order
~~~~~~~~~~

A render visits the tiles in Morton order over the tile grid. Where the grid
is not square, the bits of both coordinates are interleaved as far as the
shorter side has bits (x takes the lower bit of each pair), and the remaining
bits of the longer side follow. The
order therefore depends on the tile size of the build (32 or 16 pixels). A
partial render visits only the tiles with work in its epoch, so the tiles
visited, and the order in which a tile's draws are rendered across partial
renders, also vary with the pool size and the number of partial renders. The
image does not depend on the tile order, because each sample is updated only
by the draws that cover it, in submission order, and a spilled tile is
reloaded at full precision before it is rendered again.

List reads
~~~~~~~~~~

The tile scheduler reads tile headers up to ``tiles_ahead`` tiles ahead of the
tile being rendered, and fetches the list segments, primitive blocks (header
and the index records of the masked triangles) and vertex spans of up to
``tiles_ahead`` tiles ahead as well. Up to ``list_reads`` reads are in flight
on its AXI ID, and their data returns in request order. Room for the data of
each block and vertex read is reserved in on-chip buffers (128 beats for
blocks, 384 beats for vertex spans) before the read is sent, so the read data
channel is never held up by the scheduler. The segments of one tile are read
one after another, because each holds the pointer to the next, but the chains
of up to ``tiles_ahead`` tiles are read at the same time (:doc:`performance`).
The lowest and
highest vertex index of a block's masked triangles are found once, as its
index records arrive, and set both the vertex read and the reader's cut of the
vertex records. A render state record that the scheduler has not cached is
read when its block is reached, and the reader waits for it.

An abort, or a fault that ends the render, stops the reads that the scheduler
has not yet offered. A read that is already offered stays offered, unchanged,
until it is taken, and its data is dropped when it returns, as is the data of
every other read of the stopped render. The scheduler is idle only when every
such read has returned.

Partial renders
~~~~~~~~~~~~~~~

When the parameter-buffer pool fills during binning, the pass renders in part
and then resumes binning in the next epoch (:doc:`commands`). The units take
part as follows.

#. Binning. The binner reserves space tile by tile during its walk. When a
   reservation fails, it records the walk position, takes no new primitive,
   logs ``ERR_POOL_OVERFLOW`` (or ``ERR_POOL_PRIMITIVE`` when the failing
   primitive alone fills the pool) with ``abort`` clear and asserts
   ``overflow`` until the flush starts.
#. Flush. The front end asserts ``flush`` until ``flush_done``. The binner and
   the parameter-buffer manager close open blocks, write every line and dirty
   header, and report ``flush_done`` when every binning write has been
   answered.
#. Partial render. The front end pulses ``render_start`` with
   ``render_partial`` set. The tile scheduler visits every tile whose header
   has work in the current epoch, in tile order, and skips the others. A tile
   whose spilled flag counts (:doc:`parameter_buffer`) is reloaded from the
   spill surface before its ``RITEM_TILE_START``, and its load operation and
   clears are ignored. Every tile end carries ``partial``, and write-out spills
   the tile (:doc:`memory`) instead of writing the targets, then sets the
   header's spilled flag with a byte-strobed write that leaves the other
   fields alone. ``render_done`` follows the last tile's last spill write
   response. A partial render in which no tile has work ends at once with
   ``render_done`` from the tile scheduler.
#. Resume. The front end pulses ``pool_release``, advances ``epoch`` by one,
   keeps ``first_epoch`` and returns to ``PHASE_BIN``. Every pool release and
   abort invalidates the binner's tail cache, lines and merge stage, and every
   pool release invalidates the tile scheduler's cache of render state
   records. The binner writes the state record and the interrupted
   primitive's block again and resumes its walk at the recorded tile, so every
   tile receives every primitive exactly once and in order.
#. Final render. The tile scheduler visits every tile, as without partial
   renders, and reloads each tile whose spilled flag counts before its start,
   also when the tile has no work in the final epoch.
#. Abort. An abort in any phase drains, releases the pool and writes nothing
   more to the render targets.

In a partial render only a tile end carries a valid ``last``, because the
scheduler learns that a tile is the last one with work only when it has seen
the headers of the tiles after it. It holds each tile end of a partial render
until it has seen the next tile with work or the end of the walk.

Reload channel
~~~~~~~~~~~~~~

The tile scheduler asks write-out to fill a tile buffer before the tile
starts, over a valid/ready channel with a separate done pulse.

.. list-table:: Reload channel
   :header-rows: 1

   * - signal
     - from
     - type
     - meaning
   * - ``reload_valid_o``, ``reload_o``, ``reload_ready_i``
     - tile scheduler
     - ``fsn_tile_t``
     - request: tile position, target ``buffer``, and ``reload`` set for a
       spill reload or clear for the render target load operation
   * - ``reload_done_i``
     - write-out
     - logic
     - one-cycle pulse per accepted request, after every reloaded word has
       been written into the color and depth buffers

A spill reload reads every enabled color target and depth with stencil from
the spill surfaces into the buffer, through the tile buffers' ordinary write
ports. A load request reads the targets whose descriptor has ``load`` set from
the render target (a resolved pixel's value into all four samples, a
per-sample target sample by sample). A spilled tile gets a spill reload only,
even when its targets have ``load`` set. A tile that needs neither gets no
request. The request's ``partial`` is the render's and its ``last`` is clear.

One request is outstanding at a time, and the scheduler sends the tile's
``RITEM_TILE_START`` only after the done pulse, so no quad meets a half-loaded
buffer. The start carries ``reload`` set after a spill reload, so that the
buffer is not cleared, and clear after a load or no request. A request stays
offered until it is taken, also during an abort, and write-out must answer
every request it takes with one done pulse, also during an abort. The tile
scheduler is not idle while a request is unanswered.

Signatures
~~~~~~~~~~

Each render target has a signature array with one CRC-32 per tile
(:doc:`memory`). In the final render the block computes each tile's signature,
compares it with the stored one and skips the tile's write when they are
equal. A tile that is written gets its new signature stored. When the
descriptor's ``write_all`` bit is set, stored signatures are ignored and every
tile is written, and fresh signatures are stored for all of them. The driver
must set ``write_all`` for the first pass on a target, and for the next pass
after any abort or reset, because an aborted pass can leave signatures that do
not match the target's contents.

The comparison is made for each tile and render target on its own, so one
target of a tile can be skipped while another is written. A skipped target
leaves its pixels and its signature entry unwritten, and counts once in
``tile_skipped`` (:doc:`registers`). Under ``write_all`` the stored signatures
are never read, so no value left in the array can skip a tile. Spills of a
partial render have no signature and never skip. How write-out orders the CRC
and the writes is described in :doc:`memory`.

Errors
------

Errors are reported in an error log (a FIFO read through APB, with an overflow
flag), a sticky status bit and the interrupt when it is enabled. Each entry
holds an ``fsn_err_code_e`` code, its source, an abort flag and 40 bits of
information.

.. list-table:: Error codes
   :header-rows: 1

   * - code
     - value
     - cause
     - action
   * - ``ERR_OPCODE``
     - 0x01
     - unknown opcode
     - logged, the pass open on the command port is aborted and the rest of
       it discarded, its render targets left unwritten. Outside an open pass
       no pass is aborted (:doc:`commands`)
   * - ``ERR_LENGTH``
     - 0x02
     - length field or ``last`` wrong
     - as ``ERR_OPCODE``
   * - ``ERR_RESERVED``
     - 0x03
     - reserved bit set
     - as ``ERR_OPCODE``
   * - ``ERR_RANGE``
     - 0x04
     - field out of range, or epochs used up
     - as ``ERR_OPCODE``
   * - ``ERR_PHASE``
     - 0x05
     - packet in the wrong phase
     - as ``ERR_OPCODE``
   * - ``ERR_COMBINATION``
     - 0x06
     - unsupported combination
     - as ``ERR_OPCODE``
   * - ``ERR_VERTEX_COUNT``
     - 0x07
     - vertices of a draw disagree with its count, ``last`` or ``seq``, or stop coming
     - as ``ERR_OPCODE``
   * - ``ERR_OVERLAP``
     - 0x08
     - surfaces of a pass that overlap or wrap
     - as ``ERR_POOL_TOO_SMALL``
   * - ``ERR_NONFINITE``
     - 0x10
     - NaN or infinite vertex component
     - the triangles that use the vertex are culled and counted
       (``tri_culled_nonfinite``), not logged
   * - ``ERR_POOL_PRIMITIVE``
     - 0x20
     - one primitive fills the whole pool
     - logged, the primitive is drawn across partial renders
   * - ``ERR_POOL_TOO_SMALL``
     - 0x21
     - pool below one block, one state record and one segment
     - logged, the pass is rejected at its start and discarded as for
       ``ERR_OPCODE``
   * - ``ERR_POOL_OVERFLOW``
     - 0x22
     - pool full during binning
     - logged, a partial render follows
   * - ``ERR_TAG_UNKNOWN``
     - 0x30
     - returned tag index not in flight
     - return dropped and logged, rendering goes on
   * - ``ERR_TAG_DUPLICATE``
     - 0x31
     - tag returned twice
     - as ``ERR_TAG_UNKNOWN``
   * - ``ERR_TAG_GENERATION``
     - 0x32
     - tag index in flight with another generation
     - as ``ERR_TAG_UNKNOWN``
   * - ``ERR_TAG_LANE``
     - 0x33
     - return on a lane other than its dispatch lane
     - as ``ERR_TAG_UNKNOWN``
   * - ``ERR_QUAD_LOST``
     - 0x34
     - oldest tag older than the age limit
     - logged, pass aborted, tags reclaimed, later returns of them dropped and
       logged as unknown or wrong generation
   * - ``ERR_UNDECLARED``
     - 0x35
     - returned keep mask or depth that the draw did not declare
     - the mask or depth is ignored and logged, rendering goes on
   * - ``ERR_POINTER``
     - 0x40
     - list or block pointer outside the pool
     - logged, pass aborted
   * - ``ERR_CHAIN``
     - 0x41
     - tile list longer than the pool's segment count
     - logged, pass aborted
   * - ``ERR_AXI_SLVERR``
     - 0x50
     - ``SLVERR`` on a read beat or a write response
     - logged with the burst address, pass aborted, every outstanding
       transaction and quad drained, render targets and signatures of the pass
       undefined
   * - ``ERR_AXI_DECERR``
     - 0x51
     - ``DECERR``
     - as ``ERR_AXI_SLVERR``

The value 0x60 is reserved and is never logged. Triangles that need clipping
are clipped (:doc:`geometry`) and are never reported as errors.

The information field of each code is specified by the unit that logs it
(:doc:`commands`, :doc:`geometry`, :doc:`parameter_buffer`,
:doc:`quad_ordering`). The front end answers both pool errors with a partial
render (see Partial renders), and the binner logs them with ``abort`` clear.

An aborted pass leaves its render targets unwritten when the abort comes
before the final render. When it comes during the final render, the targets
hold the tiles written before it and the tile under way up to the end of its
current surface, as Meeting points gives. Spill surfaces, the tile header
array and the signature arrays of an aborted pass are undefined.

Idle
~~~~

The block is idle when no AXI transaction is outstanding, no quad is in flight,
every pipeline is empty, and the front end waits for a ``PASS_BEGIN``, whether
it discards words meanwhile or not. ``STATUS.IDLE`` reports it. After any error
the block is idle within 10,000 cycles of its last AXI response, provided that
the command processor and the vertex source drop the aborted pass as required, that the shader cluster
returns each dispatched quad within the age limit or not at all, and that the age limit is
below 4,096 cycles (its reset value is 1,024). The bound holds with the dispatch port's
ready held low, because an abort drops the quads that wait for the port.

Meeting points
--------------

The table lists every place where two requests can meet on one address or
resource, and its outcome.

.. list-table::
   :header-rows: 1

   * - requests
     - outcome
   * - two quads at one sample position
     - color, depth and stencil updates land in submission order, whatever
       the return order (:doc:`quad_ordering`)
   * - returns of quads at different positions
     - free order, and the result does not depend on it
   * - header read after a header write to the same tile
     - the read waits for the write's response and returns the written data
   * - spill and reload of one tile
     - a spill ends only when all its write responses are back, and the reload
       reads of the next render follow it
   * - any read overlapping an outstanding write
     - the read waits for the write's response
   * - any write overlapping an earlier read of another unit
     - the write is accepted only after the read's last beat
   * - a binner or write-out write overlapping its own earlier read
     - the write is accepted once the read has been handshaken on AR, and the
       read may return the old or the written data
   * - signature read and write of one tile and target
     - the stored signature is read before the new one is written
   * - render target load and write of one tile
     - the load completes before the tile is rendered and written
   * - spill reload and load operation of one tile
     - the spill reload alone is made, and the load operation is ignored
   * - reads of one internal client
     - data returns in request order
   * - requests of different internal clients
     - free order
   * - two draws with different state
     - each draw uses the state in force at its ``DRAW`` packet, kept in one of
       8 versions, and the command port stalls when none is free
       (:doc:`commands`)
   * - error log push while the log is read
     - an entry is removed only by its own read, and every reported error is
       kept unless the log is full, in which case it is dropped and sets the
       overflow flag (:doc:`registers`)
   * - counter read while counting
     - the read returns the events up to the lag that :doc:`registers`,
       Counters, gives for the register
   * - APB write while a pass runs
     - the pool and age-limit registers take effect at the next pass, the
       epoch restart is ignored unless the block is idle, and every other
       register takes effect at once (:doc:`registers`)
   * - abort during binning or a partial render
     - binning or the partial render stops, the pool is released, nothing is
       written to the render targets, and the next pass takes a new epoch
   * - abort during the final render
     - tiles already written stay written, and tiles that write-out has not
       started are not written. The tile under way finishes the pass over the
       surface it is on, a target's CRC pass or its write, so every burst of
       that write is whole and holds the image's values, and then writes no
       other target and no signature. Every write is answered before
       ``ABORT_DONE``. Signatures are undefined (``write_all`` for the next
       pass)
   * - ``PASS_BEGIN`` while the previous pass renders
     - it waits in the command port's skid register, with at most one word
       behind it, until the final render has ended, so only ``PASS_DONE`` or
       the idle status marks the end of the previous pass
   * - render targets, spill surfaces, signature arrays, header array or
       pool that overlap in memory, or a surface that runs past the top of the
       address space
     - the pass is rejected at its ``PASS_BEGIN`` with ``ERR_OVERLAP`` and
       does not start (:doc:`commands`, Surface check)
