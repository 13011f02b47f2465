REF_VECTORS = python3 $(ROOT)/dv/scripts/gen_tb_ref_vectors.py -o ref_vectors.txt

TESTS += tb_ref_selftest
tb_ref_selftest_F := dv/ref/ref_selftest.f
tb_ref_selftest_TOP := tb_ref_selftest
tb_ref_selftest_PRE := $(REF_VECTORS)
tb_ref_selftest_ARGS := +VECTORS=ref_vectors.txt

# one test in each build, on the seed of the run
define tb_test
$(2) += tb_$(1)_large tb_$(1)_small
tb_$(1)_large_F := dv/tb/tb_large.f
tb_$(1)_large_TOP := tb_top
tb_$(1)_large_ARGS := +TEST=$(1) +NAME=tb_$(1)_large
tb_$(1)_small_F := dv/tb/tb_small.f
tb_$(1)_small_TOP := tb_top
tb_$(1)_small_ARGS := +TEST=$(1) +NAME=tb_$(1)_small
endef

TB_QUICK := regs smoke list strip fan edges depth stencil wmask sizes formats load malformed stretch pool
TB_QUICK += reset backpressure axi_read_error axi_write_error lost bogus fuzz
TB_QUICK += partial partial_midway partial_error partial_reset clip large reverse rate identity
$(foreach test,$(TB_QUICK),$(eval $(call tb_test,$(test),TESTS)))

# per-sample passes that end in an odd column, each followed by a resolved pass
$(eval $(call tb_test,odd_edge,TESTS))

# the smoke scene with the tile signatures checked
$(eval $(call tb_test,signature,TESTS))
tb_signature_large_ARGS := +TEST=smoke +NAME=tb_signature_large +SIGNATURES
tb_signature_small_ARGS := +TEST=smoke +NAME=tb_signature_small +SIGNATURES

# Streams on eight pools, and a spill of 64 large tiles. On a machine with a
# load average of 10 to 20, tb_partial_small took about 2.5 minutes and
# tb_partial_midway_large about 5. With the parameter buffer decoded at every
# render all three passed their former limits of 10, 15 and 10 minutes on a
# machine running two test suites at once, so the limits are doubled.
tb_partial_small_TIMEOUT := 1200
tb_partial_large_TIMEOUT := 1800
tb_partial_midway_large_TIMEOUT := 1200

# errors on a spill write and a reload read, each about a minute a seed
tb_partial_error_large_SEEDS := 1
tb_partial_error_small_SEEDS := 1

# the quad-rate scene has 80 tiles, so its runs get longer limits
tb_rate_large_TIMEOUT := 2400
tb_rate_small_TIMEOUT := 1200

# the rejected pass has no work, so a hang is caught after 30,000 cycles
tb_pool_large_ARGS += +WATCHDOG=30000
tb_pool_small_ARGS += +WATCHDOG=30000

# random scenes on many seeds
$(eval $(call tb_test,random,TESTS))
REGRESS_ONLY += tb_random_large tb_random_small
tb_random_large_SEEDS := 1 2 3 4 5 6 7 8 9 10
tb_random_small_SEEDS := 1 2 3 4 5 6 7 8 9 10
tb_random_large_TIMEOUT := 900
tb_random_small_TIMEOUT := 900

# The large build's partial scene on a second seed took about 7.5 minutes on a loaded machine, so
# CI runs seed 1 and the regression runs seed 2.
TESTS += tb_partial_seed2_large
REGRESS_ONLY += tb_partial_seed2_large
tb_partial_seed2_large_F := dv/tb/tb_large.f
tb_partial_seed2_large_TOP := tb_top
tb_partial_seed2_large_ARGS := +TEST=partial +NAME=tb_partial_seed2_large
tb_partial_seed2_large_SEEDS := 2
tb_partial_seed2_large_TIMEOUT := 1800

