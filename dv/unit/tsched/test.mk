TESTS += tsched_large tsched_small
tsched_large_F := dv/unit/tsched/tsched_large.f
tsched_large_TOP := tb_tsched
tsched_small_F := dv/unit/tsched/tsched_small.f
tsched_small_TOP := tb_tsched

TESTS += tsched_random_init
tsched_random_init_F := dv/unit/tsched/tsched_large.f
tsched_random_init_TOP := tb_tsched
tsched_random_init_ARGS := +name=tsched_random_init --two-state=random:7 --two-state-module fsn_tsched

TESTS += tsched_abort_large tsched_abort_small
tsched_abort_large_F := dv/unit/tsched/tsched_large.f
tsched_abort_large_TOP := tb_tsched
tsched_abort_large_ARGS := +name=tsched_abort_large +abort_reload
tsched_abort_small_F := dv/unit/tsched/tsched_small.f
tsched_abort_small_TOP := tb_tsched
tsched_abort_small_ARGS := +name=tsched_abort_small +abort_reload

# a segment read of a tile ahead answered with an error while other slots read
TESTS += tsched_segment_error_large tsched_segment_error_small
tsched_segment_error_large_F := dv/unit/tsched/tsched_large.f
tsched_segment_error_large_TOP := tb_tsched
tsched_segment_error_large_ARGS := +name=tsched_segment_error_large +segment_error
tsched_segment_error_small_F := dv/unit/tsched/tsched_small.f
tsched_segment_error_small_TOP := tb_tsched
tsched_segment_error_small_ARGS := +name=tsched_segment_error_small +segment_error

# lists of four or more segments at memory latency 100 to 400
TESTS += tsched_long_chains_large tsched_long_chains_small
tsched_long_chains_large_F := dv/unit/tsched/tsched_large.f
tsched_long_chains_large_TOP := tb_tsched
tsched_long_chains_large_ARGS := +name=tsched_long_chains_large +long_chains
tsched_long_chains_small_F := dv/unit/tsched/tsched_small.f
tsched_long_chains_small_TOP := tb_tsched
tsched_long_chains_small_ARGS := +name=tsched_long_chains_small +long_chains

# a reset while three or more slots read, then a checked pass
TESTS += tsched_reset_slots_large tsched_reset_slots_small
tsched_reset_slots_large_F := dv/unit/tsched/tsched_large.f
tsched_reset_slots_large_TOP := tb_tsched
tsched_reset_slots_large_ARGS := +name=tsched_reset_slots_large +reset_slots
tsched_reset_slots_small_F := dv/unit/tsched/tsched_small.f
tsched_reset_slots_small_TOP := tb_tsched
tsched_reset_slots_small_ARGS := +name=tsched_reset_slots_small +reset_slots

# an abort that meets a segment read waiting for ready
TESTS += tsched_abort_offer_large tsched_abort_offer_small
tsched_abort_offer_large_F := dv/unit/tsched/tsched_large.f
tsched_abort_offer_large_TOP := tb_tsched
tsched_abort_offer_large_ARGS := +name=tsched_abort_offer_large +abort_offer
tsched_abort_offer_small_F := dv/unit/tsched/tsched_small.f
tsched_abort_offer_small_TOP := tb_tsched
tsched_abort_offer_small_ARGS := +name=tsched_abort_offer_small +abort_offer

# a block read that fails while setup holds triangles on offer
TESTS += tsched_block_error_large tsched_block_error_small
tsched_block_error_large_F := dv/unit/tsched/tsched_large.f
tsched_block_error_large_TOP := tb_tsched
tsched_block_error_large_ARGS := +name=tsched_block_error_large +block_error
tsched_block_error_small_F := dv/unit/tsched/tsched_small.f
tsched_block_error_small_TOP := tb_tsched
tsched_block_error_small_ARGS := +name=tsched_block_error_small +block_error
