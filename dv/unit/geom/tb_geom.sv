module tb_geom;
  import fsn_pkg::*;

  localparam int unsigned Slots = STATE_SETS;
  localparam int unsigned Watchdog = 400000;
  localparam int unsigned Events = 6;
  localparam int unsigned Errors = 1;

  typedef logic [31:0] word_t;
  typedef word_t record_t[$];

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #1 clk = !clk;

  // stimulus and expectations
  fsn_draw_t draws[$];
  fsn_vertex_t vertices[$];
  record_t expected_prims[$];
  record_t expected_tris[$];
  word_t expected_counts[$];
  fsn_state_t [Slots-1:0] state;

  function automatic record_t read_line(int fd, int words);
    record_t record;
    word_t   value;
    for (int i = 0; i < words; i++) begin
      if ($fscanf(fd, "%h", value) != 1) begin
        return {};
      end
      record.push_back(value);
    end
    return record;
  endfunction

  function automatic int open_file(string name);
    int fd;
    fd = $fopen(name, "r");
    if (fd == 0) begin
      $fatal(1, "cannot open %s", name);
    end
    return fd;
  endfunction

  task automatic load_state();
    int fd;
    record_t r;
    fd = open_file("state.txt");
    state = '0;
    for (int i = 0; i < Slots; i++) begin
      r = read_line(fd, 9);
      if (r.size() != 9) begin
        $fatal(1, "short state.txt");
      end
      state[i].viewport_x = r[0][PIXEL_W:0];
      state[i].viewport_y = r[1][PIXEL_W:0];
      state[i].viewport_width = r[2][PIXEL_W:0];
      state[i].viewport_height = r[3][PIXEL_W:0];
      state[i].depth_near = r[4];
      state[i].depth_far = r[5];
      state[i].cull = fsn_cull_e'(r[6][1:0]);
      state[i].front_ccw = r[7][0];
      state[i].provoking_last = r[8][0];
    end
    $fclose(fd);
  endtask

  task automatic load_batch(string prefix);
    int fd;
    record_t r;
    fsn_draw_t d;
    fsn_vertex_t v;
    draws.delete();
    vertices.delete();
    expected_prims.delete();
    expected_tris.delete();
    fd = open_file({prefix, "draws.txt"});
    forever begin
      r = read_line(fd, 8);
      if (r.size() == 0) break;
      d = '0;
      d.topology = fsn_topology_e'(r[0][1:0]);
      d.count = r[1];
      d.restart = r[2][0];
      d.discard = r[3][0];
      d.pass_end = r[4][0];
      d.seq = r[5][DRAW_SEQ_W-1:0];
      d.draw_id = r[6][DRAW_ID_W-1:0];
      d.slot = r[7][SLOT_W-1:0];
      draws.push_back(d);
    end
    $fclose(fd);
    fd = open_file({prefix, "vertices.txt"});
    forever begin
      r = read_line(fd, 7);
      if (r.size() == 0) break;
      v = '{
          x: r[0],
          y: r[1],
          z: r[2],
          w: r[3],
          handle: r[4],
          last: r[5][0],
          seq: r[6][15:0]
      };
      vertices.push_back(v);
    end
    $fclose(fd);
    fd = open_file({prefix, "prims.txt"});
    forever begin
      r = read_line(fd, 19);
      if (r.size() == 0) break;
      expected_prims.push_back(r);
    end
    $fclose(fd);
    fd = open_file({prefix, "tris.txt"});
    forever begin
      r = read_line(fd, 26);
      if (r.size() == 0) break;
      expected_tris.push_back(r);
    end
    $fclose(fd);
    fd = open_file({prefix, "expect.txt"});
    r  = read_line(fd, Events + Errors + 4);
    if (r.size() != Events + Errors + 4) begin
      $fatal(1, "short %sexpect.txt", prefix);
    end
    expected_counts = r;
    $fclose(fd);
    if (expected_counts[Events+Errors] != expected_prims.size()
        || expected_counts[Events+Errors+1] != expected_tris.size()
        || expected_counts[Events+Errors+2] != draws.size()
        || expected_counts[Events+Errors+3] != vertices.size()) begin
      $fatal(1, "record counts of batch '%s' disagree with expect.txt", prefix);
    end
  endtask

  // device under test
  int vertex_limit = 0;
  logic vertex_valid;
  fsn_vertex_t vertex;
  logic vertex_ready;
  logic draw_valid;
  fsn_draw_t draw;
  logic draw_ready;
  fsn_ctrl_t ctrl;
  logic prim_valid;
  fsn_prim_t prim;
  logic prim_ready;
  logic triangle_valid;
  fsn_tri_t triangle;
  logic triangle_ready;
  logic pa_err_valid;
  fsn_err_t pa_err;
  logic clip_err_valid;
  fsn_err_t clip_err;
  fsn_events_t pa_events;
  fsn_events_t clip_events;
  fsn_status_t pa_status;
  fsn_status_t clip_status;

  fsn_pa u_pa (
      .clk_i(clk),
      .rst_ni(rst_n),
      .vertex_valid_i(vertex_valid),
      .vertex_i(vertex),
      .vertex_ready_o(vertex_ready),
      .draw_valid_i(draw_valid),
      .draw_i(draw),
      .draw_ready_o(draw_ready),
      .state_i(state),
      .ctrl_i(ctrl),
      .vertex_limit_i(16'(vertex_limit)),
      .prim_valid_o(prim_valid),
      .prim_o(prim),
      .prim_ready_i(prim_ready),
      .err_valid_o(pa_err_valid),
      .err_o(pa_err),
      .events_o(pa_events),
      .status_o(pa_status)
  );

  fsn_clip u_clip (
      .clk_i(clk),
      .rst_ni(rst_n),
      .prim_valid_i(prim_valid),
      .prim_i(prim),
      .prim_ready_o(prim_ready),
      .state_i(state),
      .ctrl_i(ctrl),
      .triangle_valid_o(triangle_valid),
      .triangle_o(triangle),
      .triangle_ready_i(triangle_ready),
      .err_valid_o(clip_err_valid),
      .err_o(clip_err),
      .events_o(clip_events),
      .status_o(clip_status)
  );

  // settings
  int ready_pct = 100;
  int gap_pct = 0;
  bit abort_test = 1'b0;
  bit late_test = 1'b0;
  bit abort_last = 1'b0;
  bit abort_tail = 1'b0;
  bit abort_skid = 1'b0;
  bit reset_test = 1'b0;
  int mismatches = 0;
  bit rate_test = 1'b0;
  bit limit_test = 1'b0;
  bit pause = 1'b0;
  bit abort_at_limit = 1'b0;
  int limit_entries = 0;
  string name = "geom";

  // handshakes seen at the clock edge
  logic draw_fire;
  logic vertex_fire;
  logic prim_fire;
  logic triangle_fire;
  longint cycle = 0;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    draw_fire <= draw_valid && draw_ready;
    vertex_fire <= vertex_valid && vertex_ready;
    if (cycle > Watchdog) begin
      $fatal(1, "watchdog: no finish after %0d cycles", Watchdog);
    end
  end

  // nothing is taken in reset or in the first cycle after it
  logic rst_n_q;

  always @(posedge clk) begin
    rst_n_q <= rst_n;
    if ((!rst_n || !rst_n_q) && (draw_ready || vertex_ready || prim_ready)) begin
      $error("a port is ready in reset or in the first cycle after it");
      mismatches++;
    end
  end

  // drivers
  int draw_index;
  int vertex_index;

  bit hold = 1'b0;

  always @(negedge clk) begin
    if (!rst_n || hold) begin
      draw_valid   <= 1'b0;
      vertex_valid <= 1'b0;
    end else begin
      if (draw_fire) begin
        draw_index++;
      end
      if (!draw_valid || draw_fire) begin
        draw_valid <= (draw_index < draws.size()) && ($urandom_range(99) >= gap_pct);
        if (draw_index < draws.size()) begin
          draw <= draws[draw_index];
        end
      end
      if (vertex_fire) begin
        vertex_index++;
      end
      if (!vertex_valid || vertex_fire) begin
        vertex_valid <= (vertex_index < vertices.size()) && !pause && ($urandom_range(
            99
        ) >= gap_pct);
        if (vertex_index < vertices.size()) begin
          vertex <= vertices[vertex_index];
        end
      end
      triangle_ready <= ($urandom_range(99) < ready_pct);
    end
  end

  // checkers
  int prims_seen;
  int tris_seen;
  longint counts[Events+Errors];

  function automatic record_t prim_record(fsn_prim_t p);
    record_t r;
    r = {32'(p.kind), 32'(p.needs_clip), 32'(p.slot), 32'(p.draw_id)};
    for (int i = 0; i < 3; i++) r.push_back(p.handle[i]);
    for (int i = 0; i < 3; i++) begin
      r.push_back(p.pos[i].x);
      r.push_back(p.pos[i].y);
      r.push_back(p.pos[i].z);
      r.push_back(p.pos[i].w);
    end
    return r;
  endfunction

  function automatic record_t tri_record(fsn_tri_t t);
    record_t r;
    r = {32'(t.kind), 32'(t.front_facing), 32'(t.clipped), 32'(t.slot), 32'(t.draw_id)};
    for (int i = 0; i < 3; i++) r.push_back(t.handle[i]);
    for (int i = 0; i < 3; i++) begin
      r.push_back(32'(t.vertex[i].x) & 32'h00ff_ffff);
      r.push_back(32'(t.vertex[i].y) & 32'h00ff_ffff);
      r.push_back(t.vertex[i].z);
      r.push_back(t.vertex[i].inv_w);
      r.push_back(t.vertex[i].bary[0]);
      r.push_back(t.vertex[i].bary[1]);
    end
    return r;
  endfunction

  function automatic string show(record_t r);
    string s;
    s = "";
    foreach (r[i]) s = {s, $sformatf(" %h", r[i])};
    return s;
  endfunction

  function automatic void check(string what, ref record_t queue[$], input record_t got,
                                input int index);
    record_t want;
    bit same;
    if (queue.size() == 0) begin
      $error("%s %0d unexpected:%s", what, index, show(got));
      mismatches++;
      return;
    end
    want = queue.pop_front();
    for (int i = 0; i < 26 && i < want.size(); i++) begin
      if (what == "triangle" && i >= 8 && (i - 8) % 6 < 2) begin
        want[i] &= 32'h00ff_ffff;
      end
    end
    same = (want.size() == got.size());
    foreach (want[i]) begin
      if (same && want[i] != got[i]) same = 1'b0;
    end
    if (!same) begin
      $error("%s %0d mismatch\n  got :%s\n  want:%s", what, index, show(got), show(want));
      mismatches++;
    end
  endfunction

  always @(posedge clk) begin
    if (rst_n) begin
      if (prim_valid && prim_ready) begin
        check("prim", expected_prims, prim_record(prim), prims_seen);
        prims_seen++;
      end
      if (triangle_valid && triangle_ready) begin
        check("triangle", expected_tris, tri_record(triangle), tris_seen);
        tris_seen++;
      end
      counts[0] += pa_events.tri_assembled + clip_events.tri_assembled;
      counts[1] += pa_events.tri_culled_nonfinite + clip_events.tri_culled_nonfinite;
      counts[2] += pa_events.tri_culled_frustum + clip_events.tri_culled_frustum;
      counts[3] += pa_events.tri_culled_degenerate + clip_events.tri_culled_degenerate;
      counts[4] += pa_events.tri_culled_facing + clip_events.tri_culled_facing;
      counts[5] += pa_events.tri_needs_clip + clip_events.tri_needs_clip;
      if (pa_err_valid) begin
        if (pa_err.code != ERR_VERTEX_COUNT || !pa_err.abort) begin
          $error("unexpected error from assembly: %s", pa_err.code.name());
          mismatches++;
        end
        $display("assembly logged %s, info %h, at cycle %0d", pa_err.code.name(), pa_err.info,
                 cycle);
        if (pa_err.info[32]) limit_entries++;
        counts[6]++;
      end
      if (clip_err_valid) begin
        $error("unexpected error from projection: %s", clip_err.code.name());
        mismatches++;
      end
    end
  end

  // rate measurement
  longint first_vertex_cycle;
  longint last_vertex_cycle;
  longint list_vertices;
  longint first_prim_cycle;
  longint last_prim_cycle;
  longint strip_prims;

  always @(posedge clk) begin
    if (rst_n && rate_test) begin
      if (vertex_valid && vertex_ready && vertex.seq == draws[0].seq) begin
        if (list_vertices == 0) first_vertex_cycle = cycle;
        last_vertex_cycle = cycle;
        list_vertices++;
      end
      if (prim_valid && prim_ready && prim.kind == ITEM_TRIANGLE
          && prim.draw_id == draws[1].draw_id) begin
        if (strip_prims == 0) first_prim_cycle = cycle;
        last_prim_cycle = cycle;
        strip_prims++;
      end
    end
  end

  // draws after the first, from the first triangle into projection to the last one out
  localparam int unsigned RateDraws = 6;
  longint draw_first_in [RateDraws];
  longint draw_last_out [RateDraws];
  longint draw_triangles[RateDraws];
  longint draw_crossing [RateDraws];

  always @(posedge clk) begin
    if (rst_n && rate_test) begin
      for (int k = 1; k < RateDraws && k < draws.size(); k++) begin
        if (prim_valid && prim_ready && prim.kind == ITEM_TRIANGLE
            && prim.draw_id == draws[k].draw_id) begin
          if (draw_triangles[k] == 0) draw_first_in[k] = cycle;
          draw_triangles[k]++;
          if (prim.needs_clip) draw_crossing[k]++;
        end
        if (triangle_valid && triangle_ready && triangle.kind == ITEM_TRIANGLE
            && triangle.draw_id == draws[k].draw_id) begin
          draw_last_out[k] = cycle;
        end
      end
    end
  end

  // clipping path: job start to first sub-triangle by polygon size, and the gap between
  // sub-triangles
  longint job_start_cycle;
  longint last_push_cycle;
  longint polygons;
  longint sub_triangles;
  longint widest_gap;
  longint size_polygons[10];
  longint size_latency[10];
  bit first_push;

  // clocks of each step of a polygon up to its first sub-triangle, by plane while it clips, and by
  // fan step once it is snapped
  longint poly_step_cycles[string];
  longint fan_step_cycles[string];
  longint step_cycles[string];
  longint step_polygons;
  longint first_push_cycle;
  longint run_first_push[$];
  longint run_done[$];
  longint run_next_start[$];
  bit run_open;

  always @(posedge clk) begin
    if (rst_n && rate_test) begin
      if (u_clip.u_poly.state_q == u_clip.u_poly.STATE_IDLE && u_clip.job_valid) begin
        if (run_open) run_next_start.push_back(cycle);
        run_open = 1'b0;
        job_start_cycle = cycle;
        first_push = 1'b1;
        poly_step_cycles.delete();
        fan_step_cycles.delete();
      end else if (first_push) begin
        string step;
        step = u_clip.u_poly.state_q.name();
        if (u_clip.u_poly.state_q inside {u_clip.u_poly.STATE_DISTANCE, u_clip.u_poly.STATE_DECIDE,
                                          u_clip.u_poly.STATE_WALK, u_clip.u_poly.STATE_CUT}) begin
          step = $sformatf("%s plane %0d", step, u_clip.u_poly.plane_q);
        end
        poly_step_cycles[step] += 1;
        if (u_clip.u_poly.state_q == u_clip.u_poly.STATE_TRIANGLES) begin
          fan_step_cycles[u_clip.u_poly.u_fan.state_q.name()] += 1;
        end
      end
      if (u_clip.u_poly.u_fan.push_valid_o && u_clip.u_poly.u_fan.push_ready_i
          && u_clip.u_poly.u_fan.state_q == u_clip.u_poly.u_fan.FAN_EMIT) begin
        if (first_push) begin
          polygons++;
          size_polygons[u_clip.u_poly.u_fan.count_q] += 1;
          size_latency[u_clip.u_poly.u_fan.count_q] += cycle - job_start_cycle;
          if (u_clip.u_poly.u_fan.count_q == 4) begin
            first_push_cycle = cycle;
            step_polygons++;
            foreach (poly_step_cycles[step]) step_cycles[step] += poly_step_cycles[step];
            foreach (fan_step_cycles[step]) step_cycles[{"  ", step}] += fan_step_cycles[step];
          end
        end else if (cycle - last_push_cycle > widest_gap) begin
          widest_gap = cycle - last_push_cycle;
        end
        first_push = 1'b0;
        last_push_cycle = cycle;
        sub_triangles++;
      end
      if (u_clip.job_done && u_clip.u_poly.state_q == u_clip.u_poly.STATE_TRIANGLES
          && u_clip.u_poly.u_fan.count_q == 4) begin
        run_first_push.push_back(first_push_cycle);
        run_done.push_back(cycle);
        run_open = 1'b1;
      end
    end
  end

  task automatic wait_idle();
    int quiet;
    quiet = 0;
    while (quiet < 8) begin
      @(posedge clk);
      if (pa_status.idle && clip_status.idle && !prim_valid && !triangle_valid
          && draw_index >= draws.size() && vertex_index >= vertices.size()) begin
        quiet++;
      end else begin
        quiet = 0;
      end
    end
  endtask

  task automatic compare_counts();
    string names[Events+Errors] = '{
        "tri_assembled",
        "tri_culled_nonfinite",
        "tri_culled_frustum",
        "tri_culled_degenerate",
        "tri_culled_facing",
        "tri_needs_clip",
        "ERR_VERTEX_COUNT"
    };
    for (int i = 0; i < Events + Errors; i++) begin
      if (counts[i] != expected_counts[i]) begin
        $error("%s counted %0d, expected %0d", names[i], counts[i], expected_counts[i]);
        mismatches++;
      end
    end
    if (expected_prims.size() != 0 || expected_tris.size() != 0) begin
      $error("%0d prims and %0d triangles never arrived", expected_prims.size(),
             expected_tris.size());
      mismatches++;
    end
  endtask

  // a late vertex of the aborted batch goes in front of the next one
  task automatic next_batch(string prefix, bit late = 1'b0, logic [DRAW_SEQ_W-1:0] late_seq = '0);
    fsn_vertex_t extra;
    hold = 1'b1;
    repeat (2) @(negedge clk);
    load_batch(prefix);
    if (late) begin
      extra = vertices[0];
      extra.seq = late_seq;
      extra.last = 1'b0;
      vertices.push_front(extra);
    end
    draw_index   = 0;
    vertex_index = 0;
    foreach (counts[i]) counts[i] = 0;
    hold = 1'b0;
  endtask

  initial begin
    int abort_after;
    longint abort_cycle;
    logic [DRAW_SEQ_W-1:0] cut_seq;
    logic [DRAW_SEQ_W-1:0] next_seq;
    void'($value$plusargs("name=%s", name));
    void'($value$plusargs("ready_pct=%d", ready_pct));
    void'($value$plusargs("gap_pct=%d", gap_pct));
    abort_test = $test$plusargs("abort");
    late_test = $test$plusargs("late_vertex");
    abort_last = $test$plusargs("abort_last");
    abort_tail = $test$plusargs("abort_tail");
    abort_skid = $test$plusargs("abort_skid");
    reset_test = $test$plusargs("reset");
    rate_test = $test$plusargs("rate");
    limit_test = $test$plusargs("limit_pause");
    abort_at_limit = $test$plusargs("abort_at_limit");
    void'($value$plusargs("vertex_limit=%d", vertex_limit));
    ctrl = '0;
    triangle_ready = 1'b0;
    load_state();
    if (abort_skid) begin
      load_batch("b2_");
      next_seq = draws[0].seq;
    end
    load_batch((abort_test || reset_test || limit_test || abort_skid) ? "b1_" : "");
    draw_index   = 0;
    vertex_index = 0;
    repeat (4) @(posedge clk);
    rst_n = 1'b1;

    if (abort_skid) begin
      // Vertices numbered one behind the second batch's first draw, so that a kept one ends that
      // draw as a left-over vertex. With no draw open, 0, 1 or 2 of them wait in the skid, and
      // the source goes on presenting more while the abort lasts 1, 2 or 3 cycles. Every one of
      // them must be dropped, also the one presented in the last abort cycle and taken after it.
      fsn_vertex_t held_vertex;
      wait_idle();
      held_vertex = vertices[vertices.size()-1];
      held_vertex.seq = next_seq - 1'b1;
      held_vertex.last = 1'b0;
      gap_pct = 0;
      for (int abort_cycles = 1; abort_cycles <= 3; abort_cycles++) begin
        for (int skid_fill = 0; skid_fill <= 2; skid_fill++) begin
          @(negedge clk);
          repeat (skid_fill) vertices.push_back(held_vertex);
          abort_cycle = cycle;
          while (vertex_index != vertices.size() || (skid_fill == 2 && vertex_ready)) begin
            @(negedge clk);
            if (cycle - abort_cycle > 64) begin
              $fatal(1, "the skid did not take %0d vertices within 64 cycles", skid_fill);
            end
          end
          repeat (8) vertices.push_back(held_vertex);
          ctrl.abort = 1'b1;
          repeat (abort_cycles) @(posedge clk);
          pause = 1'b1;
          @(negedge clk);
          ctrl.abort  = 1'b0;
          abort_cycle = cycle;
          while (vertex_valid) begin
            @(negedge clk);
            if (cycle - abort_cycle > 64) begin
              $fatal(1, "the vertex presented in the abort was not taken within 64 cycles");
            end
          end
          vertices = vertices[0:vertex_index-1];
          pause = 1'b0;
          repeat (4) @(negedge clk);
          $display("abort of %0d cycles with %0d vertices in the skid, %0d vertices presented",
                   abort_cycles, skid_fill, vertices.size());
          if (u_pa.head_valid) begin
            $error("a vertex is left in the skid after an abort of %0d cycles with %0d held",
                   abort_cycles, skid_fill);
            mismatches++;
          end
        end
      end
      next_batch("b2_");
      tris_seen  = 0;
      prims_seen = 0;
      wait_idle();
    end else if (limit_test) begin
      // the vertex source pauses in the batch's last draw until the wait limit ends it, the front
      // end aborts on the error, and the draw's next vertex comes after the abort
      wait (draw_index >= draws.size() && u_pa.state_q == u_pa.DRAW_ACTIVE &&
            vertex_index + 4 < vertices.size());
      @(negedge clk);
      pause = 1'b1;
      cut_seq = u_pa.draw_q.seq;
      abort_cycle = cycle;
      if (abort_at_limit) begin
        // the abort rises in the cycle in which the limit is reached, and wins
        while (!u_pa.wait_expired) begin
          @(negedge clk);
          if (cycle - abort_cycle > 4 * vertex_limit + 64) begin
            $fatal(1, "the wait limit was not reached within %0d cycles", cycle - abort_cycle);
          end
        end
        ctrl.abort = 1'b1;
        $display("abort raised at cycle %0d as the wait limit is reached in draw %0d", cycle,
                 cut_seq);
      end else begin
        while (u_pa.state_q == u_pa.DRAW_ACTIVE) begin
          @(posedge clk);
          if (cycle - abort_cycle > 4 * vertex_limit + 64) begin
            $fatal(1, "the wait limit did not end the draw within %0d cycles", cycle - abort_cycle);
          end
        end
        $display("wait limit ended draw %0d after %0d cycles", cut_seq, cycle - abort_cycle);
        repeat (4) @(negedge clk);
        ctrl.abort = 1'b1;
      end
      wait (pa_status.idle && clip_status.idle);
      repeat (8) @(negedge clk);
      if (limit_entries != (abort_at_limit ? 0 : 1)) begin
        $error("%0d log entries of the wait limit, expected %0d", limit_entries,
               abort_at_limit ? 0 : 1);
        mismatches++;
      end
      ctrl.abort = 1'b0;
      pause = 1'b0;
      next_batch("b2_", 1'b1, cut_seq);
      tris_seen  = 0;
      prims_seen = 0;
      wait_idle();
    end else if (abort_test) begin
      // abort in the middle of a draw, drain the rest of the batch, then run the second batch
      // with abort_last the draw is the batch's last one, so no header is dropped by the abort
      abort_after = vertices.size() / 2;
      if (abort_last) begin
        wait (draw_index >= draws.size() && u_pa.state_q == u_pa.DRAW_ACTIVE &&
              vertex_index + 4 < vertices.size());
      end else begin
        wait (vertex_index >= abort_after && u_pa.state_q == u_pa.DRAW_ACTIVE);
      end
      @(negedge clk);
      ctrl.abort = 1'b1;
      abort_cycle = cycle;
      cut_seq = u_pa.draw_q.seq;
      $display("abort raised at cycle %0d in a draw after %0d vertices, %0d triangles out", cycle,
               vertex_index, tris_seen);
      wait (pa_status.idle && clip_status.idle);
      $display("idle %0d cycles after the abort", cycle - abort_cycle);
      wait_idle();
      if (abort_tail) begin
        // A vertex of a draw after the batch's last header, which the front end never sent, is
        // taken in the last cycle of the abort. It is ahead of the discard mark, so only the
        // abort that it was taken under drops it.
        fsn_vertex_t tail;
        int tail_gap;
        tail = vertices[vertices.size()-1];
        tail.seq = draws[draws.size()-1].seq + 1'b1;
        tail.last = 1'b0;
        tail_gap = gap_pct;
        gap_pct = 0;
        @(negedge clk);
        vertices.push_back(tail);
        wait (vertex_index == vertices.size());
        $display("vertex of seq %0d taken in the last cycle of the abort", tail.seq);
        gap_pct = tail_gap;
      end else begin
        @(negedge clk);
      end
      ctrl.abort = 1'b0;
      next_batch("b2_", late_test, cut_seq);
      tris_seen  = 0;
      prims_seen = 0;
      wait_idle();
    end else if (reset_test) begin
      // reset in the middle of a draw with traffic on every port, then run the second batch
      abort_after = vertices.size() / 2;
      wait (vertex_index >= abort_after && u_pa.state_q == u_pa.DRAW_ACTIVE);
      hold = 1'b1;
      @(negedge clk);
      rst_n = 1'b0;
      $display("reset at cycle %0d after %0d vertices, %0d triangles out", cycle, vertex_index,
               tris_seen);
      repeat (3) @(negedge clk);
      load_batch("b2_");
      draw_index = 0;
      vertex_index = 0;
      tris_seen = 0;
      prims_seen = 0;
      rst_n = 1'b1;
      hold = 1'b0;
      foreach (counts[i]) counts[i] = 0;
      wait_idle();
    end else begin
      wait_idle();
    end
    compare_counts();

    if (rate_test) begin
      real vertex_rate;
      real triangle_rate;
      vertex_rate   = real'(list_vertices) / real'(last_vertex_cycle - first_vertex_cycle + 1);
      triangle_rate = real'(strip_prims) / real'(last_prim_cycle - first_prim_cycle + 1);
      $display("rate assembly %0d vertices in %0d cycles: %0.3f vertices per clock", list_vertices,
               last_vertex_cycle - first_vertex_cycle + 1, vertex_rate);
      $display("rate projection %0d triangles in %0d cycles: %0.3f triangles per clock",
               strip_prims, last_prim_cycle - first_prim_cycle + 1, triangle_rate);
      if (vertex_rate < 0.99) begin
        $error("assembly below one vertex per clock");
        mismatches++;
      end
      if (triangle_rate < 0.5) begin
        $error("projection below one triangle per two clocks");
        mismatches++;
      end
      $display("rate clipping %0d polygons, %0d sub-triangles, widest gap %0d clocks", polygons,
               sub_triangles, widest_gap);
      if (polygons == 0 || widest_gap > 2) begin
        $error("clipped sub-triangles below one per two clocks");
        mismatches++;
      end
      foreach (size_polygons[n]) begin
        if (size_polygons[n] != 0) begin
          $display("rate clipping %0d polygons of %0d vertices: %0.1f clocks to the first",
                   size_polygons[n], n, real'(size_latency[n]) / real'(size_polygons[n]));
        end
      end
      foreach (step_cycles[step]) begin
        $display("rate clipping step of polygons of 4 vertices, %s: %0.1f clocks", step,
                 real'(step_cycles[step]) / real'(step_polygons));
      end
      begin
        longint tail;
        longint gap;
        longint count;
        tail  = 0;
        gap   = 0;
        count = 0;
        foreach (run_next_start[n]) begin
          if (run_first_push[n] >= draw_first_in[3] && run_next_start[n] <= draw_last_out[3]) begin
            tail += run_done[n] - run_first_push[n];
            gap += run_next_start[n] - run_done[n];
            count++;
          end
        end
        if (count == 0) begin
          $error("no polygon of the near-plane list was followed to the next job");
          mismatches++;
        end else begin
          $display("rate clipping near-plane list, %0d polygons: %0.1f clocks from the first",
                   count, real'(tail) / real'(count),
                   " sub-triangle to the end, %0.1f from the end to the next job",
                   real'(gap) / real'(count));
        end
      end
      if (size_polygons[4] == 0 || size_polygons[9] == 0) begin
        $error("no polygon of 4 or of 9 vertices was measured");
        mismatches++;
      end

      // near-plane list and strips with a share of clipped triangles
      for (int k = 3; k < RateDraws; k++) begin
        if (draw_triangles[k] == 0 || draw_crossing[k] == 0 || draw_last_out[k] == 0) begin
          $error("rate draw %0d was not measured", k);
          mismatches++;
        end
      end
      if (mismatches == 0) begin
        $display("rate near plane %0d triangles crossing it alone in %0d cycles: %0.1f clocks each",
                 draw_triangles[3], draw_last_out[3] - draw_first_in[3] + 1,
                 real'(draw_last_out[3] - draw_first_in[3] + 1) / real'(draw_triangles[3]));
        foreach (draw_triangles[k]) begin
          if (k == 1 || k >= 4) begin
            $display("rate strip %0d of %0d triangles crossing the near plane (%0.1f%%):",
                     draw_crossing[k], draw_triangles[k],
                     100.0 * real'(draw_crossing[k]) / real'(draw_triangles[k]),
                     " %0d cycles, %0.3f triangles per clock",
                     draw_last_out[k] - draw_first_in[k] + 1,
                     real'(draw_triangles[k]) / real'(draw_last_out[k] - draw_first_in[k] + 1));
          end
        end
      end
    end

    $display("%0d prims and %0d triangles checked in %0d cycles", prims_seen, tris_seen, cycle);
    if (mismatches != 0) begin
      $fatal(1, "%0d mismatches", mismatches);
    end
    $display("PASS %s", name);
    $finish;
  end

endmodule
