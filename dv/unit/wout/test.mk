TESTS += wout_large wout_small
wout_large_F := dv/unit/wout/wout_large.f
wout_large_TOP := tb_wout
wout_large_PRE := python3 $(ROOT)/dv/scripts/gen_crc_vectors.py 300 21
wout_small_F := dv/unit/wout/wout_small.f
wout_small_TOP := tb_wout
wout_small_PRE := python3 $(ROOT)/dv/scripts/gen_crc_vectors.py 300 22
