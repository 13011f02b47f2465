// proof checkers in every top-level test
// The synthesized netlist has none of the units' inner signals, so it runs without them.
`ifndef GATE_LEVEL

// The shader spoofs and replays tags here, so the lane must drop them itself, and pools are
// larger than the proof's. The lane counts as idle without its error reports, because a return
// of a tag that the abort reclaimed can be reported after the abort has ended.
bind fsn_qord_lane fsn_qord_order_check #(
    .TAGS(LaneTags),
    .PLACE_W(PosWidth + 1),
    .RET_IDX_W(TAG_IDX_W),
    .HONEST_SHADER(1'b0),
    .PROGRESS(1'b1),
    .PROGRESS_BOUND(LaneTags + 32)
) u_order_check (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .abort_i(abort_i),
    .idle_i(pipe_empty && (free_vec == '1) && !early_valid_q && !retire_valid_q &&
            !retire_spare_valid_q),
    .take_i(alloc_fire && alloc_late),
    .take_tag_i(free_tag),
    .link_i(link_fire),
    .link_late_i(hold.late),
    .link_tag_i(disp_tag),
    .link_place_i({hold.buffer, link_pos}),
    .link_gen_i(gen[disp_tag]),
    .send_i(early_valid_o && early_ready_i),
    .send_tag_i(LocalWidth'(early_o.tag.idx >> BankBits)),
    .send_gen_i(early_o.tag.gen),
    .ret_valid_i(ret_valid_i),
    .ret_idx_i(ret_i.tag.idx),
    .ret_gen_i(ret_i.tag.gen),
    .back_i(ret_accept),
    .back_tag_i(ret_local),
    .step_i(issue_fire),
    .step_tag_i(issue.tag),
    .reclaim_i(reclaim),
    .flow_i(!abort_i && (!retire_valid_o || retire_ready_i) && (!zs_req_valid_o || zs_req_ready_i) &&
            ((err_valid_o & ~err_ready_i) == '0)),
    .taken_o(),
    .live_o(),
    .sent_o(),
    .back_o(),
    .gen_o(),
    .place_o(),
    .older_o()
);

// every pool of the top-level scenes, up to 4096 chunks
bind fsn_pbm fsn_pbm_alloc_check #(
    .CHUNKS(4096)
) u_alloc_check (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .phase_i(ctrl_i.phase),
    .release_i(ctrl_i.pool_release),
    .abort_i(ctrl_i.abort),
    .idle_i(status_o.idle),
    .pool_chunks_i(ctrl_i.pool_chunks),
    .req_valid_i(pbm_req_valid_i),
    .req_kind_i(pbm_req_i.kind),
    .pool_base_i(ctrl_i.pool_base),
    .rsp_valid_i(pbm_rsp_valid_o && pbm_rsp_ready_i),
    .rsp_i(pbm_rsp_o),
    .wr_fire_i(wr_req_valid_o && wr_req_ready_i),
    .wr_req_i(wr_req_o),
    .wr_rsp_valid_i(wr_rsp_valid_i && wr_rsp_ready_o),
    .decide_fail_i(rsp_push && rsp.fail && (rsp.kind != PBM_FLUSH)),
    .decide_first_i(push_now && (req_q.kind == PBM_TRIANGLE) && !rsp.fail && rsp.first),
    .pushes_i(push_valid),
    .alloc_state_i(256'({
      next_chunk_q,
      block_has_q,
      block_chunk_q,
      block_end_q,
      segment_has_q,
      segment_chunk_q,
      segment_next_q,
      open_q,
      open_base_q,
      open_triangles_q,
      open_vertices_q,
      record_valid_q,
      record_slot_q,
      record_pointer_q,
      admitted_q,
      previous_valid_q
    }))
);

`endif
