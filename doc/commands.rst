Command stream
==============

The command processor drives a 64-bit valid/ready stream with a ``last`` bit.
The stream is a sequence of packets. A packet is a header word followed by
its payload words, and ``last`` is asserted on the final word of every packet.
The command front end (``fsn_cfe``) takes one word per clock. It checks every
field, keeps the current render state, hands draw headers to primitive
assembly and sequences the render pass through binning and rendering.

Packet framing
--------------

Every header word has the same low bits.

.. list-table::
   :header-rows: 1
   :widths: 15 85

   * - Bits
     - Field
   * - 7:0
     - Opcode
   * - 15:8
     - Length of the packet in words, header included
   * - 63:16
     - Opcode-specific fields, reserved where the tables below give none

Every opcode has a fixed length. A packet is always framed by ``last``, never by
its length field, so a corrupted length cannot swallow the following packet.
The length is checked in two ways. The length field must equal the opcode's
length, and ``last`` must be asserted on word ``length - 1`` and on no earlier
word. A packet whose ``last`` comes early ends there. A packet whose ``last``
is missing on its final word continues, and its further words are dropped
until ``last`` arrives. A word inside a packet is never parsed as a header,
whatever it holds.

Reserved bits must be zero. Bit ranges that no table below names are reserved.

Opcodes
-------

.. list-table::
   :header-rows: 1
   :widths: 12 22 12 54

   * - Opcode
     - Packet
     - Length
     - Allowed
   * - 0x01
     - ``PASS_BEGIN``
     - 20
     - outside a pass, and inside a pass as described under Errors
   * - 0x02
     - ``PASS_END``
     - 1
     - inside a pass
   * - 0x10
     - ``VIEWPORT``
     - 3
     - anywhere
   * - 0x11
     - ``SCISSOR``
     - 2
     - anywhere
   * - 0x12
     - ``RASTER``
     - 1
     - anywhere
   * - 0x13
     - ``DEPTH``
     - 1
     - anywhere
   * - 0x14
     - ``STENCIL``
     - 3
     - anywhere
   * - 0x15
     - ``BLEND_TARGET``
     - 2
     - anywhere
   * - 0x16
     - ``BLEND_CONSTANT``
     - 3
     - anywhere
   * - 0x17
     - ``DITHER``
     - 1
     - anywhere
   * - 0x20
     - ``DRAW``
     - 2
     - inside a pass

Any other opcode, 0x00 included, is unknown. A pass is open from an accepted
``PASS_BEGIN`` to its ``PASS_END``. State packets outside a pass change the
current state, which carries over into the next pass.

Render pass
-----------

``PASS_BEGIN`` carries the full pass descriptor (``fsn_pass_t``). Word 0 is the
header, words 1 to 3 describe the pass, and words 4 to 19 hold four words for
each of the four render targets, target 0 first.

.. list-table:: ``PASS_BEGIN`` words 0 to 3
   :header-rows: 1
   :widths: 8 10 30 52

   * - Word
     - Bits
     - Field
     - Legal values
   * - 0
     - 19:16
     - Target enable mask, bit *t* for target *t*
     - not zero, and no bit at or above the build's target count (2 or 4)
   * - 0
     - 20
     - Depth format
     - 0 is D24S8, 1 is D32F
   * - 0
     - 21
     - ``write_all``: write every tile, even when its signature matches
     - any
   * - 1
     - 13:0
     - Width in pixels
     - 1 to 8192
   * - 1
     - 29:16
     - Height in pixels
     - 1 to 8192
   * - 1
     - 63:32
     - Clear depth
     - 0 to 0xFFFFFF for D24S8, binary32 from +0.0 to 1.0 (0x00000000 to 0x3F800000) for D32F
   * - 2
     - 39:0
     - Depth spill surface base
     - 16-byte aligned
   * - 2
     - 47:40
     - Clear stencil
     - any
   * - 3
     - 39:0
     - Tile header array base
     - 16-byte aligned

