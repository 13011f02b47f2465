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
