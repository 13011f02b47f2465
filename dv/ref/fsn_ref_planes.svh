// The plane rule is expected to change, so nothing outside this class builds
// or evaluates a plane.
class fsn_ref_planes;

  // scaled_rule selects the revised plane arithmetic: exact scaled planes V for
  // the interpolants, and a per-triangle integer reciprocal of the area for depth
  static bit scaled_rule;

  longint x0, y0;
  longint dx1, dy1, dx2, dy2;
  longint area;

  wide_t z_f0, z_cx, z_cy;
  wide_t q_f0, q_cx, q_cy;
  wide_t b_f0[2], b_cx[2], b_cy[2];

  function new(longint xs[3], longint ys[3]);
    x0   = xs[0];
    y0   = ys[0];
    dx1  = xs[1] - xs[0];
    dy1  = ys[1] - ys[0];
    dx2  = xs[2] - xs[0];
    dy2  = ys[2] - ys[0];
    area = dx1 * dy2 - dx2 * dy1;
  endfunction

  // Nx, Ny and the rounded coefficients, flat when the gradient is too steep
  local function automatic void coefficients(wide_t f[3], output wide_t cx, output wide_t cy,
                                             output bit flat);
    wide_t df1 = f[1] - f[0];
    wide_t df2 = f[2] - f[0];
    wide_t nx = df1 * dy2 - df2 * dy1;
    wide_t ny = df2 * dx1 - df1 * dx2;
    wide_t abs_s = area < 0 ? -wide_t'(area) : wide_t'(area);
    wide_t limit = abs_s <<< 48;
    flat = ((nx < 0 ? -nx : nx) >= limit) || ((ny < 0 ? -ny : ny) >= limit);
    cx   = flat ? 0 : round_half_up(nx <<< 16, area);
    cy   = flat ? 0 : round_half_up(ny <<< 16, area);
  endfunction

  local function automatic wide_t evaluate(wide_t f0, wide_t cx, wide_t cy, longint x, longint y);
    return (f0 <<< 16) + cx * (x - x0) + cy * (y - y0);
  endfunction

  // depth coefficients through U = floor(2^86 / Sn)
  local function automatic void scaled_depth_coefficients(wide_t f[3], output wide_t cx,
                                                          output wide_t cy);
    wide_t df1 = f[1] - f[0];
    wide_t df2 = f[2] - f[0];
    wide_t nx = df1 * dy2 - df2 * dy1;
    wide_t ny = df2 * dx1 - df1 * dx2;
    wide_t abs_s = area < 0 ? -wide_t'(area) : wide_t'(area);
    wide_t sigma = area < 0 ? -1 : 1;
    wide_t limit = abs_s <<< 48;
    int bits = msb_of(big_t'(abs_s)) + 1;
    wide_t normalized = abs_s <<< (47 - bits);
    wide_t reciprocal = (wide_t'(1) <<< 86) / normalized;
    if (((nx < 0 ? -nx : nx) >= limit) || ((ny < 0 ? -ny : ny) >= limit)) begin
      cx = 0;
      cy = 0;
      return;
    end
    cx = round_half_up(sigma * nx * reciprocal, wide_t'(1) <<< (23 + bits));
    cy = round_half_up(sigma * ny * reciprocal, wide_t'(1) <<< (23 + bits));
  endfunction

  // |S| times the interpolated value, exact
  local function automatic wide_t scaled_value(wide_t f[3], longint x, longint y);
    wide_t df1 = f[1] - f[0];
    wide_t df2 = f[2] - f[0];
    wide_t nx = df1 * dy2 - df2 * dy1;
    wide_t ny = df2 * dx1 - df1 * dx2;
    wide_t abs_s = area < 0 ? -wide_t'(area) : wide_t'(area);
    wide_t sigma = area < 0 ? -1 : 1;
    return abs_s * f[0] + sigma * (nx * (x - x0) + ny * (y - y0));
  endfunction

  wide_t q_f[3];
  wide_t b_f[2] [3];

  function void set_depth(logic [31:0] z[3]);
    wide_t f[3];
    bit flat;
    foreach (f[i]) f[i] = wide_t'(f32_to_unorm_scaled(z[i], 48));
    if (scaled_rule) scaled_depth_coefficients(f, z_cx, z_cy);
    else coefficients(f, z_cx, z_cy, flat);
    z_f0 = f[0];
  endfunction

  // the limits that setup applies to 1/w and the barycentrics under the revised rule
  static function automatic logic [31:0] limit_inv_w(logic [31:0] q);
    if (f32_is_nan(q) || q[31] || q[30:23] == 0) return 32'h0080_0000;
    if (q[30:23] == 8'hFF) return 32'h7F7F_FFFF;
    return q;
  endfunction

  static function automatic logic [31:0] limit_bary(logic [31:0] b);
    if (f32_is_nan(b) || b[31]) return 32'h0;
    if (!f32_lt(b, 32'h3F80_0000)) return 32'h3F80_0000;
    return b;
  endfunction

  function void set_perspective(logic [31:0] inv_w_in[3], logic [31:0] bary_in[3][2]);
    wide_t fq[3], fb[2][3];
    logic [31:0] inv_w[3], bary[3][2];
    int e_max;
    bit flat_q, flat_b0, flat_b1;
    inv_w = inv_w_in;
    bary  = bary_in;
    if (scaled_rule)
      for (int i = 0; i < 3; i++) begin
        inv_w[i]   = limit_inv_w(inv_w[i]);
        bary[i][0] = limit_bary(bary[i][0]);
        bary[i][1] = limit_bary(bary[i][1]);
      end
    e_max = -1000;
    foreach (inv_w[i]) begin
      fp_val_t v = f32_unpack(inv_w[i]);
      int e = v.exp + msb_of(big_t'(v.sig));
      if (e > e_max) e_max = e;
    end
    foreach (inv_w[i]) begin
      fp_val_t q = f32_unpack(inv_w[i]);
      int shift = q.exp - (e_max + 1) + 48;
      fq[i] = scaled_round(wide_t'(q.sig), shift);
      if (fq[i] < 1) fq[i] = 1;
      for (int k = 0; k < 2; k++) begin
        fp_val_t b = f32_unpack(bary[i][k]);
        if (b.cls == FP_ZERO) fb[k][i] = 0;
        else fb[k][i] = scaled_round(wide_t'(q.sig) * wide_t'(b.sig), shift + b.exp);
      end
    end
    q_f = fq;
    b_f[0] = fb[0];
    b_f[1] = fb[1];
    coefficients(fq, q_cx, q_cy, flat_q);
    coefficients(fb[0], b_cx[0], b_cy[0], flat_b0);
    coefficients(fb[1], b_cx[1], b_cy[1], flat_b1);
    if (flat_q || flat_b0 || flat_b1) begin
      q_cx = 0;
      q_cy = 0;
      b_cx = '{0, 0};
      b_cy = '{0, 0};
    end
    q_f0 = fq[0];
    b_f0[0] = fb[0][0];
    b_f0[1] = fb[1][0];
  endfunction

  // round(sig * 2^shift), ties up
  local function automatic wide_t scaled_round(wide_t sig, int shift);
    if (shift >= 0) return sig <<< shift;
    return round_half_up(sig, wide_t'(1) <<< (-shift));
  endfunction

  // zfix at a sample position
  function automatic longint unsigned depth_at(longint x, longint y);
    wide_t p = evaluate(z_f0, z_cx, z_cy, x, y);
    wide_t z = floor_div(p + (wide_t'(1) <<< 15), wide_t'(1) <<< 16);
    if (z < 0) z = 0;
    if (z > (wide_t'(1) <<< 48)) z = wide_t'(1) <<< 48;
    return longint'(z);
  endfunction

  // interpolants and dispatched barycentrics at a pixel center
  function automatic void interp_at(longint x, longint y, output logic [31:0] inv_w,
                                    output logic [31:0] bary_w[2], output logic [31:0] bary[2]);
    logic [31:0] r;
    if (scaled_rule) inv_w = f32_from_scaled(scaled_value(q_f, x, y), -96);
    else inv_w = f32_from_scaled(evaluate(q_f0, q_cx, q_cy, x, y), -64);
    r = f32_recip(inv_w);
    for (int k = 0; k < 2; k++) begin
      if (scaled_rule) bary_w[k] = f32_from_scaled(scaled_value(b_f[k], x, y), -96);
      else bary_w[k] = f32_from_scaled(evaluate(b_f0[k], b_cx[k], b_cy[k], x, y), -64);
      bary[k] = f32_mul(bary_w[k], r);
    end
  endfunction

endclass
