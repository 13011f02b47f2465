// scenes of the directed and random tests
class fsn_tb_tests;

  static function void triangle(fsn_tb_scene s, real x0, real y0, real x1, real y1, real x2,
                                real y2, real z = 0.5, real w = 1.0);
    ref_vertex_t list[$];
    list.push_back(s.make_vertex(x0, y0, z, w));
    list.push_back(s.make_vertex(x1, y1, z, w));
    list.push_back(s.make_vertex(x2, y2, z, w));
    void'(s.draw(TOPO_LIST, list));
  endfunction

  static function void random_draw(fsn_tb_scene s, fsn_topology_e topology, int vertices,
                                   bit restart = 0, bit shader_depth = 0, bit may_discard = 0);
    ref_vertex_t list[$];
    for (int i = 0; i < vertices; i++) begin
      if (restart && i > 3 && $urandom_range(0, 5) == 0) list.push_back(s.restart_marker());
      else list.push_back(s.random_vertex());
    end
    void'(s.draw(topology, list, restart, shader_depth, may_discard));
  endfunction

  static function void smoke(fsn_tb_scene s);
    s.begin_pass(16, 16);
    triangle(s, -0.9, -0.8, 0.7, -0.6, 0.1, 0.9);
    s.end_pass();
  endfunction

  static function void lists(fsn_tb_scene s);
    s.begin_pass(40, 24);
    random_draw(s, TOPO_LIST, 12);
    random_draw(s, TOPO_LIST, 14);
    s.end_pass();
  endfunction

  static function void strips(fsn_tb_scene s);
    s.begin_pass(48, 40);
    random_draw(s, TOPO_STRIP, 10);
    random_draw(s, TOPO_STRIP, 16, 1);
    s.add(raster_packet(CULL_BACK, 1, 1));
    random_draw(s, TOPO_STRIP, 12, 1);
    s.end_pass();
  endfunction

  static function void fans(fsn_tb_scene s);
    s.begin_pass(33, 33);
    random_draw(s, TOPO_FAN, 8);
    s.add(raster_packet(CULL_FRONT, 0, 1));
    random_draw(s, TOPO_FAN, 14, 1);
    s.add(raster_packet(CULL_NONE, 1, 0));
    random_draw(s, TOPO_FAN, 9, 1);
    s.end_pass();
  endfunction

  // two overlapping layers per compare function, then a pass with D32F
  static function void depth(fsn_tb_scene s);
    for (int format = 0; format < 2; format++) begin
      s.begin_pass(24, 20, 4'b0001, FMT_RGBA8, 0, 0, fsn_depth_format_e'(format));
      for (int func = 0; func < 8; func++) begin
        s.add(depth_packet(1, func % 3 != 2, fsn_cmp_e'(func), func % 2, 0));
        triangle(s, -1.0, -1.0, 1.0, -1.0, -1.0, 1.0, 0.25 + 0.0625 * func);
        triangle(s, 1.0, 1.0, -1.0, 1.0, 1.0, -0.6, 0.75 - 0.0625 * func);
        random_draw(s, TOPO_LIST, 3);
      end
      s.end_pass();
    end
  endfunction

  static function void write_masks(fsn_tb_scene s);
    fsn_blend_target_t blend = '0;
    s.begin_pass(20, 18, 4'b0011);
    for (int mask = 0; mask < 16; mask++) begin
      blend.write_mask = mask;
      s.add(blend_target_packet(0, blend));
      blend.write_mask = ~mask;
      s.add(blend_target_packet(1, blend));
      s.add(depth_packet(1, 1, CMP_ALWAYS, 1, 0));
      random_draw(s, TOPO_LIST, 3);
    end
    s.end_pass();
  endfunction

  // every format in both layouts, cleared; RGB565 once with dither
  static function void formats(fsn_tb_scene s);
    for (int format = 0; format < 4; format++) begin
      for (int layout = 0; layout < 2; layout++) begin
        s.begin_pass(18, 14, (1 << s.targets) - 1, fsn_color_format_e'(format), layout);
        if (format == FMT_RGB565 && layout == 0) s.add(dither_packet(1));
        random_draw(s, TOPO_STRIP, 6);
        s.end_pass();
      end
    end
  endfunction

  // stencil functions and operations on both faces over overlapping layers
  static function void stencil(fsn_tb_scene s);
    s.begin_pass(20, 20);
    for (int layer = 0; layer < 8; layer++) begin
      fsn_stencil_state_t st;
      st.enable = 1;
      st.front.func = fsn_cmp_e'(layer);
      st.front.fail_op = fsn_stencil_op_e'(layer);
      st.front.depth_fail_op = fsn_stencil_op_e'((layer + 3) % 8);
      st.front.pass_op = fsn_stencil_op_e'((layer + 5) % 8);
      st.front.ref_value = 8'(40 * layer + 3);
      st.front.read_mask = layer % 2 ? 8'hFF : 8'h7E;
      st.front.write_mask = layer % 3 ? 8'hFF : 8'hF0;
      st.back = st.front;
      st.back.func = fsn_cmp_e'(7 - layer);
      st.back.pass_op = fsn_stencil_op_e'((layer + 1) % 8);
      s.add(stencil_packet(st));
      s.add(depth_packet(1, layer % 2, fsn_cmp_e'((layer + 2) % 8), 1, 0));
      random_draw(s, TOPO_STRIP, 5);
    end
    s.end_pass();
  endfunction

  // fans on a 16x16 target whose shared edges run through sample points
  static function void edges(fsn_tb_scene s);
    real ring_x[9];
    real ring_y[9];
    ring_x = '{2.375, 2.375, 8.375, 14.375, 14.375, 14.375, 8.375, 2.375, 2.375};
    ring_y = '{8.125, 2.125, 2.125, 2.125, 8.125, 14.125, 14.125, 14.125, 8.125};
    for (int layer = 0; layer < 2; layer++) begin
      ref_vertex_t list[$];
      s.begin_pass(16, 16);
      s.add(depth_packet(1, 1, CMP_ALWAYS, 1, 0));
      list.push_back(s.make_vertex(8.375 / 8.0 - 1.0, 8.125 / 8.0 - 1.0, 0.5, 1.0));
      for (int i = 0; i < 9; i++) begin
        int k = layer == 0 ? i : 8 - i;
        list.push_back(s.make_vertex(ring_x[k] / 8.0 - 1.0, ring_y[k] / 8.0 - 1.0, 0.5, 1.0));
      end
      void'(s.draw(TOPO_FAN, list));
      list.delete();
      list.push_back(s.make_vertex(0.875 / 8.0 - 1.0, 0.625 / 8.0 - 1.0, 0.25, 1.0));
      list.push_back(s.make_vertex(15.875 / 8.0 - 1.0, 0.625 / 8.0 - 1.0, 0.25, 1.0));
      list.push_back(s.make_vertex(0.875 / 8.0 - 1.0, 15.625 / 8.0 - 1.0, 0.25, 1.0));
      list.push_back(s.make_vertex(15.875 / 8.0 - 1.0, 15.625 / 8.0 - 1.0, 0.25, 1.0));
      void'(s.draw(TOPO_STRIP, list));
      s.end_pass();
    end
  endfunction

  static function void sizes(fsn_tb_scene s);
    s.begin_pass(1, 1);
    triangle(s, -1.0, -1.0, 1.0, -1.0, -1.0, 1.0);
    triangle(s, 0.5, 0.5, 1.0, 0.5, 1.0, 1.0);
    s.end_pass();
    s.begin_pass(37, 19, 4'b0011, FMT_RGBA8, 1);
    random_draw(s, TOPO_STRIP, 8);
    s.end_pass();
    s.begin_pass(67, 5);
    random_draw(s, TOPO_FAN, 7);
    s.end_pass();
    s.begin_pass(3, 70);
    random_draw(s, TOPO_LIST, 6);
    s.end_pass();
  endfunction

  // A per-sample pass ending in an odd column and an odd row, on target 0 and the
  // last target, then a resolved pass on target 0 alone. The second pass must not
  // see the row store entries that the first one filled past its last column.
  static function void odd_edge(fsn_tb_scene s);
    logic [3:0] both = 4'(1 | (1 << (s.targets - 1)));
    s.begin_pass(2 * s.tile + 3, 1, both, FMT_RGBA8, 1);
    random_draw(s, TOPO_STRIP, 5);
    s.end_pass();
    s.begin_pass(16, 16);
    random_draw(s, TOPO_STRIP, 5);
    s.end_pass();
    s.begin_pass(s.tile + 1, 3, both, FMT_RGBA16F, 1);
    random_draw(s, TOPO_STRIP, 5);
    s.end_pass();
    s.begin_pass(16, 16);
    random_draw(s, TOPO_STRIP, 5);
    s.end_pass();
  endfunction

  // load operation in both layouts
  static function void load(fsn_tb_scene s);
    for (int layout = 0; layout < 2; layout++) begin
      s.begin_pass(21, 13, (1 << s.targets) - 1, FMT_RGBA8, layout, 1);
      random_draw(s, TOPO_STRIP, 6);
      s.end_pass();
    end
  endfunction

  // one malformed packet of each kind, each in a pass followed by a clean one
  static function void malformed(fsn_tb_scene s);
    fsn_packet   p;
    ref_vertex_t list[$];
    for (int kind = 0; kind < 14; kind++) begin
      s.begin_pass(16, 16);
      random_draw(s, TOPO_LIST, 3);
      case (kind)
        0: begin
          p = depth_packet(1, 1, CMP_LESS, 1, 0);
          set_unknown_opcode(p, 8'h33);
          s.add(p);
        end
        1: begin
          p = viewport_packet(0, 0, 16, 16, 32'h0, 32'h3F80_0000);
          set_length_field(p, 5);
          s.add(p);
        end
        2: begin
          p = stencil_packet('0);
          cut_at(p, 1);
          s.add(p);
        end
        3: begin
          p = scissor_packet(1, 0, 0, 8, 8);
          drop_last(p, 2);
          s.add(p);
        end
        4: begin
          p = raster_packet(CULL_NONE, 1, 0);
          p.data[0][33] = 1;
          s.add(p);
        end
        5: s.add(viewport_packet(0, 0, 8193, 16, 32'h0, 32'h3F80_0000));
        6: s.add(viewport_packet(0, 0, 16, 16, 32'h8000_0000, 32'h3F80_0000));
        7: begin
          fsn_blend_target_t b = '0;
          b.enable   = 1;
          b.eq_rgb   = BLEND_MULTIPLY;
          b.eq_alpha = BLEND_ADD;
          s.add(blend_target_packet(0, b));
        end
        8: begin
          s.end_pass();
          s.add(draw_packet(TOPO_LIST, 0, 0, 0, 16'hF000, 16'hF000, 3));
          s.begin_pass(16, 16);
        end
        9: begin
          s.end_pass();
          s.add(pass_end_packet());
          s.begin_pass(16, 16);
        end
        10: s.begin_pass(16, 16);
        11: begin
          list.delete();
          for (int i = 0; i < 4; i++) list.push_back(s.random_vertex());
          void'(s.draw(TOPO_LIST, list, 0, 0, 0, 6, 3));
        end
        12: begin
          list.delete();
          for (int i = 0; i < 3; i++) list.push_back(s.random_vertex());
          void'(s.draw(TOPO_LIST, list, 0, 0, 0, 3, 5));
        end
        default: s.add(draw_packet(TOPO_LIST, 0, 0, 0, 16'hE000, 16'hE000, 0));
      endcase
      random_draw(s, TOPO_LIST, 3);
      s.end_pass();
      s.begin_pass(16, 16);
      random_draw(s, TOPO_STRIP, 5);
      s.end_pass();
    end
  endfunction

  // Random scenes with one bit of a header, a state or draw word, or a last flag
  // flipped per pass. In one stream of eight the random pass also has two
  // surfaces that share a word, or one that wraps. That choice comes from a hash
  // of the key rather than the random generator, so every other draw of a stream
  // stays as it was before surfaces were chosen.
  static function void fuzz(fsn_tb_scene s, int passes, int unsigned key = 0);
    for (int p = 0; p < passes; p++) begin
      int first = s.packets.size();
      int pick;
      int word;
      int flip;
      fsn_packet victim;
      random_scene(s, 1, 0);
      begin
        // a new packet object draws from this thread's generator
        string state = process::self().get_randstate();
        fuzz_surfaces(s, fsn_ref_shader::mix(32'h5EED_0B1A + p, key));
        process::self().set_randstate(state);
      end
      pick   = $urandom_range(first, s.packets.size() - 1);
      victim = s.packets[pick];
      word   = victim.pass_begin ? 0 : $urandom_range(0, victim.data.size() - 1);
      flip   = $urandom_range(0, 63);
      if (!victim.pass_begin && $urandom_range(0, 7) == 0) begin
        victim.last[word] = !victim.last[word];
        flip = 64;
      end else begin
        victim.data[word][flip] = !victim.data[word][flip];
      end
      $display("fuzz: packet %0d (opcode %h) word %0d %s %0d", pick, victim.data[0][7:0], word,
               flip == 64 ? "last flag" : "bit", flip);
      s.begin_pass(16, 16);
      random_draw(s, TOPO_STRIP, 5);
      s.end_pass();
    end
  endfunction

  static function void fuzz_surfaces(fsn_tb_scene s, logic [31:0] hash);
    int t = 0;
    int kind_low = hash[10:8] % fsn_tb_scene::SURFACE_KINDS;
    int kind_high = hash[14:12] % fsn_tb_scene::SURFACE_KINDS;
    string conflict;
    if (hash[2:0] != 0) return;
    while (!s.desc.target_enable[t]) t++;
    if (kind_low == kind_high || hash[4]) begin
      if (kind_low == fsn_tb_scene::SURFACE_POOL) kind_low = fsn_tb_scene::SURFACE_HEADER;
      s.wrap_surface(kind_low, t);
    end else begin
      s.overlap_surfaces(kind_low, t, kind_high, t);
    end
    rewrite_pass(s);
    conflict = fsn_ref_stream::surface_conflict(s.desc, s.pool_base, s.pool_chunks);
    $display("fuzz: surfaces moved, %s", conflict == "" ? "none overlaps or wraps" : conflict);
  endfunction

  // all_features adds the other formats and the load operation to RGBA8 cleared targets
  // a PASS_END without last swallows the next begin packet, so that pass is discarded whole
  static function void stretch(fsn_tb_scene s);
    fsn_packet p;
    s.begin_pass(16, 16);
    random_draw(s, TOPO_LIST, 3);
    p = pass_end_packet();
    p.last[0] = 0;
    s.add(p);
    s.begin_pass(16, 16);
    random_draw(s, TOPO_LIST, 3);
    s.end_pass();
    s.begin_pass(16, 16);
    random_draw(s, TOPO_STRIP, 5);
    s.end_pass();
  endfunction

  static function void random_scene(fsn_tb_scene s, int passes, bit all_features = 1);
    for (int p = 0; p < passes; p++) begin
      int width = $urandom_range(1, 80);
      int height = $urandom_range(1, 80);
      int draws = $urandom_range(1, 5);
      logic [3:0] enable = $urandom_range(1, (1 << s.targets) - 1);
      fsn_color_format_e format = all_features ? fsn_color_format_e'($urandom_range(
          0, 3
      )) : FMT_RGBA8;
      bit load = all_features ? $urandom_range(0, 1) : 0;
      bit per_sample = $urandom_range(0, 1);
      fsn_depth_format_e depth_format = fsn_depth_format_e'($urandom_range(0, 1));
      s.begin_pass(width, height, enable, format, per_sample, load, depth_format);
      for (int d = 0; d < draws; d++) begin
        bit test = $urandom_range(0, 1);
        bit write = $urandom_range(0, 1);
        bit early = $urandom_range(0, 1);
        fsn_cmp_e func = fsn_cmp_e'($urandom_range(0, 7));
        fsn_cull_e cull = fsn_cull_e'($urandom_range(0, 2));
        fsn_topology_e topology = fsn_topology_e'($urandom_range(0, 2));
        s.add(depth_packet(test, write, func, early, 0));
        s.add(raster_packet(cull, $urandom_range(0, 1), $urandom_range(0, 1)));
        random_draw(s, topology, $urandom_range(3, 12), $urandom_range(0, 1), $urandom_range(0, 1),
                    $urandom_range(0, 1));
      end
      s.end_pass();
    end
  endfunction

  // streams, each on a freshly reset block

  static bit models_started;

  // a new scene with its own model, after a reset unless it is the first
  static task begin_stream(fsn_tb_env e, fsn_tb_scene s);
    fsn_ref_model model = new();
    e.scene = s;
    if (!models_started) begin
      fork
        e.watchdog();
      join_none
      e.start();
      models_started = 1;
    end else begin
      e.cmd.stop = 1;
      e.reset_block(10);
      e.model = model;
      e.monitor.model = model;
      e.shader.model = model;
      e.cmd = new(e.vif, e.knobs);
      e.vertex = new(e.vif, e.knobs, e.cmd);
      e.cmd.packets = s.packets;
      e.vertex.items = s.vertices;
      model.memory = s.memory;
      model.pool_chunks = s.pool_chunks;
      model.pool_base = s.pool_base;
      e.dram.memory = s.memory;
    end
    fsn_tb_updates::clear();
    e.shader.restart();
    e.monitor.last_cmd_cycle = 0;
    e.monitor.abort_edges = 0;
    e.targets_defined_after_abort = 1;
    e.tolerate_reclaimed_tags = 0;
    e.expect_error_bound = 0;
    e.repeated_entries = 0;
    e.idle_cycle = 0;
    e.watchdog_start = e.vif.cycle;
    e.dram.last_response_cycle = 0;
    e.dram.read_bursts = 0;
    e.dram.write_bursts = 0;
    e.dram.window_reads = 0;
    e.dram.window_writes = 0;
    e.dram.window_first_read = 0;
    e.dram.error_sent = 0;
    e.injected.delete();
    e.log_entries.delete();
    e.epoch_offset = 0;
    e.program_registers();
  endtask

  // The stream runs until the given count of window bursts, where its threads
  // are stopped for a reset in traffic, or until the block is idle.
  static task run_until_window(fsn_tb_env e, int writes, int reads, output bit reached_window);
    bit reached = 0;
    fork
      begin
        fork
          begin
            e.run_streams();
            e.wait_idle();
          end
          begin
            while (!(writes > 0 && e.dram.window_writes >= writes) &&
                   !(reads > 0 && e.dram.window_reads >= reads))
            @(posedge e.vif.clk);
            reached = 1;
          end
        join_any
        disable fork;
      end
    join
    e.cmd.stop = 1;
    reached_window = reached;
  endtask

  static task read_counter(fsn_tb_env e, logic [11:0] address, output int value);
    logic [31:0] data;
    e.apb.read(address, data);
    value = data;
  endtask

  // Each partial render logs ERR_POOL_OVERFLOW, or ERR_POOL_PRIMITIVE while the
  // primitive that overflowed the last epoch is still being binned, and takes an epoch.
  // The entries themselves are matched against the model's pool predictions.
  static task expect_partials(fsn_tb_env e, output int partials, output int primitive_entries);
    int overflow_entries = 0;
    primitive_entries = 0;
    read_counter(e, 12'h13C, partials);
    e.read_log();
    foreach (e.log_entries[i]) begin
      if (e.log_entries[i].code == ERR_POOL_OVERFLOW && !e.log_entries[i].abort) overflow_entries++;
      if (e.log_entries[i].code == ERR_POOL_PRIMITIVE && !e.log_entries[i].abort)
        primitive_entries++;
    end
    if (overflow_entries + primitive_entries != partials)
      e.fail($sformatf(
             "%0d partial renders counted, but %0d ERR_POOL_OVERFLOW and %0d ERR_POOL_PRIMITIVE logged",
             partials,
             overflow_entries,
             primitive_entries
             ));
    e.epoch_offset = partials;
  endtask

  // the stream to its end, its partial renders accounted and every check run
  static task finish_stream(fsn_tb_env e, output int partials, output int primitive_entries);
    e.run_streams();
    e.wait_idle();
    expect_partials(e, partials, primitive_entries);
    e.finish_checks();
  endtask

  static function logic [31:0] image_crc(fsn_tb_env e, ref_pass pass, int t);
    fsn_target_desc_t d = pass.desc.target[t];
    int row = int'(pass.desc.width) * bytes_per_pixel(d.format) * (d.per_sample ? 4 : 1);
    logic [31:0] crc = '1;
    for (int y = 0; y < pass.desc.height; y++) begin
      for (int b = 0; b < row; b++) begin
        longint a = longint'(d.base) + longint'(y) * d.pitch + b;
        crc = crc32_update(crc, e.dram.memory.exists(a) ? e.dram.memory[a] : 8'h00);
      end
    end
    return ~crc;
  endfunction

  static function void print_crcs(fsn_tb_env e, string label);
    foreach (e.model.passes[p]) begin
      if (!e.model.passes[p].ended || e.model.passes[p].aborted) continue;
      for (int t = 0; t < MAX_RTS; t++)
      if (e.model.passes[p].desc.target_enable[t])
        $display(
            "IMAGE_CRC %s pass %0d target %0d %08h", label, p, t, image_crc(e, e.model.passes[p], t)
        );
    end
  endfunction

  // partial renders

  // Every vertex record takes at least 18 bytes of the block stream, which has at
  // most pool_chunks - 1 chunks in one epoch, the rest going to list segments.
  static function int least_partials(int triangles, int pool_chunks);
    longint bytes = 54 * longint'(triangles);
    longint room = 4096 * longint'(pool_chunks - 1);
    return int'((bytes + room - 1) / room) - 1;
  endfunction

  // independent triangles with vertices of their own, at least two pixels on a side
  static function void small_triangles(fsn_tb_scene s, int count, int x0, int y0, int x1, int y1,
                                       int width, int height);
    ref_vertex_t list[$];
    for (int i = 0; i < count; i++) begin
      real x = $urandom_range(x0, x1 - 3) + $urandom_range(0, 7) / 8.0;
      real y = $urandom_range(y0, y1 - 3) + $urandom_range(0, 7) / 8.0;
      real dx = 2.0 + $urandom_range(0, 8 * (x1 - int'(x) - 2)) / 8.0;
      real dy = 2.0 + $urandom_range(0, 8 * (y1 - int'(y) - 2)) / 8.0;
      real z = $urandom_range(1, 999) / 1000.0;
      if (x + dx > x1) dx = x1 - x;
      if (y + dy > y1) dy = y1 - y;
      list.push_back(s.pixel_vertex(x, y, z, width, height));
      list.push_back(s.pixel_vertex(x + dx, y, z, width, height));
      list.push_back(s.pixel_vertex(x, y + dy, z, width, height));
    end
    void'(s.draw(TOPO_LIST, list));
  endfunction

  // Draws of 32 triangles, one block each, with a new depth state per draw, then a
  // draw on the first tile alone; returns the triangles binned. Every block is fetched
  // on its own by the render side, so the draws are few and full.
  static function int pool_filler(fsn_tb_scene s, int width, int height, int draws);
    for (int d = 0; d < draws; d++) begin
      s.add(depth_packet(1, 1, d % 3 == 0 ? CMP_LEQUAL : CMP_LESS, d % 2, 0));
      small_triangles(s, 32, 0, 0, width, height, width, height);
    end
    small_triangles(s, 16, 0, 0, 16, 16, width, height);
    return 32 * draws + 16;
  endfunction

  // the filler, then a pass that waits behind the partial renders
  static function int partial_scene(fsn_tb_scene s, int width, int height, int draws);
    int triangles;
    s.begin_pass(width, height);
    process::self().srandom(7);
    triangles = pool_filler(s, width, height, draws);
    s.end_pass();
    s.begin_pass(40, 24);
    process::self().srandom(8);
    random_draw(s, TOPO_STRIP, 8);
    s.end_pass();
    return triangles;
  endfunction

  static task partial(fsn_tb_env e);
    int pools[$] = '{3, 4, 5, 6, 7, 8, 4096};
    int counts[$];
    int triangles;
    int partials, primitive_entries;
    int exactly_one = 0;
    fsn_tb_scene s;

    // the same stream on every pool
    foreach (pools[i]) begin
      s = new();
      s.pool_chunks = pools[i];
      triangles = partial_scene(s, 64, 32, 10);
      begin_stream(e, s);
      finish_stream(e, partials, primitive_entries);
      print_crcs(e, $sformatf("pool %0d", pools[i]));
      $display("pool of %0d chunks: %0d partial renders", pools[i], partials);
      counts.push_back(partials);
      if (partials < least_partials(triangles, pools[i]))
        e.fail($sformatf(
               "%0d partial renders on a pool of %0d chunks, at least %0d expected",
               partials,
               pools[i],
               least_partials(
                   triangles, pools[i]
               )
               ));
      if (pools[i] >= 1024 && partials != 0)
        e.fail($sformatf("%0d partial renders on a pool of %0d chunks", partials, pools[i]));
      if (primitive_entries != 0)
        e.fail($sformatf(
               "ERR_POOL_PRIMITIVE logged %0d times for small triangles", primitive_entries));
      if (partials == 1) exactly_one++;
    end
    if (exactly_one == 0) e.fail($sformatf("no pool gave exactly one partial render: %p", counts));

    // one tile, minimal pool, write responses later than read data
    s = new();
    s.pool_chunks = 3;
    s.begin_pass(16, 16);
    triangles = pool_filler(s, 16, 16, 10);
    s.end_pass();
    e.knobs.write_latency_min = 300;
    e.knobs.write_latency_max = 400;
    e.knobs.read_latency_min  = 20;
    e.knobs.read_latency_max  = 60;
    begin_stream(e, s);
    finish_stream(e, partials, primitive_entries);
    $display("one tile, pool of 3 chunks: %0d partial renders", partials);
    if (partials < least_partials(triangles, 3))
      e.fail($sformatf(
             "%0d partial renders on the one-tile target, at least %0d expected",
             partials,
             least_partials(
                 triangles, 3
             )
             ));
    e.knobs.write_latency_min = 100;
    e.knobs.write_latency_max = 400;
    e.knobs.read_latency_min  = 100;
    e.knobs.read_latency_max  = 400;
  endtask

  // a triangle pair over a target one tile row high and more than 128 tiles wide in the large
  // build, so that the first triangle alone needs more list segments than a 3-chunk pool holds
  static task partial_span(fsn_tb_env e);
    fsn_tb_scene s = new();
    int width = 129 * 32, height = 16;
    int tiles;
    int least;
    int partials, primitive_entries;
    ref_vertex_t list[$];
    s.pool_chunks = 3;
    s.begin_pass(width, height);
    list.push_back(s.pixel_vertex(0, 0, 0.25, width, height));
    list.push_back(s.pixel_vertex(width, 0, 0.5, width, height));
    list.push_back(s.pixel_vertex(0, height, 0.75, width, height));
    list.push_back(s.pixel_vertex(width, height, 0.5, width, height));
    void'(s.draw(TOPO_STRIP, list));
    small_triangles(s, 8, 0, 0, 64, 16, width, height);
    s.end_pass();

    // tiles that the first triangle touches: a tile whose left edge is a pixel inside it
    tiles = 0;
    for (int ty = 0; ty * s.tile < height; ty++)
      for (int tx = 0; tx * s.tile < width; tx++)
        if (real'(tx * s.tile) + 1.0 < real'(width) * (1.0 - real'(ty * s.tile) / height)) tiles++;
    least = (tiles + 127) / 128 - 1;

    begin_stream(e, s);
    finish_stream(e, partials, primitive_entries);
    $display("%0d tiles under the first triangle: %0d partial renders, %0d ERR_POOL_PRIMITIVE",
             tiles, partials, primitive_entries);
    if (partials < least)
      e.fail($sformatf("%0d partial renders, at least %0d expected", partials, least));
    if (least > 1 && primitive_entries < least - 1)
      e.fail($sformatf(
             "%0d ERR_POOL_PRIMITIVE logged, at least %0d expected", primitive_entries, least - 1));
  endtask

  // Small triangles on the first tile fill most of a 3-chunk pool, then one triangle over a
  // row of tiles runs it out partway along its walk, so the overflow entry names that
  // triangle's draw and a tile past its first. It spans fewer tiles than the pool holds
  // alone, which keeps the spill of the partial render short in the large build.
  static task partial_midway(fsn_tb_env e);
    fsn_tb_scene s = new();
    int fill = 96, span_tiles = 72;
    int width, height = 16;
    int partials, primitive_entries, midway = 0;
    logic [15:0] big_draw;
    ref_vertex_t list[$];
    void'($value$plusargs("MIDWAY_FILL=%d", fill));
    void'($value$plusargs("MIDWAY_TILES=%d", span_tiles));
    width = span_tiles * s.tile;
    s.pool_chunks = 3;
    s.begin_pass(width, height);
    process::self().srandom(9);
    small_triangles(s, fill, 0, 0, s.tile, height, width, height);
    list.push_back(s.pixel_vertex(0, 0, 0.25, width, height));
    list.push_back(s.pixel_vertex(width, 0, 0.5, width, height));
    list.push_back(s.pixel_vertex(0, height, 0.75, width, height));
    big_draw = s.draw(TOPO_LIST, list);
    s.end_pass();

    begin_stream(e, s);
    finish_stream(e, partials, primitive_entries);
    foreach (e.log_entries[i]) begin
      tb_log_entry_t entry = e.log_entries[i];
      if (entry.code != ERR_POOL_OVERFLOW && entry.code != ERR_POOL_PRIMITIVE) continue;
      $display("%s for draw %0d at tile %0d", entry.code.name(), entry.info[33:18],
               entry.info[17:0]);
      if (entry.info[33:18] == big_draw && entry.info[17:0] != 0) midway++;
    end
    $display("%0d small triangles, one over %0d tiles: %0d partial renders", fill, span_tiles,
             partials);
    if (midway == 0)
      e.fail($sformatf(
             "no pool entry names draw %0d past its first tile, so the pool never ran out partway along it",
             big_draw
             ));
  endtask

  // an AXI error on a spill write, then one on a reload read, each followed by a clean pass
  static task partial_error(fsn_tb_env e);
    for (int kind = 0; kind < 2; kind++) begin
      fsn_tb_scene s = new();
      int partials, primitive_entries;
      logic [31:0] epoch;
      s.pool_chunks = 3;
      s.begin_pass(16, 16);
      void'(pool_filler(s, 16, 16, 10));
      s.end_pass();
      s.begin_pass(16, 16);
      random_draw(s, TOPO_STRIP, 5);
      s.end_pass();
      begin_stream(e, s);
      e.targets_defined_after_abort = 0;
      e.tolerate_reclaimed_tags = 1;
      e.expect_error_bound = 1;
      e.dram.window_low = s.spill_low[0];
      e.dram.window_high = s.spill_high[0];
      e.dram.window_write_error_at = kind == 0 ? 3 : 0;
      e.dram.window_read_error_at = kind == 1 ? 2 : 0;
      e.dram.error_resp = kind == 0 ? AXI_SLVERR : AXI_DECERR;
      e.run_streams();
      e.wait_idle();
      expect_partials(e, partials, primitive_entries);

      // a partial render cut short by the abort may not have taken its epoch
      e.apb.read(REG_LAST_EPOCH, epoch);
      if (partials > 0 && int'(epoch[15:0]) == e.model.epochs + partials - 1)
        e.epoch_offset = partials - 1;
      e.finish_checks();
      if (!e.dram.error_sent)
        e.fail($sformatf(
               "no %s burst of the spill surfaces took the error (%0d reads, %0d writes)",
               kind == 0 ? "write" : "read",
               e.dram.window_reads,
               e.dram.window_writes
               ));
      e.dram.window_write_error_at = 0;
      e.dram.window_read_error_at = 0;
      e.dram.window_low = 0;
      e.dram.window_high = 0;
    end
  endtask

  // a reset during a spill and one during a reload, each followed by a checked pass
  static task partial_reset(fsn_tb_env e);
    for (int kind = 0; kind < 2; kind++) begin
      fsn_tb_scene s = new();
      fsn_tb_scene after = new();
      bit reached_window;
      int partials, primitive_entries;
      s.pool_chunks = 3;
      s.begin_pass(16, 16);
      void'(pool_filler(s, 16, 16, 10));
      s.end_pass();
      begin_stream(e, s);
      e.dram.window_low  = s.spill_low[0];
      e.dram.window_high = s.spill_high[0];
      run_until_window(e, kind == 0 ? 3 : 0, kind == 1 ? 2 : 0, reached_window);
      if (!reached_window)
        e.fail($sformatf(
               "the stream ended with %0d spill reads and %0d spill writes, so no reset %s",
               e.dram.window_reads,
               e.dram.window_writes,
               kind == 0 ? "during a spill" : "during a reload"
               ));
      else
        $display(
            "reset after %0d spill writes and %0d spill reads",
            e.dram.window_writes,
            e.dram.window_reads
        );
      e.dram.window_low = 0;
      e.dram.window_high = 0;

      after.next_address = s.next_address + 40'h100_0000;
      after.pool_base = s.pool_base + 40'h100_0000;
      lists(after);
      begin_stream(e, after);
      finish_stream(e, partials, primitive_entries);
    end
  endtask

  // clipping

  // samples of a pass covered by a range of draws; where the mesh is one plane of
  // clip-space z at w = 1, samples inside its region and depth range are covered exactly once
  typedef struct {
    int pass_index;
    int first_draw;
    int last_draw;
    bit planar;
    real z0, zx, zy;
    real x0, y0, x1, y1;
  } mesh_check_t;

  static mesh_check_t meshes[$];

  static function void add_mesh(int pass_index, int first_draw, int last_draw, bit planar = 0,
                                real z0 = 0.0, real zx = 0.0, real zy = 0.0, real x0 = 0.0,
                                real y0 = 0.0, real x1 = 0.0, real y1 = 0.0);
    mesh_check_t c;
    c.pass_index = pass_index;
    c.first_draw = first_draw;
    c.last_draw = last_draw;
    c.planar = planar;
    c.z0 = z0;
    c.zx = zx;
    c.zy = zy;
    c.x0 = x0;
    c.y0 = y0;
    c.x1 = x1;
    c.y1 = y1;
    meshes.push_back(c);
  endfunction

  static function void check_meshes(fsn_tb_env e);
    foreach (meshes[m]) begin
      mesh_check_t c = meshes[m];
      int count[int];
      int width, height;
      int twice = 0, missed = 0, outside = 0, filled = 0;
      if (c.pass_index >= e.model.passes.size()) begin
        e.fail($sformatf("mesh %0d: the model has no pass %0d", m, c.pass_index));
        continue;
      end
      width  = e.model.passes[c.pass_index].desc.width;
      height = e.model.passes[c.pass_index].desc.height;
      foreach (e.model.quads[key]) begin
        ref_quad_t q = e.model.quads[key];
        if (q.pass_index != c.pass_index || q.draw_id < c.first_draw || q.draw_id > c.last_draw)
          continue;
        for (int b = 0; b < 16; b++) begin
          if (q.raster_coverage[b]) begin
            int px = 2 * q.quad_x + (b / 4) % 2, py = 2 * q.quad_y + b / 8;
            count[(py*width+px)*4+b%4]++;
          end
        end
      end
      for (int py = 0; py < height; py++) begin
        for (int px = 0; px < width; px++) begin
          for (int sample = 0; sample < 4; sample ++) begin
            int key = (py * width + px) * 4 + sample;
            int n = count.exists(key) ? count[key] : 0;
            real sx = px + 0.5 + SAMPLE_DX[sample] / 256.0;
            real sy = py + 0.5 + SAMPLE_DY[sample] / 256.0;
            real z = c.z0 + c.zx * sx + c.zy * sy;
            bit in_region = sx > c.x0 + 0.01 && sx < c.x1 - 0.01 && sy > c.y0 + 0.01 && sy < c.y1 - 0.01;
            if (n > 1) twice++;
            if (n > 0) filled++;
            if (!c.planar) continue;
            if (in_region && z > 0.01 && z < 0.99 && n != 1) missed++;
            if ((z < -0.01 || z > 1.01) && n != 0) outside++;
          end
        end
      end
      $display("mesh %0d (pass %0d, draws %0d to %0d): %0d samples covered", m, c.pass_index,
               c.first_draw, c.last_draw, filled);
      if (twice > 0) e.fail($sformatf("mesh %0d: %0d samples covered twice", m, twice));
      if (missed > 0) e.fail($sformatf("mesh %0d: %0d samples inside it missed", m, missed));
      if (outside > 0)
        e.fail($sformatf("mesh %0d: %0d samples covered outside the depth range", m, outside));
    end
  endfunction

  // fan around a sample point whose spokes run through sample points, its ring scaled by
  // reach; z is one plane, so the near and far planes cut it along straight lines
  static function void clip_fan(fsn_tb_scene s, real reach, real slope, bit reverse);
    real ring_x[9] = '{-1, -1, 0, 1, 1, 1, 0, -1, -1};
    real ring_y[9] = '{0, -1, -1, -1, 0, 1, 1, 1, 0};
    real cx = 32.375, cy = 32.125;
    ref_vertex_t list[$];
    int first;
    list.push_back(s.pixel_vertex(cx, cy, 0.5, 64, 64));
    for (int i = 0; i < 9; i++) begin
      int k = reverse ? 8 - i : i;
      real x = cx + reach * ring_x[k], y = cy + reach * ring_y[k];
      list.push_back(s.pixel_vertex(x, y, 0.5 + slope * (x - cx), 64, 64));
    end
    first = s.draw(TOPO_FAN, list);
    add_mesh(s.pass_count - 1, first, first, 1, 0.5 - slope * cx, slope, 0.0, cx - reach,
             cy - reach, cx + reach, cy + reach);
  endfunction

  // grid of quads, two triangles each, outer lines beyond the guard band, z one plane
  static function void clip_grid(fsn_tb_scene s, real z0, real zx, real zy);
    real lines[5] = '{-9000.5, 10.375, 32.375, 50.625, 9000.25};
    int first = -1, last;
    for (int j = 0; j < 4; j++) begin
      ref_vertex_t list[$];
      for (int i = 0; i < 4; i++) begin
        real xa = lines[i], xb = lines[i+1], ya = lines[j], yb = lines[j+1];
        list.push_back(s.pixel_vertex(xa, ya, z0 + zx * xa + zy * ya, 64, 64));
        list.push_back(s.pixel_vertex(xb, ya, z0 + zx * xb + zy * ya, 64, 64));
        list.push_back(s.pixel_vertex(xa, yb, z0 + zx * xa + zy * yb, 64, 64));
        list.push_back(s.pixel_vertex(xb, ya, z0 + zx * xb + zy * ya, 64, 64));
        list.push_back(s.pixel_vertex(xb, yb, z0 + zx * xb + zy * yb, 64, 64));
        list.push_back(s.pixel_vertex(xa, yb, z0 + zx * xa + zy * yb, 64, 64));
      end
      last = s.draw(TOPO_LIST, list);
      if (first < 0) first = last;
    end
    add_mesh(s.pass_count - 1, first, last, 1, z0, zx, zy, -100.0, -100.0, 200.0, 200.0);
  endfunction

  static function void clip_scene(fsn_tb_scene s);
    ref_vertex_t list[$];
    ref_vertex_t v;
    int first, last;

    // a vertex at w = 0 with the others behind the eye, and the same with w = -0
    s.begin_pass(64, 64);
    s.add(depth_packet(1, 1, CMP_ALWAYS, 0, 0));
    for (int k = 0; k < 4; k++) begin
      list.delete();
      v = s.clip_vertex(k == 0 ? 0.0 : 0.5, k == 0 ? 0.0 : 0.25, 0.0, 0.0);
      if (k == 1) v.w = 32'h8000_0000;
      list.push_back(v);
      list.push_back(s.clip_vertex(0.2, -0.3, -0.5, -1.0));
      list.push_back(s.clip_vertex(-0.4, 0.1, -0.8, k == 3 ? -0.0001 : -2.0));
      void'(s.draw(TOPO_LIST, list));
    end

    // w = 0 with the others in front, a triangle reaching to infinity
    list.delete();
    list.push_back(s.clip_vertex(0.5, 0.5, 0.0, 0.0));
    list.push_back(s.clip_vertex(-0.5, -0.5, 0.5, 1.0));
    list.push_back(s.clip_vertex(0.5, -0.5, 0.5, 1.0));
    void'(s.draw(TOPO_LIST, list));

    // a ground plane whose rows run from w = 1.5 through w = 0 to behind the eye
    first = -1;
    for (int j = 0; j < 4; j++) begin
      list.delete();
      for (int i = 0; i < 5; i++) begin
        real w0 = 1.5 - 0.5 * j, w1 = 1.0 - 0.5 * j;
        list.push_back(s.clip_vertex(0.5 * (i - 2), -0.5, 0.5 * w0 + 0.05, w0));
        list.push_back(s.clip_vertex(0.5 * (i - 2), -0.5, 0.5 * w1 + 0.05, w1));
      end
      last = s.draw(TOPO_STRIP, list);
      if (first < 0) first = last;
    end
    add_mesh(s.pass_count - 1, first, last);
    s.end_pass();

    // the same fan inside every plane, which needs no clipping
    s.begin_pass(64, 64);
    s.add(depth_packet(1, 1, CMP_ALWAYS, 0, 0));
    clip_fan(s, 20.0, 0.0, 0);
    s.end_pass();

    // fans cut by the near and far planes and by the guard band, in both windings
    for (int reverse = 0; reverse < 2; reverse++) begin
      s.begin_pass(64, 64);
      s.add(depth_packet(1, 1, CMP_ALWAYS, 0, 0));
      clip_fan(s, 20.0, 0.05, reverse);
      s.end_pass();
      s.begin_pass(64, 64);
      s.add(depth_packet(1, 1, CMP_ALWAYS, 0, 0));
      clip_fan(s, 20000.0, 0.0, reverse);
      s.end_pass();
      s.begin_pass(64, 64);
      s.add(depth_packet(1, 1, CMP_ALWAYS, 0, 0));
      clip_fan(s, 20000.0, 0.02, reverse);
      s.end_pass();
    end

    // grids across the near, far and guard-band planes
    s.begin_pass(64, 64);
    s.add(depth_packet(1, 1, CMP_ALWAYS, 0, 0));
    clip_grid(s, 0.5, 0.0, 0.0);
    s.end_pass();
    s.begin_pass(64, 64);
    s.add(depth_packet(1, 1, CMP_ALWAYS, 0, 0));
    clip_grid(s, -0.3, 0.03, 0.012);
    s.end_pass();

    // slivers that snap to zero area, directly and after near clipping
    s.begin_pass(64, 64);
    list.delete();
    list.push_back(s.pixel_vertex(10.0, 10.0, 0.5, 64, 64));
    list.push_back(s.pixel_vertex(40.0, 10.001, 0.5, 64, 64));
    list.push_back(s.pixel_vertex(25.0, 10.0005, 0.5, 64, 64));
    list.push_back(s.pixel_vertex(12.0, 30.0, 0.5, 64, 64, 2.0));
    list.push_back(s.pixel_vertex(50.0, 30.0007, 0.5, 64, 64, 0.5));
    list.push_back(s.pixel_vertex(31.0, 30.0003, 0.5, 64, 64, 3.0));
    list.push_back(s.pixel_vertex(12.0, 50.0, -0.5, 64, 64));
    list.push_back(s.pixel_vertex(50.0, 50.0009, 0.5, 64, 64));
    list.push_back(s.pixel_vertex(31.0, 50.0004, 0.5, 64, 64));
    void'(s.draw(TOPO_LIST, list));
    s.end_pass();

    // a viewport reaching past 8192, so that unclipped triangles are clamped to the guard band
    s.begin_pass(64, 64);
    s.add(viewport_packet(8191, 0, 8192, 64, 32'h0, 32'h3F80_0000));
    list.delete();
    list.push_back(s.clip_vertex(1.9, 0.5, 0.5, 1.0));
    list.push_back(s.clip_vertex(0.5, -0.5, 0.5, 1.0));
    list.push_back(s.clip_vertex(1.95, -0.9, 0.5, 1.0));
    list.push_back(s.clip_vertex(1.9, 0.5, 0.5, 1.0));
    list.push_back(s.clip_vertex(1.95, -0.5, 0.5, 1.0));
    list.push_back(s.clip_vertex(1.99, -0.9, 0.5, 1.0));
    void'(s.draw(TOPO_LIST, list));
    s.end_pass();

    // The near-plane cut of the first edge overflows to x = +infinity, and the right plane's cut
    // towards it then has a NaN x with a finite w. Only the rule on non-finite x, y and z culls it.
    s.begin_pass(64, 64);
    list.delete();
    v   = s.clip_vertex(0.0, 0.0, 0.0, 0.0);
    v.x = 32'hFE9D_FC87;
    v.z = 32'h7A83_A7C6;
    v.w = 32'h7B03_A7C6;
    list.push_back(v);
    v   = s.clip_vertex(0.0, 0.0, 0.0, 0.0);
    v.x = 32'h7F70_BDC2;
    v.z = 32'hFA83_A7C6;
    v.w = 32'h7B03_A7C6;
    list.push_back(v);
    list.push_back(s.clip_vertex(0.0, 0.5, 0.5, 1.0));
    void'(s.draw(TOPO_LIST, list));
    s.end_pass();

    // a sliver through three corners of the guard band, cut to 8 vertices
    s.begin_pass(64, 64);
    s.add(viewport_packet(0, 0, 1, 1, 32'h0, 32'h3F80_0000));
    list.delete();
    for (int i = 0; i < 3; i++) begin
      logic [31:0] sliver[3][4];
      sliver = '{
          '{32'h47b9_faba, 32'h47ba_1a03, 32'h4016_b605, 32'h40b9_da92},
          '{32'h4602_7eb5, 32'hc606_31d5, 32'hb2d2_f5ce, 32'h3f06_31d4},
          '{32'hc731_89d5, 32'hc731_89ce, 32'h4031_89cc, 32'h4031_89c6}
      };
      v = s.clip_vertex(0.0, 0.0, 0.0, 0.0);
      {v.x, v.y, v.z, v.w} = {sliver[i][0], sliver[i][1], sliver[i][2], sliver[i][3]};
      list.push_back(v);
    end
    void'(s.draw(TOPO_LIST, list));
    s.end_pass();
  endfunction

  static task clip(fsn_tb_env e);
    fsn_tb_scene s = new();
    int partials, primitive_entries;
    clip_scene(s);
    begin_stream(e, s);
    finish_stream(e, partials, primitive_entries);
    check_meshes(e);
  endtask

  // targets at the size limits

  // passes on a target at the width limit and one at the height limit (edges), or a viewport at
  // the size limit over a small target
  static function void large_scene(fsn_tb_scene s, bit edges);
    ref_vertex_t list[$];
    int limit = 8192;
    for (int axis = 0; axis < 2 && edges; axis++) begin
      int width = axis == 0 ? limit : 16, height = axis == 0 ? 16 : limit;
      s.begin_pass(width, height);

      // one sliver along the whole target, one small triangle in the middle
      list.delete();
      list.push_back(s.pixel_vertex(axis ? 1.5 : 0.5, axis ? 0.5 : 1.5, 0.3, width, height));
      list.push_back(s.pixel_vertex(
                     axis ? 3.75 : limit - 0.75, axis ? limit - 0.75 : 3.75, 0.6, width, height));
      list.push_back(s.pixel_vertex(axis ? 15.5 : 40.5, axis ? 40.5 : 15.5, 0.4, width, height));
      list.push_back(s.pixel_vertex(axis ? 2 : 3000, axis ? 3000 : 2, 0.2, width, height));
      list.push_back(s.pixel_vertex(axis ? 8 : 3100, axis ? 3100 : 8, 0.2, width, height));
      list.push_back(s.pixel_vertex(axis ? 14 : 3010, axis ? 3010 : 14, 0.2, width, height));

      // vertices on the guard band, which is twice the viewport here
      list.push_back(s.make_vertex(axis ? -0.5 : 2.0, axis ? 2.0 : -0.5, 0.1, 1.0));
      list.push_back(s.make_vertex(axis ? -1.0 : 0.99, axis ? 0.99 : -1.0, 0.1, 1.0));
      list.push_back(s.make_vertex(axis ? 1.0 : 0.99, axis ? 0.99 : 1.0, 0.1, 1.0));
      list.push_back(s.make_vertex(axis ? 0.0 : -2.0, axis ? -2.0 : 0.0, 0.1, 2.0));
      list.push_back(s.make_vertex(axis ? -1.0 : -0.999, axis ? -0.999 : -1.0, 0.1, 2.0));
      list.push_back(s.make_vertex(axis ? 1.0 : -0.999, axis ? -0.999 : 1.0, 0.1, 2.0));
      void'(s.draw(TOPO_LIST, list));
      s.end_pass();
    end

    // vertices just inside the guard band
    if (edges) return;
    s.begin_pass(96, 80);
    s.add(viewport_packet(0, 0, 8192, 8192, 32'h0, 32'h3F80_0000));
    list.delete();
    list.push_back(s.make_vertex(-1.99, -1.995, 0.5, 1.0));
    list.push_back(s.make_vertex(1.98, -1.999, 0.5, 1.0));
    list.push_back(s.make_vertex(-1.999, 1.97, 0.5, 1.0));
    list.push_back(s.make_vertex(-2.0, -2.0, 0.25, 1.5));
    list.push_back(s.make_vertex(-1.97, -2.0, 0.25, 1.5));
    list.push_back(s.make_vertex(-2.0, -1.97, 0.25, 1.5));
    void'(s.draw(TOPO_LIST, list));
    s.end_pass();
  endfunction

  static task size_limits(fsn_tb_env e, bit edges);
    fsn_tb_scene s = new();
    int partials, primitive_entries;
    large_scene(s, edges);
    begin_stream(e, s);
    finish_stream(e, partials, primitive_entries);
  endtask

  // ordering

  // Eight full-target layers drawn back to front in one draw, so that every quad at a
  // position is dispatched within a few cycles; separate draws would be a block fetch apart.
  static task reverse(fsn_tb_env e);
    fsn_tb_scene s = new();
    int partials, primitive_entries;
    for (int pass = 0; pass < 2; pass++) begin
      ref_vertex_t list[$];
      s.begin_pass(16, 16);
      s.add(depth_packet(1, 1, pass == 0 ? CMP_LESS : CMP_ALWAYS, 1, 0));
      for (int layer = 0; layer < 8; layer++) begin
        real z = 0.9 - 0.1 * layer;
        list.push_back(s.pixel_vertex(0, 0, z, 16, 16));
        list.push_back(s.pixel_vertex(16, 0, z, 16, 16));
        list.push_back(s.pixel_vertex(0, 16, z, 16, 16));
        list.push_back(s.pixel_vertex(16, 0, z, 16, 16));
        list.push_back(s.pixel_vertex(16, 16, z, 16, 16));
        list.push_back(s.pixel_vertex(0, 16, z, 16, 16));
      end
      void'(s.draw(TOPO_LIST, list));
      s.end_pass();
    end
    begin_stream(e, s);
    e.shader.reverse_enable = 1;
    e.shader.reverse_x = 3;
    e.shader.reverse_y = 2;
    e.shader.reverse_group = 4;
    finish_stream(e, partials, primitive_entries);
    $display("%0d groups of quads at (3, 2) returned in reverse, %0d quads, group sizes %p",
             e.shader.reversed_groups, e.shader.reversed_quads, e.shader.group_sizes);
    if (e.shader.reversed_groups < 2)
      e.fail($sformatf(
             "%0d groups returned in reverse order, 2 or more expected", e.shader.reversed_groups));
    if (e.shader.reverse_order_faults > 0)
      e.fail($sformatf(
             "%0d held returns were taken out of reverse order", e.shader.reverse_order_faults));
    if (e.shader.reversed_quads != 16)
      e.fail($sformatf("%0d quads at (3, 2) were returned, 16 expected", e.shader.reversed_quads));
  endtask

  // quad rate

  // per-tile timeline relative to the first tile's list, then stalls by cause
  static function void timeline_report();
    longint unsigned base;
    if (fsn_tb_updates::tile_times.size() == 0) return;
    base = fsn_tb_updates::tile_times[0].list_ready;
    $display(
        "timeline: tile x y buffer list start raster_first raster_last retired wout_start free");
    foreach (fsn_tb_updates::tile_times[i]) begin
      tb_tile_time_t t = fsn_tb_updates::tile_times[i];
      $display("timeline: %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d", i, t.tile_x, t.tile_y,
               t.buffer, t.list_ready - base, t.start - base, t.raster_first - base,
               t.raster_last - base, t.retired - base, t.wout_start - base, t.free - base);
    end
    foreach (fsn_tb_updates::stalls[cause])
    $display("stall: %0d cycles, %s", fsn_tb_updates::stalls[cause], cause);
  endfunction

  // Eight layers of tile-sized triangle pairs, drawn front to back. The scene is
  // large enough that the first tile's list reads and the last tile's write-out
  // stay below 5% of the window from the first dispatch to the last retirement.
  static task rate(fsn_tb_env e);
    fsn_tb_scene s = new();
    int tiles_x = 10, tiles_y = 8;
    int width = tiles_x * s.tile, height = tiles_y * s.tile;
    int partials, primitive_entries;
    int dispatched, killed, rasterized;
    longint unsigned first, last, window, ends;
    real quads_per_clock, whole_pass, target = 0.9 * s.lanes;
    s.begin_pass(width, height);
    s.add(depth_packet(1, 1, CMP_LESS, 1, 0));
    for (int layer = 0; layer < 8; layer++) begin
      ref_vertex_t list[$];
      real z = 0.1 + 0.1 * layer;
      for (int ty = 0; ty < tiles_y; ty++) begin
        for (int tx = 0; tx < tiles_x; tx++) begin
          int x0 = tx * s.tile, y0 = ty * s.tile, x1 = x0 + s.tile, y1 = y0 + s.tile;
          list.push_back(s.pixel_vertex(x0, y0, z, width, height));
          list.push_back(s.pixel_vertex(x1, y0, z, width, height));
          list.push_back(s.pixel_vertex(x0, y1, z, width, height));
          list.push_back(s.pixel_vertex(x1, y0, z, width, height));
          list.push_back(s.pixel_vertex(x1, y1, z, width, height));
          list.push_back(s.pixel_vertex(x0, y1, z, width, height));
        end
      end
      void'(s.draw(TOPO_LIST, list));
    end
    s.end_pass();

    e.knobs.cmd_gap = 0;
    e.knobs.vertex_gap = 0;
    e.knobs.disp_stall = 0;
    e.knobs.ret_gap = 0;
    e.knobs.axi_stall = 0;
    begin_stream(e, s);

    // the render phase starts with the first list read from the pool
    e.dram.window_low  = s.pool_base;
    e.dram.window_high = s.pool_base + 4096 * longint'(s.pool_chunks);
    e.run_streams();
    e.wait_idle();
    first = e.dram.window_first_read;
    last  = e.dram.last_response_cycle;
    read_counter(e, 12'h104, dispatched);
    read_counter(e, 12'h108, killed);
    read_counter(e, 12'h10C, rasterized);
    expect_partials(e, partials, primitive_entries);
    e.finish_checks();

    if (e.dram.window_reads == 0 || last <= first) begin
      e.fail("no list read from the pool, so the render phase is unknown");
      return;
    end
    whole_pass = real'(dispatched + killed) / real'(last - first);
    $display(
        "rate: %0d quads resolved by the depth stage (%0d dispatched, %0d killed early) in %0d cycles from the first list read to the last write response",
        dispatched + killed, dispatched, killed, last - first);
    $display("rate: %.3f quads per clock over the whole pass", whole_pass);
    timeline_report();
    if (fsn_tb_updates::dispatch_count == 0 ||
        fsn_tb_updates::last_retire <= fsn_tb_updates::first_dispatch) begin
      e.fail("no dispatch or no retirement was seen, so the sustained window is unknown");
      return;
    end
    window = fsn_tb_updates::last_retire - fsn_tb_updates::first_dispatch;
    ends = (last - first) - window;
    quads_per_clock = real'(dispatched + killed) / real'(window);
    $display(
        "rate: %.3f quads per clock sustained over %0d cycles from the first dispatch to the last retirement, target %.1f",
        quads_per_clock, window, target);
    $display("rate: the ends of the pass outside that window take %0d cycles, %.1f%% of it", ends,
             100.0 * real'(ends) / real'(window));
    if (partials != 0) e.fail($sformatf("%0d partial renders, none expected", partials));
    if (real'(ends) >= 0.05 * real'(window))
      e.fail("the ends of the pass take 5% of the window or more, so the scene is too small");
    if (rasterized != e.model.quads.size())
      e.fail($sformatf("%0d quads rasterized, the model has %0d", rasterized, e.model.quads.size()
             ));
    if (dispatched + killed != rasterized)
      e.fail($sformatf(
             "%0d quads dispatched and %0d killed early of %0d rasterized",
             dispatched,
             killed,
             rasterized
             ));
    if (quads_per_clock < target)
      e.fail($sformatf(
             "sustained quad rate %.3f is below the target of %.1f quads per clock",
             quads_per_clock,
             target
             ));
  endtask

  // identity

  // Object creation draws from the thread's generator, and the begin packets of the
  // builds differ in their blend packets, so each pass reseeds after its begin packets.
  static function void identity_scene(fsn_tb_scene s);
    int sizes[3][2] = '{'{70, 45}, '{33, 64}, '{16, 16}};
    for (int p = 0; p < 3; p++) begin
      s.begin_pass(sizes[p][0], sizes[p][1], 4'b0011, FMT_RGBA8, p == 1, 0,
                   fsn_depth_format_e'(p % 2));
      process::self().srandom(11 + p);
      for (int d = 0; d < 4; d++) begin
        s.add(depth_packet(
              1, $urandom_range(0, 1), fsn_cmp_e'($urandom_range(0, 7)), $urandom_range(0, 1), 0));
        s.add(raster_packet(
              fsn_cull_e'($urandom_range(0, 2)), $urandom_range(0, 1), $urandom_range(0, 1)));
        random_draw(s, fsn_topology_e'(d % 3), $urandom_range(6, 14), $urandom_range(0, 1),
                    $urandom_range(0, 1), $urandom_range(0, 1));
      end
      s.end_pass();
    end
  endfunction

  static task identity(fsn_tb_env e);
    logic [7:0] first_image[longint];
    int partials, primitive_entries;
    for (int run = 0; run < 2; run++) begin
      fsn_tb_scene s = new();
      int differ = 0;
      identity_scene(s);
      begin_stream(e, s);
      e.shader.latency_seed = run + 1;
      finish_stream(e, partials, primitive_entries);
      print_crcs(e, $sformatf("latency seed %0d", run + 1));
      foreach (e.model.passes[p]) begin
        ref_pass pass = e.model.passes[p];
        for (int t = 0; t < 2; t++) begin
          fsn_target_desc_t d = pass.desc.target[t];
          for (
              longint a = d.base; a < longint'(d.base) + longint'(d.pitch) * pass.desc.height; a++
          ) begin
            logic [7:0] value = e.dram.memory.exists(a) ? e.dram.memory[a] : 8'h00;
            if (run == 0) first_image[a] = value;
            else if (first_image[a] !== value) differ++;
          end
        end
      end
      if (differ > 0)
        e.fail($sformatf("%0d target bytes differ between shader latency seeds 1 and 2", differ));
    end
  endtask

  // malformed streams

  // Each stream is judged alone, and the run passes when 99% of them end in the
  // correct image or a reported error. The failures are listed.
  // Each stream has a seed of its own, so +FIRST_STREAM=n +STREAMS=1 repeats stream n alone.
  static task fuzz_streams(fsn_tb_env e, int streams);
    int failed[$];
    string notes[$];
    int correct;
    int first = 0;
    int unsigned base = $urandom();
    void'($value$plusargs("FIRST_STREAM=%d", first));
    e.report_only = 1;
    if (e.watchdog_cycles < 400000) e.watchdog_cycles = 400000;
    for (int n = first; n < first + streams; n++) begin
      fsn_tb_scene s = new();
      int failures_before = e.failures;
      bit reached_idle = 0;
      logic [31:0] status;
      process::self().srandom(base + n);
      fuzz(s, 1, base + n);
      begin_stream(e, s);
      e.expect_error_bound = 1;
      fork
        begin
          fork
            begin
              e.run_streams();
              e.wait_idle();
              reached_idle = 1;
            end
            repeat (300000) @(posedge e.vif.clk);
          join_any
          disable fork;
        end
      join
      e.cmd.stop = 1;
      if (reached_idle) begin
        e.finish_checks();
      end else begin
        e.apb.read(REG_STATUS, status);
        e.fail($sformatf(
               {
                 "stream %0d not idle after 300,000 cycles: STATUS %h, commands %0s, vertices %0s",
                 " (%0d dropped), %0d quads at the shader, %0d reads and %0d writes outstanding"
               },
               n,
               status,
               e.cmd.done ? "all sent" : "not all sent",
               e.vertex.done ? "all sent" : "not all sent",
               e.vertex.dropped,
               e.shader.in_flight,
               e.dram.reads_out,
               e.dram.writes_out
               ));
      end
      if (e.failures > failures_before) begin
        failed.push_back(n);
        notes.push_back(e.failure_notes[failures_before]);
      end
    end
    correct = streams - failed.size();
    $display("fuzz: %0d of %0d streams ended in the correct image or a reported error (%.1f%%)",
             correct, streams, 100.0 * correct / streams);
    foreach (failed[i]) $display("fuzz: stream %0d failed: %s", failed[i], notes[i]);
    e.report_only = 0;
    e.failures = 0;
    if (correct * 100 < 99 * streams)
      e.fail($sformatf("only %0d of %0d malformed streams ended correctly", correct, streams));
  endtask

  // parameter buffer

  // the decoder follows every render of the streams after this
  static fsn_tb_pbuf pbuf;

  static task begin_decoded_stream(fsn_tb_env e, fsn_tb_scene s);
    begin_stream(e, s);
    if (pbuf == null) begin
      pbuf = new(e);
      fork
        pbuf.run();
      join_none
    end
    pbuf.restart();
  endtask

  static task finish_decoded_stream(fsn_tb_env e, output int partials,
                                    output int primitive_entries);
    finish_stream(e, partials, primitive_entries);
    pbuf.compare();
  endtask

  // the pass being built takes the changed fields of s.desc in its begin packet
  static function void rewrite_pass(fsn_tb_scene s);
    foreach (s.packets[i]) begin
      if (s.packets[i].pass_begin && s.packets[i].pass_index == s.segment) begin
        fsn_packet p = pass_begin_packet(s.desc);
        p.pass_index = s.segment;
        s.packets[i] = p;
      end
    end
  endfunction

  // A triangle inside tile (tx, ty), two pixels or more on a side. In a row of tiles
  // that the target cuts short, its first two vertices lie in the target's last pixel
  // row, so that it is not culled against the frustum.
  static function void tile_triangle(fsn_tb_scene s, ref ref_vertex_t list[$], input int tx,
                                     input int ty, input int width, input int height);
    int  tile = s.tile;
    real x = tx * tile + $urandom_range(0, tile - 8) + $urandom_range(0, 7) / 8.0;
    real y = ty * tile + $urandom_range(0, tile - 8) + $urandom_range(0, 7) / 8.0;
    real z = $urandom_range(1, 999) / 1000.0;
    if (y + 1.0 > height) y = height - 0.75;
    list.push_back(s.pixel_vertex(x, y, z, width, height));
    list.push_back(s.pixel_vertex(x + 2.0 + $urandom_range(0, 3), y + 0.5, z, width, height));
    list.push_back(s.pixel_vertex(x + 0.25, y + 2.0 + $urandom_range(0, 3), z, width, height));
  endfunction

  // Independent and near-clipped triangles, slivers whose bounding boxes cover tiles
  // that they miss, and a strip, then a pass queued behind the first one.
  static function void decode_scene(fsn_tb_scene s, int width, int height);
    ref_vertex_t list[$];
    s.begin_pass(width, height);
    process::self().srandom(21);
    for (int d = 0; d < 6; d++) small_triangles(s, 32, 0, 0, width, height, width, height);
    for (int i = 0; i < 16; i++) begin
      real x0 = $urandom_range(0, width - 1), y0 = $urandom_range(0, height - 1);
      real x1 = $urandom_range(0, width - 1), y1 = $urandom_range(0, height - 1);
      real z = $urandom_range(1, 999) / 1000.0;
      list.push_back(s.pixel_vertex(x0, y0, z, width, height));
      list.push_back(s.pixel_vertex(x1, y1, z, width, height));
      list.push_back(s.pixel_vertex(x1 + 0.75, y1 + 0.5, z, width, height));
    end
    void'(s.draw(TOPO_LIST, list));
    list.delete();

    // near-clipped triangles beside unclipped ones in one draw
    for (int i = 0; i < 24; i++) begin
      for (int k = 0; k < 3; k++) begin
        real x = (real'($urandom_range(0, 2000)) / 1000.0 - 1.0) * 0.9;
        real y = (real'($urandom_range(0, 2000)) / 1000.0 - 1.0) * 0.9;
        real w = 0.5 + real'($urandom_range(0, 1000)) / 1000.0;
        real z = (i % 2 == 0 && k == 0) ? -0.4 : real'($urandom_range(100, 900)) / 1000.0;
        list.push_back(s.make_vertex(x, y, z, w));
      end
    end
    void'(s.draw(TOPO_LIST, list));
    list.delete();
    random_draw(s, TOPO_STRIP, 14);
    s.end_pass();
    s.begin_pass(40, 24);
    random_draw(s, TOPO_STRIP, 8);
    s.end_pass();
  endfunction

  // One stream on pools that give no partial render, one, and several. Each epoch is
  // decoded as its render starts and the lists of each pass, summed over its epochs,
  // must equal the exact overlap of the model.
  static task bin_decode(fsn_tb_env e);
    int pools [$] = '{4096, 6, 4, 3};
    int counts[$];
    int exactly_one = 0, several = 0;
    foreach (pools[i]) begin
      fsn_tb_scene s = new();
      int partials, primitive_entries;
      s.pool_chunks = pools[i];
      decode_scene(s, 96, 64);
      begin_decoded_stream(e, s);
      finish_decoded_stream(e, partials, primitive_entries);
      $display("pool of %0d chunks: %0d partial renders, %0d renders decoded", pools[i], partials,
               pbuf.epochs.size());
      counts.push_back(partials);
      if (pools[i] >= 1024 && partials != 0)
        e.fail($sformatf("%0d partial renders on a pool of %0d chunks", partials, pools[i]));
      if (partials == 1) exactly_one++;
      if (partials >= 2) several++;
    end
    if (exactly_one == 0 || several == 0)
      e.fail($sformatf(
             "the pools %p gave %p partial renders, with none giving one or none several",
             pools,
             counts
             ));
  endtask

  // Write responses 300 to 600 cycles late and read data after 5 to 20, on a target
  // of more than 1,024 tiles. Tiles n and n + 1,024 share a line and a tail-cache
  // entry, so each visit writes the other tile's header and reads its own, while
  // the header write that the previous visit caused is still unanswered. 96 tiles
  // are in rotation, three rounds. A second pass then loads the bottom right tile.
  static task axi_hold(fsn_tb_env e);
    fsn_tb_scene s = new();
    int width = 128 * s.tile, height = 8 * s.tile + 1;
    int tiles_x = 128;
    int partials, primitive_entries;
    fsn_target_desc_t first;
    ref_vertex_t list[$];
    s.begin_pass(width, height);
    first = s.desc.target[0];
    process::self().srandom(31);
    for (int round = 0; round < 3; round++) begin
      for (int n = 0; n < 48; n++) begin
        tile_triangle(s, list, n % tiles_x, n / tiles_x, width, height);
        tile_triangle(s, list, (n + 1024) % tiles_x, (n + 1024) / tiles_x, width, height);
        tile_triangle(s, list, n % tiles_x, n / tiles_x, width, height);
      end
      void'(s.draw(TOPO_LIST, list));
      list.delete();
    end
    s.end_pass();

    s.begin_pass(s.tile, s.tile, 4'b0001, FMT_RGBA8, 0, 1);
    s.desc.target[0].pitch = first.pitch;
    s.desc.target[0].base  = first.base + longint'(7 * s.tile) * first.pitch + (width - s.tile) * 4;
    rewrite_pass(s);
    s.end_pass();

    e.knobs.write_latency_min = 300;
    e.knobs.write_latency_max = 600;
    e.knobs.read_latency_min  = 5;
    e.knobs.read_latency_max  = 20;
    begin_decoded_stream(e, s);
    finish_decoded_stream(e, partials, primitive_entries);
    $display("96 tiles in rotation on %0d, %0d partial renders", tiles_x * 9, partials);
    e.knobs.write_latency_min = 100;
    e.knobs.write_latency_max = 400;
    e.knobs.read_latency_min  = 100;
    e.knobs.read_latency_max  = 400;
  endtask

  // Tiles that share a line alternate, so that one of each pair sits in the tail cache
  // when a small pool overflows.
  static task bin_tail(fsn_tb_env e);
    fsn_tb_scene s = new();
    int width = 288, height = 256;
    int tiles_x = (width + s.tile - 1) / s.tile;
    int partials, primitive_entries;
    ref_vertex_t list[$];
    s.pool_chunks = 4;
    s.begin_pass(width, height);
    process::self().srandom(41);
    for (int d = 0; d < 24; d++) begin
      for (int i = 0; i < 32; i++) begin
        int n = (i % 2) * 64 + (i / 2) % 4;
        tile_triangle(s, list, n % tiles_x, n / tiles_x, width, height);
      end
      void'(s.draw(TOPO_LIST, list));
      list.delete();
    end
    s.end_pass();
    begin_decoded_stream(e, s);
    finish_decoded_stream(e, partials, primitive_entries);
    $display("pool of 4 chunks: %0d partial renders", partials);
    if (partials < 2) e.fail($sformatf("%0d partial renders, at least 2 expected", partials));
  endtask

  // until a write burst is half sent at the port, or the stream is done
  static task wait_half_burst(fsn_tb_env e, ref bit done, output bit reached);
    int beats = 0;
    reached = 0;
    while (!done) begin
      @(posedge e.vif.clk);
      if (e.vif.axi_req.w_valid === 1'b1 && e.vif.axi_rsp.w_ready === 1'b1) begin
        if (e.vif.axi_req.w.last) beats = 0;
        else beats++;
      end
      if (beats > 0) begin
        reached = 1;
        return;
      end
    end
  endtask

  // The stream runs until a write burst is half sent, where its threads are
  // stopped for a reset, or until the block is idle.
  static task run_until_half_burst(fsn_tb_env e, output bit reached);
    bit done = 0;
    fork
      begin
        fork
          begin
            e.run_streams();
            e.wait_idle();
            done = 1;
          end
          wait_half_burst(e, done, reached);
        join_any
        disable fork;
      end
    join
    e.cmd.stop = 1;
  endtask

  // Each draw takes a state version of its own, so the command port keeps pace
  // with binning and the next pass's begin packet is not taken early.
  static function void abort_scene(fsn_tb_scene s, int width, int height);
    s.begin_pass(width, height);
    process::self().srandom(51);
    for (int d = 0; d < 40; d++) begin
      s.add(depth_packet(1, 1, d % 2 == 0 ? CMP_LEQUAL : CMP_LESS, 1, 0));
      small_triangles(s, 6, 0, 0, width, height, width, height);
    end
    s.end_pass();
  endfunction

  // A soft abort while a write burst of the first pass is half sent, after a partial
  // render has left spilled headers, then a pass on the same header array with
  // partial renders of its own. Then a reset while a
  // burst is half sent, and a pass on the same header array and pool, with the
  // array zeroed and the pool as the reset left it.
  static task bin_abort(fsn_tb_env e);
    fsn_tb_scene s = new();
    fsn_tb_scene after = new();
    logic [39:0] header_base;
    int partials, primitive_entries;
    bit reached;
    int tiles;

    s.pool_chunks = 3;
    abort_scene(s, 64, 32);
    header_base = s.desc.header_base;
    s.begin_pass(64, 32);
    s.desc.header_base = header_base;
    rewrite_pass(s);
    process::self().srandom(52);
    for (int d = 0; d < 4; d++) small_triangles(s, 32, 0, 0, 64, 32, 64, 32);
    s.end_pass();
    e.knobs.axi_stall = 60;
    begin_decoded_stream(e, s);
    begin
      bit done = 0;
      fork
        begin
          e.run_streams();
          e.wait_idle();
          done = 1;
        end
        begin
          int beats = 0;
          reached = 0;

          // binning of the second epoch: one render seen and the pool written since
          while (!done && !reached) begin
            @(posedge e.vif.clk);
            if (e.vif.axi_req.w_valid === 1'b1 && e.vif.axi_rsp.w_ready === 1'b1)
              beats = e.vif.axi_req.w.last ? 0 : beats + 1;
            if (beats > 0 && pbuf.renders == 1 && pbuf.pool_written) reached = 1;
          end
          if (reached) begin
            if (e.cmd.begun_pass != 0) e.fail("the next pass had begun before the abort");
            e.apb.write(REG_CONTROL, 32'h3);
            $display("[%0d] soft abort written with a write burst half sent", e.vif.cycle);
          end
          e.knobs.axi_stall = 10;
        end
      join
    end
    if (!reached) e.fail("no write burst was half sent in binning after the first partial render");
    expect_partials(e, partials, primitive_entries);

    // The model has no quads for the aborted pass, so the update log would charge the
    // depth updates of its partial render to the next pass on the same tiles.
    e.check_updates_enabled = 0;
    e.finish_checks();
    e.check_updates_enabled = 1;
    pbuf.compare();
    if (!e.model.passes[0].aborted) e.fail("the first pass was not aborted");
    if (e.model.passes.size() < 2 || !e.model.passes[1].ended || e.model.passes[1].aborted)
      e.fail("the pass after the abort did not run to its end");
    $display("after the abort: %0d partial renders", partials);

    // reset in a half-sent burst
    s = new();
    s.pool_chunks = 3;
    abort_scene(s, 64, 32);
    e.knobs.axi_stall = 60;
    begin_decoded_stream(e, s);
    run_until_half_burst(e, reached);
    e.knobs.axi_stall = 10;
    if (!reached) e.fail("no write burst was half sent before the reset");
    else $display("[%0d] reset with a write burst half sent", e.vif.cycle);

    after.next_address = s.next_address + 40'h100_0000;
    after.pool_base = s.pool_base;
    after.pool_chunks = 3;
    after.begin_pass(64, 32);
    after.desc.header_base = s.desc.header_base;
    rewrite_pass(after);
    process::self().srandom(53);
    for (int d = 0; d < 4; d++) small_triangles(after, 32, 0, 0, 64, 32, 64, 32);
    after.end_pass();
    foreach (e.dram.memory[a]) after.memory[a] = e.dram.memory[a];
    tiles = 4 * ((64 + 31) / 32) * ((32 + 31) / 32);
    for (longint a = 0; a < 16 * tiles; a++) after.memory.delete(longint'(s.desc.header_base) + a);
    begin_decoded_stream(e, after);
    finish_decoded_stream(e, partials, primitive_entries);
    $display("after the reset: %0d partial renders", partials);
  endtask

  // Pointers in memory damaged as the final render starts: the head of the last
  // tile's list, the link of its first segment, the block of its last entry, each
  // past the pool, and a link of a segment to itself. A pair covers the target,
  // and ten draws on the last tile give its list two segments.
  static task bin_corrupt(fsn_tb_env e);
    string kinds[$] = '{"head", "link", "block", "loop"};
    int width = 256, height = 128;
    foreach (kinds[k]) begin
      fsn_tb_scene s = new();
      ref_err_t expected;
      int partials, primitive_entries;
      real x0 = width - s.tile, y0 = height - s.tile;
      ref_vertex_t list[$];
      s.pool_chunks = 6;
      s.begin_pass(width, height);
      list.push_back(s.pixel_vertex(0, 0, 0.9, width, height));
      list.push_back(s.pixel_vertex(width, 0, 0.9, width, height));
      list.push_back(s.pixel_vertex(0, height, 0.9, width, height));
      list.push_back(s.pixel_vertex(width, height, 0.9, width, height));
      void'(s.draw(TOPO_STRIP, list));
      for (int d = 0; d < 10; d++) begin
        list.delete();
        list.push_back(s.pixel_vertex(x0 + 1, y0 + 1, 0.8 - 0.05 * d, width, height));
        list.push_back(s.pixel_vertex(width - 1, y0 + 2 + d, 0.8 - 0.05 * d, width, height));
        list.push_back(s.pixel_vertex(x0 + 2 + d, height - 1, 0.8 - 0.05 * d, width, height));
        s.add(depth_packet(1, 1, d % 2 == 0 ? CMP_LEQUAL : CMP_LESS, 1, 0));
        void'(s.draw(TOPO_LIST, list));
      end
      s.end_pass();
      begin_decoded_stream(e, s);
      pbuf.corrupt_at = 1;
      pbuf.corrupt_kind = kinds[k];
      e.targets_defined_after_abort = 0;
      e.tolerate_reclaimed_tags = 1;
      e.expect_error_bound = 1;
      expected.code = kinds[k] == "loop" ? ERR_CHAIN : ERR_POINTER;
      expected.source = ANY_SOURCE;
      expected.abort = 1;
      expected.info = '0;
      expected.info_mask = '0;
      expected.optional = 0;
      expected.repeats = 0;
      e.injected.push_back(expected);
      finish_decoded_stream(e, partials, primitive_entries);
      pbuf.corrupt_at = 0;
      if (!pbuf.corrupted) e.fail({"the ", kinds[k], " pointer was never damaged"});
      if (!e.model.passes[0].aborted)
        e.fail({"the pass with a damaged ", kinds[k], " pointer was not aborted"});
    end
  endtask

  // tests that run their own streams

  static function bit runs(string test);
    string names[$] = '{
        "partial",
        "partial_span",
        "partial_midway",
        "partial_error",
        "partial_reset",
        "clip",
        "large",
        "large_limit",
        "reverse",
        "rate",
        "identity",
        "fuzz",
        "fuzz_long",
        "bin_decode",
        "axi_hold",
        "bin_tail",
        "bin_abort",
        "bin_corrupt"
    };
    foreach (names[i]) if (names[i] == test) return 1;
    return 0;
  endfunction

  static task run(string test, fsn_tb_env e);
    int streams = 5;
    void'($value$plusargs("STREAMS=%d", streams));
    case (test)
      "partial": begin
        if (e.watchdog_cycles < 4000000) e.watchdog_cycles = 4000000;
        partial(e);
      end
      "partial_span": begin
        if (e.watchdog_cycles < 4000000) e.watchdog_cycles = 4000000;
        partial_span(e);
      end
      "partial_midway": begin
        if (e.watchdog_cycles < 2000000) e.watchdog_cycles = 2000000;
        partial_midway(e);
      end
      "partial_error": partial_error(e);
      "partial_reset": partial_reset(e);
      "clip": clip(e);
      "large": size_limits(e, 0);
      "large_limit": begin
        if (e.watchdog_cycles < 2000000) e.watchdog_cycles = 2000000;
        size_limits(e, 1);
      end
      "reverse": reverse(e);
      "rate": begin
        if (e.watchdog_cycles < 1000000) e.watchdog_cycles = 1000000;
        rate(e);
      end
      "identity": identity(e);
      "bin_decode": begin
        if (e.watchdog_cycles < 2000000) e.watchdog_cycles = 2000000;
        bin_decode(e);
      end
      "axi_hold": begin
        if (e.watchdog_cycles < 2000000) e.watchdog_cycles = 2000000;
        axi_hold(e);
      end
      "bin_tail": begin
        if (e.watchdog_cycles < 2000000) e.watchdog_cycles = 2000000;
        bin_tail(e);
      end
      "bin_abort": bin_abort(e);
      "bin_corrupt": bin_corrupt(e);
      default: fuzz_streams(e, streams);
    endcase
  endtask

endclass
