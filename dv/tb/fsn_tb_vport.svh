// tests at the vertex port's skid register
class fsn_tb_vport;

  typedef struct {
    bit soft_abort;
    int abort_pass;
    int malformed;
    int next_begin;
    int first_vertex;
    int first_supply;
    int end_supply;
    int first_next;
    int end_next;
    int wanted;
    int gap;
  } abort_case_t;

  typedef struct {
    longint unsigned first;
    longint unsigned last;
  } span_t;

  // port activity, sampled at each rising edge
  static longint unsigned offered[logic [31:0]];
  static longint unsigned taken[logic [31:0]];
  static longint unsigned last_taken;
  static span_t aborts[$];
  static bit watching;

  static task watch(fsn_tb_env e);
    bit abort_seen = 0;
    offered.delete();
    taken.delete();
    aborts.delete();
    watching = 1;
    while (watching) begin
      @(posedge e.vif.clk);
      if (e.vif.abort === 1'b1) begin
        if (!abort_seen) aborts.push_back('{first: e.vif.cycle, last: e.vif.cycle});
        else aborts[$].last = e.vif.cycle;
      end
      abort_seen = e.vif.abort === 1'b1;
      if (e.vif.vertex_valid !== 1'b1) continue;
      if (!offered.exists(e.vif.vertex.handle)) offered[e.vif.vertex.handle] = e.vif.cycle;
      if (e.vif.vertex_ready === 1'b1) begin
        taken[e.vif.vertex.handle] = e.vif.cycle;
        last_taken = e.vif.cycle;
      end
    end
  endtask

  static function void present(fsn_tb_env e, fsn_tb_vertex_item item);
    e.vif.vertex_valid <= 1;
    e.vif.vertex <= '{
        x: item.v.x,
        y: item.v.y,
        z: item.v.z,
        w: item.v.w,
        handle: item.v.handle,
        last: item.v.last,
        seq: item.v.seq
    };
  endfunction

  // Offered from a falling edge, so that the source sees abort_o of the cycle
  // in which it offers. Returns at the falling edge after the transfer.
  static task send_at_negedge(fsn_tb_env e, fsn_tb_vertex_item item);
    present(e, item);
    do @(posedge e.vif.clk); while (e.vif.vertex_ready !== 1'b1);
    @(negedge e.vif.clk);
    e.vif.vertex_valid <= 0;
  endtask

  // the streams of a test that drives the vertex port itself
  static task run_streams(fsn_tb_env e, ref bit source_done);
    bit running = 1;
    fork
      begin
        fork
          e.cmd.run();
          while (!source_done) @(posedge e.vif.clk);
        join
        running = 0;
      end
      e.drain_log_while(running);
    join
  endtask

  static task finish(fsn_tb_env e);
    int partials, primitive_entries;
    e.wait_idle();
    fsn_tb_tests::expect_partials(e, partials, primitive_entries);
    e.finish_checks();
  endtask

  static function void short_latencies(fsn_tb_env e);
    e.knobs.cmd_gap = 0;
    e.knobs.vertex_gap = 0;
    e.knobs.read_latency_min = 10;
    e.knobs.read_latency_max = 30;
    e.knobs.write_latency_min = 10;
    e.knobs.write_latency_max = 30;
    e.knobs.shader_latency_min = 10;
    e.knobs.shader_latency_max = 40;
  endfunction

  // abort at the skid

  // The vertices of a draw whose DRAW packet the command processor dropped at
  // the abort. Such vertices are never matched by the discard mark, so one that
  // the block took as if no abort had been asserted would stay at the skid's
  // head and break the next pass's first draw.
  static function void dropped_draw(fsn_tb_scene s, int count);
    logic [15:0] seq = s.next_seq;
    s.next_seq++;
    s.next_draw_id++;
    for (int i = 0; i < count; i++) begin
      fsn_tb_vertex_item item = new();
      item.v = s.random_vertex();
      item.v.seq = seq;
      item.v.last = i == count - 1;
      item.pass_index = s.segment;
      s.vertices.push_back(item);
    end
  endfunction

  // Each case is a pass that is aborted while a draw waits for its vertices,
  // by a packet with an unknown opcode or by SOFT_ABORT, and a pass that must
  // render after it.
  static function void abort_scene(fsn_tb_scene s, ref abort_case_t cases[$], input int per_kind);
    for (int k = 0; k < 2 * per_kind; k++) begin
      abort_case_t c;
      c.soft_abort = k >= per_kind;
      s.begin_pass(16, 16);
      c.abort_pass   = s.segment;
      c.first_vertex = s.vertices.size();
      fsn_tb_tests::random_draw(s, TOPO_LIST, 3);
      fsn_tb_tests::random_draw(s, TOPO_LIST, 6);
      c.first_supply = c.first_vertex + 5;
      c.malformed = -1;
      if (!c.soft_abort) begin
        fsn_packet p = depth_packet(1, 1, CMP_LESS, 1, 0);
        set_unknown_opcode(p, 8'h33);
        c.malformed = s.packets.size();
        s.add(p);
      end
      s.end_pass();
      dropped_draw(s, 150);
      c.end_supply = s.vertices.size();
      c.next_begin = s.packets.size();
      s.begin_pass(16, 16);
      c.first_next = s.vertices.size();
      fsn_tb_tests::random_draw(s, TOPO_STRIP, 6);
      fsn_tb_tests::random_draw(s, TOPO_LIST, 6);
      s.end_pass();
      c.end_next = s.vertices.size();
      cases.push_back(c);
    end
  endfunction

  // The command stream waits at the malformed packet until the open draw has
  // its first vertices, and at the next PASS_BEGIN until the abort has ended,
  // so that the model charges the abort to its own pass. Called at the falling
  // edge of a release, it returns once the driver has left its wait.
  static task hold_at(fsn_tb_env e, int packet);
    @(negedge e.vif.clk);
    e.cmd.hold_packet = packet;
    e.cmd.release_packet = 0;
  endtask

  // The driver decided to drop the rest of the pass before it reached the held
  // PASS_BEGIN, so it is told that the next pass has begun.
  static function void resume(fsn_tb_env e);
    e.cmd.dropping = 0;
    e.cmd.release_packet = 1;
  endfunction

  static function int first_hold(abort_case_t c);
    return c.soft_abort ? c.next_begin : c.malformed;
  endfunction

  static task abort_source(fsn_tb_env e, fsn_tb_scene s, ref abort_case_t cases[$],
                           ref int offsets[$], ref int gaps[$]);
    int duration[2] = '{0, 0};
    bit reached[2][int];
    foreach (cases[k]) begin
      int kind = cases[k].soft_abort;
      int limit, sent = 0, waited = 0, index;
      span_t span;
      longint unsigned last_supply;

      // aim at the first offset of the kind not yet met, and at the whole abort at first
      cases[k].wanted = 0;
      if (duration[kind] > 0) begin
        cases[k].wanted = -int'($urandom_range(0, 3));
        for (int o = -1; o >= -4; o--) begin
          int wanted = o == -4 ? 0 : o;
          if (!reached[kind].exists(wanted)) begin
            cases[k].wanted = wanted;
            break;
          end
        end
      end
      cases[k].gap = 1 + k % 3;

      // the aborted pass up to the open draw's second vertex
      @(negedge e.vif.clk);
      while (e.cmd.begun_pass < cases[k].abort_pass) @(negedge e.vif.clk);
      for (int i = cases[k].first_vertex; i < cases[k].first_supply; i++)
      send_at_negedge(e, s.vertices[i]);
      if (cases[k].soft_abort) begin
        fork
          e.apb.write(REG_CONTROL, 32'h3);
        join_none
      end else begin
        e.cmd.release_packet = 1;
        hold_at(e, cases[k].next_begin);
      end

      // vertices of the open draw and a later one for as long as wanted
      while (e.vif.abort !== 1'b1 && waited < 5000) begin
        @(negedge e.vif.clk);
        waited++;
      end
      if (waited >= 5000) e.fail($sformatf("case %0d: abort_o never rose", k));
      limit = cases[k].wanted == 0 ? 1 << 30 : duration[kind] + cases[k].wanted;
      index = cases[k].first_supply;
      while (sent < limit && index < cases[k].end_supply && e.vif.abort === 1'b1) begin
        send_at_negedge(e, s.vertices[index]);
        index++;
        sent++;
      end
      last_supply = last_taken;
      if (index == cases[k].end_supply && e.vif.abort === 1'b1)
        e.fail($sformatf("case %0d: the abort outlasted %0d vertices", k, sent));

      // the next pass's vertices, the first one gap cycles after the last abort cycle
      while (e.vif.abort === 1'b1) @(negedge e.vif.clk);
      repeat (cases[k].gap - 1) @(negedge e.vif.clk);
      resume(e);
      if (k + 1 < cases.size())
        fork
          hold_at(e, first_hold(cases[k+1]));
        join_none
      span = aborts[$];
      duration[kind] = int'(span.last - span.first) + 1;
      offsets.push_back(int'(last_supply) - int'(span.last));
      reached[kind][offsets[$]] = 1;
      for (int i = cases[k].first_next; i < cases[k].end_next; i++)
      send_at_negedge(e, s.vertices[i]);
      gaps.push_back(int'(offered[s.vertices[cases[k].first_next].v.handle]) - int'(span.last));
      $display(
          "[%0d] case %0d (%s): %0d vertices, abort %0d cycles, last %0d (wanted %0d), next %0d",
          e.vif.cycle, k, cases[k].soft_abort ? "soft abort" : "unknown opcode", sent,
          duration[kind], offsets[$], cases[k].wanted, gaps[$]);
    end
  endtask

  static task abort_at_skid(fsn_tb_env e);
    fsn_tb_scene s = new();
    abort_case_t cases[$];
    int offsets[$], gaps[$];
    bit source_done = 0;
    int per_kind = 7;
    bit met_offset[2][int], met_gap[2][int];

    abort_scene(s, cases, per_kind);
    short_latencies(e);
    if (e.watchdog_cycles < 1000000) e.watchdog_cycles = 1000000;
    fsn_tb_tests::begin_stream(e, s);
    e.expect_error_bound = 1;
    e.cmd.hold_packet = first_hold(cases[0]);
    fork
      watch(e);
      begin
        abort_source(e, s, cases, offsets, gaps);
        source_done = 1;
      end
    join_none
    run_streams(e, source_done);
    finish(e);
    watching = 0;

    foreach (cases[k]) begin
      met_offset[cases[k].soft_abort][offsets[k]] = 1;
      met_gap[cases[k].soft_abort][gaps[k]] = 1;
      if (offsets[k] > 0)
        e.fail($sformatf("case %0d: a vertex of the aborted pass was taken after abort_o fell", k));
    end
    for (int kind = 0; kind < 2; kind++) begin
      for (int o = -3; o <= 0; o++)
      if (!met_offset[kind].exists(o))
        e.fail($sformatf(
               "no %s case took its last vertex %0d cycles from the last abort cycle",
               kind ? "soft abort" : "unknown opcode",
               o
               ));
      for (int g = 1; g <= 3; g++)
      if (!met_gap[kind].exists(g))
        e.fail($sformatf(
               "no %s case offered the next pass's first vertex %0d cycles after the abort",
               kind ? "soft abort" : "unknown opcode",
               g
               ));
    end
    // the unknown opcodes alone are logged
    begin
      int opcode_entries = 0;
      foreach (e.log_entries[i])
      if (e.log_entries[i].code == ERR_OPCODE && e.log_entries[i].source == CMD_SOURCE)
        opcode_entries++;
      if (opcode_entries != per_kind || e.log_entries.size() != per_kind)
        e.fail($sformatf(
               "%0d log entries, %0d of them ERR_OPCODE, expected %0d ERR_OPCODE alone",
               e.log_entries.size(),
               opcode_entries,
               per_kind
               ));
    end
    if (e.monitor.abort_edges != cases.size())
      e.fail($sformatf("abort_o rose %0d times, expected %0d", e.monitor.abort_edges, cases.size()
             ));
    foreach (cases[k]) begin
      int p = cases[k].abort_pass;
      if (p + 1 >= e.model.passes.size()) begin
        e.fail($sformatf("case %0d: the model has no pass %0d", k, p + 1));
        continue;
      end
      if (!e.model.passes[p].aborted) e.fail($sformatf("pass %0d was not aborted", p));
      if (!e.model.passes[p+1].ended || e.model.passes[p+1].aborted)
        e.fail($sformatf("pass %0d after the abort did not render in full", p + 1));
    end
  endtask

  // vertex wait limit

  // Offered from a rising edge, with pause[i] cycles without a vertex before
  // item i. The rest of a pass is dropped once abort_o is seen.
  static task limit_source(fsn_tb_env e, fsn_tb_scene s, int pause[int], ref bit done);
    foreach (s.vertices[i]) begin
      fsn_tb_vertex_item item = s.vertices[i];
      while (item.pass_index > e.cmd.begun_pass) @(posedge e.vif.clk);
      if (e.vif.abort === 1'b1 || item.pass_index <= e.cmd.drop_through) continue;
      if (pause.exists(i)) repeat (pause[i]) @(posedge e.vif.clk);
      if (e.vif.abort === 1'b1 || item.pass_index <= e.cmd.drop_through) continue;
      present(e, item);
      do @(posedge e.vif.clk); while (e.vif.vertex_ready !== 1'b1);
      e.vif.vertex_valid <= 0;
    end
    done = 1;
  endtask

  static task limit_stream(fsn_tb_env e, int limit, int pause_cycles, output bit aborted);
    fsn_tb_scene s = new();
    int pause[int];
    int first, draw_id, seq, next_begin = -1;
    bit source_done = 0;
    logic [31:0] value;
    int matching = 0;
    ref_vertex_t list[$];

    // A list draw and a strip, each paused after a vertex that completes no
    // triangle, so that assembly has room throughout the pause.
    s.begin_pass(32, 32);
    first = s.vertices.size();
    for (int i = 0; i < 9; i++) list.push_back(s.random_vertex(0.9));
    seq = s.next_seq;
    draw_id = s.draw(TOPO_LIST, list);
    pause[first+4] = pause_cycles;
    pause[first+7] = pause_cycles;
    fsn_tb_tests::random_draw(s, TOPO_STRIP, 5);
    pause[first+11] = pause_cycles;
    s.end_pass();
    if (pause_cycles >= limit) begin
      next_begin = s.packets.size();
      s.begin_pass(32, 32);
      fsn_tb_tests::random_draw(s, TOPO_LIST, 6);
      fsn_tb_tests::random_draw(s, TOPO_STRIP, 6);
      s.end_pass();
    end

    fsn_tb_tests::begin_stream(e, s);
    e.apb.write(REG_VERTEX_LIMIT, limit);
    e.apb.read(REG_VERTEX_LIMIT, value);
    if (value != limit)
      e.fail($sformatf("VERTEX_LIMIT reads %0d after a write of %0d", value, limit));
    e.expect_error_bound = 1;
    e.cmd.hold_packet = next_begin;
    fork
      watch(e);
      limit_source(e, s, pause, source_done);
      if (next_begin >= 0) begin
        int waited = 0;
        while (e.vif.abort !== 1'b1 && waited < 4 * limit + 2000) begin
          @(negedge e.vif.clk);
          if (e.cmd.waiting) waited++;
        end
        while (e.vif.abort === 1'b1) @(negedge e.vif.clk);
        resume(e);
      end
    join_none
    run_streams(e, source_done);
    finish(e);
    watching = 0;

    // the pauses as seen at the port
    foreach (pause[i]) begin
      logic [31:0] previous = s.vertices[i-1].v.handle, paused = s.vertices[i].v.handle;
      if (!taken.exists(previous) || !offered.exists(paused)) continue;
      if (offered[paused] - taken[previous] - 1 != pause_cycles)
        e.fail($sformatf(
               "%0d cycles without a vertex before vertex %0d, wanted %0d",
               offered[paused] - taken[previous] - 1,
               i,
               pause_cycles
               ));
    end
    if (!offered.exists(s.vertices[first+4].v.handle))
      e.fail("the vertex after the first pause was never offered");

    aborted = e.model.passes[0].aborted;
    foreach (e.log_entries[i])
      if (e.log_entries[i].code == ERR_VERTEX_COUNT && e.log_entries[i].source == PA_SOURCE &&
          e.log_entries[i].abort && e.log_entries[i].info[32:0] == {1'b1, 16'(draw_id), 16'(seq)})
        matching++;
    $display("a draw paused %0d cycles with VERTEX_LIMIT %0d: %0d log entries, pass %s",
             pause_cycles, limit, e.log_entries.size(), aborted ? "aborted" : "rendered");
    if (pause_cycles < limit) begin
      if (e.log_entries.size() != 0) e.fail("a log entry without reaching the vertex wait limit");
      if (aborted || !e.model.passes[0].ended) e.fail("the paused pass did not render in full");
    end else begin
      if (matching != 1 || e.log_entries.size() != 1)
        e.fail($sformatf(
               "%0d log entries, expected ERR_VERTEX_COUNT alone with info %h",
               e.log_entries.size(),
               {
                 1'b1, 16'(draw_id), 16'(seq)
               }
               ));
      if (!aborted) e.fail("the pass that reached the vertex wait limit was not aborted");
      if (e.model.passes.size() != 2 || !e.model.passes[1].ended || e.model.passes[1].aborted)
        e.fail("the pass after the vertex wait limit did not render in full");
    end
  endtask

  static task wait_limit(fsn_tb_env e);
    int limit = 64;
    bit aborted;
    short_latencies(e);
    limit_stream(e, limit, limit - 1, aborted);
    limit_stream(e, limit, limit, aborted);
  endtask

  // rate through the skid

  // A strip far right of the frustum, which primitive assembly culls whole, so
  // that nothing behind the port holds it. Random pauses of the source follow.
  static task rate(fsn_tb_env e);
    fsn_tb_scene s = new();
    ref_vertex_t list[$];
    int first, count = 1200, received = 0;
    logic [15:0] seq;
    fsn_packet header;
    longint unsigned first_cycle, last_cycle;
    real per_clock;

    s.begin_pass(32, 32);
    fsn_tb_tests::random_draw(s, TOPO_LIST, 6);
    for (int i = 0; i < count; i++)
      list.push_back(s.make_vertex(3.0 + i % 2, real'(i % 7) / 8.0 - 0.5, 0.5, 1.0 + i % 3));
    seq = s.next_seq;
    first = s.vertices.size();
    header = draw_packet(TOPO_STRIP, 0, 0, 0, seq, s.next_draw_id, count);
    void'(s.draw(TOPO_STRIP, list));
    fsn_tb_tests::random_draw(s, TOPO_LIST, 6);
    s.end_pass();
    s.begin_pass(32, 32);
    fsn_tb_tests::random_draw(s, TOPO_LIST, 30);
    fsn_tb_tests::random_draw(s, TOPO_STRIP, 20);
    fsn_tb_tests::random_draw(s, TOPO_FAN, 12);
    s.end_pass();

    short_latencies(e);
    fsn_tb_tests::begin_stream(e, s);
    e.vertex.hold_item = first;
    fork
      begin
        while (!(e.vif.cmd_valid === 1'b1 && e.vif.cmd_ready === 1'b1 &&
                 e.vif.cmd.data === header.data[0]))
        @(posedge e.vif.clk);
        repeat (100) @(posedge e.vif.clk);
        e.vertex.release_item = 1;
      end
      while (received < count) begin
        @(posedge e.vif.clk);
        if (e.vif.vertex_valid === 1'b1 && e.vif.vertex_ready === 1'b1 &&
            e.vif.vertex.seq === seq) begin
          if (received == 0) first_cycle = e.vif.cycle;
          last_cycle = e.vif.cycle;
          received++;
        end
        if (received == count) e.knobs.vertex_gap = 50;
      end
    join_none
    e.run_streams();
    finish(e);

    per_clock = received / real'(last_cycle - first_cycle + 1);
    $display("%0d vertices of one draw in %0d cycles, %.4f a clock", received,
             last_cycle - first_cycle + 1, per_clock);
    if (received != count) e.fail($sformatf("%0d of %0d vertices taken", received, count));
    else if (per_clock < 0.99)
      e.fail($sformatf("%.4f vertices a clock through the skid, expected 0.99 or more", per_clock));
    if (e.model.passes.size() != 2) e.fail($sformatf("%0d passes", e.model.passes.size()));
    foreach (e.model.passes[p])
      if (!e.model.passes[p].ended || e.model.passes[p].aborted)
        e.fail($sformatf("pass %0d did not render in full", p));
  endtask

  static function bit runs(string test);
    return test inside {"vport_abort", "vport_limit", "vport_rate"};
  endfunction

  static task run(string test, fsn_tb_env e);
    case (test)
      "vport_abort": abort_at_skid(e);
      "vport_limit": wait_limit(e);
      default: rate(e);
    endcase
  endtask

endclass