.. list-table:: ``PASS_BEGIN`` words of target *t* (word 4 + 4 *t* is word A)
   :header-rows: 1
   :widths: 8 10 30 52

   * - Word
     - Bits
     - Field
     - Legal values
   * - A
     - 39:0
     - Target base
     - 16-byte aligned
   * - A
     - 59:40
     - Pitch in bytes
     - a multiple of 16, at least width x bytes per pixel, times 4 for the per-sample layout
   * - A
     - 61:60
     - Format
     - 0 RGBA8 (4 bytes), 1 RGB565 (2 bytes), 2 RGB10A2 (4 bytes), 3 RGBA16F (8 bytes)
   * - A
     - 62
     - Layout
     - 0 resolved, 1 all four samples per pixel
   * - A
     - 63
     - Load operation
     - 0 clear with the clear value, 1 load
   * - B
     - 63:0
     - Clear value, packed as the format stores a pixel, red lowest
     - bits above the format's pixel size are zero, and RGBA16F channels are finite
   * - C
     - 39:0
     - Signature array base
     - 16-byte aligned
   * - D
     - 39:0
     - Color spill surface base
     - 16-byte aligned

Only the reserved bits of a disabled target's words are checked. Its other
fields and the clear value of a target that loads are passed on unchecked.
Every format can be written in either layout. The pitch check needs no
multiplier, because the bytes per sample are a power of two.

``PASS_END`` (length 1) has no fields.

State packets
-------------

Each state packet overwrites its part of the current state. A field that is
out of range leaves the whole packet unapplied.

.. list-table:: ``VIEWPORT`` (length 3)
   :header-rows: 1
   :widths: 8 10 30 52

   * - Word
     - Bits
     - Field
     - Legal values
   * - 1
     - 13:0
     - x
     - 0 to 8191
   * - 1
     - 29:16
     - y
     - 0 to 8191
   * - 1
     - 45:32
     - Width
     - 1 to 8192
   * - 1
     - 61:48
     - Height
     - 1 to 8192
   * - 2
     - 31:0
     - Depth near, binary32
     - +0.0 to 1.0 (0x00000000 to 0x3F800000)
   * - 2
     - 63:32
     - Depth far, binary32
     - +0.0 to 1.0

Negative zero is out of range. Near may be greater than far. The viewport
rectangle handed to the rasterizer runs from (x, y) to (x + width, y + height),
exclusive.

.. list-table:: ``SCISSOR`` (length 2)
   :header-rows: 1
   :widths: 8 10 30 52

   * - Word
     - Bits
     - Field
     - Legal values
   * - 0
     - 16
     - Scissor enable
     - any
   * - 1
     - 13:0
     - x0
     - 0 to x1
   * - 1
     - 29:16
     - y0
     - 0 to y1
   * - 1
     - 45:32
     - x1, exclusive
     - x0 to 8192
   * - 1
     - 61:48
     - y1, exclusive
     - y0 to 8192

An empty rectangle is legal and passes no sample.

.. list-table:: ``RASTER`` (length 1)
   :header-rows: 1
   :widths: 8 10 30 52

   * - Word
     - Bits
     - Field
     - Legal values
   * - 0
     - 17:16
     - Cull mode
     - 0 none, 1 front, 2 back, 3 both
   * - 0
     - 18
     - Front face
     - 0 clockwise, 1 counter-clockwise
   * - 0
     - 19
     - Provoking vertex
     - 0 first, 1 last

.. list-table:: ``DEPTH`` (length 1)
   :header-rows: 1
   :widths: 8 10 30 52

   * - Word
     - Bits
     - Field
     - Legal values
   * - 0
     - 16
     - Depth test enable
     - any
   * - 0
     - 17
     - Depth write enable
     - any
   * - 0
     - 20:18
     - Compare function (``fsn_cmp_e``: 0 ``NEVER``, 1 ``LESS``, 2 ``EQUAL``,
       3 ``LEQUAL``, 4 ``GREATER``, 5 ``NOTEQUAL``, 6 ``GEQUAL``, 7 ``ALWAYS``)
     - any
   * - 0
     - 21
     - Early test enable
     - any
   * - 0
     - 22
     - Hierarchical Z enable
     - any

``STENCIL`` (length 3) has the stencil test enable in bit 16 of the header,
the front face in word 1 and the back face in word 2. Both face words have the
same layout, and every field takes any value.

