typedef struct {
  logic [31:0] x;
  logic [31:0] y;
  logic [31:0] z;
  logic [31:0] w;
  logic [31:0] bary[2];
} ref_clip_vertex_t;

typedef struct {
  longint x;
  longint y;
  logic [31:0] z;
  logic [31:0] inv_w;
  logic [31:0] bary[2];
} ref_snap_vertex_t;

typedef struct {ref_snap_vertex_t v[3];} ref_sub_triangle_t;

typedef enum int {
  CLIP_SENT,
  CLIP_DEGENERATE
} ref_clip_result_e;

// outcome of one triangle through the clipper
typedef struct {
  ref_clip_result_e result;
  int area_sign;
  bit ears;
  bit ears_failed;
  bit last_left_out;
  ref_snap_vertex_t polygon[$];
  ref_sub_triangle_t triangles[$];
} ref_clip_out_t;

// snapped outline of a triangle that reached projection, and what was sent of it
class ref_outline;
  int pass_index;
  int draw_id;
  logic [31:0] handle[3];
  bit clipped;
  bit ears;
  bit last_left_out;
  int area_sign;
  int sent;
  longint x[$];
  longint y[$];
endclass

class fsn_ref_clipper;

  localparam int MAX_POLYGON = 9;

  static function automatic int guard_exponent(int unsigned size);
    int g = 14;
    while (g > 0 && longint'(size) * (longint'(1) << g) > 16384) g--;
    return g;
  endfunction

  static function automatic logic [31:0] power_of_two(int g);
    return {1'b0, 8'(127 + g), 23'd0};
  endfunction

  // plane order: near, far, -x, +x, -y, +y
  static function automatic logic [31:0] distance(ref_clip_vertex_t v, int plane, int gx, int gy);
    case (plane)
      0: return v.z;
      1: return f32_sub(v.w, v.z);
      2: return f32_add(f32_mul(power_of_two(gx), v.w), v.x);
      3: return f32_sub(f32_mul(power_of_two(gx), v.w), v.x);
      4: return f32_add(f32_mul(power_of_two(gy), v.w), v.y);
      default: return f32_sub(f32_mul(power_of_two(gy), v.w), v.y);
    endcase
  endfunction

  static function automatic bit is_inside(logic [31:0] d);
    return d[30:0] == 0 || (!d[31] && !f32_is_nan(d));
  endfunction

  // positive normal w, finite x, y and z
  static function automatic bit sendable(ref_clip_vertex_t v);
    bit normal_w = !v.w[31] && v.w[30:23] != 0 && v.w[30:23] != 8'hFF;
    return normal_w && f32_is_finite(v.x) && f32_is_finite(v.y) && f32_is_finite(v.z);
  endfunction

  static function automatic logic [31:0] towards(logic [31:0] t, logic [31:0] i, logic [31:0] o);
    return f32_add(i, f32_mul(t, f32_sub(o, i)));
  endfunction

  // From the endpoint nearer the plane, the inside one on a tie, so that neighbours produce the
  // same vertex and a far endpoint does not swamp a near one in the rounding. From the inside
  // one when either distance reaches 2^127, where their difference can overflow.
  static function automatic ref_clip_vertex_t crossing(
      ref_clip_vertex_t kept, ref_clip_vertex_t cut, logic [31:0] d_kept, logic [31:0] d_cut);
    ref_clip_vertex_t r, i, o;
    logic [31:0] d_i, d_o, t;
    bit huge = &d_kept[30:24] || &d_cut[30:24];
    if (!huge && d_cut[30:0] < d_kept[30:0]) begin
      i   = cut;
      o   = kept;
      d_i = d_cut;
      d_o = d_kept;
    end else begin
      i   = kept;
      o   = cut;
      d_i = d_kept;
      d_o = d_cut;
    end
    t = f32_mul(d_i, f32_recip(f32_sub(d_i, d_o)));
    r.x = towards(t, i.x, o.x);
    r.y = towards(t, i.y, o.y);
    r.z = towards(t, i.z, o.z);
    r.w = towards(t, i.w, o.w);
    r.bary[0] = towards(t, i.bary[0], o.bary[0]);
    r.bary[1] = towards(t, i.bary[1], o.bary[1]);
    return r;
  endfunction

  static function automatic longint area3(ref_snap_vertex_t a, ref_snap_vertex_t b,
                                          ref_snap_vertex_t c);
    return (b.x - a.x) * (c.y - a.y) - (c.x - a.x) * (b.y - a.y);
  endfunction

  static function automatic longint clamp_fix(longint value);
    if (value < -16384 * 256) return -16384 * 256;
    if (value > 16384 * 256 - 1) return 16384 * 256 - 1;
    return value;
  endfunction

  static function automatic ref_snap_vertex_t snap(ref_clip_vertex_t v, fsn_state_t st,
                                                   inout bit clamped);
    ref_snap_vertex_t s;
    longint x, y;
    logic [31:0] hw = f32_from_scaled(wide_t'(st.viewport_width), -1);
    logic [31:0] hh = f32_from_scaled(wide_t'(st.viewport_height), -1);
    logic [31:0] cx = f32_from_scaled(2 * wide_t'(st.viewport_x) + wide_t'(st.viewport_width), -1);
    logic [31:0] cy = f32_from_scaled(2 * wide_t'(st.viewport_y) + wide_t'(st.viewport_height), -1);
    logic [31:0] dz = f32_sub(st.depth_far, st.depth_near);
    logic [31:0] rw = f32_recip(v.w);
    logic [31:0] xw = f32_add(f32_mul(f32_mul(v.x, rw), hw), cx);
    logic [31:0] yw = f32_add(f32_mul(f32_mul(v.y, rw), hh), cy);
    s.z = f32_add(f32_mul(f32_mul(v.z, rw), dz), st.depth_near);
    x   = f32_to_fix_rne(xw, 8, FIX_W);
    y   = f32_to_fix_rne(yw, 8, FIX_W);
    s.x = clamp_fix(x);
    s.y = clamp_fix(y);
    if (s.x != x || s.y != y) clamped = 1;
    s.inv_w = rw;
    s.bary  = v.bary;
    return s;
  endfunction

  // A triangle that needs no clipping, with the barycentrics (0, 0), (1, 0) and
  // (0, 1). It snaps outside the guard band only with a viewport beyond
  // [0, 8192], and is then clamped, which is flagged by the result.
  static function automatic bit project(ref_vertex_t v[3], fsn_state_t st,
                                        output ref_sub_triangle_t t);
    bit clamped = 0;
    foreach (v[i]) begin
      ref_clip_vertex_t c;
      c.x = v[i].x;
      c.y = v[i].y;
      c.z = v[i].z;
      c.w = v[i].w;
      c.bary[0] = i == 1 ? 32'h3F80_0000 : 32'h0;
      c.bary[1] = i == 2 ? 32'h3F80_0000 : 32'h0;
      t.v[i] = snap(c, st, clamped);
    end
    return clamped;
  endfunction

  static function automatic ref_sub_triangle_t make_triangle(
      ref_snap_vertex_t a, ref_snap_vertex_t b, ref_snap_vertex_t c);
    ref_sub_triangle_t t;
    t.v = '{a, b, c};
    return t;
  endfunction

  // closed triangle, any orientation given by sign
  static function automatic bit contains(ref_snap_vertex_t a, ref_snap_vertex_t b,
                                         ref_snap_vertex_t c, ref_snap_vertex_t p, int sign);
    return sign * area3(a, b, p) >= 0 && sign * area3(b, c, p) >= 0 && sign * area3(c, a, p) >= 0;
  endfunction

  // Clips one assembled triangle (vertex 0 first) and cuts the snapped polygon
  // into sub-triangles. Facing and the cull mode are left to the caller.
  static function automatic ref_clip_out_t clip(ref_vertex_t v[3], fsn_state_t st);
    ref_clip_out_t out;
    ref_clip_vertex_t polygon[$], next[$];
    ref_snap_vertex_t snapped[$];
    int gx = guard_exponent(st.viewport_width);
    int gy = guard_exponent(st.viewport_height);
    int n;

    out.result = CLIP_DEGENERATE;
    out.area_sign = 0;
    out.ears = 0;
    out.ears_failed = 0;
    out.last_left_out = 0;
    foreach (v[i]) begin
      ref_clip_vertex_t c;
      c.x = v[i].x;
      c.y = v[i].y;
      c.z = v[i].z;
      c.w = v[i].w;
      c.bary[0] = i == 1 ? 32'h3F80_0000 : 32'h0;
      c.bary[1] = i == 2 ? 32'h3F80_0000 : 32'h0;
      polygon.push_back(c);
    end

    // planes
    for (int plane = 0; plane < 6; plane++) begin
      logic [31:0] d[$];
      bit all_inside = 1;
      n = polygon.size();
      if (n == 0) break;
      d.delete();
      foreach (polygon[i]) begin
        d.push_back(distance(polygon[i], plane, gx, gy));
        if (!is_inside(d[i])) all_inside = 0;
      end
      if (all_inside) continue;
      next.delete();
      for (int i = 0; i < n; i++) begin
        int j = (i + 1) % n;
        bit in_i = is_inside(d[i]), in_j = is_inside(d[j]);
        if (in_i) next.push_back(polygon[i]);
        if (in_i && !in_j) next.push_back(crossing(polygon[i], polygon[j], d[i], d[j]));
        if (!in_i && in_j) next.push_back(crossing(polygon[j], polygon[i], d[j], d[i]));
      end
      if (next.size() > MAX_POLYGON) return out;
      polygon = next;
    end
    if (polygon.size() == 0) return out;

    foreach (polygon[i]) if (!sendable(polygon[i])) return out;

    // snap, then drop repeats of the predecessor and of the first vertex
    foreach (polygon[i]) begin
      bit clamped;
      ref_snap_vertex_t s = snap(polygon[i], st, clamped);
      if (snapped.size() > 0 && snapped[$].x == s.x && snapped[$].y == s.y) continue;
      snapped.push_back(s);
    end
    if (snapped.size() > 1 && snapped[$].x == snapped[0].x && snapped[$].y == snapped[0].y)
      void'(snapped.pop_back());
    cut(snapped, out);
    return out;
  endfunction

  // facing from the shoelace area, then the fan or the ears
  static function automatic void cut(ref_snap_vertex_t snapped[$], ref ref_clip_out_t out);
    ref_snap_vertex_t points[$];
    longint area = 0;
    int n = snapped.size();
    int sign, fan_vertex;
    out.result = CLIP_DEGENERATE;
    out.area_sign = 0;
    out.ears = 0;
    out.ears_failed = 0;
    out.last_left_out = 0;
    out.polygon = snapped;
    out.triangles.delete();
    if (n < 3) return;

    for (int i = 0; i < n; i++) begin
      int j = (i + 1) % n;
      area += snapped[i].x * snapped[j].y - snapped[j].x * snapped[i].y;
    end
    if (area == 0) return;
    sign = area > 0 ? 1 : -1;
    out.area_sign = sign;
    out.result = CLIP_SENT;

    // fan from the first vertex with no reversed fan triangle and no two that overlap
    fan_vertex = -1;
    for (int k = 0; k < n && fan_vertex < 0; k++) begin
      ref_sub_triangle_t fan[$];
      bit good = 1;
      for (int j = 1; j <= n - 2 && good; j++) begin
        ref_snap_vertex_t a = snapped[k], b = snapped[(k+j)%n], c = snapped[(k+j+1)%n];
        longint signed_area = sign * area3(a, b, c);
        if (signed_area < 0) good = 0;
        if (signed_area <= 0) continue;
        foreach (fan[f]) if (!separated(fan[f], make_triangle(a, b, c), sign)) good = 0;
        fan.push_back(make_triangle(a, b, c));
      end
      if (good) fan_vertex = k;
    end
    if (fan_vertex >= 0) begin
      int k = fan_vertex;
      for (int j = 1; j <= n - 2; j++) begin
        ref_snap_vertex_t a = snapped[k], b = snapped[(k+j)%n], c = snapped[(k+j+1)%n];
        if (area3(a, b, c) != 0) out.triangles.push_back(make_triangle(a, b, c));
      end
      return;
    end

    // ear clipping
    out.ears = 1;
    points   = snapped;
    while (points.size() > 3) begin
      int m = points.size();
      int ear = -1;
      for (int i = 0; i < m && ear < 0; i++) begin
        ref_snap_vertex_t a = points[(i+m-1)%m], b = points[i], c = points[(i+1)%m];
        bit clear = sign * area3(a, b, c) > 0;
        for (int r = 0; r < m && clear; r++) begin
          if (r == i || r == (i + m - 1) % m || r == (i + 1) % m) continue;
          if (contains(a, b, c, points[r], sign)) clear = 0;
        end
        foreach (out.triangles[t])
        if (clear && !separated(out.triangles[t], make_triangle(a, b, c), sign)) clear = 0;
        if (clear) ear = i;
      end
      if (ear < 0) begin
        out.ears_failed = 1;
        return;
      end
      out.triangles.push_back(make_triangle(points[(ear+m-1)%m], points[ear], points[(ear+1)%m]));
      points.delete(ear);
    end

    // the last three only with the polygon's sign and clear of the ears
    begin
      ref_sub_triangle_t last = make_triangle(points[0], points[1], points[2]);
      bit clear = sign * area3(points[0], points[1], points[2]) > 0;
      foreach (out.triangles[t]) if (clear && !separated(out.triangles[t], last, sign)) clear = 0;
      if (clear) out.triangles.push_back(last);
      else out.last_left_out = 1;
    end
  endfunction

  // Some edge of one triangle has every vertex of the other on its outer side
  // or its line. Both triangles have the polygon's sign.
  static function automatic bit separated(ref_sub_triangle_t first, ref_sub_triangle_t second,
                                          int sign);
    for (int order = 0; order < 2; order++) begin
      ref_sub_triangle_t one = first, other = second;
      if (order == 1) begin
        one   = second;
        other = first;
      end
      for (int k = 0; k < 3; k++) begin
        bit outside = 1;
        for (int v = 0; v < 3; v++)
        if (sign * area3(one.v[k], one.v[(k+1)%3], other.v[v]) > 0) outside = 0;
        if (outside) return 1;
      end
    end
    return 0;
  endfunction

endclass
