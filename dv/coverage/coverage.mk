# line and branch coverage of rtl/ in Verilator

COVERAGE_GOAL := 90
COVERAGE_SEED ?= 1
COVERAGE_TIMEOUT ?= 1800
COVERAGE_DIR := $(BUILD)/coverage

# Top-level tests run for coverage, each on both builds, the longest first.
# The random-start tests are left out because their start state is an option
# of the simulator, tb_partial and tb_partial_span because they would double
# the run time, and the tests listed as known failures because only passing
# runs are merged, tb_axi_outstanding and tb_return_stall among them.
COVERAGE_TB := partial_midway partial_reset fuzz clip reset backpressure malformed
COVERAGE_TB += malformed_shifted stretch lost bogus axi_read_error axi_write_error
COVERAGE_TB += reverse reverse_depth identity large sizes formats load depth stencil
COVERAGE_TB += wmask edges smoke list strip fan pool dram_extreme regs
COVERAGE_TB += bin_abort bin_corrupt signature signature_frames signature_abort
COVERAGE_TB += clear_elision hiz_stall hiz_reject
COVERAGE_TB += axi_errors scissor clip_planes clip_ears short_draw release_abort
COVERAGE_TESTS := $(foreach test,$(COVERAGE_TB),tb_$(test)_large tb_$(test)_small)
# blending and RGBA16F on the small build, where their scenes pass
COVERAGE_TESTS += $(foreach test,blend_rgba8 blend_rgb565 blend_rgb10a2 blend_rgba16f rgba16f,tb_$(test)_small)

VERILATOR_COVERAGE_FLAGS := --binary --timing --assert --coverage-line --coverage-user
VERILATOR_COVERAGE_FLAGS += --top-module tb_top -Wno-fatal --output-groups 0
VERILATOR_COVERAGE_FLAGS += -MAKEFLAGS "-k OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O1"

.PHONY: coverage coverage-build coverage-report $(addprefix coverage-build-,$(BUILDS))

coverage-build: $(addprefix coverage-build-,$(BUILDS))

$(addprefix coverage-build-,$(BUILDS)): coverage-build-%:
	@dir=$(COVERAGE_DIR)/$*; mkdir -p $$dir; \
	awk -v root=$(ROOT) -v list=dv/tb/tb_$*.f "$$FLATTEN_AWK" > $$dir/files.f || exit 1; \
	echo $(ROOT)/dv/coverage/fsn_cov_points.sv >> $$dir/files.f; \
	echo "verilating the $* build"; \
	verilator $(VERILATOR_COVERAGE_FLAGS) --build-jobs $(JOBS) --Mdir $$dir/obj \
	  -y $(ROOT)/$(MACRO_DIR) +libext+.sv -f $$dir/files.f > $$dir/build.log 2>&1 \
	  || { echo "FAIL coverage build $* (see $$dir/build.log)"; exit 1; }

# Each run leaves coverage.dat, and a result line as the test target does.
coverage-run-%:
	@build=$(lastword $(subst _, ,$*)); dir=$(COVERAGE_DIR)/run/$*; \
	rm -rf $$dir; mkdir -p $$dir; \
	result() { echo "$$1" >> $$dir/result; echo "$$1"; }; \
	seed=$(COVERAGE_SEED); log=$$dir/seed$$seed.log; \
	$(if $(filter --%,$($*_ARGS)),result "FAIL $* (simulator options in its arguments)"; exit 0;) \
	args='$($*_ARGS)'; \
	(cd $$dir && timeout -k 10 $(COVERAGE_TIMEOUT) $(ROOT)/$(COVERAGE_DIR)/$$build/obj/Vtb_top \
	  +verilator+seed+$$seed +verilator+coverage+file+coverage.dat $$args) > $$log 2>&1; \
	rc=$$?; \
	if [ $$rc -eq 124 ] || [ $$rc -eq 137 ]; then result "FAIL $* seed $$seed (time limit of $(COVERAGE_TIMEOUT) s)"; \
	elif [ $$rc -ne 0 ]; then result "FAIL $* seed $$seed (exit $$rc, see $$log)"; \
	elif grep -q '^%Error' $$log; then result "FAIL $* seed $$seed (error in $$log)"; \
	elif ! grep -qx 'PASS $*' $$log; then result "FAIL $* seed $$seed (no PASS line, see $$log)"; \
	elif [ ! -s $$dir/coverage.dat ]; then result "FAIL $* seed $$seed (no coverage.dat)"; \
	$(if $($*_POST),elif ! (cd $$dir && $($*_POST)) > $$dir/post.log 2>&1; then \
	  result "FAIL $* seed $$seed (check after the run failed: $$dir/post.log)";) \
	else result "PASS $* seed $$seed"; fi

# Only passing runs are merged. A failure listed in the known failures is
# reported and its run left out of the figures.
coverage: coverage-build
	@date +%s > $(COVERAGE_DIR)/start; rm -rf $(COVERAGE_DIR)/run; mkdir -p $(COVERAGE_DIR)/run
	-@$(MAKE) --no-print-directory -k $(TEST_JOBS) $(addprefix coverage-run-,$(COVERAGE_TESTS))
	@$(MAKE) --no-print-directory coverage-report
	@echo "coverage took $$(( ($$(date +%s) - $$(cat $(COVERAGE_DIR)/start)) / 60 )) minutes after the builds"

coverage-report:
	@fail=0; data=; \
	for t in $(COVERAGE_TESTS); do \
	  result=$(COVERAGE_DIR)/run/$$t/result; \
	  if [ ! -s $$result ]; then echo "FAIL $$t (no result)"; fail=$$((fail + 1)); continue; fi; \
	  if grep -q '^PASS ' $$result; then data="$$data $(COVERAGE_DIR)/run/$$t/coverage.dat"; \
	  elif echo " $(KNOWN_FAILURES) " | grep -q " $$t "; then sed 's/^FAIL/KNOWN ISSUE/' $$result; \
	  else cat $$result; fail=$$((fail + 1)); fi; \
	done; \
	if [ -z "$$data" ]; then echo "FAIL coverage (no passing run)"; exit 1; fi; \
	verilator_coverage --write $(COVERAGE_DIR)/merged.dat $$data || exit 1; \
	rm -rf $(COVERAGE_DIR)/annotate; \
	verilator_coverage --annotate $(COVERAGE_DIR)/annotate --annotate-min 1 \
	  $(COVERAGE_DIR)/merged.dat > /dev/null || exit 1; \
	python3 dv/coverage/report.py $(COVERAGE_DIR)/merged.dat --root $(ROOT) --goal $(COVERAGE_GOAL) \
	  --exclusions dv/coverage/exclusions.tsv --known "$(COVERAGE_KNOWN_MISSES)" \
	  > $(COVERAGE_DIR)/report.txt; report=$$?; \
	cat $(COVERAGE_DIR)/report.txt; \
	echo "$$fail coverage runs failed"; \
	[ $$fail -eq 0 ] && [ $$report -eq 0 ]
