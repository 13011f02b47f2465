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
# guide the search. EQ_LIST and EQ_TOP name the RTL that the layout was built
# from, where that is not the unit under its own top.
NETLIST ?=
NETLIST_TOP ?=
EQ_LIST ?=
EQ_TOP ?=

# Filler, tap and decap cells have no function, so they are dropped from a
# routed netlist.
EQ_PHYSICAL_CELLS := 'TAPCELL*', 'FILLER*', 'DECAP*'

EQ_MACRO_BOXES = $(foreach model,$(MACRO_MODELS),--blackbox $(basename $(notdir $(model))))

.PHONY: eqcheck

# make eqcheck UNIT=fsn_NAME [NETLIST=FILE NETLIST_TOP=TOP]
eqcheck:
	@[ -n "$(UNIT)" ] || { echo "give UNIT=fsn_NAME" >&2; exit 1; }
	@[ -z "$(NETLIST)" ] || [ -s "$(NETLIST)" ] || { echo "no netlist $(NETLIST)" >&2; exit 1; }
	@rm -rf $(EQ_DIR)/$(UNIT); mkdir -p $(EQ_DIR)/$(UNIT)/in
	-@$(MAKE) --no-print-directory synth-$(UNIT) SYNTH_STAGES=$(ROOT)/$(EQ_DIR)/$(UNIT)/stages
	@[ -s $(SYNTH_DIR)/$(UNIT)/netlist.v ] && [ -s $(EQ_DIR)/$(UNIT)/stages/ladder.txt ] || \
	  { echo "synthesis of $(UNIT) left no netlist or stages" >&2; exit 1; }
	@dir=$(EQ_DIR)/$(UNIT); \
	list=$(or $(EQ_LIST),$(SYNTH_DIR)/tops/$(UNIT).f); \
	top=$(or $(EQ_TOP),$(UNIT)_unit); \
	gatesyn ref --top $$top --lib $(word 1,$(EQ_LIBS)) $(EQ_MACRO_BOXES) --hierarchical \
	  -o $$dir/in/ref.v --findings $$dir/findings.txt -f $$list $(MACRO_MODELS) > $$dir/ref.log 2>&1 || \
	  { cat $$dir/ref.log; echo "no reference for $$top" >&2; exit 1; }; \
	cp $(or $(NETLIST),$(SYNTH_DIR)/$(UNIT)/netlist.v) $$dir/in/net.v; \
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
	echo "$(UNIT) $(or $(NETLIST),synthesized) exit $$rc after $$seconds s" | tee $$dir/result; \
	[ $$rc -eq 0 ]
