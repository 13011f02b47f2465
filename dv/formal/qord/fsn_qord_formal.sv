module fsn_qord_formal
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
    input logic alloc_partial_i,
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
    input logic pass_i
);

  localparam fsn_cfg_t Cfg = FORMAL_CFG;
  localparam int unsigned TILE_W = $clog2(Cfg.tile_size);
  localparam int unsigned Tags = 4;

  logic alloc_ready;
  fsn_quad_t alloc_quad;
  fsn_raster_beat_t alloc_beat;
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
  fsn_return_t ret;

  // the payload only matters through its keep mask and depth flag, so those alone stay free
  always_comb begin
    ret = '0;
    ret.tag = ret_i.tag;
    ret.keep = ret_i.keep[0] ? 16'hffff : 16'h00ff;
    ret.depth_valid = ret_i.depth_valid;
  end
  logic retire_valid;
  fsn_retire_t retire;
  logic [1:0][1:0] done;
  logic lost;
  logic [1:0] err_valid;
  fsn_err_t [1:0] err;
  logic killed;
  logic retired;
  logic idle;

  // two positions and both buffers are enough for every same-position case
  always_comb begin
    alloc_quad = '0;
    alloc_quad.quad_x = (TILE_W - 1)'(alloc_place_i);
    alloc_quad.coverage = alloc_partial_i ? 16'h000f : 16'hffff;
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
      .abort_i,
      .tick_i,
      .alloc_valid_i,
      .alloc_quad_i(alloc_quad),
      .alloc_beat_i(alloc_beat),
      .alloc_early_ok_i,
      .alloc_flags_i,
      .alloc_ready_o(alloc_ready),
      .clear_valid_i,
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
      .ret_i(ret),
      .ret_ready_o(ret_ready),
      .retire_valid_o(retire_valid),
      .retire_o(retire),
      .retire_ready_i,
      .done_o(done),
      .lost_o(lost),
      .err_valid_o(err_valid),
      .err_o(err),
      .err_ready_i,
      .killed_o(killed),
      .retired_o(retired),
      .idle_o(idle)
  );

  // depth unit stand-in: one op at a time, answered in order
  assign zs_req_ready = !zs_rsp_valid_q || zs_rsp_ready;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      zs_rsp_valid_q <= 1'b0;
    end else if (zs_req_ready) begin
      zs_rsp_valid_q <= zs_req_valid && (zs_req.op != ZS_CLEAR);
    end
  end

  always_ff @(posedge clk_i) begin
    if (zs_req_ready && zs_req_valid) begin
      zs_rsp_q.retire <= (zs_req.op == ZS_RETIRE);
      zs_rsp_q.tag <= zs_req.tag;
      zs_rsp_q.pass <= (zs_req.op == ZS_STORE) ? zs_req.coverage : (zs_req.coverage & {16{pass_i}});
    end
  end

  // Each tag records its place in dispatch order, which follows submission order because the
  // quads that pass the early stage wait for dispatch in order.
  logic [7:0] linked_q;
  logic [Tags-1:0][7:0] order_q;
  logic [Tags-1:0] live_q;
  logic [Tags-1:0][6:0] place_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      linked_q <= '0;
      live_q   <= '0;
    end else begin
      if (dut.link_fire) begin
        linked_q <= linked_q + 1'b1;
      end
      if (dut.issue_fire) begin
        live_q[dut.issue.tag] <= 1'b0;
      end
      if (dut.link_fire) begin
        order_q[dut.disp_tag] <= linked_q;
        live_q[dut.disp_tag]  <= 1'b1;
        place_q[dut.disp_tag] <= {dut.hold.buffer, dut.link_pos};
      end
      if (dut.reclaim) begin
        live_q <= '0;
      end
    end
  end

  // a retiring quad is the oldest live quad at its position
  function automatic logic oldest_retires();
    logic [1:0] t;
    t = dut.issue.tag;
    for (int u = 0; u < Tags; u++) begin
      if (live_q[u] && (u != t) && (place_q[u] == place_q[t]) &&
          ((order_q[u] - order_q[t]) >= 8'h80)) begin
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  // properties, also written as concurrent assertions below
  logic oldest_ok;
  logic live_ok;
  logic alloc_ok;
  logic heads_ok;
  logic env_ok;

  assign oldest_ok = !dut.issue_fire || oldest_retires();
  assign live_ok = !dut.issue_fire || live_q[dut.issue.tag];
  assign alloc_ok = !(dut.alloc_fire && dut.alloc_late) || dut.free_vec[dut.free_tag];
  assign heads_ok = dut.u_tags.heads_unique() && ((dut.free_vec & dut.u_tags.head_q) == '0);
  assign env_ok = !(alloc_valid_i && clear_valid_i) && !abort_i;

  fsn_formal_check u_check (
      .clk_i,
      .rst_ni,
      .assume_i(env_ok),
      .assert_i({oldest_ok, live_ok, alloc_ok, heads_ok}),
      .cover_i (dut.issue_fire && !dut.u_tags.issue_last)
  );

  assume property (@(posedge clk_i) disable iff (!rst_ni) env_ok);
  assert property (@(posedge clk_i) disable iff (!rst_ni) oldest_ok);
  assert property (@(posedge clk_i) disable iff (!rst_ni) live_ok);
  assert property (@(posedge clk_i) disable iff (!rst_ni) alloc_ok);
  assert property (@(posedge clk_i) disable iff (!rst_ni) heads_ok);

endmodule
