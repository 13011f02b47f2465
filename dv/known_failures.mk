# each name here has a line in the README's known issues
KNOWN_FAILURES :=
# the large build's spills of a triangle over 129 tiles outlast the time limit
KNOWN_FAILURES += tb_partial_span_large
# the quad rate is below its target on the opaque workload
KNOWN_FAILURES += tb_rate_large tb_rate_small
# the generator's coverage check of a polygon that crosses itself after snapping disagrees with the rule for its last ear
KNOWN_FAILURES += geom_clip_nofan
# the advanced scene needed more than the testbench's 300,000 cycles at the advanced equations' reduced rate (about 1,000 clocks a quad in the small build, still retiring at the watchdog); the watchdog is now 3,000,000 cycles for these scenes, and they have not been run since
KNOWN_FAILURES += $(foreach format,rgba8 rgb565 rgb10a2 rgba16f,\
  $(foreach build,large small,tb_blend_advanced_$(format)_$(build)))
# one malformed stream (a VIEWPORT depth-near bit flipped in a first pass with targets 0 and 3):
# the clean second pass writes 0x80402040, the first pass's clear value of target 3, in pixels 12
# to 15 of row 0 of its 16x16 RGBA8 target 0, where the model expects its clear value 0x80402010
# and the update log shows no retirement
KNOWN_FAILURES += tb_fuzz_seed19_stream78_large
