# units whose share of the mutant table runs in CI
MUTANT_UNITS := axi bary cbe wout tsched pa clip common cfe bin pbm
MUTANT_TIMEOUT ?= 300

.PHONY: mutants

mutants:
	@mkdir -p $(BUILD)/mutants
	python3 dv/mutants/run.py --units "$(MUTANT_UNITS)" --jobs $(or $(JOBS),2) --timeout $(MUTANT_TIMEOUT)
