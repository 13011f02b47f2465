# each name here has a line in the README's known issues
KNOWN_FAILURES :=
# the large build's spills of a triangle over 129 tiles outlast the time limit (make regress)
KNOWN_FAILURES += tb_partial_span_large
# the quad rate is below its target on the opaque workload
KNOWN_FAILURES += tb_rate_large tb_rate_small

# An abort withdraws a scheduler read that waits for ready, against the hold assertions of the
# fetch, of the scheduler and of the AXI master's read port, which has no abort input.
KNOWN_FAILURES += tsched_abort_offer_large tsched_abort_offer_small
# The same fault under the coverage build: on the DECERR of axi_errors the scheduler's fetch
# withdraws a list read that waits for ready, and its request-hold assertion fails. The run in the
# simulator of make test passes.
KNOWN_FAILURES += tb_axi_errors_small
# The outstanding-burst scene reaches 32 reads but 24 writes: write-out's budget is 16, because
# with 32 the AXI master's unit test read stale data in its read-after-write phase.
KNOWN_FAILURES += tb_axi_outstanding_large tb_axi_outstanding_small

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
# No scene keeps 32 writes outstanding (tb_axi_outstanding, above), and the scene that keeps 32
# reads outstanding is not in the coverage set.
COVERAGE_KNOWN_MISSES += axi_reads_at_limit axi_writes_at_limit
# A return lane holds ret_ready_o low only while its error queue is full of bogus returns, or in
# the first cycle after reset. tb_return_stall offers returns through both, but it is not in the
# coverage set.
COVERAGE_KNOWN_MISSES += return_stalled