# A triangle over more tiles than a 3-chunk pool holds. The small build took
# about 4 minutes on a loaded machine, and more than 7 once the parameter buffer
# was decoded at every render. The large build's spills take longer than CI
# allows, so it runs in the regression and partial_midway stands in for it. Its
# 678,479 cycles took 14.6 minutes of processor time and 17.6 of wall clock at a
# load average near 40.
$(eval $(call tb_test,partial_span,TESTS))
REGRESS_ONLY += tb_partial_span_large
tb_partial_span_small_TIMEOUT := 1200
tb_partial_span_large_TIMEOUT := 2400

# targets at the width and height limits, about 4 minutes a run
$(eval $(call tb_test,large_limit,TESTS))
REGRESS_ONLY += tb_large_limit_large tb_large_limit_small
tb_large_limit_large_TIMEOUT := 900
tb_large_limit_small_TIMEOUT := 900

# 100 malformed streams a seed, 2,000 a build
$(eval $(call tb_test,fuzz_long,TESTS))
REGRESS_ONLY += tb_fuzz_long_large tb_fuzz_long_small
tb_fuzz_long_large_ARGS += +STREAMS=100
tb_fuzz_long_small_ARGS += +STREAMS=100
tb_fuzz_long_large_SEEDS := $(shell seq 1 20)
tb_fuzz_long_small_SEEDS := $(shell seq 1 20)
tb_fuzz_long_large_TIMEOUT := 3600
tb_fuzz_long_small_TIMEOUT := 3600

# Single streams of the long fuzz run that failed once, each kept as a case of
# its own on the build and seed where it failed. The stream depends on both.
define fuzz_stream
TESTS += tb_fuzz_seed$(2)_stream$(3)_$(1)
tb_fuzz_seed$(2)_stream$(3)_$(1)_F := dv/tb/tb_$(1).f
tb_fuzz_seed$(2)_stream$(3)_$(1)_TOP := tb_top
tb_fuzz_seed$(2)_stream$(3)_$(1)_ARGS := +TEST=fuzz_long +NAME=tb_fuzz_seed$(2)_stream$(3)_$(1) \
  +FIRST_STREAM=$(3) +STREAMS=1
tb_fuzz_seed$(2)_stream$(3)_$(1)_SEEDS := $(2)
endef
$(eval $(call fuzz_stream,small,5,65))
$(eval $(call fuzz_stream,small,10,42))
$(eval $(call fuzz_stream,small,13,20))
$(eval $(call fuzz_stream,large,13,53))
$(eval $(call fuzz_stream,large,13,2))
$(eval $(call fuzz_stream,large,19,78))
$(eval $(call fuzz_stream,small,2,78))
$(eval $(call fuzz_stream,small,2,84))
$(eval $(call fuzz_stream,small,4,28))
# a block burst that once ended in seven beats without strobes
$(eval $(call fuzz_stream,small,1,9))

# Streams 98 and 99 of the long run on seed 1. Stream 99's first pass is rejected
# with ERR_OVERLAP, and the next one starts as the binner ends its fill after reset.
TESTS += tb_fuzz_seed1_stream98_small
tb_fuzz_seed1_stream98_small_F := dv/tb/tb_small.f
tb_fuzz_seed1_stream98_small_TOP := tb_top
tb_fuzz_seed1_stream98_small_ARGS := +TEST=fuzz_long +NAME=tb_fuzz_seed1_stream98_small \
  +FIRST_STREAM=98 +STREAMS=2
tb_fuzz_seed1_stream98_small_SEEDS := 1

# Image CRCs printed by a test in both builds, e.g. make image-compare IMAGES=partial. Every
# run of one pass and target, whatever its label (latency seed or pool), must give one CRC.
IMAGES ?= identity
IMAGE_LOGS = $(foreach build,large small,$(BUILD)/test/tb_$(IMAGES)_$(build)/seed$(SEED).log)

