# units whose share of the mutant table runs in CI
MUTANT_UNITS := axi bary cbe wout tsched pa clip common cfe pbm
# rows of units whose share is partly in CI: M27, M30 and M34 survive and wait for a proof,
# and M35 survives the top-level test that aborts with a pool release pending
MUTANT_ROWS := M22 M31 M25 M26 M28 M29
MUTANT_TIMEOUT ?= 300

.PHONY: mutants

mutants:
	@mkdir -p $(BUILD)/mutants
	python3 dv/mutants/run.py $(MUTANT_ROWS) --units "$(MUTANT_UNITS)" --jobs $(or $(JOBS),2) --timeout $(MUTANT_TIMEOUT)
