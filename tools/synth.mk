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
# The least-period run frees the period, and 1% of it is worth this many % of area.
SYNTH_TRADEOFF := 100
# The whole builds free the period with the clock of their SDC as its floor, at the
# trade-off that the synthesis manual gives for aiming at a period.
SYNTH_PERIOD := $(shell sed -n 's/^set clock_period \([0-9.]*\).*/\1/p' $(SYNTH_SDC))
SYNTH_FLOOR_TRADEOFF := 3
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

# gatesyn tools/synth.tcl TOP LIST SDC OUT THREADS KEEP LIB.., called as
# synth_run RUN TOP LIST KEEP SDC [TRADEOFF] [FLOOR]
# The first library sets the time unit, so the cells come before the macros.
# The slack that decides is the one of the closing note FLOW-040, which times
# the whole with an estimate of the buffers, wires and clock tree of layout. The
# script also fails on a negative slack of its own estimate. With a trade-off the
# note gives the least period instead, which is reported and decides nothing, and
# the run fails only when the note or the estimate is missing. With a floor the
# period is freed down to the floor: the run fails when the period of the estimate,
# which the note rounds to whole picoseconds, is above the floor or the estimate's
# slack at that period is negative.
define synth_run
	@rm -rf $(SYNTH_DIR)/$(1); mkdir -p $(SYNTH_DIR)/$(1)
	@[ -n "$(FLOW_HOME)" ] || { echo "FLOW_HOME is not set" >&2; exit 1; }
	@echo "synthesis of $(2) from $(3) in $(SYNTH_DIR)/$(1)"
	@dir=$(SYNTH_DIR)/$(1); \
	TMPDIR=/tmp SYNTH_STAGES=$(SYNTH_STAGES) SYNTH_TRADEOFF=$(or $(6),$(if $(7),$(SYNTH_FLOOR_TRADEOFF))) \
	  SYNTH_FLOOR=$(7) timeout $(SYNTH_TIMEOUT) \
	  gatesyn tools/synth.tcl $(2) $(3) $(5) \
	  $$dir $(SYNTH_THREADS) $(4) $(SYNTH_CELL_LIBS) $(SYNTH_MACRO_LIBS) > $$dir/log 2>&1; \
	rc=$$?; \
	note=$$(grep -h '\[FLOW-040\]' $$dir/log | tail -n 1); \
	grep -h 'FLOW-04[026]\|^synth:\|ERROR' $$dir/log; \
	if [ -n "$(7)" ]; then \
	  period=$$(sed -n '1s/^Module [^:]*: period \([0-9.]*\),.*/\1/p' $$dir/estimate.txt 2>/dev/null); \
	  slack=$$(awk '$$1 == "estimate_slack" { print $$2 }' $$dir/summary.txt 2>/dev/null); \
	  if [ -z "$$period" ] || [ -z "$$slack" ]; then echo "no period or slack in $$dir" >&2; rc=1; \
	  else echo "period $$period" >> $$dir/summary.txt; echo "slack $$slack" >> $$dir/summary.txt; \
	    if awk -v p=$$period -v f=$(7) 'BEGIN { exit !(p > f) }'; then \
	      echo "synth: $(2) reaches $$period ps, above the clock of $(7) ps" >&2; rc=1; fi; \
	    case "$$slack" in -*) rc=1;; esac; fi; \
	elif [ -n "$(6)" ]; then \
	  period=$$(echo "$$note" | sed -n 's/.* the period comes to \([0-9.]*\) ps.*/\1/p'); \
	  if [ -z "$$period" ]; then echo "no period in $$dir/log" >&2; rc=1; \
	  else echo "period $$period" >> $$dir/summary.txt; \
	    python3 tools/estimate_paths.py $$dir/estimate.txt 16 > $$dir/worst.txt || rc=1; fi; \
	else \
	  slack=$$(echo "$$note" | sed -n -e 's/.* is met with \([0-9.]*\) ps to spare.*/\1/p' \
	    -e 's/.* is missed by \([0-9.]*\) ps.*/-\1/p'); \
	  if [ -z "$$slack" ]; then echo "no clock figure in $$dir/log" >&2; rc=1; \
	  else echo "slack $$slack" >> $$dir/summary.txt; \
	    case "$$slack" in -*) rc=1;; esac; fi; \
	fi; \
	echo $$rc > $$dir/status; \
	exit $$rc
endef

.PHONY: synth synth-units synth-unit synth-table synth-paths
.PHONY: synth-least synth-least-unit synth-least-table
.PHONY: $(addprefix synth-,$(BUILDS)) $(addprefix synth-fsn_,$(SYNTH_UNITS))
.PHONY: $(addprefix synth-least-,$(BUILDS)) $(addprefix synth-least-fsn_,$(SYNTH_UNITS))

