Memory
======

The block reads and writes memory only through its AXI4 master. The driver
gives every surface in the pass descriptor (:doc:`commands`), and all of them
are little-endian and 16-byte aligned. The parameter buffer and the tile header
array are specified in :doc:`parameter_buffer`, and both builds take a tile
header array of ``16 * ceil(W / 16) * ceil(H / 16)`` bytes for a pass of
``W`` x ``H`` pixels. A pass whose surfaces overlap
each other or the pool, or run past the top of the address space, is rejected
at its start with ``ERR_OVERLAP`` (:doc:`commands`, Surface check). The master keeps overlapping reads and writes in the order
in which it accepted them, as the AXI rules in :doc:`interface` state, so a
read returns the data of every write to its bytes that a unit handed over
before the read.

Pixel formats
-------------

.. list-table:: Pixel packing (red lowest)
   :header-rows: 1

   * - format
     - bytes
     - red
     - green
     - blue
     - alpha
   * - ``FMT_RGBA8``
     - 4
     - 7:0
     - 15:8
     - 23:16
     - 31:24
   * - ``FMT_RGB565``
     - 2
     - 4:0
     - 10:5
     - 15:11
     - none
   * - ``FMT_RGB10A2``
     - 4
     - 9:0
     - 19:10
     - 29:20
     - 31:30
   * - ``FMT_RGBA16F``
     - 8
     - 15:0
     - 31:16
     - 47:32
     - 63:48

A pixel or sample of ``bpp`` bytes is stored as a ``bpp``-byte little-endian
integer with the fields above. The clear value of a target uses the same
packing in the low ``8 * bpp`` bits of ``clear_value``.

Render targets
--------------

A render target of ``width`` x ``height`` pixels starts at ``base``, and row
``y`` starts at ``base + y * pitch``. The pitch is a multiple of 16 bytes and
holds at least one row.

.. list-table:: Target layouts
   :header-rows: 1

   * - layout (``per_sample``)
     - address of pixel (x, y), sample s
     - row bytes
   * - resolved (0)
     - ``base + y * pitch + x * bpp``
     - ``width * bpp``
   * - per sample (1)
     - ``base + y * pitch + (4 * x + s) * bpp``
     - ``4 * width * bpp``

For the surface check of ``PASS_BEGIN`` (:doc:`commands`), a target
occupies the bytes from ``base`` up to
``base + (height - 1) * pitch + ceil(row_bytes / 16) * 16``. A surface that
starts in the padding of any row but the last is therefore rejected as an
overlap, even though that padding is never written.

A resolved target holds the resolve of :doc:`numerics`, and a per-sample
target holds the four samples of each pixel next to each other in sample
order. Bytes between the end of a row and the next row are never written. A
load reads whole 16-byte beats, so it can read the bytes that follow the end of
a row up to the next 16-byte boundary, and it ignores them.

The target is cut into tiles of ``T`` x ``T`` pixels (32 in the large build, 16
in the small one), with ``tiles_x = ceil(width / T)`` columns and
``tiles_y = ceil(height / T)`` rows. A tile writes only its pixels with
``x < width`` and ``y < height``, so the tiles of the right column and the
bottom row are clipped.

At the start of a tile each enabled target is either cleared or loaded, as its
``load`` bit says. A clear sets every sample to the clear value. A load reads
the tile's pixels from the target. A resolved pixel is copied to all four of
its samples, and a per-sample target gives each sample its own value. Samples
of pixels outside the target keep the clear value. Depth and stencil have no
load operation and are always cleared, unless the tile is reloaded from its
spill, which takes precedence over both the load and the clear of every
target.

Spill surfaces
--------------

A partial render spills every tile that has work, and the next render of that
tile reloads it. Each enabled color target spills to its own surface at
``spill_base`` of its target descriptor, and depth with stencil spills to the
surface at ``depth_spill_base``. Spills keep every sample at full precision, in
the stored format of the target (``bpp`` bytes) or 4 bytes for depth.

.. list-table:: Spill layout
   :header-rows: 1

   * - surface
     - address of tile (tx, ty), pixel (i, j) inside it, sample s
   * - color
     - ``spill_base + (tiles_x * ty + tx) * 4 * T * T * bpp + ((T * j + i) * 4 + s) * bpp``
   * - depth and stencil
     - ``depth_spill_base + (tiles_x * ty + tx) * 16 * T * T + ((T * j + i) * 4 + s) * 4``

