// passes whose surfaces overlap, wrap or touch
class fsn_tb_surfaces;

  typedef struct {
    string name;
    int kind_low;
    int t_low;
    int kind_high;
    int t_high;
    // the low surface wraps instead, and the other fields are unused
    bit wrap;
    // the low surface starts in the padding of the first row of target 0
    bit padding;
  } case_t;

  static case_t cases[$];

  static function void add_pair(int kind_a, int t_a, int kind_b, int t_b);
    case_t c;
    // every other pair puts the other kind at the low address
    c.kind_low = kind_a;
    c.t_low = t_a;
    c.kind_high = kind_b;
    c.t_high = t_b;
    if (cases.size() % 2 == 1) begin
      c.kind_low = kind_b;
      c.t_low = t_b;
      c.kind_high = kind_a;
      c.t_high = t_a;
    end
    c.wrap = 0;
    c.padding = 0;
    c.name = $sformatf(
        "%s below %s",
        fsn_tb_scene::surface_name(
            c.kind_low, c.t_low
        ),
        fsn_tb_scene::surface_name(
            c.kind_high, c.t_high
        )
    );
    cases.push_back(c);
  endfunction

  // Every pair of kinds, a kind with itself on two targets, and every kind but
  // the pool wrapping past the top of the address space
  static function void all_cases();
    for (int a = 0; a < fsn_tb_scene::SURFACE_KINDS; a++)
    for (int b = a; b < fsn_tb_scene::SURFACE_KINDS; b++) begin
      if (a == b && a > fsn_tb_scene::SURFACE_COLOR_SPILL) continue;
      add_pair(a, 0, b, a == b ? 1 : 0);
    end
    for (int kind = 0; kind < fsn_tb_scene::SURFACE_POOL; kind++) begin
      case_t c;
      c.kind_low = kind;
      c.t_low = 1;
      c.wrap = 1;
      c.padding = 0;
      c.name = {fsn_tb_scene::surface_name(kind, 1), " wraps"};
      cases.push_back(c);
    end
    begin
      case_t c;
      c.kind_low = fsn_tb_scene::SURFACE_HEADER;
      c.t_low = 0;
      c.wrap = 0;
      c.padding = 1;
      c.name = "tile header array in the padding of the first row of target 0";
      cases.push_back(c);
    end
  endfunction

  static function void legal_pass(fsn_tb_scene s);
    s.begin_pass(32, 32);
    fsn_tb_tests::random_draw(s, TOPO_LIST, 3);
    s.end_pass();
  endfunction

  // Target 0 gets a row padding that holds the whole surface, in fresh memory
  static function void padding_pass(fsn_tb_scene s, int kind);
    longint unsigned row_end = (fsn_ref_stream::target_row(
        s.desc.target[0], s.desc.width
    ) + 15) / 16 * 16;
    s.desc.target[0].pitch = 20'(row_end + (s.surface_size(kind, 0) + 15) / 16 * 16);
    s.place_surface(fsn_tb_scene::SURFACE_TARGET, 0, s.allocate(
                    s.surface_size(fsn_tb_scene::SURFACE_TARGET, 0)));
    s.place_surface(kind, 0, s.desc.target[0].base + row_end);
  endfunction

  // The pass of a case, with a draw whose vertices must be dropped. At 80 x 48
  // pixels the signature array takes 60 bytes, so it can wrap, and its last word
  // is partly unused.
  static function void rejected_pass(fsn_tb_env e, fsn_tb_scene s, case_t c);
    s.begin_pass(80, 48, 4'b0011);
    if (fsn_ref_stream::surface_conflict(s.desc, s.pool_base, s.pool_chunks) != "")
      e.fail("the scene's own surfaces overlap");
    if (c.wrap) s.wrap_surface(c.kind_low, c.t_low);
    else if (c.padding) padding_pass(s, c.kind_low);
    else s.overlap_surfaces(c.kind_low, c.t_low, c.kind_high, c.t_high);
    if (fsn_ref_stream::surface_conflict(s.desc, s.pool_base, s.pool_chunks) == "")
      e.fail($sformatf("the model takes the surfaces of case %s", c.name));
    fsn_tb_tests::rewrite_pass(s);
    fsn_tb_tests::random_draw(s, TOPO_STRIP, 5);
    s.end_pass();
  endfunction

  static function void move_target(fsn_tb_scene s, int t, longint unsigned base);
    s.place_surface(fsn_tb_scene::SURFACE_TARGET, t, base);
    s.fill(base, s.surface_size(fsn_tb_scene::SURFACE_TARGET, t), 32'(base));
  endfunction

  // Surfaces back to back on both sides of the pool, then a target that ends
  // at the top of the address space. Both passes render.
  static function void touching_passes(fsn_tb_env e, fsn_tb_scene s);
    longint unsigned pool_low = s.surface_base(fsn_tb_scene::SURFACE_POOL, 0);
    longint unsigned address;
    int below[4] = '{
        fsn_tb_scene::SURFACE_HEADER,
        fsn_tb_scene::SURFACE_TARGET,
        fsn_tb_scene::SURFACE_SIGNATURE,
        fsn_tb_scene::SURFACE_COLOR_SPILL
    };
    int above[4] = '{
        fsn_tb_scene::SURFACE_TARGET,
        fsn_tb_scene::SURFACE_SIGNATURE,
        fsn_tb_scene::SURFACE_COLOR_SPILL,
        fsn_tb_scene::SURFACE_DEPTH_SPILL
    };

    s.begin_pass(64, 32, 4'b0011);
    address = pool_low;
    for (int i = 3; i >= 0; i--) begin
      address -= s.surface_size(below[i], 0);
      if (below[i] == fsn_tb_scene::SURFACE_TARGET) move_target(s, 0, address);
      else s.place_surface(below[i], 0, address);
    end
    address = pool_low + s.surface_size(fsn_tb_scene::SURFACE_POOL, 0);
    foreach (above[i]) begin
      if (above[i] == fsn_tb_scene::SURFACE_TARGET) move_target(s, 1, address);
      else s.place_surface(above[i], 1, address);
      address += s.surface_size(above[i], 1);
    end
    if (fsn_ref_stream::surface_conflict(s.desc, s.pool_base, s.pool_chunks) != "")
      e.fail("the model rejects touching surfaces");
    fsn_tb_tests::rewrite_pass(s);
    fsn_tb_tests::random_draw(s, TOPO_LIST, 9);
    s.end_pass();

    s.begin_pass(64, 32);
    address = 64'h100_0000_0000 - s.surface_size(fsn_tb_scene::SURFACE_TARGET, 0);
    move_target(s, 0, address);
    s.place_surface(fsn_tb_scene::SURFACE_SIGNATURE, 0, address - s.surface_size(
                    fsn_tb_scene::SURFACE_SIGNATURE, 0));
    if (fsn_ref_stream::surface_conflict(s.desc, s.pool_base, s.pool_chunks) != "")
      e.fail("the model rejects touching surfaces");
    fsn_tb_tests::rewrite_pass(s);
    fsn_tb_tests::random_draw(s, TOPO_LIST, 9);
    s.end_pass();
  endfunction

  // Streams of six rejected passes, each followed by a pass that renders, so
  // that the error log of a stream never fills. The last stream adds the
  // touching surfaces.
  static task run(fsn_tb_env e);
    int per_stream = 6;
    all_cases();
    for (int first = 0; first < cases.size(); first += per_stream) begin
      fsn_tb_scene s = new();
      int partials, primitive_entries, logged = 0, rejected = 0, rendered = 0;
      for (int k = first; k < first + per_stream && k < cases.size(); k++) begin
        $display("surfaces: case %0d, %s", k, cases[k].name);
        rejected_pass(e, s, cases[k]);
        legal_pass(s);
        rejected++;
      end
      if (first + per_stream >= cases.size()) touching_passes(e, s);
      fsn_tb_tests::begin_stream(e, s);
      fsn_tb_tests::finish_stream(e, partials, primitive_entries);
      foreach (e.log_entries[i]) if (e.log_entries[i].code == ERR_OVERLAP) logged++;
      foreach (e.model.passes[p])
      if (e.model.passes[p].ended && !e.model.passes[p].aborted) rendered++;
      $display(
          "surfaces: stream from case %0d, %0d passes rejected, %0d ERR_OVERLAP logged, %0d rendered",
          first, rejected, logged, rendered);
      if (logged != rejected)
        e.fail($sformatf("%0d ERR_OVERLAP entries logged for %0d rejected passes", logged, rejected
               ));
      if (rendered != s.pass_count - rejected)
        e.fail($sformatf("%0d passes rendered, %0d expected", rendered, s.pass_count - rejected));
    end
  endtask

endclass
