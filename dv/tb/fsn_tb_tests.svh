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
        s.begin_pass(18, 14, (1 << RTS) - 1, fsn_color_format_e'(format), layout);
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

  // load operation in both layouts
  static function void load(fsn_tb_scene s);
    for (int layout = 0; layout < 2; layout++) begin
      s.begin_pass(21, 13, (1 << RTS) - 1, FMT_RGBA8, layout, 1);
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

  // random scenes with one bit of a header, a state or draw word, or a last flag flipped per pass
  static function void fuzz(fsn_tb_scene s, int passes);
    for (int p = 0; p < passes; p++) begin
      int first = s.packets.size();
      int pick;
      int word;
      int flip;
      fsn_packet victim;
      random_scene(s, 1, 0);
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
      logic [3:0] enable = $urandom_range(1, (1 << RTS) - 1);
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

endclass
