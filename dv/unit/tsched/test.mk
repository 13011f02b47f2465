TESTS += tsched_large tsched_small
tsched_large_F := dv/unit/tsched/tsched_large.f
tsched_large_TOP := tb_tsched
tsched_small_F := dv/unit/tsched/tsched_small.f
tsched_small_TOP := tb_tsched

TESTS += tsched_random_init
tsched_random_init_F := dv/unit/tsched/tsched_large.f
tsched_random_init_TOP := tb_tsched
tsched_random_init_ARGS := +name=tsched_random_init --two-state=random:7 --two-state-module fsn_tsched
