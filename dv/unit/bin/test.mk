# binner and parameter-buffer manager
BIN_TESTS := bin_list bin_block bin_random bin_partial bin_partial_big bin_partial_tight bin_partial_strip bin_partial_state bin_partial_abort bin_abort bin_pingpong \
  bin_strip bin_strip_fast bin_pair
BIN_TESTS += $(addsuffix _small,$(BIN_TESTS))
TESTS += $(BIN_TESTS)

$(foreach t,$(BIN_TESTS),$(eval $(t)_F := dv/unit/bin/bin.f))
$(foreach t,$(BIN_TESTS),$(eval $(t)_TOP := bin_tb))
$(foreach t,$(BIN_TESTS),$(eval $(t)_ARGS := +test=$(t)))

$(foreach t,$(filter %_small,$(BIN_TESTS)),$(eval $(t)_F := dv/unit/bin/bin_small.f))

# binner workload at the memory latency of the budgets, 32 writes outstanding per client
BIN_SLOW_MEMORY := +write_min=100 +write_max=400 +read_min=100 +read_max=400 +write_cap=32 \
  +read_cap=16 +ready_percent=100
BIN_FAST_MEMORY := +write_min=10 +write_max=30 +read_min=5 +read_max=20 +write_cap=64 \
  +read_cap=16 +ready_percent=100
bin_strip_ARGS := +test=bin_strip +bands=4 +layers=2 $(BIN_SLOW_MEMORY)
bin_strip_small_ARGS := +test=bin_strip_small +bands=3 +layers=1 $(BIN_SLOW_MEMORY)
bin_pair_ARGS := +test=bin_pair +bands=4 +layers=2 $(BIN_SLOW_MEMORY)
bin_pair_small_ARGS := +test=bin_pair_small +bands=3 +layers=1 $(BIN_SLOW_MEMORY)
bin_strip_fast_ARGS := +test=bin_strip_fast +bands=4 +layers=2 $(BIN_FAST_MEMORY)
bin_strip_fast_small_ARGS := +test=bin_strip_fast_small +bands=3 +layers=1 $(BIN_FAST_MEMORY)

# the binner through the AXI master, with late writes and early reads at the AXI port
TESTS += bin_axi_hold bin_axi_hold_small bin_axi_cut bin_axi_cut_small
bin_axi_cut_F := dv/unit/bin/bin_axi.f
bin_axi_cut_small_F := dv/unit/bin/bin_axi_small.f
bin_axi_cut_TOP := bin_tb
bin_axi_cut_small_TOP := bin_tb
bin_axi_cut_ARGS := +test=bin_axi_cut +write_min=20 +write_max=80
bin_axi_cut_small_ARGS := +test=bin_axi_cut_small +write_min=20 +write_max=80
bin_axi_hold_F := dv/unit/bin/bin_axi.f
bin_axi_hold_small_F := dv/unit/bin/bin_axi_small.f
bin_axi_hold_TOP := bin_tb
bin_axi_hold_small_TOP := bin_tb
bin_axi_hold_ARGS := +test=bin_axi_hold
bin_axi_hold_small_ARGS := +test=bin_axi_hold_small

# the same tests on copies without the read holds, which must fail
.PHONY: bin-without
bin-without:
	python3 dv/unit/bin/without.py
