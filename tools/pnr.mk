# layout, unit by unit, with the router under the stock OpenROAD-flow-scripts

PNR_DIR := $(BUILD)/pnr
PNR_CORES ?= 3
PNR_TIMEOUT ?= 5400
# steps of make pnr at once, of which at most one is a layout
PNR_JOBS ?= 2
PNR_ROUTER = $(shell command -v laypnr)
PNR_FINAL = $(abspath $(PNR_DIR))/fsn_$(1)/results/asap7/fsn_$(1)_unit/base/6_final.v
# units that are synthesized but not laid out
PNR_MISSING = $(filter-out $(PNR_UNITS),$(SYNTH_UNITS))

.PHONY: pnr pnr-unit pnr-table $(addprefix pnr-fsn_,$(SYNTH_UNITS))
.PHONY: $(addprefix pnr-layout-fsn_,$(PNR_UNITS)) $(addprefix pnr-proof-fsn_,$(PNR_UNITS))

# Every unit of PNR_UNITS is laid out and its routed netlist proved, then the
# small build's netlist runs at gate level. A failed step fails the target at
# the end and stops no other step. Calls through MAKE_COMMAND are printed by
# make -n and not run, so that a dry run writes no result.
pnr:
	@mkdir -p $(PNR_DIR); rm -f $(PNR_DIR)/gate-test.status $(PNR_DIR)/gate-reset.status
	-@$(MAKE) --no-print-directory -k -j$(PNR_JOBS) $(addprefix pnr-proof-fsn_,$(PNR_UNITS))
	-@for target in gate-test gate-reset; do \
	  $(MAKE_COMMAND) --no-print-directory $$target; echo $$? > $(PNR_DIR)/$$target.status; \
	done
	@fail=0; \
	python3 pnr/check.py --table --proofs $(EQ_DIR) $(addprefix $(PNR_DIR)/fsn_,$(PNR_UNITS)) || fail=1; \
	for target in gate-test gate-reset; do \
	  status=$$(cat $(PNR_DIR)/$$target.status 2>/dev/null); \
	  if [ "$$status" = 0 ]; then echo "$$target pass"; \
	  else echo "$$target FAIL (exit $${status:-missing})"; fail=1; fi; \
	done; \
	$(if $(PNR_MISSING),echo "not laid out: $(addprefix fsn_,$(PNR_MISSING))"; fail=1;) \
	[ $$fail -eq 0 ]

# One layout at a time: each waits for the one before it in PNR_UNITS, and a
# proof runs beside the next layout. A step records its result and never stops
# the chain.
pnr_chain = $(if $(word 2,$(1)),$(eval pnr-layout-fsn_$(word 2,$(1)): | pnr-layout-fsn_$(word 1,$(1))) \
  $(call pnr_chain,$(wordlist 2,$(words $(1)),$(1))))
$(call pnr_chain,$(PNR_UNITS))

# The clearing and timing lines call no make, so that make -n leaves a run as it is.
$(addprefix pnr-layout-fsn_,$(PNR_UNITS)): pnr-layout-fsn_%:
	@rm -rf $(PNR_DIR)/fsn_$* $(EQ_DIR)/fsn_$*; mkdir -p $(PNR_DIR); date +%s > $(PNR_DIR)/fsn_$*.start
	-@$(MAKE) --no-print-directory pnr-fsn_$*
	@mkdir -p $(PNR_DIR)/fsn_$*; \
	echo $$(( $$(date +%s) - $$(cat $(PNR_DIR)/fsn_$*.start) )) > $(PNR_DIR)/fsn_$*/layout_seconds; \
	rm -f $(PNR_DIR)/fsn_$*.start

$(addprefix pnr-proof-fsn_,$(PNR_UNITS)): pnr-proof-fsn_%: pnr-layout-fsn_%
	@[ -s $(call PNR_FINAL,$*) ] || { echo "fsn_$* has no routed netlist to prove"; exit 1; }
	@echo "proof of fsn_$* in $(EQ_DIR)/fsn_$*, log in $(PNR_DIR)/fsn_$*/proof.log"; \
	start=$$(date +%s); \
	$(MAKE_COMMAND) --no-print-directory eqcheck UNIT=fsn_$* NETLIST=$(call PNR_FINAL,$*) \
	  > $(PNR_DIR)/fsn_$*/proof.log 2>&1; \
	rc=$$?; echo $$(( $$(date +%s) - start )) > $(PNR_DIR)/fsn_$*/proof_seconds; \
	tail -n 1 $(PNR_DIR)/fsn_$*/proof.log; exit $$rc

