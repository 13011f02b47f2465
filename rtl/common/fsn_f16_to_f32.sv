module fsn_f16_to_f32 (
    input  logic        clk_i,
    input  logic        rst_ni,
    input  logic        valid_i,
    input  logic [15:0] value_i,
    output logic        valid_o,
    output logic [31:0] result_o
);

  localparam int unsigned Latency = 1;
  localparam logic [31:0] CanonicalNan = 32'h7fc0_0000;

  logic       valid_q;
  logic [4:0] exp_in;
  logic [9:0] frac_in;
  logic [3:0] lz;
  logic [9:0] frac_norm;

  assign exp_in  = value_i[14:10];
  assign frac_in = value_i[9:0];

  // leading zeros of a subnormal fraction
  always_comb begin
    lz = 4'd10;
    for (int i = 0; i < 10; i++) begin
      if (frac_in[i]) begin
        lz = 4'(9 - i);
      end
    end
  end

  assign frac_norm = frac_in << (lz + 4'd1);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= 1'b0;
    end else begin
      valid_q <= valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (exp_in == 5'h1f) begin
      result_o <= (frac_in != '0) ? CanonicalNan : {value_i[15], 8'hff, 23'd0};
    end else if (exp_in != '0) begin
      result_o <= {value_i[15], 8'(exp_in) + 8'd112, frac_in, 13'd0};
    end else if (frac_in != '0) begin
      result_o <= {value_i[15], 8'd112 - 8'(lz), frac_norm, 13'd0};
    end else begin
      result_o <= {value_i[15], 31'd0};
    end
  end

  assign valid_o = valid_q;

  // assertions
  if (Latency != 1) begin : g_latency_check
    $error("fsn_f16_to_f32: output is one register stage");
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni) valid_i |-> !$isunknown(value_i));
  assert property (@(posedge clk_i) disable iff (!rst_ni) valid_o |-> !$isunknown(result_o));

endmodule
