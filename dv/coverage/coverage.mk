# line and branch coverage of rtl/ in Verilator

COVERAGE_GOAL := 90
COVERAGE_SEED ?= 1
COVERAGE_TIMEOUT ?= 1800
COVERAGE_DIR := $(BUILD)/coverage

# Top-level scenes run for coverage, each on both builds, the longest first. Every scene still
# runs in make test. A scene is kept here only if its run hit a line, branch or cover point of
# rtl/ that no other kept run hit, in a coverage run of a former set of 45 scenes on both builds
# (partial_midway, reset, fuzz and 15 more were dropped that way). The random-start runs are left
# out because their start state is an option of the simulator, the kept fuzz streams because
# their stream depends on the simulator's seed, and the known failures because only passing runs
# are merged. The surface scene was added without such a run, because it alone reaches every
# pair compare of the front end's surface check.
COVERAGE_TB := bin_corrupt bin_decode bin_tail rgba16f bin_abort blend_advanced_rgba8 clip
COVERAGE_TB += clip_ears blend_rgba16f scissor malformed clip_planes hiz_late release_abort
COVERAGE_TB += formats signature_abort backpressure partial_reset partial_error load lost
COVERAGE_TB += axi_errors stretch axi_write_error axi_read_error pool regs
COVERAGE_TB += return_stall surfaces
COVERAGE_TESTS := $(foreach test,$(COVERAGE_TB),tb_$(test)_large tb_$(test)_small)

VERILATOR_COVERAGE_FLAGS := --binary --timing --assert --coverage-line --coverage-user
VERILATOR_COVERAGE_FLAGS += --top-module tb_top -Wno-fatal --output-groups 0
VERILATOR_COVERAGE_FLAGS += -MAKEFLAGS "-k OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O1"

# Each build's runs start as soon as it is built. Under a make job server, as in make ci, Verilator
# leaves out its own job count and the C++ compile takes the server's slots instead.
COVERAGE_BUILD_JOBS ?= 2

.PHONY: coverage coverage-build coverage-runs coverage-report $(addprefix coverage-build-,$(BUILDS))

coverage-build: $(addprefix coverage-build-,$(BUILDS))

$(addprefix coverage-build-,$(BUILDS)): coverage-build-%:
	@dir=$(COVERAGE_DIR)/$*; mkdir -p $$dir; rm -f $$dir/built; start=$$(date +%s); \
	awk -v root=$(ROOT) -v list=dv/tb/tb_$*.f "$$FLATTEN_AWK" > $$dir/files.f || exit 1; \
	echo $(ROOT)/dv/coverage/fsn_cov_points.sv >> $$dir/files.f; \
	echo "verilating the $* build"; \
	verilator $(VERILATOR_COVERAGE_FLAGS) --build-jobs $(COVERAGE_BUILD_JOBS) --Mdir $$dir/obj \
	  -y $(ROOT)/$(MACRO_DIR) +libext+.sv -f $$dir/files.f > $$dir/build.log 2>&1 \
	  || { echo "FAIL coverage build $* (see $$dir/build.log)"; exit 1; }; \
	touch $$dir/built; echo "the $* build took $$(( $$(date +%s) - start )) s"

# Each run leaves coverage.dat, and a result line as the test target does.
coverage_run = $(patsubst coverage-run-%,%,$@)
define COVERAGE_RUN
@build=$(lastword $(subst _, ,$(coverage_run))); dir=$(COVERAGE_DIR)/run/$(coverage_run); \
rm -rf $$dir; mkdir -p $$dir; \
result() { echo "$$1" >> $$dir/result; echo "$$1"; }; \
seed=$(COVERAGE_SEED); log=$$dir/seed$$seed.log; start=$$(date +%s); \
$(if $(filter --%,$($(coverage_run)_ARGS)),result "FAIL $(coverage_run) (simulator options in its arguments)"; exit 0;) \
$(if $($(coverage_run)_PRE),if ! (cd $$dir && $($(coverage_run)_PRE)) > $$dir/pre.log 2>&1; then \
  result "FAIL $(coverage_run) (preparation failed: $$dir/pre.log)"; exit 0; \
fi;) \
args='$($(coverage_run)_ARGS)'; \
(cd $$dir && timeout -k 10 $$(( $(COVERAGE_TIMEOUT) * $(TIMEOUT_SCALE) )) $(ROOT)/$(COVERAGE_DIR)/$$build/obj/Vtb_top \
  +verilator+seed+$$seed +verilator+coverage+file+coverage.dat $$args) > $$log 2>&1; \
