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
# a header read of the binner reaches the AXI port in the same cycle as the address of an overlapping header write, so the read is not held for its response
KNOWN_FAILURES += tb_axi_hold_small
