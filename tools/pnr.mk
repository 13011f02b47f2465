# layout, unit by unit, with the router under the stock OpenROAD-flow-scripts

PNR_DIR := $(BUILD)/pnr
PNR_CORES ?= 3
PNR_TIMEOUT ?= 5400
PNR_ROUTER = $(shell command -v laypnr)

.PHONY: pnr pnr-unit pnr-table $(addprefix pnr-fsn_,$(SYNTH_UNITS))

# every unit of PNR_UNITS, one at a time, then the table
pnr:
	-@for unit in $(PNR_UNITS); do $(MAKE) --no-print-directory pnr-fsn_$$unit; done
	@$(MAKE) --no-print-directory pnr-table

# one unit, e.g. make pnr-unit UNIT=fsn_pbm
pnr-unit:
	@[ -n "$(UNIT)" ] || { echo "give UNIT=fsn_NAME" >&2; exit 1; }
	@$(MAKE) --no-print-directory $(addprefix pnr-,$(UNIT))

pnr-table:
	@python3 pnr/check.py --table $(addprefix $(PNR_DIR)/fsn_,$(PNR_UNITS))

# The unit is synthesized under its layout configuration into its own run, and the
# netlist and SDC are put where the flow's synthesis would leave them. The -o options
# keep the flow's make from running synthesis again.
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
	timeout $(PNR_TIMEOUT) $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile \
	  DESIGN_CONFIG=$(ROOT)/pnr/config.mk WORK_HOME=$(abspath $(PNR_DIR))/fsn_$* \
	  OPENROAD_EXE=$(PNR_ROUTER) NUM_CORES=$(PNR_CORES) \
	  PNR_TOP=fsn_$*_unit PNR_NETLIST=$$results/1_2_yosys.v PNR_SDC=$(ROOT)/pnr/layout.sdc PNR_UNIT_SDC=$(abspath $(SYNTH_UNIT_SDC)) \
	  PNR_HOOKS=$(ROOT)/pnr \
	  -o $$results/1_2_yosys.v -o $$results/1_2_yosys.sdc \
	  finish > $(PNR_DIR)/fsn_$*/log 2>&1; \
	rc=$$?; echo $$rc > $(PNR_DIR)/fsn_$*/flow_status; \
	[ $$rc -eq 0 ] || echo "the flow stopped with $$rc, see $(PNR_DIR)/fsn_$*/log" >&2
	python3 pnr/check.py $(PNR_DIR)/fsn_$*
