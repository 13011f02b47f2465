Memory
======

The block reads and writes memory only through its AXI4 master. The driver
gives every surface in the pass descriptor (:doc:`commands`), and all of them
are little-endian and 16-byte aligned. The parameter buffer and the tile header
array are specified in :doc:`parameter_buffer`. Surfaces must not overlap each
other or the pool.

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

A resolved target holds the resolve of :doc:`numerics`, and a per-sample
target holds the four samples of each pixel next to each other in sample
order. Bytes between the end of a row and the next row are never read or
written.

The target is cut into tiles of ``T`` x ``T`` pixels (32 in the large build, 16
in the small one), with ``tiles_x = ceil(width / T)`` columns and
``tiles_y = ceil(height / T)`` rows. A tile writes only its pixels with
``x < width`` and ``y < height``, so the tiles of the right column and the
bottom row are clipped.

At the start of a tile each enabled target is either cleared or loaded, as its
``load`` bit says. A clear sets every sample to the clear value. A load reads
the tile's pixels from the target, and a resolved pixel is copied to all four
of its samples. A tile that a partial render has spilled is
reloaded from its spill surfaces instead, and its ``load`` bits and clears are
ignored.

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

A color spill surface needs ``tiles_x * tiles_y * 4 * T * T * bpp`` bytes and
the depth surface ``tiles_x * tiles_y * 16 * T * T`` bytes. A surface sized with
``T = 32`` is large enough for both builds. Spill surfaces are written only
by partial renders, so a pass without one never touches them.

Signature array
---------------

Each render target has a signature array at ``signature_base`` with one
CRC-32 (:doc:`numerics`) per tile, 4 bytes little-endian, the entry of tile
(tx, ty) at ``signature_base + 4 * (tiles_x * ty + tx)``. The array takes
``4 * tiles_x * tiles_y`` bytes. Because the tile size differs, an array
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
