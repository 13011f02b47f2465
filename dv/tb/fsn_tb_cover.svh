// scenes aimed at cover points and at lines of the binner, clipper and rasterizer
class fsn_tb_cover;

  // AXI error responses

  // Read DECERR and write SLVERR. The other two pairs are given by
  // tb_axi_read_error and tb_axi_write_error.
  static task axi_errors(fsn_tb_env e);
    for (int kind = 0; kind < 2; kind++) begin
      fsn_tb_scene s = new();
      int partials, primitive_entries;
      fsn_tb_tests::lists(s);
      fsn_tb_tests::begin_stream(e, s);
      e.targets_defined_after_abort = 0;
      e.expect_error_bound = 1;
      e.tolerate_reclaimed_tags = 1;
      e.dram.read_error_at = kind == 0 ? 3 : 0;
      e.dram.write_error_at = kind == 1 ? 2 : 0;
      e.dram.error_resp = kind == 0 ? AXI_DECERR : AXI_SLVERR;
      fsn_tb_tests::finish_stream(e, partials, primitive_entries);
      if (!e.model.passes[0].aborted)
        e.fail($sformatf("the pass with a %s response was not aborted", e.dram.error_resp.name()));
      e.dram.read_error_at  = 0;
      e.dram.write_error_at = 0;
    end
  endtask

  // outstanding bursts and stalled returns

  // Per-sample RGBA16F on every target with the load operation, so that each tile
  // reads and writes many bursts, against a memory that answers after thousands
  // of cycles.
  static function void traffic_scene(fsn_tb_scene s, bit blend);
    int width = 2 * s.tile, height = 2 * s.tile;
    s.begin_pass(width, height, (1 << s.targets) - 1, FMT_RGBA16F, 1, 1);
    if (blend)
      for (int t = 0; t < s.targets; t++)
      s.add(blend_target_packet(t, fsn_tb_color::blend_of(0, 0, 1, 1, 1, 1)));
    s.add(depth_packet(1, 1, CMP_ALWAYS, 1, 0));
    for (int layer = 0; layer < (blend ? 6 : 1); layer++) begin
      ref_vertex_t list[$];
      real z = 0.9 - 0.1 * layer;
      list.push_back(s.pixel_vertex(0, 0, z, width, height));
      list.push_back(s.pixel_vertex(width, 0, z, width, height));
      list.push_back(s.pixel_vertex(0, height, z, width, height));
      list.push_back(s.pixel_vertex(width, height, z, width, height));
      void'(s.draw(TOPO_STRIP, list));
    end
    s.end_pass();
  endfunction

  // Many small triangles over 24 tiles on RGBA16F targets that load, so that
  // the list reads and the load reads of rendering are heavy. A second pass bins
  // as soon as the first has rendered, while its write-out may still wait on
  // write responses.
  static function void busy_scene(fsn_tb_scene s);
    int width = 6 * s.tile, height = 4 * s.tile;
    s.begin_pass(width, height, 4'b0011, FMT_RGBA16F, 1, 1);
    process::self().srandom(61);
    for (int d = 0; d < 8; d++) begin
      s.add(depth_packet(1, 1, d % 2 ? CMP_LESS : CMP_LEQUAL, 1, 0));
      fsn_tb_tests::small_triangles(s, 32, 0, 0, width, height, width, height);
    end
    s.end_pass();
    s.begin_pass(width, height, 4'b0001);
    for (int d = 0; d < 4; d++) begin
      s.add(depth_packet(1, 1, d % 2 ? CMP_LESS : CMP_LEQUAL, 1, 0));
      fsn_tb_tests::small_triangles(s, 32, 0, 0, width, height, width, height);
    end
    s.end_pass();
  endfunction

  // The most bursts outstanding at once, in all and per AXI ID.
  static task axi_outstanding(fsn_tb_env e);
    fsn_tb_scene s = new();
    int partials, primitive_entries;
    int reads = 0, writes = 0, most_reads = 0, most_writes = 0;
    int reads_by_id[int], writes_by_id[int], most_reads_by_id[int], most_writes_by_id[int];
    int read_budget[3] = '{8, 16, 16}, write_budget[3] = '{32, 32, 32};
    bit done = 0;
    if (e.watchdog_cycles < 3000000) e.watchdog_cycles = 3000000;
    busy_scene(s);
    e.knobs.read_latency_min = 1000;
    e.knobs.read_latency_max = 1100;
    e.knobs.write_latency_min = 1000;
    e.knobs.write_latency_max = 1100;
    e.knobs.axi_stall = 0;
    fsn_tb_tests::begin_stream(e, s);
    fork
      begin
        fsn_tb_tests::finish_stream(e, partials, primitive_entries);
        done = 1;
      end
      while (!done) begin
        @(posedge e.vif.clk);
        if (e.vif.axi_req.ar_valid === 1'b1 && e.vif.axi_rsp.ar_ready === 1'b1) begin
          int id = e.vif.axi_req.ar.id;
          reads++;
          reads_by_id[id] = reads_by_id.exists(id) ? reads_by_id[id] + 1 : 1;
          if (!most_reads_by_id.exists(id) || reads_by_id[id] > most_reads_by_id[id])
            most_reads_by_id[id] = reads_by_id[id];
        end
        if (e.vif.axi_rsp.r_valid === 1'b1 && e.vif.axi_req.r_ready === 1'b1 &&
            e.vif.axi_rsp.r.last === 1'b1) begin
          reads--;
          reads_by_id[e.vif.axi_rsp.r.id]--;
        end
        if (e.vif.axi_req.aw_valid === 1'b1 && e.vif.axi_rsp.aw_ready === 1'b1) begin
          int id = e.vif.axi_req.aw.id;
          writes++;
          writes_by_id[id] = writes_by_id.exists(id) ? writes_by_id[id] + 1 : 1;
          if (!most_writes_by_id.exists(id) || writes_by_id[id] > most_writes_by_id[id])
            most_writes_by_id[id] = writes_by_id[id];
        end
        if (e.vif.axi_rsp.b_valid === 1'b1 && e.vif.axi_req.b_ready === 1'b1) begin
          writes--;
          writes_by_id[e.vif.axi_rsp.b.id]--;
        end
        if (reads > most_reads) most_reads = reads;
        if (writes > most_writes) most_writes = writes;
      end
    join
    foreach (most_reads_by_id[id])
      $display("read ID %0d: at most %0d bursts outstanding", id, most_reads_by_id[id]);
    foreach (most_writes_by_id[id])
      $display("write ID %0d: at most %0d bursts outstanding", id, most_writes_by_id[id]);
    $display("at most %0d reads and %0d writes outstanding", most_reads, most_writes);

    if (most_reads < 32) e.fail($sformatf("reads reached %0d outstanding, not 32", most_reads));
    if (most_writes < 32) e.fail($sformatf("writes reached %0d outstanding, not 32", most_writes));

    // each ID within the budget of its unit, in the client order of the AXI master
    foreach (most_reads_by_id[id])
      if (id > 2 || most_reads_by_id[id] > read_budget[id])
        e.fail($sformatf("read ID %0d had %0d bursts outstanding", id, most_reads_by_id[id]));
    foreach (most_writes_by_id[id])
      if (id > 2 || most_writes_by_id[id] > write_budget[id])
        e.fail($sformatf("write ID %0d had %0d bursts outstanding", id, most_writes_by_id[id]));
  endtask

  // Blending on every target in RGBA16F at once, with returns as fast as the
  // shader model gives them and write-out held back by slow writes.
  static task blended_returns(fsn_tb_env e, ref int stalls);
    fsn_tb_scene s = new();
    int partials, primitive_entries;
    bit done = 0;
    traffic_scene(s, 1);
    e.knobs.shader_latency_min = 1;
    e.knobs.shader_latency_max = 4;
    e.knobs.ret_gap = 0;
    e.knobs.disp_stall = 0;
    e.knobs.write_latency_min = 1500;
    e.knobs.write_latency_max = 2000;
    fsn_tb_tests::begin_stream(e, s);
    fork
      begin
        fsn_tb_tests::finish_stream(e, partials, primitive_entries);
        done = 1;
      end
      while (!done) begin
        @(posedge e.vif.clk);
        if (e.vif.rst_n === 1'b1 && |(e.vif.ret_valid & ~e.vif.ret_ready)) stalls++;
      end
    join
    $display("blended returns: %0d cycles with a return held", stalls);
  endtask

  // a return of an index that is not in flight, on its own lane
  static function fsn_return_t unknown_return(int lane, int serial);
    fsn_return_t r = '0;
    r.tag.idx = lane + LANES * (serial % (TB_CFG.tags / LANES));
    r.tag.gen = serial / 7;
    r.keep = 16'hFFFF;
    return r;
  endfunction

  // Returns on every lane in every cycle, with the block idle and the error
  // log not read. Each one taken is logged, or dropped with the overflow flag
  // set once the 16 entries are full.
  static task bogus_burst(fsn_tb_env e, int count, ref int stalls);
    int taken = 0, offered = 0;
    logic [31:0] head;
    fsn_return_t [LANES-1:0] offer;
    logic [LANES-1:0] valid;
    e.shader.paused = 1;

    // Build the lanes in locals and write each port whole, once a cycle. Verilator
    // runs a nonblocking write of a static task only once the task waits, so a
    // write indexed by the loop variable took the index past the last lane.
    for (int lane = 0; lane < LANES; lane++) begin
      offer[lane] = unknown_return(lane, offered);
      offered++;
    end
    valid = '1;
    e.vif.ret <= offer;
    e.vif.ret_valid <= valid;
    while (taken < offered) begin
      @(posedge e.vif.clk);
      for (int lane = 0; lane < LANES; lane++) begin
        if (!valid[lane]) continue;
        if (e.vif.ret_ready[lane] !== 1'b1) begin
          stalls++;
          continue;
        end
        taken++;
        if (offered < count) begin
          offer[lane] = unknown_return(lane, offered);
          offered++;
        end else begin
          valid[lane] = 1'b0;
        end
      end
      e.vif.ret <= offer;
      e.vif.ret_valid <= valid;
    end
    e.shader.paused = 0;
    repeat (100) @(posedge e.vif.clk);
    e.apb.read(REG_LOG_HEAD, head);
    e.log_entries.delete();
    e.read_log();
    $display("bogus burst: %0d returns taken, %0d log entries, overflow %0d, %0d held so far",
             taken, e.log_entries.size(), head[17], stalls);
    if (e.log_entries.size() != (taken < 16 ? taken : 16) || head[17] != (taken > 16))
      e.fail($sformatf(
             "%0d unknown tags taken gave %0d log entries and overflow %0d",
             taken,
             e.log_entries.size(),
             head[17]
             ));
    foreach (e.log_entries[i])
      if (e.log_entries[i].code != ERR_TAG_UNKNOWN || e.log_entries[i].source != 5 ||
          e.log_entries[i].abort)
        e.fail($sformatf(
               "log entry %s source %0d abort %0d after the burst",
               e.log_entries[i].code.name(),
               e.log_entries[i].source,
               e.log_entries[i].abort
               ));
    e.log_entries.delete();
    e.apb.write(REG_LOG_HEAD, 32'h0002_0000);
    e.apb.write(REG_IRQ_STATUS, 32'hF);
  endtask

  // A return on every lane stays offered through a reset. The block must hold
  // it in the first cycle after the reset, then take it and log its unknown tag.
  static task return_across_reset(fsn_tb_env e, ref int stalls);
    int held_after = 0, taken = 0;
    fsn_return_t [LANES-1:0] offer;
    logic [LANES-1:0] valid;
    e.shader.paused = 1;
    e.vif.rst_n <= 0;
    e.vif.cmd_valid <= 0;
    e.vif.vertex_valid <= 0;
    repeat (3) @(posedge e.vif.clk);
    for (int lane = 0; lane < LANES; lane++) offer[lane] = unknown_return(lane, 3 * lane + 1);
    valid = '1;
    e.vif.ret <= offer;
    e.vif.ret_valid <= valid;
    repeat (7) @(posedge e.vif.clk);
    e.vif.rst_n <= 1;
    while (taken < LANES) begin
      @(posedge e.vif.clk);
      for (int lane = 0; lane < LANES; lane++) begin
        if (!valid[lane] || e.vif.rst_n !== 1'b1) continue;
        if (e.vif.ret_ready[lane] !== 1'b1) begin
          held_after++;
          continue;
        end
        taken++;
        valid[lane] = 1'b0;
      end
      e.vif.ret_valid <= valid;
    end
    e.shader.paused = 0;
    stalls += held_after;
    repeat (100) @(posedge e.vif.clk);
    e.log_entries.delete();
    e.read_log();
    $display("return across a reset: held %0d lane cycles after it, %0d log entries", held_after,
             e.log_entries.size());
    if (held_after < LANES) e.fail("a return was not held in the first cycle after the reset");
    if (e.log_entries.size() != LANES)
      e.fail($sformatf("%0d log entries for %0d unknown tags", e.log_entries.size(), LANES));
    foreach (e.log_entries[i])
      if (e.log_entries[i].code != ERR_TAG_UNKNOWN || e.log_entries[i].source != 5)
        e.fail($sformatf(
               "log entry %s source %0d after the reset",
               e.log_entries[i].code.name(),
               e.log_entries[i].source
               ));
    e.log_entries.delete();
  endtask

  // Cases in which a return can meet ret_ready_o low: blending that keeps the
  // banks busy, a burst of unknown tags larger than the log, and a return
  // offered through a reset, which the first cycle after it must hold. A scene
  // on the reset block then renders as usual.
  static task return_stall(fsn_tb_env e);
    fsn_tb_scene s = new();
    int partials, primitive_entries;
    int stalls = 0;
    if (e.watchdog_cycles < 1000000) e.watchdog_cycles = 1000000;
    blended_returns(e, stalls);
    bogus_burst(e, 24 * LANES, stalls);
    return_across_reset(e, stalls);
    e.knobs.shader_latency_min = 50;
    e.knobs.shader_latency_max = 300;
    e.knobs.ret_gap = 10;
    e.knobs.disp_stall = 10;
    e.knobs.write_latency_min = 100;
    e.knobs.write_latency_max = 400;
    fsn_tb_tests::smoke(s);
    fsn_tb_tests::begin_stream(e, s);
    fsn_tb_tests::finish_stream(e, partials, primitive_entries);
    $display("%0d lane cycles with a return held", stalls);
    if (stalls == 0) e.fail("no return was held by the block");
  endtask

  // scissor

  // two triangles over the whole target at depth z
  static function void cover_all(fsn_tb_scene s, real z, real reach = 1.5);
    ref_vertex_t list[$];
    list.push_back(s.make_vertex(-reach, -reach, z, 1.0));
    list.push_back(s.make_vertex(reach, -reach, z, 1.0));
    list.push_back(s.make_vertex(-reach, reach, z, 1.0));
    list.push_back(s.make_vertex(reach, reach, z, 1.0));
    void'(s.draw(TOPO_STRIP, list));
  endfunction

  // a triangle inside the target, in pixels of a viewport at the origin
  static function void pixel_triangle(fsn_tb_scene s, real x0, real y0, real x1, real y1, real x2,
                                      real y2, real z);
    int width = s.desc.width, height = s.desc.height;
    ref_vertex_t list[$];
    list.push_back(s.pixel_vertex(x0, y0, z, width, height));
    list.push_back(s.pixel_vertex(x1, y1, z, width, height));
    list.push_back(s.pixel_vertex(x2, y2, z, width, height));
    void'(s.draw(TOPO_LIST, list));
  endfunction

  // One pass per edge, with the edge off the quad and tile grid, then all four
  // edges on tile boundaries so that every tile but one is removed, an inner
  // rectangle with a viewport corner inside a tile, and empty rectangles.
  static function void scissor_scene(fsn_tb_scene s);
    int tile = s.tile;
    int width = 2 * tile + 17, height = 2 * tile + 9;
    int sides[4][4] = '{
        '{13, 0, 8192, 8192},
        '{0, 7, 8192, 8192},
        '{0, 0, width - 11, 8192},
        '{0, 0, 8192, height - 6}
    };
    foreach (sides[k]) begin
      s.begin_pass(width, height);
      s.add(depth_packet(1, 1, CMP_ALWAYS, 1, 0));
      cover_all(s, 0.7);
      s.add(scissor_packet(1, sides[k][0], sides[k][1], sides[k][2], sides[k][3]));
      cover_all(s, 0.3);
      pixel_triangle(s, 1, 1, width - 2, 3, 5, height - 1, 0.2);
      s.end_pass();
    end

    // one tile left, with triangles that lie wholly in removed tiles
    s.begin_pass(width, height);
    s.add(scissor_packet(1, tile, tile, 2 * tile, 2 * tile));
    cover_all(s, 0.5);
    pixel_triangle(s, 1, 1, tile - 2, 2, 3, tile - 1, 0.4);
    pixel_triangle(s, 2 * tile + 1, 1, width - 1, 5, 2 * tile + 3, height - 1, 0.4);
    pixel_triangle(s, tile - 3, tile - 4, 2 * tile + 5, tile + 2, tile + 6, 2 * tile + 3, 0.3);
    s.end_pass();

    // inner rectangle reaching past a viewport whose corner lies inside a tile
    s.begin_pass(width, height);
    s.add(viewport_packet(9, 11, width - 20, height - 15, 32'h0, 32'h3F80_0000));
    cover_all(s, 0.6);
    s.add(scissor_packet(1, tile + 3, 5, 2 * tile + 1, tile + 9));
    cover_all(s, 0.4);
    fsn_tb_tests::random_draw(s, TOPO_STRIP, 8);
    s.add(scissor_packet(1, 3, tile - 1, width, height));
    fsn_tb_tests::random_draw(s, TOPO_FAN, 7);
    s.end_pass();

    // empty rectangles, one beyond the target, and a rectangle that is disabled
    s.begin_pass(width, height);
    cover_all(s, 0.8);
    s.add(scissor_packet(1, 20, 4, 20, height));
    cover_all(s, 0.1);
    s.add(scissor_packet(1, width + 3, 0, 8192, 8192));
    cover_all(s, 0.1);
    s.add(scissor_packet(1, 0, height, width, height));
    cover_all(s, 0.1);
    s.add(scissor_packet(0, 5, 5, 6, 6));
    pixel_triangle(s, 2, 2, width - 3, 4, 6, height - 2, 0.2);
    s.end_pass();
  endfunction

  // clipping

  static function int guard_exponent(int size);
    for (int g = 14; g > 0; g--) if (size * (1 << g) <= 16384) return g;
    return 0;
  endfunction

  static function void clip_triangle(fsn_tb_scene s, real v[3][4]);
    ref_vertex_t list[$];
    for (int i = 0; i < 3; i++) list.push_back(s.clip_vertex(v[i][0], v[i][1], v[i][2], v[i][3]));
    void'(s.draw(TOPO_LIST, list));
  endfunction

  // A triangle in the plane u + v + s = 0 of the clip box whose edges cut off
  // three alternate corners of its hexagon, so that it is clipped to 9 vertices.
  static function void nine_gon(fsn_tb_scene s, int turn, int vp_width, int vp_height, bit reverse);
    real pi = 3.14159265358979;
    real e1[3] = '{0.70710678118654752, -0.70710678118654752, 0.0};
    real e2[3] = '{0.40824829046386302, 0.40824829046386302, -0.81649658092772603};
    real gx = real'(1 << guard_exponent(vp_width));
    real gy = real'(1 << guard_exponent(vp_height));
    real scale[3] = '{0.5, 1.0, 2.5};
    real v[3][4];
    for (int k = 0; k < 3; k++) begin
      real angle = (60.0 + 120.0 * k + 3.0 * turn) * pi / 180.0;
      real radius = 1.8 * $sqrt(2.0) * (0.88 + 0.02 * turn);
      real w = scale[k] * (1.0 + 0.3 * turn);
      real c[3];
      for (int i = 0; i < 3; i++) c[i] = radius * ($cos(angle) * e1[i] + $sin(angle) * e2[i]);
      v[reverse?2-k : k] = '{c[0] * gx * w, c[1] * gy * w, (c[2] + 1.0) / 2.0 * w, w};
    end
    clip_triangle(s, v);
  endfunction

  // Each plane alone, vertices on and just past the guard band, two planes at a
  // corner, 9-vertex polygons in both windings and with every cull mode, and a
  // viewport so wide that the guard band is two viewports.
  static function void clip_scene(fsn_tb_scene s);
    int size = 32;
    real g = real'(1 << guard_exponent(size));
    real gap = 1.0 + 1.0 / 1024.0;
    real plane[6][3][4] = '{
        '{'{-0.5, -0.5, -0.3, 1.0}, '{0.6, -0.4, 0.5, 1.0}, '{0.0, 0.7, 0.4, 1.0}},
        '{'{-0.5, -0.5, 1.4, 1.0}, '{0.6, -0.4, 0.5, 1.0}, '{0.0, 0.7, 0.4, 1.0}},
        '{'{-3.0 * g, 0.2, 0.5, 1.0}, '{0.5, -0.5, 0.5, 1.0}, '{0.5, 0.6, 0.5, 1.0}},
        '{'{3.0 * g, 0.2, 0.5, 1.0}, '{-0.5, 0.6, 0.5, 1.0}, '{-0.5, -0.5, 0.5, 1.0}},
        '{'{0.2, -3.0 * g, 0.5, 1.0}, '{0.6, 0.5, 0.5, 1.0}, '{-0.5, 0.5, 0.5, 1.0}},
        '{'{0.2, 3.0 * g, 0.5, 1.0}, '{-0.5, -0.5, 0.5, 1.0}, '{0.6, -0.5, 0.5, 1.0}}
    };

    for (int scaled = 0; scaled < 2; scaled++) begin
      real w = scaled ? 2.5 : 1.0;
      s.begin_pass(size, size);
      s.add(depth_packet(1, 1, CMP_ALWAYS, 0, 0));
      foreach (plane[p]) begin
        real v[3][4];
        for (int i = 0; i < 3; i++)
        v[i] = '{plane[p][i][0] * w, plane[p][i][1] * w, plane[p][i][2] * w, w};
        clip_triangle(s, v);
      end
      s.end_pass();
    end

    // on the guard band, which needs no clipping, and just past it
    s.begin_pass(size, size);
    s.add(depth_packet(1, 1, CMP_ALWAYS, 0, 0));
    for (int past = 0; past < 2; past++) begin
      real reach = past ? g * gap : g;
      clip_triangle(s,
                    '{'{-reach, 0.1, 0.5, 1.0}, '{0.3, -reach, 0.5, 1.0}, '{0.4, 0.5, 0.5, 1.0}});
      clip_triangle(s,
                    '{'{reach, -0.1, 0.5, 1.0}, '{-0.3, reach, 0.5, 1.0}, '{-0.4, -0.5, 0.5, 1.0}});
      clip_triangle(
          s,
          '{'{-reach, -reach, 0.5, 1.0}, '{reach, -reach, 0.5, 1.0}, '{-reach, reach, 0.5, 1.0}});
    end
    s.end_pass();

    // two planes at each corner, with near and far at opposite corners
    s.begin_pass(size, size);
    s.add(depth_packet(1, 1, CMP_ALWAYS, 0, 0));
    for (int corner = 0; corner < 4; corner++) begin
      real sx = corner % 2 ? 1.0 : -1.0, sy = corner / 2 ? 1.0 : -1.0;
      clip_triangle(s,
                    '{
                        '{4.0 * g * sx, 4.0 * g * sy, corner == 0 ? -0.2 : 0.5, 1.0},
                        '{-0.5 * sx, 0.6 * sy, 0.5, 1.0},
                        '{0.6 * sx, -0.5 * sy, corner == 3 ? 1.3 : 0.5, 1.0}
                    });
    end
    s.end_pass();

    // 9-vertex polygons
    for (int cull = 0; cull < 3; cull++) begin
      s.begin_pass(size, size);
      s.add(depth_packet(1, 1, CMP_ALWAYS, 0, 0));
      s.add(raster_packet(fsn_cull_e'(cull), 1, cull == 2));
      for (int turn = 0; turn < 4; turn++) nine_gon(s, turn, size, size, turn % 2);
      for (int turn = 0; turn < 4; turn++) nine_gon(s, turn, size, size, 1 - turn % 2);
      s.end_pass();
    end

    // a viewport of 8192 x 8192 over the target, so that the guard band is 2 w
    s.begin_pass(size, size);
    s.add(viewport_packet(0, 0, 8192, 8192, 32'h0, 32'h3F80_0000));
    s.add(depth_packet(1, 1, CMP_ALWAYS, 0, 0));
    clip_triangle(
        s, '{'{-2.5, -0.995, 0.5, 1.0}, '{-0.985, -0.999, 0.5, 1.0}, '{-0.99, -0.984, 0.5, 1.0}});
    clip_triangle(
        s, '{'{-0.995, -2.5, 0.5, 1.0}, '{-0.984, -0.99, 0.5, 1.0}, '{-0.999, -0.985, 0.5, 1.0}});
    for (int turn = 0; turn < 2; turn++) nine_gon(s, turn, 8192, 8192, turn);
    s.end_pass();
  endfunction

  static task clip_planes(fsn_tb_env e);
    fsn_tb_scene s = new();
    int partials, primitive_entries;
    clip_scene(s);
    fsn_tb_tests::begin_stream(e, s);
    fsn_tb_tests::finish_stream(e, partials, primitive_entries);
  endtask

  // Strips of clip-space vertices from the geometry generator, four a line
  // group, with handles of the scene's own.
  static function void read_strips(fsn_tb_scene s, string path, ref int strips);
    int file = $fopen(path, "r");
    ref_vertex_t list[$];
    strips = 0;
    if (file == 0) return;
    while (!$feof(
        file
    )) begin
      logic [31:0] x, y, z, w, handle, last, seq;
      ref_vertex_t v;
      if ($fscanf(file, "%h %h %h %h %h %h %h", x, y, z, w, handle, last, seq) != 7) break;
      v = s.clip_vertex(0.0, 0.0, 0.0, 1.0);
      {v.x, v.y, v.z, v.w} = {x, y, z, w};
      list.push_back(v);
      if (last[0]) begin
        void'(s.draw(TOPO_STRIP, list));
        list.delete();
        strips++;
      end
    end
    $fclose(file);
  endfunction

  // Near-clipped strips whose snapped polygons need a fan from a later vertex,
  // and strips whose polygons have no usable fan, so they are cut into ears.
  static task clip_ears(fsn_tb_env e);
    fsn_tb_scene s = new();
    int partials, primitive_entries;
    string folders[2] = '{"fan", "ears"};
    foreach (folders[k]) begin
      int strips;
      s.begin_pass(128, 128);
      s.add(viewport_packet(0, 0, 256, 256, 32'h0, 32'h3F80_0000));
      s.add(depth_packet(1, 1, CMP_ALWAYS, 0, 0));
      read_strips(s, {folders[k], "/vertices.txt"}, strips);
      s.end_pass();
      $display("%0d strips read from %s", strips, folders[k]);
      if (strips == 0) e.fail({"no strip in ", folders[k], "/vertices.txt"});
    end
    fsn_tb_tests::begin_stream(e, s);
    fsn_tb_tests::finish_stream(e, partials, primitive_entries);
  endtask

  // short draw

  // A draw whose vertices stop two short of its count, then the pass end, with
  // no later vertex. The vertex wait limit must end the draw as malformed and
  // abort the pass by itself within the idle bound, and the next pass must
  // render with assembly restarted.
  static task short_draw(fsn_tb_env e);
    fsn_tb_scene s = new();
    fsn_tb_scene after = new();
    ref_vertex_t list[$];
    int partials, primitive_entries;
    bit limit_entry = 0;

    s.begin_pass(40, 24);
    fsn_tb_tests::triangle(s, -0.9, -0.8, 0.7, -0.6, 0.1, 0.9);
    for (int i = 0; i < 4; i++) list.push_back(s.random_vertex());
    void'(s.draw(TOPO_LIST, list, 0, 0, 0, 6, list.size()));
    s.end_pass();

    if (e.watchdog_cycles > 200000) e.watchdog_cycles = 200000;
    fsn_tb_tests::begin_stream(e, s);
    e.targets_defined_after_abort = 0;
    e.expect_error_bound = 1;
    e.run_streams();
    e.wait_idle();
    fsn_tb_tests::expect_partials(e, partials, primitive_entries);
    e.finish_checks();
    if (!e.model.passes[0].aborted) e.fail("the pass with the short draw was not aborted");
    foreach (e.log_entries[i])
      if (e.log_entries[i].code == ERR_VERTEX_COUNT && e.log_entries[i].abort &&
          e.log_entries[i].info[32])
        limit_entry = 1;
    if (!limit_entry) e.fail("no ERR_VERTEX_COUNT entry of the vertex wait limit");

    // the driver's numbering goes on, so the next vertex is ahead of the short draw
    after.next_address = s.next_address + 40'h100_0000;
    after.next_seq = s.next_seq;
    after.next_draw_id = s.next_draw_id;
    after.next_handle = s.next_handle;
    fsn_tb_tests::smoke(after);
    foreach (after.memory[a]) e.dram.memory[a] = after.memory[a];
    fsn_tb_color::next_frame(e, after);
    e.run_streams();
    e.wait_idle();
    e.finish_checks();
    if (e.model.passes.size() < 1 || !e.model.passes[0].ended || e.model.passes[0].aborted)
      e.fail("the pass after the short draw did not run to its end");
  endtask

  // abort with a pool release pending

  // A pass on a 3-chunk pool renders in part, and the first write burst after
  // binning has resumed gets an error response, so that the pass aborts while
  // the release of the pool is still pending in the binner. The next pass on the
  // same pool then overflows it in turn.
  static task release_abort(fsn_tb_env e);
    fsn_tb_scene s = new();
    int partials, primitive_entries;
    bit reached = 0;
    bit done = 0;

    s.pool_chunks = 3;
    fsn_tb_tests::abort_scene(s, 64, 32);
    s.begin_pass(64, 32);
    process::self().srandom(62);
    void'(fsn_tb_tests::pool_filler(s, 64, 32, 4));
    s.end_pass();
    fsn_tb_tests::begin_decoded_stream(e, s);
    e.targets_defined_after_abort = 0;
    e.tolerate_reclaimed_tags = 1;
    e.expect_error_bound = 1;
    fork
      begin
        e.run_streams();
        e.wait_idle();
        done = 1;
      end
      begin
        while (!done && !reached) begin
          @(posedge e.vif.clk);
          if (fsn_tb_tests::pbuf.renders == 1 && fsn_tb_tests::pbuf.pool_written) reached = 1;
        end
        if (reached) begin
          e.dram.write_error_at = e.dram.write_bursts + 1;
          $display("[%0d] write burst %0d will take the error", e.vif.cycle, e.dram.write_error_at);
        end
      end
    join
    if (!reached) e.fail("binning never resumed after the first partial render");
    fsn_tb_tests::expect_partials(e, partials, primitive_entries);

    // The model has no quads for the aborted pass, so the update log would charge
    // the depth updates of its partial render to the next pass on the same tiles.
    e.check_updates_enabled = 0;
    e.finish_checks();
    e.check_updates_enabled = 1;
    fsn_tb_tests::pbuf.compare();
    e.dram.write_error_at = 0;
    if (!e.model.passes[0].aborted) e.fail("the first pass was not aborted");
    if (e.model.passes.size() < 2 || !e.model.passes[1].ended || e.model.passes[1].aborted)
      e.fail("the pass after the abort did not run to its end");
    $display("%0d partial renders in both passes", partials);
  endtask

  // dispatch

  static function bit runs(string test);
    string names[$] = '{
        "axi_errors",
        "axi_outstanding",
        "return_stall",
        "scissor",
        "clip_planes",
        "short_draw",
        "release_abort",
        "clip_ears"
    };
    foreach (names[i]) if (names[i] == test) return 1;
    return 0;
  endfunction

  static task run(string test, fsn_tb_env e);
    case (test)
      "axi_errors": axi_errors(e);
      "axi_outstanding": axi_outstanding(e);
      "return_stall": return_stall(e);
      "scissor": begin
        scissor_scene(e.scene);
        e.run_test();
      end
      "clip_planes": clip_planes(e);
      "short_draw": short_draw(e);
      "clip_ears": clip_ears(e);
      default: release_abort(e);
    endcase
  endtask

endclass
