FLOW_TOOLS := gatesyn poppy

# simulator
# Memory macros are found by library search, so test file lists need not name them.
sim_cmd = poppy sim -f $(1) --top $(2) --seed $(3) -y $(ROOT)/$(MACRO_DIR) +libext+.sv $(4)

# Random start: the design's registers and memories begin in random two-state
# values drawn from the run's seed. A test adds this to its arguments.
SIM_RANDOM_START = --two-state=random:$$seed --two-state-module $(TOP)

# elaboration check
# The macro models are read as trusted files and kept as black boxes, as the
# macros are in synthesis.
MACRO_MODELS = $(sort $(wildcard $(MACRO_DIR)/*.sv))
ELAB_MACROS = $(foreach model,$(MACRO_MODELS),--ours $(model) --blackbox $(basename $(notdir $(model))))
elab_cmd = gatesyn lint --top $(2) --rules chip --no-latches $(ELAB_MACROS) -f $(1)

# flat elaboration, for the register count by group
flat_cmd = gatesyn elab --top $(2) $(foreach model,$(MACRO_MODELS),--blackbox $(basename $(notdir $(model)))) \
  -o $(3) -f $(1) $(MACRO_MODELS)
