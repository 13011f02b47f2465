# each name here has a line in the README's known issues
KNOWN_FAILURES :=
# the large build's spills of a triangle over 129 tiles outlast the time limit
KNOWN_FAILURES += tb_partial_span_large
# the quad rate is below its target on the opaque workload
KNOWN_FAILURES += tb_rate_large tb_rate_small
# the generator's coverage check of a polygon that crosses itself after snapping disagrees with the rule for its last ear
KNOWN_FAILURES += geom_clip_nofan
# not run since blending was built
KNOWN_FAILURES += $(foreach format,rgba8 rgb565 rgb10a2 rgba16f,tb_blend_$(format)_large)
KNOWN_FAILURES += tb_blend_rate_large tb_blend_rate_small tb_rgba16f_large
# The update log and dispatch checks expected a depth test and a dispatch of
# every quad that hierarchical Z rejects. They now leave out the quads that the
# rejection rule allows, and the runs below have not been repeated since.
KNOWN_FAILURES += tb_hiz_late_large
KNOWN_FAILURES += tb_depth_hiz_large tb_reverse_depth_hiz_large tb_fan_hiz_large
KNOWN_FAILURES += tb_strip_hiz_large tb_backpressure_hiz_large
KNOWN_FAILURES += tb_bogus_hiz_large tb_clip_hiz_large
KNOWN_FAILURES += tb_identity_hiz_large

# The update log pairs model and design triangles differently at some samples when hierarchical Z is
# on (40 in the decode test, the same with and without the bound assertion failing, and 64 in the
# long partial scene), while the images match the model and the bound assertion holds. The update
# log's alignment may keep the optional depth test of the wrong one of two failing triangles of a
# draw, which has not been confirmed.
KNOWN_FAILURES += tb_bin_decode_hiz_large tb_bin_decode_hiz_small tb_partial_hiz_small

# The outstanding-burst scene keeps at most 31 reads and 24 writes outstanding on the small build:
# reads of two IDs reach 15 and 16, and writes of the binner's IDs reach 16 and 8 while binning and
# write-out's 16 while rendering, which never overlap. The limit of 32 is not reached. The large
# build of this test has not been run.
KNOWN_FAILURES += tb_axi_outstanding_large tb_axi_outstanding_small
# Blending on RGBA16F targets with returns on every cycle never finds ret_ready_o low, in either build.
KNOWN_FAILURES += tb_return_stall_large tb_return_stall_small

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
# the block never held ret_ready_o low while a return was offered, nor in tb_return_stall
COVERAGE_KNOWN_MISSES += return_stalled
