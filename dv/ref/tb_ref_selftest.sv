module tb_ref_selftest;

  import fsn_pkg::*;
  import fsn_ref_fp_pkg::*;
  import fsn_ref_pkg::*;
  import fsn_tb_cmd_pkg::*;

  int errors;
  int checks;

  // the surfaces that a pass leaves at zero, each in a slot of its own, so that no two overlap
  function automatic fsn_pass_t apart(fsn_pass_t d);
    for (int t = 0; t < 4; t++) begin
      if (d.target[t].signature_base == '0)
        d.target[t].signature_base = addr_t'(40'h10_0000_0000 + 40'h1000_0000 * t);
      if (d.target[t].spill_base == '0)
        d.target[t].spill_base = addr_t'(40'h20_0000_0000 + 40'h1000_0000 * t);
    end
    for (int t = 0; t < 4; t++) begin
      if (d.target[t].base == '0) d.target[t].base = addr_t'(40'h40_0000_0000 + 40'h1000_0000 * t);
    end
    if (d.depth_spill_base == '0) d.depth_spill_base = addr_t'(40'h30_0000_0000);
    if (d.header_base == '0) d.header_base = addr_t'(40'h50_0000_0000);
    return d;
  endfunction

  task automatic check(bit ok, string what);
    checks++;
    if (!ok) begin
      errors++;
      if (errors < 30) $display("MISMATCH %s", what);
    end
  endtask

  // softfloatpy vectors
  task automatic run_vectors(string path);
    int fd = $fopen(path, "r");
    string line, op;
    logic [31:0] a, b, x, w, z, near, far, xw_exp, zw_exp;
    logic [63:0] expected;
    int vx, width, lines;
    if (fd == 0) begin
      check(0, {"cannot open ", path});
      return;
    end
    while ($fgets(
        line, fd
    )) begin
      if ($sscanf(line, "%s", op) != 1) continue;
      lines++;
      if (op == "vp") begin
        int fields = $sscanf(
            line,
            "%s %h %h %h %h %h %h %h %h %h %h",
            op,
            x,
            w,
            vx,
            width,
            z,
            near,
            far,
            xw_exp,
            zw_exp,
            expected
        );
        logic [31:0] rw, hw, cx, xw, zw;
        longint snap;
        check(fields == 11, {"unparsed line ", line});
        rw   = f32_recip(w);
        hw   = f32_from_scaled(width, -1);
        cx   = f32_from_scaled(2 * vx + width, -1);
        xw   = f32_add(f32_mul(f32_mul(x, rw), hw), cx);
        zw   = f32_add(f32_mul(f32_mul(z, rw), f32_sub(far, near)), near);
        snap = f32_to_fix_rne(xw, 8, 24);
        check(xw == xw_exp, $sformatf("viewport x %h w %h: %h, expected %h", x, w, xw, xw_exp));
        check(zw == zw_exp, $sformatf("viewport z %h w %h: %h, expected %h", z, w, zw, zw_exp));
        check(24'(snap) == expected[23:0], $sformatf(
              "snap %h: %h, expected %h", xw, 24'(snap), expected[23:0]));
        continue;
      end
      if (op == "blend") begin
        check_blend_vector(line);
        continue;
      end
      if (op == "clip" || op == "cut" || op == "proj") begin
        check_clip_vector(line);
        continue;
      end
      if ($sscanf(line, "%s %h %h %h", op, a, b, expected) != 4) begin
        check(0, {"unparsed line ", line});
        continue;
      end
      case (op)
        "add":
        check(f32_add(a, b) == expected[31:0], $sformatf(
              "add %h %h: %h, expected %h", a, b, f32_add(a, b), expected));
        "mul":
        check(f32_mul(a, b) == expected[31:0], $sformatf(
              "mul %h %h: %h, expected %h", a, b, f32_mul(a, b), expected));
        "rcp":
        check(f32_recip(a) == expected[31:0], $sformatf(
              "recip %h: %h, expected %h", a, f32_recip(a), expected));
        "h2f":
        check(f16_to_f32(a[15:0]) == expected[31:0], $sformatf(
              "f16 %h: %h, expected %h", a, f16_to_f32(a[15:0]), expected));
        "f2h":
        check(f32_to_f16(a) == expected[15:0], $sformatf(
              "f32 %h to f16: %h, expected %h", a, f32_to_f16(a), expected));
        "u8":
        check(f16_to_unorm(a[15:0], 255) == expected[31:0], $sformatf(
              "unorm8 %h: %0d, expected %0d", a, f16_to_unorm(a[15:0], 255), expected));
        "z48":
        check(f32_to_unorm_scaled(a, 48) == expected, $sformatf(
              "zfix %h: %h, expected %h", a, f32_to_unorm_scaled(a, 48), expected));
        default: check(0, {"unknown vector ", line});
      endcase
    end
    $fclose(fd);
    check(lines > 1000, $sformatf("only %0d vector lines", lines));
    $display("vectors: %0d lines", lines);
  endtask

  function automatic longint signed_int(string word);
    if (word.len() > 1 && word[0] == "-") return -longint'(word.substr(1, word.len() - 1).atoi());
    return longint'(word.atoi());
  endfunction

  function automatic void split_words(string line, ref string words[$]);
    string word = "";
    words.delete();
    for (int i = 0; i < line.len(); i++) begin
      byte c = line[i];
      if (c == " " || c == "\n" || c == "\t") begin
        if (word.len() > 0) words.push_back(word);
        word = "";
      end else begin
        word = {word, string'(c)};
      end
    end
    if (word.len() > 0) words.push_back(word);
  endfunction

  // clipper and polygon cut against the independent script
  task automatic check_clip_vector(string line);
    string words[$];
    ref_clip_out_t got;
    int at = 1, sent, sign, ears, count;
    string what;
    split_words(line, words);
    if (words[0] == "proj") begin
      check_projection_vector(line, words);
      return;
    end
    if (words[0] == "clip") begin
      ref_vertex_t v[3];
      fsn_state_t st = '0;
      if (words.size() < 23) begin
        check(0, {"unparsed line ", line});
        return;
      end
      st.viewport_x = 14'(words[1].atohex());
      st.viewport_y = 14'(words[2].atohex());
      st.viewport_width = 14'(words[3].atohex());
      st.viewport_height = 14'(words[4].atohex());
      st.depth_near = words[5].atohex();
      st.depth_far = words[6].atohex();
      at = 7;
      for (int i = 0; i < 3; i++) begin
        v[i].x = words[at++].atohex();
        v[i].y = words[at++].atohex();
        v[i].z = words[at++].atohex();
        v[i].w = words[at++].atohex();
        v[i].handle = i;
      end
      got  = fsn_ref_clipper::clip(v, st);
      what = $sformatf("clip %s %s %s %s", words[7], words[8], words[9], words[10]);
    end else begin
      ref_snap_vertex_t points[$];
      int n = signed_int(words[1]);
      at = 2;
      for (int i = 0; i < n; i++) begin
        ref_snap_vertex_t p;
        p.x = signed_int(words[at++]);
        p.y = signed_int(words[at++]);
        p.z = 0;
        p.inv_w = 0;
        p.bary = '{0, 0};
        points.push_back(p);
      end
      fsn_ref_clipper::cut(points, got);
      what = $sformatf("cut of %0d vertices from %s %s", n, words[2], words[3]);
    end
    sent  = signed_int(words[at++]);
    sign  = signed_int(words[at++]);
    ears  = signed_int(words[at++]);
    count = signed_int(words[at++]);
    check(
        (got.result == CLIP_SENT) == (sent == 1) && got.area_sign == sign &&
              got.ears_failed == ears && got.triangles.size() == count,
        $sformatf(
        "%s: sent %0d sign %0d ears failed %0d, %0d triangles, expected %0d %0d %0d %0d",
        what,
        got.result == CLIP_SENT,
        got.area_sign,
        got.ears_failed,
        got.triangles.size(),
        sent,
        sign,
        ears,
        count
        ));
    if (got.triangles.size() != count) return;
    foreach (got.triangles[k]) begin
      for (int i = 0; i < 3; i++) begin
        ref_snap_vertex_t p = got.triangles[k].v[i];
        bit same = p.x == signed_int(words[at]) && p.y == signed_int(words[at+1]);
        at += 2;
        if (words[0] == "clip") begin
          same = same && p.z == words[at].atohex() && p.inv_w == words[at+1].atohex() &&
              p.bary[0] == words[at+2].atohex() && p.bary[1] == words[at+3].atohex();
          at += 4;
        end
        check(same, $sformatf(
              "%s: triangle %0d vertex %0d (%0d, %0d) z %h rw %h bary %h %h",
              what,
              k,
              i,
              p.x,
              p.y,
              p.z,
              p.inv_w,
              p.bary[0],
              p.bary[1]
              ));
      end
    end
    check(at == words.size(), $sformatf("%s: %0d words, %0d read", what, words.size(), at));
  endtask

  // an unclipped triangle, clamped to the guard band past a viewport beyond 8192
  task automatic check_projection_vector(string line, string words[$]);
    ref_vertex_t v[3];
    ref_sub_triangle_t got;
    fsn_state_t st = '0;
    bit clamped;
    int at = 7;
    if (words.size() != 38) begin
      check(0, {"unparsed line ", line});
      return;
    end
    st.viewport_x = 14'(words[1].atohex());
    st.viewport_y = 14'(words[2].atohex());
    st.viewport_width = 14'(words[3].atohex());
    st.viewport_height = 14'(words[4].atohex());
    st.depth_near = words[5].atohex();
    st.depth_far = words[6].atohex();
    for (int i = 0; i < 3; i++) begin
      v[i].x = words[at++].atohex();
      v[i].y = words[at++].atohex();
      v[i].z = words[at++].atohex();
      v[i].w = words[at++].atohex();
      v[i].handle = i;
    end
    clamped = fsn_ref_clipper::project(v, st, got);
    check(clamped == (words[at++] == "1"), $sformatf(
          "projection %s %s %s: clamped %0d", words[7], words[11], words[15], clamped));
    for (int i = 0; i < 3; i++) begin
      ref_snap_vertex_t p = got.v[i];
      bit same = p.x == signed_int(words[at]) && p.y == signed_int(words[at+1]);
      same = same && p.z == words[at+2].atohex() && p.inv_w == words[at+3].atohex();
      same = same && p.bary[0] == words[at+4].atohex() && p.bary[1] == words[at+5].atohex();
      check(same, $sformatf(
            "projection %s %s %s: vertex %0d (%0d, %0d) z %h rw %h bary %h %h",
            words[7],
            words[11],
            words[15],
            i,
            p.x,
            p.y,
            p.z,
            p.inv_w,
            p.bary[0],
            p.bary[1]
            ));
      at += 6;
    end
  endtask

  // one blended sample against the independent script
  task automatic check_blend_vector(string line);
    string words[$];
    fsn_blend_target_t b = '0;
    logic [31:0] constant[4];
    logic [15:0] h[4];
    logic [63:0] stored, expected, got;
    fsn_color_format_e format;
    int dither;
    split_words(line, words);
    if (words.size() != 19) begin
      check(0, {"unparsed line ", line});
      return;
    end
    format = fsn_color_format_e'(words[1].atoi());
    b.enable = 1;
    b.eq_rgb = fsn_blend_eq_e'(words[2].atoi());
    b.eq_alpha = fsn_blend_eq_e'(words[3].atoi());
    b.src_rgb = fsn_blend_factor_e'(words[4].atoi());
    b.dst_rgb = fsn_blend_factor_e'(words[5].atoi());
    b.src_alpha = fsn_blend_factor_e'(words[6].atoi());
    b.dst_alpha = fsn_blend_factor_e'(words[7].atoi());
    b.write_mask = 4'hF;
    for (int c = 0; c < 4; c++) constant[c] = words[8+c].atohex();
    for (int c = 0; c < 4; c++) h[c] = 16'(words[12+c].atohex());
    stored = 64'(words[16].atohex());
    if (words[16].len() > 8)
      stored = {32'(words[16].substr(0, 7).atohex()), 32'(words[16].substr(8, 15).atohex())};
    dither = int'(signed_int(words[17]));
    expected = {32'(words[18].substr(0, 7).atohex()), 32'(words[18].substr(8, 15).atohex())};
    got = fsn_ref_blend::blend(format, b, constant, h, stored, dither);
    check(got == expected, $sformatf(
          "blend %s %s: %h, expected %h", format.name(), b.eq_rgb.name(), got, expected));
  endtask

  // shared edges, each sample covered exactly once
  task automatic run_fill_rule();
    longint ax[3], ay[3], bx[3], by[3];
    for (int trial = 0; trial < 200; trial++) begin
      longint px = $urandom_range(0, 8) * 256 + (trial % 2 ? 128 : 0);
      longint py = $urandom_range(0, 8) * 256 + (trial % 3 ? 128 : 32);
      longint qx = px + $urandom_range(1, 6) * 32 * (trial % 5 == 0 ? 0 : 1);
      longint qy = py + $urandom_range(1, 6) * 32;
      longint ux = px - $urandom_range(64, 900);
      longint uy = py + $urandom_range(0, 900);
      longint vx = qx + $urandom_range(64, 900);
      longint vy = qy - $urandom_range(0, 900);
      if (trial % 7 == 0) begin
        qy = py;
        qx = px + 512;
        uy = py - 300;
        vy = py + 300;
      end
      ax = '{px, qx, ux};
      ay = '{py, qy, uy};
      bx = '{qx, px, vx};
      by = '{qy, py, vy};
      if (fsn_ref_model::edge_value(px, py, qx, qy, ux, uy) == 0) continue;
      if (fsn_ref_model::edge_value(px, py, qx, qy, vx, vy) == 0) continue;
      if ((fsn_ref_model::edge_value(
              px, py, qx, qy, ux, uy
          ) > 0) == (fsn_ref_model::edge_value(
              px, py, qx, qy, vx, vy
          ) > 0))
        continue;
      for (longint sy = py - 1024; sy <= py + 1024; sy += 16) begin
        for (longint sx = px - 1024; sx <= px + 1024; sx += 16) begin
          bit on_edge = fsn_ref_model::edge_value(px, py, qx, qy, sx, sy) == 0;
          bit in_a = fsn_ref_model::sample_covered(ax, ay, sx, sy);
          bit in_b = fsn_ref_model::sample_covered(bx, by, sx, sy);
          bit strictly_between = on_edge && (sx - px) * (sx - qx) + (sy - py) * (sy - qy) < 0;
          if (strictly_between)
            check(in_a != in_b, $sformatf(
                  "shared edge sample (%0d, %0d) covered %0d times", sx, sy, in_a + in_b));
          else check(!(in_a && in_b), $sformatf("sample (%0d, %0d) covered twice", sx, sy));
        end
      end
    end
  endtask

  // planes: the depth plane hits its vertex values, barycentrics stay inside the bound
  task automatic run_planes();
    for (int trial = 0; trial < 300; trial++) begin
      longint x[3], y[3];
      logic [31:0] z[3], inv_w[3], bary[3][2];
      real w[3], w_min, w_max;
      fsn_ref_planes planes;
      longint area;
      for (int i = 0; i < 3; i++) begin
        x[i] = $urandom_range(0, 64 * 256);
        y[i] = $urandom_range(0, 64 * 256);
        z[i] = $urandom_range(0, 32'h3F80_0000);
        w[i] = 0.25 + real'($urandom_range(0, 4000)) / 100.0;
        inv_w[i] = f32_recip(real_to_f32(w[i]));
        bary[i] = '{0, 0};
      end
      bary[1][0] = 32'h3F80_0000;
      bary[2][1] = 32'h3F80_0000;
      area = fsn_ref_model::edge_value(x[0], y[0], x[1], y[1], x[2], y[2]);
      if (area == 0 || (area < 0 ? -area : area) < 4096) continue;
      planes = new(x, y);
      planes.set_depth(z);
      planes.set_perspective(inv_w, bary);
      check(planes.depth_at(x[0], y[0]) == f32_to_unorm_scaled(z[0], 48), $sformatf(
            "depth plane at vertex 0: %h, expected %h",
            planes.depth_at(
                x[0], y[0]
            ),
            f32_to_unorm_scaled(
                z[0], 48
            )
            ));
      w_min = w[0];
      w_max = w[0];
      foreach (w[i]) begin
        if (w[i] < w_min) w_min = w[i];
        if (w[i] > w_max) w_max = w[i];
      end
      for (int k = 0; k < 40; k++) begin
        longint cx = 256 * $urandom_range(0, 63) + 128, cy = 256 * $urandom_range(0, 63) + 128;
        real lambda[3], num[2], den, b64;
        logic [31:0] iw, bw[2], b[2];
        bit in_triangle = 1;
        for (int i = 0; i < 3; i++) begin
          int j = (i + 1) % 3, m = (i + 2) % 3;
          lambda[i] = real'(fsn_ref_model::edge_value(x[j], y[j], x[m], y[m], cx, cy)) /
              real'(area);
          if (lambda[i] < 0.0) in_triangle = 0;
        end
        if (!in_triangle) continue;
        den = 0.0;
        num = '{0.0, 0.0};
        for (int i = 0; i < 3; i++) begin
          den += lambda[i] * f32_to_real(inv_w[i]);
          for (int kk = 0; kk < 2; kk++)
          num[kk] += lambda[i] * f32_to_real(bary[i][kk]) * f32_to_real(inv_w[i]);
        end
        planes.interp_at(cx, cy, iw, bw, b);
        for (int kk = 0; kk < 2; kk++) begin
          real got = f32_to_real(b[kk]);
          real bound;
          b64   = num[kk] / den;
          bound = (2.0 ** -21) * (b64 < 0.0 ? -b64 : b64) + (2.0 ** -37) * (w_max / w_min);
          check((got - b64 < 0.0 ? b64 - got : got - b64) <= bound, $sformatf(
                "barycentric %0d at (%0d, %0d): %h, float64 %e", kk, cx, cy, b[kk], b64));
        end
      end
    end
  endtask

  function automatic logic [31:0] real_to_f32(real value);
    longint scaled = longint'(value * 1024.0 * 1024.0);
    return f32_from_scaled(scaled, -20);
  endfunction

  // one pass through the command words
  task automatic run_model_pass();
    fsn_ref_model model = new();
    fsn_pass_t d = '0;
    fsn_packet packets[$];
    fsn_blend_target_t blend = '0;
    fsn_stencil_state_t stencil = '0;
    ref_vertex_t v;
    logic [7:0] bytes[longint];
    logic [31:0] corners_x[4] = '{32'hBF80_0000, 32'h3F80_0000, 32'hBF80_0000, 32'h3F80_0000};
    logic [31:0] corners_y[4] = '{32'hBF80_0000, 32'hBF80_0000, 32'h3F80_0000, 32'h3F80_0000};
    int covered;
    int updates[int];
    d.target_enable = 4'b0001;
    d.width = 6;
    d.height = 5;
    d.depth_clear = 32'h00FF_FFFF;
    d.header_base = 40'h10_0000;
    d.target[0].base = 40'h20_0000;
    d.target[0].pitch = 32;
    d.target[0].clear_value = 64'h1122_3344;
    packets.push_back(pass_begin_packet(apart(d)));
    packets.push_back(viewport_packet(0, 0, 6, 5, 32'h0, 32'h3F80_0000));
    packets.push_back(scissor_packet(0, 0, 0, 8192, 8192));
    packets.push_back(raster_packet(CULL_NONE, 1, 0));
    packets.push_back(depth_packet(1, 1, CMP_LESS, 1, 0));
    packets.push_back(stencil_packet(stencil));
    blend.write_mask = 4'hF;
    packets.push_back(blend_target_packet(0, blend));
    packets.push_back(draw_packet(TOPO_STRIP, 0, 0, 0, 16'd7, 16'd3, 4));
    packets.push_back(pass_end_packet());
    foreach (packets[p])
      foreach (packets[p].data[i]) model.push_word(packets[p].data[i], packets[p].last[i], 0);
    for (int i = 0; i < 4; i++) begin
      v.x = corners_x[i];
      v.y = corners_y[i];
      v.z = 32'h3F00_0000;
      v.w = 32'h3F80_0000;
      v.handle = 32'h100 + i;
      v.last = i == 3;
      v.seq = 7;
      model.push_vertex(v, 0);
    end
    model.finish();
    check(model.expected_errors.size() == 0, "errors from a clean pass");
    check(model.passes.size() == 1 && !model.passes[0].aborted, "one clean pass");
    check(model.counts.assembled == 2, $sformatf("%0d triangles", model.counts.assembled));
    covered = 0;
    foreach (model.passes[0].log[i]) updates[model.passes[0].log[i].sample_key]++;
    foreach (updates[key]) begin
      covered++;
      check(updates[key] == 1, $sformatf("sample %0d updated %0d times", key, updates[key]));
    end
    check(covered == 6 * 5 * 4, $sformatf("%0d samples updated", covered));
    for (int y = 0; y < 5; y++) begin
      for (int x = 0; x < 6; x++) begin
        for (int s = 0; s < 4; s++) begin
          ref_update_q log = model.sample_updates(0, x, y, s);
          int key = (y * 6 + x) * 4 + s;
          check(log.size() == 1, $sformatf(
                "sample (%0d, %0d, %0d) has %0d records", x, y, s, log.size()));
          if (log.size() != 1) continue;
          check(
              log[0].draw_id == 3 && log[0].triangle inside {0, 1} && log[0].depth_write &&
                    log[0].color_write && !log[0].stencil_write &&
                    log[0].depth == model.passes[0].depth[key] &&
                    log[0].color[0] == model.passes[0].color[0][key],
              $sformatf("record of sample (%0d, %0d, %0d)", x, y, s));
        end
      end
    end
    check(model.passes[0].depth[0] == 32'h0080_0000, $sformatf(
          "depth %h at z 0.5", model.passes[0].depth[0]));
    model.target_bytes(model.passes[0], 0, bytes);
    check(bytes.size() == 6 * 5 * 4, $sformatf("%0d target bytes", bytes.size()));
  endtask

  // malformed words give the ranked error with the packet position
  task automatic run_model_errors();
    fsn_ref_model model = new();
    fsn_pass_t d = '0;
    fsn_packet packets[$];
    fsn_packet bad;
    d.target_enable = 4'b0001;
    d.width = 16;
    d.height = 16;
    d.target[0].pitch = 64;
    packets.push_back(pass_begin_packet(apart(d)));
    bad = depth_packet(1, 1, CMP_LESS, 1, 0);
    bad.data[0][40] = 1;
    packets.push_back(bad);
    packets.push_back(draw_packet(TOPO_LIST, 0, 0, 0, 1, 1, 3));
    packets.push_back(pass_end_packet());
    bad = viewport_packet(0, 0, 0, 16, 32'h0, 32'h3F80_0000);
    packets.push_back(pass_begin_packet(apart(d)));
    packets.push_back(bad);
    packets.push_back(pass_end_packet());
    packets.push_back(pass_begin_packet(apart(d)));
    packets.push_back(pass_end_packet());
    bad = scissor_packet(1, 0, 0, 4, 4);
    cut_at(bad, 0);
    packets.push_back(bad);
    bad = draw_packet(TOPO_LIST, 0, 0, 0, 2, 2, 3);
    packets.push_back(bad);
    foreach (packets[p])
      foreach (packets[p].data[i]) model.push_word(packets[p].data[i], packets[p].last[i], 0);
    check(model.expected_errors.size() == 3, $sformatf(
          "%0d errors, expected 3", model.expected_errors.size()));
    if (model.expected_errors.size() == 3) begin
      check(
          model.expected_errors[0].code == ERR_RESERVED &&
            model.expected_errors[0].info == {8'd0, 32'd1} && model.expected_errors[0].abort,
          "reserved bit in DEPTH");
      check(
          model.expected_errors[1].code == ERR_RANGE &&
            model.expected_errors[1].info == {8'd1, 32'd5},
          "viewport width zero");
      check(
          model.expected_errors[2].code == ERR_LENGTH &&
            model.expected_errors[2].info == {8'd0, 32'd9} && !model.expected_errors[2].abort,
          "SCISSOR cut to its header between passes");
    end
    check(
        model.passes.size() == 3 && model.passes[0].aborted && model.passes[1].aborted &&
          !model.passes[2].aborted && model.passes[2].ended,
        "two passes aborted, one ended");
  endtask

  // pool errors are allowed any number of times on small pools only
  task automatic run_model_pool(int unsigned chunks, bit overflow, bit one_primitive);
    fsn_ref_model model = new();
    fsn_pass_t d = '0;
    fsn_packet packets[$];
    fsn_blend_target_t blend = '0;
    ref_vertex_t v;
    bit seen_overflow = 0, seen_primitive = 0;
    logic [31:0] corners_x[3] = '{32'hBF80_0000, 32'h3F80_0000, 32'hBF80_0000};
    logic [31:0] corners_y[3] = '{32'hBF80_0000, 32'hBF80_0000, 32'h3F80_0000};
    model.pool_chunks = chunks;
    model.tile_size = 16;
    d.target_enable = 4'b0001;
    d.width = 200;
    d.height = 200;
    d.target[0].pitch = 800;
    packets.push_back(pass_begin_packet(apart(d)));
    packets.push_back(viewport_packet(0, 0, 200, 200, 32'h0, 32'h3F80_0000));
    packets.push_back(raster_packet(CULL_NONE, 1, 0));
    blend.write_mask = 4'hF;
    packets.push_back(blend_target_packet(0, blend));
    packets.push_back(draw_packet(TOPO_LIST, 0, 0, 0, 16'd5, 16'd5, 3));
    packets.push_back(pass_end_packet());
    foreach (packets[p])
      foreach (packets[p].data[i]) model.push_word(packets[p].data[i], packets[p].last[i], 0);
    for (int i = 0; i < 3; i++) begin
      v.x = corners_x[i];
      v.y = corners_y[i];
      v.z = 32'h3F00_0000;
      v.w = 32'h3F80_0000;
      v.handle = i;
      v.last = i == 2;
      v.seq = 5;
      model.push_vertex(v, 0);
    end
    model.finish();
    foreach (model.expected_errors[i]) begin
      ref_err_t e = model.expected_errors[i];
      check(e.repeats && e.optional && !e.abort, $sformatf("pool entry %s", e.code.name()));
      if (e.code == ERR_POOL_OVERFLOW) seen_overflow = 1;
      if (e.code == ERR_POOL_PRIMITIVE) seen_primitive = 1;
    end
    check(seen_overflow == overflow && seen_primitive == one_primitive, $sformatf(
          "pool of %0d chunks: overflow %0d primitive %0d, expected %0d %0d (bound %0d chunks)",
          chunks,
          seen_overflow,
          seen_primitive,
          overflow,
          one_primitive,
          model.passes[0].buffer_chunks
          ));
    check(model.passes[0].tile_entries == 13 * 13, $sformatf(
          "%0d tile entries", model.passes[0].tile_entries));
    check(model.epochs_exact() == !(overflow || one_primitive), "epochs exact");
  endtask

  // a triangle behind the eye at one vertex: sub-triangles cover each sample
  // once and their barycentrics match the original triangle's
  task automatic run_model_clip();
    fsn_ref_model model = new();
    fsn_pass_t d = '0;
    fsn_packet packets[$];
    fsn_blend_target_t blend = '0;
    ref_vertex_t v;
    real cx[3] = '{-0.6, 0.8, 0.1}, cy[3] = '{-0.7, -0.3, 0.6}, cz[3] = '{0.3, 0.5, 0.2};
    real cw[3] = '{1.0, 2.0, -0.5};
    int records[int];
    int checked = 0;
    d.target_enable = 4'b0001;
    d.width = 64;
    d.height = 64;
    d.target[0].pitch = 256;
    packets.push_back(pass_begin_packet(apart(d)));
    packets.push_back(viewport_packet(0, 0, 64, 64, 32'h0, 32'h3F80_0000));
    packets.push_back(raster_packet(CULL_NONE, 1, 0));
    blend.write_mask = 4'hF;
    packets.push_back(blend_target_packet(0, blend));
    packets.push_back(draw_packet(TOPO_LIST, 0, 0, 0, 16'd9, 16'd9, 3));
    packets.push_back(pass_end_packet());
    foreach (packets[p])
      foreach (packets[p].data[i]) model.push_word(packets[p].data[i], packets[p].last[i], 0);
    for (int i = 0; i < 3; i++) begin
      v.x = real_to_f32_signed(cx[i]);
      v.y = real_to_f32_signed(cy[i]);
      v.z = real_to_f32_signed(cz[i]);
      v.w = real_to_f32_signed(cw[i]);
      v.handle = 32'h40 + i;
      v.last = i == 2;
      v.seq = 9;
      model.push_vertex(v, 0);
    end
    model.finish();
    check(model.counts.needs_clip == 1 && model.expected_errors.size() == 0, $sformatf(
          "clipped triangle: %0d to the clipper, %0d errors",
          model.counts.needs_clip,
          model.expected_errors.size()
          ));
    check(model.quads.size() > 20, $sformatf("%0d quads of the clipped triangle", model.quads.size()
          ));
    foreach (model.passes[0].log[i]) records[model.passes[0].log[i].sample_key]++;
    foreach (records[key])
      check(records[key] == 1, $sformatf("sample %0d covered %0d times", key, records[key]));
    foreach (model.quads[key]) begin
      ref_quad_t q = model.quads[key];
      check(q.handle == '{32'h40, 32'h41, 32'h42}, {"handles of quad ", key});
      for (int p = 0; p < 4; p++) begin
        real nx = (real'(2 * (2 * q.quad_x + p % 2) + 1) - 64.0) / 64.0;
        real ny = (real'(2 * (2 * q.quad_y + p / 2) + 1) - 64.0) / 64.0;
        real b[3];
        if (!q.inside_triangle[p]) continue;
        original_bary(cx, cy, cw, nx, ny, b);
        for (int k = 0; k < 2; k++) begin
          real got = f32_to_real(q.bary[p][k]);
          check(
              (got - b[k+1] < 0.0 ? b[k+1] - got : got - b[k+1]) < 2.0e-3, $sformatf(
              "quad %s pixel %0d barycentric %0d: %f, original triangle %f", key, p, k, got, b[k+1]
              ));
        end
        checked++;
      end
    end
    check(checked > 50, $sformatf("%0d clipped pixels checked", checked));
  endtask

  // barycentrics in a clip-space triangle of the point seen at (nx, ny)
  function automatic void original_bary(real x[3], real y[3], real w[3], real nx, real ny,
                                        output real b[3]);
    real m[3][3], r[3], det, sum;
    for (int i = 0; i < 3; i++) m[i] = '{x[i], y[i], w[i]};
    det = m[0][0] * (m[1][1] * m[2][2] - m[1][2] * m[2][1]) -
        m[0][1] * (m[1][0] * m[2][2] - m[1][2] * m[2][0]) +
        m[0][2] * (m[1][0] * m[2][1] - m[1][1] * m[2][0]);
    // solve b * M = (nx, ny, 1) up to scale by Cramer's rule on the transpose
    r = '{nx, ny, 1.0};
    for (int k = 0; k < 3; k++) begin
      real t[3][3];
      for (int i = 0; i < 3; i++) for (int j = 0; j < 3; j++) t[i][j] = (i == k) ? r[j] : m[i][j];
      b[k] = (t[0][0] * (t[1][1] * t[2][2] - t[1][2] * t[2][1]) -
              t[0][1] * (t[1][0] * t[2][2] - t[1][2] * t[2][0]) +
              t[0][2] * (t[1][0] * t[2][1] - t[1][1] * t[2][0])) / det;
    end
    sum = b[0] + b[1] + b[2];
    for (int k = 0; k < 3; k++) b[k] = b[k] / sum;
  endfunction

  function automatic logic [31:0] real_to_f32_signed(real value);
    longint scaled = longint'(value * 1024.0 * 1024.0);
    return f32_from_scaled(scaled, -20);
  endfunction

  // a PASS_END without its last swallows the next PASS_BEGIN
  task automatic run_model_stretch();
    fsn_ref_model model = new();
    fsn_pass_t d = '0;
    fsn_packet packets[$];
    fsn_packet cut_end;
    d.target_enable = 4'b0001;
    d.width = 16;
    d.height = 16;
    d.target[0].pitch = 64;
    cut_end = pass_end_packet();
    cut_end.last[0] = 0;
    packets.push_back(pass_begin_packet(apart(d)));
    packets.push_back(draw_packet(TOPO_LIST, 0, 0, 0, 1, 1, 3));
    packets.push_back(cut_end);
    packets.push_back(pass_begin_packet(apart(d)));
    packets.push_back(draw_packet(TOPO_LIST, 0, 0, 0, 2, 2, 3));
    packets.push_back(pass_end_packet());
    packets.push_back(pass_begin_packet(apart(d)));
    packets.push_back(draw_packet(TOPO_LIST, 0, 0, 0, 3, 3, 3));
    packets.push_back(pass_end_packet());
    foreach (packets[p])
      foreach (packets[p].data[i]) model.push_word(packets[p].data[i], packets[p].last[i], 0);
    check(model.expected_errors.size() == 2, $sformatf(
          "%0d errors after a PASS_END without last, expected 2", model.expected_errors.size()));
    if (model.expected_errors.size() == 2) begin
      check(
          model.expected_errors[0].code == ERR_LENGTH &&
            model.expected_errors[0].info == {8'd0, 32'd2} && model.expected_errors[0].abort,
          "PASS_END without last");
      check(
          model.expected_errors[1].code == ERR_PHASE &&
            model.expected_errors[1].info == {8'd0, 32'd3} && !model.expected_errors[1].abort,
          "DRAW of the swallowed pass");
    end
    check(
        model.passes.size() == 2 && model.passes[0].aborted && !model.passes[1].aborted &&
          model.passes[1].ended && model.passes[1].draws.size() == 1 &&
          model.passes[1].draws[0].draw_id == 3,
        "the pass after the swallowed one renders");
  endtask

  initial begin
    string path;
    if (!$value$plusargs("VECTORS=%s", path)) path = "ref_vectors.txt";
    run_vectors(path);
    run_fill_rule();
    run_planes();
    fsn_ref_planes::scaled_rule = 1;
    run_planes();
    fsn_ref_planes::scaled_rule = 0;
    run_model_pass();
    run_model_errors();
    run_model_stretch();
    run_model_clip();
    run_model_pool(256, 0, 0);
    run_model_pool(3, 1, 1);
    run_model_pool(4, 0, 0);
    $display("%0d checks, %0d mismatches", checks, errors);
    if (errors == 0 && checks > 0) $display("PASS tb_ref_selftest");
    else $error("ref_selftest failed");
    $finish;
  end

endmodule
