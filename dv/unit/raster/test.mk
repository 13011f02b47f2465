RASTER_GEN := python3 $(ROOT)/dv/scripts/gen_raster_vectors.py

TESTS += raster_random_large raster_random_small
raster_random_large_F := dv/unit/raster/raster_large.f
raster_random_large_TOP := tb_raster
raster_random_large_PRE := $(RASTER_GEN) --case random --tile 32 --seed 11
raster_random_large_ARGS := +name=raster_random_large
raster_random_small_F := dv/unit/raster/raster_small.f
raster_random_small_TOP := tb_raster
raster_random_small_PRE := $(RASTER_GEN) --case random --tile 16 --seed 12
raster_random_small_ARGS := +name=raster_random_small

TESTS += raster_mesh_large raster_mesh_small
raster_mesh_large_F := dv/unit/raster/raster_large.f
raster_mesh_large_TOP := tb_raster
raster_mesh_large_PRE := $(RASTER_GEN) --case mesh --tile 32 --seed 21
raster_mesh_large_ARGS := +name=raster_mesh_large
raster_mesh_small_F := dv/unit/raster/raster_small.f
raster_mesh_small_TOP := tb_raster
raster_mesh_small_PRE := $(RASTER_GEN) --case mesh --tile 16 --seed 22
raster_mesh_small_ARGS := +name=raster_mesh_small

TESTS += raster_rate_large raster_rate_small
raster_rate_large_F := dv/unit/raster/raster_large.f
raster_rate_large_TOP := tb_raster
raster_rate_large_PRE := $(RASTER_GEN) --case rate --tile 32 --seed 31
raster_rate_large_ARGS := +name=raster_rate_large
raster_rate_small_F := dv/unit/raster/raster_small.f
raster_rate_small_TOP := tb_raster
raster_rate_small_PRE := $(RASTER_GEN) --case rate --tile 16 --seed 32
raster_rate_small_ARGS := +name=raster_rate_small

TESTS += raster_abort_large raster_abort_small
raster_abort_large_F := dv/unit/raster/raster_large.f
raster_abort_large_TOP := tb_raster
raster_abort_large_PRE := $(RASTER_GEN) --case random --tile 32 --seed 41 --count 60
raster_abort_large_ARGS := +name=raster_abort_large +disturb=abort
raster_abort_small_F := dv/unit/raster/raster_small.f
raster_abort_small_TOP := tb_raster
raster_abort_small_PRE := $(RASTER_GEN) --case random --tile 16 --seed 42 --count 60
raster_abort_small_ARGS := +name=raster_abort_small +disturb=abort

TESTS += raster_reset_large raster_reset_small
raster_reset_large_F := dv/unit/raster/raster_large.f
raster_reset_large_TOP := tb_raster
raster_reset_large_PRE := $(RASTER_GEN) --case random --tile 32 --seed 51 --count 60
raster_reset_large_ARGS := +name=raster_reset_large +disturb=reset
raster_reset_small_F := dv/unit/raster/raster_small.f
raster_reset_small_TOP := tb_raster
raster_reset_small_PRE := $(RASTER_GEN) --case random --tile 16 --seed 52 --count 60
raster_reset_small_ARGS := +name=raster_reset_small +disturb=reset

