module fsn_pbm_formal
  import fsn_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input fsn_ctrl_t ctrl_i,
    input logic pbm_req_valid_i,
    input fsn_bin_req_t pbm_req_i,
    input fsn_state_t [STATE_SETS-1:0] state_i,
    input logic slot_fill_valid_i,
    input slot_t slot_fill_i,
    input fsn_pass_t pass_i,
    input logic wr_req_ready_i,
    input logic wr_data_ready_i,
    input logic wr_rsp_valid_i,
    input fsn_mem_wrsp_t wr_rsp_i,
    input logic [2:0][2:0] vertex_pick_i,
    input logic plain_pick_i
);

  fsn_bin_req_t req;

  logic pbm_req_ready;
  logic pbm_rsp_valid;
  fsn_pbm_rsp_t pbm_rsp;
  logic wr_req_valid;
  fsn_mem_req_t wr_req;
  logic wr_data_valid;
  fsn_mem_wdata_t wr_data;
  logic wr_rsp_ready;
  logic err_valid;
  fsn_err_t err;
  fsn_events_t events;
  fsn_status_t status;

  // Vertices are drawn from eight values when FSN_PBM_FEW_VERTICES is set. The manager only
  // compares them, and eight values give every pattern of sharing between two triangles.
  always_comb begin
    req = pbm_req_i;
`ifdef FSN_PBM_FEW_VERTICES
    for (int k = 0; k < 3; k++) begin
      req.triangle.vertex[k] = '0;
      req.triangle.handle[k] = '0;
      req.triangle.vertex[k].x = $bits(req.triangle.vertex[k].x)'(vertex_pick_i[k]);
      req.triangle.vertex[k].bary[0] = 32'(vertex_pick_i[k]);
    end
    if (plain_pick_i) begin
      req.triangle.vertex[0].bary = '0;
      req.triangle.vertex[1].bary = {32'h0000_0000, 32'h3f80_0000};
      req.triangle.vertex[2].bary = {32'h3f80_0000, 32'h0000_0000};
    end
`endif
  end

  // the binner takes every response at once
  fsn_pbm dut (
      .clk_i,
      .rst_ni,
      .pbm_req_valid_i,
      .pbm_req_i(req),
      .pbm_req_ready_o(pbm_req_ready),
      .pbm_rsp_valid_o(pbm_rsp_valid),
      .pbm_rsp_o(pbm_rsp),
      .pbm_rsp_ready_i(1'b1),
      .state_i,
      .slot_fill_valid_i,
      .slot_fill_i,
      .pass_i,
      .ctrl_i,
      .wr_req_valid_o(wr_req_valid),
      .wr_req_o(wr_req),
      .wr_req_ready_i,
      .wr_data_valid_o(wr_data_valid),
      .wr_data_o(wr_data),
      .wr_data_ready_i,
      .wr_rsp_valid_i,
      .wr_rsp_i,
      .wr_rsp_ready_o(wr_rsp_ready),
      .err_valid_o(err_valid),
      .err_o(err),
      .events_o(events),
      .status_o(status)
  );

  // allocator registers that a failed reservation must leave alone
  logic [255:0] alloc_state;
  logic decide_fail;
  logic decide_first;

  assign alloc_state = 256'({
    dut.next_chunk_q,
    dut.block_has_q,
    dut.block_chunk_q,
    dut.block_end_q,
    dut.segment_has_q,
    dut.segment_chunk_q,
    dut.segment_next_q,
    dut.open_q,
    dut.open_base_q,
    dut.open_triangles_q,
    dut.open_vertices_q,
    dut.record_valid_q,
    dut.record_slot_q,
    dut.record_pointer_q,
    dut.admitted_q,
    dut.previous_valid_q
  });
  assign decide_fail = dut.rsp_push && dut.rsp.fail && (dut.rsp.kind != PBM_FLUSH);
  assign decide_first = dut.push_now && (dut.req_q.kind == PBM_TRIANGLE) && !dut.rsp.fail &&
      dut.rsp.first;

  fsn_pbm_alloc_check u_check (
      .clk_i,
      .rst_ni,
      .phase_i(ctrl_i.phase),
      .release_i(ctrl_i.pool_release),
      .abort_i(ctrl_i.abort),
      .idle_i(status.idle),
      .pool_chunks_i(ctrl_i.pool_chunks),
      .req_valid_i(pbm_req_valid_i),
      .req_kind_i(pbm_req_i.kind),
      .pool_base_i(ctrl_i.pool_base),
      .rsp_valid_i(pbm_rsp_valid),
      .rsp_i(pbm_rsp),
      .wr_fire_i(wr_req_valid && wr_req_ready_i),
      .wr_req_i(wr_req),
      .wr_rsp_valid_i,
      .decide_fail_i(decide_fail),
      .decide_first_i(decide_first),
      .pushes_i(dut.push_valid),
      .alloc_state_i(alloc_state)
  );

endmodule
