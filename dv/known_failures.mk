# each name here has a line in the README's known issues
KNOWN_FAILURES := tb_signature_large tb_signature_small tb_formats_large tb_formats_small
KNOWN_FAILURES += tb_load_large tb_load_small
KNOWN_FAILURES += geom_clip_nofan
