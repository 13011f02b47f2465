module fsn_rast_lane
  import fsn_pkg::*;
#(
    parameter fsn_cfg_t CFG = FSN_CFG_LARGE,
    parameter type quad_t = logic,
    localparam int unsigned TileW = $clog2(CFG.tile_size),
    localparam int unsigned QuadW = TileW - 1,
    localparam int unsigned CoordW = FIX_W + 1,
    localparam int unsigned EdgeW = EDGE_W + 1
) (
    input logic clk_i,
    input logic en_i,

    // quad and gradients, group stage
    input logic [QuadW-1:0] quad_x_i,
    input logic [QuadW-1:0] quad_y_i,
    input logic [2:0][CoordW-1:0] edge_a_i,
    input logic [2:0][CoordW-1:0] edge_b_i,
    input logic [DEPTH_COEF_W-1:0] depth_x_i,
    input logic [DEPTH_COEF_W-1:0] depth_y_i,
    input logic [2:0][INTERP_COEF_W-1:0] interp_x_i,
    input logic [2:0][INTERP_COEF_W-1:0] interp_y_i,

    // plane constants, one stage later
    input logic [2:0][EDGE_W-1:0] edge_c_i,
    input logic [DEPTH_PLANE_W-1:0] depth_c_i,
    input logic [2:0][INTERP_PLANE_W-1:0] interp_c_i,

    // sample offsets and pixel limits, two stages later
    input logic [2:0][QUAD_SAMPLES-1:0][EdgeW-1:0] edge_off_i,
    input logic [QUAD_SAMPLES-1:0][DEPTH_PLANE_W-1:0] depth_off_i,
    input logic [2:0][INTERP_PLANE_W-1:0] interp_dx_i,
    input logic [2:0][INTERP_PLANE_W-1:0] interp_dy_i,
    input logic [TileW-1:0] lo_x_i,
    input logic [TileW-1:0] lo_y_i,
    input logic [TileW-1:0] hi_x_i,
    input logic [TileW-1:0] hi_y_i,

    output quad_t quad_o,
    output logic  covered_o,
    output zfix_t depth_low_o,
    output zfix_t depth_high_o
);

  localparam int unsigned QuadShift = SUBPIXEL_BITS + 1;
  localparam int unsigned ZeroCountW = $clog2(INTERP_PLANE_W + 1);
  localparam zfix_t DepthTop = zfix_t'(1) << 48;
  localparam int unsigned DepthLowW = DEPTH_PLANE_W / 2;
  localparam int unsigned DepthHighW = DEPTH_PLANE_W - DepthLowW;

  typedef logic [INTERP_PLANE_W-1:0] interp_t;

  function automatic zfix_t lower(zfix_t a, zfix_t b);
    return (a < b) ? a : b;
  endfunction

  function automatic zfix_t higher(zfix_t a, zfix_t b);
    return (a > b) ? a : b;
  endfunction

  // stage 1: quad position times the gradients
  logic [QuadW-1:0] s1_x_q;
  logic [QuadW-1:0] s1_y_q;
  logic [2:0][EdgeW-1:0] s1_edge_x_q;
  logic [2:0][EdgeW-1:0] s1_edge_y_q;
  logic [DEPTH_PLANE_W-1:0] s1_depth_x_q;
  logic [DEPTH_PLANE_W-1:0] s1_depth_y_q;
  interp_t [2:0] s1_interp_x_q;
  interp_t [2:0] s1_interp_y_q;

  always_ff @(posedge clk_i) begin
    if (en_i) begin
      s1_x_q <= quad_x_i;
      s1_y_q <= quad_y_i;
      for (int i = 0; i < 3; i++) begin
        s1_edge_x_q[i] <= EdgeW'($signed(edge_a_i[i]) * $signed({1'b0, quad_x_i})) << QuadShift;
        s1_edge_y_q[i] <= EdgeW'($signed(edge_b_i[i]) * $signed({1'b0, quad_y_i})) << QuadShift;
        s1_interp_x_q[i] <= INTERP_PLANE_W'($signed(
            interp_x_i[i]
        ) * $signed(
            {1'b0, quad_x_i}
        )) << QuadShift;
        s1_interp_y_q[i] <= INTERP_PLANE_W'($signed(
            interp_y_i[i]
        ) * $signed(
            {1'b0, quad_y_i}
        )) << QuadShift;
      end
      s1_depth_x_q <= DEPTH_PLANE_W'($signed(depth_x_i) * $signed({1'b0, quad_x_i})) << QuadShift;
      s1_depth_y_q <= DEPTH_PLANE_W'($signed(depth_y_i) * $signed({1'b0, quad_y_i})) << QuadShift;
    end
  end

  // stage 2: edges and planes at the quad corner
  logic [QuadW-1:0] s2_x_q;
  logic [QuadW-1:0] s2_y_q;
  logic [2:0][EdgeW-1:0] s2_edge_q;
  logic [DEPTH_PLANE_W-1:0] s2_depth_q;
  interp_t [2:0] s2_interp_q;

  always_ff @(posedge clk_i) begin
    if (en_i) begin
      s2_x_q <= s1_x_q;
      s2_y_q <= s1_y_q;
      for (int i = 0; i < 3; i++) begin
        s2_edge_q[i]   <= EdgeW'($signed(edge_c_i[i])) + s1_edge_x_q[i] + s1_edge_y_q[i];
        s2_interp_q[i] <= interp_c_i[i] + s1_interp_x_q[i] + s1_interp_y_q[i];
      end
      s2_depth_q <= depth_c_i + s1_depth_x_q + s1_depth_y_q;
    end
  end

  // stage 3: sample coverage, sample depth planes, pixel interpolants
  logic [QuadW-1:0] s3_x_q;
  logic [QuadW-1:0] s3_y_q;
  coverage_t s3_cover_q;
  logic [QUAD_SAMPLES-1:0][DEPTH_PLANE_W-1:0] s3_depth_q;
  interp_t [3:0][2:0] s3_interp_q;
  coverage_t s3_cover;
  logic [QUAD_SAMPLES-1:0][DEPTH_PLANE_W-1:0] s3_depth;
  interp_t [3:0][2:0] s3_interp;

  always_comb begin
    for (int p = 0; p < 4; p++) begin
      logic [TileW-1:0] px;
      logic [TileW-1:0] py;
      logic in_rect;
      px = {s2_x_q, p[0]};
      py = {s2_y_q, p[1]};
      in_rect = (px >= lo_x_i) && (px <= hi_x_i) && (py >= lo_y_i) && (py <= hi_y_i);
      for (int s = 0; s < SAMPLES; s++) begin
        logic pass;
        pass = in_rect;
        for (int i = 0; i < 3; i++) begin
          logic [EdgeW-1:0] value;
          value = s2_edge_q[i] + edge_off_i[i][4*p+s];
          pass &= !value[EdgeW-1];
        end
        s3_cover[4*p+s] = pass;
        s3_depth[4*p+s] = depth_sum(s2_depth_q, depth_off_i[4*p+s]);
      end
      for (int k = 0; k < 3; k++) begin
        s3_interp[p][k] = s2_interp_q[k] + (p[0] ? interp_dx_i[k] : '0) + (p[1] ? interp_dy_i[k] : '0);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (en_i) begin
      s3_x_q <= s2_x_q;
      s3_y_q <= s2_y_q;
      s3_cover_q <= s3_cover;
      s3_depth_q <= s3_depth;
      s3_interp_q <= s3_interp;
    end
  end

  // stage 4: depth rounding and clamp, interpolant magnitudes
  logic [QuadW-1:0] s4_x_q;
  logic [QuadW-1:0] s4_y_q;
  coverage_t s4_cover_q;
  zfix_t [QUAD_SAMPLES-1:0] s4_depth_q;
  logic [3:0][2:0] s4_sign_q;
  interp_t [3:0][2:0] s4_mag_q;

  always_ff @(posedge clk_i) begin
    if (en_i) begin
      s4_x_q <= s3_x_q;
      s4_y_q <= s3_y_q;
      s4_cover_q <= s3_cover_q;
      for (int b = 0; b < QUAD_SAMPLES; b++) begin
        logic [DEPTH_PLANE_W-17:0] whole;
        whole = s3_depth_q[b][DEPTH_PLANE_W-1:16];
        if (!s3_cover_q[b] || whole[DEPTH_PLANE_W-17]) begin
          s4_depth_q[b] <= '0;
        end else if (whole > (DEPTH_PLANE_W - 16)'(1) << 48) begin
          s4_depth_q[b] <= zfix_t'(1) << 48;
        end else begin
          s4_depth_q[b] <= zfix_t'(whole);
        end
      end
      for (int p = 0; p < 4; p++) begin
        for (int k = 0; k < 3; k++) begin
          s4_sign_q[p][k] <= s3_interp_q[p][k][INTERP_PLANE_W-1];
          s4_mag_q[p][k] <= s3_interp_q[p][k][INTERP_PLANE_W-1] ? -s3_interp_q[p][k] : s3_interp_q[p][k];
        end
      end
    end
  end

  // stage 5: normalize
  logic [QuadW-1:0] s5_x_q;
  logic [QuadW-1:0] s5_y_q;
  coverage_t s5_cover_q;
  zfix_t [QUAD_SAMPLES-1:0] s5_depth_q;
  logic [3:0][2:0] s5_sign_q;
  logic [3:0][2:0] s5_zero_q;
  logic [3:0][2:0][7:0] s5_exp_q;
  logic [3:0][2:0][23:0] s5_man_q;
  logic [3:0][2:0] s5_guard_q;
  logic [3:0][2:0] s5_sticky_q;
  zfix_t [3:0] s5_low_q;
  zfix_t [3:0] s5_high_q;

  // depth range of the covered samples, per pixel
  always_ff @(posedge clk_i) begin
    if (en_i) begin
      for (int p = 0; p < 4; p++) begin
        zfix_t [3:0] low;
        zfix_t [3:0] high;
        for (int s = 0; s < SAMPLES; s++) begin
          low[s]  = s4_cover_q[4*p+s] ? s4_depth_q[4*p+s] : DepthTop;
          high[s] = s4_cover_q[4*p+s] ? s4_depth_q[4*p+s] : '0;
        end
        s5_low_q[p]  <= lower(lower(low[0], low[1]), lower(low[2], low[3]));
        s5_high_q[p] <= higher(higher(high[0], high[1]), higher(high[2], high[3]));
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (en_i) begin
      s5_x_q <= s4_x_q;
      s5_y_q <= s4_y_q;
      s5_cover_q <= s4_cover_q;
      s5_depth_q <= s4_depth_q;
      s5_sign_q <= s4_sign_q;
      for (int p = 0; p < 4; p++) begin
        for (int k = 0; k < 3; k++) begin
          logic [ZeroCountW-1:0] zeros;
          interp_t shifted;
          zeros = ZeroCountW'(INTERP_PLANE_W);
          for (int b = 0; b < INTERP_PLANE_W; b++) begin
            if (s4_mag_q[p][k][b]) zeros = ZeroCountW'(INTERP_PLANE_W - 1 - b);
          end
          shifted = s4_mag_q[p][k] << zeros;
          s5_zero_q[p][k] <= (s4_mag_q[p][k] == '0);
          s5_exp_q[p][k] <= 8'(8'd130 - 8'(zeros));
          s5_man_q[p][k] <= shifted[INTERP_PLANE_W-1-:24];
          s5_guard_q[p][k] <= shifted[INTERP_PLANE_W-25];
          s5_sticky_q[p][k] <= |shifted[INTERP_PLANE_W-26:0];
        end
      end
    end
  end

  // stage 6: round to binary32
  quad_t quad_q;
  zfix_t low_q;
  zfix_t high_q;

  always_ff @(posedge clk_i) begin
    if (en_i) begin
      low_q  <= lower(lower(s5_low_q[0], s5_low_q[1]), lower(s5_low_q[2], s5_low_q[3]));
      high_q <= higher(higher(s5_high_q[0], s5_high_q[1]), higher(s5_high_q[2], s5_high_q[3]));
    end
  end

  always_ff @(posedge clk_i) begin
    if (en_i) begin
      quad_q.quad_x <= s5_x_q;
      quad_q.quad_y <= s5_y_q;
      quad_q.coverage <= s5_cover_q;
      quad_q.depth <= s5_depth_q;
      for (int p = 0; p < 4; p++) begin
        for (int k = 0; k < 3; k++) begin
          logic [24:0] man;
          logic [7:0] exponent;
          f32_t value;
          man = {1'b0, s5_man_q[p][k]} + 25'(s5_guard_q[p][k] && (s5_sticky_q[p][k] || s5_man_q[p][k][0]));
          exponent = s5_exp_q[p][k] + 8'(man[24]);
          value = {s5_sign_q[p][k], exponent, man[24] ? man[23:1] : man[22:0]};
          if (s5_zero_q[p][k]) value = '0;
          if (k == 0) quad_q.interp[p].inv_w <= value;
          else quad_q.interp[p].bary_w[k-1] <= value;
        end
      end
    end
  end

  assign quad_o = quad_q;
  assign covered_o = |quad_q.coverage;
  assign depth_low_o = low_q;
  assign depth_high_o = high_q;

  // The sample depth add is the latest path of the lanes, so its upper half is formed for both
  // carries and picked by the carry of the lower half.
  function automatic logic [DEPTH_PLANE_W-1:0] depth_sum(logic [DEPTH_PLANE_W-1:0] a,
                                                         logic [DEPTH_PLANE_W-1:0] b);
    logic [DepthLowW:0] low;
    logic [DepthHighW-1:0] high;
    logic [DepthHighW-1:0] high_carry;
    low = {1'b0, a[DepthLowW-1:0]} + {1'b0, b[DepthLowW-1:0]};
    high = a[DEPTH_PLANE_W-1:DepthLowW] + b[DEPTH_PLANE_W-1:DepthLowW];
    high_carry = a[DEPTH_PLANE_W-1:DepthLowW] + b[DEPTH_PLANE_W-1:DepthLowW] + 1'b1;
    return {low[DepthLowW] ? high_carry : high, low[DepthLowW-1:0]};
  endfunction

endmodule
