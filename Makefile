ROOT := $(CURDIR)
BUILD := build
TOP := fsn_top
BUILDS := large small
MACRO_DIR := rtl/macro
JOBS ?= $(shell nproc)
SEED ?= 1
# a wall-clock limit per test, with a margin for a loaded machine; hangs are caught
# earlier by each testbench's cycle watchdog
TEST_TIMEOUT ?= 600
# every wall-clock limit of a run is multiplied by this
TIMEOUT_SCALE ?= 1

.DEFAULT_GOAL := all

include tools/tools.mk
include tools/synth.mk
include tools/eqcheck.mk
include tools/gate.mk
include syn/sta.mk
include pnr/units.mk
include tools/pnr.mk

# test registration
# A fragment appends its tests to TESTS and sets NAME_F and NAME_TOP for each.
# NAME_PRE, NAME_POST, NAME_ARGS, NAME_SEEDS and NAME_TIMEOUT are optional.
# With STOP_ON_FAILURE set, a test's seeds stop at the first that fails.
# NAME_POST runs in the test's folder after each passing seed, and its failure
# fails that seed.
# A registered test that is also named in REGRESS_ONLY runs in make regress and
# not in make test. Tests appended to LONG_TESTS count as both.
TESTS :=
REGRESS_ONLY :=
LONG_TESTS :=
SLOW_TESTS :=
include $(wildcard dv/unit/*/test.mk dv/tb/test.mk)
REGRESS_ONLY += $(LONG_TESTS)

# Tests named on the command line run as given, whichever set they belong to.
# Those named in SLOW_TESTS start first, in the order of that list, so that the longest runs
# do not end the set.
ifeq ($(origin TESTS),command line)
RUN_TESTS := $(TESTS)
else
RUN_TESTS := $(filter-out $(REGRESS_ONLY),$(TESTS))
endif
RUN_TESTS := $(filter $(RUN_TESTS),$(SLOW_TESTS)) $(filter-out $(SLOW_TESTS),$(RUN_TESTS))
REGRESS_TESTS := $(sort $(filter $(REGRESS_ONLY),$(TESTS) $(LONG_TESTS)))

.PHONY: all check lint lint-builds elab test regress model clean format format-check tools-check mutants
.PHONY: $(foreach step,lint verilator slang elab registers,$(addprefix $(step)-,$(BUILDS)))

all: check

check: lint elab test coverage formal mutants

# The checks of CI side by side under one job server, so that the runs of every
# target share the cores. Each target's output, exit code and processor time go to build/ci.
# The processor time counts only the processes that the target waited for.
CI_TARGETS := coverage test mutants formal lint elab

.PHONY: ci $(addprefix ci-,$(CI_TARGETS))
ci: $(addprefix ci-,$(CI_TARGETS))

$(addprefix ci-,$(CI_TARGETS)): ci-%:
	@mkdir -p $(BUILD)/ci; rm -f $(BUILD)/ci/$*.rc; start=$$(date +%s); \
	$(MAKE) --no-print-directory -k $* > $(BUILD)/ci/$*.log 2>&1; echo $$? > $(BUILD)/ci/$*.rc; \
	times > $(BUILD)/ci/$*.times; \
	echo "$* ended with exit $$(cat $(BUILD)/ci/$*.rc) after $$(( $$(date +%s) - start )) s," \
	  "processor time (user, system) $$(tail -n 1 $(BUILD)/ci/$*.times)"

# lint
lint: $(addprefix lint-,$(BUILDS)) lint-builds format-check

$(addprefix lint-,$(BUILDS)): lint-%: verilator-% slang-%

$(addprefix verilator-,$(BUILDS)): verilator-%:
	@mkdir -p $(BUILD)/lint/$*
	verilator --lint-only -Wall --Mdir $(BUILD)/lint/$* --top-module $(TOP)_$* \
	  -y $(MACRO_DIR) rtl/lint/verilator.vlt -f rtl/fsn_$*.f

$(addprefix slang-,$(BUILDS)): slang-%:
	slang --quiet --top $(TOP)_$* --error-limit 0 -Wextra -Werror \
	  -y $(MACRO_DIR) --libext .sv -f rtl/lint/slang.f -f rtl/fsn_$*.f

# fsn_top with each configuration, both in one compilation
lint-builds:
	@mkdir -p $(BUILD)/lint/builds
	verilator --lint-only -Wall --Mdir $(BUILD)/lint/builds --top-module fsn_builds \
	  -y $(MACRO_DIR) rtl/lint/verilator.vlt -f rtl/lint/fsn_builds.f
	slang --quiet --top fsn_builds --error-limit 0 -Wextra -Werror \
	  -y $(MACRO_DIR) --libext .sv -f rtl/lint/slang.f -f rtl/lint/fsn_builds.f

# elaboration check
elab: $(addprefix elab-,$(BUILDS))

$(addprefix elab-,$(BUILDS)): elab-%:
	$(call elab_cmd,rtl/fsn_$*.f,$(TOP)_$*)

# register bits of the elaborated design, by unit and by group of the units named in
# REGISTER_GROUPS, before synthesis removes the bits that nothing reads
REGISTER_GROUPS ?= u_top.u_cbe u_top.u_wout u_top.u_zs u_top.u_tsched
REGISTER_DEPTH ?= 4

$(addprefix registers-,$(BUILDS)): registers-%:
	@mkdir -p $(BUILD)/registers
	$(call flat_cmd,rtl/fsn_$*.f,$(TOP)_$*,$(BUILD)/registers/$*.v) > $(BUILD)/registers/$*.log 2>&1
	python3 syn/register_groups.py $(BUILD)/registers/$*.v $(REGISTER_DEPTH) $(REGISTER_GROUPS)

# tests
# Tests that fail today still run. Each is listed with its reason in the
# README's known issues, and its failure is reported there but not counted.
include dv/known_failures.mk

TEST_JOBS = $(if $(findstring jobserver,$(MAKEFLAGS)),,-j$(JOBS))

test:
	@mkdir -p $(BUILD)/test
	-@$(MAKE) --no-print-directory -k $(TEST_JOBS) $(addprefix run-,$(RUN_TESTS))
	@pass=0; fail=0; known=0; \
	if [ -z "$(strip $(RUN_TESTS))" ]; then echo "no test is registered"; fail=1; fi; \
	for t in $(sort $(RUN_TESTS)); do \
	  if [ ! -s $(BUILD)/test/$$t/result ]; then echo "FAIL $$t (no result)"; fail=$$((fail + 1)); continue; fi; \
	  p=$$(grep -c '^PASS ' $(BUILD)/test/$$t/result); \
	  f=$$(grep -c -v '^PASS ' $(BUILD)/test/$$t/result); \
	  if [ $$f -gt 0 ] && echo " $(KNOWN_FAILURES) " | grep -q " $$t "; then \
	    grep -v '^PASS ' $(BUILD)/test/$$t/result | sed 's/^FAIL/KNOWN ISSUE/'; \
	    known=$$((known + f)); f=0; \
	  else \
	    grep -v '^PASS ' $(BUILD)/test/$$t/result; \
	  fi; \
	  pass=$$((pass + p)); fail=$$((fail + f)); \
	done; \
	if [ $$known -gt 0 ]; then echo "$$known runs failed as listed in the known issues of the README"; fi; \
	echo "$$pass passed, $$fail failed"; \
	[ $$fail -eq 0 ]

# long scenes and further seeds, outside CI
regress:
	@$(MAKE) --no-print-directory test TESTS="$(REGRESS_TESTS)"

# the two sets, one name a line
.PHONY: list-tests list-regress
list-tests:
	@printf '%s\n' $(RUN_TESTS)

list-regress:
	@printf '%s\n' $(REGRESS_TESTS)

# The simulator runs in the folder of the test. Its file list is rewritten
# there with absolute paths, and nested lists are read in place.
define FLATTEN_AWK
function path(p) { return p ~ /^\// ? p : root "/" p }
function expand(list,    line, word, n, i, j, dirs, k, out) {
  if ((getline line < list) < 0) { print "cannot read " list > "/dev/stderr"; exit 1 }
  do {
    sub(/\/\/.*/, "", line)
    n = split(line, word)
    for (i = 1; i <= n; i++) {
      if (word[i] == "-f") {
        expand(path(word[++i]))
      } else if (word[i] ~ /^\+incdir\+/) {
        k = split(substr(word[i], 9), dirs, "+")
        out = "+incdir"
        for (j = 1; j <= k; j++) if (dirs[j] != "") out = out "+" path(dirs[j])
        print out
      } else if (word[i] ~ /^(-I|-y|-v)$$/) {
        print word[i]; print path(word[++i])
      } else if (word[i] ~ /^(-D|-U|-G)$$/) {
        print word[i]; print word[++i]
      } else if (word[i] ~ /^[-+]/) {
        print word[i]
      } else {
        print path(word[i])
      }
    }
  } while ((getline line < list) > 0)
  close(list)
}
BEGIN { expand(path(list)) }
endef
export FLATTEN_AWK