.PHONY: image-compare
image-compare:
	@for log in $(IMAGE_LOGS); do \
	  grep -q '^IMAGE_CRC' $$log 2>/dev/null || { echo "FAIL image-compare: no IMAGE_CRC line in $$log"; exit 1; }; \
	done; \
	grep -h '^IMAGE_CRC' $(IMAGE_LOGS) | awk ' \
	  { key = "pass " $$(NF - 3) " target " $$(NF - 1); runs[key]++; \
	    if (!(key in crc)) crc[key] = $$NF; else if (crc[key] != $$NF) bad[key] = 1 } \
	  END { for (key in runs) printf "%s: %d runs%s\n", key, runs[key], (key in bad) ? ", CRCs differ" : ""; \
	        for (key in bad) exit 1 }' \
	  && echo "PASS image-compare $(IMAGES)" || { echo "FAIL image-compare $(IMAGES)"; exit 1; }

# The depth scene with the returns at quad (0, 0) held and given back youngest
# first. Its draws reach one position about 2,000 cycles apart, so the age
# limit is raised to keep two or more of them held.
$(eval $(call tb_test,reverse_depth,TESTS))
REVERSE_ARGS := +TEST=depth +REVERSE_X=0 +REVERSE_Y=0 +AGE_LIMIT=4000 +REVERSE_HOLD=3600
tb_reverse_depth_large_ARGS := $(REVERSE_ARGS) +NAME=tb_reverse_depth_large
tb_reverse_depth_small_ARGS := $(REVERSE_ARGS) +NAME=tb_reverse_depth_small

# barycentrics of every dispatched quad against float64, after the run
BARY_TESTS := $(filter-out regs,$(TB_QUICK)) signature reverse_depth partial_span
$(foreach test,$(BARY_TESTS),$(foreach build,large small,\
  $(eval tb_$(test)_$(build)_ARGS += +BARY_DUMP=bary.txt)\
  $(eval tb_$(test)_$(build)_POST := python3 $(ROOT)/dv/scripts/check_bary.py bary.txt)))

# scenes from a random start state of the design
RANDOM_START_TESTS := smoke depth reset backpressure
$(foreach test,$(RANDOM_START_TESTS),$(eval $(call tb_test,$(test)_random_start,TESTS))\
  $(foreach build,large small,$(eval tb_$(test)_random_start_$(build)_ARGS := +TEST=$(test) \
    +NAME=tb_$(test)_random_start_$(build) $$(SIM_RANDOM_START) +BARY_DUMP=bary.txt)\
  $(eval tb_$(test)_random_start_$(build)_POST := python3 $(ROOT)/dv/scripts/check_bary.py bary.txt)))

# DRAM accounting with every timing register at its largest value and a
# one-byte bus, where one burst's access time passes 2^20
$(eval $(call tb_test,dram_extreme,TESTS))
tb_dram_extreme_large_ARGS := +TEST=list +NAME=tb_dram_extreme_large +DRAM_EXTREME
tb_dram_extreme_small_ARGS := +TEST=list +NAME=tb_dram_extreme_small +DRAM_EXTREME

# the malformed scene with its stream timing moved, so that a stray DRAW meets
# the last vertex of the pass before it
$(eval $(call tb_test,malformed_shifted,TESTS))
tb_malformed_shifted_large_ARGS := +TEST=malformed +NAME=tb_malformed_shifted_large +STIMULUS_SHIFT=5
tb_malformed_shifted_small_ARGS := +TEST=malformed +NAME=tb_malformed_shifted_small +STIMULUS_SHIFT=5

