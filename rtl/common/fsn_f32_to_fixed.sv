module fsn_f32_to_fixed #(
    parameter int unsigned INT_BITS = 16,
    parameter int unsigned FRAC_BITS = 8,
    localparam int unsigned Width = INT_BITS + FRAC_BITS
) (
    input  logic             clk_i,
    input  logic             rst_ni,
    input  logic             valid_i,
    input  logic [     31:0] value_i,
    output logic             valid_o,
    output logic [Width-1:0] fixed_o,
    output logic             range_o,
    output logic             nan_o
);

  localparam int unsigned Latency = 4;
  localparam int unsigned WideWidth = Width + 24;
  localparam int unsigned ShiftWidth = 10;

  typedef logic signed [ShiftWidth-1:0] shift_t;

  logic [Latency-1:0] valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[Latency-2:0], valid_i};
    end
  end

  assign valid_o = valid_q[Latency-1];

  // unpack, value is significand times 2^position
  logic [7:0] value_exp;

  assign value_exp = (value_i[30:23] == '0) ? 8'd1 : value_i[30:23];

  logic s1_sign;
  logic s1_nan;
  logic s1_inf;
  logic [23:0] s1_sig;
  shift_t s1_position;

  always_ff @(posedge clk_i) begin
    s1_sign <= value_i[31];
    s1_nan <= (value_i[30:23] == 8'hff) && (value_i[22:0] != '0);
    s1_inf <= (value_i[30:0] == 31'h7f80_0000);
    s1_sig <= {value_i[30:23] != '0, value_i[22:0]};
    s1_position <= shift_t'({2'b00, value_exp}) - shift_t'(150 - int'(FRAC_BITS));
  end

  // shift into place with round and sticky bits
  logic [WideWidth-1:0] left_shifted;
  logic [49:0] right_shifted;
  logic [4:0] right_amount;

  assign left_shifted  = WideWidth'(s1_sig) << s1_position[5:0];
  assign right_amount  = (-s1_position > shift_t'(26)) ? 5'd26 : 5'(-s1_position);
  assign right_shifted = {s1_sig, 26'd0} >> right_amount;

  logic s2_sign;
  logic s2_nan;
  logic s2_over;
  logic [WideWidth-1:0] s2_magnitude;
  logic s2_round;
  logic s2_sticky;

  always_ff @(posedge clk_i) begin
    s2_sign <= s1_sign;
    s2_nan  <= s1_nan;
    if (s1_position >= shift_t'(Width)) begin
      s2_over <= s1_inf || (s1_sig != '0);
      s2_magnitude <= '0;
      s2_round <= 1'b0;
      s2_sticky <= 1'b0;
    end else if (s1_position >= 0) begin
      s2_over <= 1'b0;
      s2_magnitude <= left_shifted;
      s2_round <= 1'b0;
      s2_sticky <= 1'b0;
    end else begin
      s2_over <= 1'b0;
      s2_magnitude <= WideWidth'(right_shifted[49:26]);
      s2_round <= right_shifted[25];
      s2_sticky <= right_shifted[24:0] != '0;
    end
  end

  // round
  logic s3_sign;
  logic s3_nan;
  logic s3_over;
  logic [WideWidth-1:0] s3_magnitude;

  always_ff @(posedge clk_i) begin
    s3_sign <= s2_sign;
    s3_nan <= s2_nan;
    s3_over <= s2_over;
    s3_magnitude <= s2_magnitude + WideWidth'(s2_round && (s2_sticky || s2_magnitude[0]));
  end

  // range check and sign
  localparam logic [WideWidth-1:0] MaxPositive = WideWidth'({1'b0, {(Width - 1) {1'b1}}});
  localparam logic [WideWidth-1:0] MaxNegative = WideWidth'({1'b1, {(Width - 1) {1'b0}}});

  logic out_of_range;

  logic [WideWidth-1:0] limit;

  assign limit = s3_sign ? MaxNegative : MaxPositive;
  assign out_of_range = s3_over || (s3_magnitude > limit);

  always_ff @(posedge clk_i) begin
    nan_o   <= s3_nan;
    range_o <= !s3_nan && out_of_range;
    if (s3_nan) begin
      fixed_o <= '0;
    end else if (out_of_range) begin
      fixed_o <= s3_sign ? MaxNegative[Width-1:0] : MaxPositive[Width-1:0];
    end else if (s3_sign) begin
      fixed_o <= ~s3_magnitude[Width-1:0] + 1'b1;
    end else begin
      fixed_o <= s3_magnitude[Width-1:0];
    end
  end

  // assertions
  if (Width < 2 || Width > 64) begin : g_width_check
    $error("fsn_f32_to_fixed: INT_BITS + FRAC_BITS must be 2 to 64");
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni) valid_i |-> !$isunknown(value_i));
  assert property (@(posedge clk_i) disable iff (!rst_ni) valid_o |-> !(nan_o && range_o));
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   valid_q[1] && s2_round |-> s2_magnitude < WideWidth'(25'h100_0000));

endmodule
