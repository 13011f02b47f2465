# each name here has a line in the README's known issues
KNOWN_FAILURES :=

# The binner's rate at the top level is 0.470 (large) and 0.467 (small) triangles a clock against
# 0.5. The block's one write channel of 16 bytes a clock, busy in 94% of the pass, carries 32.0
# and 32.2 bytes a triangle.
KNOWN_FAILURES += tb_bin_rate_large tb_bin_rate_small

# Units and cover points of make coverage below their goal, each with its reason.
COVERAGE_KNOWN_MISSES :=

# Data corruption that blocks the release. Two clipped neighbours whose snapped polygons cross
# themselves near a guard-band corner each leave out their last three vertices, and their ears
# overlap along the shared edge, so samples on it are covered twice.
KNOWN_FAILURES += tb_clip_mesh_large tb_clip_mesh_small
KNOWN_FAILURES += tb_clip_mesh_long_large tb_clip_mesh_long_small


# Pools of 5 and 7 chunks with large triangles in the binner's unit test: the large build names
# tile 88 in the log entry of its sixth overflow where the testbench expects tile 84, the first
# tile of the failing triangle that was not yet written. No other check of the run fails, and the
# small build passes.
KNOWN_FAILURES += bin_partial_tight
