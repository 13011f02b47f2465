typedef struct {
  longint unsigned address;
  int beats;
  longint unsigned offered;
  longint unsigned accepted;
} tb_offered_burst_t;

typedef struct {
  longint unsigned cycle;
  logic [127:0] data;
  logic [15:0] strobes;
} tb_write_beat_t;

// scenes of the render phase
class fsn_tb_render;

  // write channels and abort_o, watched while a frame runs
  static bit watching;
  static tb_offered_burst_t write_bursts[$];
  static tb_write_beat_t write_beats[$];
  static longint unsigned abort_rise;
  static bit abort_seen;

  static task watch_writes(fsn_tb_env e);
    bit offer_open = 0;
    longint unsigned offer_start = 0;
    write_bursts.delete();
    write_beats.delete();
    abort_seen = 0;
    while (watching) begin
      @(posedge e.vif.clk);
      if (e.vif.rst_n !== 1'b1) continue;
      if (e.vif.abort === 1'b1 && !abort_seen) begin
        abort_seen = 1;
        abort_rise = e.vif.cycle;
      end
      if (e.vif.axi_req.aw_valid === 1'b1 && !offer_open) begin
        offer_open  = 1;
        offer_start = e.vif.cycle;
      end
      if (e.vif.axi_req.aw_valid === 1'b1 && e.vif.axi_rsp.aw_ready === 1'b1) begin
        write_bursts.push_back('{e.vif.axi_req.aw.addr, int'(e.vif.axi_req.aw.len) + 1, offer_start,
                               e.vif.cycle});
        offer_open = 0;
      end
      if (e.vif.axi_req.w_valid === 1'b1 && e.vif.axi_rsp.w_ready === 1'b1)
        write_beats.push_back('{e.vif.cycle, e.vif.axi_req.w.data, e.vif.axi_req.w.strb});
    end
  endtask

  // a model fed the scene's words and vertices offline, so no pass of it is aborted
  static function fsn_ref_model offline_model(fsn_tb_env e, fsn_tb_scene s);
    fsn_ref_model model = new();
    model.memory = e.dram.memory;
    model.pool_chunks = s.pool_chunks;
    model.pool_base = s.pool_base;
    foreach (s.packets[i])
    foreach (s.packets[i].data[k]) model.push_word(s.packets[i].data[k], s.packets[i].last[k], 0);
    foreach (s.vertices[i]) model.push_vertex(s.vertices[i].v, 0);
    model.finish();
    return model;
  endfunction

  // the image of a one-pass scene as if the pass had not been aborted
  static function void full_image(fsn_tb_env e, fsn_tb_scene s, ref logic [7:0] bytes[longint]);
    fsn_ref_model model = offline_model(e, s);
    if (model.passes.size() != 1 || model.passes[0].aborted) begin
      e.fail("the offline model did not draw the pass");
      return;
    end
    for (int t = 0; t < MAX_RTS; t++)
    if (s.desc.target_enable[t]) model.target_bytes(model.passes[0], t, bytes);
  endfunction

  // target and tile of a byte address, or -1
  static function int target_of(fsn_pass_t desc, longint unsigned address, output int tile);
    tile = -1;
    for (int t = 0; t < MAX_RTS; t++) begin
      fsn_target_desc_t d = desc.target[t];
      longint unsigned low = d.base, high = low + longint'(d.pitch) * desc.height;
      int bpp = bytes_per_pixel(d.format) * (d.per_sample ? 4 : 1);
      int tiles_x = (int'(desc.width) + TILE - 1) / TILE;
      if (!desc.target_enable[t] || address < low || address >= high) continue;
      tile = int'((address - low) / d.pitch) / TILE * tiles_x +
          int'((address - low) % d.pitch) / bpp / TILE;
      return t;
    end
    return -1;
  endfunction

  // stale slots of list segments

  // A first pass leaves its lists and blocks in a pool that held random words
  // and pointers into the pool before. The second pass, on more than 1,024
  // tiles, sends tiles that share a tail-cache entry and a line in turn, so each
  // return of a tile misses, starts a new segment and links the old one with
  // its count below 7. The slots past the count hold what the pool held before.
  static task stale_slots(fsn_tb_env e);
    fsn_tb_scene s = new();
    int width = 128 * s.tile, height = 9 * s.tile;
    int tiles_x = 128;
    int pairs[3][2] = '{'{0, 1024}, '{1, 1025}, '{3, 1027}};
    int partials, primitive_entries, junk_words = 0;
    longint unsigned pool_low;
    ref_vertex_t list[$];

    s.pool_chunks = 16;
    pool_low = s.pool_base & ~longint'(40'hFFF);
    process::self().srandom(71);
    for (longint unsigned a = pool_low; a < pool_low + 4096 * s.pool_chunks; a += 8) begin
      logic [63:0] word;
      if ($urandom_range(0, 1) == 0) word = {$urandom, $urandom};
      else word = {$urandom, 32'($urandom_range(0, 256 * s.pool_chunks - 1))};
      for (int b = 0; b < 8; b++) s.memory[a+b] = word[8*b+:8];
      junk_words++;
    end

    s.begin_pass(8 * s.tile, 4 * s.tile);
    for (int d = 0; d < 4; d++) begin
      for (int i = 0; i < 24; i++)
      fsn_tb_tests::tile_triangle(s, list, $urandom_range(0, 7), $urandom_range(0, 3), 8 * s.tile,
                                  4 * s.tile);
      void'(s.draw(TOPO_LIST, list));
      list.delete();
    end
    s.end_pass();

    s.begin_pass(width, height);
    for (int d = 0; d < 6; d++) begin
      for (int round = 0; round < 2; round++)
      foreach (pairs[p])
      foreach (pairs[p][k])
      fsn_tb_tests::tile_triangle(s, list, pairs[p][k] % tiles_x, pairs[p][k] / tiles_x, width,
                                  height);
      void'(s.draw(TOPO_LIST, list));
      list.delete();
    end
    s.end_pass();

    fsn_tb_tests::begin_decoded_stream(e, s);
    fsn_tb_tests::finish_decoded_stream(e, partials, primitive_entries);
    $display(
        "stale slots: %0d words of junk in a pool of %0d chunks, %0d x %0d tiles, %0d partial renders",
        junk_words, s.pool_chunks, tiles_x, 9, partials);
    if (partials != 0) e.fail($sformatf("%0d partial renders, none expected", partials));
    foreach (e.model.passes[p])
      if (e.model.passes[p].aborted) e.fail($sformatf("pass %0d was aborted", p));

    // The decoder skips an aborted pass, so its lists are held against a model
    // that saw no abort, to tell the binner's lists from their reading.
    if (e.model.passes.size() == 2 && e.model.passes[1].aborted) begin
      fsn_ref_model live = e.model;
      e.model = offline_model(e, s);
      $display("stale slots: the lists of the aborted pass against a model without the abort");
      fsn_tb_tests::pbuf.compare();
      e.model = live;
    end
  endtask

  // soft abort in the final render

  static function void abort_pass(fsn_tb_scene s);
    fsn_color_format_e formats[3] = '{FMT_RGBA8, FMT_RGB565, FMT_RGB10A2};
    int width = $urandom_range(40, 72), height = $urandom_range(40, 64);
    int targets = $urandom_range(1, s.targets);
    int draws = $urandom_range(4, 8);
    ref_vertex_t list[$];
    s.begin_pass(width, height, 4'((1 << targets) - 1), formats[$urandom_range(0, 2)],
                 $urandom_range(0, 1));
    list.push_back(s.pixel_vertex(0, 0, 0.95, width, height));
    list.push_back(s.pixel_vertex(width, 0, 0.95, width, height));
    list.push_back(s.pixel_vertex(0, height, 0.95, width, height));
    list.push_back(s.pixel_vertex(width, height, 0.95, width, height));
    void'(s.draw(TOPO_STRIP, list));
    for (int d = 1; d < draws; d++)
    fsn_tb_tests::random_draw(s, d % 2 == 0 ? TOPO_LIST : TOPO_STRIP, $urandom_range(6, 12));
    s.end_pass();
  endfunction

  // The pass runs with SOFT_ABORT written some cycles after its first target
  // write, and every target byte on the write channel is held against the
  // image of the pass. A tile counts as started once a burst of it has been
  // offered on AW, and only started tiles may be written after abort_o rises.
  static task abort_frame(fsn_tb_env e, fsn_tb_scene s, int index);
    logic [7:0] image[longint];
    bit done = 0, written = 0, started[int];
    int delay = $urandom_range(0, 1500);
    int next_beat = 0, wrong = 0, late = 0, after_abort = 0, target_bursts = 0;
    longint unsigned first_write = 0, abort_written = 0;
    fsn_pass_t desc = s.desc;

    full_image(e, s, image);
    e.targets_defined_after_abort = 0;
    e.tolerate_reclaimed_tags = 1;
    e.expect_error_bound = 1;
    watching = 1;
    fork
      watch_writes(e);
    join_none
    fork
      begin
        e.run_streams();
        e.wait_idle();
        done = 1;
      end
      begin
        while (!done && !written) begin
          int tile;
          @(posedge e.vif.clk);
          if (e.vif.axi_req.aw_valid === 1'b1 && e.vif.axi_rsp.aw_ready === 1'b1 && target_of(
                  desc, e.vif.axi_req.aw.addr, tile
              ) >= 0) begin
            written = 1;
            first_write = e.vif.cycle;
          end
        end
        repeat (delay) if (!done) @(posedge e.vif.clk);
        if (!done) begin
          e.apb.write(REG_CONTROL, 32'h3);
          abort_written = e.apb.setup_cycle;
        end
      end
    join
    watching = 0;
    @(posedge e.vif.clk);

    $display(
        "abort pass %0d: %0d x %0d, targets %b, %s%s, first target write at %0d, SOFT_ABORT at %0d (%0d cycles later), abort_o rose at %0d",
        index, desc.width, desc.height, desc.target_enable, desc.target[0].format.name(),
        desc.target[0].per_sample ? " per sample" : "", first_write, abort_written, delay,
        abort_seen ? abort_rise : 0);
    if (!written) e.fail($sformatf("abort pass %0d: no target write was seen", index));
    if (abort_written == 0 || !abort_seen || abort_rise < first_write)
      e.fail($sformatf(
             "abort pass %0d: the pass ended before SOFT_ABORT %0d cycles after the first target write, so the abort missed the final render",
             index,
             delay
             ));

    // each burst with its beats, which follow the order of AW
    foreach (write_bursts[i]) begin
      int tile, t;
      bit late_burst;
      if (next_beat + write_bursts[i].beats > write_beats.size()) begin
        e.fail($sformatf("abort pass %0d: burst at %h lacks beats", index, write_bursts[i].address
               ));
        break;
      end
      t = target_of(desc, write_bursts[i].address, tile);
      if (t < 0) begin
        next_beat += write_bursts[i].beats;
        continue;
      end
      target_bursts++;
      if (!abort_seen || write_bursts[i].offered < abort_rise) started[tile] = 1;
      late_burst = abort_seen && write_beats[next_beat+write_bursts[i].beats-1].cycle >= abort_rise;
      if (late_burst) after_abort++;
      if (late_burst && !started.exists(tile)) begin
        late++;
        if (late <= 5)
          e.fail($sformatf(
                 "abort pass %0d: target %0d tile %0d, not started when abort_o rose at %0d, written by the burst at %h offered at %0d",
                 index,
                 t,
                 tile,
                 abort_rise,
                 write_bursts[i].address,
                 write_bursts[i].offered
                 ));
      end
      for (int beat = 0; beat < write_bursts[i].beats; beat++, next_beat++) begin
        tb_write_beat_t w = write_beats[next_beat];
        for (int b = 0; b < 16; b++) begin
          longint a = longint'(write_bursts[i].address) + 16 * beat + b;
          if (!w.strobes[b]) continue;
          if (!image.exists(a) || image[a] !== w.data[8*b+:8]) begin
            wrong++;
            if (wrong <= 5)
              e.fail($sformatf(
                     "abort pass %0d: byte %h of target %0d tile %0d sent at cycle %0d (%s abort_o rose) is %h, the image has %s",
                     index,
                     a,
                     t,
                     tile,
                     w.cycle,
                     abort_seen && w.cycle >= abort_rise ? "after" : "before",
                     w.data[8*b+:8],
                     image.exists(
                         a
                     ) ? $sformatf(
                         "%h", image[a]
                     ) : "no byte there"
                     ));
          end
        end
      end
    end
    $display(
        "abort pass %0d: %0d target bursts, %0d of them ending after abort_o rose, %0d tiles started before it",
        index, target_bursts, after_abort, started.size());
    if (wrong > 0)
      e.fail($sformatf("abort pass %0d: %0d target bytes differ from the image", index, wrong));
    if (late > 0)
      e.fail($sformatf(
             "abort pass %0d: %0d bursts wrote tiles that had not started when abort_o rose",
             index,
             late
             ));

    // the model has no quads of the aborted pass for the update log
    e.check_updates_enabled = 0;
    e.finish_checks();
    e.check_updates_enabled = 1;
    if (e.model.passes.size() != 1 || !e.model.passes[0].aborted)
      e.fail($sformatf("abort pass %0d was not aborted", index));

    // returns of the reclaimed tags can fill the log, so its overflow flag is cleared
    e.apb.write(REG_LOG_HEAD, 32'h0002_0000);
  endtask

  // Three passes each aborted early in its final render, then a pass that must
  // render, with no reset between them.
  static task final_abort(fsn_tb_env e);
    fsn_tb_scene previous;
    for (int index = 0; index <= 3; index++) begin
      fsn_tb_scene s = new();
      if (previous != null) begin
        s.next_address = previous.next_address + 40'h10_0000;
        s.next_seq = previous.next_seq;
        s.next_draw_id = previous.next_draw_id;
        s.next_handle = previous.next_handle;
      end
      abort_pass(s);
      if (previous == null) begin
        fsn_tb_tests::begin_stream(e, s);
      end else begin
        fsn_tb_color::next_frame(e, s);
        foreach (s.memory[a]) e.dram.memory[a] = s.memory[a];
        e.model.memory = e.dram.memory;
      end
      if (index < 3) begin
        abort_frame(e, s, index);
      end else begin
        e.run_streams();
        e.wait_idle();
        e.finish_checks();
        if (e.model.passes.size() != 1 || !e.model.passes[0].ended || e.model.passes[0].aborted)
          e.fail("the pass after the aborted ones did not render");
      end
      previous = s;
    end
  endtask

  // setup rate

  // A front layer at depth 0.1 on a band of each tile, then strips of 30
  // one-quad triangles at 0.9 behind it, 20 strips a tile, each strip inside one
  // quad of the band, so the early test kills every quad of them.
  static function void rate_scene(fsn_tb_scene s, int strips);
    int width = 2 * s.tile, height = 2 * s.tile;
    int row_quads = s.tile / 2, band = 2 * ((strips + row_quads - 1) / row_quads);
    ref_vertex_t list[$];
    s.begin_pass(width, height);
    for (int ty = 0; ty < 2; ty++) begin
      for (int tx = 0; tx < 2; tx++) begin
        int x0 = tx * s.tile, y0 = ty * s.tile;
        list.push_back(s.pixel_vertex(x0, y0, 0.1, width, height));
        list.push_back(s.pixel_vertex(x0 + s.tile, y0, 0.1, width, height));
        list.push_back(s.pixel_vertex(x0, y0 + band, 0.1, width, height));
        list.push_back(s.pixel_vertex(x0 + s.tile, y0, 0.1, width, height));
        list.push_back(s.pixel_vertex(x0 + s.tile, y0 + band, 0.1, width, height));
        list.push_back(s.pixel_vertex(x0, y0 + band, 0.1, width, height));
      end
    end
    void'(s.draw(TOPO_LIST, list));
    list.delete();

    for (int ty = 0; ty < 2; ty++) begin
      for (int tx = 0; tx < 2; tx++) begin
        for (int k = 0; k < strips; k++) begin
          real left = tx * s.tile + 2 * (k % row_quads) + 0.125;
          real top = ty * s.tile + 2 * (k / row_quads) + 0.125;
          if (list.size() > 0) list.push_back(s.restart_marker());
          for (int v = 0; v < 32; v++) begin
            real x = left + ((v / 2) % 2 == 0 ? 0.0 : 1.75);
            real y = top + (v % 2 == 0 ? 0.0 : 1.75);
            list.push_back(s.pixel_vertex(x, y, 0.9, width, height));
          end
        end
      end
    end
    void'(s.draw(TOPO_STRIP, list, 1));
    s.end_pass();
  endfunction

  static bit polling;
  static longint unsigned first_change, last_change;

  // quads_rasterized read back to back; a read returns the count of three
  // clocks before its setup phase
  static task poll_rasterized(fsn_tb_env e);
    logic [31:0] value, start = 'x;
    first_change = 0;
    last_change  = 0;
    while (polling) begin
      e.apb.read(12'h10C, value);
      if (start === 'x) start = value;
      else if (value != start) begin
        if (first_change == 0) first_change = e.apb.setup_cycle - 3;
        last_change = e.apb.setup_cycle - 3;
        start = value;
      end
    end
  endtask

  static task setup_rate_stream(fsn_tb_env e, int latency_min, int latency_max, output real rate);
    fsn_tb_scene s = new();
    int partials, primitive_entries, rasterized, killed, triangles = 0;
    longint unsigned window;
    rate_scene(s, 20);
    e.knobs.read_latency_min = latency_min;
    e.knobs.read_latency_max = latency_max;
    e.knobs.write_latency_min = latency_min;
    e.knobs.write_latency_max = latency_max;
    e.knobs.cmd_gap = 0;
    e.knobs.vertex_gap = 0;
    e.knobs.disp_stall = 0;
    e.knobs.ret_gap = 0;
    e.knobs.axi_stall = 0;
    fsn_tb_tests::begin_stream(e, s);
    polling = 1;
    fork
      poll_rasterized(e);
    join_none
    e.run_streams();
    e.wait_idle();
    polling = 0;
    repeat (20) @(posedge e.vif.clk);
    fsn_tb_tests::read_counter(e, 12'h10C, rasterized);
    fsn_tb_tests::read_counter(e, 12'h108, killed);
    fsn_tb_tests::expect_partials(e, partials, primitive_entries);
    e.finish_checks();
    rate = 0.0;
    if (e.model.passes.size() == 0) begin
      e.fail("the model has no pass");
      return;
    end
    foreach (e.model.passes[0].tile_triangles[n])
      triangles += e.model.passes[0].tile_triangles[n].size();
    if (last_change <= first_change) begin
      e.fail("quads_rasterized changed less than twice, so the window is unknown");
      return;
    end
    window = last_change - first_change;
    rate   = real'(triangles) / real'(window);
    $display(
        "setup rate: memory latency %0d to %0d, %0d triangles through setup, %0d quads rasterized, %0d killed early",
        latency_min, latency_max, triangles, rasterized, killed);
    $display(
        "setup rate: %.3f triangles a clock over %0d cycles from the first to the last change of quads_rasterized, target 0.5",
        rate, window);
    foreach (fsn_tb_updates::stalls[cause])
      $display("setup rate: stall %0d cycles, %s", fsn_tb_updates::stalls[cause], cause);
    if (partials != 0) e.fail($sformatf("%0d partial renders, none expected", partials));
    if (rasterized != e.model.quads.size())
      e.fail($sformatf("%0d quads rasterized, the model has %0d", rasterized, e.model.quads.size()
             ));
    if (rate < 0.5)
      e.fail($sformatf(
             "setup rate %.3f triangles a clock at memory latency %0d to %0d is below the target of 0.5",
             rate,
             latency_min,
             latency_max
             ));
  endtask

  static task setup_rate(fsn_tb_env e);
    real slow, fast;
    setup_rate_stream(e, 100, 400, slow);
    setup_rate_stream(e, 10, 30, fast);
    e.knobs.read_latency_min  = 100;
    e.knobs.read_latency_max  = 400;
    e.knobs.write_latency_min = 100;
    e.knobs.write_latency_max = 400;
  endtask

  static function bit runs(string test);
    return test == "stale_slots" || test == "final_abort" || test == "setup_rate";
  endfunction

  static task run(string test, fsn_tb_env e);
    case (test)
      "stale_slots": begin
        if (e.watchdog_cycles < 1000000) e.watchdog_cycles = 1000000;
        stale_slots(e);
      end
      "final_abort": final_abort(e);
      default: setup_rate(e);
    endcase
  endtask

endclass
