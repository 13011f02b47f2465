Common library
==============

The common library holds the queues, arbiters, reset synchronizer, RAM wrappers and binary32
arithmetic that the units of Fussen-TBR share. Every module takes plain parameters or type
parameters and does not import ``fsn_pkg``. The float units import ``fsn_fp_pkg``, which holds
their rounding helpers, and the RAM wrappers import ``fsn_ram_pkg``, which holds the macro
tables and the choice of macro. ``rtl/common/common.f`` lists the sources in compilation order, and
``rtl/macro/macro_sim.f`` lists the simulation models of the PDK memory macros, which synthesis
takes from the macro libraries instead.

All modules use ``clk_i`` and the active-low asynchronous reset ``rst_ni``. Only control state is
reset. Concurrent assertions at the end of each module check the handshakes and invariants.

Streams
-------

.. list-table::
   :header-rows: 1

   * - Module
     - Parameters
     - Behaviour
   * - ``fsn_fifo``
     - ``data_t``, ``DEPTH`` (1 or more)
     - The head entry is held in its own register, so ``out_data_o`` comes straight from a
       flop. ``in_ready_o`` is low exactly when the FIFO is full, also in a cycle that pops,
       so a depth of 1 passes one item every two cycles and a depth of 2 or more passes one
       per cycle. ``count_o`` counts the items held, the head included.
   * - ``fsn_skid``
     - ``data_t``
     - Two-entry register slice. It passes one item per cycle, and ``in_ready_o`` is a flop
       output, so no combinational path runs from ``out_ready_i`` to ``in_ready_o``.
   * - ``fsn_rr_arb``
     - ``N``
     - Round-robin arbiter with a one-hot ``gnt_o`` that is a combinational function of
       ``req_i``. A grant is taken when ``ready_i`` is high. If ``hold_i`` is high when a grant
       is taken, the same requester keeps the grant in the following cycles until a grant is
       taken with ``hold_i`` low, so a multi-beat transfer is never interleaved. The requester
       must keep its request up while it holds the grant. After a grant is taken with
       ``hold_i`` low, the search starts at the next requester above the winner.
   * - ``fsn_rst_sync``
     - ``STAGES`` (2 or more)
     - ``rst_no`` is asserted at once when ``rst_ni`` is asserted and released on the
       ``STAGES``-th rising clock edge after ``rst_ni`` is released.

A full FIFO keeps ``in_ready_o`` low in a cycle that pops, to avoid a combinational path from
``out_ready_i`` to ``in_ready_o``. The entries behind the head form a ring of ``DEPTH - 1``
words. A ring of up to ``FLOP_LIMIT`` bits is made of flops, and a larger one is placed in
``fsn_ram_1r1w``, which maps it to the PDK macros. While the ring holds an entry, the RAM is
read in every cycle at the entry that will be next to the head after the clock edge. An entry
written into that place is also held in a bypass register for one cycle, because the RAM
returns it one cycle too late.
Both kinds of ring give the same handshake, count and rate.

RAM wrappers
------------

``fsn_ram_1rw`` has one port for a read or a write per cycle, and ``fsn_ram_1r1w`` has a read
port and a write port that both work in every cycle. Both take ``WIDTH``, ``DEPTH`` and
``LANES``. ``WIDTH`` must be a multiple of ``LANES``, and each bit of the write mask enables one
lane of ``WIDTH / LANES`` bits. ``LANES = 1`` gives no mask and ``LANES = WIDTH`` gives a bit
mask.

.. list-table:: ``fsn_ram_1rw`` ports
   :header-rows: 1

   * - Port
     - Width
     - Meaning
   * - ``req_i``
     - 1
     - access in this cycle
   * - ``we_i``
     - 1
     - the access is a write, else a read
   * - ``addr_i``
     - clog2(``DEPTH``)
     - word address, below ``DEPTH``
   * - ``wdata_i``
     - ``WIDTH``
     - write data
   * - ``wmask_i``
     - ``LANES``
     - lanes written
   * - ``rdata_o``
     - ``WIDTH``
     - read data, in the cycle after the read

