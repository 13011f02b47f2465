# advanced blend equations against the reference model
TESTS += blend_advanced_large blend_advanced_small

blend_advanced_large_F := dv/unit/blend/blend_advanced_large.f
blend_advanced_large_TOP := tb_cbe_advanced
blend_advanced_large_ARGS := +name=blend_advanced_large
blend_advanced_large_SEEDS := 1 2 3

blend_advanced_small_F := dv/unit/blend/blend_advanced_small.f
blend_advanced_small_TOP := tb_cbe_advanced
blend_advanced_small_ARGS := +name=blend_advanced_small

# the same from a random start state of the unit
TESTS += blend_advanced_random_start
blend_advanced_random_start_F := dv/unit/blend/blend_advanced_large.f
blend_advanced_random_start_TOP := tb_cbe_advanced
blend_advanced_random_start_ARGS := +name=blend_advanced_random_start \
  $(subst $(TOP),fsn_cbe_advanced,$(SIM_RANDOM_START))