.. list-table:: Stencil face word
   :header-rows: 1
   :widths: 10 40 50

   * - Bits
     - Field
     - Encoding
   * - 2:0
     - Compare function
     - ``fsn_cmp_e``, as in ``DEPTH``
   * - 6:4
     - Stencil fail operation
     - ``fsn_stencil_op_e``, numbered from 0 in the order of the table Stencil
       operations of :doc:`numerics`
   * - 10:8
     - Depth fail operation
     - ``fsn_stencil_op_e``
   * - 14:12
     - Pass operation
     - ``fsn_stencil_op_e``
   * - 23:16
     - Reference
     - unsigned
   * - 31:24
     - Read mask
     - unsigned
   * - 39:32
     - Write mask
     - unsigned

.. list-table:: ``BLEND_TARGET`` (length 2)
   :header-rows: 1
   :widths: 8 10 30 52

   * - Word
     - Bits
     - Field
     - Legal values
   * - 0
     - 17:16
     - Target
     - below the build's target count
   * - 1
     - 0
     - Blend enable
     - any
   * - 1
     - 12:8
     - Color equation (``fsn_blend_eq_e``, numbered from 0 in the order of the
       tables Basic equations and Per-channel functions of :doc:`numerics`,
       then ``BLEND_HSL_HUE`` to ``BLEND_HSL_LUMINOSITY`` as 16 to 19)
     - 0 to 19
   * - 1
     - 20:16
     - Alpha equation
     - 0 to 19
   * - 1
     - 27:24
     - Color source factor (``fsn_blend_factor_e``, numbered from 0 in the
       order of the table Blend factors of :doc:`numerics`)
     - 0 to 14
   * - 1
     - 31:28
     - Color destination factor
     - 0 to 14
   * - 1
     - 35:32
     - Alpha source factor
     - 0 to 14
   * - 1
     - 39:36
     - Alpha destination factor
     - 0 to 14
   * - 1
     - 43:40
     - Write mask, bit 0 red
     - any

An advanced equation (5, multiply, to 19, HSL luminosity) applies to color and
alpha together, so when either equation is advanced the two must be equal.
The factors are checked but not used with an advanced equation.

``BLEND_CONSTANT`` (length 3) holds the constant color as four binary32 values:
red in word 1 bits 31:0, green in word 1 bits 63:32, blue in word 2 bits 31:0
and alpha in word 2 bits 63:32. Each must be finite.

``DITHER`` (length 1) has the dither enable in bit 16. It applies to RGB565
targets only.

Draw
----

.. list-table:: ``DRAW`` (length 2)
   :header-rows: 1
   :widths: 8 10 30 52

   * - Word
     - Bits
     - Field
     - Legal values
   * - 0
     - 17:16
     - Topology
     - 0 list, 1 strip, 2 fan
   * - 0
     - 18
     - Primitive restart enable
     - any
   * - 0
     - 19
     - Shader writes depth
     - any
   * - 0
     - 20
     - Shader may discard
     - any
   * - 0
     - 47:32
     - Draw sequence number
     - any
   * - 0
     - 63:48
     - Draw id
     - any
   * - 1
     - 31:0
     - Vertex count
     - 1 or more

A draw also fails when the pass enables more than one target and any enabled
target has blending enabled with an advanced equation.

Every accepted draw is handed to primitive assembly as an ``fsn_draw_t`` with
its sequence number, which primitive assembly matches against the vertex port.
The draw names the state slot that holds its state (see State table).

The driver numbers ``DRAW`` packets in stream order, each one 1 to 32,767
ahead of the previous ``DRAW`` packet modulo 2\ :sup:`16`, whether or not
the packets are accepted. Consecutive numbers are usual. The number is not
checked here, and vertices are matched and dropped by the rules of
:doc:`geometry` alone, so a stream that breaks the rule gets whatever those
rules give.

Draw headers towards primitive assembly
---------------------------------------

.. list-table::
   :header-rows: 1
   :widths: 22 12 66

   * - Header
     - ``discard``
     - Meaning
   * - draw
     - 0
     - Assemble the draw's vertices with the state in ``slot``
   * - draw
     - 1
     - Take no vertex and hold no slot. Its ``seq`` becomes the discard mark
       of primitive assembly, which drops the draw's vertices.
   * - ``pass_end``
     - 0
     - End of a pass that was not aborted, forwarded down the geometry path
   * - ``pass_end``
     - 1
     - End of a discarded stretch, forwarded no further

