module fsn_clip_cut
  import fsn_pkg::*;
#(
    parameter int unsigned COMPONENTS = 6
) (
    input  logic                  clk_i,
    input  logic                  rst_ni,
    input  logic                  valid_i,
    input  f32_t [COMPONENTS-1:0] inner_i,
    input  f32_t [COMPONENTS-1:0] outer_i,
    input  f32_t                  inner_distance_i,
    input  f32_t                  outer_distance_i,
    output logic                  busy_o,
    output logic                  valid_o,
    output f32_t [COMPONENTS-1:0] vertex_o
);

  // one intersection is in flight at a time, so the operands wait in plain registers
  logic busy_q;
  logic final_q;
  f32_t [COMPONENTS-1:0] inner_q;
  f32_t [COMPONENTS-1:0] span_q;
  f32_t distance_q;

  // distance span and its reciprocal
  logic span_valid;
  f32_t span;
  logic recip_valid;
  f32_t recip;
  logic ratio_valid;
  f32_t ratio;

  fsn_f32_add u_span (
      .clk_i,
      .rst_ni,
      .valid_i (valid_i),
      .a_i     (inner_distance_i),
      .b_i     (outer_distance_i),
      .sub_i   (1'b1),
      .valid_o (span_valid),
      .result_o(span)
  );

  fsn_f32_recip u_recip (
      .clk_i,
      .rst_ni,
      .valid_i (span_valid),
      .x_i     (span),
      .valid_o (recip_valid),
      .result_o(recip)
  );

  fsn_f32_mul u_ratio (
      .clk_i,
      .rst_ni,
      .valid_i (recip_valid),
      .a_i     (distance_q),
      .b_i     (recip),
      .valid_o (ratio_valid),
      .result_o(ratio)
  );

  // per component: outer minus inner first, then inner plus ratio times that
  // every component finishes in the same cycle, so only the first valid is read
  /* verilator lint_off UNUSEDSIGNAL */
  logic [COMPONENTS-1:0] product_valid;
  logic [COMPONENTS-1:0] sum_valid;
  /* verilator lint_on UNUSEDSIGNAL */
  f32_t [COMPONENTS-1:0] product;
  f32_t [COMPONENTS-1:0] sum;

  for (genvar c = 0; c < COMPONENTS; c++) begin : g_component
    fsn_f32_mul u_product (
        .clk_i,
        .rst_ni,
        .valid_i (ratio_valid),
        .a_i     (ratio),
        .b_i     (span_q[c]),
        .valid_o (product_valid[c]),
        .result_o(product[c])
    );

    fsn_f32_add u_sum (
        .clk_i,
        .rst_ni,
        .valid_i (valid_i || product_valid[c]),
        .a_i     (product_valid[c] ? inner_q[c] : outer_i[c]),
        .b_i     (product_valid[c] ? product[c] : inner_i[c]),
        .sub_i   (!product_valid[c]),
        .valid_o (sum_valid[c]),
        .result_o(sum[c])
    );
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q  <= 1'b0;
      final_q <= 1'b0;
    end else begin
      if (valid_i) begin
        busy_q <= 1'b1;
      end else if (valid_o) begin
        busy_q <= 1'b0;
      end
      if (product_valid[0]) begin
        final_q <= 1'b1;
      end else if (valid_o) begin
        final_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (valid_i) begin
      inner_q <= inner_i;
      distance_q <= inner_distance_i;
    end
    if (sum_valid[0] && !final_q) begin
      span_q <= sum;
    end
  end

  assign busy_o   = busy_q;
  assign valid_o  = sum_valid[0] && final_q;
  assign vertex_o = sum;

  // assertions
  assert property (@(posedge clk_i) disable iff (!rst_ni) valid_i |-> !busy_q);
  assert property (@(posedge clk_i) disable iff (!rst_ni) valid_i |-> !product_valid[0]);
  assert property (@(posedge clk_i) disable iff (!rst_ni) sum_valid[0] |-> busy_q);

endmodule
