class fsn_ref_blend;

  localparam logic [31:0] ONE = 32'h3F80_0000;

  static function automatic int channel_width(fsn_color_format_e format, int c);
    case (format)
      FMT_RGBA8:   return 8;
      FMT_RGB565:  return c == 3 ? 0 : (c == 1 ? 6 : 5);
      FMT_RGB10A2: return c == 3 ? 2 : 10;
      default:     return 16;
    endcase
  endfunction

  static function automatic int channel_lsb(fsn_color_format_e format, int c);
    case (format)
      FMT_RGBA8:   return 8 * c;
      FMT_RGB565:  return c == 0 ? 0 : (c == 1 ? 5 : 11);
      FMT_RGB10A2: return 10 * c;
      default:     return 16 * c;
    endcase
  endfunction

  static function automatic int unsigned field(logic [63:0] value, fsn_color_format_e format,
                                               int c);
    int width = channel_width(format, c);
    if (width == 0) return 0;
    return int'((value >> channel_lsb(format, c)) & ((64'd1 << width) - 1));
  endfunction

  // floor(num / M + 1/2), or floor(num / M + (2D + 1) / 32) with a dither value
  static function automatic longint divide(longint num, longint maximum, int dither);
    if (dither < 0) return longint'(floor_div(2 * wide_t'(num) + maximum, 2 * wide_t'(maximum)));
    return longint'(floor_div(
        32 * wide_t'(num) + (2 * dither + 1) * maximum, 32 * wide_t'(maximum)
    ));
  endfunction

  // u / M rounded once to binary32
  static function automatic logic [31:0] unorm_to_f32(int unsigned u, int unsigned maximum);
    big_t scaled = (big_t'(u) << 80) / big_t'(maximum);
    bit   sticky = ((big_t'(u) << 80) % big_t'(maximum)) != 0;
    if (u == 0) return 32'h0;
    return f32_round(0, scaled, -80, sticky);
  endfunction

  // binary32 x to an n-bit channel, dithered when dither is not -1
  static function automatic int unsigned f32_to_channel(logic [31:0] x, int unsigned maximum,
                                                        int dither);
    fp_val_t v = f32_unpack(x);
    if (dither < 0) return f32_to_unorm(x, maximum);
    if (v.cls == FP_NAN || v.cls == FP_ZERO || v.sign) return 0;
    if (v.cls == FP_INF || !f32_lt(x, ONE)) return maximum;
    if (-v.exp > 150) return 0;
    return int'(floor_div(
        32 * wide_t'(v.sig) * maximum + (2 * dither + 1) * (wide_t'(1) <<< (-v.exp)),
        32 * (wide_t'(1) <<< (-v.exp))
    ));
  endfunction

  // basic min and max of RGBA16F: canonical NaN, -0.0 below +0.0
  static function automatic logic [31:0] min16(logic [31:0] a, logic [31:0] b, bit maximum);
    bit a_less;
    if (f32_is_nan(a) || f32_is_nan(b)) return F32_QNAN;
    if (a[30:0] == 0 && b[30:0] == 0) a_less = a[31] && !b[31];
    else a_less = f32_lt(a, b);
    if (a == b) return a;
    return (a_less != maximum) ? a : b;
  endfunction

  // the converted source with blending off
  static function automatic logic [63:0] convert(fsn_color_format_e format, logic [15:0] h[4],
                                                 int dither);
    logic [63:0] value = 0;
    for (int c = 0; c < 4; c++) begin
      int width = channel_width(format, c);
      if (width == 0) continue;
      if (format == FMT_RGBA16F) value[16*c+:16] = h[c];
      else
        value |= 64'(f32_to_channel(
            f16_to_f32(h[c]), (1 << width) - 1, format == FMT_RGB565 ? dither : -1
        )) << channel_lsb(
            format, c
        );
    end
    return value;
  endfunction

  // Blended value of one sample before the write mask. dither is the matrix
  // value of the pixel, or -1 when dither is off.
  static function automatic logic [63:0] blend(fsn_color_format_e format, fsn_blend_target_t b,
                                               logic [31:0] constant[4], logic [15:0] h[4],
                                               logic [63:0] stored, int dither);
    if (format != FMT_RGB565) dither = -1;
    if (!b.enable) return convert(format, h, dither);
    if (b.eq_rgb >= BLEND_MULTIPLY) return advanced(format, b.eq_rgb, h, stored, dither);
    if (format == FMT_RGBA16F) return basic_float(b, constant, h, stored);
    return basic_fixed(format, b, constant, h, stored, dither);
  endfunction

  static function automatic longint fixed_factor(fsn_blend_factor_e f, bit alpha, longint maximum,
                                                 longint s, longint d, longint k, longint sa,
                                                 longint da, longint ka);
    case (f)
      FACTOR_ZERO: return 0;
      FACTOR_ONE: return maximum;
      FACTOR_SRC_COLOR: return s;
      FACTOR_ONE_MINUS_SRC_COLOR: return maximum - s;
      FACTOR_DST_COLOR: return d;
      FACTOR_ONE_MINUS_DST_COLOR: return maximum - d;
      FACTOR_SRC_ALPHA: return sa;
      FACTOR_ONE_MINUS_SRC_ALPHA: return maximum - sa;
      FACTOR_DST_ALPHA: return da;
      FACTOR_ONE_MINUS_DST_ALPHA: return maximum - da;
      FACTOR_CONSTANT_COLOR: return k;
      FACTOR_ONE_MINUS_CONSTANT_COLOR: return maximum - k;
      FACTOR_CONSTANT_ALPHA: return ka;
      FACTOR_ONE_MINUS_CONSTANT_ALPHA: return maximum - ka;
      FACTOR_SRC_ALPHA_SATURATE: return alpha ? maximum : (sa < maximum - da ? sa : maximum - da);
      default: return 0;
    endcase
  endfunction

  static function automatic logic [63:0] basic_fixed(
      fsn_color_format_e format, fsn_blend_target_t b, logic [31:0] constant[4], logic [15:0] h[4],
      logic [63:0] stored, int dither);
    logic [63:0] value = 0;
    int alpha_width = channel_width(format, 3);
    for (int c = 0; c < 4; c++) begin
      int width = channel_width(format, c);
      longint maximum = (longint'(1) << width) - 1;
      longint s, d, k, sa, da, ka, fs, fd, result;
      bit alpha = c == 3;
      fsn_blend_eq_e eq = alpha ? b.eq_alpha : b.eq_rgb;
      if (width == 0) continue;
      s  = f16_to_unorm(h[c], maximum);
      sa = f16_to_unorm(h[3], maximum);
      d  = field(stored, format, c);
      k  = f32_to_unorm(constant[c], maximum);
      ka = f32_to_unorm(constant[3], maximum);
      if (alpha_width == 0) da = maximum;
      else
        da = longint'(round_half_up(
            wide_t'(field(stored, format, 3)) * maximum, (wide_t'(1) <<< alpha_width) - 1
        ));
      fs = fixed_factor(alpha ? b.src_alpha : b.src_rgb, alpha, maximum, s, d, k, sa, da, ka);
      fd = fixed_factor(alpha ? b.dst_alpha : b.dst_rgb, alpha, maximum, s, d, k, sa, da, ka);
      case (eq)
        BLEND_ADD:              result = divide(s * fs + d * fd, maximum, dither);
        BLEND_SUBTRACT:         result = divide(s * fs - d * fd, maximum, dither);
        BLEND_REVERSE_SUBTRACT: result = divide(d * fd - s * fs, maximum, dither);
        BLEND_MIN:              result = s < d ? s : d;
        default:                result = s > d ? s : d;
      endcase
      if (result < 0) result = 0;
      if (result > maximum) result = maximum;
      value |= 64'(result) << channel_lsb(format, c);
    end
    return value;
  endfunction

  static function automatic logic [31:0] float_factor(
      fsn_blend_factor_e f, bit alpha, logic [31:0] s, logic [31:0] d, logic [31:0] k,
      logic [31:0] sa, logic [31:0] da, logic [31:0] ka);
    case (f)
      FACTOR_ZERO:                     return 32'h0;
      FACTOR_ONE:                      return ONE;
      FACTOR_SRC_COLOR:                return s;
      FACTOR_ONE_MINUS_SRC_COLOR:      return f32_sub(ONE, s);
      FACTOR_DST_COLOR:                return d;
      FACTOR_ONE_MINUS_DST_COLOR:      return f32_sub(ONE, d);
      FACTOR_SRC_ALPHA:                return sa;
      FACTOR_ONE_MINUS_SRC_ALPHA:      return f32_sub(ONE, sa);
      FACTOR_DST_ALPHA:                return da;
      FACTOR_ONE_MINUS_DST_ALPHA:      return f32_sub(ONE, da);
      FACTOR_CONSTANT_COLOR:           return k;
      FACTOR_ONE_MINUS_CONSTANT_COLOR: return f32_sub(ONE, k);
      FACTOR_CONSTANT_ALPHA:           return ka;
      FACTOR_ONE_MINUS_CONSTANT_ALPHA: return f32_sub(ONE, ka);
      FACTOR_SRC_ALPHA_SATURATE:       return alpha ? ONE : min16(sa, f32_sub(ONE, da), 0);
      default:                         return 32'h0;
    endcase
  endfunction

  static function automatic logic [63:0] basic_float(fsn_blend_target_t b, logic [31:0] constant[4],
                                                     logic [15:0] h[4], logic [63:0] stored);
    logic [63:0] value = 0;
    logic [31:0] sa = f16_to_f32(h[3]);
    logic [31:0] da = f16_to_f32(stored[63:48]);
    for (int c = 0; c < 4; c++) begin
      bit alpha = c == 3;
      fsn_blend_eq_e eq = alpha ? b.eq_alpha : b.eq_rgb;
      logic [31:0] s = f16_to_f32(h[c]), d = f16_to_f32(stored[16*c+:16]);
      logic [31:0] fs, fd, result;
      fs = float_factor(alpha ? b.src_alpha : b.src_rgb, alpha, s, d, constant[c], sa, da,
                        constant[3]);
      fd = float_factor(alpha ? b.dst_alpha : b.dst_rgb, alpha, s, d, constant[c], sa, da,
                        constant[3]);
      case (eq)
        BLEND_ADD:              result = f32_add(f32_mul(s, fs), f32_mul(d, fd));
        BLEND_SUBTRACT:         result = f32_sub(f32_mul(s, fs), f32_mul(d, fd));
        BLEND_REVERSE_SUBTRACT: result = f32_sub(f32_mul(d, fd), f32_mul(s, fs));
        BLEND_MIN:              result = min16(s, d, 0);
        default:                result = min16(s, d, 1);
      endcase
      value[16*c+:16] = f32_to_f16(result);
    end
    return value;
  endfunction

  // advanced equations, binary32 throughout

  // correctly rounded square root of a non-negative finite value
  static function automatic logic [31:0] f32_sqrt(logic [31:0] a);
    fp_val_t x = f32_unpack(a);
    big_t m, root, rest;
    int e;
    if (x.cls == FP_NAN || (x.sign && x.cls != FP_ZERO)) return F32_QNAN;
    if (x.cls == FP_ZERO || x.cls == FP_INF) return a;
    e = x.exp - 100;
    m = big_t'(x.sig) << 100;
    if (e % 2 != 0) begin
      m = m << 1;
      e = e - 1;
    end
    root = 0;
    for (int i = 70; i >= 0; i--) begin
      big_t trial = root | (big_t'(1) << i);
      if (trial * trial <= m) root = trial;
    end
    rest = m - root * root;
    return f32_round(0, root, e / 2, rest != 0);
  endfunction

  static function automatic logic [31:0] clamp01(logic [31:0] x);
    if (f32_is_nan(x) || x[31]) return 32'h0;
    if (f32_lt(ONE, x)) return ONE;
    return x;
  endfunction

  // min and max returning the first operand when equal
  static function automatic logic [31:0] fmin(logic [31:0] a, logic [31:0] b);
    return f32_lt(b, a) ? b : a;
  endfunction

  static function automatic logic [31:0] fmax(logic [31:0] a, logic [31:0] b);
    return f32_lt(a, b) ? b : a;
  endfunction

  static function automatic bit le(logic [31:0] a, logic [31:0] b);
    return !f32_is_nan(a) && !f32_is_nan(b) && !f32_lt(b, a);
  endfunction

  static function automatic logic [31:0] channel_function(fsn_blend_eq_e eq, logic [31:0] cs,
                                                          logic [31:0] cd);
    logic [31:0] two = 32'h4000_0000, half = 32'h3F00_0000, quarter = 32'h3E80_0000;
    case (eq)
      BLEND_MULTIPLY: return f32_mul(cs, cd);
      BLEND_SCREEN: return f32_sub(f32_add(cs, cd), f32_mul(cs, cd));
      BLEND_OVERLAY:
      return le(
          cd, half
      ) ? f32_mul(
          f32_mul(two, cs), cd
      ) : f32_sub(
          ONE, f32_mul(f32_mul(two, f32_sub(ONE, cs)), f32_sub(ONE, cd))
      );
      BLEND_DARKEN: return fmin(cs, cd);
      BLEND_LIGHTEN: return fmax(cs, cd);
      BLEND_COLORDODGE:
      return le(
          cd, 32'h0
      ) ? 32'h0 : !f32_lt(
          cs, ONE
      ) ? ONE : fmin(
          ONE, f32_mul(cd, f32_recip(f32_sub(ONE, cs)))
      );
      BLEND_COLORBURN:
      return !f32_lt(
          cd, ONE
      ) ? ONE : le(
          cs, 32'h0
      ) ? 32'h0 : f32_sub(
          ONE, fmin(ONE, f32_mul(f32_sub(ONE, cd), f32_recip(cs)))
      );
      BLEND_HARDLIGHT:
      return le(
          cs, half
      ) ? f32_mul(
          f32_mul(two, cs), cd
      ) : f32_sub(
          ONE, f32_mul(f32_mul(two, f32_sub(ONE, cs)), f32_sub(ONE, cd))
      );
      BLEND_SOFTLIGHT: begin
        if (le(cs, half))
          return f32_sub(
              cd, f32_mul(f32_mul(f32_sub(ONE, f32_mul(two, cs)), cd), f32_sub(ONE, cd))
          );
        if (le(cd, quarter))
          return f32_add(
              cd,
              f32_mul(
                  f32_mul(
                      f32_sub(f32_mul(two, cs), ONE), cd
                  ),
                  f32_add(
                      f32_mul(
                          f32_sub(f32_mul(32'h4180_0000, cd), 32'h4140_0000), cd
                      ),
                      32'h4040_0000))
          );
        return f32_add(cd, f32_mul(f32_sub(f32_mul(two, cs), ONE), f32_sub(f32_sqrt(cd), cd)));
      end
      BLEND_DIFFERENCE: return f32_abs(f32_sub(cd, cs));
      default: return f32_sub(f32_add(cs, cd), f32_mul(f32_mul(two, cs), cd));
    endcase
  endfunction

  static function automatic logic [31:0] lum(logic [31:0] c[3]);
    return f32_add(
        f32_add(
            f32_mul(32'h3E99_999A, c[0]), f32_mul(32'h3F17_0A3D, c[1])
        ),
        f32_mul(
            32'h3DE1_47AE, c[2])
    );
  endfunction

  static function automatic logic [31:0] lowest(logic [31:0] c[3]);
    return fmin(fmin(c[0], c[1]), c[2]);
  endfunction

  static function automatic logic [31:0] highest(logic [31:0] c[3]);
    return fmax(fmax(c[0], c[1]), c[2]);
  endfunction

  static function automatic void clipcolor(ref logic [31:0] c[3]);
    logic [31:0] l = lum(c), lo = lowest(c), hi = highest(c);
    if (f32_lt(lo, 32'h0))
      for (int i = 0; i < 3; i++)
      c[i] = f32_add(l, f32_mul(f32_mul(f32_sub(c[i], l), l), f32_recip(f32_sub(l, lo))));
    if (f32_lt(ONE, hi))
      for (int i = 0; i < 3; i++)
      c[i] = f32_add(
          l, f32_mul(f32_mul(f32_sub(c[i], l), f32_sub(ONE, l)), f32_recip(f32_sub(hi, l))));
  endfunction

  static function automatic void setlum(ref logic [31:0] c[3], input logic [31:0] cl[3]);
    logic [31:0] delta = f32_sub(lum(cl), lum(c));
    for (int i = 0; i < 3; i++) c[i] = f32_add(c[i], delta);
    clipcolor(c);
  endfunction

  static function automatic void setlumsat(ref logic [31:0] c[3], input logic [31:0] cs[3],
                                           input logic [31:0] cl[3]);
    logic [31:0] lo = lowest(c);
    logic [31:0] s = f32_sub(highest(c), lo);
    logic [31:0] target = f32_sub(highest(cs), lowest(cs));
    for (int i = 0; i < 3; i++)
    c[i] = f32_lt(32'h0, s) ? f32_mul(f32_mul(f32_sub(c[i], lo), target), f32_recip(s)) : 32'h0;
    setlum(c, cl);
  endfunction

  // Binary32 result of an advanced equation, from binary32 operands that are
  // clamped here. The color back end stores it with the target's conversion.
  static function automatic logic [3:0][31:0] advanced_f32(
      fsn_blend_eq_e eq, logic [31:0] source[4], logic [31:0] destination[4]);
    logic [31:0] src[4], dst[4], cs[3], cd[3], f[3];
    logic [31:0] p0, p1, p2;
    logic [3:0][31:0] result;
    for (int c = 0; c < 4; c++) begin
      src[c] = clamp01(source[c]);
      dst[c] = clamp01(destination[c]);
    end
    for (int c = 0; c < 3; c++) begin
      cs[c] = f32_lt(32'h0, src[3]) ? f32_mul(src[c], f32_recip(src[3])) : 32'h0;
      cd[c] = f32_lt(32'h0, dst[3]) ? f32_mul(dst[c], f32_recip(dst[3])) : 32'h0;
    end
    p0 = f32_mul(src[3], dst[3]);
    p1 = f32_mul(src[3], f32_sub(ONE, dst[3]));
    p2 = f32_mul(dst[3], f32_sub(ONE, src[3]));
    case (eq)
      BLEND_HSL_HUE: begin
        f = cs;
        setlumsat(f, cd, cd);
      end
      BLEND_HSL_SATURATION: begin
        f = cd;
        setlumsat(f, cs, cd);
      end
      BLEND_HSL_COLOR: begin
        f = cs;
        setlum(f, cd);
      end
      BLEND_HSL_LUMINOSITY: begin
        f = cd;
        setlum(f, cs);
      end
      default: for (int c = 0; c < 3; c++) f[c] = channel_function(eq, cs[c], cd[c]);
    endcase
    for (int c = 0; c < 3; c++)
    result[c] = f32_add(f32_add(f32_mul(f[c], p0), f32_mul(cs[c], p1)), f32_mul(cd[c], p2));
    result[3] = f32_add(f32_add(p0, p1), p2);
    return result;
  endfunction

  static function automatic logic [63:0] advanced(fsn_color_format_e format, fsn_blend_eq_e eq,
                                                  logic [15:0] h[4], logic [63:0] stored,
                                                  int dither);
    logic [31:0] src[4], dst[4];
    logic [3:0][31:0] result;
    logic [63:0] value = 0;
    for (int c = 0; c < 4; c++) begin
      int width = channel_width(format, c);
      src[c] = f16_to_f32(h[c]);
      if (format == FMT_RGBA16F) dst[c] = f16_to_f32(stored[16*c+:16]);
      else if (width == 0) dst[c] = ONE;
      else dst[c] = unorm_to_f32(field(stored, format, c), (1 << width) - 1);
    end
    result = advanced_f32(eq, src, dst);
    for (int c = 0; c < 4; c++) begin
      int width = channel_width(format, c);
      if (width == 0) continue;
      if (format == FMT_RGBA16F) value[16*c+:16] = f32_to_f16(result[c]);
      else
        value |= 64'(f32_to_channel(result[c], (1 << width) - 1, dither)) << channel_lsb(format, c);
    end
    return value;
  endfunction

endclass