A header is issued only into an empty output register, so a ``PASS_END``
header that follows the final word of a ``DRAW`` in the next cycle waits one
cycle on the command port. A discarded stretch always ends with a ``pass_end``
header with ``discard`` set. The ``count``, ``seq``, ``draw_id`` and ``slot`` fields of a ``pass_end``
header are zero.

State table
-----------

The current state is copied into one of eight slots (``state_o``) when a draw
needs it, so that draws in flight keep the state that they were issued with.
The slot's state also holds the draw's shader-depth and may-discard flags. A
draw takes a new slot when any state packet was applied since the previous
draw, when its flags differ from those of the previous draw, or when it is the
first draw of a pass. Otherwise it reuses the previous draw's slot.

Each slot counts its draws in flight. The count rises when a draw header is
handed over and falls on each ``slot_release`` that names the slot. The binner
sends one release per draw once no triangle of the draw can be reserved again
in the parameter buffer (see the parameter buffer's Overflow and partial
renders), because a triangle reserved again after ``pool_release`` reads its
state from the slot once more. A slot is free
when its count is zero and it is not the slot of the most recent draw. When a
draw needs a new slot and none is free, or its slot's count is at 255, the
command port stalls on the draw's last word. Each slot that takes a new state
is reported to the parameter-buffer manager one clock later
(``slot_fill_valid_o``). Every count is cleared when a pass
ends or an abort has drained, because no draw of the pass is then in flight.

Pass sequence
-------------

The front end runs one pass at a time through the phases of ``fsn_ctrl_t``.
A pass bins, renders in part whenever the parameter-buffer pool fills, and
ends with its final render.

.. list-table::
   :header-rows: 1
   :widths: 18 82

   * - Phase
     - Ends when
   * - ``PHASE_IDLE``
     - a valid ``PASS_BEGIN`` has been accepted and has passed the pool, epoch
       and surface checks
   * - ``PHASE_BIN``
     - the pass-end header has been handed over and then any unit reports
       ``binning_done`` (to ``PHASE_FINAL``), or a flush has ended with
       ``flush_done`` (to ``PHASE_PARTIAL``)
   * - ``PHASE_PARTIAL``
     - any unit reports ``render_done`` (back to ``PHASE_BIN``)
   * - ``PHASE_FINAL``
     - any unit reports ``render_done`` (to ``PHASE_IDLE``), which comes only
       once every write of the final render has been answered, so an AXI
       error on any of those writes, the last one included, aborts the pass
       and no ``PASS_DONE`` is raised
   * - ``PHASE_DRAIN``
     - every unit reports ``idle`` and the command stream has reached the end of the pass

``render_start`` is asserted in the first cycle of ``PHASE_PARTIAL`` and of
``PHASE_FINAL``. ``render_partial`` is asserted for the whole of
``PHASE_PARTIAL``. ``pool_release`` is asserted for one cycle in the first
cycle of ``PHASE_BIN`` after a partial render, and when a pass returns to
``PHASE_IDLE`` from ``PHASE_FINAL`` or ``PHASE_DRAIN``. A ``PASS_BEGIN`` header
waits until the phase is ``PHASE_IDLE``, held with at most one word behind it
in the command port's skid register (:doc:`interface`), so the next pass
starts binning only after the final render of the previous one has ended,
however many partial renders that takes. State packets after a ``PASS_END``
are taken while the previous pass still renders.

The pool base and the pool size are sampled from their registers once, in
the cycle in which the front end parses the final word of a ``PASS_BEGIN``.
That is the cycle in which the command port accepts the word, or a later one
when words wait in the port's input buffer. The pool check, the surface check
and ``fsn_ctrl_t`` all use this one sample. The age limit is sampled when the
pass starts. All three are held in ``fsn_ctrl_t`` until the pass ends.

Partial renders
~~~~~~~~~~~~~~~

A unit that cannot reserve parameter-buffer space asserts ``overflow`` in
``PHASE_BIN``. The binner logs ``ERR_POOL_OVERFLOW``, or
``ERR_POOL_PRIMITIVE`` when one primitive alone fills the pool, with
``abort`` clear, so the pass goes on. The front end then asserts ``flush``
until a unit reports ``flush_done``, which the binner and the
parameter-buffer manager do once every binning write has been answered. The
phase then becomes ``PHASE_PARTIAL`` and a partial render runs in the
current epoch. It visits the tiles with work in that epoch, and write-out
spills each of them instead of writing the render targets. When the partial
render reports ``render_done``, ``pool_release`` is pulsed, ``epoch``
advances by one, and binning resumes where it stopped. Each partial render
counts one ``partial_render`` event (:doc:`registers`).

