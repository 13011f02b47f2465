# synthesis

SYNTH_DIR := $(BUILD)/synth
SYNTH_SDC := syn/fsn.sdc
SYNTH_UNIT_SDC := syn/fsn_unit.sdc
SYNTH_THREADS ?= $(JOBS)
SYNTH_UNITS := cfe pa clip bin pbm tsched setup rast qord zs bary cbe wout axi
SYNTH_UNIT_BUILD ?= large
SYNTH_TIMEOUT ?= 3600
# a folder for the inner stages of a run, which the equivalence check reads
SYNTH_STAGES ?=
SYNTH_EMPTY :=
SYNTH_SPACE := $(SYNTH_EMPTY) $(SYNTH_EMPTY)
SYNTH_COMMA := ,
SYNTH_KEEP := $(subst $(SYNTH_SPACE),$(SYNTH_COMMA),$(addprefix fsn_,$(SYNTH_UNITS)))

# slow corner, regular threshold voltage
SYNTH_LIB_DIR = $(FLOW_HOME)/platforms/asap7/lib/NLDM
SYNTH_CELL_LIBS = $(addprefix $(SYNTH_LIB_DIR)/asap7sc7p5t_, \
  AO_RVT_SS_nldm_211120.lib.gz \
  INVBUF_RVT_SS_nldm_220122.lib.gz \
  OA_RVT_SS_nldm_211120.lib.gz \
  SEQ_RVT_SS_nldm_220123.lib \
  SIMPLE_RVT_SS_nldm_211120.lib.gz)
SYNTH_MACRO_LIBS = $(foreach model,$(MACRO_MODELS),$(SYNTH_LIB_DIR)/$(basename $(notdir $(model))).lib)

# gatesyn tools/synth.tcl TOP LIST SDC OUT THREADS KEEP LIB.., called as synth_run RUN TOP LIST KEEP SDC
# The first library sets the time unit, so the cells come before the macros.
# The slack that decides is the one of the closing note FLOW-040, which times
# the whole with an estimate of the buffers, wires and clock tree of layout. The
# script also fails on a negative slack of its own estimate.
define synth_run
	@[ -n "$(FLOW_HOME)" ] || { echo "FLOW_HOME is not set" >&2; exit 1; }
	@rm -rf $(SYNTH_DIR)/$(1); mkdir -p $(SYNTH_DIR)/$(1)
	@echo "synthesis of $(2) from $(3) in $(SYNTH_DIR)/$(1)"
	@dir=$(SYNTH_DIR)/$(1); \
	TMPDIR=/tmp SYNTH_STAGES=$(SYNTH_STAGES) timeout $(SYNTH_TIMEOUT) gatesyn tools/synth.tcl $(2) $(3) $(5) \
	  $$dir $(SYNTH_THREADS) $(4) $(SYNTH_CELL_LIBS) $(SYNTH_MACRO_LIBS) > $$dir/log 2>&1; \
	rc=$$?; \
	note=$$(grep -h '\[FLOW-040\]' $$dir/log | tail -n 1); \
	slack=$$(echo "$$note" | sed -n -e 's/.* is met with \([0-9.]*\) ps to spare.*/\1/p' \
	  -e 's/.* is missed by \([0-9.]*\) ps.*/-\1/p'); \
	grep -h 'FLOW-04[026]\|^synth:\|ERROR' $$dir/log; \
	if [ -z "$$slack" ]; then echo "no clock figure in $$dir/log" >&2; rc=1; \
	else echo "slack $$slack" >> $$dir/summary.txt; \
	  case "$$slack" in -*) rc=1;; esac; fi; \
	echo $$rc > $$dir/status; \
	exit $$rc
endef

.PHONY: synth synth-units synth-unit synth-table synth-paths
.PHONY: $(addprefix synth-,$(BUILDS)) $(addprefix synth-fsn_,$(SYNTH_UNITS))

