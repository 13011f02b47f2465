module fsn_clip_area
  import fsn_pkg::*;
#(
    parameter type tag_t = logic [3:0],
    localparam int unsigned AreaWidth = 2 * FIX_W + 6,
    localparam int unsigned Latency = 4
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
  typedef logic signed [AreaWidth-1:0] area_t;

  logic [Latency-1:0] valid_q;
  tag_t [Latency-1:0] tag_q;
  fix_t [2:0] x_q;
  fix_t [2:0] y_q;
  delta_t [3:0] delta_q;
  area_t [1:0] sum;
  area_t [1:0] carry;
  area_t [1:0] sum_q;
  area_t [1:0] carry_q;
  area_t first_sum;
  area_t first_carry;
  area_t last_sum;
  area_t last_carry;
  area_t area_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[Latency-2:0], valid_i};
    end
  end

  // The corners are registered before the edge vectors are taken, because the caller picks
  // them from its polygon by an index that it works out in the same cycle.
  always_ff @(posedge clk_i) begin
    tag_q <= {tag_q[Latency-2:0], tag_i};
    x_q <= x_i;
    y_q <= y_i;
    delta_q[0] <= delta_t'(x_q[1]) - delta_t'(x_q[0]);
    delta_q[1] <= delta_t'(y_q[2]) - delta_t'(y_q[0]);
    delta_q[2] <= delta_t'(x_q[2]) - delta_t'(x_q[0]);
    delta_q[3] <= delta_t'(y_q[1]) - delta_t'(y_q[0]);
  end

  // products in carry-save form
  for (genvar i = 0; i < 2; i++) begin : g_product
    fsn_mul_tree #(
        .AW($bits(delta_t)),
        .BW($bits(delta_t)),
        .PW(AreaWidth),
        .Signed(1'b1)
    ) u_tree (
        .a_i(delta_q[2*i]),
        .b_i(delta_q[2*i+1]),
        .sum_o(sum[i]),
        .carry_o(carry[i])
    );
  end

  // difference of the products, a - b as a + ~b + 1 for both rows of b
  always_comb begin
    first_sum = sum_q[0] ^ carry_q[0] ^ ~sum_q[1];
    first_carry = ((sum_q[0] & carry_q[0]) | (sum_q[0] & ~sum_q[1]) | (carry_q[0] & ~sum_q[1])) << 1;
    last_sum = first_sum ^ first_carry ^ ~carry_q[1];
    last_carry = (((first_sum & first_carry) | (first_sum & ~carry_q[1]) |
                   (first_carry & ~carry_q[1])) << 1) | area_t'(1);
  end

  always_ff @(posedge clk_i) begin
    sum_q   <= sum;
    carry_q <= carry;
    area_q  <= last_sum + last_carry + area_t'(1);
  end

  assign valid_o = valid_q[Latency-1];
  assign tag_o   = tag_q[Latency-1];
  assign area_o  = area_q;

endmodule