A tile spills all ``T`` x ``T`` pixels, and the samples of pixels outside the
target hold undefined values. A D24S8 sample is stored as depth in bits 23:0
and stencil in bits 31:24, and a D32F sample as its binary32 value.

A color spill surface takes ``4096 * bpp * ceil(W / 32) * ceil(H / 32)``
bytes and the depth surface ``16384 * ceil(W / 32) * ceil(H / 32)`` bytes in
both builds. These are the sizes with ``T = 32``, which hold the spill of
either build. Spill surfaces are written only
by partial renders, so a pass without one never touches them.

After the color and depth of a tile, the spill sets the tile's ``spilled``
flag with a one-beat write to its header (:doc:`parameter_buffer`) whose only
strobe is byte 11, written as 0x01, so the other header fields are left as
they are. The tile buffer is released, and the partial render can report
``render_done``, only when every write of the spill, the header write
included, has been answered. A reload of the tile in a later render is
therefore never issued before its spill has landed.

Write-out
---------

Write-out drains a finished tile buffer into memory and fills a free one before
a tile is rendered into it. It contains two engines that run at the same time
on different buffers, and they share the color and depth buffer ports of the
tile (the color back end and the depth unit) with turns taken per request.
The color back end takes a request in every cycle but the first one after
reset and returns read data in the next cycle. Write-out reads only a buffer
whose tile it has been handed and loads only one whose tile has not started,
so its requests never meet the blend engine on the same buffer.

The write engine takes a tile from the color back end once every update of its
buffer has landed. It works through the tile one surface at a time, a surface
being an enabled color target in index order and, for a spill, depth after
them. A pass over a surface reads the tile buffer one quad word a clock, 512
bits per color quad and 640 bits per depth quad, and an RGBA16F quad as two
words (``upper`` clear, then set). Each quad is resolved or copied per sample
and packed into a row store that holds two quad rows, so the reads of one quad
row overlap the writes of the one before. Every pixel row of the surface goes
out as one burst, or as two where the row crosses a 4 KB boundary, and a beat
is sent as soon as the row store holds it. Write-out may have up to 16 bursts
awaiting their responses (:doc:`performance`).

The row store sits in ``fsn_ram_1r1w`` with ``4 * T`` entries of 256 bits (32
Kbit in the large build and 16 Kbit in the small one). An entry holds the beat
at one column of both pixel rows of a quad row. A quad takes one read cycle,
two for RGBA16F, and one cycle for each entry it fills, so a per-sample
4-byte target takes two cycles a quad and a per-sample RGBA16F target four. A
resolved RGBA8 target then moves one beat a clock once the first quad row of
a tile is in the store.

Each entry has a written flag, which the drain waits for before it reads the
beat and which is cleared when the drain releases the quad row. Entries past
the last beat of a row are never written. A per-sample surface with an odd
width ends in a quad whose second pixel lies outside the row, and a flag set
for that pixel would outlast the release and let a later surface read the
entry before its fill.

.. list-table:: Write-out rate on whole tiles of one resolved RGBA8 target,
   without stalls (``make test TESTS="wout_large wout_small"``)
   :header-rows: 1

   * - figure
     - large
     - small
   * - beats a clock after the first quad row of each tile
     - 1.000
     - 1.000
   * - beats a clock from the first to the last beat of each tile
     - 0.973
     - 0.955
   * - cycles a tile with ``write_all`` (256 and 64 beats)
     - 282
     - 86
   * - cycles a tile that is written after its CRC pass
     - 554
     - 162
   * - cycles a tile that is skipped on its signature
     - 281
     - 85

A tile end without ``partial`` writes the enabled targets, resolved or per
sample and clipped at the target's edges, with the signatures described below.
A tile end with ``partial`` spills instead, as described under Spill surfaces.
The buffer is released when the last beat of the tile has been sent, or for a
spill when the last response has come back.

While ``ctrl.abort`` is asserted, the write engine releases every tile it takes
without writing it. The tile that it holds when the abort comes
finishes the pass over its current surface and then starts no other pass and
writes no signature or spill header. Its buffer is released once every write
of the tile has been answered and every signature read has returned, so that
no late read reaches the next pass. The engine reports the buffer that it
holds (``buffer_held_valid_o`` and ``buffer_held_o``), and the color back end
keeps that buffer's clear flags through the abort, so every beat of the last
pass holds the tile's values. The load engine takes and answers its requests
during an abort as at any other time.

