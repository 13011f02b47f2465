# units whose rows run in CI
MUTANT_UNITS := axi bary cbe wout tsched pa clip common cfe bin pbm qord zs setup rast
MUTANT_ROWS :=
MUTANT_TIMEOUT ?= 600
# set to write dv/mutants/results.tsv from the run
MUTANT_RECORD ?=

.PHONY: mutants

mutants:
	@mkdir -p $(BUILD)/mutants
	python3 dv/mutants/run.py $(MUTANT_ROWS) --units "$(MUTANT_UNITS)" --jobs $(or $(JOBS),2) --timeout $(MUTANT_TIMEOUT) $(if $(MUTANT_RECORD),--record)