run-%:
	@dir=$(BUILD)/test/$*; timeout=$$(( $(or $($*_TIMEOUT),$(TEST_TIMEOUT)) * $(TIMEOUT_SCALE) )); \
	rm -rf $$dir; mkdir -p $$dir; \
	result() { echo "$$1" >> $$dir/result; echo "$$1"; }; \
	if [ -z "$($*_F)" ] || [ -z "$($*_TOP)" ]; then \
	  result "FAIL $* (no $*_F or $*_TOP)"; exit 0; \
	fi; \
	if ! awk -v root=$(ROOT) -v list=$($*_F) "$$FLATTEN_AWK" > $$dir/files.f; then \
	  result "FAIL $* (file list $($*_F))"; exit 0; \
	fi; \
	$(if $($*_PRE),if ! (cd $$dir && $($*_PRE)) > $$dir/pre.log 2>&1; then \
	  result "FAIL $* (preparation failed: $$dir/pre.log)"; exit 0; \
	fi;) \
	for seed in $(or $($*_SEEDS),$(SEED)); do \
	  log=$$dir/seed$$seed.log; start=$$(date +%s); \
	  (cd $$dir && timeout -k 10 $$timeout $(call sim_cmd,files.f,$($*_TOP),$$seed,$($*_ARGS))) > $$log 2>&1; \
	  rc=$$?; \
	  if [ $$rc -eq 124 ] || [ $$rc -eq 137 ]; then result "FAIL $* seed $$seed (time limit of $$timeout s)"; \
	  elif [ $$rc -ne 0 ]; then result "FAIL $* seed $$seed (exit $$rc, see $$log)"; \
	  elif ! grep -qx 'PASS $*' $$log; then result "FAIL $* seed $$seed (no PASS line, see $$log)"; \
	  $(if $($*_POST),elif ! (cd $$dir && $($*_POST)) > $$dir/post$$seed.log 2>&1; then \
	    result "FAIL $* seed $$seed (check after the run failed: $$dir/post$$seed.log)";) \
	  else result "PASS $* seed $$seed ($$(( $$(date +%s) - start )) s)"; fi; \
	  $(if $(STOP_ON_FAILURE),tail -n 1 $$dir/result | grep -q '^PASS ' || break;) \
	done

