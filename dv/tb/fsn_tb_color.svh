// scenes and runs of blending, RGBA16F, tile signatures, clear elision and hierarchical Z
class fsn_tb_color;

  // the begin packet of the pass just opened, replaced after its descriptor was edited
  static function void reopen(fsn_tb_scene s, fsn_pass_t desc);
    for (int i = s.packets.size() - 1; i >= 0; i--) begin
      if (!s.packets[i].pass_begin) continue;
      s.packets[i] = pass_begin_packet(desc);
      s.packets[i].pass_index = s.segment;
      break;
    end
    s.desc = desc;
  endfunction

  // a pass on the surfaces of an earlier descriptor
  static function void same_surfaces(fsn_tb_scene s, fsn_pass_t desc, bit write_all);
    desc.write_all = write_all;
    s.desc = desc;
    s.segment = s.pass_count;
    s.pass_count++;
    s.spill_low.push_back(desc.depth_spill_base);
    s.spill_high.push_back(desc.depth_spill_base + 40'h100_0000);
    s.add(pass_begin_packet(desc));
    s.default_state(desc.width, desc.height);
  endfunction

  static function fsn_blend_target_t blend_of(int eq_rgb, int eq_alpha, int src_rgb, int dst_rgb,
                                              int src_alpha, int dst_alpha,
                                              logic [3:0] write_mask = 4'hF, bit enable = 1);
    fsn_blend_target_t b;
    b.enable = enable;
    b.eq_rgb = fsn_blend_eq_e'(eq_rgb);
    b.eq_alpha = fsn_blend_eq_e'(eq_alpha);
    b.src_rgb = fsn_blend_factor_e'(src_rgb);
    b.dst_rgb = fsn_blend_factor_e'(dst_rgb);
    b.src_alpha = fsn_blend_factor_e'(src_alpha);
    b.dst_alpha = fsn_blend_factor_e'(dst_alpha);
    b.write_mask = write_mask;
    return b;
  endfunction

  // Fixed-point formats clamp the constant, so their constants stay in [0, 1].
  // RGBA16F takes it as given, so values outside that range are tried there.
  static function void constant_color(fsn_tb_scene s, fsn_color_format_e format);
    logic [31:0] c[4];
    real wide[4] = '{1.5, -0.25, 0.625, 2.0};
    for (int i = 0; i < 4; i++)
    c[i] = fsn_tb_scene::f32_of(
        format == FMT_RGBA16F ? wide[i] : real'($urandom_range(0, 256)) / 256.0);
    s.add(blend_constant_packet(c));
  endfunction

  // every equation and factor

  // In the first pass draw d uses equation d / 15 and factor d % 15 on target
  // 0, so every factor meets every equation as source and as destination, for
  // color and for alpha. The other targets shift both. The per-sample pass and
  // the pass with only some targets enabled take 15 of the draws each.
  static function void blend_scene(fsn_tb_scene s, fsn_color_format_e format);
    for (int pass = 0; pass < 3; pass++) begin
      logic [3:0] enable = pass < 2 ? (1 << s.targets) - 1 : s.targets == 4 ? 4'b1010 : 4'b0010;
      int first = pass == 0 ? 0 : 15 * pass, last = pass == 0 ? 75 : 15 * pass + 15;
      s.begin_pass(22, 18, enable, format, pass == 1);
      constant_color(s, format);
      if (format == FMT_RGB565) s.add(dither_packet(pass != 1));
      s.add(depth_packet(1, 0, CMP_ALWAYS, 1, 0));
      for (int d = first; d < last; d++) begin
        int k = d % 15, eq = d / 15;
        for (int t = 0; t < s.targets; t++) begin
          logic [3:0] mask = d % 4 == 3 ? 4'(d + t) : 4'hF;
          s.add(blend_target_packet(
                t,
                blend_of(
                    (eq + t) % 5,
                    (eq + 2 * t + 1) % 5,
                    (k + 5 * t) % 15,
                    (k + 4 + 3 * t + eq) % 15,
                    (k + 7 * t + 2 + eq) % 15,
                    (14 - k + t + eq) % 15,
                    mask,
                    (d + t) % 6 != 5 || t == 0)
                ));
        end
        fsn_tb_tests::random_draw(s, TOPO_STRIP, 5);
      end
      s.end_pass();
    end
  endfunction

  // translucent layers over every sample, returned in any order
  static function void layer_scene(fsn_tb_scene s, fsn_color_format_e format);
    int width = 2 * s.tile, height = s.tile;
    s.begin_pass(width, height, (1 << s.targets) - 1, format);
    if (format == FMT_RGB565) s.add(dither_packet(1));
    s.add(depth_packet(1, 0, CMP_ALWAYS, 1, 0));
    for (int t = 0; t < s.targets; t++)
    s.add(blend_target_packet(
          t,
          blend_of(
              t % 2 ? BLEND_REVERSE_SUBTRACT : BLEND_ADD,
              BLEND_ADD,
              FACTOR_SRC_ALPHA,
              FACTOR_ONE_MINUS_SRC_ALPHA,
              FACTOR_ONE,
              FACTOR_ONE_MINUS_SRC_ALPHA)
          ));
    for (int layer = 0; layer < 12; layer++) begin
      ref_vertex_t list[$];
      real z = 0.05 + 0.07 * layer;
      list.push_back(s.pixel_vertex(0, 0, z, width, height));
      list.push_back(s.pixel_vertex(width, 0, z, width, height));
      list.push_back(s.pixel_vertex(0, height, z, width, height));
      list.push_back(s.pixel_vertex(width, height, z, width, height));
      void'(s.draw(TOPO_STRIP, list));
    end
    s.end_pass();
  endfunction

  // each advanced equation with one target, then two targets, which are refused
  // Every covered sample takes 27 to 131 clocks of the shared advanced unit, so
  // each equation draws one random triangle on a small target. A random triangle
  // can miss every sample, so each equation also draws a fixed half of a 2x2
  // pixel block, its own in a 5x3 grid of such blocks.
  static function void advanced_scene(fsn_tb_scene s, fsn_color_format_e format);
    int width = 12, height = 8;
    for (int layout = 0; layout < 2; layout++) begin
      s.begin_pass(width, height, 4'b0001, format, layout);
      if (format == FMT_RGB565) s.add(dither_packet(layout == 0));
      s.add(depth_packet(1, 0, CMP_ALWAYS, 1, 0));
      for (int eq = BLEND_MULTIPLY; eq <= BLEND_HSL_LUMINOSITY; eq++) begin
        logic [3:0] mask = eq % 5 == 0 ? 4'b0111 : 4'hF;
        int x = 2 * ((eq - BLEND_MULTIPLY) % 5) + 1, y = 2 * ((eq - BLEND_MULTIPLY) / 5) + 1;
        ref_vertex_t block[$];
        s.add(blend_target_packet(0, blend_of(eq, eq, eq % 15, (eq + 3) % 15, 0, 0, mask)));
        block.push_back(s.pixel_vertex(x, y, 0.5, width, height));
        block.push_back(s.pixel_vertex(x + 2, y, 0.5, width, height));
        block.push_back(s.pixel_vertex(x, y + 2, 0.5, width, height));
        void'(s.draw(TOPO_LIST, block));
        fsn_tb_tests::random_draw(s, TOPO_STRIP, 3);
      end
      s.end_pass();
    end
    if (s.targets < 2) return;
    s.begin_pass(width, height, 4'b0011, format, 0);
    s.add(blend_target_packet(0, blend_of(BLEND_SCREEN, BLEND_SCREEN, 0, 0, 0, 0)));
    fsn_tb_tests::random_draw(s, TOPO_LIST, 3);
    s.end_pass();
  endfunction

  // The model's update log is counted per equation and layout, because a
  // random triangle can miss every sample and leave its equation untested.
  static function void advanced_samples(fsn_tb_env e);
    int blended[2][fsn_blend_eq_e], passes[2];
    foreach (e.model.passes[p]) begin
      ref_pass pass = e.model.passes[p];
      int layout = pass.desc.target[0].per_sample;
      if (pass.desc.target_enable != 4'b0001) continue;
      passes[layout]++;
      foreach (pass.log[i]) begin
        fsn_blend_target_t b = pass.draws[pass.log[i].draw_number].state.render.blend.target[0];
        if (!pass.log[i].color_write || !b.enable) continue;
        blended[layout][b.eq_rgb]++;
      end
    end

    for (int layout = 0; layout < 2; layout++) begin
      string name = layout ? "per-sample" : "per-pixel";
      if (passes[layout] != 1) begin
        e.fail($sformatf("%s layout has %0d one-target passes", name, passes[layout]));
        continue;
      end
      for (int eq = BLEND_MULTIPLY; eq <= BLEND_HSL_LUMINOSITY; eq++) begin
        fsn_blend_eq_e equation = fsn_blend_eq_e'(eq);
        int count = blended[layout].exists(equation) ? blended[layout][equation] : 0;
        $display("advanced coverage: %s %s %0d samples", equation.name(), name, count);
        if (count == 0)
          e.fail($sformatf("%s blended no sample in the %s layout", equation.name(), name));
      end
    end
  endfunction

  static task blend(fsn_tb_env e, fsn_color_format_e format, bit advanced);
    fsn_tb_scene s = new();
    int partials, primitive_entries;
    fsn_ref_stream::refuse_blend = 0;
    fsn_ref_stream::refuse_rgba16f = 0;
    fsn_ref_stream::refuse_advanced = 0;
    if (advanced) advanced_scene(s, format);
    else begin
      blend_scene(s, format);
      layer_scene(s, format);
    end
    fsn_tb_tests::begin_stream(e, s);
    fsn_tb_tests::finish_stream(e, partials, primitive_entries);
    if (advanced) advanced_samples(e);
  endtask

  // blending throughput

  // The shader returns after 50 to 60 cycles, so the tags allow more quads a
  // clock than the color banks retire with a read each, and returns wait on
  // retirement whenever it falls behind. Finding 15 states that a bank's
  // read-modify-write rate is above the shading bound of 1.46 and 0.37 quads a
  // clock, so retirement on the blending workload must reach that bound.
  static task blend_rate(fsn_tb_env e);
    fsn_tb_scene s = new();
    int tiles_x = 6, tiles_y = 4;
    int width = tiles_x * s.tile, height = tiles_y * s.tile;
    int partials, primitive_entries, retired;
    longint unsigned first, last, offered = 0, stalled = 0;
    real quads_per_clock, bound = s.lanes == 4 ? 1.46 : 0.37;
    bit measuring = 1;
    fsn_ref_stream::refuse_blend = 0;
    s.begin_pass(width, height);
    s.add(depth_packet(1, 0, CMP_ALWAYS, 1, 0));
    s.add(blend_target_packet(
          0,
          blend_of(
              BLEND_ADD,
              BLEND_ADD,
              FACTOR_SRC_ALPHA,
              FACTOR_ONE_MINUS_SRC_ALPHA,
              FACTOR_ONE,
              FACTOR_ONE_MINUS_SRC_ALPHA)
          ));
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
    e.knobs.shader_latency_min = 50;
    e.knobs.shader_latency_max = 60;
    fsn_tb_tests::begin_stream(e, s);
    e.dram.window_low  = s.pool_base;
    e.dram.window_high = s.pool_base + 4096 * longint'(s.pool_chunks);
    fork
      while (measuring) begin
        @(posedge e.vif.clk);
        for (int lane = 0; lane < s.lanes; lane++) begin
          if (e.vif.ret_valid[lane] !== 1'b1) continue;
          offered++;
          if (e.vif.ret_ready[lane] !== 1'b1) stalled++;
        end
      end
    join_none
    e.run_streams();
    e.wait_idle();
    measuring = 0;
    first = e.dram.window_first_read;
    last = e.dram.last_response_cycle;
    fsn_tb_tests::read_counter(e, 12'h100, retired);
    fsn_tb_tests::expect_partials(e, partials, primitive_entries);
    e.finish_checks();
    if (e.dram.window_reads == 0 || last <= first) begin
      e.fail("no list read from the pool, so the render phase is unknown");
      return;
    end
    quads_per_clock = real'(retired) / real'(last - first);
    $display("blend rate: %0d quads retired in %0d cycles, %.3f a clock, bound %.2f", retired,
             last - first, quads_per_clock, bound);
    $display("blend rate: returns waited in %0d of %0d offered lane cycles (%.1f%%)", stalled,
             offered, offered > 0 ? 100.0 * stalled / offered : 0.0);
    if (retired != e.model.quads.size())
      e.fail($sformatf("%0d quads retired, the model has %0d", retired, e.model.quads.size()));
    if (quads_per_clock < bound)
      e.fail($sformatf(
             "blended retirement %.3f quads a clock is below the shading bound of %.2f",
             quads_per_clock,
             bound
             ));
  endtask

  // RGBA16F

  // Both layouts with clear and load, blended draws, a sparse pass, and then the
  // filler stream on a pool of 4 chunks, so that RGBA16F tiles spill and reload.
  static task rgba16f(fsn_tb_env e);
    fsn_tb_scene s = new();
    int partials, primitive_entries;
    fsn_ref_stream::refuse_blend   = 0;
    fsn_ref_stream::refuse_rgba16f = 0;
    for (int layout = 0; layout < 2; layout++) begin
      for (int load = 0; load < 2; load++) begin
        s.begin_pass(19 + 7 * layout, 13 + 11 * load, (1 << s.targets) - 1, FMT_RGBA16F, layout,
                     load);
        constant_color(s, FMT_RGBA16F);
        fsn_tb_tests::random_draw(s, TOPO_STRIP, 6);
        s.add(blend_target_packet(
              0,
              blend_of(
                  BLEND_ADD,
                  BLEND_MAX,
                  FACTOR_CONSTANT_COLOR,
                  FACTOR_ONE_MINUS_SRC_ALPHA,
                  FACTOR_ONE,
                  FACTOR_ONE)
              ));
        fsn_tb_tests::random_draw(s, TOPO_LIST, 6);
        s.end_pass();
      end
    end
    s.begin_pass(2 * s.tile + 3, s.tile + 5, (1 << s.targets) - 1, FMT_RGBA16F, 1);
    fsn_tb_tests::small_triangles(s, 3, 0, 0, 12, 12, 2 * s.tile + 3, s.tile + 5);
    s.end_pass();
    fsn_tb_tests::begin_stream(e, s);
    fsn_tb_tests::finish_stream(e, partials, primitive_entries);

    s = new();
    s.pool_chunks = 4;
    s.begin_pass(64, 32, (1 << s.targets) - 1, FMT_RGBA16F, 1);
    process::self().srandom(7);
    void'(fsn_tb_tests::pool_filler(s, 64, 32, 10));
    s.end_pass();
    s.begin_pass(40, 24, 4'b0001, FMT_RGBA16F, 0);
    fsn_tb_tests::random_draw(s, TOPO_STRIP, 8);
    s.end_pass();
    if (e.watchdog_cycles < 4000000) e.watchdog_cycles = 4000000;
    fsn_tb_tests::begin_stream(e, s);
    fsn_tb_tests::finish_stream(e, partials, primitive_entries);
    $display("RGBA16F on a pool of 4 chunks: %0d partial renders", partials);
    if (partials == 0) e.fail("no partial render on a pool of 4 chunks, so nothing was spilled");
  endtask

  // clear elision

  // Small triangles in one corner and in the last tile leave most 8x8 blocks
  // unwritten, over targets filled with a pattern. One target loads, the others
  // clear, and one pass has no draw at all.
  static function void elision_scene(fsn_tb_scene s);
    int width = 2 * s.tile + 9, height = s.tile + 5;
    for (int format = FMT_RGBA8; format <= FMT_RGB10A2; format++) begin
      for (int layout = 0; layout < 2; layout++) begin
        fsn_pass_t desc;
        s.begin_pass(width, height, (1 << s.targets) - 1, fsn_color_format_e'(format), layout);
        desc = s.desc;
        desc.target[s.targets-1].load = 1;
        reopen(s, desc);
        fsn_tb_tests::small_triangles(s, 3, 0, 0, 10, 10, width, height);
        fsn_tb_tests::small_triangles(s, 2, width - 8, height - 5, width, height, width, height);
        s.end_pass();
      end
    end
    s.begin_pass(width, height, (1 << s.targets) - 1);
    s.end_pass();
  endfunction

  static task clear_elision(fsn_tb_env e);
    fsn_tb_scene s = new();
    int partials, primitive_entries;
    elision_scene(s);
    fsn_tb_tests::begin_stream(e, s);
    fsn_tb_tests::finish_stream(e, partials, primitive_entries);
  endtask

  // signatures over several frames

  static logic [15:0] frame_seq = 16'd1;
  static int frame_epochs;

  // Frames share their surfaces and draw with the same handles and draw ids, so
  // that the same seed gives the same image. Each extra tile gets a small
  // triangle in front of everything else.
  static function void frame_draws(fsn_tb_scene s, int seed, int extra_x[$], int extra_y[$]);
    int width = s.desc.width, height = s.desc.height;
    s.next_handle = 32'h0000_4000;
    s.next_draw_id = 16'd200;
    s.next_seq = frame_seq;
    process::self().srandom(seed);
    fsn_tb_tests::random_draw(s, TOPO_LIST, 12);
    fsn_tb_tests::random_draw(s, TOPO_STRIP, 9);
    foreach (extra_x[i]) begin
      ref_vertex_t list[$];
      real x = extra_x[i] * s.tile + 2, y = extra_y[i] * s.tile + 2;
      list.push_back(s.pixel_vertex(x, y, 0.01, width, height));
      list.push_back(s.pixel_vertex(x + 6, y, 0.01, width, height));
      list.push_back(s.pixel_vertex(x, y + 5, 0.01, width, height));
      void'(s.draw(TOPO_LIST, list));
    end
    frame_seq = s.next_seq;
  endfunction

  // Inverts the target bytes in memory, leaving the signature array alone. A
  // skipped tile must keep the inverted bytes, and a written one must not.
  static function void spoil_target(fsn_tb_env e, fsn_pass_t desc);
    fsn_target_desc_t d = desc.target[0];
    int row = int'(desc.width) * bytes_per_pixel(d.format) * (d.per_sample ? 4 : 1);
    for (int y = 0; y < desc.height; y++)
    for (int b = 0; b < row; b++) begin
      longint a = longint'(d.base) + longint'(y) * d.pitch + b;
      e.dram.memory[a] = ~(e.dram.memory.exists(a) ? e.dram.memory[a] : 8'h00);
    end
  endfunction

  // The next frame on the same block without a reset. Its model starts from the
  // memory that the frame before left, which that frame's checks compared.
  static task next_frame(fsn_tb_env e, fsn_tb_scene s);
    fsn_ref_model model = new();
    frame_epochs += e.model.epochs;
    e.scene = s;
    e.model = model;
    e.monitor.model = model;
    e.shader.model = model;
    e.cmd = new(e.vif, e.knobs);
    e.vertex = new(e.vif, e.knobs, e.cmd);
    e.cmd.packets = s.packets;
    e.vertex.items = s.vertices;
    model.memory = e.dram.memory;
    model.pool_chunks = s.pool_chunks;
    model.pool_base = s.pool_base;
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
    e.dram.window_reads = 0;
    e.dram.window_writes = 0;
    e.dram.window_first_read = 0;
    e.dram.window_write_error_at = 0;
    e.dram.error_sent = 0;
    e.injected.delete();
    e.log_entries.delete();
    e.epoch_offset = frame_epochs;
    // the last frame's checks cleared the block's counters
    e.axi_monitor.totals = '{default: 0};
    e.axi_monitor.history.delete();
  endtask

  // one frame to idle, with the tile counters against the model's skips
  static task finish_frame(fsn_tb_env e, string label, int want_written, int want_skipped);
    int written, skipped;
    e.skipped_tiles = 0;
    e.written_tiles = 0;
    e.run_streams();
    e.wait_idle();
    fsn_tb_tests::read_counter(e, 12'h110, skipped);
    fsn_tb_tests::read_counter(e, 12'h114, written);
    e.finish_checks();
    $display("%s: model writes %0d tiles and skips %0d, tile_written %0d, tile_skipped %0d", label,
             e.written_tiles, e.skipped_tiles, written, skipped);
    if (written != e.written_tiles || skipped != e.skipped_tiles)
      e.fail($sformatf(
             "%s: tile_written %0d and tile_skipped %0d, the model writes %0d and skips %0d",
             label,
             written,
             skipped,
             e.written_tiles,
             e.skipped_tiles
             ));
    if (want_written >= 0 && e.written_tiles != want_written)
      e.fail($sformatf(
             "%s: the model writes %0d tiles, the scene is built for %0d",
             label,
             e.written_tiles,
             want_written
             ));
    if (want_skipped >= 0 && e.skipped_tiles != want_skipped)
      e.fail($sformatf(
             "%s: the model skips %0d tiles, the scene is built for %0d",
             label,
             e.skipped_tiles,
             want_skipped
             ));
  endtask

  static function int tile_count(fsn_pass_t desc, int tile);
    return ((int'(desc.width) + tile - 1) / tile) * ((int'(desc.height) + tile - 1) / tile);
  endfunction

  // A first frame with write_all, the same frame again (every tile skipped),
  // a frame with two tiles changed (exactly those written), and the same frame
  // with write_all (every tile written).
  static task signature_frames(fsn_tb_env e);
    int none[$], changed_x[$] = '{1, 0}, changed_y[$] = '{0, 1};
    fsn_tb_scene s = new();
    fsn_pass_t desc;
    int tiles;
    e.check_signatures_enabled = 1;
    s.begin_pass(2 * s.tile + 5, s.tile + 7);
    desc  = s.desc;
    tiles = tile_count(desc, s.tile);
    frame_draws(s, 21, none, none);
    s.end_pass();
    fsn_tb_tests::begin_stream(e, s);
    finish_frame(e, "first frame", tiles, 0);

    s = new();
    same_surfaces(s, desc, 0);
    frame_draws(s, 21, none, none);
    s.end_pass();
    next_frame(e, s);
    spoil_target(e, desc);
    e.model.memory = e.dram.memory;
    finish_frame(e, "same frame", 0, tiles);

    s = new();
    same_surfaces(s, desc, 0);
    frame_draws(s, 21, changed_x, changed_y);
    s.end_pass();
    next_frame(e, s);
    spoil_target(e, desc);
    e.model.memory = e.dram.memory;
    finish_frame(e, "two tiles changed", changed_x.size(), tiles - changed_x.size());

    s = new();
    same_surfaces(s, desc, 1);
    frame_draws(s, 21, changed_x, changed_y);
    s.end_pass();
    next_frame(e, s);
    spoil_target(e, desc);
    e.model.memory = e.dram.memory;
    finish_frame(e, "same frame with write_all", tiles, 0);
  endtask

  // A frame, then another whose final render takes an AXI error on a target
  // write, so that some tiles and signatures are written and others not. The
  // first frame again with write_all must give its image, and once more
  // without it must skip every tile.
  static task signature_abort(fsn_tb_env e);
    int none[$];
    fsn_tb_scene s = new();
    fsn_pass_t desc;
    fsn_target_desc_t d;
    int tiles;
    e.check_signatures_enabled = 1;
    s.begin_pass(2 * s.tile + 5, s.tile + 7);
    desc = s.desc;
    d = desc.target[0];
    tiles = tile_count(desc, s.tile);
    frame_draws(s, 31, none, none);
    s.end_pass();
    fsn_tb_tests::begin_stream(e, s);
    finish_frame(e, "first frame", tiles, 0);

    s = new();
    same_surfaces(s, desc, 0);
    frame_draws(s, 32, none, none);
    s.end_pass();
    next_frame(e, s);
    e.dram.window_low = d.base;
    e.dram.window_high = d.base + longint'(d.pitch) * desc.height;
    e.dram.window_write_error_at = s.tile + 2;
    e.targets_defined_after_abort = 0;
    e.expect_error_bound = 1;
    e.tolerate_reclaimed_tags = 1;
    e.run_streams();
    e.wait_idle();
    e.finish_checks();
    $display("aborted frame: %0d target write bursts, error on burst %0d", e.dram.window_writes,
             e.dram.window_write_error_at);
    if (!e.dram.error_sent) e.fail("the target write error was never given");
    if (e.model.passes.size() == 0 || !e.model.passes[0].aborted)
      e.fail("the frame with the write error was not aborted");
    e.dram.window_low = 0;
    e.dram.window_high = 0;

    s = new();
    same_surfaces(s, desc, 1);
    frame_draws(s, 31, none, none);
    s.end_pass();
    next_frame(e, s);
    finish_frame(e, "first frame again with write_all", tiles, 0);

    s = new();
    same_surfaces(s, desc, 0);
    frame_draws(s, 31, none, none);
    s.end_pass();
    next_frame(e, s);
    spoil_target(e, desc);
    e.model.memory = e.dram.memory;
    finish_frame(e, "first frame again without write_all", 0, tiles);
  endtask

  // hierarchical Z

  static function void full_pair(fsn_tb_scene s, real z);
    ref_vertex_t list[$];
    int width = s.desc.width, height = s.desc.height;
    list.push_back(s.pixel_vertex(0, 0, z, width, height));
    list.push_back(s.pixel_vertex(width, 0, z, width, height));
    list.push_back(s.pixel_vertex(0, height, z, width, height));
    list.push_back(s.pixel_vertex(width, height, z, width, height));
    void'(s.draw(TOPO_STRIP, list));
  endfunction

  // A LESS writer at z = 0.3 over more quads than there are tags, with the
  // shader slow, so dispatch waits on tags while the GREATER draw at z = 0.6
  // behind it reaches the rasterizer. It is visible wherever the writer landed.
  static function void stall_scene(fsn_tb_scene s);
    s.begin_pass(2 * s.tile, s.tile);
    s.add(depth_packet(1, 1, CMP_LESS, 1, 1));
    full_pair(s, 0.3);
    s.add(depth_packet(1, 1, CMP_GREATER, 1, 1));
    full_pair(s, 0.6);
    s.add(depth_packet(1, 1, CMP_LESS, 1, 1));
    full_pair(s, 0.45);
    s.add(depth_packet(1, 0, CMP_GREATER, 1, 1));
    full_pair(s, 0.5);
    s.end_pass();
  endfunction

  static task hiz_stall(fsn_tb_env e);
    for (int hiz = 1; hiz >= 0; hiz--) begin
      fsn_tb_scene s = new();
      int partials, primitive_entries, most = 0;
      bit measuring = 1;
      stall_scene(s);
      e.knobs.hiz = hiz;
      e.knobs.shader_latency_min = 600;
      e.knobs.shader_latency_max = 900;
      e.age_limit = 3000;
      fsn_tb_tests::begin_stream(e, s);
      fork
        while (measuring) begin
          @(posedge e.vif.clk);
          if (e.shader.in_flight > most) most = e.shader.in_flight;
        end
      join_none
      fsn_tb_tests::finish_stream(e, partials, primitive_entries);
      measuring = 0;
      $display("hierarchical Z %0d: at most %0d quads at the shader, %0d tags", hiz, most,
               TB_CFG.tags);
      if (most < TB_CFG.tags)
        e.fail($sformatf(
               "at most %0d of %0d tags were in flight, so dispatch never waited on tags",
               most,
               TB_CFG.tags
               ));
    end
  endtask

  // Discarding draws and shader depth over overlapping random depth, with
  // two-sided stencil on triangles of both windings, in both depth formats.
  static function void late_scene(fsn_tb_scene s);
    for (int format = 0; format < 2; format++) begin
      s.begin_pass(40, 24, 4'b0001, FMT_RGBA8, 0, 0, fsn_depth_format_e'(format));
      for (int layer = 0; layer < 10; layer++) begin
        fsn_stencil_state_t st;
        st.enable = 1;
        st.front.func = fsn_cmp_e'((layer + 1) % 8);
        st.front.fail_op = fsn_stencil_op_e'(layer % 8);
        st.front.depth_fail_op = fsn_stencil_op_e'((layer + 2) % 8);
        st.front.pass_op = fsn_stencil_op_e'((layer + 5) % 8);
        st.front.ref_value = 8'(23 * layer + 1);
        st.front.read_mask = 8'hFF;
        st.front.write_mask = layer % 3 ? 8'hFF : 8'h0F;
        st.back = st.front;
        st.back.func = fsn_cmp_e'((layer + 4) % 8);
        st.back.pass_op = fsn_stencil_op_e'((layer + 3) % 8);
        s.add(stencil_packet(st));
        s.add(depth_packet(1, layer % 4 != 3, layer % 3 == 0 ? CMP_GREATER : CMP_LESS, 1, 1));
        fsn_tb_tests::random_draw(s, TOPO_LIST, 9, 0, layer % 4 == 1, layer % 2 == 0);
      end
      s.end_pass();
    end
  endfunction

  static task hiz_late(fsn_tb_env e);
    for (int hiz = 1; hiz >= 0; hiz--) begin
      fsn_tb_scene s = new();
      int partials, primitive_entries;
      late_scene(s);
      e.knobs.hiz = hiz;
      fsn_tb_tests::begin_stream(e, s);
      fsn_tb_tests::finish_stream(e, partials, primitive_entries);
    end
  endtask

  // A near occluder, then eight layers behind it. With hierarchical Z off every
  // quad is rasterized. With it on some blocks of the hidden layers must go,
  // and hiz_reject counts the quads that quads_rasterized leaves out.
  static task hiz_reject(fsn_tb_env e);
    for (int hiz = 0; hiz < 2; hiz++) begin
      fsn_tb_scene s = new();
      int partials, primitive_entries, rasterized, rejected;
      logic [31:0] data;
      bit slverr;
      s.begin_pass(2 * s.tile, 2 * s.tile);
      s.add(depth_packet(1, 1, CMP_LESS, 1, 1));
      full_pair(s, 0.1);
      for (int layer = 0; layer < 8; layer++) full_pair(s, 0.5 + 0.05 * layer);
      s.end_pass();
      e.knobs.hiz = hiz;
      fsn_tb_tests::begin_stream(e, s);
      e.run_streams();
      e.wait_idle();
      fsn_tb_tests::read_counter(e, 12'h10C, rasterized);
      e.apb.access(0, 12'h140, 32'h0, 4'h0, data, slverr);
      rejected = data;
      if (slverr) e.fail("the read of hiz_reject at 0x140 gave PSLVERR");
      fsn_tb_tests::expect_partials(e, partials, primitive_entries);
      e.finish_checks();
      $display("hierarchical Z %0d: %0d quads rasterized and %0d rejected of %0d", hiz, rasterized,
               rejected, e.model.quads.size());
      if (rasterized + rejected != e.model.quads.size())
        e.fail($sformatf(
               "%0d quads rasterized and %0d rejected by hierarchical Z, the model has %0d",
               rasterized,
               rejected,
               e.model.quads.size()
               ));
      if (hiz == 0 && rejected != 0)
        e.fail($sformatf("hiz_reject %0d with hierarchical Z off", rejected));
      if (hiz == 1 && rejected == 0) e.fail("hierarchical Z rejected no quad behind the occluder");
    end
  endtask

  // dispatch

  static function bit runs(string test);
    string names[$] = '{
        "blend_rgba8",
        "blend_rgb565",
        "blend_rgb10a2",
        "blend_rgba16f",
        "blend_advanced_rgba8",
        "blend_advanced_rgb565",
        "blend_advanced_rgb10a2",
        "blend_advanced_rgba16f",
        "blend_rate",
        "rgba16f",
        "clear_elision",
        "signature_frames",
        "signature_abort",
        "hiz_stall",
        "hiz_late",
        "hiz_reject"
    };
    foreach (names[i]) if (names[i] == test) return 1;
    return 0;
  endfunction

  static task run(string test, fsn_tb_env e);
    case (test)
      "blend_rgba8": blend(e, FMT_RGBA8, 0);
      "blend_rgb565": blend(e, FMT_RGB565, 0);
      "blend_rgb10a2": blend(e, FMT_RGB10A2, 0);
      "blend_rgba16f": blend(e, FMT_RGBA16F, 0);
      "blend_advanced_rgba8", "blend_advanced_rgb565", "blend_advanced_rgb10a2",
          "blend_advanced_rgba16f": begin
        if (e.watchdog_cycles < 1000000) e.watchdog_cycles = 1000000;
        blend(e,
              test == "blend_advanced_rgba8" ? FMT_RGBA8 : test == "blend_advanced_rgb565" ?
              FMT_RGB565 : test == "blend_advanced_rgb10a2" ? FMT_RGB10A2 : FMT_RGBA16F,
              1);
      end
      "blend_rate": begin
        if (e.watchdog_cycles < 1000000) e.watchdog_cycles = 1000000;
        blend_rate(e);
      end
      "rgba16f": rgba16f(e);
      "clear_elision": clear_elision(e);
      "signature_frames": signature_frames(e);
      "signature_abort": signature_abort(e);
      "hiz_stall": hiz_stall(e);
      "hiz_late": hiz_late(e);
      default: hiz_reject(e);
    endcase
  endtask

endclass
