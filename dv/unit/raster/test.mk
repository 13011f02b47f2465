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


TESTS += raster_hiz_d24_large raster_hiz_d24_small raster_hiz_d32f_large raster_hiz_d32f_small
raster_hiz_d24_large_F := dv/unit/raster/raster_large.f
raster_hiz_d24_large_TOP := tb_raster
raster_hiz_d24_large_PRE := $(RASTER_GEN) --case random --tile 32 --seed 61
raster_hiz_d24_large_ARGS := +name=raster_hiz_d24_large +hiz=d24 +hiz_clear=00800000
raster_hiz_d24_small_F := dv/unit/raster/raster_small.f
raster_hiz_d24_small_TOP := tb_raster
raster_hiz_d24_small_PRE := $(RASTER_GEN) --case random --tile 16 --seed 62
raster_hiz_d24_small_ARGS := +name=raster_hiz_d24_small +hiz=d24 +hiz_clear=00800000
raster_hiz_d32f_large_F := dv/unit/raster/raster_large.f
raster_hiz_d32f_large_TOP := tb_raster
raster_hiz_d32f_large_PRE := $(RASTER_GEN) --case random --tile 32 --seed 63
raster_hiz_d32f_large_ARGS := +name=raster_hiz_d32f_large +hiz=d32f +hiz_clear=3f000000
raster_hiz_d32f_small_F := dv/unit/raster/raster_small.f
raster_hiz_d32f_small_TOP := tb_raster
raster_hiz_d32f_small_PRE := $(RASTER_GEN) --case random --tile 16 --seed 64
raster_hiz_d32f_small_ARGS := +name=raster_hiz_d32f_small +hiz=d32f +hiz_clear=3f000000

# a tightening numbered before a newer loosening is dropped
TESTS += qord_hiz_tighten_large qord_hiz_tighten_small
qord_hiz_tighten_large_F := dv/unit/raster/raster_large.f
qord_hiz_tighten_large_TOP := tb_raster
qord_hiz_tighten_large_ARGS := +name=qord_hiz_tighten_large +case=tighten +hiz=d24
qord_hiz_tighten_small_F := dv/unit/raster/raster_small.f
qord_hiz_tighten_small_TOP := tb_raster
qord_hiz_tighten_small_ARGS := +name=qord_hiz_tighten_small +case=tighten +hiz=d32f

# The tightening case, run on a copy of the rasterizer whose tightenings ignore the
# loosening count, must fail its draw 3 check. The copy is a deliberate test bug.
.PHONY: hiz-numbering
hiz-numbering:
	@dir=$(abspath $(BUILD))/hiz_numbering; rm -rf $$dir; mkdir -p $$dir; \
	sed 's/(tight_q\.count == bound_q\[tight_index\]\.count)/1'\''b1/' \
	  rtl/rast/fsn_rast_hiz.sv > $$dir/fsn_rast_hiz.sv; \
	if cmp -s rtl/rast/fsn_rast_hiz.sv $$dir/fsn_rast_hiz.sv; then \
	  echo "FAIL hiz-numbering (the copy is unchanged)"; exit 1; \
	fi; \
	awk -v root=$(ROOT) -v list=dv/unit/raster/raster_large.f "$$FLATTEN_AWK" | \
	  sed "s#^.*rtl/rast/fsn_rast_hiz.sv\$$#$$dir/fsn_rast_hiz.sv#" > $$dir/files.f; \
	(cd $$dir && $(call sim_cmd,files.f,tb_raster,1,+name=hiz_numbering +case=tighten +hiz=d24)) \
	  > $$dir/run.log 2>&1; \
	if grep -q 'ERROR draw 3:' $$dir/run.log; then \
	  echo "PASS hiz-numbering (the copy fails draw 3)"; \
	else \
	  echo "FAIL hiz-numbering (the copy was not caught, see $$dir/run.log)"; exit 1; \
	fi
