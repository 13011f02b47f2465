# each name here has a line in the README's known issues
KNOWN_FAILURES :=

# The binner's rate at the top level is 0.447 (large) and 0.445 (small) triangles a clock against
# 0.5. The block's one write channel of 16 bytes a clock bounds it below 0.48 at 33.5 bytes a
# triangle.
KNOWN_FAILURES += tb_bin_rate_large tb_bin_rate_small

# Units and cover points of make coverage below their goal, each with its reason.
COVERAGE_KNOWN_MISSES :=
# return_stalled was hit only by the large build's bin_corrupt, which no longer fills a return
# lane's queue of bogus-tag errors. tb_return_stall, which holds returns back on purpose, stopped
# at its watchdog under Verilator, which took the lane index of the scene's nonblocking writes past
# the last lane, so that no return was offered. The scene now writes its ports whole, but it has
# not been run under Verilator since, so it is not yet in the set.
COVERAGE_KNOWN_MISSES += return_stalled
