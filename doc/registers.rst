Registers
=========

The registers sit on the APB4 slave port, which has a 12-bit address and 32-bit
data. Every register is one word at a word-aligned offset, and address bits 1:0
are ignored. The port answers in the access phase without wait states, except
that ``PREADY`` stays low in reset and in the first two cycles after it, and an
access begun then waits in its access phase. An access whose setup phase falls
in the last cycle of reset completes with two wait states, and one whose setup
phase falls in the first cycle after it with one. Writes honour ``PSTRB`` byte
by byte, and ``PPROT`` is ignored.

``PSLVERR`` is asserted on a read or write of an offset that the map below does
not list, and on a write to a read-only register. Such a write has no effect.
Apart from ``PSLVERR``, the only error report of the block is the interrupt.

Register map
------------

.. list-table::
   :header-rows: 1
   :widths: 10 20 8 14 48

   * - Offset
     - Name
     - Access
     - Reset
     - Contents
   * - 0x000
     - ``ID``
     - RO
     - 0x46534E01
     - Fixed identification value
   * - 0x004
     - ``BUILD``
     - RO
     - build
     - Build parameters (see below)
   * - 0x010
     - ``CONTROL``
     - RW
     - 0x00000001
     - Enable and one-shot commands
   * - 0x014
     - ``STATUS``
     - RO
     - 0x00000000, then 0x00000001
     - Pass and port state; ``IDLE`` rises once the units have initialized
   * - 0x018
     - ``IRQ_STATUS``
     - W1C
     - 0
     - Interrupt causes
   * - 0x01C
     - ``IRQ_ENABLE``
     - RW
     - 0
     - Interrupt enables, same bits as ``IRQ_STATUS``
   * - 0x020
     - ``POOL_BASE_LO``
     - RW
     - 0
     - Pool base address bits 31:12 in bits 31:12, with bits 11:0 reading 0
   * - 0x024
     - ``POOL_BASE_HI``
     - RW
     - 0
     - Pool base address bits 39:32 in bits 7:0
   * - 0x028
     - ``POOL_CHUNKS``
     - RW
     - 0
     - Pool size in 4 KB chunks, bits 27:0
   * - 0x02C
     - ``AGE_LIMIT``
     - RW
     - 1024
     - Age limit of a shader tag in cycles, bits 15:0
   * - 0x030
     - ``LAST_EPOCH``
     - RO
     - 0
     - Epoch of the most recent pass, bits 15:0
   * - 0x034
     - ``VERTEX_LIMIT``
     - RW
     - 4096
     - Cycles that an open draw may wait for a vertex, bits 15:0, 0 for no limit
   * - 0x040
     - ``LOG_HEAD``
     - RW
     - 0x00010000
     - Oldest error log entry and the log flags
   * - 0x044
     - ``LOG_INFO_LO``
     - RO
     - 0
     - Info bits 31:0 of the oldest entry
   * - 0x048
     - ``LOG_INFO_HI``
     - RO, read pops
     - 0
     - Info bits 39:32 of the oldest entry in bits 7:0
   * - 0x100 to 0x140
     - ``EVENT_0`` to ``EVENT_16``
     - RO
     - 0
     - Event counters (see Counters)
   * - 0x200
     - ``READ_BYTES_LO``
     - RO
     - 0
     - External bytes read, bits 31:0
   * - 0x204
     - ``READ_BYTES_HI``
     - RO
     - 0
     - External bytes read, bits 47:32
   * - 0x208
     - ``WRITE_BYTES_LO``
     - RO
     - 0
     - External bytes written, bits 31:0
   * - 0x20C
     - ``WRITE_BYTES_HI``
     - RO
     - 0
     - External bytes written, bits 47:32
   * - 0x210
     - ``ACCESS_TIME_LO``
     - RO
     - 0
     - Estimated DRAM access time, bits 31:0
   * - 0x214
     - ``ACCESS_TIME_HI``
     - RO
     - 0
     - Estimated DRAM access time, bits 47:32
   * - 0x218
     - ``READ_BURSTS``
     - RO
     - 0
     - Read bursts issued
   * - 0x21C
     - ``WRITE_BURSTS``
     - RO
     - 0
     - Write bursts issued
   * - 0x240
     - ``DRAM_T_RP``
     - RW
     - 15000
     - Precharge time, bits 15:0
   * - 0x244
     - ``DRAM_T_RCD``
     - RW
     - 15000
     - Row to column delay, bits 15:0
   * - 0x248
     - ``DRAM_T_AC``
     - RW
     - 5000
     - Access time from the clock edge, bits 15:0
   * - 0x24C
     - ``DRAM_T_CK``
     - RW
     - 5000
     - DRAM clock period, bits 15:0
   * - 0x250
     - ``DRAM_WIDTH``
     - RW
     - 2
     - Log2 of the DRAM data width in bytes, bits 1:0

