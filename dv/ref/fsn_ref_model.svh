class fsn_ref_model extends fsn_ref_stream;

  ref_counts_t counts;
  ref_quad_t quads[string];
  // triangle of each quad, the sub-triangle for a clipped one
  ref_triangle quad_triangles[string];
  // snapped outline of every triangle of a drawn pass that reached projection
  ref_outline outlines[$];

  // tile size for the pool bound
  int unsigned tile_size = TB_CFG.tile_size;

  // initial memory, read by load operations
  logic [7:0] memory[longint];

  local bit predict_only;
  local bit pass_error_seen;

  // whole run

  function void finish();
    logic [15:0] dropped[$];
    int next = 0;
    foreach (passes[p])
    if (passes[p].aborted_by_stream)
      foreach (passes[p].draws[d]) dropped.push_back(passes[p].draws[d].seq);
    foreach (passes[p]) begin
      if (passes[p].aborted_by_stream) continue;
      if (!passes[p].ended && !passes[p].aborted) begin
        notes.push_back($sformatf("pass %0d never ended", p));
        continue;
      end
      // an abort from another unit: its cause is predicted, nothing is drawn
      predict_only = passes[p].aborted;
      pass_error_seen = 0;
      if (!predict_only) init_buffers(passes[p]);
      foreach (passes[p].draws[d])
      if (!assemble(passes[p], passes[p].draws[d], next, dropped)) break;

      // later vertices belong to later passes, as assembly restarts with no draw open
      if (passes[p].abort_vertex > next) next = passes[p].abort_vertex;
      predict_pool(passes[p]);
      if (!predict_only) store_targets(p);
    end
  endfunction

  // A later pass that loads a target reads what this pass wrote, so the written
  // bytes go into the initial memory once any later pass has a load.
  local function void store_targets(int p);
    bit later_load = 0;
    for (int q = p + 1; q < passes.size(); q++)
    for (int t = 0; t < MAX_RTS; t++)
    if (passes[q].desc.target_enable[t] && passes[q].desc.target[t].load) later_load = 1;
    if (!later_load) return;
    for (int t = 0; t < MAX_RTS; t++) begin
      logic [7:0] bytes[longint];
      if (!passes[p].desc.target_enable[t]) continue;
      target_bytes(passes[p], t, bytes);
      foreach (bytes[a]) memory[a] = bytes[a];
    end
  endfunction

  // Pool errors. A partial render keeps the image exact, and how often the pool
  // runs out depends on the binner's packing, so both pool errors are expected
  // any number of times (abort clear) where they are possible, and never
  // otherwise. Every binned triangle is charged a state record, a new block and
  // three vertex records with barycentrics (288 bytes with padding), every
  // block-stream chunk loses at most 286 bytes at its end, and every tile entry
  // is charged a segment of its own. Tiles are counted by the bounding-box and
  // clamp conditions of the binning rules, which list at least every tile.
  local function void predict_pool(ref_pass pass);
    longint block_bytes = 288 * longint'(pass.binned_triangles);
    longint block_chunks = block_bytes / (4096 - 286) + 1;
    longint segment_chunks = (pass.tile_entries + 2) / 64 + 1;
    pass.buffer_chunks = block_chunks + segment_chunks;
    pass.pool_may_overflow = longint'(pool_chunks) < pass.buffer_chunks;
    // After a release the interrupted triangle has a block chunk to itself and
    // every one of its remaining entries starts a segment.
    pass.pool_may_fail_primitive = pass.largest_entries + 2 >= 64 * (longint'(pool_chunks) - 1);
    if (pass.pool_may_overflow) expect_repeated(ERR_POOL_OVERFLOW);
    if (pass.pool_may_fail_primitive) expect_repeated(ERR_POOL_PRIMITIVE);
  endfunction

  local function void expect_repeated(fsn_err_code_e code);
    ref_err_t e;
    e.code = code;
    e.source = ANY_SOURCE;
    e.abort = 0;
    e.info = '0;
    e.info_mask = '0;
    e.optional = 1;
    e.repeats = 1;
    expected_errors.push_back(e);
  endfunction

  // LAST_EPOCH equals epochs only when no pass can make a partial render;
  // otherwise each partial render takes one more epoch
  function bit epochs_exact();
    foreach (passes[p])
    if (passes[p].pool_may_overflow || passes[p].pool_may_fail_primitive) return 0;
    return 1;
  endfunction

  // tile range of the binner's bounding-box and clamp tests, empty when tx1 < tx0
  local function void tile_range(ref_pass pass, ref_triangle prim, output longint tx0,
                                 output longint tx1, output longint ty0, output longint ty1);
    fsn_render_state_t rs = prim.draw.state.render;
    longint tile = longint'(tile_size);
    longint span = 256 * tile;
    longint min_x = prim.x[0], max_x = prim.x[0], min_y = prim.y[0], max_y = prim.y[0];
    longint x0 = 0, y0 = 0, x1 = pass.desc.width, y1 = pass.desc.height;
    tx0 = 0;
    tx1 = -1;
    ty0 = 0;
    ty1 = -1;
    for (int i = 1; i < 3; i++) begin
      if (prim.x[i] < min_x) min_x = prim.x[i];
      if (prim.x[i] > max_x) max_x = prim.x[i];
      if (prim.y[i] < min_y) min_y = prim.y[i];
      if (prim.y[i] > max_y) max_y = prim.y[i];
    end
    if (rs.viewport_rect.x0 > x0) x0 = rs.viewport_rect.x0;
    if (rs.viewport_rect.y0 > y0) y0 = rs.viewport_rect.y0;
    if (rs.viewport_rect.x1 < x1) x1 = rs.viewport_rect.x1;
    if (rs.viewport_rect.y1 < y1) y1 = rs.viewport_rect.y1;
    if (rs.scissor_enable) begin
      if (rs.scissor.x0 > x0) x0 = rs.scissor.x0;
      if (rs.scissor.y0 > y0) y0 = rs.scissor.y0;
      if (rs.scissor.x1 < x1) x1 = rs.scissor.x1;
      if (rs.scissor.y1 < y1) y1 = rs.scissor.y1;
    end
    if (x1 <= x0 || y1 <= y0) return;
    tx0 = longint'(floor_div(min_x + 31, span));
    tx1 = longint'(floor_div(max_x - 32, span));
    ty0 = longint'(floor_div(min_y + 31, span));
    ty1 = longint'(floor_div(max_y - 32, span));
    if (x0 / tile > tx0) tx0 = x0 / tile;
    if ((x1 - 1) / tile < tx1) tx1 = (x1 - 1) / tile;
    if (y0 / tile > ty0) ty0 = y0 / tile;
    if ((y1 - 1) / tile < ty1) ty1 = (y1 - 1) / tile;
    if (ty1 < ty0) tx1 = tx0 - 1;
  endfunction

  // tiles that the binner's bounding-box and clamp tests let through
  local function longint candidate_tiles(ref_pass pass, ref_triangle prim);
    longint tx0, tx1, ty0, ty1;
    tile_range(pass, prim, tx0, tx1, ty0, ty1);
    if (tx1 < tx0) return 0;
    return (tx1 - tx0 + 1) * (ty1 - ty0 + 1);
  endfunction

  // Candidate tiles whose sample rectangle the closed triangle reaches: every edge
  // function is zero or positive at the rectangle corner where it is largest.
  local function void list_tiles(ref_pass pass, ref_triangle prim);
    longint tile = longint'(tile_size);
    longint span = 256 * tile;
    longint tiles_x = (longint'(pass.desc.width) + tile - 1) / tile;
    longint area = (prim.x[1] - prim.x[0]) * (prim.y[2] - prim.y[0]) -
        (prim.x[2] - prim.x[0]) * (prim.y[1] - prim.y[0]);
    longint tx0, tx1, ty0, ty1;
    if (area == 0) return;
    tile_range(pass, prim, tx0, tx1, ty0, ty1);
    for (longint ty = ty0; ty <= ty1 && tx0 <= tx1; ty++) begin
      for (longint tx = tx0; tx <= tx1; tx++) begin
        bit touches = 1;
        for (int i = 0; i < 3; i++) begin
          int j = (i + 1) % 3;
          longint ax = prim.y[i] - prim.y[j];
          longint ay = prim.x[j] - prim.x[i];
          longint cx, cy;
          if (area < 0) begin
            ax = -ax;
            ay = -ay;
          end
          cx = ax > 0 ? span * tx + span - 32 : span * tx + 32;
          cy = ay > 0 ? span * ty + span - 32 : span * ty + 32;
          if (ax * (cx - prim.x[i]) + ay * (cy - prim.y[i]) < 0) touches = 0;
        end
        if (touches) pass.add_tile_triangle(int'(tiles_x * ty + tx), prim);
      end
    end
  endfunction

  local function bit seq_dropped(logic [15:0] seq, ref logic [15:0] dropped[$]);
    foreach (dropped[i]) if (dropped[i] == seq) return 1;
    foreach (discarded_seqs[i]) if (discarded_seqs[i] == seq) return 1;
    return 0;
  endfunction

  // primitive assembly: match vertices, build triangles, rotate to the provoking vertex
  // Returns 0 when the draw was still open at an abort from another unit, which
  // drops it without an entry of its own, so the pass has nothing more to assemble.
  local function bit assemble(ref_pass pass, ref_draw draw, ref int next,
                              ref logic [15:0] dropped[$]);
    ref_vertex_t taken[$];
    bit malformed = 0;
    bit cut = 0;
    bit malformed_late = 0;
    int unsigned number = 0;
    while (1) begin
      ref_vertex_t v;
      logic [15:0] d;
      // A later draw's vertex that waits on the port can end the draw just before the
      // abort, and is accepted only after it, so that entry may or may not be logged. A draw
      // left with no vertex to come may have been ended by the vertex wait limit instead.
      if (pass.abort_vertex >= 0 && next >= pass.abort_vertex) begin
        cut = 1;
        if (next < vertices.size()) begin
          d = vertices[next].seq - draw.seq;
          if (d != 0 && d <= 16'd32767) malformed_late = 1;
        end else begin
          malformed_late = 1;
        end
        break;
      end
      if (next >= vertices.size()) begin
        notes.push_back($sformatf("draw %0d ran out of vertices", draw.draw_id));
        malformed = 1;
        break;
      end
      v = vertices[next];
      if (seq_dropped(v.seq, dropped) && v.seq != draw.seq) begin
        next++;
        continue;
      end
      d = v.seq - draw.seq;
      if (d == 0) begin
        next++;
        number++;
        taken.push_back(v);
        if (v.last || number == draw.count) begin
          if (v.last != (number == draw.count)) malformed = 1;
          break;
        end
      end else if (d <= 16'd32767) begin
        malformed = 1;
        break;
      end else begin
        next++;
        malformed = 1;
      end
    end
    if (malformed || malformed_late) begin
      ref_err_t e;
      e.code = ERR_VERTEX_COUNT;
      e.source = PA_SOURCE;
      e.abort = 1;
      e.info = {8'h00, draw.draw_id, draw.seq};
      e.info_mask = 40'h00_FFFF_FFFF;
      e.optional = pass_error_seen || !malformed;
      expected_errors.push_back(e);
      pass_error_seen = 1;
      pass.aborted = 1;
      notes.push_back($sformatf("draw %0d is malformed", draw.draw_id));
      return !cut;
    end
    if (cut) begin
      notes.push_back($sformatf("draw %0d was open at the abort", draw.draw_id));
      return 0;
    end
    build_triangles(pass, draw, taken);
    return 1;
  endfunction

  local function void build_triangles(ref_pass pass, ref_draw draw, ref ref_vertex_t taken[$]);
    ref_vertex_t run[$];
    int tri_number = 0;
    for (int i = 0; i <= taken.size(); i++) begin
      bit restart = (i == taken.size()) || (draw.restart && taken[i].handle == 32'hFFFF_FFFF);
      if (restart) begin
        emit_run(pass, draw, run, tri_number);
        run.delete();
      end else begin
        run.push_back(taken[i]);
      end
    end
  endfunction

  local function void emit_run(ref_pass pass, ref_draw draw, ref ref_vertex_t run[$],
                               ref int tri_number);
    int n = run.size();
    int triangles;
    case (draw.topology)
      TOPO_LIST: triangles = n / 3;
      default:   triangles = (n >= 3) ? n - 2 : 0;
    endcase
    for (int k = 0; k < triangles; k++) begin
      ref_vertex_t a, b, c, winding[3], prim[3];
      int provoking;
      case (draw.topology)
        TOPO_LIST: begin
          a = run[3*k];
          b = run[3*k+1];
          c = run[3*k+2];
          provoking = draw.state.provoking_last ? 2 : 0;
        end
        TOPO_STRIP: begin
          a = run[k];
          b = (k % 2 == 0) ? run[k+1] : run[k+2];
          c = (k % 2 == 0) ? run[k+2] : run[k+1];
          provoking = draw.state.provoking_last ? ((k % 2 == 0) ? 2 : 1) : 0;
        end
        default: begin
          a = run[0];
          b = run[k+1];
          c = run[k+2];
          provoking = draw.state.provoking_last ? 2 : 1;
        end
      endcase
      winding = '{a, b, c};
      for (int i = 0; i < 3; i++) prim[i] = winding[(provoking+i)%3];
      process_triangle(pass, draw, prim, tri_number);
      tri_number++;
    end
  endfunction

  // assembly culling

  static function automatic bit vertex_nonfinite(ref_vertex_t v);
    return !f32_is_finite(v.x) || !f32_is_finite(v.y) || !f32_is_finite(v.z) || !f32_is_finite(v.w);
  endfunction

  static function automatic logic [5:0] outcodes(ref_vertex_t v);
    real x = f32_to_real(v.x), y = f32_to_real(v.y), z = f32_to_real(v.z), w = f32_to_real(v.w);
    return {z > w, z < 0.0, y > w, y < -w, x > w, x < -w};
  endfunction

  static function automatic int biased_exp(logic [31:0] f);
    return int'(f[30:23]);
  endfunction

  // sign of the clip-space determinant when the binary32 test is decisive, else 0
  static function automatic int decisive_sign(ref_vertex_t v[3]);
    logic [31:0] m, n, a, s, p[3], q[3], d, t;
    foreach (v[i]) begin
      if ((v[i].y[30:0] != 0 && biased_exp(
              v[i].y
          ) < 64) || (v[i].w[30:0] != 0 && biased_exp(
              v[i].w
          ) < 64))
        return 0;
    end
    for (int i = 0; i < 3; i++) begin
      int j = (i + 1) % 3, k = (i + 2) % 3;
      m = f32_mul(v[j].y, v[k].w);
      n = f32_mul(v[k].y, v[j].w);
      a = f32_sub(m, n);
      s = f32_add(f32_abs(m), f32_abs(n));
      p[i] = f32_mul(v[i].x, a);
      q[i] = f32_mul(f32_abs(v[i].x), s);
    end
    d = f32_add(f32_add(p[0], p[1]), p[2]);
    t = f32_add(f32_add(q[0], q[1]), q[2]);
    if (!f32_is_finite(d) || !f32_is_finite(t)) return 0;
    if (biased_exp(d) < 27) return 0;
    if (biased_exp(d) < biased_exp(t) - 19) return 0;
    return d[31] ? -1 : 1;
  endfunction

  static function automatic bit needs_clip(ref_vertex_t v, fsn_state_t st);
    int gx = 14, gy = 14;
    real x = f32_to_real(v.x), y = f32_to_real(v.y), z = f32_to_real(v.z), w = f32_to_real(v.w);
    while (gx > 0 && real'(st.viewport_width) * (2.0 ** gx) > 16384.0) gx--;
    while (gy > 0 && real'(st.viewport_height) * (2.0 ** gy) > 16384.0) gy--;
    if (v.w[31] || v.w[30:23] == 0) return 1;
    if (z < 0.0 || z > w) return 1;
    if ((x < 0.0 ? -x : x) > (2.0 ** gx) * w) return 1;
    if ((y < 0.0 ? -y : y) > (2.0 ** gy) * w) return 1;
    return 0;
  endfunction

  // the clipper: sub-triangles keep the original handles and carry their barycentrics
  local function void clip_triangle(ref_pass pass, ref_draw draw, ref_vertex_t v[3], int number);
    fsn_state_t st = draw.state;
    ref_clip_out_t clipped;
    bit front;
    counts.needs_clip++;
    clipped = fsn_ref_clipper::clip(v, st);
    if (!predict_only && clipped.polygon.size() >= 3) begin
      ref_outline outline = new();
      outline.pass_index = pass.index;
      outline.draw_id = draw.draw_id;
      foreach (v[i]) outline.handle[i] = v[i].handle;
      outline.clipped = 1;
      outline.ears = clipped.ears;
      outline.last_left_out = clipped.last_left_out;
      outline.area_sign = clipped.area_sign;
      outline.sent = clipped.triangles.size();
      foreach (clipped.polygon[i]) begin
        outline.x.push_back(clipped.polygon[i].x);
        outline.y.push_back(clipped.polygon[i].y);
      end
      outlines.push_back(outline);
    end
    if (clipped.result == CLIP_DEGENERATE) begin
      counts.degenerate++;
      return;
    end
    front = (clipped.area_sign > 0) == st.front_ccw;
    if ((st.cull == CULL_FRONT && front) || (st.cull == CULL_BACK && !front)) begin
      counts.facing++;
      return;
    end
    if (clipped.ears_failed) counts.degenerate++;
    foreach (clipped.triangles[k]) begin
      ref_triangle prim = new();
      prim.draw = draw;
      prim.number = number;
      prim.clipped = 1;
      prim.front_facing = front;
      for (int i = 0; i < 3; i++) begin
        prim.x[i] = clipped.triangles[k].v[i].x;
        prim.y[i] = clipped.triangles[k].v[i].y;
        prim.z[i] = clipped.triangles[k].v[i].z;
        prim.inv_w[i] = clipped.triangles[k].v[i].inv_w;
        prim.bary[i] = clipped.triangles[k].v[i].bary;
        prim.handle[i] = v[i].handle;
      end
      if (predict_only) bin(pass, prim);
      else rasterize(pass, prim);
    end
  endfunction

  local function void process_triangle(ref_pass pass, ref_draw draw, ref_vertex_t v[3], int number);
    fsn_state_t st = draw.state;
    ref_triangle prim;
    ref_sub_triangle_t projected;
    longint area;
    bit ccw, front;
    int sign;
    counts.assembled++;
    if (vertex_nonfinite(v[0]) || vertex_nonfinite(v[1]) || vertex_nonfinite(v[2])) begin
      counts.nonfinite++;
      return;
    end
    if ((outcodes(v[0]) & outcodes(v[1]) & outcodes(v[2])) != 0) begin
      counts.frustum++;
      return;
    end
    for (int i = 0; i < 3; i++) begin
      int j = (i + 1) % 3;
      if (v[i].x == v[j].x && v[i].y == v[j].y && v[i].w == v[j].w) begin
        counts.degenerate++;
        return;
      end
    end
    if (st.cull == CULL_BOTH) begin
      counts.facing++;
      return;
    end
    if (st.cull != CULL_NONE) begin
      sign = decisive_sign(v);
      if (sign != 0) begin
        front = (sign > 0) == st.front_ccw;
        if ((st.cull == CULL_FRONT && front) || (st.cull == CULL_BACK && !front)) begin
          counts.facing++;
          return;
        end
      end
    end
    if (needs_clip(v[0], st) || needs_clip(v[1], st) || needs_clip(v[2], st)) begin
      clip_triangle(pass, draw, v, number);
      return;
    end

    // projection and snap
    prim = new();
    prim.draw = draw;
    prim.number = number;
    prim.clipped = fsn_ref_clipper::project(v, st, projected);
    for (int i = 0; i < 3; i++) begin
      prim.x[i] = projected.v[i].x;
      prim.y[i] = projected.v[i].y;
      prim.z[i] = projected.v[i].z;
      prim.inv_w[i] = projected.v[i].inv_w;
      prim.bary[i] = projected.v[i].bary;
      prim.handle[i] = v[i].handle;
    end
    if (prim.clipped) counts.needs_clip++;
    area = (prim.x[1] - prim.x[0]) * (prim.y[2] - prim.y[0]) -
        (prim.x[2] - prim.x[0]) * (prim.y[1] - prim.y[0]);
    if (!predict_only) begin
      ref_outline outline = new();
      outline.pass_index = pass.index;
      outline.draw_id = draw.draw_id;
      outline.handle = prim.handle;
      outline.area_sign = area > 0 ? 1 : area < 0 ? -1 : 0;
      outline.sent = area != 0;
      for (int i = 0; i < 3; i++) begin
        outline.x.push_back(prim.x[i]);
        outline.y.push_back(prim.y[i]);
      end
      outlines.push_back(outline);
    end
    if (area == 0) begin
      counts.degenerate++;
      return;
    end
    ccw   = area > 0;
    front = ccw == st.front_ccw;
    if ((st.cull == CULL_FRONT && front) || (st.cull == CULL_BACK && !front)) begin
      counts.facing++;
      return;
    end
    prim.front_facing = front;
    if (predict_only) bin(pass, prim);
    else rasterize(pass, prim);
  endfunction

  // Updates of one sample (x, y, sample index) in submission order, for the
  // scoreboard's per-sample compare. A record is made for every covered sample
  // that survives discard. With writes_only set, records that wrote nothing
  // (every test failed with no stencil write) are left out.
  function ref_update_q sample_updates(int pass_index, int x, int y, int s, bit writes_only = 1);
    ref_pass pass;
    ref_update_q result, records;
    int sample_key;
    if (pass_index < 0 || pass_index >= passes.size()) return result;
    pass = passes[pass_index];
    sample_key = (y * int'(pass.desc.width) + x) * 4 + s;
    if (!pass.sample_log.exists(sample_key)) return result;
    records = pass.sample_log[sample_key];
    foreach (records[i]) begin
      ref_update_t u = records[i];
      if (writes_only && !u.color_write && !u.depth_write && !u.stencil_write) continue;
      result.push_back(u);
    end
    return result;
  endfunction

  // rasterization and per-sample operations

  static function automatic longint edge_value(longint xi, longint yi, longint xj, longint yj,
                                               longint x, longint y);
    return (xj - xi) * (y - yi) - (yj - yi) * (x - xi);
  endfunction

  static function automatic bit inside_rect(fsn_rect_t r, int px, int py);
    return px >= r.x0 && px < r.x1 && py >= r.y0 && py < r.y1;
  endfunction

  // binning totals, also for a pass aborted by another unit, which bins until the abort
  local function void bin(ref_pass pass, ref_triangle prim);
    longint entries = candidate_tiles(pass, prim);
    list_tiles(pass, prim);
    if (entries > 0) pass.binned_triangles++;
    pass.tile_entries += entries;
    if (entries > pass.largest_entries) pass.largest_entries = entries;
  endfunction

  local function void rasterize(ref_pass pass, ref_triangle prim);
    fsn_state_t st = prim.draw.state;
    longint min_x, max_x, min_y, max_y;
    int qx0, qx1, qy0, qy1;
    fsn_ref_planes planes = new(prim.x, prim.y);
    bin(pass, prim);
    planes.set_depth(prim.z);
    planes.set_perspective(prim.inv_w, prim.bary);
    min_x = prim.x[0];
    max_x = prim.x[0];
    min_y = prim.y[0];
    max_y = prim.y[0];
    for (int i = 1; i < 3; i++) begin
      if (prim.x[i] < min_x) min_x = prim.x[i];
      if (prim.x[i] > max_x) max_x = prim.x[i];
      if (prim.y[i] < min_y) min_y = prim.y[i];
      if (prim.y[i] > max_y) max_y = prim.y[i];
    end
    qx0 = int'(floor_div(min_x, 512));
    qx1 = int'(floor_div(max_x, 512));
    qy0 = int'(floor_div(min_y, 512));
    qy1 = int'(floor_div(max_y, 512));
    if (qx0 < 0) qx0 = 0;
    if (qy0 < 0) qy0 = 0;
    if (qx1 > (int'(pass.desc.width) - 1) / 2) qx1 = (int'(pass.desc.width) - 1) / 2;
    if (qy1 > (int'(pass.desc.height) - 1) / 2) qy1 = (int'(pass.desc.height) - 1) / 2;
    for (int qy = qy0; qy <= qy1; qy++) begin
      for (int qx = qx0; qx <= qx1; qx++) begin
        logic [15:0] coverage = 0;
        for (int p = 0; p < 4; p++) begin
          int px = 2 * qx + p % 2, py = 2 * qy + p / 2;
          if (px >= pass.desc.width || py >= pass.desc.height) continue;
          if (!inside_rect(st.render.viewport_rect, px, py)) continue;
          if (st.render.scissor_enable && !inside_rect(st.render.scissor, px, py)) continue;
          for (int s = 0; s < 4; s++) begin
            longint sx = 256 * px + 128 + SAMPLE_DX[s];
            longint sy = 256 * py + 128 + SAMPLE_DY[s];
            if (sample_covered(prim.x, prim.y, sx, sy)) coverage[4*p+s] = 1;
          end
        end
        if (coverage != 0) shade_quad(pass, prim, planes, qx, qy, coverage);
      end
    end
  endfunction

  static function automatic bit compare(fsn_cmp_e func, longint unsigned a, longint unsigned b);
    case (func)
      CMP_NEVER: return 0;
      CMP_LESS: return a < b;
      CMP_EQUAL: return a == b;
      CMP_LEQUAL: return a <= b;
      CMP_GREATER: return a > b;
      CMP_NOTEQUAL: return a != b;
      CMP_GEQUAL: return a >= b;
      default: return 1;
    endcase
  endfunction

  static function automatic logic [7:0] stencil_op(fsn_stencil_op_e op, logic [7:0] stored,
                                                   logic [7:0] reference);
    case (op)
      STENCIL_KEEP: return stored;
      STENCIL_ZERO: return 0;
      STENCIL_REPLACE: return reference;
      STENCIL_INCR: return stored == 255 ? 8'd255 : stored + 1;
      STENCIL_DECR: return stored == 0 ? 8'd0 : stored - 1;
      STENCIL_INVERT: return ~stored;
      STENCIL_INCR_WRAP: return stored + 1;
      default: return stored - 1;
    endcase
  endfunction

  // buffer value of a zfix or of a shader depth
  static function automatic logic [31:0] depth_from_zfix(fsn_depth_format_e format,
                                                         longint unsigned zfix);
    if (format == DEPTH_D32F) return f32_from_scaled(wide_t'(zfix), -48);
    return 32'(round_half_up(wide_t'(zfix) * ((1 << 24) - 1), wide_t'(1) <<< 48));
  endfunction

  static function automatic logic [31:0] depth_from_shader(fsn_depth_format_e format,
                                                           logic [31:0] d);
    if (f32_is_nan(d) || d[31]) d = 32'h0;
    if (!f32_lt(d, 32'h3F80_0000)) d = 32'h3F80_0000;
    if (format == DEPTH_D32F) return d;
    return 32'(f32_to_unorm(d, (1 << 24) - 1));
  endfunction

  // depth test value: D24 as unsigned, D32F as a non-negative binary32 (ordered as bits)
  static function automatic longint unsigned depth_key(logic [31:0] value);
    return longint'(value);
  endfunction

  local function void shade_quad(ref_pass pass, ref_triangle prim, fsn_ref_planes planes, int qx,
                                 int qy, logic [15:0] coverage);
    fsn_state_t st = prim.draw.state;
    fsn_render_state_t rs = st.render;
    fsn_depth_format_e format = pass.desc.depth_format;
    logic [15:0] keep = 16'hFFFF;
    logic [15:0] early = 0;
    bit use_shader_depth = 0;
    logic [31:0] shader_depth[4];
    ref_quad_t quad;
    string key;
    bit early_allowed = !prim.draw.may_discard && !prim.draw.shader_depth && rs.depth.early_enable;
    fsn_stencil_face_t hiz_face = prim.front_facing ? rs.stencil.front : rs.stencil.back;
    bit hiz_rejectable = rs.depth.hiz_enable && rs.depth.enable && !prim.draw.shader_depth &&
        (!rs.stencil.enable || format == DEPTH_D32F || hiz_face.write_mask == 0 ||
         (hiz_face.fail_op == STENCIL_KEEP && hiz_face.depth_fail_op == STENCIL_KEEP));

    if (prim.draw.may_discard) keep = fsn_ref_shader::keep(prim.handle, prim.draw.draw_id, qx, qy);
    if (prim.draw.shader_depth && fsn_ref_shader::depth_valid(
            prim.handle, prim.draw.draw_id, qx, qy
        )) begin
      use_shader_depth = 1;
      for (int p = 0; p < 4; p++)
      shader_depth[p] = fsn_ref_shader::depth(prim.handle, prim.draw.draw_id, qx, qy, p);
    end

    // Hierarchical Z can only reject a quad that fails the depth test with its
    // interpolated depth on every covered sample and leaves stencil alone.
    for (int bit_index = 0; bit_index < 16 && hiz_rejectable; bit_index++) begin
      int px = 2 * qx + bit_index / 4 % 2, py = 2 * qy + bit_index / 8;
      int sample_key = (py * int'(pass.desc.width) + px) * 4 + bit_index % 4;
      longint sx = 256 * px + 128 + SAMPLE_DX[bit_index%4];
      longint sy = 256 * py + 128 + SAMPLE_DY[bit_index%4];
      if (coverage[bit_index] && compare(
              rs.depth.func,
              depth_key(
                  depth_from_zfix(format, planes.depth_at(sx, sy))
              ),
              depth_key(
                  pass.depth[sample_key])
          ))
        hiz_rejectable = 0;
    end

    for (int p = 0; p < 4; p++) begin
      int px = 2 * qx + p % 2, py = 2 * qy + p / 2;
      logic [15:0] source[MAX_RTS][4];
      logic [31:0] constant[4];
      int dither = rs.blend.dither ? dither_value(px, py) : -1;
      for (int c = 0; c < 4; c++) constant[c] = rs.blend.constant[c];
      for (int t = 0; t < MAX_RTS; t++)
      for (int c = 0; c < 4; c++)
      source[t][c] = fsn_ref_shader::color(prim.handle, prim.draw.draw_id, qx, qy, p, t, c);
      for (int s = 0; s < 4; s++) begin
        int bit_index = 4 * p + s;
        int sample_key = (py * int'(pass.desc.width) + px) * 4 + s;
        longint sx = 256 * px + 128 + SAMPLE_DX[s];
        longint sy = 256 * py + 128 + SAMPLE_DY[s];
        logic [31:0] new_depth, stored_depth;
        logic [7:0] stored_stencil, masked_ref, masked_stored, result;
        fsn_stencil_face_t face;
        bit stencil_pass, depth_pass;
        ref_update_t update;
        if (!coverage[bit_index]) continue;
        face = prim.front_facing ? rs.stencil.front : rs.stencil.back;
        stored_depth = pass.depth[sample_key];
        stored_stencil = pass.stencil[sample_key];
        new_depth = depth_from_zfix(format, planes.depth_at(sx, sy));
        masked_ref = face.ref_value & face.read_mask;
        masked_stored = stored_stencil & face.read_mask;
        stencil_pass = !rs.stencil.enable || format == DEPTH_D32F ||
            compare(face.func, masked_ref, masked_stored);
        depth_pass = !rs.depth.enable ||
            compare(rs.depth.func, depth_key(new_depth), depth_key(stored_depth));
        if (early_allowed && stencil_pass && depth_pass) early[bit_index] = 1;
        if (!keep[bit_index]) continue;
        if (use_shader_depth) begin
          new_depth = depth_from_shader(format, shader_depth[p]);
          depth_pass = !rs.depth.enable ||
              compare(rs.depth.func, depth_key(new_depth), depth_key(stored_depth));
        end
        update.sample_key = sample_key;
        update.pass_index = pass.index;
        update.draw_id = prim.draw.draw_id;
        update.draw_number = prim.draw.number;
        update.triangle = prim.number;
        update.handle = prim.handle;
        update.stencil_write = 0;
        update.depth_write = 0;
        update.color_write = 0;
        update.hiz_optional = hiz_rejectable;
        if (rs.stencil.enable && format == DEPTH_D24S8) begin
          fsn_stencil_op_e op = !stencil_pass ? face.fail_op :
              !depth_pass ? face.depth_fail_op : face.pass_op;
          result = stencil_op(op, stored_stencil, face.ref_value);
          result = (stored_stencil & ~face.write_mask) | (result & face.write_mask);
          pass.stencil[sample_key] = result;
          update.stencil_write = face.write_mask != 0;
        end
        if (stencil_pass && depth_pass && rs.depth.enable && rs.depth.write) begin
          pass.depth[sample_key] = new_depth;
          update.depth_write = 1;
        end
        // a passing sample retires to the color back end even when every write mask is clear
        if (stencil_pass && depth_pass) begin
          update.color_write = 1;
          for (int t = 0; t < MAX_RTS; t++) begin
            if (!pass.desc.target_enable[t]) continue;
            pass.color[t][sample_key] = masked_write(
                pass.desc.target[t].format,
                rs.blend.target[t].write_mask,
                pass.color[t][sample_key],
                fsn_ref_blend::blend(
                    pass.desc.target[t].format,
                    rs.blend.target[t],
                    constant,
                    source[t],
                    pass.color[t][sample_key],
                    dither)
            );
          end
        end
        update.depth   = pass.depth[sample_key];
        update.stencil = pass.stencil[sample_key];
        for (int t = 0; t < MAX_RTS; t++)
        update.color[t] = pass.desc.target_enable[t] ? pass.color[t][sample_key] : 64'h0;
        pass.log.push_back(update);
        begin
          // The queue is copied out and back, because a push_back on an element
          // of a class member's associative array gives C++ that does not
          // compile in Verilator 5.052.
          ref_update_q updates;
          if (pass.sample_log.exists(sample_key)) updates = pass.sample_log[sample_key];
          updates.push_back(update);
          pass.sample_log[sample_key] = updates;
        end
      end
    end

    quad.pass_index = pass.index;
    quad.draw_id = prim.draw.draw_id;
    quad.handle = prim.handle;
    quad.quad_x = qx;
    quad.quad_y = qy;
    quad.front_facing = prim.front_facing;
    quad.raster_coverage = coverage;
    quad.early_coverage = early;
    quad.early_allowed = early_allowed;
    quad.hiz_rejectable = hiz_rejectable;
    quad.dispatched = 0;
    for (int p = 0; p < 4; p++) begin
      logic [31:0] inv_w, bary_w[2], bary[2];
      longint cx = 256 * (2 * qx + p % 2) + 128, cy = 256 * (2 * qy + p / 2) + 128;
      planes.interp_at(cx, cy, inv_w, bary_w, bary);
      quad.bary[p] = bary;
      quad.inside_triangle[p] = 1;
      for (int i = 0; i < 3; i++) begin
        int j = (i + 1) % 3;
        if (sigma_of(prim) * edge_value(prim.x[i], prim.y[i], prim.x[j], prim.y[j], cx, cy) < 0)
          quad.inside_triangle[p] = 0;
      end
      if (quad.inside_triangle[p]) float64_reference(prim, cx, cy, quad.b64[p], quad.bound[p]);
    end
    key = quad_key(prim.draw.draw_id, prim.handle, qx, qy);
    if (quads.exists(key) && !prim.clipped) notes.push_back({"two quads share the key ", key});
    for (int n = 1; quads.exists(key); n++)
    key = {quad_key(prim.draw.draw_id, prim.handle, qx, qy), $sformatf("#%0d", n)};
    quads[key] = quad;
    quad_triangles[key] = prim;
  endfunction

  // one sample against the fill rule, without the rectangle tests
  static function automatic bit sample_covered(longint x[3], longint y[3], longint sx, longint sy);
    longint area = edge_value(x[0], y[0], x[1], y[1], x[2], y[2]);
    int sigma = area > 0 ? 1 : -1;
    if (area == 0) return 0;
    for (int i = 0; i < 3; i++) begin
      int j = (i + 1) % 3;
      longint ex = sigma * (x[j] - x[i]);
      longint ey = sigma * (y[j] - y[i]);
      int bias = ((ey == 0 && ex > 0) || ey < 0) ? 1 : 0;
      if (sigma * edge_value(x[i], y[i], x[j], y[j], sx, sy) + bias <= 0) return 0;
    end
    return 1;
  endfunction

  // float64 barycentrics at a point inside the triangle, and the allowed error
  static function automatic void float64_reference(ref_triangle prim, longint cx, longint cy,
                                                   output real b64[2], output real bound[2]);
    real area = real'(edge_value(prim.x[0], prim.y[0], prim.x[1], prim.y[1], prim.x[2], prim.y[2]));
    real lambda[3], q[3], numerator[2], denominator, q_min, q_max;
    for (int i = 0; i < 3; i++) begin
      int j = (i + 1) % 3, k = (i + 2) % 3;
      lambda[i] = real'(edge_value(prim.x[j], prim.y[j], prim.x[k], prim.y[k], cx, cy)) / area;
      q[i] = f32_to_real(prim.inv_w[i]);
    end
    q_min = q[0];
    q_max = q[0];
    denominator = 0.0;
    numerator = '{0.0, 0.0};
    for (int i = 0; i < 3; i++) begin
      if (q[i] < q_min) q_min = q[i];
      if (q[i] > q_max) q_max = q[i];
      denominator += lambda[i] * q[i];
      for (int k = 0; k < 2; k++) numerator[k] += lambda[i] * f32_to_real(prim.bary[i][k]) * q[i];
    end
    for (int k = 0; k < 2; k++) begin
      b64[k]   = numerator[k] / denominator;
      bound[k] = (2.0 ** -21) * (b64[k] < 0.0 ? -b64[k] : b64[k]) + (2.0 ** -37) * (q_max / q_min);
    end
  endfunction

  static function automatic int sigma_of(ref_triangle prim);
    return edge_value(prim.x[0], prim.y[0], prim.x[1], prim.y[1], prim.x[2], prim.y[2]) > 0 ? 1 :
        -1;
  endfunction

  // Key of the model quad that a dispatch stands for. Sub-triangles of one
  // clipped triangle share handles, so a quad position can hold several quads,
  // keyed "base", "base#1" and so on. The first one not yet dispatched whose
  // raster coverage holds the dispatched coverage is chosen (sub-triangles never
  // share a sample), else the base key.
  function string dispatch_key(int draw_id, logic [31:0] handle[3], int qx, int qy,
                               logic [15:0] coverage);
    string base = quad_key(draw_id, handle, qx, qy);
    string key = base;
    for (int n = 1; quads.exists(key); n++) begin
      if (quads[key].dispatched == 0 && (coverage & ~quads[key].raster_coverage) == 0 &&
          coverage != 0)
        return key;
      key = {base, $sformatf("#%0d", n)};
    end
    return base;
  endfunction

  // draw ids are unique within a test, so the key needs no pass
  static function automatic string quad_key(int draw_id, logic [31:0] handle[3], int qx, int qy);
    return $sformatf("%0d:%h:%h:%h:%0d:%0d", draw_id, handle[0], handle[1], handle[2], qx, qy);
  endfunction

  static function automatic int dither_value(int px, int py);
    int matrix[16];
    matrix = '{0, 8, 2, 10, 12, 4, 14, 6, 3, 11, 1, 9, 15, 7, 13, 5};
    return matrix[4*(py%4)+px%4];
  endfunction

  static function automatic logic [63:0] masked_write(fsn_color_format_e format, logic [3:0] mask,
                                                      logic [63:0] stored, logic [63:0] value);
    logic [63:0] keep_bits = 0;
    case (format)
      FMT_RGBA8: for (int c = 0; c < 4; c++) if (mask[c]) keep_bits[8*c+:8] = '1;
      FMT_RGB565: begin
        if (mask[0]) keep_bits[4:0] = '1;
        if (mask[1]) keep_bits[10:5] = '1;
        if (mask[2]) keep_bits[15:11] = '1;
      end
      FMT_RGB10A2: begin
        for (int c = 0; c < 3; c++) if (mask[c]) keep_bits[10*c+:10] = '1;
        if (mask[3]) keep_bits[31:30] = '1;
      end
      default:   for (int c = 0; c < 4; c++) if (mask[c]) keep_bits[16*c+:16] = '1;
    endcase
    return (stored & ~keep_bits) | (value & keep_bits);
  endfunction

  // clear or load every sample of the target
  local function void init_buffers(ref_pass pass);
    int width = pass.desc.width, height = pass.desc.height;
    for (int y = 0; y < height; y++) begin
      for (int x = 0; x < width; x++) begin
        for (int s = 0; s < 4; s++) begin
          int sample_key = (y * width + x) * 4 + s;
          pass.depth[sample_key]   = pass.desc.depth_clear;
          pass.stencil[sample_key] = pass.desc.stencil_clear;
          for (int t = 0; t < MAX_RTS; t++) begin
            fsn_target_desc_t d = pass.desc.target[t];
            int bpp = bytes_per_pixel(d.format);
            if (!pass.desc.target_enable[t]) continue;
            if (!d.load) begin
              pass.color[t][sample_key] = d.clear_value;
            end else begin
              longint address = longint'(d.base) + longint'(y) * d.pitch +
                  (d.per_sample ? (4 * x + s) : x) * bpp;
              logic [63:0] value = 0;
              for (int b = 0; b < bpp; b++) value[8*b+:8] = read_memory(address + b);
              pass.color[t][sample_key] = value;
            end
          end
        end
      end
    end
  endfunction

  function logic [7:0] read_memory(longint address);
    return memory.exists(address) ? memory[address] : 8'h00;
  endfunction

  // expected memory

  // stored pixel of a resolved target
  function logic [63:0] resolved_pixel(ref_pass pass, int t, int x, int y);
    fsn_color_format_e format = pass.desc.target[t].format;
    logic [63:0] s[4];
    logic [63:0] r = 0;
    int base_key = (y * int'(pass.desc.width) + x) * 4;
    for (int i = 0; i < 4; i++) s[i] = pass.color[t][base_key+i];
    case (format)
      FMT_RGBA8: for (int c = 0; c < 4; c++) r[8*c+:8] = mean4(s, 8 * c, 8);
      FMT_RGB565: begin
        r[4:0]   = mean4(s, 0, 5);
        r[10:5]  = mean4(s, 5, 6);
        r[15:11] = mean4(s, 11, 5);
      end
      FMT_RGB10A2: begin
        for (int c = 0; c < 3; c++) r[10*c+:10] = mean4(s, 10 * c, 10);
        r[31:30] = mean4(s, 30, 2);
      end
      default: begin
        for (int c = 0; c < 4; c++) begin
          logic [31:0] a = f32_add(f16_to_f32(s[0][16*c+:16]), f16_to_f32(s[1][16*c+:16]));
          logic [31:0] b = f32_add(f16_to_f32(s[2][16*c+:16]), f16_to_f32(s[3][16*c+:16]));
          r[16*c+:16] = f32_to_f16(f32_mul(f32_add(a, b), 32'h3E80_0000));
        end
      end
    endcase
    return r;
  endfunction

  static function automatic logic [15:0] mean4(logic [63:0] s[4], int lsb, int width);
    int sum = 2;
    for (int i = 0; i < 4; i++) sum += int'((s[i] >> lsb) & ((64'd1 << width) - 1));
    return 16'(sum / 4);
  endfunction

  // expected bytes of one target, address to byte
  function void target_bytes(ref_pass pass, int t, ref logic [7:0] bytes[longint]);
    fsn_target_desc_t d = pass.desc.target[t];
    int bpp = bytes_per_pixel(d.format);
    for (int y = 0; y < pass.desc.height; y++) begin
      for (int x = 0; x < pass.desc.width; x++) begin
        if (d.per_sample) begin
          for (int s = 0; s < 4; s++) begin
            logic [63:0] v = pass.color[t][(y*int'(pass.desc.width)+x)*4+s];
            longint a = longint'(d.base) + longint'(y) * d.pitch + (4 * x + s) * bpp;
            for (int b = 0; b < bpp; b++) bytes[a+b] = v[8*b+:8];
          end
        end else begin
          logic [63:0] v = resolved_pixel(pass, t, x, y);
          longint a = longint'(d.base) + longint'(y) * d.pitch + x * bpp;
          for (int b = 0; b < bpp; b++) bytes[a+b] = v[8*b+:8];
        end
      end
    end
  endfunction

  // CRC-32 of the bytes that a tile writes to one target
  function logic [31:0] tile_signature(ref_pass pass, int t, int tx, int ty, int tile,
                                       ref logic [7:0] bytes[longint]);
    fsn_target_desc_t d = pass.desc.target[t];
    int bpp = bytes_per_pixel(d.format) * (d.per_sample ? 4 : 1);
    logic [31:0] crc = 32'hFFFF_FFFF;
    for (int y = ty * tile; y < (ty + 1) * tile && y < pass.desc.height; y++) begin
      for (int x = tx * tile; x < (tx + 1) * tile && x < pass.desc.width; x++) begin
        longint a = longint'(d.base) + longint'(y) * d.pitch + x * bpp;
        for (int b = 0; b < bpp; b++) crc = crc32_update(crc, bytes[a+b]);
      end
    end
    return ~crc;
  endfunction

endclass
