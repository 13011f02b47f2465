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
  localparam int unsigned ColW = $clog2(CFG.tile_size / GroupPx);
  localparam int unsigned Stages = 7;
  localparam int unsigned DepthParts = 6;
  localparam int unsigned DepthPart = (DEPTH_PLANE_W + DepthParts - 1) / DepthParts;
  localparam int unsigned DepthWide = DepthParts * DepthPart;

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

  // load, walk and group stages
  logic issue_valid;
  logic issue_marker;
  logic [ColW-1:0] issue_col;
  logic [ColW-1:0] issue_row;
  tri_t issue_tri;
  logic walk_idle;

  fsn_rast_walk #(
      .CFG(CFG),
      .setup_t(setup_t),
      .tri_t(tri_t)
  ) u_walk (
      .clk_i,
      .rst_ni,
      .abort_i(abort),
      .started_i(started_q),
      .adv_i(adv),
      .setup_valid_i,
      .setup_i,
      .setup_ready_o,
      .rstate_i,
      .pass_i,
      .issue_valid_o(issue_valid),
      .issue_marker_o(issue_marker),
      .issue_col_o(issue_col),
      .issue_row_o(issue_row),
      .issue_tri_o(issue_tri),
      .idle_o(walk_idle)
  );

  // lane pipeline
  logic [Stages-1:0] stage_valid_q;
  logic [Stages-1:0] stage_marker_q;
  tri_t stage1_tri_q;
  logic [2:0][CoordW-1:0] stage2_edge_a_q;
  logic [2:0][CoordW-1:0] stage2_edge_b_q;
  logic [2:0][EDGE_W-1:0] stage2_edge_c_q;
  logic [DEPTH_PLANE_W-1:0] stage2_depth_c_q;
  logic [2:0][INTERP_PLANE_W-1:0] stage2_interp_c_q;
  logic [7:0][DEPTH_PLANE_W-1:0] stage2_depth_step_x_sum_q;
  logic [7:0][DEPTH_PLANE_W-1:0] stage2_depth_step_x_carry_q;
  logic [7:0][DEPTH_PLANE_W-1:0] stage2_depth_step_y_sum_q;
  logic [7:0][DEPTH_PLANE_W-1:0] stage2_depth_step_y_carry_q;
  logic [2:0][INTERP_PLANE_W-1:0] stage2_interp_dx_q;
  logic [2:0][INTERP_PLANE_W-1:0] stage2_interp_dy_q;
  logic [2:0][INTERP_PLANE_W-1:0] stage2_interp_dxy_q;
  logic [TileW-1:0] stage2_lo_x_q;
  logic [TileW-1:0] stage2_lo_y_q;
  logic [TileW-1:0] stage2_hi_x_q;
  logic [TileW-1:0] stage2_hi_y_q;
  logic [2:0][QUAD_SAMPLES-1:0][EdgeW-1:0] stage3_edge_off_q;
  logic [QUAD_SAMPLES-1:0][DEPTH_PLANE_W-1:0] stage3_depth_off_q;
  logic [3:0][2:0][INTERP_PLANE_W-1:0] stage3_interp_off_q;
  logic [TileW-1:0] stage3_lo_x_q;
  logic [TileW-1:0] stage3_lo_y_q;
  logic [TileW-1:0] stage3_hi_x_q;
  logic [TileW-1:0] stage3_hi_y_q;
  raster_beat_t [Stages:2] stage_beat_q;
  quad_t [Lanes-1:0] lane_quad;
  logic [Lanes-1:0][QuadW-1:0] lane_next_x;
  logic [Lanes-1:0][QuadW-1:0] lane_next_y;
  logic [Lanes-1:0] lane_covered;
  zfix_t [Lanes-1:0] lane_depth_low;
  zfix_t [Lanes-1:0] lane_depth_high;

  assign beat_valid_o = stage_valid_q[Stages-1] && (stage_marker_q[Stages-1] || (lane_covered != '0));
  assign adv = !beat_valid_o || beat_ready_i;

  // control state
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage_valid_q <= '0;
    end else if (abort) begin
      stage_valid_q[Stages-2:0] <= '0;
      if (adv) begin
        stage_valid_q[Stages-1] <= 1'b0;
      end
    end else if (adv) begin
      stage_valid_q <= {stage_valid_q[Stages-2:0], issue_valid};
    end
  end

  // datapath registers
  always_ff @(posedge clk_i) begin
    if (adv) begin
      stage_marker_q <= {stage_marker_q[Stages-2:0], issue_marker};
      stage1_tri_q   <= issue_tri;
    end
  end

  // Index j of an axis sits at 256 * (j / 4) + 32 + 64 * (j % 4) in the quad, an odd multiple of
  // 32. The depth step of each index is taken a stage before the sample offsets as sum and carry
  // rows, so that each offset is one sum of the rows of an x and a y step.
  logic [7:0][DEPTH_PLANE_W-1:0] depth_step_x_sum;
  logic [7:0][DEPTH_PLANE_W-1:0] depth_step_x_carry;
  logic [7:0][DEPTH_PLANE_W-1:0] depth_step_y_sum;
  logic [7:0][DEPTH_PLANE_W-1:0] depth_step_y_carry;

  for (genvar j = 0; j < 8; j++) begin : g_step
    localparam logic [4:0] Odd = 5'(8 * (j / 4) + 1 + 2 * (j % 4));

    fsn_mul_tree #(
        .AW(DEPTH_COEF_W),
        .BW(5),
        .PW(DEPTH_PLANE_W),
        .Signed(1'b1)
    ) u_x (
        .a_i(stage1_tri_q.depth_x),
        .b_i(Odd),
        .sum_o(depth_step_x_sum[j]),
        .carry_o(depth_step_x_carry[j])
    );

    fsn_mul_tree #(
        .AW(DEPTH_COEF_W),
        .BW(5),
        .PW(DEPTH_PLANE_W),
        .Signed(1'b1)
    ) u_y (
        .a_i(stage1_tri_q.depth_y),
        .b_i(Odd),
        .sum_o(depth_step_y_sum[j]),
        .carry_o(depth_step_y_carry[j])
    );
  end

  // The offset add is split in six parts, each formed for both carries, because synthesis
  // otherwise builds it as a ripple adder. The words are padded to whole parts, and the carry
  // out of the top is dropped. The four step rows are first reduced to two by two levels of
  // full adders.
  function automatic logic [DEPTH_PLANE_W-1:0] depth_sum(logic [DEPTH_PLANE_W-1:0] a,
                                                         logic [DEPTH_PLANE_W-1:0] b);
    logic carry;
    logic [DepthWide-1:0] a_wide;
    logic [DepthWide-1:0] b_wide;
    logic [DepthWide-1:0] sum;
    logic [DepthPart:0] plain;
    logic [DepthPart:0] plus;
    a_wide = DepthWide'(a);
    b_wide = DepthWide'(b);
    carry  = 1'b0;
    for (int k = 0; k < DepthParts; k++) begin
      plain = {1'b0, a_wide[k*DepthPart+:DepthPart]} + {1'b0, b_wide[k*DepthPart+:DepthPart]};
      plus = {1'b0, a_wide[k*DepthPart+:DepthPart]} + {1'b0, b_wide[k*DepthPart+:DepthPart]} + 1'b1;
      sum[k*DepthPart+:DepthPart] = carry ? plus[DepthPart-1:0] : plain[DepthPart-1:0];
      carry = carry ? plus[DepthPart] : plain[DepthPart];
    end
    return sum[DEPTH_PLANE_W-1:0];
  endfunction

  function automatic logic [DEPTH_PLANE_W-1:0] depth_sum4(
      logic [DEPTH_PLANE_W-1:0] w, logic [DEPTH_PLANE_W-1:0] x, logic [DEPTH_PLANE_W-1:0] y,
      logic [DEPTH_PLANE_W-1:0] z);
    logic [DEPTH_PLANE_W-1:0] sum;
    logic [DEPTH_PLANE_W-1:0] carry;
    sum   = w ^ x ^ y;
    carry = ((w & x) | (w & y) | (x & y)) << 1;
    return depth_sum(sum ^ carry ^ z, ((sum & carry) | (sum & z) | (carry & z)) << 1);
  endfunction

  // plane constants, depth steps and pixel steps
  always_ff @(posedge clk_i) begin
    if (adv) begin
      stage2_edge_a_q   <= stage1_tri_q.edge_a;
      stage2_edge_b_q   <= stage1_tri_q.edge_b;
      stage2_edge_c_q   <= stage1_tri_q.edge_c;
      stage2_depth_c_q  <= stage1_tri_q.depth_c;
      stage2_interp_c_q <= stage1_tri_q.interp_c;
      for (int j = 0; j < 8; j++) begin
        stage2_depth_step_x_sum_q[j]   <= depth_step_x_sum[j] << 5;
        stage2_depth_step_x_carry_q[j] <= depth_step_x_carry[j] << 5;
        stage2_depth_step_y_sum_q[j]   <= depth_step_y_sum[j] << 5;
        stage2_depth_step_y_carry_q[j] <= depth_step_y_carry[j] << 5;
      end
      for (int k = 0; k < 3; k++) begin
        stage2_interp_dx_q[k] <= INTERP_PLANE_W'($signed(
            stage1_tri_q.interp_x[k]
        )) << SUBPIXEL_BITS;
        stage2_interp_dy_q[k] <= INTERP_PLANE_W'($signed(
            stage1_tri_q.interp_y[k]
        )) << SUBPIXEL_BITS;
        stage2_interp_dxy_q[k] <= (INTERP_PLANE_W'($signed(
            stage1_tri_q.interp_x[k]
        )) + INTERP_PLANE_W'($signed(
            stage1_tri_q.interp_y[k]
        ))) << SUBPIXEL_BITS;
      end
      stage2_lo_x_q <= stage1_tri_q.lo_x;
      stage2_lo_y_q <= stage1_tri_q.lo_y;
      stage2_hi_x_q <= stage1_tri_q.hi_x;
      stage2_hi_y_q <= stage1_tri_q.hi_y;
    end
  end

  // sample s of a pixel sits at index SampleX[s], SampleY[s] of the 64-unit grid
  localparam logic [3:0][1:0] SampleX = {2'd2, 2'd0, 2'd3, 2'd1};
  localparam logic [3:0][1:0] SampleY = {2'd3, 2'd2, 2'd1, 2'd0};

  // Sample offsets from the quad corner, one per sample of the quad, and pixel offsets, one per
  // pixel. The x and y parts are added here, once for all lanes, so that a lane adds a single
  // offset to its corner value.
  always_ff @(posedge clk_i) begin
    if (adv) begin
      for (int b = 0; b < QUAD_SAMPLES; b++) begin
        int jx;
        int jy;
        int offset_x;
        int offset_y;
        jx = 4 * ((b / SAMPLES) % 2) + int'(SampleX[b%SAMPLES]);
        jy = 4 * (b / (2 * SAMPLES)) + int'(SampleY[b%SAMPLES]);
        offset_x = 256 * (jx / 4) + 32 + 64 * (jx % 4);
        offset_y = 256 * (jy / 4) + 32 + 64 * (jy % 4);
        for (int i = 0; i < 3; i++) begin
          stage3_edge_off_q[i][b] <= EdgeW'($signed(stage2_edge_a_q[i]) * offset_x) +
              EdgeW'($signed(stage2_edge_b_q[i]) * offset_y);
        end
        stage3_depth_off_q[b] <= depth_sum4(
            stage2_depth_step_x_sum_q[jx],
            stage2_depth_step_x_carry_q[jx],
            stage2_depth_step_y_sum_q[jy],
            stage2_depth_step_y_carry_q[jy]
        );
      end
      for (int k = 0; k < 3; k++) begin
        stage3_interp_off_q[0][k] <= '0;
        stage3_interp_off_q[1][k] <= stage2_interp_dx_q[k];
        stage3_interp_off_q[2][k] <= stage2_interp_dy_q[k];
        stage3_interp_off_q[3][k] <= stage2_interp_dxy_q[k];
      end
      stage3_lo_x_q <= stage2_lo_x_q;
      stage3_lo_y_q <= stage2_lo_y_q;
      stage3_hi_x_q <= stage2_hi_x_q;
      stage3_hi_y_q <= stage2_hi_y_q;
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
      assign quad_x = {issue_col, l[0]};
      assign quad_y = {issue_row, l[1]};
    end else begin : g_single
      assign quad_x = QuadW'(issue_col);
      assign quad_y = QuadW'(issue_row);
    end

    fsn_rast_lane #(
        .CFG(CFG),
        .quad_t(quad_t)
    ) u_lane (
        .clk_i        (clk_i),
        .en_i         (adv),
        .quad_x_i     (quad_x),
        .quad_y_i     (quad_y),
        .edge_a_i     (issue_tri.edge_a),
        .edge_b_i     (issue_tri.edge_b),
        .depth_x_i    (issue_tri.depth_x),
        .depth_y_i    (issue_tri.depth_y),
        .interp_x_i   (issue_tri.interp_x),
        .interp_y_i   (issue_tri.interp_y),
        .edge_c_i     (stage2_edge_c_q),
        .depth_c_i    (stage2_depth_c_q),
        .interp_c_i   (stage2_interp_c_q),
        .edge_off_i   (stage3_edge_off_q),
        .depth_off_i  (stage3_depth_off_q),
        .interp_off_i (stage3_interp_off_q),
        .lo_x_i       (stage3_lo_x_q),
        .lo_y_i       (stage3_lo_y_q),
        .hi_x_i       (stage3_hi_x_q),
        .hi_y_i       (stage3_hi_y_q),
        .quad_o       (lane_quad[l]),
        .next_quad_x_o(lane_next_x[l]),
        .next_quad_y_o(lane_next_y[l]),
        .covered_o    (lane_covered[l]),
        .depth_low_o  (lane_depth_low[l]),
        .depth_high_o (lane_depth_high[l])
    );
  end

  // hierarchical Z and output beat
  fsn_rast_cull #(
      .CFG(CFG),
      .quad_t(quad_t),
      .raster_beat_t(raster_beat_t),
      .hiz_tighten_t(hiz_tighten_t)
  ) u_cull (
      .clk_i,
      .rst_ni,
      .abort_i(abort),
      .started_i(started_q),
      .rstate_i,
      .pass_i,
      .advance_i(adv),
      .next_beat_i(stage_beat_q[Stages-1]),
      .beat_valid_i(beat_valid_o),
      .beat_ready_i,
      .marker_i(stage_marker_q[Stages-1]),
      .beat_i(stage_beat_q[Stages]),
      .lane_quad_i(lane_quad),
      .lane_next_x_i(lane_next_x),
      .lane_next_y_i(lane_next_y),
      .lane_covered_i(lane_covered),
      .lane_depth_low_i(lane_depth_low),
      .lane_depth_high_i(lane_depth_high),
      .beat_o,
      .events_o,
      .tighten_valid_i,
      .tighten_i
  );

  assign status_o = '{idle: walk_idle && (stage_valid_q == '0), default: '0};

  logic unused_inputs;
  assign unused_inputs = ^ctrl_i;

  // assertions
  assert property (@(posedge clk_i) disable iff (!rst_ni) beat_valid_o && !beat_ready_i && !ctrl_i.abort
                   |=> beat_valid_o && $stable(
      beat_o
  ));

endmodule
