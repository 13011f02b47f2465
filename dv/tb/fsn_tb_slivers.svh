// seeded slivers clipped by the near plane and the guard band
class fsn_tb_slivers;

  localparam int SIZE = 64;
  localparam string KINDS[3] = '{"near", "guard", "corner"};

  typedef struct {
    real x;
    real y;
    real z;
    real w;
  } point_t;

  // size of the strips round c, as a factor on their offsets in pixels
  static real spread = 6.0;
  static int kept[3];
  static int ear_triangles;
  static int candidates;

  // binary32 nearest to a real, rounded once from its binary64 value
  static function logic [31:0] f32_of_real(real value);
    logic [63:0] bits = $realtobits(value);
    int exponent = int'(bits[62:52]);
    if (exponent == 0) return {bits[63], 31'd0};
    return f32_round(bits[63], big_t'({1'b1, bits[51:0]}), exponent - 1075, 0);
  endfunction

  static function real uniform(real low, real high);
    return low + (high - low) * real'($urandom_range(0, 1000000)) / 1000000.0;
  endfunction

  static function real either_sign(real value);
    return $urandom_range(0, 1) ? value : -value;
  endfunction

  // clip-space point at normalized device x and y, with its own z and w
  static function point_t at(real nx, real ny, real z, real w);
    point_t p;
    p.x = nx * w;
    p.y = ny * w;
    p.z = z;
    p.w = w;
    return p;
  endfunction

  static function ref_vertex_t vertex_of(fsn_tb_scene s, point_t p);
    ref_vertex_t v = s.clip_vertex(0.0, 0.0, 0.0, 1.0);
    v.x = f32_of_real(p.x);
    v.y = f32_of_real(p.y);
    v.z = f32_of_real(p.z);
    v.w = f32_of_real(p.w);
    return v;
  endfunction

  // The strip (b, c, a, e). Its two triangles share the edge from c to a,
  // which the near plane, the guard band or both cut. e lies across c from b,
  // so that the strip does not fold. Past the guard band, b lies close to the
  // line from c to a, so that the cut vertices nearly meet.
  static function void candidate(int kind, output point_t strip[4]);
    real pixel = 2.0 / SIZE;
    real guard = real'(1 << fsn_tb_cover::guard_exponent(SIZE));
    real cx = uniform(-0.8, 0.8), cy = uniform(-0.8, 0.8);
    real cw = uniform(0.5, 2.0);
    real ax, ay, aw, bx, by, mirror, length;
    case (kind)
      // c just in front of the near plane and a behind it, so the cut on c-a snaps close to c
      0: begin
        aw = 1.0;
        ax = cx + either_sign(spread * uniform(2.0, 12.0)) * pixel;
        ay = cy + either_sign(spread * uniform(2.0, 12.0)) * pixel;
        strip[1] = at(cx, cy, cw * 2.0 ** (-uniform(6.0, 14.0)), cw);
        strip[2] = at(ax, ay, -uniform(0.1, 1.0), aw);
      end
      // a just past the guard band
      1: begin
        real reach = guard * (1.0 + 2.0 ** (-uniform(2.0, 16.0)));
        aw = uniform(0.5, 2.0);
        ax = $urandom_range(0, 1) ? either_sign(reach) : uniform(-1.0, 1.0);
        ay = ax > 1.0 || ax < -1.0 ? uniform(-1.0, 1.0) : either_sign(reach);
        strip[1] = at(cx, cy, 0.5 * cw, cw);
        strip[2] = at(ax, ay, 0.4 * aw, aw);
      end
      // a past the guard band and behind the near plane, with a small w
      default: begin
        real reach = guard * (1.0 + 2.0 ** (-uniform(2.0, 12.0)));
        aw = 2.0 ** (-uniform(2.0, 12.0));
        ax = either_sign(reach);
        ay = either_sign(uniform(0.0, reach));
        strip[1] = at(cx, cy, cw * 2.0 ** (-uniform(4.0, 12.0)), cw);
        strip[2] = at(ax, ay, -uniform(0.01, 1.0) * aw, aw);
      end
    endcase

    // b beside c, across the line from c to a by a fraction of a pixel past the guard band
    length = $sqrt((ax - cx) * (ax - cx) + (ay - cy) * (ay - cy));
    if (kind == 0) begin
      bx = cx + either_sign(spread * uniform(1.0, 8.0)) * pixel;
      by = cy + either_sign(spread * uniform(1.0, 8.0)) * pixel;
    end else begin
      real along = either_sign(spread * uniform(1.0, 8.0)) * pixel;
      real across = either_sign(2.0 ** (-uniform(0.0, 8.0))) * pixel;
      bx = cx + (along * (ax - cx) - across * (ay - cy)) / length;
      by = cy + (along * (ay - cy) + across * (ax - cx)) / length;
    end
    mirror   = uniform(0.5, 2.0);
    strip[0] = at(bx, by, 0.5, 1.0);
    strip[3] = at(cx - mirror * (bx - cx), cy - mirror * (by - cy), 0.5, 1.0);
  endfunction

  // the viewport and depth range that the scene's passes use
  static function fsn_state_t state_of();
    fsn_state_t st = '0;
    st.viewport_width = SIZE;
    st.viewport_height = SIZE;
    st.depth_near = 32'h0;
    st.depth_far = 32'h3F80_0000;
    return st;
  endfunction

  // Triangles of the strip as assembly forms them, (b, c, a) and (c, e, a).
  // The strip is kept when no snapped polygon is reversed against the others,
  // and ears tells whether one of them is cut into ears.
  static function bit judge(ref_vertex_t v[4], output bit ears);
    int order[2][3] = '{'{0, 1, 2}, '{1, 3, 2}};
    int sign = 0;
    fsn_state_t st = state_of();
    ears = 0;
    foreach (order[t]) begin
      ref_vertex_t   triangle[3];
      ref_clip_out_t out;
      foreach (triangle[i]) triangle[i] = v[order[t][i]];
      out = fsn_ref_clipper::clip(triangle, st);
      if (out.result != CLIP_SENT) continue;
      if (sign != 0 && out.area_sign != sign) return 0;
      sign = out.area_sign;
      if (out.ears) ears = 1;
    end
    return sign != 0;
  endfunction

  // Strips of each kind, with up to a third of them chosen among those that
  // need ear clipping, in one pass per kind. The search lets the clock run
  // now and then, because the simulator restarts a time step that takes too long.
  static task scene(fsn_tb_env e, fsn_tb_scene s, int strips, int tries);
    for (int kind = 0; kind < 3; kind++) begin
      int with_ears = 0, plain = 0;
      s.begin_pass(SIZE, SIZE);
      s.add(depth_packet(1, 1, CMP_ALWAYS, 0, 0));
      for (int attempt = 0; attempt < tries && with_ears + plain < strips; attempt++) begin
        point_t strip[4];
        ref_vertex_t v[4];
        ref_vertex_t list[$];
        bit ears;
        candidate(kind, strip);
        foreach (strip[i]) v[i] = vertex_of(s, strip[i]);
        candidates++;
        if (candidates % 16 == 0) @(posedge e.vif.clk);
        if (!judge(v, ears)) continue;
        if (!ears && plain >= strips - strips / 3) continue;
        if (ears) with_ears++;
        else plain++;
        foreach (v[i]) list.push_back(v[i]);
        void'(s.draw(TOPO_STRIP, list));
      end
      s.end_pass();
      kept[kind] = with_ears + plain;
      $display("%s: %0d strips, %0d of them with a polygon cut into ears", KINDS[kind],
               with_ears + plain, with_ears);
    end
  endtask

  static function string sample_key(int draw_id, int px, int py, int sample);
    return $sformatf("%0d:%0d:%0d:%0d", draw_id, px, py, sample);
  endfunction

  static function string triangle_key(int draw_id, logic [31:0] handle[3]);
    return $sformatf("%0d:%h:%h:%h", draw_id, handle[0], handle[1], handle[2]);
  endfunction

  static function int orientation(longint ax, longint ay, longint bx, longint by, longint cx,
                                  longint cy);
    longint area = fsn_ref_model::edge_value(ax, ay, bx, by, cx, cy);
    return area > 0 ? 1 : area < 0 ? -1 : 0;
  endfunction

  // closed segments a-b and c-d share a point
  static function bit segments_meet(longint ax, longint ay, longint bx, longint by, longint cx,
                                    longint cy, longint dx, longint dy);
    int o1 = orientation(ax, ay, bx, by, cx, cy), o2 = orientation(ax, ay, bx, by, dx, dy);
    int o3 = orientation(cx, cy, dx, dy, ax, ay), o4 = orientation(cx, cy, dx, dy, bx, by);
    if (o1 * o2 < 0 && o3 * o4 < 0) return 1;
    if (o1 == 0 && on_segment(ax, ay, bx, by, cx, cy)) return 1;
    if (o2 == 0 && on_segment(ax, ay, bx, by, dx, dy)) return 1;
    if (o3 == 0 && on_segment(cx, cy, dx, dy, ax, ay)) return 1;
    if (o4 == 0 && on_segment(cx, cy, dx, dy, bx, by)) return 1;
    return 0;
  endfunction

  // a point on the line of a-b lies on the segment
  static function bit on_segment(longint ax, longint ay, longint bx, longint by, longint px,
                                 longint py);
    return px >= (ax < bx ? ax : bx) && px <= (ax < bx ? bx : ax) && py >= (ay < by ? ay : by) &&
        py <= (ay < by ? by : ay);
  endfunction

  // The snapped outline neither crosses nor touches itself: edges that are not
  // neighbours share no point, and neighbours only their common vertex.
  static function bit simple(ref_outline outline);
    int n = outline.x.size();
    if (n < 3 || outline.area_sign == 0) return 0;
    for (int i = 0; i < n; i++) begin
      int i1 = (i + 1) % n, i2 = (i + 2) % n;
      longint dot = (outline.x[i] - outline.x[i1]) * (outline.x[i2] - outline.x[i1]) +
          (outline.y[i] - outline.y[i1]) * (outline.y[i2] - outline.y[i1]);
      if (orientation(
              outline.x[i], outline.y[i], outline.x[i1], outline.y[i1], outline.x[i2], outline.y[i2]
          ) == 0 && dot > 0)
        return 0;
      for (int j = i + 2; j < n; j++) begin
        int j1 = (j + 1) % n;
        if (j1 == i) continue;
        if (segments_meet(
                outline.x[i],
                outline.y[i],
                outline.x[i1],
                outline.y[i1],
                outline.x[j],
                outline.y[j],
                outline.x[j1],
                outline.y[j1]
            ))
          return 0;
      end
    end
    return 1;
  endfunction

  // Signed winding of each sample of the target round one snapped outline,
  // counted towards the outline's own facing, from the fan of its first vertex.
  static function void winding_of(ref_outline outline, ref int winding[string]);
    int n = outline.x.size();
    for (int j = 1; j + 1 < n; j++) begin
      longint x[3] = '{outline.x[0], outline.x[j], outline.x[j+1]};
      longint y[3] = '{outline.y[0], outline.y[j], outline.y[j+1]};
      longint area = fsn_ref_model::edge_value(x[0], y[0], x[1], y[1], x[2], y[2]);
      longint low_x = x[0], high_x = x[0], low_y = y[0], high_y = y[0];
      int sign;
      if (area == 0) continue;
      sign = (area > 0 ? 1 : -1) * outline.area_sign;
      for (int i = 1; i < 3; i++) begin
        if (x[i] < low_x) low_x = x[i];
        if (x[i] > high_x) high_x = x[i];
        if (y[i] < low_y) low_y = y[i];
        if (y[i] > high_y) high_y = y[i];
      end
      for (int py = 0; py < SIZE; py++) begin
        if (256 * py + 256 < low_y || 256 * py > high_y) continue;
        for (int px = 0; px < SIZE; px++) begin
          if (256 * px + 256 < low_x || 256 * px > high_x) continue;
          for (int k = 0; k < 4; k++) begin
            longint sx = 256 * px + 128 + SAMPLE_DX[k], sy = 256 * py + 128 + SAMPLE_DY[k];
            string key;
            if (!fsn_ref_model::sample_covered(x, y, sx, sy)) continue;
            key = sample_key(outline.draw_id, px, py, k);
            winding[key] = (winding.exists(key) ? winding[key] : 0) + sign;
          end
        end
      end
    end
  endfunction

  // Samples of the dispatched quads, per original triangle and per strip. No
  // sample of a clipped triangle is covered twice by its sub-triangles. A
  // triangle whose snapped outline neither crosses nor touches itself is cut
  // completely, so it covers a sample exactly where the outline winds once
  // round it. In a strip of such triangles each sample is covered as often as
  // the outlines wind round it in all, so that the shared edge has neither gap
  // nor overlap. A triangle whose outline crosses itself may be cut
  // incompletely, and only the first rule holds for it.
  static function void check(fsn_tb_env e);
    int by_draw[int][string], by_triangle[string][string], total[int][string];
    bit crossed_draw[int], drawn[int];
    int twice = 0, wrong = 0, strip_wrong = 0, checked = 0, crossed = 0, left_out = 0;
    foreach (e.shader.dispatches[i]) begin
      fsn_dispatch_t d = e.shader.dispatches[i].quad;
      logic [31:0] handle[3];
      string triangle;
      foreach (handle[k]) handle[k] = d.handle[k];
      triangle = triangle_key(d.draw_id, handle);
      for (int b = 0; b < 16; b++) begin
        string key = sample_key(d.draw_id, 2 * d.quad_x + (b / 4) % 2, 2 * d.quad_y + b / 8, b % 4);
        if (!d.coverage[b]) continue;
        by_draw[d.draw_id][key] = by_draw[d.draw_id].exists(key) ? by_draw[d.draw_id][key] + 1 : 1;
        by_triangle[triangle][key] = by_triangle[triangle].exists(key) ?
            by_triangle[triangle][key] + 1 : 1;
      end
    end
    foreach (by_triangle[triangle, key]) begin
      if (by_triangle[triangle][key] < 2) continue;
      if (twice < 10)
        $display(
            "sample %s covered %0d times by triangle %s", key, by_triangle[triangle][key], triangle
        );
      twice++;
    end

    foreach (e.model.outlines[o]) begin
      ref_outline outline = e.model.outlines[o];
      string triangle = triangle_key(outline.draw_id, outline.handle);
      int own[string];
      bit is_simple;
      drawn[outline.draw_id] = 1;
      if (outline.last_left_out) left_out++;
      if (outline.area_sign == 0) continue;
      is_simple = simple(outline);
      if (!is_simple) begin
        crossed_draw[outline.draw_id] = 1;
        crossed++;
      end
      winding_of(outline, own);
      foreach (own[key])
      total[outline.draw_id][key] = total[outline.draw_id].exists(key) ?
          total[outline.draw_id][key] + own[key] : own[key];
      if (!is_simple) continue;
      foreach (own[key]) begin
        int covered = by_triangle[triangle].exists(key) ? by_triangle[triangle][key] : 0;
        if (covered == (own[key] == 1)) continue;
        if (wrong < 10)
          $display(
              "sample %s of triangle %s covered %0d times where its outline winds %0d times",
              key,
              triangle,
              covered,
              own[key]
          );
        wrong++;
      end
      foreach (by_triangle[triangle][key]) begin
        if (own.exists(key)) continue;
        if (wrong < 10)
          $display("sample %s of triangle %s covered outside its outline", key, triangle);
        wrong++;
      end
      checked++;
    end

    foreach (drawn[draw_id]) begin
      if (crossed_draw.exists(draw_id)) continue;
      foreach (total[draw_id][key]) begin
        int covered = by_draw[draw_id].exists(key) ? by_draw[draw_id][key] : 0;
        if (covered == total[draw_id][key]) continue;
        if (strip_wrong < 10)
          $display(
              "sample %s covered %0d times in a strip whose outlines wind %0d times",
              key,
              covered,
              total[draw_id][key]
          );
        strip_wrong++;
      end
      foreach (by_draw[draw_id][key]) begin
        if (total[draw_id].exists(key)) continue;
        if (strip_wrong < 10) $display("sample %s covered outside its strip", key);
        strip_wrong++;
      end
    end

    $display("%0d triangles of simple outline checked against their winding", checked);
    $display(
        "%0d outlines cross or touch themselves, %0d cut into ears, %0d without the last three",
        crossed, ear_triangles, left_out);
    if (twice > 0)
      e.fail($sformatf("%0d samples covered twice by the sub-triangles of one triangle", twice));
    if (wrong > 0)
      e.fail($sformatf("%0d samples of simple outlines covered other than their winding", wrong));
    if (strip_wrong > 0)
      e.fail($sformatf("%0d samples of strips covered other than their winding", strip_wrong));
    if (crossed == 0) e.fail("no snapped outline crossed or touched itself");
  endfunction

  static task run(fsn_tb_env e);
    fsn_tb_scene s = new();
    int partials, primitive_entries;
    int strips = 12, tries = 6000;
    void'($value$plusargs("STRIPS=%d", strips));
    void'($value$plusargs("TRIES=%d", tries));
    void'($value$plusargs("SPREAD=%f", spread));
    if (e.watchdog_cycles < 2000000) e.watchdog_cycles = 2000000;
    scene(e, s, strips, tries);
    $display("%0d candidate strips judged by the reference clipper", candidates);
    foreach (kept[k]) if (kept[k] == 0) e.fail({"no strip of kind ", KINDS[k], " was kept"});
    fsn_tb_tests::begin_stream(e, s);
    fsn_tb_tests::finish_stream(e, partials, primitive_entries);
    foreach (e.model.outlines[o]) if (e.model.outlines[o].ears) ear_triangles++;
    check(e);
  endtask

endclass
