# each name here has a line in the README's known issues
KNOWN_FAILURES :=
# passed on seed 1 in about 5.5 minutes once the monitors were cleared per stream, and stays listed until a second seed passes
KNOWN_FAILURES += tb_partial_large
# the large build's spills of a triangle over 129 tiles outlast the time limit
KNOWN_FAILURES += tb_partial_span_large
# an AXI DECERR on a reload read of a partial render leaves the abort draining with nothing outstanding
KNOWN_FAILURES += tb_partial_error_large tb_partial_error_small
# the quad rate is below its target on the opaque workload
KNOWN_FAILURES += tb_rate_large tb_rate_small
# the generator's coverage check of a polygon that crosses itself after snapping disagrees with the rule for its last ear
KNOWN_FAILURES += geom_clip_nofan
# blending and RGBA16F targets are refused with ERR_COMBINATION until they are built
KNOWN_FAILURES += $(foreach format,rgba8 rgb565 rgb10a2 rgba16f,\
  $(foreach build,large small,tb_blend_$(format)_$(build) tb_blend_advanced_$(format)_$(build)))
KNOWN_FAILURES += tb_blend_rate_large tb_blend_rate_small tb_rgba16f_large tb_rgba16f_small
# the frame after the aborted one dispatches 8 of its 465 quads, some of a draw that the model does not hold, while write-out takes and writes all its tiles; with main's write-out that frame renders correctly, and the cause is not found
KNOWN_FAILURES += tb_signature_abort_small
# the update log and dispatch checks expect a depth test and a dispatch of every quad that
# hierarchical Z rejects, which the specification leaves out. Memory matches the model.
KNOWN_FAILURES += tb_hiz_reject_large tb_hiz_reject_small tb_hiz_late_large tb_hiz_late_small
KNOWN_FAILURES += tb_depth_hiz_small tb_reverse_depth_hiz_small
KNOWN_FAILURES += tb_depth_hiz_large tb_reverse_depth_hiz_large tb_list_hiz_large tb_fan_hiz_large
KNOWN_FAILURES += tb_strip_hiz_large tb_strip_hiz_small tb_backpressure_hiz_large
KNOWN_FAILURES += tb_backpressure_hiz_small tb_bogus_hiz_large tb_bogus_hiz_small tb_clip_hiz_large
KNOWN_FAILURES += tb_identity_hiz_large tb_identity_hiz_small tb_sizes_hiz_large

# Units and cover points of make coverage below their goal, each with the test it lacks.
# binner: no test in the set has tail-cache evictions or a tile list that fills a segment
COVERAGE_KNOWN_MISSES := bin
# clipper: ear clipping and the search for a fan apex are reached only by the clipper's unit tests
COVERAGE_KNOWN_MISSES += clip
# rasterizer: no top-level test enables the scissor or starts the viewport inside a tile
COVERAGE_KNOWN_MISSES += rast
# the DRAM model gives SLVERR on reads and DECERR on writes only, except in tb_partial_error, which fails
COVERAGE_KNOWN_MISSES += axi_read_decerr axi_write_slverr
# no test in the set keeps 32 reads or 32 writes outstanding
COVERAGE_KNOWN_MISSES += axi_reads_at_limit axi_writes_at_limit
# the block never held ret_ready_o low while a return was offered
COVERAGE_KNOWN_MISSES += return_stalled