Bits that the tables do not name read as zero and ignore writes.

Identification and control
--------------------------

.. list-table:: ``BUILD``
   :header-rows: 1
   :widths: 15 85

   * - Bits
     - Field
   * - 3:0
     - Quads per clock (4 or 1)
   * - 7:4
     - Render targets (4 or 2)
   * - 15:8
     - Tile size in pixels (32 or 16)
   * - 31:16
     - Shader tags (256 or 64)

.. list-table:: ``CONTROL``
   :header-rows: 1
   :widths: 10 20 70

   * - Bit
     - Field
     - Function
   * - 0
     - ``ENABLE``
     - While clear, the command port takes at most two words into its input buffer and then stalls
   * - 1
     - ``SOFT_ABORT``
     - Writing 1 aborts the running pass as an aborting error would, without a log entry. Reads 0.
   * - 2
     - ``COUNTER_CLEAR``
     - Writing 1 clears every event counter and the DRAM accounting registers. Reads 0.
   * - 3
     - ``EPOCH_RESTART``
     - Writing 1 sets ``LAST_EPOCH`` to 0 while the phase is idle, and is ignored otherwise. Reads 0.

A write of 0 to ``ENABLE`` together with a one-shot bit disables the port too, so
software keeps bit 0 set when it writes a one-shot bit.

.. list-table:: ``STATUS``
   :header-rows: 1
   :widths: 10 20 70

   * - Bits
     - Field
     - Meaning
   * - 0
     - ``IDLE``
     - Phase idle, every unit idle, the command stream between passes, no surface check running and no word waiting at the port. After a reset it reads 0 for up to 132 cycles while the binner fills its free list of 128 segment lines, one a cycle
   * - 3:1
     - ``PHASE``
     - ``fsn_phase_e`` of the pass sequence
   * - 4
     - ``BUSY``
     - A pass is running or open on the command port, the surfaces of a ``PASS_BEGIN`` are being checked, or a stretch is being discarded
   * - 5
     - ``ERROR_PENDING``
     - The error log is not empty
   * - 6
     - ``ABORT``
     - An abort is draining
   * - 7
     - ``LOG_OVERFLOW``
     - Copy of the log overflow flag
   * - 8
     - ``IN_PASS``
     - The command stream is inside a pass
   * - 9
     - ``DISCARD``
     - The command stream is discarding the rest of a pass
   * - 23:16
     - ``SLOTS_USED``
     - One bit for each state slot that is held by draws in flight or by the most recent draw

Interrupt
---------

``irq_o`` is asserted while any bit of ``IRQ_STATUS`` is set with its bit of
``IRQ_ENABLE``. It is a register, so it changes at the rising edge after the
one at which ``IRQ_STATUS`` or ``IRQ_ENABLE`` changes, and a write changes
those at the edge that ends its access phase. A status bit is set by its event and cleared by writing 1 to it. An event in the
same cycle as the clearing write wins.

.. list-table:: ``IRQ_STATUS`` and ``IRQ_ENABLE``
   :header-rows: 1
   :widths: 10 20 70

   * - Bit
     - Name
     - Set when
   * - 0
     - ``ERROR``
     - any source reports an error, whether or not it reaches the log
   * - 1
     - ``PASS_DONE``
     - a pass ends its final render
   * - 2
     - ``ABORT_DONE``
     - an abort has drained
   * - 3
     - ``LOG_OVERFLOW``
     - an error is dropped, as the log overflow flag is set