# one unit, e.g. make pnr-unit UNIT=fsn_pbm
pnr-unit:
	@[ -n "$(UNIT)" ] || { echo "give UNIT=fsn_NAME" >&2; exit 1; }
	@$(MAKE) --no-print-directory $(addprefix pnr-,$(UNIT))

pnr-table:
	@python3 pnr/check.py --table $(addprefix $(PNR_DIR)/fsn_,$(PNR_UNITS))

# The unit is synthesized under its layout configuration into its own run, and the
# netlist and SDC are put where the flow's synthesis would leave them. The -o options
# keep the flow's make from running synthesis again, and -j1 keeps its steps one at
# a time under the job server of make pnr. It is called through MAKE_COMMAND, so
# that make -n prints the call and writes no log or flow status over a run.
$(addprefix pnr-fsn_,$(SYNTH_UNITS)): pnr-fsn_%:
	@rm -rf $(PNR_DIR)/fsn_$*
	@[ -n "$(FLOW_HOME)" ] || { echo "FLOW_HOME is not set" >&2; exit 1; }
	@[ -n "$(PNR_ROUTER)" ] || { echo "laypnr is not on PATH" >&2; exit 1; }
	@[ -n "$(PNR_CFG_$*)" ] || { echo "no layout configuration for fsn_$* in pnr/units.mk" >&2; exit 1; }
	@mkdir -p $(SYNTH_DIR)/tops $(PNR_DIR)/fsn_$*
	@echo "config $(PNR_CFG_$*)" > $(PNR_DIR)/fsn_$*/config.txt
	python3 syn/unit_top.py rtl/$*/fsn_$*.sv $(PNR_CFG_$*) $(SYNTH_DIR)/tops/fsn_$*_layout.sv
	@printf -- '-f rtl/fsn_rtl.f\n$(SYNTH_DIR)/tops/fsn_$*_layout.sv\n' > $(SYNTH_DIR)/tops/fsn_$*_layout.f
	$(call synth_run,layout_fsn_$*,fsn_$*_unit,$(SYNTH_DIR)/tops/fsn_$*_layout.f,fsn_$*,$(SYNTH_UNIT_SDC))
	@results=$(abspath $(PNR_DIR))/fsn_$*/results/asap7/fsn_$*_unit/base; \
	mkdir -p $$results; \
	cp $(SYNTH_DIR)/layout_fsn_$*/netlist.v $$results/1_2_yosys.v; \
	cp pnr/layout.sdc $$results/1_2_yosys.sdc; \
	echo "layout of fsn_$* ($(PNR_CFG_$*)) in $(PNR_DIR)/fsn_$*"; \
	cp $(SYNTH_DIR)/layout_fsn_$*/summary.txt $(PNR_DIR)/fsn_$*/synth_summary.txt; \
	timeout $(PNR_TIMEOUT) $(MAKE_COMMAND) --no-print-directory -j1 -f $(FLOW_HOME)/Makefile \
	  DESIGN_CONFIG=$(ROOT)/pnr/config.mk WORK_HOME=$(abspath $(PNR_DIR))/fsn_$* \
	  OPENROAD_EXE=$(PNR_ROUTER) NUM_CORES=$(PNR_CORES) \
	  PNR_TOP=fsn_$*_unit PNR_NETLIST=$$results/1_2_yosys.v PNR_SDC=$(ROOT)/pnr/layout.sdc PNR_UNIT_SDC=$(abspath $(SYNTH_UNIT_SDC)) \
	  PNR_HOOKS=$(ROOT)/pnr \
	  -o $$results/1_2_yosys.v -o $$results/1_2_yosys.sdc \
	  finish > $(PNR_DIR)/fsn_$*/log 2>&1; \
	rc=$$?; echo $$rc > $(PNR_DIR)/fsn_$*/flow_status; \
	[ $$rc -eq 0 ] || echo "the flow stopped with $$rc, see $(PNR_DIR)/fsn_$*/log" >&2
	python3 pnr/check.py $(PNR_DIR)/fsn_$*
