Test plan
=========

The block is verified against one transaction-level reference model written from this
specification. Unit tests cover the units whose function is hard to reach from the ports:
the common library, the front end, the geometry path, the binner and parameter-buffer manager,
the tile scheduler, setup and the rasterizer, quad ordering with depth, the perspective divide,
the color write with write-out, and the AXI master. The top-level tests run both builds with
models of the command processor, the vertex source, the shader cluster (latency 50 to 300
cycles, any return order) and DRAM (latency 100 to 400 cycles). Every test is self-checking,
runs on a fixed seed, and ends with a ``PASS`` line or a failure.

Top-level tests
---------------

Each name below runs as ``tb_<name>_large`` and ``tb_<name>_small``.

.. list-table::
   :header-rows: 1
   :widths: 18 82

   * - Test
     - Stimulus and check
   * - ``regs``
     - Register reset values, identification, access rules, and an access in the first cycle
       after reset
   * - ``smoke``, ``list``, ``strip``, ``fan``
     - Passes of each topology with restart and provoking vertex, images compared per sample
       with the model, dispatched coverage and barycentrics checked
   * - ``edges``
     - Shared-edge meshes and a fan whose shared edges cross sample points, no sample covered
       twice or missed
   * - ``depth``, ``stencil``, ``wmask``
     - Every depth compare function, two-sided stencil and write masks
   * - ``sizes``
     - Targets of 1x1, non-power-of-two and large sizes
   * - ``formats``, ``load``
     - The other color formats and the load operation
   * - ``malformed``, ``fuzz``, ``stretch``
     - Malformed packets of every kind, seeded corruption, and discarded stretches, with the
       error log and the abort protocol
   * - ``pool``
     - A pool below the minimum, rejected at the start of its pass
   * - ``reset``, ``backpressure``
     - Reset in mid-traffic, and stalls on every port
   * - ``axi_read_error``, ``axi_write_error``
     - Injected SLVERR and DECERR, the log and idle within 10,000 cycles of the last response
   * - ``lost``, ``bogus``
     - A lost quad caught by the watchdog, and returns with unknown, repeated, wrong-generation
       and wrong-lane tags
   * - ``signature``
     - The smoke scene with the tile signatures checked

``make regress`` adds ``tb_random_*`` on 10 seeds and ``tb_fuzz_long_*`` on 25 seeds.

Color and write-out unit test
-----------------------------

``color_large`` and ``color_small`` connect the color back end, the depth unit and write-out
to a memory model with random stalls, late write responses and in-order read data, and check
every byte of memory after each render against a per-sample model.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Case
     - Stimulus and check
   * - write
     - Retired quads with random coverage and write masks, written resolved and per sample,
       clipped at the target's edges, with and without backpressure
   * - spill
     - Every enabled target and depth of every tile spilled, the header's spilled flag set with
       the other header bytes unchanged, and each buffer released before ``render_done``
   * - reload
     - Tiles reloaded from a spill that carries new depth, rendered again and spilled again,
       then reloaded and written to the targets, for D24S8 and D32F
   * - load
     - Resolved and per-sample targets loaded, clipped at the edges, with targets that clear
       beside targets that load
   * - errors
     - A write response error during a spill and a read error during a reload, with two reads
       in flight and stalls on every port, and the render still complete
   * - formats
     - RGB10A2 and RGB565 beside RGBA8, with random dither, through write, spill, reload and
       load
   * - reset
     - A reload offered in the first cycle after reset, and a reset in the middle of a load and
       of a spill, followed by exact passes

Planned tests
-------------

These tests belong to features that are not built yet. Each is named by the case it must show.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Test
     - Case
   * - ``qord_hiz_tighten``
     - A late tightening of a block's hierarchical Z bound, computed before a newer loosening, is
       dropped, and a later visible draw is not rejected (:doc:`quad_ordering`)
   * - ``tb_signature_abort``
     - A pass aborted during write-out, followed by passes with and without ``write_all``, never
       skips a tile whose memory differs from its stored signature
   * - ``geom_clip_reversed``
     - A near-clipped polygon whose fan would reverse a sub-triangle after snapping is split
       along other diagonals, and the shared edge with its neighbour covers each sample once
       (:doc:`geometry`)
   * - ``tb_partial``
     - Partial renders, spilled flags carried across epochs, and the same stream on both builds
       with pools from the minimum upwards giving bit-identical images
   * - ``tb_rate``
     - The opaque quad-rate workload at shader latency 50 to 300 and memory latency 100 to 400
