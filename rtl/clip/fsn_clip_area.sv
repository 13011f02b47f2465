module fsn_clip_area
  import fsn_pkg::*;
#(
    parameter type tag_t = logic [3:0],
    localparam int unsigned AreaWidth = 2 * FIX_W + 6,
    localparam int unsigned Latency = 3
) (
    input  logic                        clk_i,
    input  logic                        rst_ni,
    input  logic                        valid_i,
    input  tag_t                        tag_i,
    input  fix_t        [          2:0] x_i,
    input  fix_t        [          2:0] y_i,
    output logic                        valid_o,
    output tag_t                        tag_o,
    output logic signed [AreaWidth-1:0] area_o
);

  typedef logic signed [FIX_W:0] delta_t;
  typedef logic signed [FIX_W+13:0] partial_t;
  typedef logic signed [AreaWidth-1:0] area_t;

  logic [Latency-1:0] valid_q;
  tag_t [Latency-1:0] tag_q;
  delta_t [3:0] delta_q;
  partial_t [1:0] low_q;
  partial_t [1:0] high_q;
  area_t [1:0] product_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[Latency-2:0], valid_i};
    end
  end

  // edge vectors, then products split in two to meet the clock
  always_ff @(posedge clk_i) begin
    tag_q <= {tag_q[Latency-2:0], tag_i};
    delta_q[0] <= delta_t'(x_i[1]) - delta_t'(x_i[0]);
    delta_q[1] <= delta_t'(y_i[2]) - delta_t'(y_i[0]);
    delta_q[2] <= delta_t'(x_i[2]) - delta_t'(x_i[0]);
    delta_q[3] <= delta_t'(y_i[1]) - delta_t'(y_i[0]);
    for (int i = 0; i < 2; i++) begin
      low_q[i] <= partial_t'(delta_q[2*i]) * partial_t'($signed({1'b0, delta_q[2*i+1][12:0]}));
      high_q[i] <= partial_t'(delta_q[2*i]) * partial_t'($signed(delta_q[2*i+1][FIX_W:13]));
      product_q[i] <= (area_t'(high_q[i]) <<< 13) + area_t'(low_q[i]);
    end
  end

  assign valid_o = valid_q[Latency-1];
  assign tag_o   = tag_q[Latency-1];
  assign area_o  = product_q[0] - product_q[1];

endmodule
