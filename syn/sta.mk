# static timing of a synthesized netlist with the open timer, e.g. make sta-large after
# make synth-large, or make sta RUN=fsn_rast TOP_NAME=fsn_rast_unit after a unit run
STA_PATHS ?= 20

.PHONY: sta $(addprefix sta-,$(BUILDS))

$(addprefix sta-,$(BUILDS)): sta-%:
	@$(MAKE) --no-print-directory sta RUN=$* TOP_NAME=$(TOP)_$*

sta:
	@[ -n "$(RUN)" ] && [ -n "$(TOP_NAME)" ] || { echo "give RUN and TOP_NAME" >&2; exit 1; }
	@[ -s $(SYNTH_DIR)/$(RUN)/netlist.v ] || { echo "no netlist in $(SYNTH_DIR)/$(RUN)" >&2; exit 1; }
	@mkdir -p $(BUILD)/sta/$(RUN)
	STA_LIBS="$(SYNTH_CELL_LIBS) $(SYNTH_MACRO_LIBS)" STA_NETLIST=$(SYNTH_DIR)/$(RUN)/netlist.v \
	  STA_TOP=$(TOP_NAME) STA_SDC=$(SYNTH_SDC) STA_OUT=$(BUILD)/sta/$(RUN) STA_PATHS=$(STA_PATHS) \
	  sta -no_init -exit syn/sta.tcl > $(BUILD)/sta/$(RUN)/log 2>&1
	@grep -q '^worst slack' $(BUILD)/sta/$(RUN)/worst.txt || { echo "no slack in $(BUILD)/sta/$(RUN)" >&2; exit 1; }
	python3 syn/sta_paths.py $(BUILD)/sta/$(RUN)/paths.txt u_top | tee $(BUILD)/sta/$(RUN)/table.txt
	@cat $(BUILD)/sta/$(RUN)/worst.txt $(BUILD)/sta/$(RUN)/tns.txt