.. list-table:: ``fsn_ram_1r1w`` ports
   :header-rows: 1

   * - Port
     - Width
     - Meaning
   * - ``we_i``, ``waddr_i``, ``wdata_i``, ``wmask_i``
     - 1, clog2(``DEPTH``), ``WIDTH``, ``LANES``
     - write port
   * - ``re_i``, ``raddr_i``
     - 1, clog2(``DEPTH``)
     - read port
   * - ``rdata_o``
     - ``WIDTH``
     - read data, in the cycle after the read

The read latency is one cycle, and ``rdata_o`` is valid only in the cycle after a read. It must
not be taken to hold its value after that, because the macros do not keep it. On
``fsn_ram_1r1w`` a read of the word that is written in the same cycle returns the old word.
Callers that need the new word forward it themselves. Neither wrapper resets its contents.

An array of at most 4,096 bits (``FLOP_LIMIT``) is kept in flops. A larger one is tiled onto
the ASAP7 macros. The wrapper of a one-port RAM uses the ``fakeram7_*`` and ``fakeram_*``
macros, and the wrapper of a 1R1W RAM uses ``fakeregfile_32x46`` and ``fakeregfile_64x64``.
``fakeregfile_128x64`` is not offered, because most of its pins lie closer to its own M4 power
straps than wide M4 may, and the detailed route leaves violations at them (:doc:`layout`). A
1R1W RAM deeper than 64 words is therefore built from banks of one of the two smaller macros.
Both wrappers take their choice from ``fsn_ram_pkg``, whose tables give the depth, width and
area of every macro of each kind (``RAM_1RW``, ``RAM_1R1W``). For each macro size,
``best_macro`` counts the depth banks and width slices that cover the array and picks the size
with the least total area, taking each macro's outline grown by its 2 um placement halo. Of
sizes with equal area the first in the table is taken. The case items that instantiate the
macros in each wrapper follow the order of its table. Slices of the last column are padded, and
the read data of the banks is selected by the bank number registered at the read. The one-port
macros have no write mask, so each lane of a masked ``fsn_ram_1rw`` has its own columns of
macros, written only when its mask bit is set. A bit mask on a large one-port RAM is therefore
costly in macros. The register-file macros take a bit mask, to which the lane mask is expanded.

The simulation models in ``rtl/macro`` carry the exact pin names of the macros. The register
file models write the data bits whose mask bit is set, and all models drive unknown read data
after a cycle without a read.

Floating point
--------------

The float units work on IEEE 754 binary32 with round to nearest even. Subnormal inputs and
results are exact, with no flush to zero. A NaN input gives the canonical quiet NaN
``32'h7fc00000`` (``16'h7e00`` in binary16). No exception flags are produced. Each unit is fully
pipelined and takes one input per cycle. ``valid_i`` travels down a valid pipeline to
``valid_o``, and the fixed latency is the localparam ``Latency`` of the module.

.. list-table::
   :header-rows: 1

   * - Module
     - Operation
     - Latency (cycles)
   * - ``fsn_f32_recip``
     - correctly rounded 1/x
     - 16
   * - ``fsn_f32_sqrt``
     - correctly rounded square root
     - 27
   * - ``fsn_f32_add``
     - a + b, or a - b with ``sub_i``
     - 6
   * - ``fsn_f32_mul``
     - a * b
     - 5
   * - ``fsn_i2f``
     - signed ``WIDTH``-bit integer times 2^``SCALE`` to binary32
     - 5
   * - ``fsn_f32_to_fixed``
     - binary32 to signed fixed point
     - 4
   * - ``fsn_f16_to_f32``
     - binary16 to binary32, exact
     - 1
   * - ``fsn_f32_to_f16``
     - binary32 to binary16
     - 2

The reciprocal divides 1 by the normalized significand with a radix-4 digit recurrence, one
digit per stage, and takes the sticky bit from the final remainder, so the result is correctly
rounded for every input. Zero gives an infinity and an infinity gives a zero, each of the input
sign. Inputs above 2^126 have reciprocals below the smallest normal number, which are rounded as
subnormals, and inputs of 2^-128 and below give infinity. The reciprocal of a significand other than 1.0 is never exact and never halfway
between two binary32 numbers, so it has no tie case.

