# each name here has a line in the README's known issues
KNOWN_FAILURES :=

# The binner's rate at the top level is 0.469 (large) and 0.466 (small) triangles a clock against
# 0.5. The block's one write channel of 16 bytes a clock, busy in 94% of the pass, carries 32.0
# and 32.2 bytes a triangle.
KNOWN_FAILURES += tb_bin_rate_large tb_bin_rate_small

# Units and cover points of make coverage below their goal, each with its reason.
COVERAGE_KNOWN_MISSES :=


# Pools of 5 and 7 chunks with large triangles in the binner's unit test: the large build names
# tile 88 in the log entry of its sixth overflow where the testbench expects tile 84, the first
# tile of the failing triangle that was not yet written. No other check of the run fails, and the
# small build passes.
KNOWN_FAILURES += bin_partial_tight

# A malformed draw of the large build's malformed scene with its vertices shifted by 5 cycles is
# not reported since the vertex port took a skid register: the model finds draw 12 malformed and
# expects its pass aborted, and the block renders the pass without the log entry.
KNOWN_FAILURES += tb_malformed_shifted_large

# On an earlier design the simulator stopped advancing after a reset during a reload, so the runs
# ended at their wall-clock limit before the cycle watchdog could fire. They pass on this design,
# but the cause was never traced.
KNOWN_FAILURES += tb_partial_reset_large tb_partial_reset_small
