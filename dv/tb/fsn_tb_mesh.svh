// closed meshes over the whole target, clipped at the guard band, the near and far planes and w = 0
class fsn_tb_mesh;

  localparam string KINDS[7] = '{
      "corner fan",
      "corner ring",
      "fan inside",
      "fan outside",
      "grid",
      "tilted grid",
      "kept ring"
  };

  // A chart is the plane tangent to the unit sphere of directions at n, with
  // axes e1 and e2. A triangulation without folds in the chart is one on the
  // sphere, so every ray through the target meets exactly one triangle,
  // whatever positive factor each vertex is scaled by. A tilted chart reaches
  // past the horizon, where its directions have w at or below zero.
  typedef struct {
    real n[3];
    real e1[3];
    real e2[3];
    real horizon;
  } chart_t;

  // per mesh: its draw, depth plane z / w = alpha u + beta v + gamma, and kind
  typedef struct {
    int  kind;
    int  draw_id;
    real alpha;
    real beta;
    real gamma;
    bit  crossing;
    int  incomplete;
  } mesh_t;

  static int size = 32;
  static mesh_t meshes[$];
  static int paths[string];
  static int behind, at_horizon, past_guard, near_corner;
  static int candidates;

  static function real uniform(real low, real high);
    return low + (high - low) * real'($urandom_range(0, 1000000)) / 1000000.0;
  endfunction

  static function real either_sign(real value);
    return $urandom_range(0, 1) ? value : -value;
  endfunction

  static function real guard();
    return real'(1 << fsn_ref_clipper::guard_exponent(size));
  endfunction

  static function real ndc_of_pixel(real p);
    return 2.0 * p / size - 1.0;
  endfunction

  static function chart_t tilted(real tilt, real azimuth);
    chart_t c;
    real st = $sin(tilt), ct = $cos(tilt), sa = $sin(azimuth), ca = $cos(azimuth);
    c.n = '{st * ca, st * sa, ct};
    c.e1 = '{ct * ca, ct * sa, -st};
    c.e2 = '{-sa, ca, 0.0};
    c.horizon = st > 0.0 ? ct / st : 1.0e30;
    return c;
  endfunction

  // chart coordinates of the ray through normalized device (u, v)
  static function void chart_of(chart_t c, real u, real v, output real s, output real t);
    real q[3] = '{u, v, 1.0};
    real dn = 0.0, d1 = 0.0, d2 = 0.0;
    for (int i = 0; i < 3; i++) begin
      dn += q[i] * c.n[i];
      d1 += q[i] * c.e1[i];
      d2 += q[i] * c.e2[i];
    end
    s = d1 / dn;
    t = d2 / dn;
  endfunction

  // chart box of the target, one pixel wider on every side
  static function void target_box(chart_t c, output real low[2], output real high[2]);
    real corner = 1.0 + 2.0 / size;
    low  = '{1.0e30, 1.0e30};
    high = '{-1.0e30, -1.0e30};
    for (int k = 0; k < 4; k++) begin
      real s, t;
      chart_of(c, k % 2 ? corner : -corner, k / 2 ? corner : -corner, s, t);
      if (s < low[0]) low[0] = s;
      if (s > high[0]) high[0] = s;
      if (t < low[1]) low[1] = t;
      if (t > high[1]) high[1] = t;
    end
  endfunction

  // Clip-space vertex of chart point (s, t) scaled by scale. On the horizon
  // w is set to exactly zero, which moves the direction by far less than any
  // spacing of the meshes.
  static function ref_vertex_t vertex_at(fsn_tb_scene scene, chart_t c, mesh_t m, real s, real t,
                                         real scale, bit horizon = 0);
    ref_vertex_t v = scene.clip_vertex(0.0, 0.0, 0.0, 1.0);
    real p[3];
    for (int i = 0; i < 3; i++) p[i] = scale * (c.n[i] + s * c.e1[i] + t * c.e2[i]);
    if (horizon) p[2] = 0.0;
    v.x = fsn_tb_slivers::f32_of_real(p[0]);
    v.y = fsn_tb_slivers::f32_of_real(p[1]);
    v.w = fsn_tb_slivers::f32_of_real(p[2]);
    v.z = fsn_tb_slivers::f32_of_real(m.alpha * p[0] + m.beta * p[1] + m.gamma * p[2]);
    return v;
  endfunction

  // Depth planes within [0.05, 0.95] over the target, or crossing the near
  // and far planes inside it. The meshes of the identity chart keep their
  // depth in range out to the guard band, so that its corners are not cut
  // away by the near or far plane first.
  static function mesh_t plane(int kind, bit crossing);
    mesh_t m;
    real   reach = kind == 0 || kind == 1 || kind == 4 ? guard() * 1.07 : 1.0;
    m.kind = kind;
    m.crossing = crossing;
    m.gamma = uniform(0.45, 0.55);
    m.incomplete = 0;
    if (crossing) begin
      m.alpha = either_sign(uniform(0.6, 1.0));
      m.beta  = either_sign(uniform(0.0, 0.3));
      if ($urandom_range(0, 1)) begin
        real swap = m.alpha;
        m.alpha = m.beta;
        m.beta  = swap;
      end
    end else begin
      m.alpha = uniform(-0.2, 0.2) / reach;
      m.beta  = uniform(-0.2, 0.2) / reach;
    end
    return m;
  endfunction

  // Scale of a vertex near the guard band. Meshes whose depth crosses the
  // target keep their scales within a factor of 4.
  static function real spread(mesh_t m);
    return m.crossing ? uniform(0.5, 2.0) : 2.0 ** uniform(-8.0, 8.0);
  endfunction

  // Ring fan of the identity chart round a sample point of the target. Its ring
  // runs through the four points just outside the guard band's corners, and
  // between them through points beside the target, so that two edges of each
  // triangle meet near a corner. Ring vertices are scaled by spread.
  static function void corner_fan(fsn_tb_scene scene, mesh_t m, output ref_vertex_t list[$]);
    chart_t c = tilted(0.0, 0.0);
    real g = guard();
    int
        px = $urandom_range(0, size - 1),
        py = $urandom_range(0, size - 1),
        k = $urandom_range(0, 3);
    real cs = ndc_of_pixel(px + 0.5 + SAMPLE_DX[k] / 256.0);
    real ct = ndc_of_pixel(py + 0.5 + SAMPLE_DY[k] / 256.0);
    list.delete();
    list.push_back(vertex_at(scene, c, m, cs, ct, 2.0 ** $urandom_range(0, 4)));
    for (int i = 0; i < 8; i++) begin
      real along, across, s, t;
      real turn[4] = '{0.0, 1.0, 0.0, -1.0}, run[4] = '{1.0, 0.0, -1.0, 0.0};
      if (i % 2) begin
        along  = g * (1.0 + 2.0 ** (-uniform(4.0, 20.0)));
        across = g * (1.0 + 2.0 ** (-uniform(4.0, 20.0)));
      end else begin
        // Side points keep 6 degrees inside the diagonals seen from the center,
        // because the corners lie up to 2 degrees off them and the ring must not fold.
        along  = uniform(3.0, g / 2);
        across = uniform(-0.8, 0.8) * (along - 2.2);
      end

      // rotated a quarter turn for each side, so that the ring runs counterclockwise
      s = run[i/2] * along - turn[i/2] * across;
      t = turn[i/2] * along + run[i/2] * across;
      list.push_back(vertex_at(scene, c, m, s, t, spread(m)));
    end
    list.push_back(list[1]);
  endfunction

  // ring round a center, at radii whose chords all pass beyond the target box
  // by the given factors
  static function void ring(real cs, real ct, real first, real span, int count, real low[2],
                            real high[2], real least, real most, output real s[$],
                            output real t[$]);
    real gap = span / count, reach = 0.0;
    for (int k = 0; k < 4; k++) begin
      real ds = (k % 2 ? high[0] : low[0]) - cs, dt = (k / 2 ? high[1] : low[1]) - ct;
      real d = $sqrt(ds * ds + dt * dt);
      if (d > reach) reach = d;
    end
    reach = reach / $cos(gap * 0.6);
    s.delete();
    t.delete();
    for (int i = 0; i <= count; i++) begin
      real angle = first + gap * (i + (i == 0 || i == count ? 0.0 : uniform(-0.2, 0.2)));
      real radius = reach * uniform(least, most);
      s.push_back(cs + radius * $cos(angle));
      t.push_back(ct + radius * $sin(angle));
    end
  endfunction

  // Fan round a point of the target, in a tilted chart whose ring reaches
  // behind the eye, with one ring vertex moved onto the horizon.
  static function void fan_inside(fsn_tb_scene scene, mesh_t m, output ref_vertex_t list[$]);
    chart_t c = tilted(uniform(0.17, 0.52), uniform(0.0, 6.283));
    real low[2], high[2], s[$], t[$];
    real cs, ct;
    int moved = -1;
    target_box(c, low, high);
    cs = uniform(low[0], high[0]);
    ct = uniform(low[1], high[1]);
    ring(cs, ct, uniform(0.0, 6.283), 6.283, $urandom_range(6, 8), low, high, 1.5, 4.5, s, t);
    void'(s.pop_back());
    void'(t.pop_back());
    foreach (s[i]) if (s[i] > c.horizon && (moved < 0 || s[i] < s[moved])) moved = i;
    list.delete();
    list.push_back(vertex_at(scene, c, m, cs, ct, uniform(0.5, 2.0)));
    foreach (s[i]) begin
      if (i == moved) begin
        t[i] = ct + (t[i] - ct) * (c.horizon - cs) / (s[i] - cs);
        s[i] = c.horizon;
      end
      list.push_back(vertex_at(scene, c, m, s[i], t[i], uniform(0.5, 2.0), i == moved));
    end
    list.push_back(list[1]);
  endfunction

  // Open fan from a point outside the target: just outside a guard-band corner
  // in the identity chart, or behind the eye or on the horizon in a tilted
  // one. From the corner the ring runs just beyond the far side of the target,
  // so that every triangle has two edges that leave the corner, and its
  // vertices are scaled by spread.
  static function void fan_outside(fsn_tb_scene scene, mesh_t m, int variant,
                                   output ref_vertex_t list[$]);
    chart_t c = variant == 0 ? tilted(0.0, 0.0) : tilted(uniform(0.17, 0.52), uniform(0.0, 6.283));
    real low[2], high[2], s[$], t[$];
    real cs, ct, toward, span = 0.0;
    real g = guard();
    target_box(c, low, high);
    case (variant)
      0: begin
        cs = either_sign(g * (1.0 + 2.0 ** (-uniform(4.0, 20.0))));
        ct = either_sign(g * (1.0 + 2.0 ** (-uniform(4.0, 20.0))));
      end
      1: begin
        cs = c.horizon + uniform(0.2, 2.0);
        ct = uniform(low[1], high[1]);
      end
      default: begin
        cs = c.horizon;
        ct = uniform(low[1], high[1]);
      end
    endcase

    // the arc spans the target box seen from the center, with a margin
    toward = $atan2((low[1] + high[1]) / 2 - ct, (low[0] + high[0]) / 2 - cs);
    for (int k = 0; k < 4; k++) begin
      real a = $atan2((k / 2 ? high[1] : low[1]) - ct, (k % 2 ? high[0] : low[0]) - cs) - toward;
      while (a > 3.14159265) a -= 6.2831853;
      while (a < -3.14159265) a += 6.2831853;
      if ((a < 0.0 ? -a : a) > span) span = a < 0.0 ? -a : a;
    end
    if (variant == 0) begin
      span = span + uniform(0.001, 0.01);
      ring(cs, ct, toward - span, 2.0 * span, $urandom_range(3, 6), low, high, 1.0, 1.01, s, t);
    end else begin
      span = span + 0.2;
      ring(cs, ct, toward - span, 2.0 * span, $urandom_range(4, 7), low, high, 1.5, 4.5, s, t);
    end
    list.delete();
    list.push_back(
        vertex_at(scene, c, m, cs, ct, variant == 0 ? spread(m) : uniform(0.5, 2.0), variant == 2));
    foreach (s[i])
    list.push_back(vertex_at(scene, c, m, s[i], t[i], variant == 0 ? spread(m) : uniform(0.5, 2.0)
                   ));
  endfunction

  // Grid lines through sample points of the target and beyond the guard band
  // in the identity chart, with inner vertices scaled by powers of two so that
  // they stay exact. A tilted grid runs past the horizon, with one line on it.
  static function void grid(fsn_tb_scene scene, mesh_t m, bit tilt, output ref_vertex_t list[$]);
    chart_t c = tilt ? tilted(uniform(0.17, 0.52), uniform(0.0, 6.283)) : tilted(0.0, 0.0);
    real g = guard();
    real lines[2][$];
    real low[2], high[2];
    ref_vertex_t v[][];
    target_box(c, low, high);
    for (int axis = 0; axis < 2; axis++) begin
      if (tilt) begin
        lines[axis].push_back(low[axis] - uniform(1.0, 4.0));
        for (int i = 0; i < 3; i++)
        lines[axis].push_back(low[axis] + (high[axis] - low[axis]) * (i + uniform(0.2, 0.8)) / 3);
        lines[axis].push_back(high[axis] + uniform(1.0, 4.0));
        if (axis == 0 && c.horizon > lines[0][$]) lines[0].push_back(c.horizon);
        if (axis == 0) lines[0].push_back(lines[0][$] + uniform(0.5, 3.0));
      end else begin
        lines[axis].push_back(-g * (1.0 + 2.0 ** (-uniform(4.0, 20.0))));
        lines[axis].push_back(-uniform(2.0, g / 2));
        for (int p = $urandom_range(0, 7); p < size; p += $urandom_range(6, 12))
        lines[axis].push_back(ndc_of_pixel(p + 0.5 + SAMPLE_DX[$urandom_range(0, 3)] / 256.0));
        lines[axis].push_back(uniform(2.0, g / 2));
        lines[axis].push_back(g * (1.0 + 2.0 ** (-uniform(4.0, 20.0))));
      end
    end
    v = new[lines[0].size()];
    foreach (v[i]) begin
      v[i] = new[lines[1].size()];
      foreach (v[i][j]) begin
        bit  outer = i == 0 || j == 0 || i == lines[0].size() - 1 || j == lines[1].size() - 1;
        bit  on_horizon = tilt && lines[0][i] == c.horizon;
        real scale = tilt ? uniform(0.5, 2.0) : outer ? spread(m) : 2.0 ** $urandom_range(0, 4);
        v[i][j] = vertex_at(scene, c, m, lines[0][i], lines[1][j], scale, on_horizon);
      end
    end
    list.delete();
    for (int i = 0; i + 1 < lines[0].size(); i++) begin
      for (int j = 0; j + 1 < lines[1].size(); j++) begin
        ref_vertex_t a = v[i][j], b = v[i+1][j], d = v[i+1][j+1], e = v[i][j+1];
        if ($urandom_range(0, 1)) begin
          list.push_back(a);
          list.push_back(b);
          list.push_back(d);
          list.push_back(a);
          list.push_back(d);
          list.push_back(e);
        end else begin
          list.push_back(a);
          list.push_back(b);
          list.push_back(e);
          list.push_back(b);
          list.push_back(d);
          list.push_back(e);
        end
      end
    end
  endfunction

  // A corner ring found by the campaign on the 32 x 32 target, center first.
  // Its lower left rim vertex lies just outside the guard-band corner, and its
  // two neighbours on the rim are scaled some 2^14 times above it.
  static function void kept_ring(fsn_tb_scene scene, output ref_vertex_t list[$]);
    logic [31:0] ring[9][4] = '{
        '{32'hc0aa0000, 32'hc01c0000, 32'h4082f1e8, 32'h41000000},
        '{32'h456582ec, 32'hc4fd3bd5, 32'h4248655d, 32'h42c4c025},
        '{32'h448b2b32, 32'h448a8230, 32'h3f61c4de, 32'h400a0e32},
        '{32'h3ed2ecc1, 32'h3f287495, 32'h3b31fddc, 32'h3bb4b870},
        '{32'hc204edf7, 32'h4204cca9, 32'h3d0a1097, 32'h3d84cbe0},
        '{32'hc6b48f62, 32'hc65842d6, 32'h427a88b1, 32'h42e6428f},
        '{32'hc0766fe0, 32'hc0765d66, 32'h3b9714d5, 32'h3bf64b5e},
        '{32'hc5f194ef, 32'hc70ed14f, 32'h42c72b75, 32'h433a90b0},
        '{32'h415a7620, 32'hc15a8eb0, 32'h3c5bcad2, 32'h3cda7605}
    };
    list.delete();
    foreach (ring[i]) begin
      ref_vertex_t v = scene.clip_vertex(0.0, 0.0, 0.0, 1.0);
      {v.x, v.y, v.z, v.w} = {ring[i][0], ring[i][1], ring[i][2], ring[i][3]};
      list.push_back(v);
    end
    list.push_back(list[1]);
  endfunction

  static function fsn_state_t state_of();
    fsn_state_t st = '0;
    st.viewport_width = size;
    st.viewport_height = size;
    st.depth_near = 32'h0;
    st.depth_far = 32'h3F80_0000;
    return st;
  endfunction

  // Path of every triangle through the model's clipper, in the order that
  // assembly sends it, with the provoking vertex first.
  static function int judge(fsn_topology_e topology, ref_vertex_t list[$], bit count,
                            output int cut_into_ears);
    fsn_state_t st = state_of();
    int failed = 0;
    int triangles = topology == TOPO_FAN ? list.size() - 2 : list.size() / 3;
    cut_into_ears = 0;
    for (int k = 0; k < triangles; k++) begin
      ref_vertex_t v[3];
      ref_clip_out_t out;
      string path;
      logic [5:0] shared = '1;
      bit clip = 0;
      if (topology == TOPO_FAN) v = '{list[k+1], list[k+2], list[0]};
      else v = '{list[3*k], list[3*k+1], list[3*k+2]};
      foreach (v[i]) begin
        shared &= fsn_ref_model::outcodes(v[i]);
        clip |= fsn_ref_model::needs_clip(v[i], st);
      end
      if (shared != 0) path = "frustum cull";
      else if (!clip) path = "no clip";
      else begin
        out = fsn_ref_clipper::clip(v, st);
        path = out.result != CLIP_SENT ? "clipped away" : out.ears_failed ? "no ear qualifies" :
            out.last_left_out ? "last three left out" : out.ears ? "ears" : "fan";
        if (out.ears_failed || out.last_left_out) failed++;
        if (out.ears) cut_into_ears++;
      end
      if (count) paths[path] = paths.exists(path) ? paths[path] + 1 : 1;
    end
    return failed;
  endfunction

  // vertices of a mesh by where they lie, each counted once
  static function void tally(ref_vertex_t list[$]);
    bit seen[logic [31:0]];
    real g = guard();
    foreach (list[i]) begin
      real x = f32_to_real(list[i].x), y = f32_to_real(list[i].y), w = f32_to_real(list[i].w);
      real ax = x < 0.0 ? -x : x, ay = y < 0.0 ? -y : y;
      if (seen.exists(list[i].handle)) continue;
      seen[list[i].handle] = 1;
      if (list[i].w[30:0] == 0) at_horizon++;
      else if (w < 0.0) behind++;
      else if (ax > g * w && ay > g * w && ax < 1.0625 * g * w && ay < 1.0625 * g * w)
        near_corner++;
      else if (ax > g * w || ay > g * w) past_guard++;
    end
  endfunction

  static function void add_mesh(fsn_tb_scene scene, mesh_t m, fsn_topology_e topology,
                                ref_vertex_t list[$]);
    int cut_into_ears;
    m.incomplete = judge(topology, list, 1, cut_into_ears);
    tally(list);
    m.draw_id = scene.draw(topology, list);
    meshes.push_back(m);
  endfunction

  // Three passes: fans from a guard-band corner, some chosen among those with
  // a polygon cut incompletely, then the other fans, then the grids.
  // Corner rings whose depth stays in range are chosen among those with two
  // or more polygons cut into ears.
  // Every second mesh of a kind has a depth plane that crosses the near and
  // far planes inside the target.
  static task scene(fsn_tb_env e, fsn_tb_scene s, int count, int failing, int tries);
    int found = 0, plain = 0, first;
    s.begin_pass(size, size);
    s.add(depth_packet(1, 1, CMP_ALWAYS, 0, 0));
    for (int attempt = 0; attempt < tries && found + plain < count + failing; attempt++) begin
      ref_vertex_t list[$];
      mesh_t m = plane(0, attempt % 2);
      int failed, cut_into_ears;
      fan_outside(s, m, 0, list);
      candidates++;
      if (candidates % 16 == 0) @(posedge e.vif.clk);
      failed = judge(TOPO_FAN, list, 0, cut_into_ears);
      if (failed > 0 && found < failing) found++;
      else if (failed == 0 && plain < count) plain++;
      else continue;
      add_mesh(s, m, TOPO_FAN, list);
    end
    if (size == 32) begin
      ref_vertex_t list[$];
      mesh_t m = plane(6, 0);
      m.alpha = 0.0;
      m.beta  = 0.0;
      m.gamma = 0.511;
      kept_ring(s, list);
      add_mesh(s, m, TOPO_FAN, list);
    end
    s.end_pass();
    $display("corner fans: %0d kept of %0d candidates, %0d with a polygon cut incompletely",
             found + plain, candidates, found);

    s.begin_pass(size, size);
    s.add(depth_packet(1, 1, CMP_ALWAYS, 0, 0));
    first = candidates;
    for (int i = 0; i < count; i++) begin
      ref_vertex_t list[$];
      mesh_t m;
      for (int attempt = 0; attempt < tries; attempt++) begin
        int cut_into_ears;
        m = plane(1, i % 2);
        corner_fan(s, m, list);
        candidates++;
        if (candidates % 16 == 0) @(posedge e.vif.clk);
        void'(judge(TOPO_FAN, list, 0, cut_into_ears));
        if (m.crossing || cut_into_ears >= 2) break;
      end
      add_mesh(s, m, TOPO_FAN, list);
      m = plane(2, (i + 1) % 2);
      fan_inside(s, m, list);
      add_mesh(s, m, TOPO_FAN, list);
      for (int variant = 1; variant < 3; variant++) begin
        m = plane(3, (i + variant) % 2);
        fan_outside(s, m, variant, list);
        add_mesh(s, m, TOPO_FAN, list);
      end
    end
    s.end_pass();
    $display("corner rings: %0d candidates", candidates - first);

    s.begin_pass(size, size);
    s.add(depth_packet(1, 1, CMP_ALWAYS, 0, 0));
    for (int i = 0; i < count; i++) begin
      for (int tilt = 0; tilt < 2; tilt++) begin
        ref_vertex_t list[$];
        mesh_t m = plane(4 + tilt, (i + tilt) % 2);
        grid(s, m, tilt, list);
        add_mesh(s, m, TOPO_LIST, list);
      end
    end
    s.end_pass();
  endtask

  static function string key_of(int draw_id, int px, int py, int sample);
    return $sformatf("%0d:%0d:%0d:%0d", draw_id, px, py, sample);
  endfunction

  // signed winding of the target's samples round one snapped outline, counterclockwise positive
  static function void winding_of(ref_outline outline, ref int winding[string]);
    int n = outline.x.size();
    for (int j = 1; j + 1 < n; j++) begin
      longint x[3] = '{outline.x[0], outline.x[j], outline.x[j+1]};
      longint y[3] = '{outline.y[0], outline.y[j], outline.y[j+1]};
      longint area = fsn_ref_model::edge_value(x[0], y[0], x[1], y[1], x[2], y[2]);
      if (area == 0) continue;
      for (int py = 0; py < size; py++) begin
        for (int px = 0; px < size; px++) begin
          for (int k = 0; k < 4; k++) begin
            longint sx = 256 * px + 128 + SAMPLE_DX[k], sy = 256 * py + 128 + SAMPLE_DY[k];
            string key;
            if (!fsn_ref_model::sample_covered(x, y, sx, sy)) continue;
            key = key_of(outline.draw_id, px, py, k);
            winding[key] = (winding.exists(key) ? winding[key] : 0) + (area > 0 ? 1 : -1);
          end
        end
      end
    end
  endfunction

  // Every sample of the target, per mesh: the count of dispatched coverage
  // bits against the model's quads, the winding of the model's snapped
  // outlines, and the depth plane. Where the plane is more than 1.5 pixels
  // inside the depth range the count must be one, and where it is as far
  // outside, zero. No count may pass one.
  static function void check(fsn_tb_env e, bit campaign = 1);
    int dut[string], model[string], winding[string];
    int twice = 0, missed = 0, stray = 0, unequal = 0, unwound = 0, reported = 0;
    bit mesh_of[int];
    foreach (meshes[m]) mesh_of[meshes[m].draw_id] = 1;
    foreach (e.shader.dispatches[i]) begin
      fsn_dispatch_t d = e.shader.dispatches[i].quad;
      if (!mesh_of.exists(int'(d.draw_id))) continue;
      for (int b = 0; b < 16; b++) begin
        string key;
        if (!d.coverage[b]) continue;
        key = key_of(d.draw_id, 2 * d.quad_x + (b / 4) % 2, 2 * d.quad_y + b / 8, b % 4);
        dut[key] = dut.exists(key) ? dut[key] + 1 : 1;
      end
    end
    foreach (e.model.quads[q]) begin
      ref_quad_t quad = e.model.quads[q];
      if (!mesh_of.exists(quad.draw_id)) continue;
      for (int b = 0; b < 16; b++) begin
        string key;
        if (!quad.raster_coverage[b]) continue;
        key = key_of(quad.draw_id, 2 * quad.quad_x + (b / 4) % 2, 2 * quad.quad_y + b / 8, b % 4);
        model[key] = model.exists(key) ? model[key] + 1 : 1;
      end
    end
    foreach (e.model.outlines[o])
    if (mesh_of.exists(e.model.outlines[o].draw_id)) winding_of(e.model.outlines[o], winding);

    foreach (meshes[m]) begin
      mesh_t mesh = meshes[m];
      real slope = $sqrt(mesh.alpha * mesh.alpha + mesh.beta * mesh.beta) * 2.0 / size;
      int full = 0;
      for (int py = 0; py < size; py++) begin
        for (int px = 0; px < size; px++) begin
          for (int k = 0; k < 4; k++) begin
            string key = key_of(mesh.draw_id, px, py, k);
            int seen = dut.exists(key) ? dut[key] : 0;
            int expected = model.exists(key) ? model[key] : 0;
            int wound = winding.exists(key) ? winding[key] : 0;
            real u = ndc_of_pixel(px + 0.5 + SAMPLE_DX[k] / 256.0);
            real v = ndc_of_pixel(py + 0.5 + SAMPLE_DY[k] / 256.0);
            real depth = mesh.alpha * u + mesh.beta * v + mesh.gamma;
            bit in_range = depth > 1.5 * slope && depth < 1.0 - 1.5 * slope;
            bit outside = depth < -1.5 * slope || depth > 1.0 + 1.5 * slope;
            string fault = "";
            if (in_range) full++;
            if (seen > 1) begin
              twice++;
              fault = "covered twice";
            end else if (in_range && seen == 0) begin
              missed++;
              fault = "missed";
            end else if (outside && seen != 0) begin
              stray++;
              fault = "covered outside the depth range";
            end else if (seen != expected) begin
              unequal++;
              fault = "covered other than by the model";
            end else if (seen != wound) begin
              unwound++;
              fault = "covered other than its outlines wind";
            end
            if (fault == "" || reported >= 20) continue;
            reported++;
            $display(
                "mesh %0d (%s, draw %0d, %0d polygons cut incompletely): sample (%0d, %0d) %0d %s: %0d times, model %0d, winding %0d, z %f",
                m, KINDS[mesh.kind], mesh.draw_id, mesh.incomplete, px, py, k, fault, seen,
                expected, wound, depth);
          end
        end
      end
      if (full == 0 && !mesh.crossing)
        e.fail($sformatf("mesh %0d has no sample inside its depth range", m));
    end

    foreach (paths[path]) $display("clipper path %s: %0d triangles", path, paths[path]);
    $display(
        "%0d meshes, %0d vertices behind the eye, %0d at w = 0, %0d past the guard band, %0d just outside its corners",
        meshes.size(), behind, at_horizon, past_guard, near_corner);
    if (twice > 0) e.fail($sformatf("%0d samples covered twice by one mesh", twice));
    if (missed > 0)
      e.fail($sformatf("%0d samples inside the depth range missed by a mesh", missed));
    if (stray > 0) e.fail($sformatf("%0d samples covered outside the depth range", stray));
    if (unequal > 0) e.fail($sformatf("%0d samples whose count differs from the model", unequal));
    if (unwound > 0)
      e.fail($sformatf("%0d samples covered other than the snapped outlines wind", unwound));
    if (!campaign) return;
    if (!paths.exists("no ear qualifies") && !paths.exists("last three left out"))
      e.fail("no polygon of the campaign was cut incompletely");
    if (!paths.exists("no ear qualifies"))
      $display("no polygon of the campaign reached the cut where no ear qualifies");
    if (behind == 0 || at_horizon == 0) e.fail("no vertex behind the eye or at w = 0");
  endfunction

  // The kept corner ring alone, on its 32 x 32 target. Every sample must be covered exactly once.
  static task corner_ring(fsn_tb_env e);
    fsn_tb_scene s = new();
    ref_vertex_t list[$];
    mesh_t m = plane(6, 0);
    int partials, primitive_entries;
    size = 32;
    m.alpha = 0.0;
    m.beta = 0.0;
    m.gamma = 0.511;
    s.begin_pass(size, size);
    s.add(depth_packet(1, 1, CMP_ALWAYS, 0, 0));
    kept_ring(s, list);
    add_mesh(s, m, TOPO_FAN, list);
    s.end_pass();
    fsn_tb_tests::begin_stream(e, s);
    fsn_tb_tests::finish_stream(e, partials, primitive_entries);
    check(e, 0);
  endtask

  static task run(fsn_tb_env e);
    fsn_tb_scene s = new();
    int partials, primitive_entries;
    int count = 1, failing = 1, tries = 2000;
    void'($value$plusargs("MESHES=%d", count));
    void'($value$plusargs("FAILING=%d", failing));
    void'($value$plusargs("TRIES=%d", tries));
    void'($value$plusargs("SIZE=%d", size));
    if (e.watchdog_cycles < 2000000) e.watchdog_cycles = 2000000;
    scene(e, s, count, failing, tries);
    fsn_tb_tests::begin_stream(e, s);
    fsn_tb_tests::finish_stream(e, partials, primitive_entries);
    check(e);
  endtask

endclass