synth:
	-@$(MAKE) --no-print-directory -k $(addprefix synth-,$(BUILDS)) $(addprefix synth-fsn_,$(SYNTH_UNITS))
	@$(MAKE) --no-print-directory synth-table SYNTH_RUNS="$(BUILDS) $(addprefix fsn_,$(SYNTH_UNITS))"

# The least periods of the builds are a report and decide nothing about the clock.
synth-least:
	-@$(MAKE) --no-print-directory -k $(addprefix synth-least-,$(BUILDS))
	@$(MAKE) --no-print-directory synth-least-table SYNTH_RUNS="$(addprefix least_,$(BUILDS))"

synth-units:
	-@$(MAKE) --no-print-directory -k $(addprefix synth-fsn_,$(SYNTH_UNITS))
	@$(MAKE) --no-print-directory synth-table SYNTH_RUNS="$(addprefix fsn_,$(SYNTH_UNITS))"

# whole builds, with the unit borders kept for the figures of each unit
$(addprefix synth-,$(BUILDS)): synth-%:
	@rm -rf $(SYNTH_DIR)/$*
	@[ -n "$(SYNTH_PERIOD)" ] && [ "$(words $(SYNTH_PERIOD))" = 1 ] && \
	  grep -q '^create_clock .*-period \$$clock_period ' $(SYNTH_SDC) || \
	  { echo "no single clock period in $(SYNTH_SDC) that create_clock takes" >&2; exit 1; }
	$(call synth_run,$*,$(TOP)_$*,rtl/fsn_$*.f,$(SYNTH_KEEP),$(SYNTH_SDC),,$(SYNTH_PERIOD))

# least period of a whole build, e.g. make synth-least-small, into build/synth/least_small
$(addprefix synth-least-,$(BUILDS)): synth-least-%:
	$(call synth_run,least_$*,$(TOP)_$*,rtl/fsn_$*.f,$(SYNTH_KEEP),$(SYNTH_SDC),$(SYNTH_TRADEOFF))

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

# least period of one unit under the unit budgets, e.g. make synth-least-unit UNIT=fsn_pa, into
# build/synth/least_fsn_pa
synth-least-unit:
	@[ -n "$(UNIT)" ] || { echo "give UNIT=fsn_NAME" >&2; exit 1; }
	@$(MAKE) --no-print-directory synth-least-$(UNIT)

# A unit takes the build's struct types as type parameters, so it is built
# under a top of its own that syn/unit_top.py writes from its ports.
SYNTH_CFG_large := FSN_CFG_LARGE
SYNTH_CFG_small := FSN_CFG_SMALL

define synth_unit_top
	@mkdir -p $(SYNTH_DIR)/tops
	python3 syn/unit_top.py rtl/$(1)/fsn_$(1).sv $(SYNTH_CFG_$(SYNTH_UNIT_BUILD)) $(SYNTH_DIR)/tops/fsn_$(1)_unit.sv
	@printf -- '-f rtl/fsn_$(SYNTH_UNIT_BUILD).f\n$(SYNTH_DIR)/tops/fsn_$(1)_unit.sv\n' > $(SYNTH_DIR)/tops/fsn_$(1).f
endef

$(addprefix synth-fsn_,$(SYNTH_UNITS)): synth-fsn_%:
	@rm -rf $(SYNTH_DIR)/fsn_$*
	$(call synth_unit_top,$*)
	$(call synth_run,fsn_$*,fsn_$*_unit,$(SYNTH_DIR)/tops/fsn_$*.f,fsn_$*,$(SYNTH_UNIT_SDC))

$(addprefix synth-least-fsn_,$(SYNTH_UNITS)): synth-least-fsn_%:
	@rm -rf $(SYNTH_DIR)/least_fsn_$*
	$(call synth_unit_top,$*)
	$(call synth_run,least_fsn_$*,fsn_$*_unit,$(SYNTH_DIR)/tops/fsn_$*.f,fsn_$*,$(SYNTH_UNIT_SDC),$(SYNTH_TRADEOFF))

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

# One line a least-period run and its latest path. A run that left no period counts as failed.
synth-least-table:
	@fail=0; row='%-16s %9s %9s %11s %8s  %-6s %s\n'; \
	printf "$$row" run cells registers area period result "latest path"; \
	for run in $(SYNTH_RUNS); do \
	  dir=$(SYNTH_DIR)/$$run; \
	  value() { awk -v key=$$1 '$$1 == key { print $$2 }' $$dir/summary.txt 2>/dev/null; }; \
	  if [ "$$(cat $$dir/status 2>/dev/null)" = 0 ] && [ -n "$$(value period)" ]; then result=done; \
	  else result=FAIL; fail=1; fi; \
	  latest=$$(awk '$$1 == "worst_path" { $$1 = ""; print substr($$0, 2) }' $$dir/summary.txt 2>/dev/null); \
	  printf "$$row" $$run "$$(value cells)" "$$(value registers)" "$$(value area)" "$$(value period)" \
	    $$result "$$latest"; \
	done; \
	[ $$fail -eq 0 ]
