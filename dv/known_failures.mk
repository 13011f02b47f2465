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

# A malformed draw of the large build's malformed scene with its vertices shifted by 5 cycles is
# not reported since the vertex port took a skid register: the model finds draw 12 malformed and
# expects its pass aborted, and the block renders the pass without the log entry.
KNOWN_FAILURES += tb_malformed_shifted_large

# The simulator stops advancing after a reset during a reload, so the runs end at their
# wall-clock limit before the cycle watchdog can fire. Seen since the rasterizer's pipeline
# changes met the binner's, front end's and testbench's changes of the same landing, in neither
# alone. The coverage runs of the same scene under Verilator pass on both builds.
KNOWN_FAILURES += tb_partial_reset_large tb_partial_reset_small

# Setup and the rasterizer take 0.148 one-quad triangles a clock at the top level against 0.5,
# in both builds and at both memory latencies of the scene.
KNOWN_FAILURES += tb_setup_rate_large tb_setup_rate_small

# The list reader reads the slots past a segment's count, so a pool that held other data before
# gives ERR_POINTER from the tile scheduler and the pass is aborted. The small build also sends a
# read burst that crosses 4 KB.
KNOWN_FAILURES += tb_stale_slots_large tb_stale_slots_small

# Write-out goes on after a soft abort in the final render: the tile under way is finished with the
# clear value, and the large build also writes tiles that had not started.
KNOWN_FAILURES += tb_final_abort_large tb_final_abort_small

# When the pool runs out inside a draw and every draw has a state version of its own, the image
# differs from the model's (write mask), quads are dispatched with coverage that their depth test
# cannot give (depth function), or returns are logged as ERR_UNDECLARED (declared flags).
KNOWN_FAILURES += tb_replay_mask_large tb_replay_mask_small
KNOWN_FAILURES += tb_replay_depth_large tb_replay_depth_small
KNOWN_FAILURES += tb_replay_flags_large tb_replay_flags_small

# With the dispatch port held for 1.5 age limits and every return 10 to 40 cycles after its
# handshake, a quad is logged as lost (ERR_QUAD_LOST), the pass is aborted and the returns that
# follow are logged as ERR_TAG_UNKNOWN.
KNOWN_FAILURES += tb_dispatch_age_large tb_dispatch_age_small

# quads_dispatched reads up to 128 (large) and 32 (small) quads ahead of the dispatch handshakes
# while the port stalls. The count after the pass is right.
KNOWN_FAILURES += tb_dispatch_count_large tb_dispatch_count_small

# Two vertices that wait in the vertex port's skid at a one-cycle abort, or one presented during
# it, survive the abort, so the next pass's draw is reported malformed (ERR_VERTEX_COUNT) and its
# pass is aborted.
KNOWN_FAILURES += tb_skid_abort_large tb_skid_abort_small

# A draw whose state slot emptied and was filled again while the parameter-buffer manager's last
# state record still names that slot is written with the record's state. D3 (write mask G) after
# a fully culled D2 and a pause of 1,000 cycles takes D1's slot and is written with D1's mask
# RGBA. The same streams without the pause render correctly.
KNOWN_FAILURES += tb_slot_reuse_large tb_slot_reuse_small

# Quads age while they wait for the dispatch port, so a stall of 1.5 age limits declares one lost
# (ERR_QUAD_LOST) before the surplus returns of the scene can be checked. With an age limit of
# 4,000 the small build's run passes.
KNOWN_FAILURES += tb_bogus_stall_large tb_bogus_stall_small

# An abort of one cycle with two vertices in the skid keeps the vertex presented during the
# abort, which is taken after it and breaks the next pass's first draw.
KNOWN_FAILURES += tb_vport_abort_short_large tb_vport_abort_short_small
