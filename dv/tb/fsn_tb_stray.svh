// stray DRAW packets after a pass's PASS_END, around the pass's last vertex
class fsn_tb_stray;

  typedef struct {
    // wanted cycles from the pass's last vertex to the stray header, negative when the header leads
    int offset;
    // vertices of the pass held at the start, the last one at least
    int held;
    bit stray_vertices;
    // the stray's vertices wait until the next pass's first draw header is taken
    bit late_vertices;
    // a second draw inside the discarded stretch, with its vertices
    bit second_draw;
    int packet;
    int held_vertex;
    int first_stray_vertex;
    int next_draw_packet;
    logic [63:0] header;
    logic [63:0] next_header;
    logic [31:0] last_handle;
  } case_t;

  static case_t cases[$];

  static function void add_case(int offset, int held = 0, bit stray_vertices = 1,
                                bit late_vertices = 0, bit second_draw = 0);
    case_t c;
    c.offset = offset;
    c.held = held < 1 ? 1 : held;
    c.stray_vertices = stray_vertices;
    c.late_vertices = late_vertices;
    c.second_draw = second_draw;
    cases.push_back(c);
  endfunction

  // a draw of the stretch with its vertices, numbered as the driver numbers draws
  static function logic [63:0] discarded_draw(fsn_tb_scene s, bit with_vertices, ref int first);
    logic [15:0] seq = s.next_seq;
    fsn_packet p = draw_packet(TOPO_LIST, 0, 0, 0, seq, s.next_draw_id, 3);
    s.next_seq++;
    s.next_draw_id++;
    s.add(p);
    first = s.vertices.size();
    if (with_vertices) begin
      for (int i = 0; i < 3; i++) begin
        fsn_tb_vertex_item item = new();
        item.v = s.random_vertex();
        item.v.seq = seq;
        item.v.last = i == 2;
        item.pass_index = s.segment;
        s.vertices.push_back(item);
      end
    end
    return p.data[0];
  endfunction

  // Each case is a pass of one strip, then its stray DRAW. The pass of the next
  // case, and a last pass, show that the stream goes on as usual.
  static function void scene(fsn_tb_scene s);
    foreach (cases[k]) begin
      int first;
      s.begin_pass(16 + k % 5, 16);
      if (k > 0) begin
        cases[k-1].next_draw_packet = s.packets.size();
        fsn_tb_tests::random_draw(s, TOPO_LIST, 3);
        cases[k-1].next_header = s.packets[cases[k-1].next_draw_packet].data[0];
      end
      fsn_tb_tests::random_draw(s, TOPO_STRIP, 8);
      cases[k].held_vertex = s.vertices.size() - cases[k].held;
      cases[k].last_handle = s.vertices[$].v.handle;
      s.end_pass();
      cases[k].packet = s.packets.size();
      cases[k].header = discarded_draw(s, cases[k].stray_vertices, first);
      cases[k].first_stray_vertex = first;
      if (cases[k].second_draw) void'(discarded_draw(s, 1, first));
    end
    s.begin_pass(16, 16);
    cases[$].next_draw_packet = s.packets.size();
    fsn_tb_tests::random_draw(s, TOPO_STRIP, 5);
    cases[$].next_header = s.packets[cases[$].next_draw_packet].data[0];
    s.end_pass();
  endfunction

  // Both streams are held at the case's stray header and at the pass's held
  // vertex, then released in the wanted order and distance. The releases are
  // made on the falling edge, so both drivers see them at the same rising edge.
  static task steer(fsn_tb_env e, case_t c, output int offset);
    longint header_cycle = -1, vertex_cycle = -1, start_cycle = e.vif.cycle;
    bit vertices_released = !c.late_vertices;
    bit finished = 0;
    int waited = 0;
    e.cmd.release_packet = 0;
    e.vertex.release_item = 0;
    e.cmd.hold_packet = c.packet;
    e.vertex.hold_item = c.late_vertices ? c.first_stray_vertex : c.held_vertex;

    // transfers of the stray header and the pass's last vertex, and the next pass's first draw
    fork
      while (!finished) begin
        @(posedge e.vif.clk);
        if (e.vif.cmd_valid === 1'b1 && e.vif.cmd_ready === 1'b1 &&
            e.vif.cmd.data === c.header && header_cycle < 0)
          header_cycle = e.vif.cycle;
        if (e.vif.vertex_valid === 1'b1 && e.vif.vertex_ready === 1'b1 &&
            e.vif.vertex.handle === c.last_handle && vertex_cycle < 0)
          vertex_cycle = e.vif.cycle;
        if (!vertices_released && e.vif.cmd_valid === 1'b1 && e.vif.cmd_ready === 1'b1 &&
            e.vif.cmd.data === c.next_header) begin
          @(negedge e.vif.clk);
          e.vertex.release_item = 1;
          vertices_released = 1;
        end
      end
    join_none

    if (c.late_vertices) begin
      // the pass's own vertices run free, and only the stray's wait
      while (!e.cmd.waiting) @(posedge e.vif.clk);
      @(negedge e.vif.clk);
      e.cmd.release_packet = 1;
    end else begin
      // The command port may take the stray header only once the pass's vertices have
      // arrived, so the held vertex is let go after a while.
      while (!e.vertex.waiting) @(posedge e.vif.clk);
      while (!e.cmd.waiting && waited < 400) begin
        @(posedge e.vif.clk);
        waited++;
      end
      if (waited >= 400)
        $display("[%0d] case at %0d: the streams never met at their holds", e.vif.cycle, c.offset);
      @(negedge e.vif.clk);
      if (c.offset >= 0) e.vertex.release_item = 1;
      else e.cmd.release_packet = 1;
      repeat (c.offset < 0 ? -c.offset : c.offset) @(negedge e.vif.clk);
      e.cmd.release_packet  = 1;
      e.vertex.release_item = 1;
    end

    while ((header_cycle < 0 || vertex_cycle < 0 || !vertices_released) &&
           e.vif.cycle < start_cycle + 200000)
      @(posedge e.vif.clk);
    finished = 1;
    e.cmd.hold_packet = -1;
    e.vertex.hold_item = -1;
    e.vertex.release_item = 1;
    if (header_cycle < 0 || vertex_cycle < 0) begin
      e.fail($sformatf(
             "case at %0d: the stray header or the pass's last vertex was never taken", c.offset));
      offset = 1000;
      return;
    end
    offset = int'(header_cycle - vertex_cycle);
    if (c.late_vertices)
      $display(
          "[%0d] stray header %0d cycles after the pass's last vertex, its vertices late",
          e.vif.cycle,
          offset
      );
    else
      $display(
          "[%0d] stray header %0d cycles after the pass's last vertex (wanted %0d, %0d held)",
          e.vif.cycle,
          offset,
          c.offset,
          c.held
      );
  endtask

  static task run(fsn_tb_env e);
    fsn_tb_scene s = new();
    int partials, primitive_entries;
    int least = 0, most = 0, span = 10;
    bit done = 0;
    bit reached  [int];
    for (int offset = -span; offset <= span; offset++) add_case(offset);
    add_case(-3, 2);
    add_case(-2, 4);
    add_case(2, 0, 0);
    add_case(-1, 1, 0);
    add_case(4, 0, 1, 1);
    add_case(0, 0, 1, 0, 1);
    add_case(-4, 3, 1, 0, 1);
    scene(s);
    // short latencies, so that each pass renders quickly
    e.knobs.cmd_gap = 0;
    e.knobs.vertex_gap = 0;
    e.knobs.read_latency_min = 10;
    e.knobs.read_latency_max = 30;
    e.knobs.write_latency_min = 10;
    e.knobs.write_latency_max = 30;
    e.knobs.shader_latency_min = 10;
    e.knobs.shader_latency_max = 40;
    if (e.watchdog_cycles < 2000000) e.watchdog_cycles = 2000000;
    fsn_tb_tests::begin_stream(e, s);
    fork
      begin
        fsn_tb_tests::finish_stream(e, partials, primitive_entries);
        done = 1;
      end
      foreach (cases[k]) begin
        int offset;
        steer(e, cases[k], offset);
        if (!cases[k].late_vertices) reached[offset] = 1;
      end
    join

    // every offset from the header well ahead to well behind was met
    for (int offset = -span; offset <= span; offset++)
      if (!reached.exists(offset))
        e.fail($sformatf("no stray header came %0d cycles after the last vertex", offset));
    if (e.monitor.abort_edges != 0)
      e.fail($sformatf("abort_o rose %0d times, never expected", e.monitor.abort_edges));
    foreach (e.model.passes[p])
      if (!e.model.passes[p].ended || e.model.passes[p].aborted)
        e.fail($sformatf("pass %0d did not render in full", p));
    if (e.model.passes.size() != cases.size() + 1)
      e.fail($sformatf("%0d passes, expected %0d", e.model.passes.size(), cases.size() + 1));
  endtask

endclass
