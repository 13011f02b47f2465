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

    // plane constants, two stages later
    input logic [2:0][EDGE_W-1:0] edge_c_i,
    input logic [DEPTH_PLANE_W-1:0] depth_c_i,
    input logic [2:0][INTERP_PLANE_W-1:0] interp_c_i,

    // sample and pixel offsets and pixel limits, three stages later
    input logic [2:0][QUAD_SAMPLES-1:0][EdgeW-1:0] edge_off_i,
    input logic [QUAD_SAMPLES-1:0][DEPTH_PLANE_W-1:0] depth_off_i,
    input logic [3:0][2:0][INTERP_PLANE_W-1:0] interp_off_i,
    input logic [TileW-1:0] lo_x_i,
    input logic [TileW-1:0] lo_y_i,
    input logic [TileW-1:0] hi_x_i,
    input logic [TileW-1:0] hi_y_i,

    output quad_t quad_o,
    output logic [QuadW-1:0] next_quad_x_o,
    output logic [QuadW-1:0] next_quad_y_o,
    output logic covered_o,
    output zfix_t depth_low_o,
    output zfix_t depth_high_o
);

  localparam int unsigned QuadShift = SUBPIXEL_BITS + 1;
  localparam int unsigned ZeroCountW = $clog2(INTERP_PLANE_W + 1);
  localparam zfix_t DepthTop = zfix_t'(1) << 48;
  localparam int unsigned SumParts = 4;
  localparam int unsigned DepthPart = DEPTH_PLANE_W / SumParts;
  localparam int unsigned InterpPart = INTERP_PLANE_W / SumParts;
  localparam int unsigned EdgeParts = 5;
  localparam int unsigned EdgePart = EdgeW / EdgeParts;

  if (DEPTH_PLANE_W % SumParts != 0 || INTERP_PLANE_W % SumParts != 0 || EdgeW % EdgeParts != 0)
  begin : g_sum_check
    $error("plane and edge widths must split into equal parts");
  end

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
  logic [2:0][EdgeW-1:0] s1_edge_x_sum_q;
  logic [2:0][EdgeW-1:0] s1_edge_x_carry_q;
  logic [2:0][EdgeW-1:0] s1_edge_y_sum_q;
  logic [2:0][EdgeW-1:0] s1_edge_y_carry_q;
  logic [DEPTH_PLANE_W-1:0] s1_depth_x_sum_q;
  logic [DEPTH_PLANE_W-1:0] s1_depth_x_carry_q;
  logic [DEPTH_PLANE_W-1:0] s1_depth_y_sum_q;
  logic [DEPTH_PLANE_W-1:0] s1_depth_y_carry_q;
  interp_t [2:0] s1_interp_x_sum_q;
  interp_t [2:0] s1_interp_x_carry_q;
  interp_t [2:0] s1_interp_y_sum_q;
  interp_t [2:0] s1_interp_y_carry_q;
  logic [2:0][EdgeW-1:0] edge_x_sum;
  logic [2:0][EdgeW-1:0] edge_x_carry;
  logic [2:0][EdgeW-1:0] edge_y_sum;
  logic [2:0][EdgeW-1:0] edge_y_carry;
  logic [DEPTH_PLANE_W-1:0] depth_x_sum;
  logic [DEPTH_PLANE_W-1:0] depth_x_carry;
  logic [DEPTH_PLANE_W-1:0] depth_y_sum;
  logic [DEPTH_PLANE_W-1:0] depth_y_carry;
  interp_t [2:0] interp_x_sum;
  interp_t [2:0] interp_x_carry;
  interp_t [2:0] interp_y_sum;
  interp_t [2:0] interp_y_carry;

  // products as sum and carry rows
  for (genvar i = 0; i < 3; i++) begin : g_edge
    fsn_mul_tree #(
        .AW(CoordW),
        .BW(QuadW + 1),
        .PW(EdgeW),
        .Signed(1'b1)
    ) u_x (
        .a_i(edge_a_i[i]),
        .b_i({1'b0, quad_x_i}),
        .sum_o(edge_x_sum[i]),
        .carry_o(edge_x_carry[i])
    );

    fsn_mul_tree #(
        .AW(CoordW),
        .BW(QuadW + 1),
        .PW(EdgeW),
        .Signed(1'b1)
    ) u_y (
        .a_i(edge_b_i[i]),
        .b_i({1'b0, quad_y_i}),
        .sum_o(edge_y_sum[i]),
        .carry_o(edge_y_carry[i])
    );
  end

  for (genvar i = 0; i < 3; i++) begin : g_interp
    fsn_mul_tree #(
        .AW(INTERP_COEF_W),
        .BW(QuadW + 1),
        .PW(INTERP_PLANE_W),
        .Signed(1'b1)
    ) u_x (
        .a_i(interp_x_i[i]),
        .b_i({1'b0, quad_x_i}),
        .sum_o(interp_x_sum[i]),
        .carry_o(interp_x_carry[i])
    );

    fsn_mul_tree #(
        .AW(INTERP_COEF_W),
        .BW(QuadW + 1),
        .PW(INTERP_PLANE_W),
        .Signed(1'b1)
    ) u_y (
        .a_i(interp_y_i[i]),
        .b_i({1'b0, quad_y_i}),
        .sum_o(interp_y_sum[i]),
        .carry_o(interp_y_carry[i])
    );
  end

  fsn_mul_tree #(
      .AW(DEPTH_COEF_W),
      .BW(QuadW + 1),
      .PW(DEPTH_PLANE_W),
      .Signed(1'b1)
  ) u_depth_x (
      .a_i(depth_x_i),
      .b_i({1'b0, quad_x_i}),
      .sum_o(depth_x_sum),
      .carry_o(depth_x_carry)
  );

  fsn_mul_tree #(
      .AW(DEPTH_COEF_W),
      .BW(QuadW + 1),
      .PW(DEPTH_PLANE_W),
      .Signed(1'b1)
  ) u_depth_y (
      .a_i(depth_y_i),
      .b_i({1'b0, quad_y_i}),
      .sum_o(depth_y_sum),
      .carry_o(depth_y_carry)
  );

  always_ff @(posedge clk_i) begin
    if (en_i) begin
      s1_x_q <= quad_x_i;
      s1_y_q <= quad_y_i;
      for (int i = 0; i < 3; i++) begin
        s1_edge_x_sum_q[i] <= edge_x_sum[i] << QuadShift;
        s1_edge_x_carry_q[i] <= edge_x_carry[i] << QuadShift;
        s1_edge_y_sum_q[i] <= edge_y_sum[i] << QuadShift;
        s1_edge_y_carry_q[i] <= edge_y_carry[i] << QuadShift;
        s1_interp_x_sum_q[i] <= interp_x_sum[i] << QuadShift;
        s1_interp_x_carry_q[i] <= interp_x_carry[i] << QuadShift;
        s1_interp_y_sum_q[i] <= interp_y_sum[i] << QuadShift;
        s1_interp_y_carry_q[i] <= interp_y_carry[i] << QuadShift;
      end
      s1_depth_x_sum_q   <= depth_x_sum << QuadShift;
      s1_depth_x_carry_q <= depth_x_carry << QuadShift;
      s1_depth_y_sum_q   <= depth_y_sum << QuadShift;
      s1_depth_y_carry_q <= depth_y_carry << QuadShift;
    end
  end

  // stage 2: product rows summed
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
        s2_edge_q[i] <= edge_sum4(
            s1_edge_x_sum_q[i], s1_edge_x_carry_q[i], s1_edge_y_sum_q[i], s1_edge_y_carry_q[i]
        );
        s2_interp_q[i] <= interp_sum4(
            s1_interp_x_sum_q[i],
            s1_interp_x_carry_q[i],
            s1_interp_y_sum_q[i],
            s1_interp_y_carry_q[i]
        );
      end
      s2_depth_q <= depth_sum4(
          s1_depth_x_sum_q, s1_depth_x_carry_q, s1_depth_y_sum_q, s1_depth_y_carry_q
      );
    end
  end

  // stage 3: edges and planes at the quad corner
  logic [QuadW-1:0] s3_x_q;
  logic [QuadW-1:0] s3_y_q;
  logic [2:0][EdgeW-1:0] s3_edge_q;
  logic [DEPTH_PLANE_W-1:0] s3_depth_q;
  interp_t [2:0] s3_interp_q;

  always_ff @(posedge clk_i) begin
    if (en_i) begin
      s3_x_q <= s2_x_q;
      s3_y_q <= s2_y_q;
      for (int i = 0; i < 3; i++) begin
        s3_edge_q[i]   <= edge_sum(s2_edge_q[i], EdgeW'($signed(edge_c_i[i])));
        s3_interp_q[i] <= interp_sum(s2_interp_q[i], interp_c_i[i]);
      end
      s3_depth_q <= depth_sum(s2_depth_q, depth_c_i);
    end
  end

  // stage 4: sample coverage, sample depth planes, pixel interpolants
  logic [QuadW-1:0] s4_x_q;
  logic [QuadW-1:0] s4_y_q;
  coverage_t s4_cover_q;
  logic [QUAD_SAMPLES-1:0][DEPTH_PLANE_W-1:0] s4_depth_q;
  interp_t [3:0][2:0] s4_interp_q;
  coverage_t s4_cover;
  logic [QUAD_SAMPLES-1:0][DEPTH_PLANE_W-1:0] s4_depth;
  interp_t [3:0][2:0] s4_interp;

  always_comb begin
    for (int p = 0; p < 4; p++) begin
      logic [TileW-1:0] px;
      logic [TileW-1:0] py;
      logic in_rect;
      px = {s3_x_q, p[0]};
      py = {s3_y_q, p[1]};
      in_rect = (px >= lo_x_i) && (px <= hi_x_i) && (py >= lo_y_i) && (py <= hi_y_i);
      for (int s = 0; s < SAMPLES; s++) begin
        logic pass;
        pass = in_rect;
        for (int i = 0; i < 3; i++) begin
          logic [EdgeW-1:0] value;
          value = s3_edge_q[i] + edge_off_i[i][4*p+s];
          pass &= !value[EdgeW-1];
        end
        s4_cover[4*p+s] = pass;
        s4_depth[4*p+s] = depth_sum(s3_depth_q, depth_off_i[4*p+s]);
      end
      for (int k = 0; k < 3; k++) begin
        s4_interp[p][k] = interp_sum(s3_interp_q[k], interp_off_i[p][k]);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (en_i) begin
      s4_x_q <= s3_x_q;
      s4_y_q <= s3_y_q;
      s4_cover_q <= s4_cover;
      s4_depth_q <= s4_depth;
      s4_interp_q <= s4_interp;
    end
  end

  // stage 5: depth rounding and clamp, interpolant magnitudes
  logic [QuadW-1:0] s5_x_q;
  logic [QuadW-1:0] s5_y_q;
  coverage_t s5_cover_q;
  zfix_t [QUAD_SAMPLES-1:0] s5_depth_q;
  logic [3:0][2:0] s5_sign_q;
  interp_t [3:0][2:0] s5_mag_q;

  always_ff @(posedge clk_i) begin
    if (en_i) begin
      s5_x_q <= s4_x_q;
      s5_y_q <= s4_y_q;
      s5_cover_q <= s4_cover_q;
      for (int b = 0; b < QUAD_SAMPLES; b++) begin
        logic [DEPTH_PLANE_W-17:0] whole;
        whole = s4_depth_q[b][DEPTH_PLANE_W-1:16];
        if (!s4_cover_q[b] || whole[DEPTH_PLANE_W-17]) begin
          s5_depth_q[b] <= '0;
        end else if (whole > (DEPTH_PLANE_W - 16)'(1) << 48) begin
          s5_depth_q[b] <= zfix_t'(1) << 48;
        end else begin
          s5_depth_q[b] <= zfix_t'(whole);
        end
      end
      for (int p = 0; p < 4; p++) begin
        for (int k = 0; k < 3; k++) begin
          s5_sign_q[p][k] <= s4_interp_q[p][k][INTERP_PLANE_W-1];
          s5_mag_q[p][k] <= s4_interp_q[p][k][INTERP_PLANE_W-1] ? -s4_interp_q[p][k] : s4_interp_q[p][k];
        end
      end
    end
  end

  // stage 6: leading zeros of the interpolants, depth range of each pixel
  logic [QuadW-1:0] s6_x_q;
  logic [QuadW-1:0] s6_y_q;
  coverage_t s6_cover_q;
  zfix_t [QUAD_SAMPLES-1:0] s6_depth_q;
  logic [3:0][2:0] s6_sign_q;
  logic [3:0][2:0] s6_zero_q;
  logic [3:0][2:0][ZeroCountW-1:0] s6_zeros_q;
  interp_t [3:0][2:0] s6_mag_q;
  zfix_t [3:0] s6_low_q;
  zfix_t [3:0] s6_high_q;

  always_ff @(posedge clk_i) begin
    if (en_i) begin
      for (int p = 0; p < 4; p++) begin
        zfix_t [3:0] low;
        zfix_t [3:0] high;
        for (int s = 0; s < SAMPLES; s++) begin
          low[s]  = s5_cover_q[4*p+s] ? s5_depth_q[4*p+s] : DepthTop;
          high[s] = s5_cover_q[4*p+s] ? s5_depth_q[4*p+s] : '0;
        end
        s6_low_q[p]  <= lower(lower(low[0], low[1]), lower(low[2], low[3]));
        s6_high_q[p] <= higher(higher(high[0], high[1]), higher(high[2], high[3]));
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (en_i) begin
      s6_x_q <= s5_x_q;
      s6_y_q <= s5_y_q;
      s6_cover_q <= s5_cover_q;
      s6_depth_q <= s5_depth_q;
      s6_sign_q <= s5_sign_q;
      s6_mag_q <= s5_mag_q;
      for (int p = 0; p < 4; p++) begin
        for (int k = 0; k < 3; k++) begin
          logic [ZeroCountW-1:0] zeros;
          zeros = ZeroCountW'(INTERP_PLANE_W);
          for (int b = 0; b < INTERP_PLANE_W; b++) begin
            if (s5_mag_q[p][k][b]) zeros = ZeroCountW'(INTERP_PLANE_W - 1 - b);
          end
          s6_zero_q[p][k]  <= (s5_mag_q[p][k] == '0);
          s6_zeros_q[p][k] <= zeros;
        end
      end
    end
  end

  // stage 7: normalize and round to binary32
  quad_t quad_q;
  zfix_t low_q;
  zfix_t high_q;

  always_ff @(posedge clk_i) begin
    if (en_i) begin
      low_q  <= lower(lower(s6_low_q[0], s6_low_q[1]), lower(s6_low_q[2], s6_low_q[3]));
      high_q <= higher(higher(s6_high_q[0], s6_high_q[1]), higher(s6_high_q[2], s6_high_q[3]));
    end
  end

  always_ff @(posedge clk_i) begin
    if (en_i) begin
      quad_q.quad_x <= s6_x_q;
      quad_q.quad_y <= s6_y_q;
      quad_q.coverage <= s6_cover_q;
      quad_q.depth <= s6_depth_q;
      for (int p = 0; p < 4; p++) begin
        for (int k = 0; k < 3; k++) begin
          interp_t shifted;
          logic guard;
          logic sticky;
          logic [24:0] man;
          logic [7:0] exponent;
          f32_t value;
          shifted = s6_mag_q[p][k] << s6_zeros_q[p][k];
          guard = shifted[INTERP_PLANE_W-25];
          sticky = |shifted[INTERP_PLANE_W-26:0];
          man = {1'b0, shifted[INTERP_PLANE_W-1-:24]} +
              25'(guard && (sticky || shifted[INTERP_PLANE_W-24]));
          exponent = 8'(8'd130 - 8'(s6_zeros_q[p][k])) + 8'(man[24]);
          value = {s6_sign_q[p][k], exponent, man[24] ? man[23:1] : man[22:0]};
          if (s6_zero_q[p][k]) value = '0;
          if (k == 0) quad_q.interp[p].inv_w <= value;
          else quad_q.interp[p].bary_w[k-1] <= value;
        end
      end
    end
  end

  assign quad_o = quad_q;
  assign next_quad_x_o = s6_x_q;
  assign next_quad_y_o = s6_y_q;
  assign covered_o = |quad_q.coverage;
  assign depth_low_o = low_q;
  assign depth_high_o = high_q;

  // Wide sums are formed in parts, each for both carries and picked by the carry of the
  // part below, because synthesis otherwise builds some of them as ripple adders.
  function automatic logic [DEPTH_PLANE_W-1:0] depth_sum(logic [DEPTH_PLANE_W-1:0] a,
                                                         logic [DEPTH_PLANE_W-1:0] b);
    logic carry;
    logic [DepthPart:0] plain;
    logic [DepthPart:0] plus;
    carry = 1'b0;
    for (int k = 0; k < SumParts; k++) begin
      plain = {1'b0, a[k*DepthPart+:DepthPart]} + {1'b0, b[k*DepthPart+:DepthPart]};
      plus = {1'b0, a[k*DepthPart+:DepthPart]} + {1'b0, b[k*DepthPart+:DepthPart]} + 1'b1;
      depth_sum[k*DepthPart+:DepthPart] = carry ? plus[DepthPart-1:0] : plain[DepthPart-1:0];
      carry = carry ? plus[DepthPart] : plain[DepthPart];
    end
  endfunction

  function automatic logic [EdgeW-1:0] edge_sum(logic [EdgeW-1:0] a, logic [EdgeW-1:0] b);
    logic carry;
    logic [EdgePart:0] plain;
    logic [EdgePart:0] plus;
    carry = 1'b0;
    for (int k = 0; k < EdgeParts; k++) begin
      plain = {1'b0, a[k*EdgePart+:EdgePart]} + {1'b0, b[k*EdgePart+:EdgePart]};
      plus = {1'b0, a[k*EdgePart+:EdgePart]} + {1'b0, b[k*EdgePart+:EdgePart]} + 1'b1;
      edge_sum[k*EdgePart+:EdgePart] = carry ? plus[EdgePart-1:0] : plain[EdgePart-1:0];
      carry = carry ? plus[EdgePart] : plain[EdgePart];
    end
  endfunction

  function automatic interp_t interp_sum(interp_t a, interp_t b);
    logic carry;
    logic [InterpPart:0] plain;
    logic [InterpPart:0] plus;
    carry = 1'b0;
    for (int k = 0; k < SumParts; k++) begin
      plain = {1'b0, a[k*InterpPart+:InterpPart]} + {1'b0, b[k*InterpPart+:InterpPart]};
      plus = {1'b0, a[k*InterpPart+:InterpPart]} + {1'b0, b[k*InterpPart+:InterpPart]} + 1'b1;
      interp_sum[k*InterpPart+:InterpPart] = carry ? plus[InterpPart-1:0] : plain[InterpPart-1:0];
      carry = carry ? plus[InterpPart] : plain[InterpPart];
    end
  endfunction

  // four rows to two by two levels of full adders, then the wide sum
  function automatic logic [DEPTH_PLANE_W-1:0] depth_sum4(
      logic [DEPTH_PLANE_W-1:0] w, logic [DEPTH_PLANE_W-1:0] x, logic [DEPTH_PLANE_W-1:0] y,
      logic [DEPTH_PLANE_W-1:0] z);
    logic [DEPTH_PLANE_W-1:0] sum;
    logic [DEPTH_PLANE_W-1:0] carry;
    sum   = w ^ x ^ y;
    carry = ((w & x) | (w & y) | (x & y)) << 1;
    return depth_sum(sum ^ carry ^ z, ((sum & carry) | (sum & z) | (carry & z)) << 1);
  endfunction

  function automatic logic [EdgeW-1:0] edge_sum4(logic [EdgeW-1:0] w, logic [EdgeW-1:0] x,
                                                 logic [EdgeW-1:0] y, logic [EdgeW-1:0] z);
    logic [EdgeW-1:0] sum;
    logic [EdgeW-1:0] carry;
    sum   = w ^ x ^ y;
    carry = ((w & x) | (w & y) | (x & y)) << 1;
    return edge_sum(sum ^ carry ^ z, ((sum & carry) | (sum & z) | (carry & z)) << 1);
  endfunction

  function automatic interp_t interp_sum4(interp_t w, interp_t x, interp_t y, interp_t z);
    interp_t sum;
    interp_t carry;
    sum   = w ^ x ^ y;
    carry = ((w & x) | (w & y) | (x & y)) << 1;
    return interp_sum(sum ^ carry ^ z, ((sum & carry) | (sum & z) | (carry & z)) << 1);
  endfunction

endmodule
