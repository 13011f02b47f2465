module fsn_f32_mul (
    input  logic        clk_i,
    input  logic        rst_ni,
    input  logic        valid_i,
    input  logic [31:0] a_i,
    input  logic [31:0] b_i,
    output logic        valid_o,
    output logic [31:0] result_o
);

  import fsn_fp_pkg::*;

  localparam logic [31:0] CanonicalNan = 32'h7fc0_0000;

  localparam int unsigned Latency = 5;

  typedef struct packed {
    logic nan;
    logic infinite;
    logic zero;
  } special_t;

  logic [Latency-1:0] valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[Latency-2:0], valid_i};
    end
  end

  assign valid_o = valid_q[Latency-1];

  // unpack and normalize
  function automatic logic [23:0] significand(logic [30:0] value);
    logic [6:0] lz;
    if (value[30:23] != '0) begin
      return {1'b1, value[22:0]};
    end
    lz = lzc64({value[22:0], {41{1'b1}}});
    return {value[22:0], 1'b0} << lz;
  endfunction

  function automatic exp_t exponent(logic [30:0] value);
    if (value[30:23] != '0) begin
      return exp_t'(value[30:23]);
    end
    return -exp_t'(lzc64({value[22:0], {41{1'b1}}}));
  endfunction

  logic a_nan;
  logic b_nan;
  logic a_inf;
  logic b_inf;
  logic a_zero;
  logic b_zero;

  assign a_nan  = (a_i[30:23] == 8'hff) && (a_i[22:0] != '0);
  assign b_nan  = (b_i[30:23] == 8'hff) && (b_i[22:0] != '0);
  assign a_inf  = (a_i[30:0] == 31'h7f80_0000);
  assign b_inf  = (b_i[30:0] == 31'h7f80_0000);
  assign a_zero = (a_i[30:0] == '0);
  assign b_zero = (b_i[30:0] == '0);

  logic s1_sign;
  special_t s1_special;
  logic [23:0] s1_a;
  logic [23:0] s1_b;
  exp_t s1_exp;

  always_ff @(posedge clk_i) begin
    s1_sign <= a_i[31] ^ b_i[31];
    s1_special.nan <= a_nan || b_nan || (a_inf && b_zero) || (a_zero && b_inf);
    s1_special.infinite <= a_inf || b_inf;
    s1_special.zero <= a_zero || b_zero;
    s1_a <= significand(a_i[30:0]);
    s1_b <= significand(b_i[30:0]);
    s1_exp <= exponent(a_i[30:0]) + exponent(b_i[30:0]) - exp_t'(127);
  end

  // partial products, reduced to carry-save form
  logic [47:0] s1_sum;
  logic [47:0] s1_carry;

  fsn_mul_tree #(
      .AW(24),
      .BW(24),
      .PW(48),
      .Signed(1'b0)
  ) u_tree (
      .a_i(s1_a),
      .b_i(s1_b),
      .sum_o(s1_sum),
      .carry_o(s1_carry)
  );

  logic s2_sign;
  special_t s2_special;
  exp_t s2_exp;
  // The low half of the product is added behind the tree, where time is left over, so the
  // add of the next stage is half as long.
  logic [47:24] s2_sum;
  logic [47:24] s2_carry;
  logic [24:0] s2_low;

  always_ff @(posedge clk_i) begin
    s2_sign <= s1_sign;
    s2_special <= s1_special;
    s2_exp <= s1_exp;
    s2_sum <= s1_sum[47:24];
    s2_carry <= s1_carry[47:24];
    s2_low <= 25'(s1_sum[23:0]) + 25'(s1_carry[23:0]);
  end

  // product sum
  logic s3_sign;
  special_t s3_special;
  exp_t s3_exp;
  logic [47:0] s3_product;

  always_ff @(posedge clk_i) begin
    s3_sign <= s2_sign;
    s3_special <= s2_special;
    s3_exp <= s2_exp;
    s3_product <= {s2_sum + s2_carry + 24'(s2_low[24]), s2_low[23:0]};
  end

  // normalize and denormalize
  sig_t s3_sig;
  exp_t s3_norm_exp;

  always_comb begin
    if (s3_product[47]) begin
      s3_sig = {s3_product[47:24], s3_product[23], s3_product[22:0] != '0};
      s3_norm_exp = s3_exp + exp_t'(1);
    end else begin
      s3_sig = {s3_product[46:23], s3_product[22], s3_product[21:0] != '0};
      s3_norm_exp = s3_exp;
    end
  end

  logic s4_sign;
  special_t s4_special;
  exp_t s4_exp;
  sig_t s4_sig;

  always_ff @(posedge clk_i) begin
    s4_sign <= s3_sign;
    s4_special <= s3_special;
    s4_exp <= denorm_exp(s3_norm_exp);
    s4_sig <= denorm_sig(s3_norm_exp, s3_sig);
  end

  // round and pack
  always_ff @(posedge clk_i) begin
    if (s4_special.nan) begin
      result_o <= CanonicalNan;
    end else if (s4_special.infinite) begin
      result_o <= {s4_sign, 8'hff, 23'd0};
    end else if (s4_special.zero) begin
      result_o <= {s4_sign, 31'd0};
    end else begin
      result_o <= round_pack(s4_sign, s4_exp, s4_sig[SigWidth-2:0]);
    end
  end

  // assertions
  assert property (@(posedge clk_i) disable iff (!rst_ni) valid_i |-> !$isunknown({a_i, b_i}));
  assert property (@(posedge clk_i) disable iff (!rst_ni) valid_o |-> !$isunknown(result_o));
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   valid_q[Latency-2] && s4_special == '0 && s4_exp != '0 |-> s4_sig[SigWidth-1]);

endmodule
