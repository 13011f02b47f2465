module fsn_setup_edge
  import fsn_pkg::*;
  import fsn_setup_pkg::*;
#(
    parameter fsn_cfg_t CFG = FSN_CFG_LARGE,
    parameter type context_t = logic
) (
    input logic clk_i,
    input logic en_i,
    input fsn_render_item_t item_i,
    output context_t context_o,
    output logic [NormW-1:0] area_o
);

  localparam int unsigned TileW = $clog2(CFG.tile_size);
  localparam int unsigned PixelW = 17;

  logic adv;

  assign adv = en_i;

  // front 0: vertices, corner offsets, depth values
  fsn_render_item_t front0_item_q;
  coord_t [2:0] front0_x;
  coord_t [2:0] front0_y;
  coord_t [2:0] front0_ex;
  coord_t [2:0] front0_ey;
  offset_t [2:0] front0_dxt;
  offset_t [2:0] front0_dyt;
  logic front0_guard;
  value_t [2:0] front0_depth;
  logic signed [ValueW-1:0] front0_df1;
  logic signed [ValueW-1:0] front0_df2;
  offset_t corner_x;
  offset_t corner_y;


  always_ff @(posedge clk_i) begin
    if (adv) begin
      front0_item_q <= item_i;
    end
  end

  assign corner_x = offset_t'({front0_item_q.tile.tile_x, (TileW + SUBPIXEL_BITS)'(0)});
  assign corner_y = offset_t'({front0_item_q.tile.tile_y, (TileW + SUBPIXEL_BITS)'(0)});

  always_comb begin
    front0_guard = 1'b1;
    for (int i = 0; i < 3; i++) begin
      front0_x[i] = coord_t'($signed(front0_item_q.triangle.vertex[i].x));
      front0_y[i] = coord_t'($signed(front0_item_q.triangle.vertex[i].y));
      front0_guard &= (front0_x[i][FIX_W-1] == front0_x[i][FIX_W-2]) && (front0_y[i][FIX_W-1] == front0_y[i][FIX_W-2]);
      front0_depth[i] = depth_fix(front0_item_q.triangle.vertex[i].z);
    end
    for (int i = 0; i < 3; i++) begin
      front0_ex[i]  = front0_x[(i+1)%3] - front0_x[i];
      front0_ey[i]  = front0_y[(i+1)%3] - front0_y[i];
      front0_dxt[i] = corner_x - offset_t'(front0_x[i]);
      front0_dyt[i] = corner_y - offset_t'(front0_y[i]);
    end
    front0_df1 = $signed({1'b0, front0_depth[1]}) - $signed({1'b0, front0_depth[0]});
    front0_df2 = $signed({1'b0, front0_depth[2]}) - $signed({1'b0, front0_depth[0]});
  end

  // front 1: every product starts from registers
  fsn_render_item_t front1_item_q;
  coord_t [2:0] front1_x_q;
  coord_t [2:0] front1_y_q;
  coord_t [2:0] front1_ex_q;
  coord_t [2:0] front1_ey_q;
  offset_t [2:0] front1_dxt_q;
  offset_t [2:0] front1_dyt_q;
  logic front1_guard_q;
  value_t front1_depth0_q;
  logic signed [ValueW-1:0] front1_df1_q;
  logic signed [ValueW-1:0] front1_df2_q;

  always_ff @(posedge clk_i) begin
    if (adv) begin
      front1_item_q <= front0_item_q;
      front1_x_q <= front0_x;
      front1_y_q <= front0_y;
      front1_ex_q <= front0_ex;
      front1_ey_q <= front0_ey;
      front1_dxt_q <= front0_dxt;
      front1_dyt_q <= front0_dyt;
      front1_guard_q <= front0_guard;
      front1_depth0_q <= front0_depth[0];
      front1_df1_q <= front0_df1;
      front1_df2_q <= front0_df2;
    end
  end

  // edge functions at the tile corner and twice the area
  logic [2:0][ProductW-1:0] ex_dy_sum;
  logic [2:0][ProductW-1:0] ex_dy_carry;
  logic [2:0][ProductW-1:0] ey_dx_sum;
  logic [2:0][ProductW-1:0] ey_dx_carry;
  logic [ProductW-1:0] area_p_sum;
  logic [ProductW-1:0] area_p_carry;
  logic [ProductW-1:0] area_n_sum;
  logic [ProductW-1:0] area_n_carry;

  for (genvar i = 0; i < 3; i++) begin : g_corner
    fsn_setup_mul #(
        .AW(CoordW),
        .BW(OffsetW),
        .PW(ProductW)
    ) u_ex_dy (
        .clk_i  (clk_i),
        .en_i   (adv),
        .a_i    (front1_ex_q[i]),
        .b_i    (front1_dyt_q[i]),
        .sum_o  (ex_dy_sum[i]),
        .carry_o(ex_dy_carry[i])
    );
    fsn_setup_mul #(
        .AW(CoordW),
        .BW(OffsetW),
        .PW(ProductW)
    ) u_ey_dx (
        .clk_i  (clk_i),
        .en_i   (adv),
        .a_i    (front1_ey_q[i]),
        .b_i    (front1_dxt_q[i]),
        .sum_o  (ey_dx_sum[i]),
        .carry_o(ey_dx_carry[i])
    );
  end

  fsn_setup_mul #(
      .AW(CoordW),
      .BW(CoordW),
      .PW(ProductW)
  ) u_area_p (
      .clk_i  (clk_i),
      .en_i   (adv),
      .a_i    (front1_ex_q[2]),
      .b_i    (front1_ey_q[0]),
      .sum_o  (area_p_sum),
      .carry_o(area_p_carry)
  );

  fsn_setup_mul #(
      .AW(CoordW),
      .BW(CoordW),
      .PW(ProductW)
  ) u_area_n (
      .clk_i  (clk_i),
      .en_i   (adv),
      .a_i    (front1_ex_q[0]),
      .b_i    (front1_ey_q[2]),
      .sum_o  (area_n_sum),
      .carry_o(area_n_carry)
  );

  logic [3:0][GradW-1:0] grad_sum;
  logic [3:0][GradW-1:0] grad_carry;

  // Nx = -(df1 ey2 + df2 ey0), Ny = df2 ex0 + df1 ex2
  for (genvar k = 0; k < 4; k++) begin : g_grad
    fsn_setup_mul #(
        .AW(ValueW),
        .BW(CoordW),
        .PW(GradW)
    ) u_grad (
        .clk_i(clk_i),
        .en_i(adv),
        .a_i((k == 0 || k == 3) ? front1_df1_q : front1_df2_q),
        .b_i  ((k == 0) ? front1_ey_q[2] : (k == 1) ? front1_ey_q[0] : (k == 2) ? front1_ex_q[0] : front1_ex_q[2]),
        .sum_o(grad_sum[k]),
        .carry_o(grad_carry[k])
    );
  end

  // front 2: differences and sums of the products in carry-save form
  // A difference a - b is taken as a + ~b + 1, so both rows of b add 2 in all. The carry row
  // of a compressor has a zero bit 0, which takes one of the two, and the add takes the other.
  fsn_render_item_t front2_item_q;
  coord_t [2:0] front2_x_q;
  coord_t [2:0] front2_y_q;
  coord_t [2:0] front2_ex_q;
  coord_t [2:0] front2_ey_q;
  offset_t front2_dxt_q;
  offset_t front2_dyt_q;
  logic front2_guard_q;
  value_t front2_depth0_q;
  rows_t [2:0] edge_rows;
  rows_t area_rows;
  rows_t [1:0] grad_rows;

  always_ff @(posedge clk_i) begin
    if (adv) begin
      front2_item_q <= front1_item_q;
      front2_x_q <= front1_x_q;
      front2_y_q <= front1_y_q;
      front2_ex_q <= front1_ex_q;
      front2_ey_q <= front1_ey_q;
      front2_dxt_q <= front1_dxt_q[0];
      front2_dyt_q <= front1_dyt_q[0];
      front2_guard_q <= front1_guard_q;
      front2_depth0_q <= front1_depth0_q;
    end
  end

  always_comb begin
    for (int i = 0; i < 3; i++) begin
      edge_rows[i] = add4(
        row_t'(ex_dy_sum[i]),
        row_t'(ex_dy_carry[i]),
        row_t'(ProductW'(~ey_dx_sum[i])),
        row_t'(ProductW'(~ey_dx_carry[i]))
      );
      edge_rows[i].carry[0] = 1'b1;
    end
    area_rows = add4(
      row_t'(area_p_sum),
      row_t'(area_p_carry),
      row_t'(ProductW'(~area_n_sum)),
      row_t'(ProductW'(~area_n_carry))
    );
    area_rows.carry[0] = 1'b1;
    grad_rows[0] = add4(row_t'(grad_sum[0]), row_t'(grad_carry[0]), row_t'(grad_sum[1]),
                        row_t'(grad_carry[1]));
    grad_rows[1] = add4(row_t'(grad_sum[2]), row_t'(grad_carry[2]), row_t'(grad_sum[3]),
                        row_t'(grad_carry[3]));
  end

  // front 3: one add for each edge and the area, gradient sums in parts
  fsn_render_item_t front3_item_q;
  coord_t [2:0] front3_x_q;
  coord_t [2:0] front3_y_q;
  coord_t [2:0] front3_ex_q;
  coord_t [2:0] front3_ey_q;
  offset_t front3_dxt_q;
  offset_t front3_dyt_q;
  logic front3_guard_q;
  value_t front3_depth0_q;
  logic [2:0][ProductW-1:0] front3_edge_sum_q;
  logic [2:0][ProductW-1:0] front3_edge_carry_q;
  logic [ProductW-1:0] front3_area_sum_q;
  logic [ProductW-1:0] front3_area_carry_q;
  logic [1:0][GradW-1:0] front3_grad_sum_q;
  logic [1:0][GradW-1:0] front3_grad_carry_q;

  always_ff @(posedge clk_i) begin
    if (adv) begin
      front3_item_q <= front2_item_q;
      front3_x_q <= front2_x_q;
      front3_y_q <= front2_y_q;
      front3_ex_q <= front2_ex_q;
      front3_ey_q <= front2_ey_q;
      front3_dxt_q <= front2_dxt_q;
      front3_dyt_q <= front2_dyt_q;
      front3_guard_q <= front2_guard_q;
      front3_depth0_q <= front2_depth0_q;
      for (int i = 0; i < 3; i++) begin
        front3_edge_sum_q[i]   <= ProductW'(edge_rows[i].sum);
        front3_edge_carry_q[i] <= ProductW'(edge_rows[i].carry);
      end
      front3_area_sum_q   <= ProductW'(area_rows.sum);
      front3_area_carry_q <= ProductW'(area_rows.carry);
      for (int k = 0; k < 2; k++) begin
        front3_grad_sum_q[k]   <= GradW'(grad_rows[k].sum);
        front3_grad_carry_q[k] <= GradW'(grad_rows[k].carry);
      end
    end
  end

  // front 4: edges, fill rule, box, area
  fsn_render_item_t front4_item_q;
  coord_t [2:0] front4_x_q;
  coord_t [2:0] front4_y_q;
  coord_t [2:0] front4_ex_q;
  coord_t [2:0] front4_ey_q;
  offset_t front4_dxt_q;
  offset_t front4_dyt_q;
  logic front4_guard_q;
  value_t front4_depth0_q;
  logic [2:0][ProductW-1:0] front4_edge_q;
  logic signed [ProductW-1:0] front4_area_value_q;
  logic [1:0][GradW-1:0] front4_grad;

  always_ff @(posedge clk_i) begin
    if (adv) begin
      front4_item_q <= front3_item_q;
      front4_x_q <= front3_x_q;
      front4_y_q <= front3_y_q;
      front4_ex_q <= front3_ex_q;
      front4_ey_q <= front3_ey_q;
      front4_dxt_q <= front3_dxt_q;
      front4_dyt_q <= front3_dyt_q;
      front4_guard_q <= front3_guard_q;
      front4_depth0_q <= front3_depth0_q;
      for (int i = 0; i < 3; i++) begin
        front4_edge_q[i] <= front3_edge_sum_q[i] + front3_edge_carry_q[i] + ProductW'(1);
      end
      front4_area_value_q <= front3_area_sum_q + front3_area_carry_q + ProductW'(1);
    end
  end

  for (genvar k = 0; k < 2; k++) begin : g_grad_total
    fsn_setup_sum #(
        .W(GradW),
        .Parts(4)
    ) u_total (
        .clk_i  (clk_i),
        .en_i   (adv),
        .sum_i  (front3_grad_sum_q[k]),
        .carry_i(front3_grad_carry_q[k]),
        .total_o(front4_grad[k])
    );
  end

  logic signed [ProductW-1:0] area;
  logic area_neg;
  logic [AreaW-1:0] area_abs;
  logic [2:0][CoordW-1:0] front4_a;
  logic [2:0][CoordW-1:0] front4_b;
  logic [2:0][EDGE_W-1:0] front4_c;
  logic [2:0][CenterW-1:0] front4_center;
  logic [TileW-1:0] front4_box_x0;
  logic [TileW-1:0] front4_box_y0;
  logic [TileW-1:0] front4_box_x1;
  logic [TileW-1:0] front4_box_y1;
  logic front4_box_empty;

  assign area = front4_area_value_q;
  assign area_neg = area < 0;
  assign area_abs = AreaW'(area_neg ? -area : area);

  always_comb begin
    for (int i = 0; i < 3; i++) begin
      logic signed [ProductW-1:0] edge_value;
      logic signed [ProductW-1:0] signed_edge;
      coord_t a;
      coord_t b;
      logic bias;

      edge_value = front4_edge_q[i];
      signed_edge = area_neg ? -edge_value : edge_value;
      a = area_neg ? front4_ey_q[i] : -front4_ey_q[i];
      b = area_neg ? -front4_ex_q[i] : front4_ex_q[i];
      bias = (a == 0 && b > 0) || a > 0;
      front4_a[i] = a;
      front4_b[i] = b;
      front4_c[i] = EDGE_W'(signed_edge + ProductW'(bias) - ProductW'(1));
      front4_center[i] = CenterW'(signed_edge + ProductW'((CenterW'(a) + CenterW'(b)) <<< 7));
    end
  end

  // pixel bounding box clipped to the tile
  always_comb begin
    logic signed [PixelW-1:0] x_min;
    logic signed [PixelW-1:0] x_max;
    logic signed [PixelW-1:0] y_min;
    logic signed [PixelW-1:0] y_max;
    logic signed [PixelW-1:0] tile_x0;
    logic signed [PixelW-1:0] tile_y0;
    logic signed [PixelW-1:0] tile_x1;
    logic signed [PixelW-1:0] tile_y1;

    x_min = PixelW'(front4_x_q[0] >>> SUBPIXEL_BITS);
    x_max = x_min;
    y_min = PixelW'(front4_y_q[0] >>> SUBPIXEL_BITS);
    y_max = y_min;
    for (int i = 1; i < 3; i++) begin
      if (PixelW'(front4_x_q[i] >>> SUBPIXEL_BITS) < x_min)
        x_min = PixelW'(front4_x_q[i] >>> SUBPIXEL_BITS);
      if (PixelW'(front4_x_q[i] >>> SUBPIXEL_BITS) > x_max)
        x_max = PixelW'(front4_x_q[i] >>> SUBPIXEL_BITS);
      if (PixelW'(front4_y_q[i] >>> SUBPIXEL_BITS) < y_min)
        y_min = PixelW'(front4_y_q[i] >>> SUBPIXEL_BITS);
      if (PixelW'(front4_y_q[i] >>> SUBPIXEL_BITS) > y_max)
        y_max = PixelW'(front4_y_q[i] >>> SUBPIXEL_BITS);
    end
    tile_x0 = PixelW'({front4_item_q.tile.tile_x, TileW'(0)});
    tile_y0 = PixelW'({front4_item_q.tile.tile_y, TileW'(0)});
    tile_x1 = tile_x0 + PixelW'(CFG.tile_size - 1);
    tile_y1 = tile_y0 + PixelW'(CFG.tile_size - 1);
    front4_box_empty = (x_min > tile_x1) || (x_max < tile_x0) || (y_min > tile_y1) || (y_max < tile_y0);
    front4_box_x0 = TileW'(((x_min > tile_x0) ? x_min : tile_x0) - tile_x0);
    front4_box_y0 = TileW'(((y_min > tile_y0) ? y_min : tile_y0) - tile_y0);
    front4_box_x1 = TileW'(((x_max < tile_x1) ? x_max : tile_x1) - tile_x0);
    front4_box_y1 = TileW'(((y_max < tile_y1) ? y_max : tile_y1) - tile_y0);
  end

  // front 5: depth gradients and the normalized area
  fsn_render_item_t front5_item_q;
  logic front5_valid_tri_q;
  logic [2:0][CoordW-1:0] front5_a_q;
  logic [2:0][CoordW-1:0] front5_b_q;
  logic [2:0][EDGE_W-1:0] front5_c_q;
  logic [2:0][CenterW-1:0] front5_center_q;
  logic [TileW-1:0] front5_box_x0_q;
  logic [TileW-1:0] front5_box_y0_q;
  logic [TileW-1:0] front5_box_x1_q;
  logic [TileW-1:0] front5_box_y1_q;
  offset_t front5_dxt_q;
  offset_t front5_dyt_q;
  value_t front5_depth0_q;
  logic front5_neg_q;
  logic [AreaW-1:0] front5_area_q;
  logic [1:0][GradW-1:0] front5_grad_q;

  always_ff @(posedge clk_i) begin
    if (adv) begin
      front5_item_q <= front4_item_q;
      front5_valid_tri_q <= front4_guard_q && (area != 0) && !front4_box_empty &&
          (front4_item_q.kind == RITEM_TRIANGLE);
      front5_a_q <= front4_a;
      front5_b_q <= front4_b;
      front5_c_q <= front4_c;
      front5_center_q <= front4_center;
      front5_box_x0_q <= front4_box_x0;
      front5_box_y0_q <= front4_box_y0;
      front5_box_x1_q <= front4_box_x1;
      front5_box_y1_q <= front4_box_y1;
      front5_dxt_q <= front4_dxt_q;
      front5_dyt_q <= front4_dyt_q;
      front5_depth0_q <= front4_depth0_q;
      front5_neg_q <= area_neg;
      front5_area_q <= area_abs;
      front5_grad_q <= front4_grad;
    end
  end

  logic signed [GradW-1:0] front5_sum_x;
  logic signed [GradW-1:0] front5_sum_y;
  logic signed [GradW-1:0] front5_snx;
  logic signed [GradW-1:0] front5_sny;
  logic [GradW-1:0] front5_abs_nx;
  logic [GradW-1:0] front5_abs_ny;
  logic [5:0] front5_bits;
  logic [NormW-1:0] front5_norm;

  assign front5_sum_x = front5_grad_q[0];
  assign front5_sum_y = front5_grad_q[1];
  assign front5_snx = front5_neg_q ? front5_sum_x : -front5_sum_x;
  assign front5_sny = front5_neg_q ? -front5_sum_y : front5_sum_y;
  assign front5_abs_nx = (front5_sum_x < 0) ? -front5_sum_x : front5_sum_x;
  assign front5_abs_ny = (front5_sum_y < 0) ? -front5_sum_y : front5_sum_y;

  always_comb begin
    front5_bits = '0;
    for (int k = 0; k < AreaW; k++) begin
      if (front5_area_q[k]) front5_bits = 6'(k + 1);
    end
    front5_norm = NormW'(front5_area_q << (6'(NormW) - front5_bits));
  end

  // front 5: flat rule and context into the ring
  context_t front5_ctx;
  logic [AreaW+48-1:0] flat_limit;

  assign flat_limit = {front5_area_q, 48'd0};

  always_comb begin
    front5_ctx.kind = front5_item_q.kind;
    front5_ctx.tile = front5_item_q.tile;
    front5_ctx.empty = !front5_valid_tri_q;
    front5_ctx.edge_a = front5_a_q;
    front5_ctx.edge_b = front5_b_q;
    front5_ctx.edge_c = front5_c_q;
    front5_ctx.center = front5_center_q;
    front5_ctx.box_x0 = front5_box_x0_q;
    front5_ctx.box_y0 = front5_box_y0_q;
    front5_ctx.box_x1 = front5_box_x1_q;
    front5_ctx.box_y1 = front5_box_y1_q;
    front5_ctx.corner_dx = front5_dxt_q;
    front5_ctx.corner_dy = front5_dyt_q;
    front5_ctx.depth0 = front5_depth0_q;
    front5_ctx.depth_nx = front5_snx;
    front5_ctx.depth_ny = front5_sny;
    front5_ctx.flat = ((AreaW + 48)'(front5_abs_nx) >= flat_limit) || ((AreaW + 48)'(front5_abs_ny) >= flat_limit);
    front5_ctx.area_bits = front5_bits;
    front5_ctx.inv_w = {
      front5_item_q.triangle.vertex[2].inv_w,
      front5_item_q.triangle.vertex[1].inv_w,
      front5_item_q.triangle.vertex[0].inv_w
    };
    front5_ctx.bary = {
      front5_item_q.triangle.vertex[2].bary,
      front5_item_q.triangle.vertex[1].bary,
      front5_item_q.triangle.vertex[0].bary
    };
    front5_ctx.handle = front5_item_q.triangle.handle;
    front5_ctx.front_facing = front5_item_q.triangle.front_facing;
    front5_ctx.slot = front5_item_q.triangle.slot;
    front5_ctx.draw_id = front5_item_q.triangle.draw_id;
  end

  // front 6: area into the divider
  logic [NormW-1:0] front6_norm_q;

  always_ff @(posedge clk_i) begin
    if (adv) begin
      front6_norm_q <= front5_norm;
    end
  end

  logic unused_item;
  assign unused_item = ^front5_item_q;

  assign context_o = front5_ctx;
  assign area_o = front6_norm_q;

endmodule
