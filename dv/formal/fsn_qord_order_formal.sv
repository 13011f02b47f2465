module fsn_qord_order_formal
  import fsn_pkg::*;
  import fsn_formal_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic abort_i,
    input logic tick_i,
    input logic alloc_valid_i,
    input logic alloc_place_i,
    input logic alloc_buffer_i,
    input coverage_t alloc_coverage_i,
    input logic alloc_early_ok_i,
    input fsn_draw_flags_t alloc_flags_i,
    input logic clear_valid_i,
    input logic early_ready_i,
    input logic dispatched_valid_i,
    input fsn_tag_t dispatched_tag_i,
    input logic ret_valid_i,
    input fsn_return_t ret_i,
    input logic retire_ready_i,
    input logic [1:0] err_ready_i,
    input logic zs_stall_i,
    input coverage_t pass_i
);

  localparam fsn_cfg_t Cfg = FORMAL_CFG;
  localparam int unsigned TILE_W = $clog2(Cfg.tile_size);
  localparam int unsigned Tags = 4;

  logic abort;
  logic retire_ready;
  logic [1:0] err_ready;
  logic zs_stall;
  fsn_quad_t alloc_quad;
  fsn_raster_beat_t alloc_beat;
  logic alloc_valid;
  logic alloc_early_ok;
  logic clear_valid;
  logic alloc_ready;
  logic clear_ready;
  logic zs_req_valid;
  fsn_zs_req_t zs_req;
  logic zs_req_ready;
  logic zs_rsp_valid_q;
  fsn_zs_rsp_t zs_rsp_q;
  logic zs_rsp_ready;
  logic early_valid;
  fsn_early_quad_t early;
  logic ret_ready;
  logic retire_valid;
  fsn_retire_t retire;
  logic [1:0][1:0] done;
  logic lost;
  logic [1:0] err_valid;
  fsn_err_t [1:0] err;
  logic killed;
  logic retired;
  logic idle;

  // With FSN_QORD_PROGRESS every consumer is always ready and nothing aborts.
`ifdef FSN_QORD_PROGRESS
  assign abort = 1'b0;
  assign retire_ready = 1'b1;
  assign err_ready = 2'b11;
  assign zs_stall = 1'b0;
`else
  assign abort = abort_i;
  assign retire_ready = retire_ready_i;
  assign err_ready = err_ready_i;
  assign zs_stall = zs_stall_i;
