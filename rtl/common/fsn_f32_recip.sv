module fsn_f32_recip (
    input  logic        clk_i,
    input  logic        rst_ni,
    input  logic        valid_i,
    input  logic [31:0] x_i,
    output logic        valid_o,
    output logic [31:0] result_o
);

  import fsn_fp_pkg::*;

  localparam logic [31:0] CanonicalNan = 32'h7fc0_0000;

  // radix-4 digit recurrence, one digit per stage
  localparam int unsigned Digits = 13;
  localparam int unsigned Latency = Digits + 3;
  localparam int unsigned RemWidth = 27;

  typedef struct packed {
    logic nan;
    logic infinite;
    logic zero;
    logic sign;
  } class_t;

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
  logic [6:0] x_lz;
  logic x_subnormal;

  assign x_subnormal = (x_i[30:23] == '0);
  assign x_lz = lzc64({x_i[22:0], {41{1'b1}}});

  class_t s1_class;
  logic [23:0] s1_divisor;
  exp_t s1_exp;

  always_ff @(posedge clk_i) begin
    s1_class.nan <= (x_i[30:23] == 8'hff) && (x_i[22:0] != '0);
    s1_class.infinite <= (x_i[30:0] == 31'h7f80_0000);
    s1_class.zero <= (x_i[30:0] == '0);
    s1_class.sign <= x_i[31];
    s1_divisor <= x_subnormal ? {x_i[22:0], 1'b0} << x_lz : {1'b1, x_i[22:0]};
    s1_exp <= x_subnormal ? -exp_t'(x_lz) : exp_t'(x_i[30:23]);
  end

  // first digit and three times the divisor
  class_t stage_class[Digits];
  exp_t stage_exp[Digits];
  logic [23:0] stage_divisor[Digits];
  logic [25:0] stage_triple[Digits];
  logic [RemWidth-1:0] stage_rem[Digits];
  logic [2*Digits-1:0] stage_quotient[Digits];

  logic divisor_is_one;

  assign divisor_is_one = (s1_divisor == 24'h80_0000);

  always_ff @(posedge clk_i) begin
    stage_class[0] <= s1_class;
    stage_exp[0] <= s1_exp;
    stage_divisor[0] <= s1_divisor;
    stage_triple[0] <= {2'b00, s1_divisor} + {1'b0, s1_divisor, 1'b0};
    stage_rem[0] <= divisor_is_one ? '0 : RemWidth'(25'h100_0000 - {1'b0, s1_divisor});
    stage_quotient[0] <= divisor_is_one ? (2 * Digits)'(2) : (2 * Digits)'(1);
  end

  // remaining digits
  for (genvar d = 1; d < Digits; d++) begin : g_digit
    logic [RemWidth-1:0] shifted;
    logic [  RemWidth:0] minus_one;
    logic [  RemWidth:0] minus_two;
    logic [  RemWidth:0] minus_three;

    assign shifted = stage_rem[d-1] << 2;
    assign minus_one = {1'b0, shifted} - (RemWidth + 1)'(stage_divisor[d-1]);
    assign minus_two = {1'b0, shifted} - (RemWidth + 1)'({stage_divisor[d-1], 1'b0});
    assign minus_three = {1'b0, shifted} - (RemWidth + 1)'(stage_triple[d-1]);

    always_ff @(posedge clk_i) begin
      stage_class[d] <= stage_class[d-1];
      stage_exp[d] <= stage_exp[d-1];
      stage_divisor[d] <= stage_divisor[d-1];
      stage_triple[d] <= stage_triple[d-1];
      if (!minus_three[RemWidth]) begin
        stage_rem[d] <= minus_three[RemWidth-1:0];
        stage_quotient[d] <= {stage_quotient[d-1][2*Digits-3:0], 2'd3};
      end else if (!minus_two[RemWidth]) begin
        stage_rem[d] <= minus_two[RemWidth-1:0];
        stage_quotient[d] <= {stage_quotient[d-1][2*Digits-3:0], 2'd2};
      end else if (!minus_one[RemWidth]) begin
        stage_rem[d] <= minus_one[RemWidth-1:0];
        stage_quotient[d] <= {stage_quotient[d-1][2*Digits-3:0], 2'd1};
      end else begin
        stage_rem[d] <= shifted;
        stage_quotient[d] <= {stage_quotient[d-1][2*Digits-3:0], 2'd0};
      end
    end
  end

  // form the significand, the remainder gives the exact sticky bit
  logic [2*Digits-1:0] quotient;
  logic rem_nonzero;
  sig_t quotient_sig;
  exp_t quotient_exp;

  assign quotient = stage_quotient[Digits-1];
  assign rem_nonzero = (stage_rem[Digits-1] != '0);

  always_comb begin
    if (quotient[2*Digits-1]) begin
      quotient_sig = {quotient[25:2], quotient[1], quotient[0] | rem_nonzero};
      quotient_exp = exp_t'(254) - stage_exp[Digits-1];
    end else begin
      quotient_sig = {quotient[24:1], quotient[0], rem_nonzero};
      quotient_exp = exp_t'(253) - stage_exp[Digits-1];
    end
  end

  class_t last_class;
  exp_t   last_exp;
  sig_t   last_sig;

  always_ff @(posedge clk_i) begin
    last_class <= stage_class[Digits-1];
    last_exp   <= denorm_exp(quotient_exp);
    last_sig   <= denorm_sig(quotient_exp, quotient_sig);
  end

  // round and pack
  always_ff @(posedge clk_i) begin
    if (last_class.nan) begin
      result_o <= CanonicalNan;
    end else if (last_class.zero) begin
      result_o <= {last_class.sign, 8'hff, 23'd0};
    end else if (last_class.infinite) begin
      result_o <= {last_class.sign, 31'd0};
    end else begin
      result_o <= round_pack(last_class.sign, last_exp, last_sig[SigWidth-2:0]);
    end
  end

  // assertions
  assert property (@(posedge clk_i) disable iff (!rst_ni) valid_i |-> !$isunknown(x_i));
  assert property (@(posedge clk_i) disable iff (!rst_ni) valid_o |-> !$isunknown(result_o));
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   valid_q[Latency-3] && !stage_class[Digits-1].zero && !stage_class[Digits-1].nan
                   |-> stage_rem[Digits-1] < RemWidth'(stage_divisor[Digits-1]));
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   valid_q[Latency-2] && last_exp != '0 |-> last_sig[SigWidth-1]);

endmodule
