module fsn_i2f #(
    parameter int unsigned WIDTH = 32,
    parameter int SCALE = 0
) (
    input  logic             clk_i,
    input  logic             rst_ni,
    input  logic             valid_i,
    input  logic [WIDTH-1:0] value_i,
    output logic             valid_o,
    output logic [     31:0] result_o
);

  import fsn_fp_pkg::*;

  localparam int unsigned Latency = 5;
  localparam int unsigned NormWidth = (WIDTH > SigWidth) ? WIDTH : SigWidth;

  logic [Latency-1:0] valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[Latency-2:0], valid_i};
    end
  end

  assign valid_o = valid_q[Latency-1];

  // magnitude
  logic s1_sign;
  logic [WIDTH-1:0] s1_magnitude;

  always_ff @(posedge clk_i) begin
    s1_sign <= value_i[WIDTH-1];
    s1_magnitude <= value_i[WIDTH-1] ? ~value_i + 1'b1 : value_i;
  end

  // leading zeros
  logic s2_sign;
  logic s2_zero;
  logic [6:0] s2_lz;
  logic [WIDTH-1:0] s2_magnitude;

  always_ff @(posedge clk_i) begin
    s2_sign <= s1_sign;
    s2_zero <= (s1_magnitude == '0);
    s2_lz <= lzc64(64'({s1_magnitude, {(64 - WIDTH) {1'b1}}}));
    s2_magnitude <= s1_magnitude;
  end

  // normalize
  logic [NormWidth-1:0] padded;
  logic [NormWidth-1:0] normalized;
  sig_t norm_sig;

  assign padded = NormWidth'(s2_magnitude) << (NormWidth - WIDTH);
  assign normalized = padded << s2_lz;

  if (NormWidth > SigWidth) begin : g_wide
    assign norm_sig = {normalized[NormWidth-1-:SigWidth-1], normalized[NormWidth-SigWidth:0] != '0};
  end else begin : g_narrow
    assign norm_sig = normalized;
  end

  logic s3_sign;
  logic s3_zero;
  exp_t s3_exp;
  sig_t s3_sig;

  always_ff @(posedge clk_i) begin
    s3_sign <= s2_sign;
    s3_zero <= s2_zero;
    s3_exp  <= exp_t'(127 + SCALE + int'(WIDTH) - 1) - exp_t'(s2_lz);
    s3_sig  <= norm_sig;
  end

  // denormalize
  logic s4_sign;
  logic s4_zero;
  exp_t s4_exp;
  sig_t s4_sig;

  always_ff @(posedge clk_i) begin
    s4_sign <= s3_sign;
    s4_zero <= s3_zero;
    s4_exp  <= denorm_exp(s3_exp);
    s4_sig  <= denorm_sig(s3_exp, s3_sig);
  end

  // round and pack
  always_ff @(posedge clk_i) begin
    if (s4_zero) begin
      result_o <= '0;
    end else begin
      result_o <= round_pack(s4_sign, s4_exp, s4_sig[SigWidth-2:0]);
    end
  end

  // assertions
  if (WIDTH < 2 || WIDTH > 64) begin : g_width_check
    $error("fsn_i2f: WIDTH must be 2 to 64");
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni) valid_i |-> !$isunknown(value_i));
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   valid_q[2] && !s3_zero |-> s3_sig[SigWidth-1]);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   valid_q[3] && !s4_zero && s4_exp != '0 |-> s4_sig[SigWidth-1]);

endmodule
