# formal proofs
# Each proof is one task of an sby file in dv/formal. A proof passes only when sby ends with
# PASS, so a failed, undecided or timed-out proof fails the target.
FORMAL_PROOFS := pbm_alloc-bmc pbm_alloc-write qord_order-bmc qord_order-progress
FORMAL_TIMEOUT ?= 900

.PHONY: formal formal-mutants

formal:
	@mkdir -p $(BUILD)/formal
	-@$(MAKE) -f $(firstword $(MAKEFILE_LIST)) --no-print-directory -k $(TEST_JOBS) $(addprefix formal-run-,$(FORMAL_PROOFS))
	@fail=0; \
	for p in $(FORMAL_PROOFS); do \
	  if [ -s $(BUILD)/formal/$$p.result ]; then cat $(BUILD)/formal/$$p.result; \
	  else echo "FAIL $$p (no result)"; fi; \
	  grep -q '^PASS ' $(BUILD)/formal/$$p.result 2>/dev/null || fail=$$((fail + 1)); \
	done; \
	echo "$$fail of $(words $(FORMAL_PROOFS)) proofs failed"; \
	[ $$fail -eq 0 ]

# formal-run-FILE-TASK runs task TASK of dv/formal/FILE.sby
# The job server is hidden from sby, which would otherwise take a slot of its own.
formal-run-%:
	@proof=$*; file=$${proof%-*}; task=$${proof##*-}; \
	dir=$(ROOT)/$(BUILD)/formal/$$proof; log=$$dir.log; result=$(BUILD)/formal/$$proof.result; \
	rm -rf $$dir $$result; start=$$(date +%s); \
	(cd dv/formal && timeout -k 10 $(FORMAL_TIMEOUT) env -u MAKEFLAGS -u MFLAGS -u MAKELEVEL \
	  sby -f $$file.sby -d $$dir $$task) > $$log 2>&1; \
	rc=$$?; seconds=$$(( $$(date +%s) - start )); \
	if [ $$rc -eq 0 ] && grep -q 'DONE (PASS' $$log; then \
	  echo "PASS $$proof ($$(grep -h -m1 -o '^mode [a-z]*' $$dir/config.sby)$$(grep -h -m1 -o '^depth [0-9]*' $$dir/config.sby | sed 's/^/, /'), $$seconds s)" > $$result; \
	elif [ $$rc -eq 124 ] || [ $$rc -eq 137 ]; then \
	  echo "FAIL $$proof (time limit of $(FORMAL_TIMEOUT) s)" > $$result; \
	else \
	  echo "FAIL $$proof (sby code $$rc after $$seconds s, see $$log)" > $$result; \
	fi; \
	cat $$result

# Deliberate test bugs, each applied to a copy of one RTL file. The target passes when every
# proof catches its fault.
FORMAL_MUTANTS := pbm_segment_chunk_kept pbm_no_spare_segment pbm_fail_forgotten \
  pbm_write_outside_pool qord_every_quad_head qord_generation_kept qord_tag_left_free \
  qord_retire_waits_for_tick pbm_abort_granted pbm_block_index_skipped qord_idle_with_tags \
  pbm_first_forgotten pbm_restart_on_return

mutant_pbm_segment_chunk_kept := pbm_alloc.sby bmc ../../rtl/pbm/fsn_pbm.sv \
  "s/next_chunk_q <= next_chunk_q + 1'b1;/next_chunk_q <= next_chunk_q;/"
mutant_pbm_no_spare_segment := pbm_alloc.sby bmc ../../rtl/pbm/fsn_pbm.sv \
  "s/(segment_left || (free_chunks > needed))/(segment_left || (free_chunks >= needed))/"
mutant_pbm_fail_forgotten := pbm_alloc.sby bmc ../../rtl/pbm/fsn_pbm.sv \
  "0,/fail_q <= 1'b1;/s//fail_q <= 1'b0;/"
mutant_pbm_write_outside_pool := pbm_alloc.sby write ../../rtl/pbm/fsn_pbm_pack.sv \
  "s/beat_addr_o = pool_beat + (job_i.addr >> 4)/beat_addr_o = (job_i.addr >> 4)/"
mutant_qord_every_quad_head := qord_order.sby bmc ../../rtl/qord/fsn_qord_tags.sv \
  "s/head_q\[link_tag_i\] <= !link_tail.valid;/head_q[link_tag_i] <= 1'b1;/"
mutant_qord_generation_kept := qord_order.sby bmc ../../rtl/qord/fsn_qord_tags.sv \
  "s/gen_q\[issue_tag_i\]   <= gen_q\[issue_tag_i\] + 1'b1;/gen_q[issue_tag_i] <= gen_q[issue_tag_i];/"
mutant_qord_tag_left_free := qord_order.sby bmc ../../rtl/qord/fsn_qord_tags.sv \
  "s/state_q\[link_tag_i\] <= TAG_WAIT;/state_q[link_tag_i] <= TAG_FREE;/"
mutant_qord_retire_waits_for_tick := qord_order.sby progress ../../rtl/qord/fsn_qord_lane.sv \
  "s/\.ready_i(ready_vec),/.ready_i(ready_vec \& {LaneTags{!tick_i}}),/"
mutant_pbm_abort_granted := pbm_alloc.sby bmc ../../rtl/pbm/fsn_pbm.sv \
  "s/rsp.fail = !segment_ok || ctrl_i.abort;/rsp.fail = !segment_ok;/"
mutant_pbm_block_index_skipped := pbm_alloc.sby bmc ../../rtl/pbm/fsn_pbm.sv \
  "s/rsp.index   = 5'(open_triangles_q);/rsp.index   = 5'(open_triangles_q) + 5'd1;/"
mutant_pbm_first_forgotten := pbm_alloc.sby bmc ../../rtl/pbm/fsn_pbm.sv \
  "s/rsp.first = !admitted_q;/rsp.first = 1'b0;/"
mutant_pbm_restart_on_return := pbm_alloc.sby bmc ../../rtl/pbm/fsn_pbm.sv \
  "s/(phase_q != PHASE_PARTIAL));/1'b1);/"
mutant_qord_idle_with_tags := qord_order.sby bmc ../../rtl/qord/fsn_qord_lane.sv \
  "s/assign idle_o = pipe_empty && (free_vec == '1) &&/assign idle_o = pipe_empty \&\&/"

formal-mutants:
	@mkdir -p $(BUILD)/formal/mutants
	-@$(MAKE) -f $(firstword $(MAKEFILE_LIST)) --no-print-directory -k $(TEST_JOBS) $(addprefix formal-mutant-,$(FORMAL_MUTANTS))
	@fail=0; \
	for m in $(FORMAL_MUTANTS); do \
	  cat $(BUILD)/formal/mutants/$$m.result 2>/dev/null || echo "FAIL $$m (no result)"; \
	  grep -q '^PASS ' $(BUILD)/formal/mutants/$$m.result 2>/dev/null || fail=$$((fail + 1)); \
	done; \
	echo "$$fail of $(words $(FORMAL_MUTANTS)) mutants were not caught"; \
	[ $$fail -eq 0 ]

formal-mutant-%:
	@(cd dv/formal && timeout -k 10 $(FORMAL_TIMEOUT) ./run_mutant.sh $* $(mutant_$*) \
	  $(ROOT)/$(BUILD)/formal/mutants) > $(BUILD)/formal/mutants/$*.result 2>&1 || \
	  { [ -s $(BUILD)/formal/mutants/$*.result ] || echo "FAIL $* (time limit)" > $(BUILD)/formal/mutants/$*.result; }; \
	cat $(BUILD)/formal/mutants/$*.result

# simulation runs of the proof properties
TESTS += pbm_alloc_sim qord_order_sim
pbm_alloc_sim_F := dv/formal/pbm_alloc_sim.f
pbm_alloc_sim_TOP := tb_pbm_alloc
qord_order_sim_F := dv/formal/qord_order_sim.f
qord_order_sim_TOP := tb_qord_order
