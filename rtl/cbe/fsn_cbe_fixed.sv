module fsn_cbe_fixed
  import fsn_pkg::*;
#(
    localparam int unsigned WordWidth = 512
) (
    input logic clk_i,
    input logic rst_ni,

    input logic valid_i,
    input logic upper_i,
    input fsn_color_format_e format_i,
    input fsn_blend_target_t blend_i,
    input f32_t [3:0] constant_i,
    input logic dither_i,
    input logic [1:0] phase_i,
    input f16_t [3:0][3:0] color_i,
    input coverage_t mask_i,

    input logic [WordWidth-1:0] dest_i,

    output logic valid_o,
    output logic [WordWidth-1:0] word_o
);

  localparam int unsigned ChannelWidth = 10;
  localparam int unsigned ProductWidth = 2 * ChannelWidth;
  localparam int unsigned SumWidth = ProductWidth + 3;

  typedef logic [ChannelWidth-1:0] channel_t;

  typedef struct packed {
    logic upper;
    fsn_color_format_e format;
    fsn_blend_target_t blend;
    logic [3:0][4:0] threshold;
    coverage_t mask;
  } control_t;

  // stage 1, converted operands
  logic [4:0] valid_q;
  control_t [3:0] control_q;
  channel_t [3:0][3:0] source_q;
  channel_t [3:0][3:0] source_alpha_q;
  channel_t [3:0] constant_q;
  channel_t [3:0] constant_alpha_q;
  f16_t [3:0][3:0][1:0] raw_q;

  // stage 2, products
  logic [QUAD_SAMPLES-1:0][3:0][ProductWidth-1:0] source_product_q;
  logic [QUAD_SAMPLES-1:0][3:0][ProductWidth-1:0] dest_product_q;
  channel_t [QUAD_SAMPLES-1:0][3:0] chosen_q;
  channel_t [3:0][3:0] direct_q;
  logic [WordWidth-1:0] old_q;

  // stage 3, biased sums
  logic [QUAD_SAMPLES-1:0][3:0][SumWidth-1:0] sum_q;
  logic [QUAD_SAMPLES-1:0][3:0] negative_q;
  channel_t [QUAD_SAMPLES-1:0][3:0] chosen2_q;
  channel_t [3:0][3:0] direct2_q;
  logic [WordWidth-1:0] old2_q;

  // stage 4, quotient estimates
  logic [QUAD_SAMPLES-1:0][3:0][SumWidth-1:0] sum3_q;
  logic [QUAD_SAMPLES-1:0][3:0][SumWidth-1:0] estimate_q;
  logic [QUAD_SAMPLES-1:0][3:0] negative3_q;
  channel_t [QUAD_SAMPLES-1:0][3:0] chosen3_q;
  channel_t [3:0][3:0] direct3_q;
  logic [WordWidth-1:0] old3_q;

  // stage 5, merged word
  logic [WordWidth-1:0] word_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[3:0], valid_i};
    end
  end

  assign valid_o = valid_q[4];
  assign word_o  = word_q;

  // operand conversion
  always_ff @(posedge clk_i) begin
    control_q[0].upper  <= upper_i;
    control_q[0].format <= format_i;
    for (int p = 0; p < 4; p++) raw_q[0][p] <= upper_i ? color_i[p][3:2] : color_i[p][1:0];
    control_q[0].blend <= blend_i;
    control_q[0].mask  <= mask_i;
    for (int p = 0; p < 4; p++) begin
      control_q[0].threshold[p] <= (dither_i && format_i == FMT_RGB565) ?
          fsn_dither_threshold({phase_i[0], 1'(p % 2)}, {phase_i[1], 1'(p / 2)}) : 5'd16;
    end
    for (int c = 0; c < 4; c++) begin
      automatic int unsigned bits = fsn_channel_bits(format_i, c);
      constant_q[c] <= channel_t'(fsn_unorm_f32(constant_i[c], bits, 5'd16));
      constant_alpha_q[c] <= channel_t'(fsn_unorm_f32(constant_i[3], bits, 5'd16));
      for (int p = 0; p < 4; p++) begin
        automatic logic [4:0] threshold = 5'd16;
        // with blending off this is the final rounding, so it takes the dither
        if (!blend_i.enable && dither_i && format_i == FMT_RGB565) begin
          threshold = fsn_dither_threshold({phase_i[0], 1'(p % 2)}, {phase_i[1], 1'(p / 2)});
        end
        source_q[p][c] <= unorm16(color_i[p][c], bits, threshold);
        source_alpha_q[p][c] <= unorm16(color_i[p][3], bits, 5'd16);
      end
    end
  end

  // factors and products
  always_ff @(posedge clk_i) begin
    control_q[1] <= control_q[0];
    raw_q[1] <= raw_q[0];
    old_q <= dest_i;
    direct_q <= source_q;
    for (int s = 0; s < QUAD_SAMPLES; s++) begin
      automatic logic [31:0] stored = dest_i[32*s+:32];
      for (int c = 0; c < 4; c++) begin
        automatic int unsigned bits = fsn_channel_bits(control_q[0].format, c);
        automatic channel_t top = channel_t'((1 << bits) - 1);
        automatic logic alpha = (c == 3);
        automatic channel_t source = source_q[s/4][c];
        automatic channel_t source_alpha = source_alpha_q[s/4][c];
        automatic channel_t dest = field(stored, control_q[0].format, c);
        automatic channel_t dest_alpha = dest_alpha_at(stored[31:24], control_q[0].format, c);
        automatic fsn_blend_eq_e equation;
        automatic fsn_blend_factor_e source_factor;
        automatic fsn_blend_factor_e dest_factor;
        automatic channel_t fs;
        automatic channel_t fd;
        equation = alpha ? control_q[0].blend.eq_alpha : control_q[0].blend.eq_rgb;
        source_factor = alpha ? control_q[0].blend.src_alpha : control_q[0].blend.src_rgb;
        dest_factor = alpha ? control_q[0].blend.dst_alpha : control_q[0].blend.dst_rgb;
        fs = factor(
          source_factor,
          alpha,
          top,
          source,
          dest,
          constant_q[c],
          source_alpha,
          dest_alpha,
          constant_alpha_q[c]
        );
        fd = factor(
          dest_factor,
          alpha,
          top,
          source,
          dest,
          constant_q[c],
          source_alpha,
          dest_alpha,
          constant_alpha_q[c]
        );
        source_product_q[s][c] <= source * fs;
        dest_product_q[s][c]   <= dest * fd;
        if (equation == BLEND_MIN) chosen_q[s][c] <= (source < dest) ? source : dest;
        else chosen_q[s][c] <= (source > dest) ? source : dest;
      end
    end
  end

  // sums with the rounding bias
  always_ff @(posedge clk_i) begin
    control_q[2] <= control_q[1];
    raw_q[2] <= raw_q[1];
    old2_q <= old_q;
    direct2_q <= direct_q;
    chosen2_q <= chosen_q;
    for (int s = 0; s < QUAD_SAMPLES; s++) begin
      for (int c = 0; c < 4; c++) begin
        automatic logic alpha = (c == 3);
        automatic int unsigned bits = fsn_channel_bits(control_q[1].format, c);
        automatic logic [SumWidth-1:0] top = SumWidth'((1 << bits) - 1);
        automatic logic [SumWidth-1:0] bias;
        automatic logic [SumWidth-1:0] source_part = SumWidth'(source_product_q[s][c]);
        automatic logic [SumWidth-1:0] dest_part = SumWidth'(dest_product_q[s][c]);
        automatic logic [SumWidth-1:0] total;
        automatic fsn_blend_eq_e equation;
        equation = alpha ? control_q[1].blend.eq_alpha : control_q[1].blend.eq_rgb;
        bias = (SumWidth'(control_q[1].threshold[s/4]) * top) >> 5;
        unique case (equation)
          BLEND_SUBTRACT: total = source_part - dest_part;
          BLEND_REVERSE_SUBTRACT: total = dest_part - source_part;
          default: total = source_part + dest_part;
        endcase
        negative_q[s][c] <= total[SumWidth-1];
        sum_q[s][c] <= total + bias;
      end
    end
  end

  // division by the channel maximum, first the estimate
  always_ff @(posedge clk_i) begin
    control_q[3] <= control_q[2];
    raw_q[3] <= raw_q[2];
    old3_q <= old2_q;
    direct3_q <= direct2_q;
    chosen3_q <= chosen2_q;
    negative3_q <= negative_q;
    sum3_q <= sum_q;
    for (int s = 0; s < QUAD_SAMPLES; s++) begin
      for (int c = 0; c < 4; c++) begin
        estimate_q[s][c] <= estimate(sum_q[s][c], fsn_channel_bits(control_q[2].format, c));
      end
    end
  end

  // then its correction, clamp and merge
  always_ff @(posedge clk_i) begin
    for (int s = 0; s < QUAD_SAMPLES; s++) begin
      automatic logic [31:0] packed_sample = '0;
      automatic logic [31:0] keep;
      for (int c = 0; c < 4; c++) begin
        automatic logic alpha = (c == 3);
        automatic int unsigned bits = fsn_channel_bits(control_q[3].format, c);
        automatic channel_t top = channel_t'((1 << bits) - 1);
        automatic logic [SumWidth-1:0] quotient = correct(sum3_q[s][c], estimate_q[s][c], bits);
        automatic channel_t result;
        automatic fsn_blend_eq_e equation;
        equation = alpha ? control_q[3].blend.eq_alpha : control_q[3].blend.eq_rgb;
        if (!control_q[3].blend.enable) result = direct3_q[s/4][c];
        else if (equation == BLEND_MIN || equation == BLEND_MAX) result = chosen3_q[s][c];
        else if (negative3_q[s][c]) result = '0;
        else if (quotient > SumWidth'(top)) result = top;
        else result = channel_t'(quotient);
        packed_sample |= place(result, control_q[3].format, c);
      end
      // RGBA16F reaches this unit only as an unblended write of one half
      if (control_q[3].format == FMT_RGBA16F) packed_sample = raw_q[3][s/4];
      keep = {32{control_q[3].mask[s]}} &
          fsn_write_bits(control_q[3].format, control_q[3].blend.write_mask);
      word_q[32*s+:32] <= (packed_sample & keep) | (old3_q[32*s+:32] & ~keep);
    end
  end

  function automatic channel_t field(logic [31:0] stored, fsn_color_format_e format,
                                     int unsigned c);
    int unsigned bits = fsn_channel_bits(format, c);
    return channel_t'((stored >> fsn_channel_lsb(format, c)) & ((32'd1 << bits) - 1));
  endfunction

  function automatic logic [31:0] place(channel_t value, fsn_color_format_e format, int unsigned c);
    int unsigned bits = fsn_channel_bits(format, c);
    return (32'(value) & ((32'd1 << bits) - 1)) << fsn_channel_lsb(format, c);
  endfunction

  // stored alpha at the width of channel c, exact for every format
  function automatic channel_t dest_alpha_at(logic [7:0] stored, fsn_color_format_e format,
                                             int unsigned c);
    unique case (format)
      FMT_RGB565: return channel_t'((1 << fsn_channel_bits(format, c)) - 1);
      FMT_RGB10A2: return (c == 3) ? channel_t'(stored[7:6]) : channel_t'(10'd341 * stored[7:6]);
      default: return channel_t'(stored);
    endcase
  endfunction

  function automatic channel_t factor(
      fsn_blend_factor_e kind, logic alpha, channel_t top, channel_t source, channel_t dest,
      channel_t constant, channel_t source_alpha, channel_t dest_alpha, channel_t constant_alpha);
    unique case (kind)
      FACTOR_ZERO: return '0;
      FACTOR_ONE: return top;
      FACTOR_SRC_COLOR: return source;
      FACTOR_ONE_MINUS_SRC_COLOR: return top - source;
      FACTOR_DST_COLOR: return dest;
      FACTOR_ONE_MINUS_DST_COLOR: return top - dest;
      FACTOR_SRC_ALPHA: return source_alpha;
      FACTOR_ONE_MINUS_SRC_ALPHA: return top - source_alpha;
      FACTOR_DST_ALPHA: return dest_alpha;
      FACTOR_ONE_MINUS_DST_ALPHA: return top - dest_alpha;
      FACTOR_CONSTANT_COLOR: return constant;
      FACTOR_ONE_MINUS_CONSTANT_COLOR: return top - constant;
      FACTOR_CONSTANT_ALPHA: return constant_alpha;
      FACTOR_ONE_MINUS_CONSTANT_ALPHA: return top - constant_alpha;
      FACTOR_SRC_ALPHA_SATURATE: begin
        if (alpha) return top;
        return (source_alpha < top - dest_alpha) ? source_alpha : top - dest_alpha;
      end
      default: return '0;
    endcase
  endfunction

  // floor(y / (2^bits - 1)) from a truncated series, low by at most one
  function automatic logic [SumWidth-1:0] estimate(logic [SumWidth-1:0] y, int unsigned bits);
    logic [SumWidth:0] series;
    series = (SumWidth + 1)'(y) + (SumWidth + 1)'(y >> bits) + (SumWidth + 1)'(y >> (2 * bits));
    return SumWidth'(series >> bits);
  endfunction

  function automatic logic [SumWidth-1:0] correct(logic [SumWidth-1:0] y,
                                                  logic [SumWidth-1:0] quotient, int unsigned bits);
    logic [SumWidth+ChannelWidth:0] remainder;
    logic [SumWidth-1:0] top;
    top = SumWidth'((1 << bits) - 1);
    // The channel maximum is 2^bits - 1, so its product is taken as a shift and a subtract,
    // to avoid a multiplier whose width follows the format.
    remainder = (SumWidth + ChannelWidth + 1)'(y) + (SumWidth + ChannelWidth + 1)'(quotient) -
        ((SumWidth + ChannelWidth + 1)'(quotient) << bits);
    return (remainder >= (SumWidth + ChannelWidth + 1)'(top)) ? quotient + 1'b1 : quotient;
  endfunction

  // binary16 to an n-bit unorm, floor(clamp(x, 0, 1) * M + threshold / 32)
  function automatic channel_t unorm16(f16_t value, int unsigned bits, logic [4:0] threshold);
    logic [4:0] exponent;
    logic [10:0] significand;
    logic [20:0] scaled;
    logic [51:0] shifted;
    channel_t top;
    int unsigned shift;
    top = channel_t'((1 << bits) - 1);
    exponent = value[14:10];
    significand = (exponent == 0) ? {1'b0, value[9:0]} : {1'b1, value[9:0]};
    if (bits == 0) return '0;
    if (value[15] || (exponent == 5'h1f && value[9:0] != 0)) return '0;
    if (exponent >= 5'd15) return top;
    scaled  = 21'(significand) * 21'(top);
    shift   = 25 - ((exponent == 0) ? 1 : int'(exponent));
    shifted = (52'(scaled) << 5) + (52'(threshold) << shift);
    return channel_t'(shifted >> (shift + 5));
  endfunction

endmodule