The square root takes one result bit per stage with a restoring recurrence over the significand,
which is doubled first when the exponent is odd, and takes the sticky bit from the final
remainder. -0 gives -0, +infinity gives +infinity, and every other negative input gives the
canonical NaN. The result of a subnormal input is normal.

An exact zero sum of ``fsn_f32_add`` is +0, except when both operands are -0 after ``sub_i``
has inverted the sign of b. ``inf - inf`` and ``0 * inf`` give the canonical NaN.

``fsn_i2f`` takes ``WIDTH`` from 2 to 64 and a signed ``SCALE``. A negative ``SCALE`` turns the
input into a fixed-point value with ``-SCALE`` fraction bits (``SCALE = -8`` for 16.8), and the
result is rounded once, to a subnormal or to infinity where needed.

``fsn_f32_to_fixed`` gives ``INT_BITS + FRAC_BITS`` bits of two's complement with ``FRAC_BITS``
fraction bits (16 and 8 for the 16.8 snap), from 2 to 64 bits in all. The value is rounded to
nearest even at the last fraction bit. When the rounded value does not fit, or the input is an
infinity, ``range_o`` is set and the output saturates to the most positive or most negative
value. A NaN sets ``nan_o`` and gives 0. At most one of the two flags is set.

``fsn_f32_to_f16`` rounds to nearest even, gives an infinity on overflow and produces binary16
subnormals. Binary32 inputs below half the smallest binary16 subnormal give a signed zero.

Verification
------------

The testbenches are in ``dv/unit/common`` and are registered in its ``test.mk``. Expected float
results come from SoftFloat through softfloatpy. ``dv/scripts/gen_float_vectors.py`` writes the
vector files into the test folder before the run and stops with an error if any rounding class
of a unit has no vector.

.. list-table::
   :header-rows: 1

   * - Test
     - Checks
   * - ``common_fifo``
     - FIFOs of depth 1, 2, 3, 4, 5 and 8, one of 33 x 128 bits at the flop limit, three
       with RAM rings (34 x 128, 100 x 64 and 2 x 4,104 bits) and the skid buffer against a
       scoreboard, with random valid and ready, fill and drain, a full FIFO under
       backpressure, a reset under traffic and the rate at full load. Every FIFO must see a
       push while empty, a push and a pop together at one and at two entries, and a pop while
       full.
   * - ``common_arb``
     - arbiters of 5, 4 and 1 requesters against a reference of the grant order, with
       multi-beat holds, stalls and a reset under traffic
   * - ``common_rst_sync``
     - immediate assertion and release after 2, 3 and 5 edges
   * - ``common_ram``
     - three flop arrays and seven macro-tiled arrays of both wrappers against an array model,
       with random lane masks and reads of the word being written
   * - ``common_f32_recip``
     - the reciprocal against about 20,000 vectors over every input class
   * - ``common_f32_recip_full``
     - the reciprocal for every fraction at biased exponents 0 (every subnormal), 127, 253 and
       254, against integer division in the testbench
   * - ``common_f32_sqrt``
     - the square root against about 20,000 vectors from ``dv/scripts/gen_sqrt_vectors.py``,
       with exact and inexact results, subnormal, zero, negative, infinite and NaN inputs, and
       a reset in mid-traffic
   * - ``common_f32_add``, ``common_f32_mul``
     - about 22,000 vectors each with exact, tied (even and odd), inexact, subnormal, zero,
       overflow, infinity and NaN results
   * - ``common_i2f``
     - five ``WIDTH`` and ``SCALE`` pairs, including subnormal and overflowing results
   * - ``common_f32_to_fixed``
     - 16.8, 8.4 and 48.16, including ties, range limits and NaN
   * - ``common_f16``
     - every binary16 input widened, and about 20,000 binary32 inputs narrowed

Each float test also checks that every result appears exactly ``Latency`` cycles after its
input.
