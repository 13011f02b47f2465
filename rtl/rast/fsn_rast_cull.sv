module fsn_rast_cull
  import fsn_pkg::*;
#(
    parameter fsn_cfg_t CFG = FSN_CFG_LARGE,
    parameter type quad_t = logic,
    parameter type raster_beat_t = logic,
    parameter type hiz_tighten_t = logic
) (
    input logic clk_i,
    input logic rst_ni,
    input logic abort_i,
    input logic started_i,
    input fsn_render_state_t [STATE_SETS-1:0] rstate_i,
    input fsn_pass_t pass_i,

    // last lane stage, and the beat a stage before it
    input logic advance_i,
    input raster_beat_t next_beat_i,
    input logic beat_valid_i,
    input logic beat_ready_i,
    input logic marker_i,
    input raster_beat_t beat_i,
    input quad_t [CFG.lanes-1:0] lane_quad_i,
    input logic [CFG.lanes-1:0][$clog2(CFG.tile_size)-2:0] lane_next_x_i,
    input logic [CFG.lanes-1:0][$clog2(CFG.tile_size)-2:0] lane_next_y_i,
    input logic [CFG.lanes-1:0] lane_covered_i,
    input zfix_t [CFG.lanes-1:0] lane_depth_low_i,
    input zfix_t [CFG.lanes-1:0] lane_depth_high_i,

    output raster_beat_t beat_o,
    output fsn_events_t  events_o,

    input logic [CFG.lanes-1:0] tighten_valid_i,
    input hiz_tighten_t [CFG.lanes-1:0] tighten_i
);

  localparam int unsigned Lanes = CFG.lanes;
  localparam int unsigned TileW = $clog2(CFG.tile_size);
  localparam int unsigned QuadW = TileW - 1;
  localparam int unsigned BlockSideW = TileW - 3;
  localparam zfix_t DepthTop = zfix_t'(1) << 48;
  localparam zfix_t DepthMargin = zfix_t'(1) << 25;

  // hierarchical Z, one bound per lane, tile buffer and 8x8 block
  logic [1:0] parity_q;
  zfix_t clear_low;
  zfix_t clear_high;
  zfix_t clear_low_q;
  zfix_t clear_high_q;
  logic d32f;
  logic out_fire;
  logic out_start;
  logic hiz_test;
  logic hiz_loosen;
  logic may_lower;
  logic may_raise;
  logic may_lower_q;
  logic may_raise_q;
  zfix_t [Lanes-1:0] lane_low;
  zfix_t [Lanes-1:0] lane_high;
  logic [Lanes-1:0] keep;
  logic [Lanes-1:0] keep_now;
  logic [Lanes-1:0] keep_q;
  logic held_q;

  assign d32f = (pass_i.depth_format == DEPTH_D32F);

  fsn_zs_bound u_clear_bound (
      .value_i(d32f ? pass_i.depth_clear : {8'h00, pass_i.depth_clear[23:0]}),
      .d32f_i (d32f),
      .low_o  (clear_low),
      .high_o (clear_high)
  );

  always_ff @(posedge clk_i) begin
    clear_low_q  <= clear_low;
    clear_high_q <= clear_high;
  end

  // draw state of the beat at the output
  assign out_fire  = beat_valid_i && beat_ready_i && !abort_i;
  assign out_start = out_fire && (beat_i.kind == RITEM_TILE_START);

  // The draw state is decoded from the beat a stage before the output and registered with it,
  // to keep the state table's read off the path through the bound test. A slot keeps its state
  // while a beat of it is in flight.
  fsn_render_state_t next_state;
  fsn_stencil_face_t next_face;
  logic test_draw_q;
  logic test_stencil_q;
  logic shader_depth_q;
  fsn_cmp_e func_q;

  assign next_state = rstate_i[next_beat_i.slot];
  assign next_face  = next_beat_i.front_facing ? next_state.stencil.front : next_state.stencil.back;

  always_ff @(posedge clk_i) begin
    if (advance_i) begin
      test_draw_q <= next_state.depth.hiz_enable && next_state.depth.enable &&
          !next_state.flags.shader_depth;
      test_stencil_q <= !next_state.stencil.enable || (next_face.write_mask == '0) ||
          ((next_face.fail_op == STENCIL_KEEP) && (next_face.depth_fail_op == STENCIL_KEEP));
      shader_depth_q <= next_state.flags.shader_depth;
      func_q <= next_state.depth.func;
      may_lower_q <= 1'b0;
      may_raise_q <= 1'b0;
      if (next_state.depth.enable && next_state.depth.write) begin
        unique case (next_state.depth.func)
          CMP_LESS, CMP_LEQUAL: may_lower_q <= 1'b1;
          CMP_GREATER, CMP_GEQUAL: may_raise_q <= 1'b1;
          CMP_NOTEQUAL, CMP_ALWAYS: begin
            may_lower_q <= 1'b1;
            may_raise_q <= 1'b1;
          end
          default: ;
        endcase
      end
    end
  end

  // Stencil updates of a failing quad would be lost with it, so a quad is tested only
  // when a depth failure leaves its stencil alone.
  assign hiz_test   = test_draw_q && (test_stencil_q || d32f);
  assign may_lower  = may_lower_q;
  assign may_raise  = may_raise_q;
  assign hiz_loosen = may_lower || may_raise;

  // the range a written sample can take, widened by the rounding of the conversion
  for (genvar l = 0; l < Lanes; l++) begin : g_range
    assign lane_low[l] = shader_depth_q ? '0 :
        (lane_depth_low_i[l] < DepthMargin) ? '0 : lane_depth_low_i[l] - DepthMargin;
    assign lane_high[l] = shader_depth_q ? DepthTop :
        (lane_depth_high_i[l] > DepthTop - DepthMargin) ? DepthTop : lane_depth_high_i[l] + DepthMargin;
  end

  // a beat held by backpressure keeps its decision, so the offer does not change
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_q <= 1'b0;
      keep_q <= '0;
    end else begin
      held_q <= beat_valid_i && !beat_ready_i && !abort_i;
      keep_q <= keep;
    end
  end

  assign keep = held_q ? keep_q : keep_now;

  for (genvar l = 0; l < Lanes; l++) begin : g_bound
    logic loose_fire;

    assign loose_fire = out_fire && !marker_i && lane_covered_i[l] && keep[l] && hiz_loosen;

    fsn_rast_hiz #(
        .CFG(CFG),
        .hiz_tighten_t(hiz_tighten_t)
    ) u_hiz (
        .clk_i,
        .rst_ni,
        .abort_i(abort_i),
        .started_i(started_i),
        .index_i({
          beat_i.tile.buffer,
          lane_quad_i[l].quad_y[QuadW-1-:BlockSideW],
          lane_quad_i[l].quad_x[QuadW-1-:BlockSideW]
        }),
        .advance_i(advance_i),
        .next_index_i({
          next_beat_i.tile.buffer,
          lane_next_y_i[l][QuadW-1-:BlockSideW],
          lane_next_x_i[l][QuadW-1-:BlockSideW]
        }),
        .depth_low_i(lane_depth_low_i[l]),
        .depth_high_i(lane_depth_high_i[l]),
        .write_low_i(lane_low[l]),
        .write_high_i(lane_high[l]),
        .func_i(func_q),
        .test_i(hiz_test),
        .may_lower_i(may_lower),
        .may_raise_i(may_raise),
        .loosen_i(loose_fire),
        .keep_o(keep_now[l]),
        .start_i(out_start),
        .start_buffer_i(beat_i.tile.buffer),
        .start_reload_i(beat_i.tile.reload),
        .clear_low_i(clear_low_q),
        .clear_high_i(clear_high_q),
        .parity_i(parity_q),
        .tighten_valid_i(tighten_valid_i[l]),
        .tighten_i(tighten_i[l])
    );
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      parity_q <= '0;
    end else if (abort_i) begin
      parity_q <= '0;
    end else if (out_start) begin
      parity_q[beat_i.tile.buffer] <= !parity_q[beat_i.tile.buffer];
    end
  end

  // output beat
  logic [2:0] quad_count;
  logic [2:0] reject_count;

  always_comb begin
    beat_o = beat_i;
    beat_o.quad = lane_quad_i;
    beat_o.lane_valid = marker_i ? '0 : (lane_covered_i & keep);
    beat_o.hiz_loosen = !marker_i && hiz_loosen;
    quad_count = '0;
    reject_count = '0;
    for (int l = 0; l < Lanes; l++) begin
      quad_count   = quad_count + 3'(beat_o.lane_valid[l]);
      reject_count = reject_count + 3'(lane_covered_i[l] && !keep[l]);
    end
  end

  // counts leave a cycle late, off the path through the bound test
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      events_o <= '0;
    end else begin
      events_o <= '0;
      if (beat_valid_i && beat_ready_i && !marker_i) begin
        events_o.quads_rasterized <= quad_count;
        events_o.hiz_reject <= reject_count;
      end
    end
  end

  logic unused_inputs;
  assign unused_inputs = ^{pass_i, next_state, next_face, next_beat_i};

  // assertions
  for (genvar l = 0; l < Lanes; l++) begin : g_hiz_check
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     beat_valid_i && lane_covered_i[l] && !keep[l] |-> hiz_test && !marker_i);
  end

  for (genvar l = 0; l < Lanes; l++) begin : g_check
    if (Lanes == 4) begin : g_bank
      assert property (@(posedge clk_i) disable iff (!rst_ni) beat_valid_i && beat_o.lane_valid[l] |->
                       {beat_o.quad[l].quad_y[0], beat_o.quad[l].quad_x[0]} == 2'(l));
    end
    assert property (@(posedge clk_i) disable iff (!rst_ni) beat_valid_i && beat_o.lane_valid[l] |->
                     beat_o.quad[l].coverage != '0 && beat_o.kind == RITEM_TRIANGLE);
  end

endmodule
