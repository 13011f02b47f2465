// state slot reuse, dispatch stalls and aborts against the skid and reloads
class fsn_tb_corners;

  // triangles of one winding at depth z, inside a square of the target
  static function logic [15:0] layer(fsn_tb_scene s, int count, int x0, int y0, int x1, int y1,
                                     real z, bit reverse = 0);
    ref_vertex_t list[$];
    for (int i = 0; i < count; i++) begin
      real x = $urandom_range(x0, x1 - 8);
      real y = $urandom_range(y0, y1 - 8);
      real dx = 4.0 + $urandom_range(0, x1 - int'(x) - 4);
      real dy = 4.0 + $urandom_range(0, y1 - int'(y) - 4);
      list.push_back(s.pixel_vertex(x, y, z, s.desc.width, s.desc.height));
      if (reverse) list.push_back(s.pixel_vertex(x, y + dy, z, s.desc.width, s.desc.height));
      list.push_back(s.pixel_vertex(x + dx, y, z, s.desc.width, s.desc.height));
      if (!reverse) list.push_back(s.pixel_vertex(x, y + dy, z, s.desc.width, s.desc.height));
    end
    return s.draw(TOPO_LIST, list);
  endfunction

  static function void write_mask(fsn_tb_scene s, logic [3:0] mask);
    fsn_blend_target_t blend = '0;
    blend.write_mask = mask;
    s.add(blend_target_packet(0, blend));
  endfunction

  static task release_after(fsn_tb_env e, int cycles);
    while (!e.cmd.waiting) @(posedge e.vif.clk);
    repeat (cycles) @(posedge e.vif.clk);
    e.cmd.release_packet = 1;
  endtask

  // state slot reuse

  // D1 (mask RGBA) bins eight triangles, D2 (mask R) loses every triangle to
  // culling by facing or to the scissor, the command stream pauses so that D1's
  // slot empties, and D3 (mask G) then takes a slot with a state of its own.
  // The scissor and D2's triangles lie in different tiles of both builds, so
  // that the binner has no tile to send D2's triangles to.
  static task slot_reuse(fsn_tb_env e);
    int size = 64, pause = 1000;
    void'($value$plusargs("SLOT_PAUSE=%d", pause));
    for (int run = 0; run < 4; run++) begin
      fsn_tb_scene s = new();
      bit by_scissor = run % 2, same_id = run / 2;
      int partials, primitive_entries, pause_at;
      logic [15:0] first_id, third_id;
      string label = $sformatf(
          "%s, %s",
          by_scissor ? "D2 outside the scissor" : "D2 back-facing",
          same_id ? "D1 and D3 under one draw_id" : "draw_ids apart"
      );

      s.begin_pass(size, size);
      first_id = layer(s, 8, 0, 0, size, size, 0.6);
      write_mask(s, 4'h1);
      if (by_scissor) begin
        s.add(scissor_packet(1, 0, 0, 8, 8));
        void'(layer(s, 8, 40, 40, size, size, 0.4));
      end else begin
        s.add(raster_packet(CULL_BACK, 1, 0));
        void'(layer(s, 8, 0, 0, size, size, 0.4, 1));
      end
      pause_at = s.packets.size();
      write_mask(s, 4'h2);
      if (by_scissor) s.add(scissor_packet(0, 0, 0, 8192, 8192));
      else s.add(raster_packet(CULL_NONE, 1, 0));
      if (same_id) s.next_draw_id = first_id;
      third_id = layer(s, 8, 0, 0, size, size, 0.3);
      s.end_pass();

      e.watchdog_cycles = 60000;
      fsn_tb_tests::begin_stream(e, s);
      e.cmd.hold_packet = pause_at;
      fork
        release_after(e, pause);
      join_none
      fsn_tb_tests::finish_stream(e, partials, primitive_entries);
      $display("slot reuse (%s): draws %0d and %0d, %0d culled by facing", label, first_id,
               third_id, e.model.counts.facing);
      if (!by_scissor && e.model.counts.facing != 8)
        e.fail($sformatf(
               "%s: %0d triangles culled by facing in the model, expected 8",
               label,
               e.model.counts.facing
               ));
      if (e.model.passes.size() != 1 || !e.model.passes[0].ended || e.model.passes[0].aborted)
        e.fail({label, ": the pass did not render in full"});
    end
  endtask

  // dispatch port stuck

  // The shader takes and returns some quads, then holds disp_ready_i low for
  // good, and SOFT_ABORT is written once settle cycles have passed. The abort
  // must drain within the idle bound, and the next pass must render.
  static task stuck_stream(fsn_tb_env e, int settle);
    fsn_tb_scene s = new();
    int size = 32, next_begin, partials, primitive_entries;
    longint unsigned abort_write, bound, stall_start;
    bit drained = 0, late = 0;
    int busy_lanes[LANES];
    logic [31:0] irq_status;

    s.begin_pass(size, size);
    for (int l = 0; l < 6; l++) fsn_tb_cover::cover_all(s, 0.9 - 0.1 * l);
    s.end_pass();
    next_begin = s.packets.size();
    s.begin_pass(size, size);
    fsn_tb_tests::random_draw(s, TOPO_LIST, 6);
    fsn_tb_tests::random_draw(s, TOPO_STRIP, 6);
    s.end_pass();

    e.knobs.disp_stall = 10;
    e.knobs.shader_latency_min = 10;
    e.knobs.shader_latency_max = 40;
    // the quads waiting at the port must not reach the age limit before the abort
    e.age_limit = 4000;
    e.watchdog_cycles = 60000;
    fsn_tb_tests::begin_stream(e, s);
    e.targets_defined_after_abort = 0;
    e.expect_error_bound = 1;
    e.cmd.hold_packet = next_begin;
    fork
      begin
        while (e.shader.dispatches.size() < 40) @(posedge e.vif.clk);
        e.knobs.disp_stall = 100;
        stall_start = e.vif.cycle;
        while (e.shader.in_flight > 0) @(posedge e.vif.clk);
        repeat (settle) begin
          @(posedge e.vif.clk);
          for (int lane = 0; lane < LANES; lane++)
          if (e.vif.disp_valid[lane] === 1'b1) busy_lanes[lane]++;
        end
        e.apb.write(REG_CONTROL, 32'h3);
        abort_write = e.apb.setup_cycle;
        forever begin
          @(posedge e.vif.clk);
          bound = (abort_write > e.dram.last_response_cycle ? abort_write :
                   e.dram.last_response_cycle) + 10000;
          if (e.vif.abort === 1'b0 && e.vif.cycle > abort_write + 20 && e.monitor.abort_edges > 0)
          begin
            drained = 1;
            break;
          end
          if (e.vif.cycle > bound) break;
        end
        $display(
            "[%0d] stuck port: %0d quads taken, stall from cycle %0d, abort written at %0d, %s",
            e.vif.cycle, e.shader.dispatches.size(), stall_start, abort_write,
            drained ? "drained" : "not drained");
        foreach (busy_lanes[lane])
        $display(
            "lane %0d offered a quad in %0d of the %0d cycles before the abort",
            lane,
            busy_lanes[lane],
            settle
        );
        if (e.monitor.abort_edges == 0) e.fail("abort_o never rose after SOFT_ABORT");
        if (!drained) begin
          e.fail($sformatf(
                 "the abort written at cycle %0d had not drained at cycle %0d",
                 abort_write,
                 e.vif.cycle
                 ));
          e.knobs.disp_stall = 10;
          repeat (20000) begin
            @(posedge e.vif.clk);
            if (e.vif.abort === 1'b0) begin
              late = 1;
              break;
            end
          end
          $display("[%0d] the abort %s once the port took quads again", e.vif.cycle,
                   late ? "drained" : "still had not drained");
          e.tolerate_reclaimed_tags = 1;
        end
        e.apb.read(REG_IRQ_STATUS, irq_status);
        if (drained && !irq_status[2]) e.fail("ABORT_DONE clear after the abort drained");
        e.knobs.disp_stall = 10;
        release_hold(e, -1);
      end
    join_none
    fsn_tb_tests::finish_stream(e, partials, primitive_entries);
    if (e.model.passes.size() != 2 || !e.model.passes[0].aborted)
      e.fail("the pass with the stuck port was not aborted");
    else if (!e.model.passes[1].ended || e.model.passes[1].aborted)
      e.fail("the pass after the abort did not render in full");
  endtask

  // 300 cycles after the last return, or 3,000 to have the dispatch FIFOs long full
  static task disp_stuck(fsn_tb_env e);
    int settle = 300;
    void'($value$plusargs("SETTLE=%d", settle));
    stuck_stream(e, settle);
  endtask

  // surplus returns during dispatch stalls

  // The shader opens the port for 40 cycles after every stall of 1.5 age
  // limits. In the first stalls it returns tags of lane 0 that it has seen
  // retire, with the next generation, so that some name a live quad that still
  // waits for the port. Every such return makes one surplus return, which is
  // logged with abort clear, and no quad may be declared lost.
  static task bogus_stall(fsn_tb_env e);
    fsn_tb_scene s = new();
    int size = 32, age = 400, stall = 600, window = 40;
    int partials, primitive_entries, layers = 6;
    logic [15:0] last_layer;
    fsn_tag_t bogus[$];
    longint unsigned chosen_at[$];
    bit done = 0;
    int surplus = 0, waiting = 0;
    void'($value$plusargs("STALL_AGE_LIMIT=%d", age));

    s.begin_pass(size, size);
    for (int l = 0; l < layers; l++) begin
      if (l == layers - 1) last_layer = s.next_draw_id;
      fsn_tb_cover::cover_all(s, 0.9 - 0.1 * l);
    end
    s.end_pass();

    e.knobs.ret_gap = 0;
    e.knobs.shader_latency_min = 10;
    e.knobs.shader_latency_max = 40;
    e.age_limit = age;
    e.watchdog_cycles = 100000;
    fsn_tb_tests::begin_stream(e, s);
    e.tolerate_reclaimed_tags = 1;
    // a taken bogus return gives its quad another quad's colors, which the later layers cover
    e.check_updates_enabled   = 0;
    fork
      for (int round = 0; !done; round++) begin
        if (round == 0) while (e.shader.returned_at.size() < 8) @(posedge e.vif.clk);
        e.knobs.disp_stall = 0;
        repeat (window) @(posedge e.vif.clk);
        e.knobs.disp_stall = 100;
        repeat (stall / 2) @(posedge e.vif.clk);
        if (round < 3 && e.shader.dispatches.size() > 0) begin
          int candidates[$];
          foreach (e.shader.returned_at[idx])
          if (idx % LANES == 0 && e.shader.dispatched_at[idx] <= e.shader.returned_at[idx])
            candidates.push_back(idx);
          candidates.rsort();
          for (int i = 0; i < 2 && i < candidates.size(); i++) begin
            fsn_return_t r = e.shader.payload_of(e.shader.dispatches[0].quad);
            r.tag = e.shader.last_tag[candidates[i]];
            r.tag.gen = r.tag.gen + 1;
            bogus.push_back(r.tag);
            chosen_at.push_back(e.vif.cycle);
            e.shader.injected[0].push_back(r);
          end
        end
        repeat (stall - stall / 2) @(posedge e.vif.clk);
      end
    join_none
    fsn_tb_tests::finish_stream(e, partials, primitive_entries);
    done = 1;
    e.check_updates_enabled = 1;

    // a bogus return met a waiting quad when that tag and generation went out after it
    foreach (bogus[b]) begin
      longint unsigned taken = b < e.shader.injected_taken.size() ? e.shader.injected_taken[b] : 0;
      foreach (e.shader.dispatches[i]) begin
        tb_dispatch_t d = e.shader.dispatches[i];
        if (d.quad.tag != bogus[b] || d.cycle < chosen_at[b]) continue;
        if (d.cycle > taken) begin
          waiting++;
          if (d.quad.draw_id == last_layer)
            e.fail($sformatf("the bogus return of tag %h met a quad of the last layer", bogus[b]));
        end
        break;
      end
    end
    foreach (e.log_entries[i])
      if (e.log_entries[i].source == 5 && !e.log_entries[i].abort &&
          e.log_entries[i].code inside {ERR_TAG_UNKNOWN, ERR_TAG_GENERATION})
        surplus++;
    $display("%0d bogus returns, %0d taken, %0d met a quad waiting for the port, %0d logged",
             bogus.size(), e.shader.injected_taken.size(), waiting, surplus);
    if (bogus.size() == 0 || e.shader.injected_taken.size() != bogus.size())
      e.fail($sformatf(
             "%0d bogus returns chosen, %0d taken", bogus.size(), e.shader.injected_taken.size()));
    if (waiting == 0) e.fail("no bogus return named a quad that waited for the port");
    if (surplus != bogus.size())
      e.fail($sformatf("%0d surplus returns logged for %0d bogus returns", surplus, bogus.size()));
    if (e.model.passes.size() != 1 || !e.model.passes[0].ended || e.model.passes[0].aborted)
      e.fail("the pass with the dispatch stalls did not render in full");
  endtask

  // short aborts at the vertex skid

  typedef struct {
    int held;
    int offset;
    int pass_index;
    int begin_packet;
    int next_begin;
    int first_vertex;
    int end_vertex;
    int first_next;
    int end_next;
    int taken_before;
    int duration;
    bit every_cycle;
    bit ignored;
  } skid_case_t;

  static task wait_block_idle(fsn_tb_env e);
    logic [31:0] status;
    do begin
      repeat (16) @(posedge e.vif.clk);
      e.apb.read(REG_STATUS, status);
    end while (!status[0]);
  endtask

  // The driver waits at a held packet. It is let go, and the next hold is set
  // once it has left the wait. An abort that rose during the wait made the
  // driver drop the rest of the aborted pass, which it must not go on doing
  // after a held PASS_BEGIN.
  static task release_hold(fsn_tb_env e, int next_hold);
    while (!e.cmd.waiting) @(negedge e.vif.clk);
    fsn_tb_vport::resume(e);
    @(negedge e.vif.clk);
    while (e.cmd.waiting) @(negedge e.vif.clk);
    e.cmd.hold_packet = next_hold;
    e.cmd.release_packet = 0;
  endtask

  // Each case lets its pass begin on an idle block and writes SOFT_ABORT offset
  // cycles after STATUS.PHASE was read other than idle, while the source
  // offers up to held vertices of the pass's draw before the abort. A vertex is
  // offered from the falling edge of every abort cycle on, and the last one
  // stays offered until taken. The next pass must render with no log entry.
  // A write that finds the phase still idle is ignored, and the pass is then
  // given the rest of its vertices and must render.
  static task skid_source(fsn_tb_env e, fsn_tb_scene s, ref skid_case_t cases[$]);
    foreach (cases[k]) begin
      int index = cases[k].first_vertex;
      int abort_cycles = 0, covered = 0;
      bit presented = 0, abort_seen = 0;
      longint unsigned begun, written = 0;
      logic [31:0] status;
      fsn_tb_vport::span_t span;

      wait_block_idle(e);
      release_hold(e, cases[k].next_begin);
      while (e.cmd.begun_pass < cases[k].pass_index) @(posedge e.vif.clk);
      do e.apb.read(REG_STATUS, status); while (status[3:1] == PHASE_IDLE);
      begun = e.vif.cycle;
      fork
        begin
          repeat (cases[k].offset) @(posedge e.vif.clk);
          e.apb.write(REG_CONTROL, 32'h3);
          written = e.apb.setup_cycle;
        end
      join_none

      forever begin
        @(posedge e.vif.clk);
        if (e.vif.abort === 1'b1) begin
          abort_cycles++;
          if (e.vif.vertex_valid === 1'b1) covered++;
        end
        if (presented && e.vif.vertex_ready === 1'b1) begin
          presented = 0;
          index++;
        end
        @(negedge e.vif.clk);
        if (presented) continue;
        e.vif.vertex_valid <= 0;
        if (e.vif.abort === 1'b1) begin
          abort_seen = 1;
          if (index < cases[k].end_vertex) begin
            fsn_tb_vport::present(e, s.vertices[index]);
            presented = 1;
          end
        end else if (abort_seen) begin
          break;
        end else if (written > 0 && e.vif.cycle > written + 300) begin
          cases[k].ignored = 1;
          break;
        end else if (index < cases[k].first_vertex + cases[k].held) begin
          fsn_tb_vport::present(e, s.vertices[index]);
          presented = 1;
        end
      end
      if (cases[k].ignored) begin
        for (int i = index; i < cases[k].end_vertex; i++)
        fsn_tb_vport::send_at_negedge(e, s.vertices[i]);
      end else begin
        span = fsn_tb_vport::aborts[$];
        cases[k].duration = int'(span.last - span.first) + 1;
        cases[k].every_cycle = covered == abort_cycles && abort_cycles == cases[k].duration;
        for (int i = cases[k].first_vertex; i < cases[k].end_vertex; i++)
        if (fsn_tb_vport::taken.exists(
                s.vertices[i].v.handle
            ) && fsn_tb_vport::taken[s.vertices[i].v.handle] < span.first)
          cases[k].taken_before++;
      end

      // the next pass, with the following case's begin held behind it
      release_hold(e, k + 1 < cases.size() ? cases[k+1].begin_packet : -1);
      while (e.cmd.begun_pass < cases[k].pass_index + 1) @(negedge e.vif.clk);
      for (int i = cases[k].first_next; i < cases[k].end_next; i++)
      fsn_tb_vport::send_at_negedge(e, s.vertices[i]);
      if (cases[k].ignored)
        $display(
            "[%0d] skid case %0d: SOFT_ABORT %0d cycles after the begin was ignored",
            e.vif.cycle,
            k,
            cases[k].offset
        );
      else
        $display(
            "[%0d] skid case %0d: abort of %0d cycles %0d cycles after the begin, %0d taken before, vertex in %0d",
            e.vif.cycle,
            k,
            cases[k].duration,
            int'(span.first - begun),
            cases[k].taken_before,
            covered
        );
    end
  endtask

  static task skid_abort(fsn_tb_env e);
    fsn_tb_scene s = new();
    skid_case_t cases[$];
    bit source_done = 0;
    int met[3][4];
    int last_offset = 24;
    void'($value$plusargs("SKID_OFFSETS=%d", last_offset));

    for (int held = 0; held <= 2; held++) begin
      for (int offset = 0; offset <= last_offset; offset += 4) begin
        skid_case_t c;
        c.held = held;
        c.offset = offset;
        c.begin_packet = s.packets.size();
        s.begin_pass(16, 16);
        c.pass_index   = s.segment;
        c.first_vertex = s.vertices.size();
        fsn_tb_tests::random_draw(s, TOPO_LIST, 30);
        c.end_vertex = s.vertices.size();
        s.end_pass();
        c.next_begin = s.packets.size();
        s.begin_pass(16, 16);
        c.first_next = s.vertices.size();
        fsn_tb_tests::random_draw(s, TOPO_STRIP, 5);
        s.end_pass();
        c.end_next = s.vertices.size();
        cases.push_back(c);
      end
    end

    fsn_tb_vport::short_latencies(e);
    e.watchdog_cycles = 200000;
    fsn_tb_tests::begin_stream(e, s);
    e.expect_error_bound = 1;
    e.cmd.hold_packet = cases[0].begin_packet;
    fork
      fsn_tb_vport::watch(e);
      begin
        skid_source(e, s, cases);
        source_done = 1;
      end
    join_none
    fsn_tb_vport::run_streams(e, source_done);
    fsn_tb_vport::finish(e);
    fsn_tb_vport::watching = 0;

    foreach (cases[k]) begin
      int p = cases[k].pass_index;
      int held = cases[k].taken_before > 2 ? 2 : cases[k].taken_before;
      if (cases[k].every_cycle && cases[k].duration <= 3) met[held][cases[k].duration]++;
      if (p + 1 >= e.model.passes.size()) begin
        e.fail($sformatf("skid case %0d: the model has no pass %0d", k, p + 1));
        continue;
      end
      if (cases[k].ignored) begin
        if (!e.model.passes[p].ended || e.model.passes[p].aborted)
          e.fail($sformatf("skid case %0d: pass %0d, not aborted, did not render in full", k, p));
      end else if (!e.model.passes[p].aborted)
        e.fail($sformatf("skid case %0d: pass %0d was not aborted", k, p));
      if (!e.model.passes[p+1].ended || e.model.passes[p+1].aborted)
        e.fail($sformatf("skid case %0d: pass %0d after the abort did not render in full", k, p + 1
               ));
    end
    foreach (e.log_entries[i])
      $display(
          "log entry %s source %0d abort %0d info %h",
          e.log_entries[i].code.name(),
          e.log_entries[i].source,
          e.log_entries[i].abort,
          e.log_entries[i].info
      );
    if (e.log_entries.size() != 0)
      e.fail($sformatf("%0d log entries, expected none", e.log_entries.size()));
    for (int held = 0; held <= 2; held++)
      for (int duration = 1; duration <= 3; duration++) begin
        $display("%0d taken before, abort of %0d cycles with a vertex in each: %0d cases", held,
                 duration, met[held][duration]);
        if (met[held][duration] == 0)
          e.fail(
              $sformatf(
              "no case met an abort of %0d cycles with %0d vertices taken before it", duration, held
              ));
      end
  endtask

  // aborts at the reloads of a partial render

  // A pass on a 3-chunk pool renders in part and is aborted by SOFT_ABORT at a
  // read burst of its spill surfaces or, with its target loaded, of its target.
  // The next pass covers a corner of every tile, so the rest of each tile must
  // hold the clear value. The reload channel itself is not visible at the
  // ports, so the abort in the cycle a reload is offered is taken as the abort
  // issued at the first read burst of the spill surfaces.
  static task reload_stream(fsn_tb_env e, string label, bit load, int trigger);
    fsn_tb_scene s = new();
    int size = 32, next_begin, partials, primitive_entries, tiles;
    longint unsigned abort_write, target_low, target_high;
    bit aborted = 0, done = 0;
    logic [31:0] epoch;
    ref_vertex_t list[$];

    s.pool_chunks = 3;
    s.begin_pass(size, size, 4'b0001, FMT_RGBA8, 0, load);
    void'(fsn_tb_tests::pool_filler(s, size, size, 10));
    s.end_pass();
    target_low  = s.desc.target[0].base;
    target_high = target_low + longint'(s.desc.target[0].pitch) * size;
    next_begin  = s.packets.size();
    s.begin_pass(size, size);
    tiles = size / s.tile;
    for (int ty = 0; ty < tiles; ty++)
      for (int tx = 0; tx < tiles; tx++) begin
        real x = tx * s.tile, y = ty * s.tile, half = s.tile / 2;
        list.push_back(s.pixel_vertex(x + 1, y + 1, 0.5, size, size));
        list.push_back(s.pixel_vertex(x + half, y + 1, 0.5, size, size));
        list.push_back(s.pixel_vertex(x + 1, y + half, 0.5, size, size));
      end
    void'(s.draw(TOPO_LIST, list));
    s.end_pass();

    e.knobs.read_latency_min = 300;
    e.knobs.read_latency_max = 400;
    e.watchdog_cycles = 150000;
    fsn_tb_tests::begin_stream(e, s);
    e.targets_defined_after_abort = 0;
    e.tolerate_reclaimed_tags = 1;
    e.expect_error_bound = 1;
    e.cmd.hold_packet = next_begin;
    e.dram.window_low = load ? target_low : s.spill_low[0];
    e.dram.window_high = load ? target_high : s.spill_high[0];
    fork
      begin
        while (!done && e.dram.window_reads < trigger) @(posedge e.vif.clk);
        if (!done) begin
          e.apb.write(REG_CONTROL, 32'h3);
          abort_write = e.apb.setup_cycle;
          while (e.vif.abort !== 1'b1 && e.vif.cycle < abort_write + 100) @(posedge e.vif.clk);
          aborted = e.vif.abort === 1'b1;
          while (e.vif.abort === 1'b1) @(posedge e.vif.clk);
        end
        release_hold(e, -1);
      end
    join_none
    e.run_streams();
    e.wait_idle();
    done = 1;
    fsn_tb_tests::expect_partials(e, partials, primitive_entries);
    e.apb.read(REG_LAST_EPOCH, epoch);
    if (partials > 0 && int'(epoch[15:0]) == e.model.epochs + partials - 1)
      e.epoch_offset = partials - 1;
    e.finish_checks();
    $display("%s: %0d read bursts of the window, abort written at cycle %0d, %0d partial renders",
             label, e.dram.window_reads, abort_write, partials);
    if (!aborted) e.fail({label, ": no abort at the wanted read burst"});
    if (e.model.passes.size() != 2 || !e.model.passes[0].aborted)
      e.fail({label, ": the first pass was not aborted"});
    else if (!e.model.passes[1].ended || e.model.passes[1].aborted)
      e.fail({label, ": the pass after the abort did not render in full"});
    e.dram.window_low  = 0;
    e.dram.window_high = 0;
  endtask

  static task reload_abort(fsn_tb_env e);
    reload_stream(e, "abort during a spill reload", 0, 2);
    reload_stream(e, "abort during a target load", 1, 1);
    reload_stream(e, "abort at the first reload burst", 0, 1);
  endtask

  static function bit runs(string test);
    return test inside {"slot_reuse", "disp_stuck", "bogus_stall", "vport_abort_short", "partial_abort"};
  endfunction

  static task run(string test, fsn_tb_env e);
    case (test)
      "slot_reuse": slot_reuse(e);
      "bogus_stall": bogus_stall(e);
      "vport_abort_short": skid_abort(e);
      "partial_abort": reload_abort(e);
      default: disp_stuck(e);
    endcase
  endtask

endclass
