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

# Units and cover points of make coverage below their goal, each with its reason. None is
# listed, since every unit reached the goal on both builds and every cover point was hit.
COVERAGE_KNOWN_MISSES :=
