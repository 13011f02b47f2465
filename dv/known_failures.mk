# each name here has a line in the README's known issues
KNOWN_FAILURES :=

# Under the coverage build, on the DECERR of axi_errors, the scheduler's fetch withdrew a list read
# that waited for ready. The scheduler now keeps such a read on offer, and the run in the
# simulator passes, but the coverage build has not been run since.
KNOWN_FAILURES += tb_axi_errors_small

# The small build's netlist started at x: in the smoke scene the error valids of the tile scheduler
# and of quad ordering turn unknown near cycle 1,290, and the error log fills with unknown entries.
# The RTL started at x shows no unknown there, so an if or case statement hides it. Its source
# was not traced.
KNOWN_FAILURES += gate_smoke_x_small

# Units and cover points of make coverage below their goal, each with its reason. The small
# build's runs of axi_errors and scissor have since hit DECERR on a read, SLVERR on a write and
# the rasterizer's branches, so those misses are no longer listed. The large build was not
# measured again.
# binner: the small build's runs of partial_midway, bin_tail and the others reached 96.0% of its
# lines and 95.9% of its branches, but the large build has not been measured since the last full
# run, in which the binner stayed below the goal
COVERAGE_KNOWN_MISSES := bin
# clipper: the small build's runs of clip, clip_ears and clip_planes reached 95.2% of its lines
# and 92.4% of its branches, but the large build has not been measured since the last full run,
# in which the clipper stayed below the goal
COVERAGE_KNOWN_MISSES += clip
# The scene that keeps 32 reads and 32 writes outstanding (tb_axi_outstanding) is not in the
# coverage set.
COVERAGE_KNOWN_MISSES += axi_reads_at_limit axi_writes_at_limit
# A return lane holds ret_ready_o low only while its error queue is full of bogus returns, or in
# the first cycle after reset. tb_return_stall offers returns through both, but it is not in the
# coverage set.
COVERAGE_KNOWN_MISSES += return_stalled

# The binner's rate at the top level is 0.217 triangles a clock in both builds against 0.5. While
# binning the parameter-buffer manager holds its budget of 8 writes outstanding in 78% of the
# cycles (large), so the AXI master's write budgets bound the rate.
KNOWN_FAILURES += tb_bin_rate_large tb_bin_rate_small

