TESTS += cfe_basic cfe_errors cfe_random cfe_slots cfe_sources cfe_counters cfe_epoch cfe_reset
TESTS += cfe_small_errors cfe_small_random cfe_random_init

cfe_basic_F := dv/unit/cfe/cfe.f
cfe_basic_TOP := tb_cfe
cfe_basic_ARGS := +test=cfe_basic

cfe_errors_F := dv/unit/cfe/cfe.f
cfe_errors_TOP := tb_cfe
cfe_errors_ARGS := +test=cfe_errors

cfe_random_F := dv/unit/cfe/cfe.f
cfe_random_TOP := tb_cfe
cfe_random_ARGS := +test=cfe_random +passes=400
cfe_random_SEEDS := 1 2 3 4

cfe_slots_F := dv/unit/cfe/cfe.f
cfe_slots_TOP := tb_cfe
cfe_slots_ARGS := +test=cfe_slots

cfe_sources_F := dv/unit/cfe/cfe.f
cfe_sources_TOP := tb_cfe
cfe_sources_ARGS := +test=cfe_sources

cfe_counters_F := dv/unit/cfe/cfe.f
cfe_counters_TOP := tb_cfe
cfe_counters_ARGS := +test=cfe_counters
cfe_counters_SEEDS := 1 2 3

cfe_epoch_F := dv/unit/cfe/cfe.f
cfe_epoch_TOP := tb_cfe
cfe_epoch_ARGS := +test=cfe_epoch

cfe_small_errors_F := dv/unit/cfe/cfe_small.f
cfe_small_errors_TOP := tb_cfe
cfe_small_errors_ARGS := +test=cfe_errors +name=cfe_small_errors

cfe_small_random_F := dv/unit/cfe/cfe_small.f
cfe_small_random_TOP := tb_cfe
cfe_small_random_ARGS := +test=cfe_random +name=cfe_small_random +passes=400
cfe_small_random_SEEDS := 1 2

cfe_reset_F := dv/unit/cfe/cfe.f
cfe_reset_TOP := tb_cfe
cfe_reset_ARGS := +test=cfe_reset
cfe_reset_SEEDS := 1 2

cfe_random_init_F := dv/unit/cfe/cfe.f
cfe_random_init_TOP := tb_cfe
cfe_random_init_ARGS := +test=cfe_random +name=cfe_random_init --two-state=random:7 --two-state-module fsn_cfe
cfe_random_init_SEEDS := 5

TESTS += cfe_abort_idle
cfe_abort_idle_F := dv/unit/cfe/cfe.f
cfe_abort_idle_TOP := tb_cfe
cfe_abort_idle_ARGS := +test=cfe_abort_idle
cfe_abort_idle_SEEDS := 1 2

TESTS += cfe_stretch
cfe_stretch_F := dv/unit/cfe/cfe.f
cfe_stretch_TOP := tb_cfe
cfe_stretch_ARGS := +test=cfe_stretch
cfe_stretch_SEEDS := 1 2

TESTS += cfe_partial cfe_partial_abort cfe_partial_epoch cfe_small_partial
cfe_partial_F := dv/unit/cfe/cfe.f
cfe_partial_TOP := tb_cfe
cfe_partial_ARGS := +test=cfe_partial
cfe_partial_SEEDS := 1 2 3

cfe_partial_abort_F := dv/unit/cfe/cfe.f
cfe_partial_abort_TOP := tb_cfe
cfe_partial_abort_ARGS := +test=cfe_partial_abort
cfe_partial_abort_SEEDS := 1 2

cfe_partial_epoch_F := dv/unit/cfe/cfe.f
cfe_partial_epoch_TOP := tb_cfe
cfe_partial_epoch_ARGS := +test=cfe_partial_epoch

cfe_small_partial_F := dv/unit/cfe/cfe_small.f
cfe_small_partial_TOP := tb_cfe
cfe_small_partial_ARGS := +test=cfe_partial +name=cfe_small_partial
TESTS += cfe_log_repeat
cfe_log_repeat_F := dv/unit/cfe/cfe.f
cfe_log_repeat_TOP := tb_cfe
cfe_log_repeat_ARGS := +test=cfe_log_repeat

# errors between passes abort nothing and leave abort_o low
TESTS += cfe_stray cfe_small_stray
cfe_stray_F := dv/unit/cfe/cfe.f
cfe_stray_TOP := tb_cfe
cfe_stray_ARGS := +test=cfe_stray
cfe_stray_SEEDS := 1 2

cfe_small_stray_F := dv/unit/cfe/cfe_small.f
cfe_small_stray_TOP := tb_cfe
cfe_small_stray_ARGS := +test=cfe_stray +name=cfe_small_stray

# surface check of PASS_BEGIN: every pair, wrapping, touching and the port hold
TESTS += cfe_overlap cfe_small_overlap
cfe_overlap_F := dv/unit/cfe/cfe.f
cfe_overlap_TOP := tb_cfe
cfe_overlap_ARGS := +test=cfe_overlap
cfe_overlap_SEEDS := 1 2

cfe_small_overlap_F := dv/unit/cfe/cfe_small.f
cfe_small_overlap_TOP := tb_cfe
cfe_small_overlap_ARGS := +test=cfe_overlap +name=cfe_small_overlap
cfe_small_overlap_SEEDS := 1 2
