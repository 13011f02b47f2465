module fsn_f32_to_f16 (
    input  logic        clk_i,
    input  logic        rst_ni,
    input  logic        valid_i,
    input  logic [31:0] value_i,
    output logic        valid_o,
    output logic [15:0] result_o
);

  localparam int unsigned Latency = 2;
  localparam logic [15:0] CanonicalNan = 16'h7e00;

  typedef logic signed [9:0] exp_t;

  logic [Latency-1:0] valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[Latency-2:0], valid_i};
    end
  end

  assign valid_o = valid_q[Latency-1];

  // rebias and denormalize to 11 significand bits, round and sticky
  exp_t exp16;
  logic [3:0] shift;
  logic [23:0] sig;
  logic [36:0] wide;
  logic [36:0] shifted;

  assign sig   = {value_i[30:23] != '0, value_i[22:0]};
  assign exp16 = exp_t'({2'b00, (value_i[30:23] == '0) ? 8'd1 : value_i[30:23]}) - exp_t'(112);
  always_comb begin
    if (exp16 >= exp_t'(1)) begin
      shift = '0;
    end else if (exp16 < exp_t'(-12)) begin
      shift = 4'd13;
    end else begin
      shift = 4'(exp_t'(1) - exp16);
    end
  end
  assign wide = {sig, 13'd0};
  assign shifted = wide >> shift;

  logic s1_sign;
  logic s1_nan;
  logic s1_inf;
  logic s1_over;
  logic [4:0] s1_exp;
  logic [9:0] s1_frac;
  logic s1_round;
  logic s1_sticky;

  always_ff @(posedge clk_i) begin
    s1_sign <= value_i[31];
    s1_nan <= (value_i[30:23] == 8'hff) && (value_i[22:0] != '0);
    s1_inf <= (value_i[30:23] == 8'hff);
    s1_over <= (exp16 >= exp_t'(31));
    s1_exp <= (exp16 >= exp_t'(1) && shifted[36]) ? exp16[4:0] : 5'd0;
    s1_frac <= shifted[35:26];
    s1_round <= shifted[25];
    s1_sticky <= shifted[24:0] != '0;
  end

  // round and pack
  logic [14:0] magnitude;

  assign magnitude = {s1_exp, s1_frac} + 15'(s1_round && (s1_sticky || s1_frac[0]));

  always_ff @(posedge clk_i) begin
    if (s1_nan) begin
      result_o <= CanonicalNan;
    end else if (s1_inf || s1_over) begin
      result_o <= {s1_sign, 5'h1f, 10'd0};
    end else begin
      result_o <= {s1_sign, magnitude};
    end
  end

  // assertions
  assert property (@(posedge clk_i) disable iff (!rst_ni) valid_i |-> !$isunknown(value_i));
  assert property (@(posedge clk_i) disable iff (!rst_ni) valid_o |-> !$isunknown(result_o));

endmodule
