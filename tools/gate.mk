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

# The scene runs twice. gate_smoke_small starts the cells' flip-flops at values
# drawn from the seed and the macro arrays at 0, as power-up leaves them
# known. gate_smoke_x_small starts them all at x, and its watchdog ends a hang
# after 20,000 cycles, five times the scene's length.
gate_smoke_small_F := $(GATE_DIR)/tb_small.f
gate_smoke_small_TOP := tb_top
gate_smoke_small_ARGS = +TEST=$(GATE_SCENE) +NAME=gate_smoke_small $(GATE_SIM_ARGS) \
  -initreg random:$$seed --x-initial 0
gate_smoke_small_TIMEOUT ?= 7200
gate_smoke_x_small_F := $(GATE_DIR)/tb_small.f
gate_smoke_x_small_TOP := tb_top
gate_smoke_x_small_ARGS = +TEST=$(GATE_SCENE) +NAME=gate_smoke_x_small +WATCHDOG=20000 $(GATE_SIM_ARGS)
gate_smoke_x_small_TIMEOUT ?= 7200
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

# one at a time, as each takes about 2.5 GB
gate-test: gate-lists
	@$(MAKE) --no-print-directory test TESTS="gate_smoke_small gate_smoke_x_small" JOBS=1

gate-reset: gate-lists
	@$(MAKE) --no-print-directory test TESTS=gate_reset_small JOBS=1