Error log
---------

The log is a FIFO of 16 entries with ten sources. Every error enters the log
in the cycle after the one in which its source reports it, and all sources may
report in the same cycle. The errors of one cycle enter in the order of their source numbers.
An error is dropped, and the overflow flag is set, only when the log has no
free entry for it. An entry that software removes in the same cycle counts as
free. An aborting error starts its abort directly, so a dropped entry never
loses an abort.

.. list-table:: Sources
   :header-rows: 1
   :widths: 15 85

   * - Source
     - Unit
   * - 0 to 7
     - primitive assembly, clipper, binner, parameter-buffer manager, tile scheduler, quad ordering, write-out, AXI master
       (the binner logs both pool errors, ``ERR_POOL_OVERFLOW`` and ``ERR_POOL_PRIMITIVE``, with the
       info that the parameter buffer specification gives, section Overflow and partial renders)
   * - 8
     - command stream, including the surface check of ``PASS_BEGIN``, which
       logs ``ERR_OVERLAP`` (0x08) with the packet's position as info (see the
       command stream specification, sections Errors and Surface check)
   * - 9
     - pass sequence (``ERR_RANGE`` of a partial render that would need epoch 65,536, with the
       epoch as info)

.. list-table:: ``LOG_HEAD``
   :header-rows: 1
   :widths: 10 20 70

   * - Bits
     - Field
     - Meaning
   * - 7:0
     - ``CODE``
     - ``fsn_err_code_e`` of the oldest entry, ``ERR_NONE`` when empty
   * - 11:8
     - ``SOURCE``
     - Source of the oldest entry
   * - 12
     - ``ABORT``
     - The oldest entry aborted its pass
   * - 16
     - ``EMPTY``
     - The log is empty
   * - 17
     - ``OVERFLOW``
     - An error was dropped since this bit was last cleared. Write 1 to clear.
   * - 28:24
     - ``COUNT``
     - Number of entries

Software reads ``LOG_HEAD``, then ``LOG_INFO_LO``, then ``LOG_INFO_HI``. The
read of ``LOG_INFO_HI`` removes the entry. It removes nothing when the log was
empty at the start of the transfer. Every field reads zero while the log is
empty.

Counters
--------

Each event counter is 32 bits wide, adds the count of its ``fsn_events_t`` field
every clock and wraps. The counters can only be read, and ``COUNTER_CLEAR``
resets them all at once. The inputs are registered and the read data is taken
at the setup phase, so a read trails the events by a fixed lag. A read returns
every event counted at a rising edge that comes at least the lag in clocks
before the edge that samples its setup phase. Where the table names a
handshake or a release, the event is counted at the edge that completes it.

.. list-table::
   :header-rows: 1
   :widths: 10 24 54 12

   * - Offset
     - Field
     - Counts
     - Lag
   * - 0x100
     - ``quads_retired``
     - quads retired, at their handshake into the color back end
     - 4
   * - 0x104
     - ``quads_dispatched``
     - quads dispatched to the shader, at the handshakes of the dispatch port
     - 4
   * - 0x108
     - ``quads_early_killed``
     - quads removed by the early depth test, when quad ordering drops a quad
       whose lane took the depth unit's early result with no passing sample
       (see below)
     - 4
   * - 0x10C
     - ``quads_rasterized``
     - quads with at least one covered sample that the rasterizer emits, not
       counting those rejected by hierarchical Z, at the rasterizer's beats to
       quad ordering
     - 4
   * - 0x110
     - ``tile_skipped``
     - render targets of a tile left unwritten because their signature matched,
       one count for each target, when write-out releases the tile buffer
     - 1
   * - 0x114
     - ``tile_written``
     - tiles of a final render with at least one render target written, when
       write-out releases the tile buffer after the tile's last write data beat
     - 3
   * - 0x118
     - ``tile_rendered``
     - tiles rendered, at the handshake of the tile end into the color back end,
       which follows the tile's last retirement
     - 4
   * - 0x11C
     - ``bin_entry``
     - list entries written by the binner, one for each tile that a triangle
       is listed in
     - 2
   * - 0x120
     - ``tri_binned``
     - triangles that enter the binner's tile walk
     - 2
   * - 0x124
     - ``tri_culled_degenerate``
     - triangles culled for zero area
     - 2
   * - 0x128
     - ``tri_culled_facing``
     - triangles culled by facing
     - 2
   * - 0x12C
     - ``tri_culled_frustum``
     - triangles rejected by the frustum test
     - 2
   * - 0x130
     - ``tri_culled_nonfinite``
     - triangles culled for a NaN or infinite component
     - 2
   * - 0x134
     - ``tri_needs_clip``
     - triangles sent to the clipper
     - 2
   * - 0x138
     - ``tri_assembled``
     - triangles assembled, at the vertex port handshake of the vertex that
       completes the triangle
     - 6
   * - 0x13C
     - ``partial_render``
     - partial renders
     - 2
   * - 0x140
     - ``hiz_reject``
     - quads rejected by hierarchical Z
     - 3