An overflow during a flush or a partial render has no effect. An abort in
any phase, during a flush included, drains as described under Errors and
releases the pool. The tile walk, the spill and the reload are specified in
:doc:`interface`.

Epochs
~~~~~~

Each pass takes the epoch after the last one used, and each partial render
moves the pass to the next one. ``first_epoch`` holds the pass's first epoch
and ``epoch`` the current one. Epoch 0 is never used, because a zeroed tile
header carries it, so the first pass after reset takes epoch 1. A pass that
would need epoch 65,536 is rejected at its ``PASS_BEGIN`` with
``ERR_RANGE``. A pass that overflows in epoch 65,535, so that its partial
render would need epoch 65,536 to resume, is aborted instead, and the
sequencer logs ``ERR_RANGE`` with ``abort`` set and the epoch in ``info``.
The epoch can be restarted at zero through the control register while the
block is idle, once the driver has zeroed every tile header array.

A pass is rejected at its start with ``ERR_POOL_TOO_SMALL`` when the pool has
fewer than 3 chunks, which is the space for one primitive block, one state
record and one list segment, each in a chunk of its own.

Surface check
~~~~~~~~~~~~~

Every ``PASS_BEGIN`` that would start a pass is checked for overlapping
surfaces before the pass starts, because a unit that waits for another unit's
access to the same bytes could otherwise hang the block. The check takes the
byte range of every surface that the pass can read or write, and it rejects
the pass when any two of these ranges share a byte or when any range runs past
the top of the 40-bit address space.

.. list-table:: Surface ranges
   :header-rows: 1
   :widths: 26 18 20 36

   * - Surface
     - Takes part
     - Start
     - Size in bytes
   * - render target *t*
     - when *t* is enabled
     - target base
     - ``(H - 1) * pitch + ceil(row / 16) * 16``
   * - signature array of target *t*
     - when *t* is enabled
     - signature array base
     - ``4 * tiles16``
   * - color spill surface of target *t*
     - when *t* is enabled
     - color spill surface base
     - ``4096 * bpp * tiles32``
   * - depth spill surface
     - always
     - depth spill surface base
     - ``16384 * tiles32``
   * - tile header array
     - always
     - tile header array base
     - ``16 * tiles16``
   * - pool
     - always
     - ``POOL_BASE``
     - ``4096 * POOL_CHUNKS``

``W`` and ``H`` are the width and height of the pass, ``bpp`` is the size of
a pixel in the target's format (2, 4 or 8 bytes), ``row`` is the bytes of
one row of the target (``W * bpp``, or ``4 * W * bpp`` in the per-sample
layout), ``tiles16 = ceil(W / 16) * ceil(H / 16)`` and
``tiles32 = ceil(W / 32) * ceil(H / 32)``. A render target ends with the 16-byte word
that holds the last byte of its last row, so another surface may start in the
padding after the last row but not in the padding of any other row. The
arrays that are indexed by tile are sized with tiles of 16 pixels and the
spill surfaces with tiles of 32 in both builds (:doc:`memory`), which covers
what either build touches, so both builds accept or reject a descriptor
alike. The pool registers are the values sampled with the final word of the
packet (see Pass sequence).

The range of a surface is the bytes from its start up to, but not including,
start plus size. The rules are:

- Every pair of ranges is compared, two ranges of one kind included. Two
  ranges overlap when each starts below the end of the other.
- Ranges that touch, where the end of one equals the start of the other, do
  not overlap.
- A range whose end is above 2\ :sup:`40` wraps and fails the check on its
  own. An end of exactly 2\ :sup:`40` is legal.
- A disabled target, its signature array and its color spill surface take no
  part, whatever their fields hold.
- Every start is 16-byte aligned, so the check compares 16-byte words. A
  signature array whose size is not a multiple of 16 bytes is taken to fill
  its last word, which changes no outcome.