Signatures and skipped tiles
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The signature of a tile is known only after all its bytes have been seen, and
holding a tile's writes until then would take up to 32 KB a target. Write-out
therefore reads the tile buffer twice when it compares. Without ``write_all``,
a target's first pass computes the CRC of the bytes that a write would send
and sends nothing. Its stored signature is read at the start of the tile, one
16-byte read a target, while the CRC pass runs. When the two are equal the
target is skipped: neither its pixels nor its signature entry are written, and
``tile_skipped`` counts it. Otherwise a second pass writes the pixels and then
the new signature. With ``write_all`` the stored signatures are not read at
all, the one write pass also computes the CRC, and the signature is written
after the pixels. A stored signature, whatever it holds, can therefore never
skip a tile under ``write_all``.

The CRC pass moves one beat a clock like a write, so a changed tile takes about
twice the cycles of a written one (see the table above), and a skipped tile
about as many. Spills compute no signature.

The signature entry is written with one beat whose strobes cover only its 4
bytes. It is written on the same client after the target's last pixel burst,
and in the final render only.

Clear elision
~~~~~~~~~~~~~

The color back end keeps one clear flag per quad (2 x 2 pixels, all four
samples) and target in each buffer. The flag is set when the buffer is freed
and cleared by the first retirement or reload write of the quad. Write-out
reads the flags of the quad row that it is about to read, and does not read a
quad whose flag is still set. It produces the target's clear value for it
instead, bits 31:0 of ``clear_value`` for the low word of every sample and bits
63:32 for the high word of an RGBA16F sample. Depth is always read.

.. list-table:: Clear flag port of ``fsn_cbe``
   :header-rows: 1

   * - port
     - direction
     - meaning
   * - ``clear_buffer_i``
     - in
     - buffer of the flags
   * - ``clear_target_i``
     - in
     - target of the flags
   * - ``clear_row_i``
     - in
     - quad row, ``log2(T) - 1`` bits
   * - ``clear_flags_o``
     - out
     - ``T / 2`` flags of that quad row, bit ``i`` for the quad at column ``i``,
       set while the quad has not been written in this tile (combinational)

Load engine
~~~~~~~~~~~

The load engine takes one request at a time on the reload channel. A request
with ``reload`` set reads the spill of every enabled target and of depth. A
request without it reads every enabled target whose ``load`` bit is set and
leaves the rest of the buffer to its clear. The engine issues the read bursts
of all surfaces of the tile in order, with up to the AXI master's budget for
the unit in flight, and builds each quad from two pixel rows as the data
returns. Rows and columns outside the target are not read and get the clear
value. Each quad word is written into its buffer with ``write`` set, and
``reload_done`` is pulsed for one cycle in the cycle after the last word has
been accepted. A request that names no surface is answered the same way in
the cycle after it is taken.

A color word written by the load engine replaces the clear of its quad and
target in the color back end, and a depth word replaces the depth unit's clear
flag for its quad. Because a reload writes every word of every enabled surface,
a tile whose ``RITEM_TILE_START`` carries ``reload`` needs no clear flag, and the
ordering unit sends no depth clear for it.

An abort drops the tiles in flight, and a buffer whose tile is never written
out is never released. While ``ctrl.abort`` is asserted, the color back end
therefore marks every quad of each buffer that write-out does not hold as
cleared, which also undoes the words that a load cut short by the abort has
written. The buffer that write-out holds is marked cleared when write-out
releases it. The marking is registered and follows the abort by one cycle, so
a buffer that write-out takes in the first cycle of the abort is marked too,
which is safe because write-out drops every tile that it takes once the abort
has begun. The next pass then finds both buffers as a release would leave
them. The depth unit needs no such step, because every tile that is not
reloaded starts with a depth clear.

.. list-table:: Reload channel of ``fsn_wout``
   :header-rows: 1

   * - port
     - direction
     - meaning
   * - ``reload_valid_i``
     - in
     - a tile is to be loaded into a free buffer
   * - ``reload_i``
     - in
     - ``fsn_tile_t`` with ``tile_x``, ``tile_y``, ``buffer`` and ``reload``
   * - ``reload_ready_o``
     - out
     - the load engine is idle, never in reset or the first cycle after it
   * - ``reload_done_o``
     - out
     - one-cycle pulse once every word of the request has been written