`endif

  // the ordering unit's beat decode: quads or a clear, neither during an abort, early only for
  // a draw that declares neither discard nor shader depth, and never an empty quad
  assign alloc_valid = alloc_valid_i && !abort;
  assign clear_valid = clear_valid_i && !alloc_valid_i && !abort;
  assign alloc_early_ok = alloc_early_ok_i && (alloc_flags_i == '0);

  // two positions in each buffer, so that chains meet at a place and pass each other
  always_comb begin
    alloc_quad = '0;
    alloc_quad.quad_x = (TILE_W - 1)'(alloc_place_i);
    alloc_quad.coverage = alloc_coverage_i;
    alloc_quad.coverage[0] = alloc_coverage_i[0] || (alloc_coverage_i[15:1] == '0);
    alloc_beat = '0;
    alloc_beat.tile.buffer = alloc_buffer_i;
  end

  fsn_qord_lane #(
      .CFG(Cfg),
      .return_t(fsn_return_t),
      .quad_t(fsn_quad_t),
      .raster_beat_t(fsn_raster_beat_t),
      .early_quad_t(fsn_early_quad_t),
      .retire_t(fsn_retire_t),
      .zs_req_t(fsn_zs_req_t),
      .zs_rsp_t(fsn_zs_rsp_t),
      .tag_t(fsn_tag_t),
      .LANE(0)
  ) dut (
      .clk_i,
      .rst_ni,
      .abort_i(abort),
      .tick_i,
      .alloc_valid_i(alloc_valid),
      .alloc_quad_i(alloc_quad),
      .alloc_beat_i(alloc_beat),
      .alloc_early_ok_i(alloc_early_ok),
      .alloc_flags_i,
      .alloc_ready_o(alloc_ready),
      .clear_valid_i(clear_valid),
      .clear_ready_o(clear_ready),
      .zs_req_valid_o(zs_req_valid),
      .zs_req_o(zs_req),
      .zs_req_ready_i(zs_req_ready),
      .zs_rsp_valid_i(zs_rsp_valid_q),
      .zs_rsp_i(zs_rsp_q),
      .zs_rsp_ready_o(zs_rsp_ready),
      .early_valid_o(early_valid),
      .early_o(early),
      .early_ready_i,
      .dispatched_valid_i,
      .dispatched_tag_i,
      .ret_valid_i,
      .ret_i,
      .ret_ready_o(ret_ready),
      .retire_valid_o(retire_valid),
      .retire_o(retire),
      .retire_ready_i(retire_ready),
      .done_o(done),
      .lost_o(lost),
      .err_valid_o(err_valid),
      .err_o(err),
      .err_ready_i(err_ready),
      .killed_o(killed),
      .retired_o(retired),
      .idle_o(idle)
  );

  // depth unit: one operation at a time, answered in order, stalled at will
  assign zs_req_ready = !zs_stall && (!zs_rsp_valid_q || zs_rsp_ready);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      zs_rsp_valid_q <= 1'b0;
    end else if (!zs_rsp_valid_q || zs_rsp_ready) begin
      zs_rsp_valid_q <= zs_req_valid && zs_req_ready && (zs_req.op != ZS_CLEAR);
    end
  end

  always_ff @(posedge clk_i) begin
    if (zs_req_ready && zs_req_valid) begin
      zs_rsp_q.retire <= (zs_req.op == ZS_RETIRE);
      zs_rsp_q.tag <= zs_req.tag;
      zs_rsp_q.pass <= (zs_req.op == ZS_STORE) ? zs_req.coverage : (zs_req.coverage & pass_i);
    end
  end

  logic [Tags-1:0] shadow_taken;
  logic [Tags-1:0] shadow_live;
  logic [Tags-1:0] shadow_sent;
  logic [Tags-1:0] shadow_back;
  logic [Tags-1:0][1:0] shadow_gen;
  logic [Tags-1:0][7:0] shadow_place;
  logic [Tags-1:0][Tags-1:0] shadow_older;

  fsn_qord_order_check u_check (
      .clk_i,
      .rst_ni,
      .abort_i(abort),
      .idle_i(idle),
      .take_i(dut.alloc_fire && dut.alloc_late),
      .take_tag_i(dut.free_tag),
      .link_i(dut.link_fire),
      .link_late_i(dut.hold.late),
      .link_tag_i(dut.disp_tag),
      .link_place_i(8'({dut.hold.buffer, dut.link_pos})),
      .link_gen_i(dut.gen[dut.disp_tag]),
      .send_i(early_valid && early_ready_i),
      .send_tag_i(2'(early.tag.idx)),
      .send_gen_i(early.tag.gen),
      .ret_valid_i,
      .ret_idx_i(ret_i.tag.idx),
      .ret_gen_i(ret_i.tag.gen),
      .back_i(dut.ret_accept),
      .back_tag_i(dut.ret_local),
      .step_i(dut.issue_fire),
      .step_tag_i(dut.issue.tag),
      .reclaim_i(dut.reclaim),
      .flow_i(1'b1),
      .taken_o(shadow_taken),
      .live_o(shadow_live),
      .sent_o(shadow_sent),
      .back_o(shadow_back),
      .gen_o(shadow_gen),
      .place_o(shadow_place),
      .older_o(shadow_older)
  );

`ifdef FSN_QORD_INVARIANTS
  // queue entries in order, head first
  logic [5:0] pend_late;
  logic [5:0][1:0] pend_tag;
  logic [2:0][1:0] read_tag;
  logic [2:0] read_late;
  logic [2:0][6:0] read_place;
  logic [127:0] tail_valid;
  logic [127:0][1:0] tail_tag;

  always_comb begin
    pend_late[0] = dut.u_pending.head_q.late;
    pend_tag[0]  = dut.u_pending.head_q.tag;
    for (int k = 1; k < 6; k++) begin
      pend_late[k] = dut.u_pending.g_ring.ring_q[(32'(dut.u_pending.g_ring.read_ptr_q)+k-1)%5].late;
      pend_tag[k] = dut.u_pending.g_ring.ring_q[(32'(dut.u_pending.g_ring.read_ptr_q)+k-1)%5].tag;
    end
    read_tag[0]   = dut.u_reorder.u_read.head_q.tag;
    read_late[0]  = dut.u_reorder.u_read.head_q.late;
    read_place[0] = {dut.u_reorder.u_read.head_q.buffer, dut.u_reorder.u_read.head_q.pos};
    for (int k = 1; k < 3; k++) begin
      read_tag[k] = dut.u_reorder.u_read.g_ring.ring_q[(32'(dut.u_reorder.u_read.g_ring.read_ptr_q)+k-1)%2].tag;
      read_late[k] = dut.u_reorder.u_read.g_ring.ring_q[(32'(dut.u_reorder.u_read.g_ring.read_ptr_q)+k-1)%2].late;
      read_place[k] = {
        dut.u_reorder.u_read.g_ring.ring_q[(32'(dut.u_reorder.u_read.g_ring.read_ptr_q)+k-1)%2].buffer,
        dut.u_reorder.u_read.g_ring.ring_q[(32'(dut.u_reorder.u_read.g_ring.read_ptr_q)+k-1)%2].pos
      };
    end
    for (int b = 0; b < 2; b++) begin
      for (int p = 0; p < 64; p++) begin
        tail_valid[b*64+p] = dut.u_tags.tail_q[b][p].valid;
        tail_tag[b*64+p]   = dut.u_tags.tail_q[b][p].tag;
      end
    end
  end

  fsn_qord_order_inv u_inv (
      .clk_i,
      .rst_ni,
      .abort_i(abort),
      .reclaim_i(dut.reclaim),
      .idle_i(idle),
      .taken_i(shadow_taken),
      .live_i(shadow_live),
      .sent_i(shadow_sent),
      .back_i(shadow_back),
      .shadow_gen_i(shadow_gen),
      .shadow_place_i(shadow_place),
      .older_i(shadow_older),
      .state_i(dut.u_tags.state_q),
      .gen_i(dut.u_tags.gen_q),
      .head_i(dut.u_tags.head_q),
      .late_i(dut.u_tags.late_q),
      .place_i({
        dut.u_tags.buffer_q[3],
        dut.u_tags.pos_q[3],
        dut.u_tags.buffer_q[2],
        dut.u_tags.pos_q[2],
        dut.u_tags.buffer_q[1],
        dut.u_tags.pos_q[1],
        dut.u_tags.buffer_q[0],
        dut.u_tags.pos_q[0]
      }),
      .succ_i(dut.u_tags.succ_q),
      .tail_valid_i(tail_valid),
      .tail_tag_i(tail_tag),
      .early_valid_i(dut.early_valid_q),
      .early_tag_i(dut.early_q.tag.idx),
      .early_gen_i(dut.early_q.tag.gen),
      .pend_count_i(dut.u_pending.count_q),
      .pend_read_ptr_i(dut.u_pending.g_ring.read_ptr_q),
      .pend_write_ptr_i(dut.u_pending.g_ring.write_ptr_q),
      .pend_head_valid_i(dut.u_pending.head_valid_q),
      .pend_late_i(pend_late),
      .pend_tag_i(pend_tag),
      .early_op_i(dut.op_valid_q && (dut.op_q.op inside {ZS_EARLY, ZS_STORE})),
      .early_rsp_i(zs_rsp_valid_q && !zs_rsp_q.retire),
      .answer_count_i(dut.u_answer.count_q),
      .answer_head_valid_i(dut.u_answer.head_valid_q),
      .answer_read_ptr_i(dut.u_answer.g_ring.read_ptr_q),
      .answer_write_ptr_i(dut.u_answer.g_ring.write_ptr_q),
      .select_locked_i(dut.u_reorder.u_select.locked_q),
      .select_valid_i(dut.u_reorder.read_valid_q),
      .select_tag_i(dut.u_reorder.read_tag_q),
      .read_count_i(dut.u_reorder.u_read.count_q),
      .read_read_ptr_i(dut.u_reorder.u_read.g_ring.read_ptr_q),
      .read_write_ptr_i(dut.u_reorder.u_read.g_ring.write_ptr_q),
      .read_head_valid_i(dut.u_reorder.u_read.head_valid_q),
      .read_tag_i(read_tag),
      .read_late_i(read_late),
      .read_place_i(read_place)
  );
`endif

endmodule
