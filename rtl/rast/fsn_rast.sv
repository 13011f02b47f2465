module fsn_rast
  import fsn_pkg::*;
#(
    parameter fsn_cfg_t CFG = FSN_CFG_LARGE,
    parameter type quad_t = logic,
    parameter type raster_beat_t = logic,
    parameter type setup_t = logic,
    parameter type hiz_tighten_t = logic
) (
    input logic clk_i,
    input logic rst_ni,
    input logic setup_valid_i,
    input setup_t setup_i,
    output logic setup_ready_o,
    input fsn_render_state_t [STATE_SETS-1:0] rstate_i,
    input fsn_pass_t pass_i,
    input fsn_ctrl_t ctrl_i,
    output logic beat_valid_o,
    output raster_beat_t beat_o,
    input logic beat_ready_i,
    input logic [CFG.lanes-1:0] tighten_valid_i,
    input hiz_tighten_t [CFG.lanes-1:0] tighten_i,
    output fsn_events_t events_o,
    output fsn_status_t status_o
);

  localparam int unsigned Lanes = CFG.lanes;
  localparam int unsigned TileW = $clog2(CFG.tile_size);
  localparam int unsigned QuadW = TileW - 1;
  localparam int unsigned CoordW = FIX_W + 1;
  localparam int unsigned EdgeW = EDGE_W + 1;
  localparam int unsigned GroupPx = (Lanes == 4) ? 4 : 2;
  localparam int unsigned GroupPxW = $clog2(GroupPx);
  localparam int unsigned BlockPx = 8;
  localparam int unsigned GroupsSide = BlockPx / GroupPx;
  localparam int unsigned GroupsSideW = $clog2(GroupsSide);
  localparam int unsigned Groups = GroupsSide * GroupsSide;
  localparam int unsigned Cols = CFG.tile_size / GroupPx;
  localparam int unsigned ColW = $clog2(Cols);
  localparam int unsigned BlockW = ColW - GroupsSideW;
  localparam int unsigned GroupIdxW = $clog2(Groups);
  localparam int unsigned RectW = PIXEL_W + 3;
  localparam int unsigned Stages = 6;
  localparam int unsigned BlockSideW = TileW - 3;
  localparam zfix_t DepthTop = zfix_t'(1) << 48;
  localparam zfix_t DepthMargin = zfix_t'(1) << 25;

  typedef logic signed [RectW-1:0] rect_t;

  // triangle as the walk and the lanes see it, pixel limits tile-relative and inclusive
  typedef struct packed {
    fsn_ritem_e kind;
    fsn_tile_t tile;
    logic [2:0][CoordW-1:0] edge_a;
    logic [2:0][CoordW-1:0] edge_b;
    logic [2:0][EDGE_W-1:0] edge_c;
    logic [DEPTH_PLANE_W-1:0] depth_c;
    logic [DEPTH_COEF_W-1:0] depth_x;
    logic [DEPTH_COEF_W-1:0] depth_y;
    logic [2:0][INTERP_PLANE_W-1:0] interp_c;
    logic [2:0][INTERP_COEF_W-1:0] interp_x;
    logic [2:0][INTERP_COEF_W-1:0] interp_y;
    logic [2:0][31:0] handle;
    logic front_facing;
    slot_t slot;
    draw_id_t draw_id;
    logic [TileW-1:0] lo_x;
    logic [TileW-1:0] lo_y;
    logic [TileW-1:0] hi_x;
    logic [TileW-1:0] hi_y;
  } tri_t;

  // reset release
  logic started_q;
  logic abort;
  logic adv;

  assign abort = ctrl_i.abort;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      started_q <= 1'b0;
    end else begin
      started_q <= 1'b1;
    end
  end

  // load stage
  logic load_valid_q;
  setup_t load_q;
  tri_t load_tri;
  logic load_skip;
  logic load_marker;
  logic [2:0][EdgeW-1:0] load_reach;
  logic [2:0][Cols-1:0][EdgeW-1:0] load_col_step;
  logic [2:0][Cols-1:0][EdgeW-1:0] load_row_step;

  always_comb begin
    fsn_rect_t viewport;
    fsn_rect_t scissor;
    logic scissor_enable;
    rect_t origin_x;
    rect_t origin_y;
    rect_t lo_x;
    rect_t lo_y;
    rect_t hi_x;
    rect_t hi_y;

    viewport = rstate_i[load_q.slot].viewport_rect;
    scissor = rstate_i[load_q.slot].scissor;
    scissor_enable = rstate_i[load_q.slot].scissor_enable;
    origin_x = rect_t'({load_q.tile.tile_x, TileW'(0)});
    origin_y = rect_t'({load_q.tile.tile_y, TileW'(0)});

    lo_x = rect_t'(load_q.box_x0);
    lo_y = rect_t'(load_q.box_y0);
    hi_x = rect_t'(load_q.box_x1);
    hi_y = rect_t'(load_q.box_y1);
    if (rect_t'(viewport.x0) - origin_x > lo_x) lo_x = rect_t'(viewport.x0) - origin_x;
    if (rect_t'(viewport.y0) - origin_y > lo_y) lo_y = rect_t'(viewport.y0) - origin_y;
    if (rect_t'(viewport.x1) - origin_x - 1 < hi_x) hi_x = rect_t'(viewport.x1) - origin_x - 1;
    if (rect_t'(viewport.y1) - origin_y - 1 < hi_y) hi_y = rect_t'(viewport.y1) - origin_y - 1;
    if (scissor_enable) begin
      if (rect_t'(scissor.x0) - origin_x > lo_x) lo_x = rect_t'(scissor.x0) - origin_x;
      if (rect_t'(scissor.y0) - origin_y > lo_y) lo_y = rect_t'(scissor.y0) - origin_y;
      if (rect_t'(scissor.x1) - origin_x - 1 < hi_x) hi_x = rect_t'(scissor.x1) - origin_x - 1;
      if (rect_t'(scissor.y1) - origin_y - 1 < hi_y) hi_y = rect_t'(scissor.y1) - origin_y - 1;
    end
    if (rect_t'(pass_i.width) - origin_x - 1 < hi_x) hi_x = rect_t'(pass_i.width) - origin_x - 1;
    if (rect_t'(pass_i.height) - origin_y - 1 < hi_y) hi_y = rect_t'(pass_i.height) - origin_y - 1;

    load_marker = (load_q.kind != RITEM_TRIANGLE);
    load_skip = load_q.empty || (lo_x > hi_x) || (lo_y > hi_y);

    load_tri.kind = load_q.kind;
    load_tri.tile = load_q.tile;
    load_tri.edge_a = load_q.edge_a;
    load_tri.edge_b = load_q.edge_b;
    load_tri.edge_c = load_q.edge_c;
    load_tri.depth_c = load_q.depth_c;
    load_tri.depth_x = load_q.depth_x;
    load_tri.depth_y = load_q.depth_y;
    load_tri.interp_c = load_q.interp_c;
    load_tri.interp_x = load_q.interp_x;
    load_tri.interp_y = load_q.interp_y;
    load_tri.handle = load_q.handle;
    load_tri.front_facing = load_q.front_facing;
    load_tri.slot = load_q.slot;
    load_tri.draw_id = load_q.draw_id;
    load_tri.lo_x = TileW'(lo_x);
    load_tri.lo_y = TileW'(lo_y);
    load_tri.hi_x = TileW'(hi_x);
    load_tri.hi_y = TileW'(hi_y);
  end

  // each edge at the farthest sample of a group, as a constant plus column and row steps
  always_comb begin
    for (int i = 0; i < 3; i++) begin
      logic signed [EdgeW-1:0] a;
      logic signed [EdgeW-1:0] b;
      logic signed [EdgeW-1:0] reach_x;
      logic signed [EdgeW-1:0] reach_y;
      a = EdgeW'($signed(load_q.edge_a[i]));
      b = EdgeW'($signed(load_q.edge_b[i]));
      reach_x = (a < 0) ? (a <<< 5) : (a <<< (SUBPIXEL_BITS + GroupPxW)) - (a <<< 5);
      reach_y = (b < 0) ? (b <<< 5) : (b <<< (SUBPIXEL_BITS + GroupPxW)) - (b <<< 5);
      load_reach[i] = EdgeW'($signed(load_q.edge_c[i])) + reach_x + reach_y;
      for (int col = 0; col < Cols; col++) begin
        load_col_step[i][col] = EdgeW'(a * col) <<< (SUBPIXEL_BITS + GroupPxW);
        load_row_step[i][col] = EdgeW'(b * col) <<< (SUBPIXEL_BITS + GroupPxW);
      end
    end
  end

  // walk stage, one 8x8 block per cycle
  logic walk_valid_q;
  logic walk_marker_q;
  logic walk_skip_q;
  tri_t walk_tri_q;
  logic [2:0][EdgeW-1:0] walk_reach_q;
  logic [2:0][Cols-1:0][EdgeW-1:0] walk_col_step_q;
  logic [2:0][Cols-1:0][EdgeW-1:0] walk_row_step_q;
  logic [BlockW-1:0] walk_bx_q;
  logic [BlockW-1:0] walk_by_q;
  logic [Groups-1:0] block_mask;
  logic walk_last_block;

  always_comb begin
    for (int g = 0; g < Groups; g++) begin
      logic [ColW-1:0] col;
      logic [ColW-1:0] row;
      logic [TileW:0] x0;
      logic [TileW:0] y0;
      logic live;
      col = {walk_bx_q, GroupsSideW'(g % GroupsSide)};
      row = {walk_by_q, GroupsSideW'(g / GroupsSide)};
      x0 = (TileW + 1)'(col) << GroupPxW;
      y0 = (TileW + 1)'(row) << GroupPxW;
      live = (x0 <= (TileW + 1)'(walk_tri_q.hi_x)) && (x0 + (TileW + 1)'(GroupPx - 1) >= (TileW + 1)'(walk_tri_q.lo_x)) &&
          (y0 <= (TileW + 1)'(walk_tri_q.hi_y)) && (y0 + (TileW + 1)'(GroupPx - 1) >= (TileW + 1)'(walk_tri_q.lo_y));
      for (int i = 0; i < 3; i++) begin
        logic [EdgeW-1:0] reach;
        reach = walk_reach_q[i] + walk_col_step_q[i][col] + walk_row_step_q[i][row];
        live &= !reach[EdgeW-1];
      end
      block_mask[g] = live;
    end
  end

  assign walk_last_block = (walk_bx_q == BlockW'(walk_tri_q.hi_x >> 3)) && (walk_by_q == BlockW'(walk_tri_q.hi_y >> 3));

  // group stage, one group of quads per cycle
  logic group_valid_q;
  logic group_marker_q;
  logic [Groups-1:0] group_mask_q;
  logic [BlockW-1:0] group_bx_q;
  logic [BlockW-1:0] group_by_q;
  tri_t group_tri_q;
  logic [GroupIdxW-1:0] group_pick;
  logic group_last;
  logic group_free;

  always_comb begin
    group_pick = '0;
    for (int g = Groups - 1; g >= 0; g--) begin
      if (group_mask_q[g]) group_pick = GroupIdxW'(g);
    end
  end

  assign group_last = ((group_mask_q & ~(Groups'(1) << group_pick)) == '0);
  assign group_free = !group_valid_q || group_last;

  // stepping decisions
  logic walk_load_m;
  logic walk_block_done;
  logic walk_move;
  logic load_move;

  always_comb begin
    walk_load_m = 1'b0;
    walk_block_done = 1'b0;
    walk_move = 1'b1;
    if (walk_valid_q) begin
      if (walk_marker_q) begin
        walk_load_m = group_free;
        walk_move   = group_free;
      end else if (!walk_skip_q) begin
        walk_load_m = (block_mask != '0) && group_free;
        walk_block_done = (block_mask == '0) || group_free;
        walk_move = walk_block_done && walk_last_block;
      end
    end
  end

  assign load_move = walk_move;
  assign setup_ready_o = started_q && (abort || (adv && (!load_valid_q || load_move)));

  // group stage output register
  logic issue_valid_q;
  logic issue_marker_q;
  logic [ColW-1:0] issue_col_q;
  logic [ColW-1:0] issue_row_q;
  tri_t issue_tri_q;

  // lane pipeline
  logic [Stages-1:0] stage_valid_q;
  logic [Stages-1:0] stage_marker_q;
  tri_t stage1_tri_q;
  logic [DEPTH_PLANE_W-1:0] stage1_depth_x3_q;
  logic [DEPTH_PLANE_W-1:0] stage1_depth_y3_q;
  logic [2:0][7:0][EdgeW-1:0] stage2_edge_dx_q;
  logic [2:0][7:0][EdgeW-1:0] stage2_edge_dy_q;
  logic [7:0][DEPTH_PLANE_W-1:0] stage2_depth_dx_q;
  logic [7:0][DEPTH_PLANE_W-1:0] stage2_depth_dy_q;
  logic [2:0][INTERP_PLANE_W-1:0] stage2_interp_dx_q;
  logic [2:0][INTERP_PLANE_W-1:0] stage2_interp_dy_q;
  logic [TileW-1:0] stage2_lo_x_q;
  logic [TileW-1:0] stage2_lo_y_q;
  logic [TileW-1:0] stage2_hi_x_q;
  logic [TileW-1:0] stage2_hi_y_q;
  raster_beat_t [Stages:2] stage_beat_q;
  quad_t [Lanes-1:0] lane_quad;
  logic [Lanes-1:0] lane_covered;
  zfix_t [Lanes-1:0] lane_depth_low;
  zfix_t [Lanes-1:0] lane_depth_high;

  assign beat_valid_o = stage_valid_q[Stages-1] && (stage_marker_q[Stages-1] || (lane_covered != '0));
  assign adv = !beat_valid_o || beat_ready_i;

  // control state
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      load_valid_q  <= 1'b0;
      walk_valid_q  <= 1'b0;
      group_valid_q <= 1'b0;
      issue_valid_q <= 1'b0;
      stage_valid_q <= '0;
    end else if (abort) begin
      load_valid_q <= 1'b0;
      walk_valid_q <= 1'b0;
      group_valid_q <= 1'b0;
      issue_valid_q <= 1'b0;
      stage_valid_q[Stages-2:0] <= '0;
      if (adv) begin
        stage_valid_q[Stages-1] <= 1'b0;
      end
    end else if (adv) begin
      if (!load_valid_q || load_move) begin
        load_valid_q <= setup_valid_i;
      end
      if (walk_move) begin
        walk_valid_q <= load_valid_q;
      end
      if (walk_load_m) begin
        group_valid_q <= 1'b1;
      end else if (group_valid_q && group_last) begin
        group_valid_q <= 1'b0;
      end
      issue_valid_q <= group_valid_q;
      stage_valid_q <= {stage_valid_q[Stages-2:0], issue_valid_q};
    end
  end

  // datapath registers
  always_ff @(posedge clk_i) begin
    if (adv) begin
      if (!load_valid_q || load_move) begin
        load_q <= setup_i;
      end

      if (walk_move) begin
        walk_marker_q <= load_marker;
        walk_skip_q <= load_skip;
        walk_tri_q <= load_tri;
        walk_reach_q <= load_reach;
        walk_col_step_q <= load_col_step;
        walk_row_step_q <= load_row_step;
        walk_bx_q <= BlockW'(load_tri.lo_x >> 3);
        walk_by_q <= BlockW'(load_tri.lo_y >> 3);
      end else if (walk_block_done) begin
        if (walk_bx_q == BlockW'(walk_tri_q.hi_x >> 3)) begin
          walk_bx_q <= BlockW'(walk_tri_q.lo_x >> 3);
          walk_by_q <= walk_by_q + 1'b1;
        end else begin
          walk_bx_q <= walk_bx_q + 1'b1;
        end
      end

      if (walk_load_m) begin
        group_marker_q <= walk_marker_q;
        group_mask_q <= walk_marker_q ? Groups'(1) : block_mask;
        group_bx_q <= walk_bx_q;
        group_by_q <= walk_by_q;
        group_tri_q <= walk_tri_q;
      end else if (group_valid_q) begin
        group_mask_q[group_pick] <= 1'b0;
      end

      issue_marker_q <= group_marker_q;
      issue_col_q <= {group_bx_q, GroupsSideW'(group_pick % GroupsSide)};
      issue_row_q <= {group_by_q, GroupsSideW'(group_pick / GroupsSide)};
      issue_tri_q <= group_tri_q;

      stage_marker_q <= {stage_marker_q[Stages-2:0], issue_marker_q};
      stage1_tri_q <= issue_tri_q;
      stage1_depth_x3_q <= triple(issue_tri_q.depth_x);
      stage1_depth_y3_q <= triple(issue_tri_q.depth_y);
    end
  end

  // The depth steps are odd multiples of 32 of a 66-bit coefficient. Three times the
  // coefficient is taken a stage early, so each step needs one add.
  function automatic logic [DEPTH_PLANE_W-1:0] triple(logic [DEPTH_COEF_W-1:0] coef);
    logic [DEPTH_PLANE_W-1:0] single;
    single = DEPTH_PLANE_W'($signed(coef));
    return single + (single << 1);
  endfunction

  function automatic logic [DEPTH_PLANE_W-1:0] multiple(
      logic [DEPTH_PLANE_W-1:0] single, logic [DEPTH_PLANE_W-1:0] tripled, int factor);
    unique case (factor)
      0: return '0;
      1: return single;
      2: return single << 1;
      default: return tripled;
    endcase
  endfunction

  function automatic logic [DEPTH_PLANE_W-1:0] depth_step(
      logic [DEPTH_COEF_W-1:0] coef, logic [DEPTH_PLANE_W-1:0] tripled, int odd);
    logic [DEPTH_PLANE_W-1:0] single;
    single = DEPTH_PLANE_W'($signed(coef));
    return ((multiple(single, tripled, odd / 4) << 2) + multiple(single, tripled, odd % 4)) << 5;
  endfunction

  // per-beat sample offsets, x position j is 256 * (j / 4) + 32 + 64 * (j % 4) in the quad
  always_ff @(posedge clk_i) begin
    if (adv) begin
      for (int j = 0; j < 8; j++) begin
        int offset;
        offset = 256 * (j / 4) + 32 + 64 * (j % 4);
        for (int i = 0; i < 3; i++) begin
          stage2_edge_dx_q[i][j] <= EdgeW'($signed(stage1_tri_q.edge_a[i]) * offset);
          stage2_edge_dy_q[i][j] <= EdgeW'($signed(stage1_tri_q.edge_b[i]) * offset);
        end
        stage2_depth_dx_q[j] <= depth_step(stage1_tri_q.depth_x, stage1_depth_x3_q, offset / 32);
        stage2_depth_dy_q[j] <= depth_step(stage1_tri_q.depth_y, stage1_depth_y3_q, offset / 32);
      end
      for (int k = 0; k < 3; k++) begin
        stage2_interp_dx_q[k] <= INTERP_PLANE_W'($signed(
            stage1_tri_q.interp_x[k]
        )) << SUBPIXEL_BITS;
        stage2_interp_dy_q[k] <= INTERP_PLANE_W'($signed(
            stage1_tri_q.interp_y[k]
        )) << SUBPIXEL_BITS;
      end
      stage2_lo_x_q <= stage1_tri_q.lo_x;
      stage2_lo_y_q <= stage1_tri_q.lo_y;
      stage2_hi_x_q <= stage1_tri_q.hi_x;
      stage2_hi_y_q <= stage1_tri_q.hi_y;
    end
  end

  // beat fields ride along with the lanes
  raster_beat_t stage1_beat;

  always_comb begin
    stage1_beat = '0;
    stage1_beat.kind = stage1_tri_q.kind;
    stage1_beat.tile = stage1_tri_q.tile;
    stage1_beat.handle = stage1_tri_q.handle;
    stage1_beat.front_facing = stage1_tri_q.front_facing;
    stage1_beat.slot = stage1_tri_q.slot;
    stage1_beat.draw_id = stage1_tri_q.draw_id;
  end

  always_ff @(posedge clk_i) begin
    if (adv) begin
      stage_beat_q[2] <= stage1_beat;
      for (int s = 3; s <= Stages; s++) begin
        stage_beat_q[s] <= stage_beat_q[s-1];
      end
    end
  end

  for (genvar l = 0; l < Lanes; l++) begin : g_lane
    logic [QuadW-1:0] quad_x;
    logic [QuadW-1:0] quad_y;

    if (Lanes == 4) begin : g_pair
      assign quad_x = {issue_col_q, l[0]};
      assign quad_y = {issue_row_q, l[1]};
    end else begin : g_single
      assign quad_x = QuadW'(issue_col_q);
      assign quad_y = QuadW'(issue_row_q);
    end

    fsn_rast_lane #(
        .CFG(CFG),
        .quad_t(quad_t)
    ) u_lane (
        .clk_i       (clk_i),
        .en_i        (adv),
        .quad_x_i    (quad_x),
        .quad_y_i    (quad_y),
        .edge_a_i    (issue_tri_q.edge_a),
        .edge_b_i    (issue_tri_q.edge_b),
        .depth_x_i   (issue_tri_q.depth_x),
        .depth_y_i   (issue_tri_q.depth_y),
        .interp_x_i  (issue_tri_q.interp_x),
        .interp_y_i  (issue_tri_q.interp_y),
        .edge_c_i    (stage1_tri_q.edge_c),
        .depth_c_i   (stage1_tri_q.depth_c),
        .interp_c_i  (stage1_tri_q.interp_c),
        .edge_dx_i   (stage2_edge_dx_q),
        .edge_dy_i   (stage2_edge_dy_q),
        .depth_dx_i  (stage2_depth_dx_q),
        .depth_dy_i  (stage2_depth_dy_q),
        .interp_dx_i (stage2_interp_dx_q),
        .interp_dy_i (stage2_interp_dy_q),
        .lo_x_i      (stage2_lo_x_q),
        .lo_y_i      (stage2_lo_y_q),
        .hi_x_i      (stage2_hi_x_q),
        .hi_y_i      (stage2_hi_y_q),
        .quad_o      (lane_quad[l]),
        .covered_o   (lane_covered[l]),
        .depth_low_o (lane_depth_low[l]),
        .depth_high_o(lane_depth_high[l])
    );
  end

  // hierarchical Z, one bound per lane, tile buffer and 8x8 block
  logic [1:0] parity_q;
  zfix_t clear_low;
  zfix_t clear_high;
  zfix_t clear_low_q;
  zfix_t clear_high_q;
  logic d32f;
  fsn_render_state_t out_state;
  fsn_stencil_face_t out_face;
  logic out_marker;
  logic out_fire;
  logic out_start;
  logic hiz_test;
  logic hiz_loosen;
  logic may_lower;
  logic may_raise;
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
  assign out_marker = stage_marker_q[Stages-1];
  assign out_fire = beat_valid_o && beat_ready_i && !abort;
  assign out_start = out_fire && (stage_beat_q[Stages].kind == RITEM_TILE_START);
  assign out_state = rstate_i[stage_beat_q[Stages].slot];
  assign out_face = stage_beat_q[Stages].front_facing ? out_state.stencil.front :
      out_state.stencil.back;

  // Stencil updates of a failing quad would be lost with it, so a quad is tested only
  // when a depth failure leaves its stencil alone.
  assign hiz_test = out_state.depth.hiz_enable && out_state.depth.enable &&
      !out_state.flags.shader_depth && (!out_state.stencil.enable || d32f ||
      (out_face.write_mask == '0) ||
      ((out_face.fail_op == STENCIL_KEEP) && (out_face.depth_fail_op == STENCIL_KEEP)));

  // directions in which a quad of the draw can move a stored depth
  always_comb begin
    may_lower = 1'b0;
    may_raise = 1'b0;
    if (out_state.depth.enable && out_state.depth.write) begin
      unique case (out_state.depth.func)
        CMP_LESS, CMP_LEQUAL: may_lower = 1'b1;
        CMP_GREATER, CMP_GEQUAL: may_raise = 1'b1;
        CMP_NOTEQUAL, CMP_ALWAYS: begin
          may_lower = 1'b1;
          may_raise = 1'b1;
        end
        default: ;
      endcase
    end
  end

  assign hiz_loosen = may_lower || may_raise;

  // the range a written sample can take, widened by the rounding of the conversion
  for (genvar l = 0; l < Lanes; l++) begin : g_range
    assign lane_low[l] = out_state.flags.shader_depth ? '0 :
        (lane_depth_low[l] < DepthMargin) ? '0 : lane_depth_low[l] - DepthMargin;
    assign lane_high[l] = out_state.flags.shader_depth ? DepthTop :
        (lane_depth_high[l] > DepthTop - DepthMargin) ? DepthTop : lane_depth_high[l] + DepthMargin;
  end


  // a beat held by backpressure keeps its decision, so the offer does not change
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_q <= 1'b0;
      keep_q <= '0;
    end else begin
      held_q <= beat_valid_o && !beat_ready_i && !abort;
      keep_q <= keep;
    end
  end

  assign keep = held_q ? keep_q : keep_now;

  for (genvar l = 0; l < Lanes; l++) begin : g_bound
    logic loose_fire;

    assign loose_fire = out_fire && !out_marker && lane_covered[l] && keep[l] && hiz_loosen;

    fsn_rast_hiz #(
        .CFG(CFG),
        .hiz_tighten_t(hiz_tighten_t)
    ) u_hiz (
        .clk_i,
        .rst_ni,
        .abort_i(abort),
        .started_i(started_q),
        .index_i({
          stage_beat_q[Stages].tile.buffer,
          lane_quad[l].quad_y[QuadW-1-:BlockSideW],
          lane_quad[l].quad_x[QuadW-1-:BlockSideW]
        }),
        .depth_low_i(lane_depth_low[l]),
        .depth_high_i(lane_depth_high[l]),
        .write_low_i(lane_low[l]),
        .write_high_i(lane_high[l]),
        .func_i(out_state.depth.func),
        .test_i(hiz_test),
        .may_lower_i(may_lower),
        .may_raise_i(may_raise),
        .loosen_i(loose_fire),
        .keep_o(keep_now[l]),
        .start_i(out_start),
        .start_buffer_i(stage_beat_q[Stages].tile.buffer),
        .start_reload_i(stage_beat_q[Stages].tile.reload),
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
    end else if (abort) begin
      parity_q <= '0;
    end else if (out_start) begin
      parity_q[stage_beat_q[Stages].tile.buffer] <= !parity_q[stage_beat_q[Stages].tile.buffer];
    end
  end

  // output beat
  logic [2:0] quad_count;
  logic [2:0] reject_count;

  always_comb begin
    beat_o = stage_beat_q[Stages];
    beat_o.quad = lane_quad;
    beat_o.lane_valid = out_marker ? '0 : (lane_covered & keep);
    beat_o.hiz_loosen = !out_marker && hiz_loosen;
    quad_count = '0;
    reject_count = '0;
    for (int l = 0; l < Lanes; l++) begin
      quad_count   = quad_count + 3'(beat_o.lane_valid[l]);
      reject_count = reject_count + 3'(lane_covered[l] && !keep[l]);
    end
  end

  // counts leave a cycle late, off the path through the bound test
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      events_o <= '0;
    end else begin
      events_o <= '0;
      if (beat_valid_o && beat_ready_i && !out_marker) begin
        events_o.quads_rasterized <= quad_count;
        events_o.hiz_reject <= reject_count;
      end
    end
  end

  assign status_o = '{
          idle:
          !
          load_valid_q
          && !
          walk_valid_q
          && !
          group_valid_q
          && !
          issue_valid_q
          && (
          stage_valid_q == '0
          ),
          default: '0
      };

  logic unused_inputs;
  assign unused_inputs = ^{ctrl_i, pass_i, group_tri_q.kind, out_state, out_face};

  assert property (@(posedge clk_i) disable iff (!rst_ni) beat_valid_o && !beat_ready_i && !ctrl_i.abort
                   |=> beat_valid_o && $stable(
      beat_o
  ));
  assert property (@(posedge clk_i) disable iff (!rst_ni) !started_q |-> !setup_ready_o);
  assert property (@(posedge clk_i) disable iff (!rst_ni) group_valid_q |-> group_mask_q != '0);

  for (genvar l = 0; l < Lanes; l++) begin : g_hiz_check
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     beat_valid_o && lane_covered[l] && !keep[l] |-> hiz_test && !out_marker);
  end

  for (genvar l = 0; l < Lanes; l++) begin : g_check
    if (Lanes == 4) begin : g_bank
      assert property (@(posedge clk_i) disable iff (!rst_ni) beat_valid_o && beat_o.lane_valid[l] |->
                       {beat_o.quad[l].quad_y[0], beat_o.quad[l].quad_x[0]} == 2'(l));
    end
    assert property (@(posedge clk_i) disable iff (!rst_ni) beat_valid_o && beat_o.lane_valid[l] |->
                     beat_o.quad[l].coverage != '0 && beat_o.kind == RITEM_TRIANGLE);
  end

endmodule
