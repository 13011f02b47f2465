# each name here has a line in the README's known issues
KNOWN_FAILURES := tb_signature_large tb_signature_small tb_formats_large tb_formats_small
KNOWN_FAILURES += tb_load_large tb_load_small
KNOWN_FAILURES += geom_clip_nofan
# partial renders, spill and reload are not built, so a pool overflow aborts the pass
KNOWN_FAILURES += tb_partial_large tb_partial_small tb_partial_span_large tb_partial_span_small
KNOWN_FAILURES += tb_partial_error_large tb_partial_error_small
# the quad rate is below its target on the opaque workload
KNOWN_FAILURES += tb_rate_large tb_rate_small
# a PASS_END without last, and a draw with a corrupted seq left open across an abort by the model
KNOWN_FAILURES += tb_fuzz_small
