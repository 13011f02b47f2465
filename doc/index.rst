Fussen-TBR
==========

Fussen-TBR is the tile binner and ordered raster back end of a mobile GPU. It
bins the triangles of a render pass into per-tile lists in memory, then
rasterizes each tile at 4x MSAA into on-chip buffers, retires shaded quads in
submission order whatever order the shader returns them in, and writes each
finished tile once.

.. toctree::
   :maxdepth: 2

   interface
   commands
   registers
   geometry
   parameter_buffer
   quad_ordering
   numerics
   memory
   performance
   library
   formal
   synthesis
   layout
   signoff
   test_plan
   design_review
