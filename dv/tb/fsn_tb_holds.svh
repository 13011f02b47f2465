// state kept over a pool release, quads held at the dispatch port, vertices held at an abort
class fsn_tb_holds;

  // replay after a pool release

  // Triangles of two to six pixels a side anywhere on the target, as one list
  // draw. The first shared triangles after the first one start at the corner
  // of the triangle before, so that the block stores that vertex once.
  static function void small_draw(fsn_tb_scene s, int count, int width, int height,
                                  bit shader_depth = 0, bit may_discard = 0, int shared = 0);
    ref_vertex_t list[$];
    real x, y, z;
    for (int i = 0; i < count; i++) begin
      real dx = 2.0 + $urandom_range(0, 32) / 8.0;
      real dy = 2.0 + $urandom_range(0, 32) / 8.0;
      if (i == 0 || i > shared) begin
        x = $urandom_range(0, width - 7) + $urandom_range(0, 7) / 8.0;
        y = $urandom_range(0, height - 7) + $urandom_range(0, 7) / 8.0;
        z = $urandom_range(1, 999) / 1000.0;
        list.push_back(s.pixel_vertex(x, y, z, width, height));
      end else begin
        list.push_back(list[list.size()-3]);
      end
      list.push_back(s.pixel_vertex(x + dx, y, z, width, height));
      list.push_back(s.pixel_vertex(x, y + dy, z, width, height));
    end
    void'(s.draw(TOPO_LIST, list, 0, shader_depth, may_discard));
  endfunction

  // Every draw has a state version of its own, through a write mask, a depth
  // function or the declared flags, and neighbouring draws always differ.
  static function void replay_scene(fsn_tb_scene s, string kind, int draws, int shared);
    fsn_blend_target_t blend = '0;
    s.pool_chunks = 3;
    s.begin_pass(32, 32);
    for (int d = 0; d < draws; d++) begin
      bit shader_depth = 0, may_discard = 0;
      case (kind)
        "replay_mask": begin
          blend.write_mask = 4'(1 + 7 * d % 15);
          s.add(blend_target_packet(0, blend));
        end
        "replay_depth": s.add(depth_packet(1, 1, fsn_cmp_e'(1 + d % 7), 1, 0));
        default: begin
          shader_depth = d % 3 == 0;
          may_discard  = d % 3 == 1;
        end
      endcase
      small_draw(s, 8, 32, 32, shader_depth, may_discard, shared > 7 ? 7 : shared);
      shared = shared > 7 ? shared - 7 : 0;
    end
    s.end_pass();
  endfunction

  static task replay(fsn_tb_env e, string kind);
    fsn_tb_scene s = new();
    int draws = 40;
    // Six shared vertices in the first draw move the first overflow from the
    // first triangle of draw 13 to its fourth, by the block layout, so that one
    // draw has triangles reserved on both sides of a pool release.
    int shared = 6;
    int partials, primitive_entries;
    void'($value$plusargs("REPLAY_SHARED=%d", shared));
    replay_scene(s, kind, draws, shared);
    fsn_tb_tests::begin_stream(e, s);
    fsn_tb_tests::finish_stream(e, partials, primitive_entries);
    foreach (e.log_entries[i]) begin
      tb_log_entry_t entry = e.log_entries[i];
      if (entry.code != ERR_POOL_OVERFLOW && entry.code != ERR_POOL_PRIMITIVE) continue;
      $display("%s for draw %0d at tile %0d", entry.code.name(), entry.info[33:18],
               entry.info[17:0]);
    end
    $display("%0d draws of 8 triangles on a pool of 3 chunks: %0d partial renders", draws,
             partials);
    if (partials < 2)
      e.fail($sformatf("%0d partial renders, the scene needs two or more", partials));
  endtask

  // dispatch port held

  // layers over the whole target, each nearer than the one before, so every quad is dispatched
  static function void layers(fsn_tb_scene s, int width, int height, int count);
    s.begin_pass(width, height);
    for (int layer = 0; layer < count; layer++) begin
      real z = 0.9 - 0.1 * layer;
      ref_vertex_t list[$];
      list.push_back(s.make_vertex(-1.0, -1.0, z, 1.0));
      list.push_back(s.make_vertex(1.0, -1.0, z, 1.0));
      list.push_back(s.make_vertex(-1.0, 1.0, z, 1.0));
      list.push_back(s.make_vertex(1.0, 1.0, z, 1.0));
      void'(s.draw(TOPO_STRIP, list));
    end
    s.end_pass();
  endfunction

  // port activity, sampled at each rising edge
  static bit watching;
  static longint unsigned handshakes;
  static longint unsigned handshake_cycle[$];
  static longint unsigned handshake_total[$];
  static longint unsigned longest_wait;

  static task watch_port(fsn_tb_env e);
    longint unsigned waiting[LANES];
    handshakes = 0;
    handshake_cycle.delete();
    handshake_total.delete();
    longest_wait = 0;
    foreach (waiting[lane]) waiting[lane] = 0;
    while (watching) begin
      bit taken = 0;
      @(posedge e.vif.clk);
      for (int lane = 0; lane < LANES; lane++) begin
        if (e.vif.disp_valid[lane] !== 1'b1) begin
          waiting[lane] = 0;
        end else if (e.vif.disp_ready[lane] === 1'b1) begin
          handshakes++;
          taken = 1;
          waiting[lane] = 0;
        end else begin
          waiting[lane]++;
          if (waiting[lane] > longest_wait) longest_wait = waiting[lane];
        end
      end
      if (taken) begin
        handshake_cycle.push_back(e.vif.cycle);
        handshake_total.push_back(handshakes);
      end
    end
  endtask

  static function longint unsigned handshakes_at(longint unsigned cycle);
    for (int i = handshake_cycle.size() - 1; i >= 0; i--)
    if (handshake_cycle[i] <= cycle) return handshake_total[i];
    return 0;
  endfunction

  static bit stalling;
  static int stalls;

  static task stall_port(fsn_tb_env e, int hold, int window_min, int window_max);
    stalls = 0;
    while (stalling) begin
      e.shader.hold_dispatch = 1;
      stalls++;
      for (int c = 0; c < hold && stalling; c++) @(posedge e.vif.clk);
      e.shader.hold_dispatch = 0;
      repeat ($urandom_range(window_min, window_max)) @(posedge e.vif.clk);
    end
  endtask

  static task run_held(fsn_tb_env e, int hold, int window_min, int window_max);
    watching = 1;
    stalling = 1;
    fork
      watch_port(e);
      stall_port(e, hold, window_min, window_max);
    join_none
    e.run_streams();
    e.wait_idle();
    stalling = 0;
    e.shader.hold_dispatch = 0;
  endtask

  // Quads wait at the port for 1.5 age limits at a time, and each returns 10
  // to 40 cycles after its handshake, well inside the limit.
  static task dispatch_age(fsn_tb_env e);
    fsn_tb_scene s = new();
    int limit = $urandom_range(300, 600);
    int hold = limit * 3 / 2;
    layers(s, 32, 32, 6);
    e.knobs.disp_stall = 0;
    e.knobs.ret_gap = 0;
    e.knobs.shader_latency_min = 10;
    e.knobs.shader_latency_max = 40;
    e.age_limit = limit;
    fsn_tb_tests::begin_stream(e, s);
    run_held(e, hold, 40, 40);
    watching = 0;
    e.finish_checks();
    $display("AGE_LIMIT %0d, port held %0d times for %0d cycles: %0d handshakes, longest wait %0d",
             limit, stalls, hold, handshakes, longest_wait);
    if (longest_wait <= limit)
      e.fail($sformatf(
             "no quad waited at the dispatch port longer than the age limit of %0d (longest %0d)",
             limit,
             longest_wait
             ));
    if (e.monitor.abort_edges != 0)
      e.fail($sformatf("abort_o rose %0d times in a pass without an error", e.monitor.abort_edges));
    if (e.model.passes.size() != 1 || !e.model.passes[0].ended || e.model.passes[0].aborted)
      e.fail("the layered pass did not render in full");
  endtask

  static bit reading;
  static bit reader_done;
  static int counter_reads;
  static int stalled_reads;
  static int counter_faults;
  static longint unsigned most_ahead;
  static int lag_reads[int];

  // A read returns the handshakes up to four clocks before its setup phase, because the count
  // is registered at the port, in the event merge and at the counters' input.
  localparam int unsigned CountLag = 4;

  static function void check_dispatched(fsn_tb_env e, longint unsigned value,
                                        longint unsigned setup);
    longint unsigned expected = handshakes_at(setup - CountLag);
    counter_reads++;
    if (value == expected) begin
      lag_reads[CountLag]++;
      return;
    end
    counter_faults++;
    if (value > expected && value - expected > most_ahead) most_ahead = value - expected;
    if (counter_faults <= 5)
      e.fail($sformatf(
             "quads_dispatched %0d (read at cycle %0d), %0d handshakes four clocks before, %0d up to the setup phase",
             value,
             setup,
             expected,
             handshakes_at(
                 setup
             )
             ));
  endfunction

  static task read_dispatched(fsn_tb_env e);
    reader_done = 0;
    while (reading) begin
      logic [31:0] value;
      bit stalled;
      repeat ($urandom_range(5, 80)) @(posedge e.vif.clk);
      if (!reading) break;
      stalled = e.shader.hold_dispatch && e.vif.disp_valid != '0;
      e.apb.read(12'h104, value);
      if (stalled) stalled_reads++;
      check_dispatched(e, value, e.apb.setup_cycle);
    end
    reader_done = 1;
  endtask

  // quads_dispatched read at random while the port stalls 300 cycles at a time
  static task dispatch_count(fsn_tb_env e);
    fsn_tb_scene s = new();
    logic [31:0] value;
    layers(s, 32, 32, 6);
    e.knobs.disp_stall = 0;
    e.age_limit = 3000;
    fsn_tb_tests::begin_stream(e, s);
    counter_reads = 0;
    stalled_reads = 0;
    counter_faults = 0;
    most_ahead = 0;
    lag_reads.delete();
    reading = 1;
    fork
      read_dispatched(e);
    join_none
    run_held(e, 300, 40, 120);
    reading = 0;
    while (!reader_done) @(posedge e.vif.clk);
    e.apb.read(12'h104, value);
    if (value != handshakes)
      e.fail($sformatf("quads_dispatched %0d after the pass, %0d handshakes", value, handshakes));
    watching = 0;
    e.finish_checks();
    $display("%0d reads of quads_dispatched, %0d in a stall with quads waiting, lags %p",
             counter_reads, stalled_reads, lag_reads);
    if (counter_faults > 0)
      e.fail($sformatf(
             "%0d of %0d reads of quads_dispatched off the handshakes, at most %0d ahead",
             counter_faults,
             counter_reads,
             most_ahead
             ));
    if (stalled_reads < 5)
      e.fail($sformatf(
             "%0d reads in a stall with quads waiting, expected five or more", stalled_reads));
  endtask

  // one-cycle abort with vertices in the skid

  typedef struct {
    int hold;
    int aborted_pass;
    int first_vertex;
    int next_pass;
    int next_first;
    int next_end;
    int delay;
    longint unsigned written;
  } skid_case_t;

  // Each case is a pass of one four-vertex draw, aborted before its DRAW is
  // sent, and a pass of one draw that must render after it.
  static function void skid_scene(fsn_tb_scene s, ref skid_case_t cases[$], input int count);
    for (int k = 0; k < count; k++) begin
      skid_case_t c;
      c.hold = s.packets.size() + 1;
      s.begin_pass(16, 16);
      c.aborted_pass = s.segment;
      c.first_vertex = s.vertices.size();
      fsn_tb_tests::random_draw(s, TOPO_STRIP, 4);
      s.end_pass();
      s.begin_pass(16, 16);
      c.next_pass  = s.segment;
      c.next_first = s.vertices.size();
      fsn_tb_tests::random_draw(s, TOPO_STRIP, 4);
      s.end_pass();
      c.next_end = s.vertices.size();
      cases.push_back(c);
    end
  endfunction

  static int case_taken;
  static bit abort_written;
  static bit abort_missed;
  static longint unsigned write_cycle;

  // SOFT_ABORT once two vertices wait, the command stream waits after the
  // PASS_BEGIN and the pass has left PHASE_IDLE. Without an abort the stream is
  // let go, so that the pass ends.
  static task abort_when_held(fsn_tb_env e, int k, int delay);
    logic [31:0] status = 0;
    int waited = 0;
    abort_written = 0;
    abort_missed  = 0;
    while ((case_taken < 2 || !e.cmd.waiting) && waited < 2000) begin
      @(posedge e.vif.clk);
      waited++;
    end
    while (status[3:1] == PHASE_IDLE && waited < 2000) begin
      e.apb.read(REG_STATUS, status);
      waited++;
    end
    repeat (delay) @(posedge e.vif.clk);
    write_cycle = e.vif.cycle;
    e.apb.write(REG_CONTROL, 32'h3);
    abort_written = 1;
    waited = 0;
    while (e.vif.abort !== 1'b1 && waited < 2000) begin
      @(posedge e.vif.clk);
      waited++;
    end
    if (e.vif.abort !== 1'b1) begin
      e.fail($sformatf("case %0d: abort_o never rose after SOFT_ABORT", k));
      abort_missed = 1;
      @(negedge e.vif.clk);
      e.cmd.release_packet = 1;
    end
  endtask

  // presented from a rising edge and held until taken
  static task send(fsn_tb_env e, fsn_tb_vertex_item item, output bit during_abort);
    during_abort = 0;
    fsn_tb_vport::present(e, item);
    do begin
      @(posedge e.vif.clk);
      if (e.vif.abort === 1'b1) during_abort = 1;
    end while (e.vif.vertex_ready !== 1'b1);
    e.vif.vertex_valid <= 0;
  endtask

  static task skid_source(fsn_tb_env e, fsn_tb_scene s, ref skid_case_t cases[$]);
    foreach (cases[k]) begin
      bit during, aborted = 0;

      // the aborted pass: its vertices from its PASS_BEGIN on, none after the abort
      while (e.cmd.begun_pass < cases[k].aborted_pass) @(posedge e.vif.clk);
      case_taken = 0;
      fork
        abort_when_held(e, k, cases[k].delay);
      join_none
      for (int i = 0; i < 4 && !aborted; i++) begin
        send(e, s.vertices[cases[k].first_vertex+i], during);
        if (during) aborted = 1;
        case_taken++;
      end
      while (!abort_written) @(posedge e.vif.clk);
      cases[k].written = write_cycle;
      while (!aborted && e.vif.abort !== 1'b1 && !abort_missed) @(posedge e.vif.clk);
      if (e.vif.abort === 1'b1) aborted = 1;
      while (e.vif.abort === 1'b1) @(posedge e.vif.clk);

      // The command stream waits at the first state packet, which the block
      // discards after the abort, and drops the DRAW and PASS_END after it.
      @(negedge e.vif.clk);
      if (aborted) e.cmd.dropping = 1;
      e.cmd.release_packet = 1;
      if (k + 1 < cases.size())
        fork
          fsn_tb_vport::hold_at(e, cases[k+1].hold);
        join_none

      // the next pass, whose vertices stop at an abort of its own
      while (e.cmd.begun_pass < cases[k].next_pass) @(posedge e.vif.clk);
      during = 0;
      for (int i = cases[k].next_first; i < cases[k].next_end && !during; i++)
      send(e, s.vertices[i], during);
    end
  endtask

  static task skid_abort(fsn_tb_env e);
    fsn_tb_scene s = new();
    skid_case_t cases[$];
    int delays[$] = '{0, 8, 16, 24, 32, 40};
    int partials, primitive_entries, reached = 0;
    bit source_done = 0;

    skid_scene(s, cases, delays.size());
    foreach (cases[k]) cases[k].delay = delays[k];
    fsn_tb_vport::short_latencies(e);
    fsn_tb_tests::begin_stream(e, s);
    e.expect_error_bound = 1;
    e.cmd.hold_packet = cases[0].hold;
    // SOFT_ABORT is ignored until the units have initialized after reset
    begin
      logic [31:0] status = 0;
      while (!status[0]) e.apb.read(REG_STATUS, status);
    end
    fork
      fsn_tb_vport::watch(e);
      begin
        skid_source(e, s, cases);
        source_done = 1;
      end
    join_none
    fsn_tb_vport::run_streams(e, source_done);
    e.wait_idle();
    fsn_tb_vport::watching = 0;
    fsn_tb_tests::expect_partials(e, partials, primitive_entries);
    e.finish_checks();

    // the abort of each case as seen at the port
    foreach (cases[k]) begin
      fsn_tb_vport::span_t span;
      bit found = 0;
      int ahead = 0, amid = 0, late = 0;
      foreach (fsn_tb_vport::aborts[a]) begin
        if (fsn_tb_vport::aborts[a].first < cases[k].written) continue;
        span  = fsn_tb_vport::aborts[a];
        found = 1;
        break;
      end
      if (!found) continue;
      for (int i = cases[k].first_vertex; i < cases[k].first_vertex + 4; i++) begin
        logic [31:0] handle = s.vertices[i].v.handle;
        if (!fsn_tb_vport::taken.exists(handle)) continue;
        if (fsn_tb_vport::taken[handle] < span.first) ahead++;
        else if (fsn_tb_vport::taken[handle] <= span.last) amid++;
        else if (fsn_tb_vport::offered[handle] <= span.last) late++;
      end
      $display(
          "case %0d: SOFT_ABORT %0d cycles after the pass left idle, abort_o %0d to %0d, vertices taken %0d before, %0d during, %0d after it",
          k, cases[k].delay, span.first, span.last, ahead, amid, late);
      if (span.last == span.first && ahead >= 2 && late >= 1) reached++;
      if (!e.model.passes[cases[k].aborted_pass].aborted)
        e.fail($sformatf("case %0d: pass %0d was not aborted", k, cases[k].aborted_pass));
      if (!e.model.passes[cases[k].next_pass].ended || e.model.passes[cases[k].next_pass].aborted)
        e.fail($sformatf(
               "case %0d: pass %0d after the abort did not render in full", k, cases[k].next_pass));
    end
    $display("%0d cases of a one-cycle abort with two vertices in the skid", reached);
    if (reached == 0)
      e.fail("no case met a one-cycle abort with two vertices taken before it and one after it");
    foreach (e.log_entries[i])
      $display(
          "log %s source %0d abort %0d info %h",
          e.log_entries[i].code.name(),
          e.log_entries[i].source,
          e.log_entries[i].abort,
          e.log_entries[i].info
      );
  endtask

  static function bit runs(string test);
    return test inside {"replay_mask", "replay_depth", "replay_flags", "dispatch_age",
                        "dispatch_count", "skid_abort"};
  endfunction

  static task run(string test, fsn_tb_env e);
    case (test)
      "dispatch_age": dispatch_age(e);
      "dispatch_count": dispatch_count(e);
      "skid_abort": skid_abort(e);
      default: replay(e, test);
    endcase
  endtask

endclass
