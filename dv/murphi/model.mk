BUILD ?= build
MODEL_BUILD ?= $(BUILD)/murphi
MODEL_DIR := dv/murphi
MODEL_RUN := sh $(MODEL_DIR)/run_model.sh

MESSAGE_MODEL := $(MODEL_DIR)/qord_msg.m
PIPELINE_MODEL := $(MODEL_DIR)/qord_pipe.m

MODEL_CHECKS := message message-bogus pipeline
MODEL_REPLAYS := undeclared-keep hiz-tightening hiz-unmoved spoofed-return stale-return \
  link-race ready-race no-forwarding

.PHONY: model $(addprefix model-,$(MODEL_CHECKS) $(MODEL_REPLAYS))

# one verifier at a time, since each one takes every core
model:
	$(MAKE) --no-print-directory -j1 -k $(addprefix model-,$(MODEL_CHECKS) $(MODEL_REPLAYS))

# models of the design
model-message:
	$(MODEL_RUN) $(MESSAGE_MODEL) $(MODEL_BUILD) message pass

model-message-bogus:
	$(MODEL_RUN) $(MESSAGE_MODEL) $(MODEL_BUILD) message_bogus pass \
	  QUADS=2 BOGUS_RETURNS=1

model-pipeline:
	$(MODEL_RUN) $(PIPELINE_MODEL) $(MODEL_BUILD) pipeline pass

# counterexample replays, each with one decision undone
model-undeclared-keep:
	$(MODEL_RUN) $(MESSAGE_MODEL) $(MODEL_BUILD) undeclared_keep \
	  "drained pass matches in-order application" DECLARED_ONLY=false PROGRESS=false

model-hiz-tightening:
	$(MODEL_RUN) $(MESSAGE_MODEL) $(MODEL_BUILD) hiz_tightening \
	  "hierarchical Z bound covers the in-order depth" NUMBERED_LOOSENING=false PROGRESS=false

model-hiz-unmoved:
	$(MODEL_RUN) $(MESSAGE_MODEL) $(MODEL_BUILD) hiz_unmoved \
	  "hierarchical Z bound covers the in-order depth" WRITERS_LOOSEN=false PROGRESS=false

model-spoofed-return:
	$(MODEL_RUN) $(MESSAGE_MODEL) $(MODEL_BUILD) spoofed_return \
	  "drained pass matches in-order application" STRICT_REPORT=true QUADS=2 BOGUS_RETURNS=1 PROGRESS=false

model-stale-return:
	$(MODEL_RUN) $(MESSAGE_MODEL) $(MODEL_BUILD) stale_return \
	  "drained pass matches in-order application" STRICT_REPORT=true PROGRESS=false

model-link-race:
	$(MODEL_RUN) $(PIPELINE_MODEL) $(MODEL_BUILD) link_race \
	  "the head of a position is its oldest quad" LINK_BYPASS=false

model-ready-race:
	$(MODEL_RUN) $(PIPELINE_MODEL) $(MODEL_BUILD) ready_race \
	  "a returned head is queued or retiring" READY_BYPASS=false

model-no-forwarding:
	$(MODEL_RUN) $(PIPELINE_MODEL) $(MODEL_BUILD) no_forwarding \
	  "drained tile matches in-order application" FORWARD=false
