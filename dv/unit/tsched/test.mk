TESTS += tsched_large tsched_small
tsched_large_F := dv/unit/tsched/tsched_large.f
tsched_large_TOP := tb_tsched
tsched_small_F := dv/unit/tsched/tsched_small.f
tsched_small_TOP := tb_tsched