# blending, RGBA16F, clear elision, signatures and hierarchical Z
COLOR_TESTS := blend_rgba8 blend_rgb565 blend_rgb10a2 blend_rgba16f
COLOR_TESTS += blend_advanced_rgba8 blend_advanced_rgb565 blend_advanced_rgb10a2 blend_advanced_rgba16f
COLOR_TESTS += blend_rate rgba16f clear_elision signature_frames signature_abort
COLOR_TESTS += hiz_stall hiz_late hiz_reject
$(foreach test,$(COLOR_TESTS),$(eval $(call tb_test,$(test),TESTS)))
SIGNATURE_TESTS := signature signature_frames signature_abort
$(foreach test,$(SIGNATURE_TESTS),$(foreach build,large small,\
  $(eval tb_$(test)_$(build)_ARGS += +SIGNATURE_DUMP=signatures.txt)\
  $(eval tb_$(test)_$(build)_POST := python3 $(ROOT)/dv/scripts/check_signatures.py signatures.txt)))
# Two of the large runs passed the 300-second limit on a machine with a load
# average of 40 to 50.
$(foreach test,$(COLOR_TESTS),$(eval tb_$(test)_large_TIMEOUT := 1200))
tb_rgba16f_large_TIMEOUT := 1200
tb_rgba16f_small_TIMEOUT := 1200

# Every directed and random scene again with hierarchical Z forced on. Each is
# compared with the model, which has no hierarchical Z, so the images with it on
# and off are the same. The long ones run in make regress.
HIZ_TESTS := smoke list strip fan edges depth stencil wmask sizes formats load malformed stretch
HIZ_TESTS += reset backpressure lost bogus clip large reverse identity reverse_depth
HIZ_LONG_TESTS := partial partial_midway random fuzz
hiz_args = $(filter-out +NAME=%,$(tb_$(1)_$(2)_ARGS)) +HIZ=1 +NAME=tb_$(1)_hiz_$(2)
$(foreach test,$(HIZ_TESTS),$(eval $(call tb_test,$(test)_hiz,TESTS)))
$(foreach test,$(HIZ_LONG_TESTS),$(eval $(call tb_test,$(test)_hiz,TESTS)))
REGRESS_ONLY += $(foreach test,$(HIZ_LONG_TESTS),tb_$(test)_hiz_large tb_$(test)_hiz_small)
$(foreach test,$(HIZ_TESTS) $(HIZ_LONG_TESTS),$(foreach build,large small,\
  $(eval tb_$(test)_hiz_$(build)_ARGS := $(call hiz_args,$(test),$(build)))\
  $(eval tb_$(test)_hiz_$(build)_POST := $(tb_$(test)_$(build)_POST))\
  $(eval tb_$(test)_hiz_$(build)_TIMEOUT := $(tb_$(test)_$(build)_TIMEOUT))\
  $(eval tb_$(test)_hiz_$(build)_SEEDS := $(tb_$(test)_$(build)_SEEDS))))
# The large build's clip run took 253 s alone and passed 600 s beside another large scene at a
# load average near 50.
tb_clip_hiz_large_TIMEOUT := 1200

# The advanced scenes take 98,000 to 108,000 cycles in either build. The large
# build's runs took 2 to 4 minutes at a load average between 13 and 21, and the
# small build's under 2. Before each equation drew its fixed block the scenes
# were about a fifth shorter, and the large ones took 10 to 15 minutes near 60.
$(foreach format,rgba8 rgb565 rgb10a2 rgba16f,\
  $(eval tb_blend_advanced_$(format)_small_TIMEOUT := 1200)\
  $(eval tb_blend_advanced_$(format)_large_TIMEOUT := 1800))

# the parameter buffer decoded at every render and compared with the exact overlap
TB_BUFFER := bin_decode axi_hold bin_tail bin_abort bin_corrupt
$(foreach test,$(TB_BUFFER),$(eval $(call tb_test,$(test),TESTS)))
# four pools in one run; the large build took over 10 minutes beside other jobs
tb_bin_decode_large_TIMEOUT := 1200
tb_bin_decode_small_TIMEOUT := 1200

