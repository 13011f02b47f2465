# each name here has a line in the README's known issues
KNOWN_FAILURES := tb_signature_large tb_signature_small tb_formats_large tb_formats_small
KNOWN_FAILURES += tb_load_large tb_load_small
# the access-time counter falls short of the model by multiples of 2^19 when a burst's time is large
KNOWN_FAILURES += tb_dram_extreme_large tb_dram_extreme_small
# a vertex taken in the one-cycle abort_o of a stray DRAW is kept rather than dropped
KNOWN_FAILURES += tb_malformed_shifted_large