synth:
	-@$(MAKE) --no-print-directory -k $(addprefix synth-,$(BUILDS)) $(addprefix synth-fsn_,$(SYNTH_UNITS))
	@$(MAKE) --no-print-directory synth-table SYNTH_RUNS="$(BUILDS) $(addprefix fsn_,$(SYNTH_UNITS))"

synth-units:
	-@$(MAKE) --no-print-directory -k $(addprefix synth-fsn_,$(SYNTH_UNITS))
	@$(MAKE) --no-print-directory synth-table SYNTH_RUNS="$(addprefix fsn_,$(SYNTH_UNITS))"

# whole builds, with the unit borders kept for the figures of each unit
$(addprefix synth-,$(BUILDS)): synth-%:
	$(call synth_run,$*,$(TOP)_$*,rtl/fsn_$*.f,$(SYNTH_KEEP),$(SYNTH_SDC))

# the latest paths of a run's estimate, at most four of each kind, with the units at their ends,
# e.g. make synth-paths RUN=large
synth-paths:
	@[ -n "$(RUN)" ] || { echo "give RUN=large, small or fsn_NAME" >&2; exit 1; }
	python3 tools/estimate_paths.py $(SYNTH_DIR)/$(RUN)/estimate.txt 16 | tee $(SYNTH_DIR)/$(RUN)/worst.txt

# one unit under the port budgets of a unit, e.g. make synth-unit UNIT=fsn_tsched, and with
# SYNTH_UNIT_SDC=syn/fsn_unit_margin.sdc for the margin check
synth-unit:
	@[ -n "$(UNIT)" ] || { echo "give UNIT=fsn_NAME" >&2; exit 1; }
	@$(MAKE) --no-print-directory synth-$(UNIT)

# A unit takes the build's struct types as type parameters, so it is built
# under a top of its own that syn/unit_top.py writes from its ports.
SYNTH_CFG_large := FSN_CFG_LARGE
SYNTH_CFG_small := FSN_CFG_SMALL

$(addprefix synth-fsn_,$(SYNTH_UNITS)): synth-fsn_%:
	@mkdir -p $(SYNTH_DIR)/tops
	python3 syn/unit_top.py rtl/$*/fsn_$*.sv $(SYNTH_CFG_$(SYNTH_UNIT_BUILD)) $(SYNTH_DIR)/tops/fsn_$*_unit.sv
	@printf -- '-f rtl/fsn_$(SYNTH_UNIT_BUILD).f\n$(SYNTH_DIR)/tops/fsn_$*_unit.sv\n' > $(SYNTH_DIR)/tops/fsn_$*.f
	$(call synth_run,fsn_$*,fsn_$*_unit,$(SYNTH_DIR)/tops/fsn_$*.f,fsn_$*,$(SYNTH_UNIT_SDC))

# One line a run, and below a whole build one line a unit. A run that left no
# summary or exit status counts as failed.
synth-table:
	@fail=0; row='%-14s %9s %9s %11s %7s  %s\n'; \
	printf "$$row" run cells registers area slack result; \
	for run in $(SYNTH_RUNS); do \
	  dir=$(SYNTH_DIR)/$$run; \
	  if [ "$$(cat $$dir/status 2>/dev/null)" = 0 ]; then result=met; \
	  else result="FAIL (see $$dir/log)"; fail=1; fi; \
	  if [ ! -s $$dir/summary.txt ]; then \
	    printf "$$row" $$run - - - - "$$result"; continue; \
	  fi; \
	  value() { awk -v key=$$1 '$$1 == key { print $$2 }' $$dir/summary.txt; }; \
	  printf "$$row" $$run $$(value cells) $$(value registers) $$(value area) \
	    "$$(value slack)" "$$result"; \
	  if [ -s $$dir/units.txt ] && [ $$(wc -l < $$dir/units.txt) -gt 1 ]; then \
	    while read unit cells registers area; do \
	      printf "$$row" "  $$unit" $$cells $$registers $$area "" ""; \
	    done < $$dir/units.txt; \
	  fi; \
	done; \
	[ $$fail -eq 0 ]