A pass that fails the check is rejected at its start in the same way as one
with ``ERR_POOL_TOO_SMALL``. It is logged with ``ERR_OVERLAP`` from source 8,
with ``abort`` clear, the packet number of the ``PASS_BEGIN`` in
``info[31:0]`` and 19, the index of its final word, in ``info[39:32]``. The
pass does not start and takes no epoch, ``abort_o`` is not asserted, and a
discarded stretch begins with the next word (see Errors between passes). A
``PASS_BEGIN`` with an error in its words, ``ERR_POOL_TOO_SMALL`` and the
``ERR_RANGE`` of used-up epochs included, starts no pass and is not checked
for overlaps. A ``PASS_BEGIN`` that arrives inside an open pass logs
``ERR_PHASE`` against that pass (see Errors), and is then checked like any
other once the abort has drained, because that error is not one of its own.
Such a packet can therefore give two entries, ``ERR_PHASE`` with ``abort``
set and ``ERR_OVERLAP`` with ``abort`` clear.

The check is a pipeline that runs once the final word of the packet has been
parsed. While ``CONTROL.ENABLE`` stays set, it ends at most 32 cycles after
that word was accepted on the command port. Until it ends, the port takes at
most the two further words that its input buffer holds and then stalls, the
front end issues no draw or pass-end header, ``STATUS.BUSY`` reads 1 and
``STATUS.IDLE`` reads 0. A pass that passes the check enters ``PHASE_BIN`` as
the check ends, and the words after the packet are then taken as usual.

Errors
------

Each packet is checked at one word per clock. The first error of a packet is
logged. When a pass is open, that pass is aborted and the rest of it is
discarded up to its ``PASS_END`` or the next ``PASS_BEGIN``, whichever comes
first. Errors outside an open pass are described under Errors between passes.
Within a word the errors rank as follows, first reported first.
``ERR_OVERLAP`` is found only after the final word of its packet, so it comes
last.

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - Code
     - Case
   * - ``ERR_OPCODE``
     - unknown opcode
   * - ``ERR_LENGTH``
     - length field not the opcode's length (header), ``last`` before the final word, or ``last`` missing on it
   * - ``ERR_PHASE``
     - ``DRAW`` or ``PASS_END`` outside a pass, ``PASS_BEGIN`` inside a pass
   * - ``ERR_RESERVED``
     - a reserved bit set
   * - ``ERR_RANGE``
     - a field outside its legal values, or epochs used up
   * - ``ERR_COMBINATION``
     - a target enabled beyond the build's count, clear value bits beyond the format, unequal equations with an advanced one, or an advanced equation with more than one target enabled at a draw
   * - ``ERR_POOL_TOO_SMALL``
     - pool below 3 chunks at pass start
   * - ``ERR_OVERLAP``
     - surfaces of a ``PASS_BEGIN`` that overlap or wrap (see Surface check)

The log entry's source is 8 (:doc:`registers`). Its ``abort`` bit is set
when a pass was open at the error. The info field gives the packet's
position. Bits 31:0 hold the number of the packet in the stream, counted from
0 at reset over every header word, and bits 39:32 hold the index of the word
within the packet, saturated at 255. That index is 19, the final word where
both are found, for ``ERR_POOL_TOO_SMALL`` and for the ``ERR_RANGE`` of used-up
epochs, and 0 for the ``ERR_COMBINATION`` of an advanced equation at a
``DRAW``.

While a stretch is discarded, state packets are not applied and every
``DRAW`` packet is handed over with ``discard`` set and its own ``seq``, so
that primitive assembly drops its vertices (:doc:`geometry`). No further error
is logged until the stretch ends. A ``PASS_END`` ends the stretch with the
final word of its packet even if the packet is malformed, and a
``PASS_BEGIN`` header ends it and is then checked as a new pass. A
``PASS_BEGIN`` inside an open pass is logged as ``ERR_PHASE`` against that
pass, which is aborted, and the begin packet then starts the new pass once the
abort has drained. A malformed ``DRAW`` is handed over with ``discard`` set as
well. Since the current state is not changed while a stretch is discarded, a
driver should send the state again after an error.

A malformed ``PASS_END`` in an open pass (any error, including a missing
``last``, which is ``ERR_LENGTH``) still ends its pass, and that pass is
aborted. The stretch that its error starts ends with the final word of the
packet, which is the first word with ``last``, the header included. Framing
follows ``last`` alone, so when ``last`` is missing on the ``PASS_END``
header, every word up to the next ``last`` belongs to the packet, and a
``PASS_BEGIN`` swallowed this way starts no pass. The first ``DRAW`` of the
swallowed pass is then a ``DRAW`` outside a pass, which starts a stretch as
described below. The swallowed pass's own ``PASS_END`` ends that stretch
without a log entry, and the pass after it is checked and rendered as usual.