# the same stream with hierarchical Z forced on, through partial renders and reloads
$(eval $(call tb_test,bin_decode_hiz,TESTS))
$(foreach build,large small,\
  $(eval tb_bin_decode_hiz_$(build)_ARGS := $(call hiz_args,bin_decode,$(build)))\
  $(eval tb_bin_decode_hiz_$(build)_TIMEOUT := $(tb_bin_decode_$(build)_TIMEOUT)))

# More than 1,024 tiles, so that tiles share a tail-cache entry. The small build's
# 2048 x 129 target took about 3 minutes on a loaded machine, and the large build's
# 4096 x 257 target, with four times the samples, about 16, so it runs in the regression.
REGRESS_ONLY += tb_axi_hold_large
tb_axi_hold_small_TIMEOUT := 1200
tb_axi_hold_large_TIMEOUT := 3600
tb_bin_tail_large_TIMEOUT := 1200
tb_bin_tail_small_TIMEOUT := 1200

# error responses, outstanding limits, held returns, scissor, clip planes and a short draw
TB_COVER := axi_errors axi_outstanding return_stall scissor clip_planes short_draw release_abort
$(foreach test,$(TB_COVER),$(eval $(call tb_test,$(test),TESTS)))
# Memory answers after 1,000 cycles, so the outstanding scene is long. The small
# build's first version ran past 10 minutes on a loaded machine.
tb_axi_outstanding_large_TIMEOUT := 2400
tb_axi_outstanding_small_TIMEOUT := 1800

# clipped strips from the geometry generator, in folders of the test
$(eval $(call tb_test,clip_ears,TESTS))
CLIP_EARS_PRE := mkdir -p fan ears && (cd fan && $(GEOM_GEN) reversed) > /dev/null \
  && (cd ears && $(GEOM_GEN) nofan --no-coverage) > /dev/null
tb_clip_ears_large_PRE := $(CLIP_EARS_PRE)
tb_clip_ears_small_PRE := $(CLIP_EARS_PRE)
tb_clip_planes_large_TIMEOUT := 1200

# Further seeds of a scene, each a test of its own with the scene's settings
define tb_seed
$(foreach build,large small,\
  $(eval TESTS += tb_$(1)_seed$(2)_$(build))\
  $(eval tb_$(1)_seed$(2)_$(build)_F := $(tb_$(1)_$(build)_F))\
  $(eval tb_$(1)_seed$(2)_$(build)_TOP := $(tb_$(1)_$(build)_TOP))\
  $(eval tb_$(1)_seed$(2)_$(build)_ARGS := $(filter-out +NAME=%,$(tb_$(1)_$(build)_ARGS)) \
    +NAME=tb_$(1)_seed$(2)_$(build))\
  $(eval tb_$(1)_seed$(2)_$(build)_POST := $(tb_$(1)_$(build)_POST))\
  $(eval tb_$(1)_seed$(2)_$(build)_TIMEOUT := $(tb_$(1)_$(build)_TIMEOUT))\
  $(eval tb_$(1)_seed$(2)_$(build)_SEEDS := $(2))\
  $(eval REGRESS_ONLY += tb_$(1)_seed$(2)_$(build)))
endef
$(call tb_seed,partial_error,2)

# The runs of make test that took 95 s or more in the last CI run, the longest first, so that
# they start first.
SLOW_TESTS += tb_axi_outstanding_large tb_bin_corrupt_large tb_partial_midway_large
SLOW_TESTS += tb_bin_tail_large tb_bin_decode_large tb_rgba16f_large tb_bin_decode_hiz_large
SLOW_TESTS += tb_partial_span_small tb_blend_advanced_rgba8_large tb_bin_corrupt_small
SLOW_TESTS += tb_rate_large tb_bin_abort_large tb_clip_large tb_malformed_large
SLOW_TESTS += tb_blend_rgba16f_large tb_clip_ears_large tb_scissor_large tb_return_stall_large
SLOW_TESTS += tb_bin_decode_small tb_clip_ears_small tb_bin_decode_hiz_small
SLOW_TESTS += tb_blend_rgb565_large tb_clear_elision_large tb_axi_outstanding_small
SLOW_TESTS += tb_partial_reset_large tb_bin_tail_small tb_blend_rgba8_large
SLOW_TESTS += tb_partial_error_large tb_release_abort_large tb_formats_large tb_clip_small
SLOW_TESTS += tb_blend_rgb10a2_large tb_identity_large raster_rate_large tb_backpressure_large
SLOW_TESTS += tb_blend_rate_large tb_clip_planes_large tb_partial_midway_small color_blend_large
SLOW_TESTS += tb_stray_draw_large tb_bin_abort_small tb_clip_planes_small

