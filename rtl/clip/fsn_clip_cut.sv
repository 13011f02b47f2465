module fsn_clip_cut
  import fsn_pkg::*;
#(
    parameter  int unsigned COMPONENTS = 6,
    localparam int unsigned IndexWidth = $clog2(COMPONENTS)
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
    output logic [IndexWidth-1:0] component_o,
    output logic                  last_o,
    output f32_t                  value_o
);

  localparam logic [IndexWidth-1:0] LastComponent = IndexWidth'(COMPONENTS - 1);

  typedef logic [IndexWidth-1:0] index_t;

  // one intersection is in flight at a time, and its components take turns on one adder and one
  // multiplier, so the operands wait in plain registers
  logic busy_q;
  logic final_q;
  f32_t [COMPONENTS-1:0] inner_q;
  f32_t [COMPONENTS-1:0] outer_q;
  f32_t [COMPONENTS-1:0] span_q;
  f32_t distance_q;
  f32_t ratio_q;
  logic difference_issue_q;
  index_t difference_index_q;
  index_t difference_write_q;
  logic product_issue_q;
  index_t product_index_q;
  index_t sum_index_q;
  index_t out_index_q;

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

  // outer minus inner for each component first, then inner plus ratio times that
  logic product_valid;
  f32_t product;
  logic sum_valid;
  f32_t sum;
  f32_t span_picked;
  f32_t inner_summed;
  f32_t inner_differenced;
  f32_t outer_differenced;

  fsn_clip_pick #(
      .element_t(f32_t),
      .COUNT    (COMPONENTS),
      .INDEX_W  (IndexWidth)
  ) u_span_pick (
      .list_i   (span_q),
      .index_i  (product_index_q),
      .element_o(span_picked)
  );

  fsn_clip_pick #(
      .element_t(f32_t),
      .COUNT    (COMPONENTS),
      .INDEX_W  (IndexWidth)
  ) u_inner_sum_pick (
      .list_i   (inner_q),
      .index_i  (sum_index_q),
      .element_o(inner_summed)
  );

  fsn_clip_pick #(
      .element_t(f32_t),
      .COUNT    (COMPONENTS),
      .INDEX_W  (IndexWidth)
  ) u_inner_difference_pick (
      .list_i   (inner_q),
      .index_i  (difference_index_q),
      .element_o(inner_differenced)
  );

  fsn_clip_pick #(
      .element_t(f32_t),
      .COUNT    (COMPONENTS),
      .INDEX_W  (IndexWidth)
  ) u_outer_difference_pick (
      .list_i   (outer_q),
      .index_i  (difference_index_q),
      .element_o(outer_differenced)
  );

  fsn_f32_mul u_product (
      .clk_i,
      .rst_ni,
      .valid_i (product_issue_q),
      .a_i     (ratio_q),
      .b_i     (span_picked),
      .valid_o (product_valid),
      .result_o(product)
  );

  fsn_f32_add u_sum (
      .clk_i,
      .rst_ni,
      .valid_i(difference_issue_q || product_valid),
      .a_i(product_valid ? inner_summed : outer_differenced),
      .b_i(product_valid ? product : inner_differenced),
      .sub_i(!product_valid),
      .valid_o(sum_valid),
      .result_o(sum)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q <= 1'b0;
      final_q <= 1'b0;
      difference_issue_q <= 1'b0;
      difference_index_q <= '0;
      difference_write_q <= '0;
      product_issue_q <= 1'b0;
      product_index_q <= '0;
      sum_index_q <= '0;
      out_index_q <= '0;
    end else begin
      if (valid_i) begin
        busy_q <= 1'b1;
        difference_issue_q <= 1'b1;
        difference_index_q <= '0;
        difference_write_q <= '0;
        sum_index_q <= '0;
        out_index_q <= '0;
      end else if (valid_o && last_o) begin
        busy_q <= 1'b0;
      end

      if (difference_issue_q) begin
        difference_index_q <= difference_index_q + 1'b1;
        if (difference_index_q == LastComponent) begin
          difference_issue_q <= 1'b0;
        end
      end

      if (sum_valid && !final_q) begin
        difference_write_q <= difference_write_q + 1'b1;
      end

      if (ratio_valid) begin
        product_issue_q <= 1'b1;
        product_index_q <= '0;
      end else if (product_issue_q) begin
        product_index_q <= product_index_q + 1'b1;
        if (product_index_q == LastComponent) begin
          product_issue_q <= 1'b0;
        end
      end

      if (product_valid) begin
        final_q <= 1'b1;
        sum_index_q <= sum_index_q + 1'b1;
      end else if (valid_o && last_o) begin
        final_q <= 1'b0;
      end

      if (valid_o) begin
        out_index_q <= out_index_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (valid_i) begin
      inner_q <= inner_i;
      outer_q <= outer_i;
      distance_q <= inner_distance_i;
    end
    if (sum_valid && !final_q) begin
      span_q[difference_write_q] <= sum;
    end
    if (ratio_valid) begin
      ratio_q <= ratio;
    end
  end

  assign busy_o      = busy_q;
  assign valid_o     = sum_valid && final_q;
  assign component_o = out_index_q;
  assign last_o      = (out_index_q == LastComponent);
  assign value_o     = sum;

  // assertions
  assert property (@(posedge clk_i) disable iff (!rst_ni) valid_i |-> !busy_q);
  assert property (@(posedge clk_i) disable iff (!rst_ni) difference_issue_q |-> !product_valid);
  assert property (@(posedge clk_i) disable iff (!rst_ni) sum_valid |-> busy_q);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   product_issue_q |-> difference_write_q == IndexWidth'(COMPONENTS));

endmodule
