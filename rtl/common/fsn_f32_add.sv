module fsn_f32_add (
    input  logic        clk_i,
    input  logic        rst_ni,
    input  logic        valid_i,
    input  logic [31:0] a_i,
    input  logic [31:0] b_i,
    input  logic        sub_i,
    output logic        valid_o,
    output logic [31:0] result_o
);

  import fsn_fp_pkg::*;

  localparam logic [31:0] CanonicalNan = 32'h7fc0_0000;

  localparam int unsigned Latency = 6;
  localparam int unsigned AlignWidth = 27;

  typedef struct packed {
    logic nan;
    logic infinite;
    logic infinite_sign;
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

  // classify and order by magnitude
  logic [31:0] b_eff;
  logic a_nan;
  logic b_nan;
  logic a_inf;
  logic b_inf;
  logic swap;
  logic [31:0] larger;
  logic [31:0] smaller;
  logic [7:0] diff_ab;
  logic [7:0] diff_ba;
  logic [7:0] a_exp;
  logic [7:0] b_exp;

  assign b_eff = {b_i[31] ^ sub_i, b_i[30:0]};
  assign a_nan = (a_i[30:23] == 8'hff) && (a_i[22:0] != '0);
  assign b_nan = (b_i[30:23] == 8'hff) && (b_i[22:0] != '0);
  assign a_inf = (a_i[30:0] == 31'h7f80_0000);
  assign b_inf = (b_i[30:0] == 31'h7f80_0000);

  // subnormals take exponent 1 with a clear hidden bit
  assign a_exp = (a_i[30:23] == '0) ? 8'd1 : a_i[30:23];
  assign b_exp = (b_i[30:23] == '0) ? 8'd1 : b_i[30:23];
  assign diff_ab = a_exp - b_exp;
  assign diff_ba = b_exp - a_exp;
  assign swap = (b_i[30:0] > a_i[30:0]);
  assign larger = swap ? b_eff : a_i;
  assign smaller = swap ? a_i : b_eff;

  special_t s1_special;
  logic s1_big_sign;
  logic s1_small_sign;
  logic [7:0] s1_exp;
  logic [7:0] s1_diff;
  logic [23:0] s1_big_sig;
  logic [23:0] s1_small_sig;

  always_ff @(posedge clk_i) begin
    s1_special.nan <= a_nan || b_nan || (a_inf && b_inf && (a_i[31] != b_eff[31]));
    s1_special.infinite <= a_inf || b_inf;
    s1_special.infinite_sign <= a_inf ? a_i[31] : b_eff[31];
    s1_big_sign <= larger[31];
    s1_small_sign <= smaller[31];
    s1_exp <= swap ? b_exp : a_exp;
    s1_diff <= swap ? diff_ba : diff_ab;
    s1_big_sig <= {larger[30:23] != '0, larger[22:0]};
    s1_small_sig <= {smaller[30:23] != '0, smaller[22:0]};
  end

  // align
  logic [AlignWidth-1:0] small_wide;
  logic [AlignWidth-1:0] small_shifted;
  logic small_sticky;

  assign small_wide = {s1_small_sig, 3'b000};

  always_comb begin
    if (s1_diff >= 8'(AlignWidth)) begin
      small_shifted = '0;
      small_sticky  = (s1_small_sig != '0);
    end else begin
      small_shifted = small_wide >> s1_diff;
      small_sticky  = (small_wide & ~({AlignWidth{1'b1}} << s1_diff)) != '0;
    end
  end

  special_t s2_special;
  logic s2_sign;
  logic s2_subtract;
  logic [7:0] s2_exp;
  logic [AlignWidth-1:0] s2_larger;
  logic [AlignWidth-1:0] s2_smaller;

  always_ff @(posedge clk_i) begin
    s2_special <= s1_special;
    s2_sign <= s1_big_sign;
    s2_subtract <= s1_big_sign != s1_small_sign;
    s2_exp <= s1_exp;
    s2_larger <= {s1_big_sig, 3'b000};
    s2_smaller <= {small_shifted[AlignWidth-1:1], small_shifted[0] | small_sticky};
  end

  // add or subtract
  special_t s3_special;
  logic s3_sign;
  logic s3_subtract;
  logic [7:0] s3_exp;
  logic [AlignWidth:0] s3_sum;

  always_ff @(posedge clk_i) begin
    s3_special <= s2_special;
    s3_sign <= s2_sign;
    s3_subtract <= s2_subtract;
    s3_exp <= s2_exp;
    if (s2_subtract) begin
      s3_sum <= {1'b0, s2_larger} - {1'b0, s2_smaller};
    end else begin
      s3_sum <= {1'b0, s2_larger} + {1'b0, s2_smaller};
    end
  end

  // leading zeros, limited so the exponent stays at 1 or more
  logic [6:0] sum_lz;
  logic [7:0] shift_limit;

  assign sum_lz = lzc64({s3_sum[AlignWidth-1:0], {(64 - AlignWidth) {1'b1}}});
  assign shift_limit = s3_exp - 8'd1;

  special_t s4_special;
  logic s4_sign;
  logic s4_zero;
  logic s4_carry;
  logic [7:0] s4_exp;
  logic [4:0] s4_shift;
  logic [AlignWidth:0] s4_sum;

  always_ff @(posedge clk_i) begin
    s4_special <= s3_special;
    s4_zero <= (s3_sum == '0);
    s4_sign <= s3_sign && !(s3_subtract && (s3_sum == '0));
    s4_carry <= s3_sum[AlignWidth];
    s4_exp <= s3_exp;
    s4_shift <= (8'(sum_lz) > shift_limit) ? shift_limit[4:0] : sum_lz[4:0];
    s4_sum <= s3_sum;
  end

  // normalize
  logic [AlignWidth-1:0] normalized;
  exp_t norm_exp;
  logic [SigWidth-2:0] norm_sig;

  always_comb begin
    if (s4_carry) begin
      normalized = {s4_sum[AlignWidth:2], s4_sum[1] | s4_sum[0]};
      norm_exp   = exp_t'(s4_exp) + exp_t'(1);
    end else begin
      normalized = s4_sum[AlignWidth-1:0] << s4_shift;
      norm_exp   = exp_t'(s4_exp) - exp_t'(s4_shift);
    end
    norm_sig = {normalized[AlignWidth-2:2], normalized[1] | normalized[0]};
    if (!normalized[AlignWidth-1]) begin
      norm_exp = '0;
    end
  end

  special_t s5_special;
  logic s5_sign;
  logic s5_zero;
  exp_t s5_exp;
  logic [SigWidth-2:0] s5_sig;

  always_ff @(posedge clk_i) begin
    s5_special <= s4_special;
    s5_sign <= s4_sign;
    s5_zero <= s4_zero;
    s5_exp <= norm_exp;
    s5_sig <= norm_sig;
  end

  // round and pack, an exact zero difference is +0
  always_ff @(posedge clk_i) begin
    if (s5_special.nan) begin
      result_o <= CanonicalNan;
    end else if (s5_special.infinite) begin
      result_o <= {s5_special.infinite_sign, 8'hff, 23'd0};
    end else if (s5_zero) begin
      result_o <= {s5_sign, 31'd0};
    end else begin
      result_o <= round_pack(s5_sign, s5_exp, s5_sig);
    end
  end

  // assertions
  assert property (@(posedge clk_i) disable iff (!rst_ni) valid_i |-> !$isunknown({a_i, b_i}));
  assert property (@(posedge clk_i) disable iff (!rst_ni) valid_i |-> !$isunknown(sub_i));
  assert property (@(posedge clk_i) disable iff (!rst_ni) valid_o |-> !$isunknown(result_o));
  assert property (@(posedge clk_i) disable iff (!rst_ni) valid_q[1] |-> s2_larger >= s2_smaller);

endmodule
