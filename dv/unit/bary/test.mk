TESTS += bary_large bary_small
bary_large_F := dv/unit/bary/bary_large.f
bary_large_TOP := tb_bary
bary_large_PRE := python3 $(ROOT)/dv/scripts/gen_bary_vectors.py 4000 11
bary_small_F := dv/unit/bary/bary_small.f
bary_small_TOP := tb_bary
bary_small_PRE := python3 $(ROOT)/dv/scripts/gen_bary_vectors.py 4000 12