# Scenes that run only in make regress. Each feature keeps a scene in CI on both builds:
# partial renders in partial_midway, bin_decode, bin_tail, release_abort and rgba16f, the
# read-after-write hold in the AXI unit test (axi_random), the advanced equations in
# blend_advanced_rgba8 and the blending unit test, hierarchical Z in hiz_stall, hiz_late,
# hiz_reject, bin_decode_hiz and the _hiz runs of depth, stencil, reset and reverse_depth, and
# the random start state in smoke_random_start and reset_random_start.
REGRESS_ONLY += tb_partial_large tb_partial_small tb_axi_hold_small
REGRESS_ONLY += $(foreach format,rgb565 rgb10a2 rgba16f,tb_blend_advanced_$(format)_large \
  tb_blend_advanced_$(format)_small)
HIZ_REGRESS := list strip fan edges wmask sizes formats load malformed stretch lost bogus clip
HIZ_REGRESS += large reverse identity smoke backpressure
REGRESS_ONLY += $(foreach test,$(HIZ_REGRESS),tb_$(test)_hiz_large tb_$(test)_hiz_small)
REGRESS_ONLY += $(foreach test,depth backpressure,tb_$(test)_random_start_large \
  tb_$(test)_random_start_small)

# Seeded slivers clipped by the near plane and the guard band, about a third of
# them cut into ears. The regression runs more strips on more seeds.
$(eval $(call tb_test,clip_slivers,TESTS))
$(eval $(call tb_test,clip_slivers_long,LONG_TESTS))
$(foreach build,large small,\
  $(eval tb_clip_slivers_long_$(build)_ARGS := +TEST=clip_slivers \
    +NAME=tb_clip_slivers_long_$(build) +STRIPS=60 +TRIES=20000)\
  $(eval tb_clip_slivers_long_$(build)_SEEDS := $(shell seq 1 10))\
  $(eval tb_clip_slivers_long_$(build)_TIMEOUT := 3600))
# the large build's campaign took about 10 minutes at a load average of 60
tb_clip_slivers_large_TIMEOUT := 1200

# a stray DRAW after each pass's PASS_END, at every offset around the pass's last vertex
$(eval $(call tb_test,stray_draw,TESTS))
# 29 passes, which took the small build about 8 minutes at a load average of 60
# before the latencies were shortened
tb_stray_draw_large_TIMEOUT := 1200
tb_stray_draw_small_TIMEOUT := 1200

# Write-out's bandwidth on per-sample RGBA16F targets and the binner's rate on
# one-tile strips, both at memory latencies of 100 to 400 cycles
$(eval $(call tb_test,wout_rate,TESTS))
$(eval $(call tb_test,bin_rate,TESTS))
tb_wout_rate_large_TIMEOUT := 1800
tb_wout_rate_small_TIMEOUT := 1200
tb_bin_rate_large_TIMEOUT := 2400
tb_bin_rate_small_TIMEOUT := 2400
SLOW_TESTS += tb_bin_rate_large tb_bin_rate_small tb_wout_rate_large

# Every pair of surface kinds overlapping by one word, wrapping surfaces, and
# touching surfaces that render. The runs took 125 s (small) and 163 s (large)
# with their compiles beside one other job.
$(eval $(call tb_test,surfaces,TESTS))