# protocol models
ifneq ($(wildcard dv/murphi/model.mk),)
include dv/murphi/model.mk
else
model:
	@echo "dv/murphi/model.mk is missing" >&2; exit 1
endif

# planted faults, run against the unit tests
include dv/mutants/mutants.mk

# proofs, outside CI for now
include dv/formal/formal.mk

# line and branch coverage
include dv/coverage/coverage.mk

# tools on PATH
tools-check:
	@for tool in verilator verilator_coverage slang verible-verilog-format sby yosys yosys-abc $(FLOW_TOOLS); do \
	  command -v $$tool > /dev/null || { echo "$$tool is not on PATH" >&2; exit 1; }; \
	done

# formatting
SV_SOURCES = $(sort $(shell find rtl dv -name '*.sv' -o -name '*.svh'))

format:
	@verible-verilog-format --inplace $(SV_SOURCES)

# --inplace is needed for a list of files and writes nothing under --verify
# a file that the formatter cannot parse is reported on stderr with exit 0, so that counts too
format-check:
	@out=$$(verible-verilog-format --verify --inplace $(SV_SOURCES) 2>&1); rc=$$?; \
	if [ -n "$$out" ]; then echo "$$out"; fi; \
	if [ $$rc -ne 0 ] || [ -n "$$out" ]; then echo "FAIL format-check" >&2; exit 1; fi

clean:
	rm -rf $(BUILD)
