# gate-level simulation of the small build's synthesized netlist

GATE_DIR := $(BUILD)/gate
GATE_NETLIST ?= $(SYNTH_DIR)/small/netlist.v
GATE_CELL_DIR = $(FLOW_HOME)/platforms/asap7/verilog/stdcell
GATE_CELLS = $(sort $(wildcard $(GATE_CELL_DIR)/*_RVT_*.v)) $(GATE_CELL_DIR)/empty.v
GATE_THREADS ?= 3
GATE_SCENE ?= smoke

# The cell models carry their own timescale and timing checks. Paths and checks
# are switched off, so every cell switches at once at the clock edge.
GATE_SIM_ARGS = -nospecify --timescale 1ns/1ps --threads $(GATE_THREADS)

.PHONY: gate-test gate-reset gate-netlist gate-lists

gate_smoke_small_F := $(GATE_DIR)/tb_small.f
gate_smoke_small_TOP := tb_top
gate_smoke_small_ARGS = +TEST=$(GATE_SCENE) +NAME=gate_smoke_small $(GATE_SIM_ARGS)
gate_smoke_small_TIMEOUT ?= 14400
gate_reset_small_F := $(GATE_DIR)/reset_small.f
gate_reset_small_TOP := tb_gate_reset
gate_reset_small_ARGS = $(GATE_SIM_ARGS)
gate_reset_small_TIMEOUT ?= 3600

# The netlist is synthesized if it is missing. Its timing does not decide here.
gate-netlist:
	@[ -n "$(FLOW_HOME)" ] || { echo "FLOW_HOME is not set" >&2; exit 1; }
	@if [ ! -s $(GATE_NETLIST) ]; then $(MAKE) --no-print-directory synth-small || true; fi
	@[ -s $(GATE_NETLIST) ] || { echo "no netlist $(GATE_NETLIST)" >&2; exit 1; }

# Each list names the package and the netlist in place of the RTL. The macro
# models are found by the simulator's library search.
gate-lists: gate-netlist
	@mkdir -p $(GATE_DIR)
	@{ echo "+define+TB_SMALL"; echo "+define+GATE_LEVEL"; echo "rtl/fsn_pkg.sv"; \
	  for cell in $(GATE_CELLS); do echo "-v $$cell"; done; \
	  echo "$(GATE_NETLIST)"; echo "-f dv/tb/tb_files.f"; } > $(GATE_DIR)/tb_small.f
	@{ echo "rtl/fsn_pkg.sv"; \
	  for cell in $(GATE_CELLS); do echo "-v $$cell"; done; \
	  echo "$(GATE_NETLIST)"; echo "dv/gate/tb_gate_reset.sv"; } > $(GATE_DIR)/reset_small.f

gate-test: gate-lists
	@$(MAKE) --no-print-directory test TESTS=gate_smoke_small JOBS=1

gate-reset: gate-lists
	@$(MAKE) --no-print-directory test TESTS=gate_reset_small JOBS=1
