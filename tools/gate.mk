# gate-level simulation of the small build's synthesized netlist

GATE_DIR := $(BUILD)/gate
GATE_RUN = $(SYNTH_DIR)/small
GATE_NETLIST ?= $(GATE_RUN)/netlist.v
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

# a file list and every file that it names, nested lists included
gate_sources = $(1) $(foreach word,$(shell sed 's://.*::' $(1)), \
  $(if $(filter %.f,$(word)),$(call gate_sources,$(word)),$(filter-out -% +%,$(word))))

# The netlist of make synth-small is synthesized again when its run did not
# finish or a file of rtl/fsn_small.f is newer. Its timing does not decide
# here. A netlist given as GATE_NETLIST is taken as it is.
gate-netlist:
	@[ -n "$(FLOW_HOME)" ] || { echo "FLOW_HOME is not set" >&2; exit 1; }
ifeq ($(GATE_NETLIST),$(GATE_RUN)/netlist.v)
	@reason=; \
	if [ ! -s $(GATE_NETLIST) ]; then reason="there is no $(GATE_NETLIST)"; \
	elif [ ! -f $(GATE_RUN)/finished ]; then reason="the run in $(GATE_RUN) did not finish"; \
	elif ! newer=$$(find $(call gate_sources,rtl/fsn_small.f) -newer $(GATE_NETLIST)); then \
	  reason="a file of rtl/fsn_small.f is missing"; \
	elif [ -n "$$newer" ]; then reason="$$(echo "$$newer" | head -n 1) is newer than the netlist"; fi; \
	if [ -n "$$reason" ]; then \
	  echo "synthesis of the small build for the gate-level runs, because $$reason"; \
	  $(MAKE) --no-print-directory synth-small || true; \
	fi
	@[ -s $(GATE_NETLIST) ] && [ -f $(GATE_RUN)/finished ] || \
	  { echo "no finished netlist $(GATE_NETLIST)" >&2; exit 1; }
else
	@[ -s $(GATE_NETLIST) ] || { echo "no netlist $(GATE_NETLIST)" >&2; exit 1; }
endif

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