Depth words are converted between the buffer's 40-bit samples (a 32-bit depth
field and an 8-bit stencil) and the 4-byte spill samples. A D24S8 sample keeps
depth bits 23:0 and stencil, and a D32F sample keeps its 32 bits and reloads
with a stencil of zero.

Errors
~~~~~~

Read and write errors (``SLVERR``, ``DECERR``) are logged by the AXI master.
Write-out counts the response of an errored write as any other, and writes the
data of an errored read beat into the buffer as it came, so the tile completes
and the pass is aborted through the error log. A signature read that returns an
error is compared as it came, and a pass after an abort sets ``write_all``
(see Signatures in :doc:`interface`). The ``tile_written`` event counts tiles
of a final render with at least one target written, and ``tile_skipped`` each
target of a tile that was skipped.

Tile buffer formats
~~~~~~~~~~~~~~~~~~~

The tile buffers hold ``FMT_RGBA8``, ``FMT_RGB10A2`` and ``FMT_RGB565`` in one
32-bit slot a sample, with RGB565 in the low 16 bits. An ``FMT_RGBA16F`` quad
takes two words of the buffer: the word with ``upper`` clear holds bits 31:0 of
every sample (red and green), and the word with ``upper`` set holds bits 63:32
(blue and alpha). A resolved RGB565 beat carries 8 pixels and a per-sample one
2 pixels, a resolved RGBA16F beat 2 pixels and a per-sample one half a pixel.
An RGBA16F spill row is ``2 * T`` beats. The load engine reads an RGBA16F
surface twice, once for the low word of every quad and once for the high word,
so its reads of such a surface are twice its size.

Every target of the build can be RGBA16F, so each buffer holds two words per
quad and target (1 Mbit in the large build, 128 Kbit in the small one). One
clear flag per quad and target covers both words. A retirement writes both
words, and a load engine write of either word clears the flag, since a reload
writes every word of the tile.

Signature array
---------------

Each render target has a signature array at ``signature_base`` with one
CRC-32 (:doc:`numerics`) per tile, 4 bytes little-endian, the entry of tile
(tx, ty) at ``signature_base + 4 * (tiles_x * ty + tx)``. The array takes
``4 * ceil(W / 16) * ceil(H / 16)`` bytes in both builds, which holds the
entries of either build. Because the tile size differs, an array
written by one build must not be used by the other.

A tile whose write is skipped because its signature matched (see the
signatures of :doc:`interface`) leaves both its pixels and its entry
untouched.

External traffic and access time
--------------------------------

The block counts its external bytes and estimates the DRAM access time of each
pass with the access-time model of *A Mobile 3D Display Processor with A
Bandwidth-Saving Subdivider*, section VIII (Results), subsection B (Memory
Bandwidth Result), equation (4). That model charges every burst with a
precharge, a row activation, the access delay, two clock cycles until the
first data and half a clock per data transfer:

``t_burst = t_RP + t_RCD + t_AC + 2 * t_CK + t_CK * BL / 2``

Here ``BL`` is the number of DRAM data transfers of the burst,
``BL = 16 * (len + 1) / dram_bytes``, where ``dram_bytes`` is the width of the
DRAM data bus in bytes (1, 2, 4 or 8, so ``BL`` is even and ``t_burst`` an
integer). ``t_RP``, ``t_RCD``, ``t_AC`` and ``t_CK`` are the registers
``DRAM_T_RP``, ``DRAM_T_RCD``, ``DRAM_T_AC`` and ``DRAM_T_CK``, in one time
unit of the driver's choice, and ``dram_bytes`` is given by ``DRAM_WIDTH``.
The model ignores wire delays, as the paper does.

.. list-table:: Traffic accounting
   :header-rows: 1

   * - quantity
     - counted
     - register
   * - read bytes
     - 16 per R beat received
     - ``READ_BYTES``
   * - write bytes
     - the set strobe bits of every W beat sent
     - ``WRITE_BYTES``
   * - read bursts
     - one per AR address accepted
     - ``READ_BURSTS``
   * - write bursts
     - one per AW address accepted
     - ``WRITE_BURSTS``
   * - access time
     - ``t_burst`` of every AR and AW address accepted, in the time unit of
       the timing registers
     - ``ACCESS_TIME``

The external bytes and access time of a frame are the values of these
registers after its passes, when software clears them with
``CONTROL.COUNTER_CLEAR`` before the first. Their widths and the reading of
the 48-bit values are specified in :doc:`registers`.