An error in an open pass, including a ``PASS_BEGIN`` that finds the previous
pass still open, aborts that pass. ``ctrl_o.abort`` is then asserted, with the
phase ``PHASE_DRAIN``, and held until every unit reports ``idle`` and no draw
header waits at the front end's output. Errors that other units log with
``abort`` set and a soft abort from the control register abort a pass in the
same way while it bins or renders, and the rest of the pass is discarded if it
is still open. They have no effect while the phase is idle.

``abort_o`` is asserted exactly while ``ctrl_o.abort`` is asserted. On seeing
it, the command processor and the vertex source must drop the rest of the
aborted pass and resume with the next ``PASS_BEGIN``. The command processor
first finishes a packet that it is inside up to its word with ``last``, and
then drops whole packets (see :doc:`interface`, section Interrupt and abort). The abort ends when the
units have drained, whether or not the rest of the pass was sent, so the block
reaches idle without waiting for the sources. The block still discards
whatever it is given up to the pass's ``PASS_END`` or the next
``PASS_BEGIN``, and counts as idle while it waits there.

Errors between passes
~~~~~~~~~~~~~~~~~~~~~

A pass is complete on the command port once its ``PASS_END`` has been
accepted without error. From then on it bins and renders in full, whatever the
command port receives. No error of the command stream aborts it, and only
errors that other units log with ``abort`` set and a soft abort still can.

An error in a packet whose header arrives while no pass is open is logged
once, with ``abort`` clear, and starts a discarded stretch that aborts no
pass. Such errors are a ``DRAW`` or ``PASS_END`` outside a pass
(``ERR_PHASE``), an unknown opcode, a malformed state packet, and a
``PASS_BEGIN`` that is malformed or rejected at its start
(``ERR_POOL_TOO_SMALL`` or ``ERR_OVERLAP``). The stretch does not assert ``abort_o``, so neither
source is told to drop anything. The block discards what belongs to the
stretch: the command words up to its end, and at the vertex port the vertices
of every ``DRAW`` packet in it, which primitive assembly tells apart by
``seq``. The sources may send these vertices or leave them out. The stretch
ends as any other, at the next ``PASS_BEGIN`` header or with the final word
of a ``PASS_END``, and the words after it are checked as usual.

A stray ``DRAW`` is a ``DRAW`` packet whose header arrives while no pass is
open and no stretch is discarded, most often after the ``PASS_END`` of the
pass before it. The table gives its outcome.

.. list-table:: Outcome of a stray ``DRAW``
   :header-rows: 1
   :widths: 30 70

   * - Item
     - Outcome
   * - Log
     - One entry from source 8, with ``abort`` clear, the packet number in
       ``info[31:0]`` and ``info[39:32]`` zero. The code is ``ERR_PHASE``, or
       ``ERR_LENGTH`` when the header's length field is not 2 or ``last`` is
       asserted on the header, since that error ranks first.
   * - Header to primitive assembly
     - Handed over in stream order with ``discard`` set and the packet's
       ``seq`` and ``draw_id``. No state slot is taken, and the other fields
       are not used.
   * - Vertices whose ``seq`` is the stray's
     - Taken and dropped without a log entry, whenever they arrive, until
       primitive assembly has taken a vertex of a later draw
       (:doc:`geometry`)
   * - ``abort_o``
     - Not asserted
   * - The pass before it
     - Bins and renders in full, with the log entries and images that it has
       without the stray
   * - Command words after it
     - Discarded, with no further log entry, up to the next ``PASS_BEGIN``
       header or the final word of a ``PASS_END``
   * - The next pass
     - Checked and rendered as usual

The vertex matching that this relies on holds when ``DRAW`` packets are
numbered as the Draw section requires, the stray included. A ``DRAW`` packet
swallowed into another packet is no draw and is handed over to nobody. A
vertex sent for it is dropped only when its ``seq`` is at or behind the
discard mark of primitive assembly, and otherwise it is a left-over vertex
that makes the draw meeting it malformed (:doc:`geometry`).
