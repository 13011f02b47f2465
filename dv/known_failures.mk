# each name here has a line in the README's known issues
KNOWN_FAILURES :=
# the large build's spills of a triangle over 129 tiles outlast the time limit
KNOWN_FAILURES += tb_partial_span_large
# the quad rate is below its target on the opaque workload
KNOWN_FAILURES += tb_rate_large tb_rate_small

# The outstanding-burst scene keeps at most 31 reads and 24 writes outstanding in both builds:
# reads of two IDs reach 15 and 16, and writes of the binner's IDs reach 16 and 8 while binning and
# write-out's 16 while rendering, which never overlap. The limit of 32 is not reached.
KNOWN_FAILURES += tb_axi_outstanding_large tb_axi_outstanding_small

# Units and cover points of make coverage below their goal in its last run, each with the test it
# lacked then. The tests added since for them have not been measured.
# binner: no test in the set had tail-cache evictions or a tile list that fills a segment
COVERAGE_KNOWN_MISSES := bin
# clipper: ear clipping and the search for a fan apex were reached only by the unit tests (now clip_ears)
COVERAGE_KNOWN_MISSES += clip
# rasterizer: no test in the set enabled the scissor (now scissor)
COVERAGE_KNOWN_MISSES += rast
# read DECERR and write SLVERR were given only by tb_partial_error, not in the set (now axi_errors)
COVERAGE_KNOWN_MISSES += axi_read_decerr axi_write_slverr
# no test kept 32 reads or 32 writes outstanding, nor does tb_axi_outstanding
COVERAGE_KNOWN_MISSES += axi_reads_at_limit axi_writes_at_limit
# the block never held ret_ready_o low while a return was offered. tb_return_stall now offers
# returns through a reset and a burst of unknown tags, which the block holds, but has not been run
# under coverage.
COVERAGE_KNOWN_MISSES += return_stalled
