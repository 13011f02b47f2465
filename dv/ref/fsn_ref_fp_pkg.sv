package fsn_ref_fp_pkg;

  typedef logic [255:0] big_t;
  typedef logic signed [159:0] wide_t;

  localparam logic [31:0] F32_QNAN = 32'h7FC0_0000;
  localparam logic [15:0] F16_QNAN = 16'h7E00;

  typedef enum int {
    FP_ZERO,
    FP_FINITE,
    FP_INF,
    FP_NAN
  } fp_class_e;

  // value = (-1)^sign * sig * 2^exp
  typedef struct {
    fp_class_e cls;
    bit sign;
    longint unsigned sig;
    int exp;
  } fp_val_t;

  function automatic int msb_of(big_t value);
    for (int i = 255; i >= 0; i--) if (value[i]) return i;
    return -1;
  endfunction

  function automatic fp_val_t fp_unpack(logic [31:0] bits, int mbits, int ebits);
    fp_val_t v;
    int bias = (1 << (ebits - 1)) - 1;
    longint unsigned frac = bits & ((64'd1 << mbits) - 1);
    int bexp = int'((bits >> mbits) & ((1 << ebits) - 1));
    v.sign = bits[mbits+ebits];
    v.sig  = 0;
    v.exp  = 0;
    if (bexp == (1 << ebits) - 1) begin
      v.cls = (frac != 0) ? FP_NAN : FP_INF;
    end else if (bexp == 0) begin
      v.cls = (frac == 0) ? FP_ZERO : FP_FINITE;
      v.sig = frac;
      v.exp = 1 - bias - mbits;
    end else begin
      v.cls = FP_FINITE;
      v.sig = frac | (64'd1 << mbits);
      v.exp = bexp - bias - mbits;
    end
    return v;
  endfunction

  function automatic fp_val_t f32_unpack(logic [31:0] bits);
    return fp_unpack(bits, 23, 8);
  endfunction

  function automatic logic [31:0] fp_inf(bit sign, int mbits, int ebits);
    return (32'(sign) << (mbits + ebits)) | (32'((1 << ebits) - 1) << mbits);
  endfunction

  // sticky marks a value a little above sig * 2^e, below the next integer
  function automatic logic [31:0] fp_round(bit sign, big_t sig, int e, bit sticky, int mbits,
                                           int ebits);
    int bias = (1 << (ebits - 1)) - 1;
    int emin_ulp = 1 - bias - mbits;
    int p, u, sh, bexp;
    big_t m, rem, half;
    bit up;
    if (sig == 0) return 32'(sign) << (mbits + ebits);
    p = msb_of(sig);
    u = p + e - mbits;
    if (u < emin_ulp) u = emin_ulp;
    sh = u - e;
    up = 0;
    if (sh <= 0) begin
      m = sig << (-sh);
    end else if (sh > p + 1) begin
      m = 0;
    end else begin
      m = sig >> sh;
      rem = sig & ((big_t'(1) << sh) - 1);
      half = big_t'(1) << (sh - 1);
      up = (rem > half) || (rem == half && (sticky || m[0]));
    end
    m = m + big_t'(up);
    if (m >= (big_t'(1) << (mbits + 1))) begin
      m = m >> 1;
      u = u + 1;
    end
    if (m < (big_t'(1) << mbits)) bexp = 0;
    else bexp = u + mbits + bias;
    if (bexp >= (1 << ebits) - 1) return fp_inf(sign, mbits, ebits);
    return (32'(sign) << (mbits + ebits)) | (32'(bexp) << mbits) |
        32'(m & ((big_t'(1) << mbits) - 1));
  endfunction

  function automatic logic [31:0] f32_round(bit sign, big_t sig, int e, bit sticky);
    return fp_round(sign, sig, e, sticky, 23, 8);
  endfunction

  function automatic logic [31:0] f32_neg(logic [31:0] a);
    return {~a[31], a[30:0]};
  endfunction

  function automatic logic [31:0] f32_abs(logic [31:0] a);
    return {1'b0, a[30:0]};
  endfunction

  function automatic bit f32_is_nan(logic [31:0] a);
    return a[30:23] == 8'hFF && a[22:0] != 0;
  endfunction

  function automatic bit f32_is_finite(logic [31:0] a);
    return a[30:23] != 8'hFF;
  endfunction

  function automatic logic [31:0] f32_add(logic [31:0] a, logic [31:0] b);
    fp_val_t x = f32_unpack(a);
    fp_val_t y = f32_unpack(b);
    fp_val_t larger, smaller;
    big_t sa, sb;
    int e;
    if (x.cls == FP_NAN || y.cls == FP_NAN) return F32_QNAN;
    if (x.cls == FP_INF && y.cls == FP_INF) return (x.sign == y.sign) ? a : F32_QNAN;
    if (x.cls == FP_INF) return a;
    if (y.cls == FP_INF) return b;
    if (x.cls == FP_ZERO && y.cls == FP_ZERO) return {x.sign & y.sign, 31'd0};
    if (x.cls == FP_ZERO) return b;
    if (y.cls == FP_ZERO) return a;
    if (x.exp >= y.exp) begin
      larger  = x;
      smaller = y;
    end else begin
      larger  = y;
      smaller = x;
    end
    if (larger.exp - smaller.exp > 100) begin
      sa = big_t'(larger.sig) << 3;
      if (larger.sign == smaller.sign) return f32_round(larger.sign, sa, larger.exp - 3, 1);
      return f32_round(larger.sign, sa - 1, larger.exp - 3, 1);
    end
    e  = smaller.exp;
    sa = big_t'(larger.sig) << (larger.exp - e);
    sb = big_t'(smaller.sig);
    if (larger.sign == smaller.sign) return f32_round(larger.sign, sa + sb, e, 0);
    if (sa > sb) return f32_round(larger.sign, sa - sb, e, 0);
    if (sb > sa) return f32_round(smaller.sign, sb - sa, e, 0);
    return 32'd0;
  endfunction

  function automatic logic [31:0] f32_sub(logic [31:0] a, logic [31:0] b);
    if (f32_is_nan(b)) return F32_QNAN;
    return f32_add(a, f32_neg(b));
  endfunction

  function automatic logic [31:0] f32_mul(logic [31:0] a, logic [31:0] b);
    fp_val_t x = f32_unpack(a);
    fp_val_t y = f32_unpack(b);
    bit sign = x.sign ^ y.sign;
    if (x.cls == FP_NAN || y.cls == FP_NAN) return F32_QNAN;
    if ((x.cls == FP_INF && y.cls == FP_ZERO) || (x.cls == FP_ZERO && y.cls == FP_INF))
      return F32_QNAN;
    if (x.cls == FP_INF || y.cls == FP_INF) return fp_inf(sign, 23, 8);
    if (x.cls == FP_ZERO || y.cls == FP_ZERO) return {sign, 31'd0};
    return f32_round(sign, big_t'(x.sig) * big_t'(y.sig), x.exp + y.exp, 0);
  endfunction

  // correctly rounded 1/a
  function automatic logic [31:0] f32_recip(logic [31:0] a);
    fp_val_t x = f32_unpack(a);
    big_t num, q, r;
    if (x.cls == FP_NAN) return F32_QNAN;
    if (x.cls == FP_INF) return {x.sign, 31'd0};
    if (x.cls == FP_ZERO) return fp_inf(x.sign, 23, 8);
    num = big_t'(1) << 100;
    q   = num / big_t'(x.sig);
    r   = num % big_t'(x.sig);
    return f32_round(x.sign, q, -100 - x.exp, r != 0);
  endfunction

  // exact value comparisons, +0 equal to -0, false with a NaN
  function automatic real f32_to_real(logic [31:0] a);
    fp_val_t x = f32_unpack(a);
    real v;
    if (x.cls == FP_ZERO) return 0.0;
    if (x.cls == FP_INF) return x.sign ? -1.0e308 * 10.0 : 1.0e308 * 10.0;
    v = real'(x.sig) * (2.0 ** x.exp);
    return x.sign ? -v : v;
  endfunction

  function automatic bit f32_lt(logic [31:0] a, logic [31:0] b);
    if (f32_is_nan(a) || f32_is_nan(b)) return 0;
    return f32_to_real(a) < f32_to_real(b);
  endfunction

  function automatic logic [31:0] f16_to_f32(logic [15:0] h);
    fp_val_t x = fp_unpack(32'(h), 10, 5);
    if (x.cls == FP_NAN) return F32_QNAN;
    if (x.cls == FP_INF) return fp_inf(x.sign, 23, 8);
    if (x.cls == FP_ZERO) return {x.sign, 31'd0};
    return f32_round(x.sign, big_t'(x.sig), x.exp, 0);
  endfunction

  function automatic logic [15:0] f32_to_f16(logic [31:0] a);
    fp_val_t x = f32_unpack(a);
    if (x.cls == FP_NAN) return F16_QNAN;
    if (x.cls == FP_INF) return 16'(fp_inf(x.sign, 10, 5));
    if (x.cls == FP_ZERO) return {x.sign, 15'd0};
    return 16'(fp_round(x.sign, big_t'(x.sig), x.exp, 0, 10, 5));
  endfunction

  // exact rational num * 2^e to binary32
  function automatic logic [31:0] f32_from_scaled(wide_t num, int e);
    if (num < 0) return f32_round(1, big_t'(-num), e, 0);
    return f32_round(0, big_t'(num), e, 0);
  endfunction

  // floor division on signed values
  function automatic wide_t floor_div(wide_t a, wide_t b);
    wide_t q = a / b;
    wide_t r = a % b;
    if (r != 0 && ((r < 0) != (b < 0))) q = q - 1;
    return q;
  endfunction

  // round(x) = floor(x + 1/2) of a / b, b not zero
  function automatic wide_t round_half_up(wide_t a, wide_t b);
    if (b < 0) begin
      a = -a;
      b = -b;
    end
    return floor_div(2 * a + b, 2 * b);
  endfunction

  // snap to 16.8: round(a * 2^scale) with ties to even, saturated to fix_t, NaN is 0
  function automatic longint f32_to_fix_rne(logic [31:0] a, int scale, int width);
    fp_val_t x = f32_unpack(a);
    longint  max_value = (longint'(1) << (width - 1)) - 1;
    longint  min_value = -(longint'(1) << (width - 1));
    big_t m, rem, half;
    int e;
    longint r;
    if (x.cls == FP_NAN || x.cls == FP_ZERO) return 0;
    if (x.cls == FP_INF) return x.sign ? min_value : max_value;
    e = x.exp + scale;
    if (e >= 0) begin
      if (e > 60) return x.sign ? min_value : max_value;
      m = big_t'(x.sig) << e;
    end else if (-e > 64) begin
      m = 0;
    end else begin
      m = big_t'(x.sig) >> (-e);
      rem = big_t'(x.sig) & ((big_t'(1) << (-e)) - 1);
      half = big_t'(1) << (-e - 1);
      if (rem > half || (rem == half && m[0])) m = m + 1;
    end
    if (m > big_t'(max_value) + 1) m = big_t'(max_value) + 1;
    r = x.sign ? -longint'(m) : longint'(m);
    if (r > max_value) r = max_value;
    if (r < min_value) r = min_value;
    return r;
  endfunction

  // round(2^scale * clamp(a, 0, 1)) with ties up, NaN and -0.0 are 0
  function automatic longint unsigned f32_to_unorm_scaled(logic [31:0] a, int scale);
    fp_val_t x = f32_unpack(a);
    if (x.cls == FP_NAN || x.cls == FP_ZERO || x.sign) return 0;
    if (x.cls == FP_INF || f32_lt(32'h3F80_0000, a)) return longint'(1) << scale;
    return longint'(round_half_up(
        wide_t'(x.sig) <<< (x.exp + scale >= 0 ? x.exp + scale : 0),
        x.exp + scale >= 0 ? 1 : wide_t'(1) <<< (-x.exp - scale)
    ));
  endfunction

  // round(clamp(h, 0, 1) * m) of a binary16 value
  function automatic int unsigned f16_to_unorm(logic [15:0] h, int unsigned maximum);
    fp_val_t x = fp_unpack(32'(h), 10, 5);
    if (x.cls == FP_NAN || x.cls == FP_ZERO || x.sign) return 0;
    if (x.cls == FP_INF || h[14:0] >= 15'h3C00) return maximum;
    return int'(round_half_up(wide_t'(x.sig) * maximum, wide_t'(1) <<< (-x.exp)));
  endfunction

  // round(clamp(a, 0, 1) * m) of a binary32 value
  function automatic int unsigned f32_to_unorm(logic [31:0] a, int unsigned maximum);
    fp_val_t x = f32_unpack(a);
    if (x.cls == FP_NAN || x.cls == FP_ZERO || x.sign) return 0;
    if (x.cls == FP_INF || !f32_lt(a, 32'h3F80_0000)) return maximum;
    if (-x.exp > 150) return 0;
    return int'(round_half_up(wide_t'(x.sig) * maximum, wide_t'(1) <<< (-x.exp)));
  endfunction

endpackage
