# equivalence of a unit's netlist with its RTL

EQ_DIR := $(BUILD)/eq
EQ_THREADS ?= 2
EQ_BUDGET ?= 3600
# The macros are black boxes of the reference, and their libraries give their
# pins to both designs and to the stages. A boxes file beside the reference
# would clash with those libraries.
EQ_LIBS = $(SYNTH_CELL_LIBS) $(SYNTH_MACRO_LIBS)

# A routed netlist is given as NETLIST, with NETLIST_TOP where its top is not
# the synthesized one. The unit is still synthesized, for the inner stages that
# guide the search.
NETLIST ?=
NETLIST_TOP ?=

# The unit is built at the configuration that pnr/units.mk gives its layout, so
# that a routed netlist always meets the RTL it was laid out from. A unit with
# no layout configuration is taken from the build of SYNTH_UNIT_BUILD, and a
# routed netlist of such a unit is refused.
EQ_NAME = $(patsubst fsn_%,%,$(UNIT))
EQ_CFG = $(or $(PNR_CFG_$(EQ_NAME)),$(SYNTH_CFG_$(SYNTH_UNIT_BUILD)))
EQ_RUN = eq_$(UNIT)
EQ_LIST = $(SYNTH_DIR)/tops/$(UNIT)_eq.f

# Filler, tap and decap cells have no function, so they are dropped from a
# routed netlist.
EQ_PHYSICAL_CELLS := 'TAPCELL*', 'FILLER*', 'DECAP*'

EQ_MACRO_BOXES = $(foreach model,$(MACRO_MODELS),--blackbox $(basename $(notdir $(model))))

# cell instances of a netlist, without the physical cells and the instances of
# its own modules
EQ_COUNT_CELLS = awk 'FNR == NR { if ($$1 == "module") { sub(/\(.*/, "", $$2); own[$$2] = 1 } next } \
  /^ *[A-Za-z_][A-Za-z0-9_$$]* +[^ ]+ +\(/ && $$1 != "module" && !($$1 in own) && \
  $$1 !~ /^(TAPCELL|FILLER|DECAP)/ { n++ } END { print n + 0 }'

.PHONY: eqcheck eqcheck-commit eqcheck-synth

# unit top and synthesis at the configuration, with the inner stages kept
eqcheck-synth:
	@mkdir -p $(SYNTH_DIR)/tops
	python3 syn/unit_top.py rtl/$(EQ_NAME)/$(UNIT).sv $(EQ_CFG) $(SYNTH_DIR)/tops/$(UNIT)_eq.sv
	@printf -- '-f rtl/fsn_rtl.f\n$(SYNTH_DIR)/tops/$(UNIT)_eq.sv\n' > $(EQ_LIST)
	$(call synth_run,$(EQ_RUN),$(UNIT)_unit,$(EQ_LIST),$(UNIT),$(SYNTH_UNIT_SDC))

