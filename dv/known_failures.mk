# each name here has a line in the README's known issues
# tile signatures, their compare and clear elision are not built
KNOWN_FAILURES := tb_signature_large tb_signature_small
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
