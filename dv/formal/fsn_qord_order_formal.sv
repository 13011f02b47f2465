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
  logic dispatched;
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
      .dispatched_o(dispatched),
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
      .link_late_i(dut.pend.late),
      .link_tag_i(dut.disp_tag),
      .link_place_i(8'({dut.pend.buffer, dut.link_pos})),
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

endmodule
