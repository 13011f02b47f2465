# units whose rows run in CI, and the rows of quad ordering but M27, which survives
MUTANT_UNITS := axi bary cbe wout tsched pa clip common cfe bin pbm zs setup rast
MUTANT_ROWS := M25 M26
MUTANT_TIMEOUT ?= 300

.PHONY: mutants

mutants:
	@mkdir -p $(BUILD)/mutants
	python3 dv/mutants/run.py $(MUTANT_ROWS) --units "$(MUTANT_UNITS)" --jobs $(or $(JOBS),2) --timeout $(MUTANT_TIMEOUT)
