# each name here has a line in the README's known issues
# tile signatures, their compare and clear elision are not built
KNOWN_FAILURES := tb_signature_large tb_signature_small
# passed on seed 1 in about 5.5 minutes once the monitors were cleared per stream, and stays listed until a second seed passes
KNOWN_FAILURES += tb_partial_large
# the large build's spills of a triangle over 129 tiles outlast the time limit
KNOWN_FAILURES += tb_partial_span_large
# an AXI DECERR on a reload read of a partial render leaves the abort draining with nothing outstanding
KNOWN_FAILURES += tb_partial_error_large tb_partial_error_small
# the clipper is not built, so clipped meshes leave holes and fill the error log
KNOWN_FAILURES += tb_clip_large tb_clip_small
# the quad rate is below its target on the opaque workload
KNOWN_FAILURES += tb_rate_large tb_rate_small
# the access-time counter falls short of the model by multiples of 2^19 when a burst's time is large
KNOWN_FAILURES += tb_dram_extreme_large tb_dram_extreme_small
# a vertex taken in the one-cycle abort_o of a stray DRAW is kept rather than dropped
KNOWN_FAILURES += tb_malformed_shifted_large