rc=$$?; seconds=$$(( $$(date +%s) - start )); \
if [ $$rc -eq 124 ] || [ $$rc -eq 137 ]; then result "FAIL $(coverage_run) seed $$seed (time limit of $$(( $(COVERAGE_TIMEOUT) * $(TIMEOUT_SCALE) )) s)"; \
elif [ $$rc -ne 0 ]; then result "FAIL $(coverage_run) seed $$seed (exit $$rc, see $$log)"; \
elif grep -q '^%Error' $$log; then result "FAIL $(coverage_run) seed $$seed (error in $$log)"; \
elif ! grep -qx 'PASS $(coverage_run)' $$log; then result "FAIL $(coverage_run) seed $$seed (no PASS line, see $$log)"; \
elif [ ! -s $$dir/coverage.dat ]; then result "FAIL $(coverage_run) seed $$seed (no coverage.dat)"; \
$(if $($(coverage_run)_POST),elif ! (cd $$dir && $($(coverage_run)_POST)) > $$dir/post.log 2>&1; then \
  result "FAIL $(coverage_run) seed $$seed (check after the run failed: $$dir/post.log)";) \
else result "PASS $(coverage_run) seed $$seed ($$seconds s)"; fi
endef

# COVERAGE_REUSE=1 runs on the builds left by an earlier make coverage.
coverage-run-%_large: $(if $(COVERAGE_REUSE),,coverage-build-large)
	$(COVERAGE_RUN)

coverage-run-%_small: $(if $(COVERAGE_REUSE),,coverage-build-small)
	$(COVERAGE_RUN)

coverage-runs: $(addprefix coverage-run-,$(COVERAGE_TESTS))

# Only passing runs are merged. A failure listed in the known failures is
# reported and its run left out of the figures, unless it ran out of time. A
# build that fails leaves its runs without a result, which fails the target.
coverage:
	@rm -rf $(COVERAGE_DIR)/run; mkdir -p $(COVERAGE_DIR)/run; date +%s > $(COVERAGE_DIR)/start
	-@$(MAKE) --no-print-directory -k $(TEST_JOBS) coverage-runs
	@$(MAKE) --no-print-directory coverage-report
	@echo "coverage took $$(( ($$(date +%s) - $$(cat $(COVERAGE_DIR)/start)) / 60 )) minutes with the builds"

coverage-report:
	@fail=0; \
	for t in $(COVERAGE_TESTS); do \
	  result=$(COVERAGE_DIR)/run/$$t/result; \
	  if [ ! -s $$result ]; then echo "FAIL $$t (no result)"; fail=$$((fail + 1)); continue; fi; \
	  if grep -q '^PASS ' $$result; then :; \
	  elif ! grep -q 'time limit' $$result && echo " $(KNOWN_FAILURES) " | grep -q " $$t "; then \
	    sed 's/^FAIL/KNOWN ISSUE/' $$result; \
	  else cat $$result; fail=$$((fail + 1)); fi; \
	done; \
	inputs=; \
	for build in $(BUILDS); do \
	  data=$$(for t in $(COVERAGE_TESTS); do case $$t in *_$$build) \
	    grep -qs '^PASS ' $(COVERAGE_DIR)/run/$$t/result && echo $(COVERAGE_DIR)/run/$$t/coverage.dat;; esac; done); \
	  if [ -z "$$data" ]; then echo "FAIL coverage of the $$build build (no passing run)"; exit 1; fi; \
	  verilator_coverage --write $(COVERAGE_DIR)/$$build.dat $$data || exit 1; \
	  inputs="$$inputs $$build=$(COVERAGE_DIR)/$$build.dat"; \
	done; \
	verilator_coverage --write $(COVERAGE_DIR)/merged.dat $(addprefix $(COVERAGE_DIR)/,$(addsuffix .dat,$(BUILDS))) || exit 1; \
	rm -rf $(COVERAGE_DIR)/annotate; \
	verilator_coverage --annotate $(COVERAGE_DIR)/annotate --annotate-min 1 \
	  $(COVERAGE_DIR)/merged.dat > /dev/null || exit 1; \
	python3 dv/coverage/report.py $$inputs --root $(ROOT) --goal $(COVERAGE_GOAL) \
	  --exclusions dv/coverage/exclusions.tsv --known "$(COVERAGE_KNOWN_MISSES)" \
	  > $(COVERAGE_DIR)/report.txt; report=$$?; \
	cat $(COVERAGE_DIR)/report.txt; \
	echo "$$fail coverage runs failed"; \
	[ $$fail -eq 0 ] && [ $$report -eq 0 ]
