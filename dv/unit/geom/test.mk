GEOM_GEN = python3 $(ROOT)/dv/scripts/gen_geometry_vectors.py

TESTS += geom_basic
geom_basic_F := dv/unit/geom/geom.f
geom_basic_TOP := tb_geom
geom_basic_PRE := $(GEOM_GEN) basic --seed 1
geom_basic_ARGS := +name=geom_basic +ready_pct=70 +gap_pct=20
geom_basic_SEEDS := 1 2 3

TESTS += geom_errors
geom_errors_F := dv/unit/geom/geom.f
geom_errors_TOP := tb_geom
geom_errors_PRE := $(GEOM_GEN) errors --seed 2
geom_errors_ARGS := +name=geom_errors +ready_pct=50 +gap_pct=30

TESTS += geom_mesh
geom_mesh_F := dv/unit/geom/geom.f
geom_mesh_TOP := tb_geom
geom_mesh_PRE := $(GEOM_GEN) mesh --seed 3
geom_mesh_ARGS := +name=geom_mesh +ready_pct=90 +gap_pct=5

TESTS += geom_abort
geom_abort_F := dv/unit/geom/geom.f
geom_abort_TOP := tb_geom
geom_abort_PRE := $(GEOM_GEN) abort --seed 4
geom_abort_ARGS := +name=geom_abort +abort +ready_pct=60 +gap_pct=10

TESTS += geom_rate
geom_rate_F := dv/unit/geom/geom.f
geom_rate_TOP := tb_geom
geom_rate_PRE := $(GEOM_GEN) rate
geom_rate_ARGS := +name=geom_rate +rate

TESTS += geom_reset
geom_reset_F := dv/unit/geom/geom.f
geom_reset_TOP := tb_geom
geom_reset_PRE := $(GEOM_GEN) abort --seed 5
geom_reset_ARGS := +name=geom_reset +reset +ready_pct=60 +gap_pct=10

TESTS += geom_clip
geom_clip_F := dv/unit/geom/geom.f
geom_clip_TOP := tb_geom
geom_clip_PRE := $(GEOM_GEN) clip --seed 6
geom_clip_ARGS := +name=geom_clip +ready_pct=70 +gap_pct=20
geom_clip_SEEDS := 1 2

TESTS += geom_clip_reversed
geom_clip_reversed_F := dv/unit/geom/geom.f
geom_clip_reversed_TOP := tb_geom
geom_clip_reversed_PRE := $(GEOM_GEN) reversed
geom_clip_reversed_ARGS := +name=geom_clip_reversed +ready_pct=80 +gap_pct=10

# strips whose neighbour snaps to a polygon with no usable fan apex, cut into ears
TESTS += geom_clip_nofan
geom_clip_nofan_F := dv/unit/geom/geom.f
geom_clip_nofan_TOP := tb_geom
geom_clip_nofan_PRE := $(GEOM_GEN) nofan
geom_clip_nofan_ARGS := +name=geom_clip_nofan

# the same strips without the coverage check, so the cut into ears is compared with the model
TESTS += geom_clip_ears
geom_clip_ears_F := dv/unit/geom/geom.f
geom_clip_ears_TOP := tb_geom
geom_clip_ears_PRE := $(GEOM_GEN) nofan --no-coverage
geom_clip_ears_ARGS := +name=geom_clip_ears

# stray and discarded draws whose vertices are sent, also after the next draw has opened
TESTS += geom_stray
geom_stray_F := dv/unit/geom/geom.f
geom_stray_TOP := tb_geom
geom_stray_PRE := $(GEOM_GEN) stray --seed 7
geom_stray_ARGS := +name=geom_stray +ready_pct=70 +gap_pct=20
geom_stray_SEEDS := 1 2

# the abort test with a vertex of the cut draw sent after the abort, which is dropped silently
TESTS += geom_abort_late
geom_abort_late_F := dv/unit/geom/geom.f
geom_abort_late_TOP := tb_geom
geom_abort_late_PRE := $(GEOM_GEN) abort --seed 4
geom_abort_late_ARGS := +name=geom_abort_late +abort +late_vertex +ready_pct=60 +gap_pct=10

# the same with the abort in the batch's last draw, so that only the cut draw sets the mark
TESTS += geom_abort_tail
geom_abort_tail_F := dv/unit/geom/geom.f
geom_abort_tail_TOP := tb_geom
geom_abort_tail_PRE := $(GEOM_GEN) abort --seed 4
geom_abort_tail_ARGS := +name=geom_abort_tail +abort +abort_tail +ready_pct=60 +gap_pct=10

TESTS += geom_abort_cut
geom_abort_cut_F := dv/unit/geom/geom.f
geom_abort_cut_TOP := tb_geom
geom_abort_cut_PRE := $(GEOM_GEN) abort --seed 4
geom_abort_cut_ARGS := +name=geom_abort_cut +abort +abort_last +late_vertex +ready_pct=60 +gap_pct=10

# the fan and ear unit alone on snapped polygons that cross or touch themselves, with stalls
TESTS += geom_clip_cut
geom_clip_cut_F := dv/unit/geom/clip_fan.f
geom_clip_cut_TOP := tb_clip_fan
geom_clip_cut_PRE := $(GEOM_GEN) cut --seed 7
geom_clip_cut_ARGS := +name=geom_clip_cut +ready_pct=60

# the batch's last draw ended by the vertex wait limit instead of the abort, with its next vertex
# sent after the abort
TESTS += geom_limit_late
geom_limit_late_F := dv/unit/geom/geom.f
geom_limit_late_TOP := tb_geom
geom_limit_late_PRE := $(GEOM_GEN) abort --seed 4
geom_limit_late_ARGS := +name=geom_limit_late +limit_pause +vertex_limit=64 +ready_pct=60 +gap_pct=10

# the same with the abort in the cycle in which the limit is reached, which cuts the draw unlogged
TESTS += geom_limit_abort
geom_limit_abort_F := dv/unit/geom/geom.f
geom_limit_abort_TOP := tb_geom
geom_limit_abort_PRE := $(GEOM_GEN) abort --seed 4
geom_limit_abort_ARGS := +name=geom_limit_abort +limit_pause +abort_at_limit +vertex_limit=64 +ready_pct=60 +gap_pct=10

# aborts of 1 to 3 cycles with 0 to 2 vertices in the skid and no draw open
TESTS += geom_abort_skid
geom_abort_skid_F := dv/unit/geom/geom.f
geom_abort_skid_TOP := tb_geom
geom_abort_skid_PRE := $(GEOM_GEN) abort --seed 4
geom_abort_skid_ARGS := +name=geom_abort_skid +abort_skid +ready_pct=60 +gap_pct=10
