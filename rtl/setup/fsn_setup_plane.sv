module fsn_setup_plane
  import fsn_pkg::*;
  import fsn_setup_pkg::*;
#(
    parameter type context_t = logic,
    parameter type setup_t   = logic
) (
    input logic clk_i,
    input logic en_i,
    input context_t context_i,
    input logic [RecipW-1:0] recip_i,
    output setup_t setup_o
);

  localparam int unsigned RawW = GradW + RecipW + 1;

  logic adv;

  assign adv = en_i;

  // ring data straight into flops
  context_t read_ctx_q;
  logic [RecipW-1:0] read_recip_q;

  always_ff @(posedge clk_i) begin
    if (adv) begin
      read_ctx_q   <= context_i;
      read_recip_q <= recip_i;
    end
  end

  // vertex value products, 1/w limited and barycentrics clamped
  context_t ring_rdata;
  logic [RecipW-1:0] recip;
  logic [2:0][23:0] q_man_q;
  logic [2:0][8:0] q_gap_q;
  logic [1:0][2:0][47:0] bary_q_q;
  logic [1:0][2:0][8:0] bary_shift_q;

  always_ff @(posedge clk_i) begin
    if (adv) begin
      f32_t [2:0] q;
      logic [7:0] q_max;
      ring_rdata <= read_ctx_q;
      recip <= read_recip_q;
      for (int i = 0; i < 3; i++) begin
        q[i] = limit_inv_w(read_ctx_q.inv_w[i]);
      end
      q_max = q[0][30:23];
      for (int i = 1; i < 3; i++) begin
        if (q[i][30:23] > q_max) q_max = q[i][30:23];
      end
      for (int i = 0; i < 3; i++) begin
        logic [23:0] q_man;
        logic [ 8:0] q_gap;
        q_man = {1'b1, q[i][22:0]};
        q_gap = 9'(q_max - q[i][30:23]);
        q_man_q[i] <= q_man;
        q_gap_q[i] <= q_gap;
        for (int k = 0; k < 2; k++) begin
          f32_t b;
          logic [23:0] b_man;
          logic [7:0] b_exp;
          b = read_ctx_q.bary[i][k];
          if (b[31] || (b[30:23] == 8'hff && b[22:0] != '0)) begin
            b_man = '0;
            b_exp = 8'd1;
          end else if (b[30:23] >= 8'd127) begin
            b_man = 24'h80_0000;
            b_exp = 8'd127;
          end else begin
            b_man = {b[30:23] != 0, b[22:0]};
            b_exp = (b[30:23] == 0) ? 8'd1 : b[30:23];
          end
          bary_q_q[k][i] <= 48'(b_man) * 48'(q_man);
          bary_shift_q[k][i] <= 9'(127 - b_exp) + q_gap;
        end
      end
    end
  end

  // back 0: depth coefficients times the reciprocal, perspective vertex values rounded
  logic [RawW-1:0] raw_x_sum;
  logic [RawW-1:0] raw_x_carry;
  logic [RawW-1:0] raw_y_sum;
  logic [RawW-1:0] raw_y_carry;
  value_t [2:0] back0_fq;
  value_t [1:0][2:0] back0_fk;

  fsn_setup_mul #(
      .AW(GradW),
      .BW(RecipW + 1),
      .PW(RawW)
  ) u_raw_x (
      .clk_i  (clk_i),
      .en_i   (adv),
      .a_i    (ring_rdata.depth_nx),
      .b_i    ({1'b0, recip}),
      .sum_o  (raw_x_sum),
      .carry_o(raw_x_carry)
  );

  fsn_setup_mul #(
      .AW(GradW),
      .BW(RecipW + 1),
      .PW(RawW)
  ) u_raw_y (
      .clk_i  (clk_i),
      .en_i   (adv),
      .a_i    (ring_rdata.depth_ny),
      .b_i    ({1'b0, recip}),
      .sum_o  (raw_y_sum),
      .carry_o(raw_y_carry)
  );

  always_comb begin
    for (int i = 0; i < 3; i++) begin
      value_t fq;
      fq = round_shift({1'b0, q_man_q[i], 24'd0}, q_gap_q[i]);
      back0_fq[i] = (fq == '0) ? value_t'(1) : fq;
      for (int k = 0; k < 2; k++) begin
        back0_fk[k][i] = round_shift({bary_q_q[k][i], 1'b0}, bary_shift_q[k][i]);
      end
    end
  end

  // back 1: perspective planes from the vertex values and the edges
  context_t back1_ctx_q;
  value_t [2:0][2:0] back1_f_q;

  always_ff @(posedge clk_i) begin
    if (adv) begin
      back1_ctx_q <= ring_rdata;
      back1_f_q   <= {back0_fk[1], back0_fk[0], back0_fq};
    end
  end

  rows_t [2:0][2:0][2:0] plane_rows;

  for (genvar k = 0; k < 3; k++) begin : g_plane
    for (genvar i = 0; i < 3; i++) begin : g_vertex
      logic [ INTERP_COEF_W-1:0] x_sum;
      logic [ INTERP_COEF_W-1:0] x_carry;
      logic [ INTERP_COEF_W-1:0] y_sum;
      logic [ INTERP_COEF_W-1:0] y_carry;
      logic [INTERP_PLANE_W-1:0] c_sum;
      logic [INTERP_PLANE_W-1:0] c_carry;

      fsn_setup_mul #(
          .AW(ValueW),
          .BW(CoordW),
          .PW(INTERP_COEF_W)
      ) u_x (
          .clk_i  (clk_i),
          .en_i   (adv),
          .a_i    ({1'b0, back1_f_q[k][i]}),
          .b_i    (back1_ctx_q.edge_a[(i+1)%3]),
          .sum_o  (x_sum),
          .carry_o(x_carry)
      );
      fsn_setup_mul #(
          .AW(ValueW),
          .BW(CoordW),
          .PW(INTERP_COEF_W)
      ) u_y (
          .clk_i  (clk_i),
          .en_i   (adv),
          .a_i    ({1'b0, back1_f_q[k][i]}),
          .b_i    (back1_ctx_q.edge_b[(i+1)%3]),
          .sum_o  (y_sum),
          .carry_o(y_carry)
      );
      fsn_setup_mul #(
          .AW(ValueW),
          .BW(CenterW),
          .PW(INTERP_PLANE_W)
      ) u_c (
          .clk_i  (clk_i),
          .en_i   (adv),
          .a_i    ({1'b0, back1_f_q[k][i]}),
          .b_i    (back1_ctx_q.center[(i+1)%3]),
          .sum_o  (c_sum),
          .carry_o(c_carry)
      );

      assign plane_rows[k][0][i] = '{sum: row_t'(x_sum), carry: row_t'(x_carry)};
      assign plane_rows[k][1][i] = '{sum: row_t'(y_sum), carry: row_t'(y_carry)};
      assign plane_rows[k][2][i] = '{sum: row_t'(c_sum), carry: row_t'(c_carry)};
    end
  end

  // back 2: scale the depth coefficients, one bit short of the rounding
  context_t back2_ctx_q;
  logic [RawW-1:0] back2_raw_x;
  logic [RawW-1:0] back2_raw_y;
  logic [RawW-1:0] back2_shift_x;
  logic [RawW-1:0] back2_shift_y;

  always_ff @(posedge clk_i) begin
    if (adv) begin
      back2_ctx_q <= back1_ctx_q;
    end
  end

  fsn_setup_sum #(
      .W(RawW),
      .Parts(4)
  ) u_raw_x_total (
      .clk_i  (clk_i),
      .en_i   (adv),
      .sum_i  (raw_x_sum),
      .carry_i(raw_x_carry),
      .total_o(back2_raw_x)
  );

  fsn_setup_sum #(
      .W(RawW),
      .Parts(4)
  ) u_raw_y_total (
      .clk_i  (clk_i),
      .en_i   (adv),
      .sum_i  (raw_y_sum),
      .carry_i(raw_y_carry),
      .total_o(back2_raw_y)
  );

  assign back2_shift_x = RawW'($signed(back2_raw_x) >>> (7'd22 + 7'(back2_ctx_q.area_bits)));
  assign back2_shift_y = RawW'($signed(back2_raw_y) >>> (7'd22 + 7'(back2_ctx_q.area_bits)));

  // back 3: round the depth coefficients
  context_t back3_ctx_q;
  logic [RawW-1:0] back3_shift_x_q;
  logic [RawW-1:0] back3_shift_y_q;
  logic [DEPTH_COEF_W-1:0] back3_depth_x;
  logic [DEPTH_COEF_W-1:0] back3_depth_y;

  always_ff @(posedge clk_i) begin
    if (adv) begin
      back3_ctx_q <= back2_ctx_q;
      back3_shift_x_q <= back2_shift_x;
      back3_shift_y_q <= back2_shift_y;
    end
  end

  assign back3_depth_x = back3_ctx_q.flat ? '0 : DEPTH_COEF_W'(($signed(
      back3_shift_x_q
  ) + 1) >>> 1);
  assign back3_depth_y = back3_ctx_q.flat ? '0 : DEPTH_COEF_W'(($signed(
      back3_shift_y_q
  ) + 1) >>> 1);

  // perspective planes, three products a sum
  // The six carry-save rows of a sum are reduced to two in back 2, and the two are added over
  // back 3 and back 4, because a whole add of up to 100 bits after the reduction does not keep
  // its margin in the whole builds.
  logic [2:0][ INTERP_COEF_W-1:0] back5_plane_x;
  logic [2:0][ INTERP_COEF_W-1:0] back5_plane_y;
  logic [2:0][INTERP_PLANE_W-1:0] back5_plane_c;

  for (genvar k = 0; k < 3; k++) begin : g_sum
    for (genvar j = 0; j < 3; j++) begin : g_part
      localparam int unsigned W = (j == 2) ? INTERP_PLANE_W : INTERP_COEF_W;

      rows_t first;
      rows_t second;
      rows_t pair;
      logic [W-1:0] back3_sum_q;
      logic [W-1:0] back3_carry_q;
      logic [W-1:0] back4_total;
      logic [W-1:0] back5_total_q;

      assign first = add3(
          plane_rows[k][j][0].sum, plane_rows[k][j][0].carry, plane_rows[k][j][1].sum
      );
      assign second = add3(
          plane_rows[k][j][1].carry, plane_rows[k][j][2].sum, plane_rows[k][j][2].carry
      );
      assign pair = add4(first.sum, first.carry, second.sum, second.carry);

      always_ff @(posedge clk_i) begin
        if (adv) begin
          back3_sum_q   <= W'(pair.sum);
          back3_carry_q <= W'(pair.carry);
          back5_total_q <= back4_total;
        end
      end

      fsn_setup_sum #(
          .W(W),
          .Parts(4)
      ) u_total (
          .clk_i  (clk_i),
          .en_i   (adv),
          .sum_i  (back3_sum_q),
          .carry_i(back3_carry_q),
          .total_o(back4_total)
      );

      if (j == 0) begin : g_x
        assign back5_plane_x[k] = back5_total_q;
      end else if (j == 1) begin : g_y
        assign back5_plane_y[k] = back5_total_q;
      end else begin : g_c
        assign back5_plane_c[k] = back5_total_q;
      end
    end
  end

  // The corner products take the rounded coefficients before they are registered, so that
  // the products are ready one stage earlier and no stage only waits for them.
  logic [DEPTH_PLANE_W-1:0] corner_zx_sum;
  logic [DEPTH_PLANE_W-1:0] corner_zx_carry;
  logic [DEPTH_PLANE_W-1:0] corner_zy_sum;
  logic [DEPTH_PLANE_W-1:0] corner_zy_carry;

  fsn_setup_mul #(
      .AW(DEPTH_COEF_W),
      .BW(OffsetW),
      .PW(DEPTH_PLANE_W)
  ) u_corner_zx (
      .clk_i  (clk_i),
      .en_i   (adv),
      .a_i    (back3_depth_x),
      .b_i    (back3_ctx_q.corner_dx),
      .sum_o  (corner_zx_sum),
      .carry_o(corner_zx_carry)
  );

  fsn_setup_mul #(
      .AW(DEPTH_COEF_W),
      .BW(OffsetW),
      .PW(DEPTH_PLANE_W)
  ) u_corner_zy (
      .clk_i  (clk_i),
      .en_i   (adv),
      .a_i    (back3_depth_y),
      .b_i    (back3_ctx_q.corner_dy),
      .sum_o  (corner_zy_sum),
      .carry_o(corner_zy_carry)
  );

  // back 4: depth plane at the corner, with half a step of rounding below the start value
  context_t back4_ctx_q;
  context_t back5_ctx_q;
  logic [DEPTH_COEF_W-1:0] back4_depth_x_q;
  logic [DEPTH_COEF_W-1:0] back4_depth_y_q;
  logic [DEPTH_COEF_W-1:0] back5_depth_x_q;
  logic [DEPTH_COEF_W-1:0] back5_depth_y_q;
  logic [DEPTH_PLANE_W-1:0] back5_depth_c_q;
  rows_t corner_first;
  rows_t corner_pair;
  setup_t back5_out;

  assign corner_first = add3(row_t'(corner_zx_sum), row_t'(corner_zx_carry), row_t'(corner_zy_sum));
  assign corner_pair = add4(
      corner_first.sum,
      corner_first.carry,
      row_t'(corner_zy_carry),
      row_t'({
        back4_ctx_q.depth0, 16'h8000
      })
  );

  always_ff @(posedge clk_i) begin
    if (adv) begin
      back4_ctx_q <= back3_ctx_q;
      back4_depth_x_q <= back3_depth_x;
      back4_depth_y_q <= back3_depth_y;
      back5_ctx_q <= back4_ctx_q;
      back5_depth_x_q <= back4_depth_x_q;
      back5_depth_y_q <= back4_depth_y_q;
      back5_depth_c_q <= DEPTH_PLANE_W'(corner_pair.sum) + DEPTH_PLANE_W'(corner_pair.carry);
    end
  end

  always_comb begin
    back5_out = '0;
    back5_out.kind = back5_ctx_q.kind;
    back5_out.tile = back5_ctx_q.tile;
    back5_out.empty = back5_ctx_q.empty;
    back5_out.edge_a = back5_ctx_q.edge_a;
    back5_out.edge_b = back5_ctx_q.edge_b;
    back5_out.edge_c = back5_ctx_q.edge_c;
    back5_out.box_x0 = back5_ctx_q.box_x0;
    back5_out.box_y0 = back5_ctx_q.box_y0;
    back5_out.box_x1 = back5_ctx_q.box_x1;
    back5_out.box_y1 = back5_ctx_q.box_y1;
    back5_out.depth_c = back5_depth_c_q;
    back5_out.depth_x = back5_depth_x_q;
    back5_out.depth_y = back5_depth_y_q;
    back5_out.interp_c = back5_plane_c;
    back5_out.interp_x = back5_plane_x;
    back5_out.interp_y = back5_plane_y;
    back5_out.handle = back5_ctx_q.handle;
    back5_out.front_facing = back5_ctx_q.front_facing;
    back5_out.slot = back5_ctx_q.slot;
    back5_out.draw_id = back5_ctx_q.draw_id;
  end

  assign setup_o = back5_out;

  logic unused_context;
  assign unused_context = ^back5_ctx_q;

endmodule