A lag without a named handshake or release counts from the event inside its
unit, which no port shows.

``quads_early_killed`` is counted when quad ordering drops the quad, not when
the depth unit answers. Quad ordering drops early-killed quads in lane order
behind quads that wait for the hold queue, so the count can trail the depth
unit's early result by a varying number of clocks. Several lanes can drop a
quad in the same clock, and each drop counts once.

DRAM accounting
---------------

The byte, burst and access-time registers are fed by ``mem_stats_i`` of the AXI
master and count what :doc:`memory` (section External traffic and access time)
specifies: read bytes, write bytes, read bursts, write bursts and the sum of
``t_burst`` over every read and write burst. The byte and access-time registers
are 48 bits wide. Reading a ``_LO`` word copies the upper bits of the same
register into a holding register, and the matching ``_HI`` word returns that
copy, so a ``_LO`` then ``_HI`` pair reads one consistent value. Each register
counts at the AXI handshakes that :doc:`memory` names, with the lag rule of the
event counters. The lag is four clocks for the byte registers, six for the
access time and two for the burst registers. The registers
count until ``COUNTER_CLEAR`` resets them, so software clears them at the start
of the frame or pass that it measures.

``DRAM_T_RP``, ``DRAM_T_RCD``, ``DRAM_T_AC`` and ``DRAM_T_CK`` are ``t_RP``,
``t_RCD``, ``t_AC`` and ``t_CK`` of the model, in one time unit of the driver's
choice, and ``DRAM_WIDTH`` gives ``dram_bytes`` as 2 to the power of its value
(0 to 3 give 1, 2, 4 and 8 bytes). The access time is kept in the same unit.
Each burst is charged with the constants in force a clock after its address was
accepted.

The reset values are in picoseconds and describe a mobile DDR part at 200 MHz
with a 32-bit data bus. They are placeholders, and software programs the values
of the part in use.

Writes while a pass runs
------------------------

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Register
     - Effect of a write while a pass runs
   * - ``POOL_BASE_LO``, ``POOL_BASE_HI``, ``POOL_CHUNKS``
     - sampled once, when the front end parses the final word of a
       ``PASS_BEGIN``, for the pool check, the surface check and the pass, so
       a write takes effect at the next pass
   * - ``AGE_LIMIT``
     - sampled when a pass starts, so a write takes effect at the next pass
   * - ``CONTROL.ENABLE``
     - immediate, and the pass waits at the command port
   * - ``CONTROL.SOFT_ABORT``
     - immediate, and ignored while the phase is idle
   * - ``CONTROL.COUNTER_CLEAR``
     - immediate
   * - ``CONTROL.EPOCH_RESTART``
     - ignored unless the phase is idle
   * - ``IRQ_STATUS``, ``IRQ_ENABLE``, ``LOG_HEAD``, ``VERTEX_LIMIT``
     - immediate
   * - ``DRAM_T_*``, ``DRAM_WIDTH``
     - immediate, from the next clock's accounting on