# make eqcheck UNIT=fsn_NAME [NETLIST=FILE NETLIST_TOP=TOP]
eqcheck:
	@[ -n "$(UNIT)" ] || { echo "give UNIT=fsn_NAME" >&2; exit 1; }
	@rm -rf $(EQ_DIR)/$(UNIT)
	@[ -n "$(EQ_CFG)" ] || { echo "no configuration for $(UNIT)" >&2; exit 1; }
	@[ -z "$(NETLIST)" ] || [ -n "$(PNR_CFG_$(EQ_NAME))" ] || \
	  { echo "$(UNIT) has no layout configuration in pnr/units.mk" >&2; exit 1; }
	@[ -z "$(NETLIST)" ] || [ -s "$(NETLIST)" ] || { echo "no netlist $(NETLIST)" >&2; exit 1; }
	@mkdir -p $(EQ_DIR)/$(UNIT)/in
	-@$(MAKE) --no-print-directory eqcheck-synth UNIT=$(UNIT) SYNTH_STAGES=$(abspath $(EQ_DIR))/$(UNIT)/stages
	@[ -s $(SYNTH_DIR)/$(EQ_RUN)/netlist.v ] && [ -s $(EQ_DIR)/$(UNIT)/stages/ladder.txt ] || \
	  { echo "synthesis of $(UNIT) left no netlist or stages" >&2; exit 1; }
	@dir=$(EQ_DIR)/$(UNIT); \
	top=$(UNIT)_unit; \
	gatesyn ref --top $$top --lib $(word 1,$(EQ_LIBS)) $(EQ_MACRO_BOXES) --hierarchical \
	  -o $$dir/in/ref.v --findings $$dir/findings.txt -f $(EQ_LIST) $(MACRO_MODELS) > $$dir/ref.log 2>&1 || \
	  { cat $$dir/ref.log; echo "no reference for $$top" >&2; exit 1; }; \
	if [ -n "$(NETLIST)" ]; then \
	  cp $(NETLIST) $$dir/in/net.v; kind=routed; cells=$$($(EQ_COUNT_CELLS) $$dir/in/net.v $$dir/in/net.v); \
	else \
	  cp $(SYNTH_DIR)/$(EQ_RUN)/netlist.v $$dir/in/net.v; kind=synthesized; \
	  cells=$$(awk '$$1 == "cells" { print $$2 }' $(SYNTH_DIR)/$(EQ_RUN)/summary.txt); \
	fi; \
	if grep -q '^\(x\|undriven\|full_case\|parallel_case\) ' $$dir/findings.txt; then xs=dont_care; else xs=free; fi; \
	{ echo "input_paths:"; \
	  echo "  - in/ref.v"; \
	  echo "  - in/net.v"; \
	  echo "verilog_design1_top: $$top"; \
	  echo "verilog_design2_top: $(or $(NETLIST_TOP),$$top)"; \
	  echo "liberty_files: [$(subst $(SYNTH_SPACE),$(SYNTH_COMMA) ,$(strip $(EQ_LIBS)))]"; \
	  echo "mode: replace"; \
	  echo "golden_x: $$xs"; \
	  echo "coarse_cells: true"; \
	  echo "clock: [clk_i]"; \
	  echo "hints: [stages]"; \
	  $(if $(NETLIST),echo "ignored_cells: [$(EQ_PHYSICAL_CELLS)]";) \
	  echo "threads: $(EQ_THREADS)"; \
	  echo "budget_wall_s: $(EQ_BUDGET)"; \
	  echo "report_json: report.json"; \
	  echo "log_file: eqcheck.log"; } > $$dir/job.yaml; \
	start=$$(date +%s); \
	( cd $$dir && eqcheck --config job.yaml > out.txt 2>&1 ); rc=$$?; \
	seconds=$$(( $$(date +%s) - start )); \
	grep -h 'Verdict:' $$dir/out.txt || tail -n 5 $$dir/out.txt; \
	case $$rc in 0) verdict=equivalent;; 2) verdict=undecided;; *) verdict=failed;; esac; \
	echo "$(UNIT) $(EQ_CFG) $$kind cells $$cells $$verdict exit $$rc after $$seconds s" | tee $$dir/result; \
	[ $$rc -eq 0 ]

# A netlist laid out from another commit is checked against the RTL and the
# layout configuration of that commit, in a copy of its tree with this file in
# place of its own, e.g. make eqcheck-commit COMMIT=HASH UNIT=fsn_NAME NETLIST=FILE.
# Each unit has a copy of its own, so that runs of several units can overlap.
eqcheck-commit:
	@[ -n "$(COMMIT)" ] && [ -n "$(UNIT)" ] || { echo "give COMMIT=HASH UNIT=fsn_NAME" >&2; exit 1; }
	@tree=$(EQ_DIR)/tree/$(UNIT)-$$(git rev-parse --short $(COMMIT)) && rm -rf $$tree && mkdir -p $$tree && \
	git archive $(COMMIT) | tar -x -C $$tree && cp tools/eqcheck.mk $$tree/tools/eqcheck.mk && \
	$(MAKE) --no-print-directory -C $$tree eqcheck UNIT=$(UNIT) \
	  $(if $(NETLIST),NETLIST=$(abspath $(NETLIST))) $(if $(NETLIST_TOP),NETLIST_TOP=$(NETLIST_TOP)) \
	  SYNTH_THREADS=$(SYNTH_THREADS) EQ_THREADS=$(EQ_THREADS) EQ_BUDGET=$(EQ_BUDGET)