# Closed meshes over the whole target through the guard band, the near and far planes and
# w = 0, with polygons cut incompletely. The regression runs more meshes on more seeds.
$(eval $(call tb_test,clip_mesh,TESTS))

# the corner ring of the mesh campaign alone, whose neighbours at its lower left corner once
# covered samples of their shared edge twice
$(eval $(call tb_test,corner_ring,TESTS))
$(eval $(call tb_test,clip_mesh_long,LONG_TESTS))
$(foreach build,large small,\
  $(eval tb_clip_mesh_long_$(build)_ARGS := +TEST=clip_mesh +NAME=tb_clip_mesh_long_$(build) \
    +MESHES=6 +FAILING=6 +TRIES=20000)\
  $(eval tb_clip_mesh_long_$(build)_SEEDS := $(shell seq 1 10))\
  $(eval tb_clip_mesh_long_$(build)_TIMEOUT := 3600))

# the vertex port's skid: aborts that meet it, the vertex wait limit at its boundary, and its rate
$(foreach test,vport_abort vport_limit vport_rate,$(eval $(call tb_test,$(test),TESTS)))

# Slots past a segment's count on 128 x 9 tiles, soft aborts in the final render, and the rate
# of setup and the rasterizer on one-quad triangles. The stale-slot pass on a zeroed pool, which
# renders all 1,152 tiles, took 94 s (large) and 61 s (small, 277,201 cycles) at a load average
# near 50. The wall-clock limits leave room for a machine twice as loaded.
$(foreach test,stale_slots final_abort setup_rate,$(eval $(call tb_test,$(test),TESTS)))
tb_stale_slots_large_TIMEOUT := 1200
tb_stale_slots_small_TIMEOUT := 900
# the large build's abort scene took 389 s at a load average near 100
tb_final_abort_large_TIMEOUT := 1200

# Triangles replayed after a pool release with a state version a draw, quads held at the dispatch
# port past the age limit and with quads_dispatched read during the stalls, and a one-cycle abort
# with vertices in the skid
HOLD_TESTS := replay_mask replay_depth replay_flags dispatch_age dispatch_count skid_abort
$(foreach test,$(HOLD_TESTS),$(eval $(call tb_test,$(test),TESTS)))
$(foreach test,$(HOLD_TESTS),$(foreach build,large small,\
  $(eval tb_$(test)_$(build)_ARGS += +WATCHDOG=$(if $(filter replay_%,$(test)),200000,100000))))
# the replay scenes run about 45,000 cycles with three spills
$(foreach test,replay_mask replay_depth replay_flags,\
  $(eval tb_$(test)_large_TIMEOUT := 900)$(eval tb_$(test)_small_TIMEOUT := 900))
# A state slot emptied and filled again between two requests of the parameter-buffer manager, a
# dispatch port that stops taking quads before a soft abort (after some returns, and with the
# dispatch FIFOs long full), bogus returns for quads that still wait for the port during stalls
# of 1.5 age limits, aborts of one to three cycles at the vertex skid, and soft aborts at the
# reloads and the target load of a partial render
$(foreach test,slot_reuse disp_stuck disp_stuck_full bogus_stall vport_abort_short partial_abort,\
  $(eval $(call tb_test,$(test),TESTS)))
tb_disp_stuck_full_large_ARGS := +TEST=disp_stuck +SETTLE=3000 +NAME=tb_disp_stuck_full_large
tb_disp_stuck_full_small_ARGS := +TEST=disp_stuck +SETTLE=3000 +NAME=tb_disp_stuck_full_small

# Every counter read at random through a pass with the dispatch port held, shader and memory
# latencies spread, the AXI channels stalling and partial renders, each read against its events
$(eval $(call tb_test,counter_lag,TESTS))
$(foreach build,large small,$(eval tb_counter_lag_$(build)_ARGS += +WATCHDOG=200000))
