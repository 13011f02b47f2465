typedef struct {
  longint unsigned address;
  int beats;
  longint unsigned cycle;
} tb_write_burst_t;

// write-out bandwidth and binner rate, measured at the AXI and vertex ports
class fsn_tb_bandwidth;

  // handshakes of the AXI write channels and the vertex port
  static tb_write_burst_t bursts[$];
  static longint unsigned beat_cycles[$];
  static logic [15:0] beat_strobes[$];
  static longint unsigned response_cycles[$];
  static longint unsigned first_vertex, last_vertex;
  static int vertices;
  // the last write response before the first read of the pool, once that read is seen
  static longint unsigned last_response_before_render;
  static bit render_seen;
  static bit measuring;
  // write bursts outstanding per AXI ID, and the binning cycles spent at each count
  static int writes_out[int];
  static longint unsigned cycles_at[int][int];
  static longint unsigned binning_cycles;

  static task watch(fsn_tb_env e, fsn_tb_scene s);
    longint unsigned pool_low = s.pool_base;
    longint unsigned pool_high = pool_low + 4096 * longint'(s.pool_chunks);
    bursts.delete();
    beat_cycles.delete();
    beat_strobes.delete();
    response_cycles.delete();
    vertices = 0;
    render_seen = 0;
    writes_out.delete();
    cycles_at.delete();
    binning_cycles = 0;
    while (measuring) begin
      @(posedge e.vif.clk);
      if (e.vif.rst_n !== 1'b1) continue;
      if (e.vif.axi_req.aw_valid === 1'b1 && e.vif.axi_rsp.aw_ready === 1'b1) begin
        int id = e.vif.axi_req.aw.id;
        bursts.push_back('{e.vif.axi_req.aw.addr, int'(e.vif.axi_req.aw.len) + 1, e.vif.cycle});
        writes_out[id] = writes_out.exists(id) ? writes_out[id] + 1 : 1;
      end
      if (e.vif.axi_req.w_valid === 1'b1 && e.vif.axi_rsp.w_ready === 1'b1) begin
        beat_cycles.push_back(e.vif.cycle);
        beat_strobes.push_back(e.vif.axi_req.w.strb);
      end
      if (e.vif.axi_rsp.b_valid === 1'b1 && e.vif.axi_req.b_ready === 1'b1) begin
        response_cycles.push_back(e.vif.cycle);
        writes_out[e.vif.axi_rsp.b.id]--;
      end
      if (vertices > 0 && !render_seen) begin
        binning_cycles++;
        foreach (writes_out[id])
        cycles_at[id][writes_out[id]] = cycles_at[id].exists(writes_out[id]) ?
            cycles_at[id][writes_out[id]] + 1 : 1;
      end
      if (e.vif.vertex_valid === 1'b1 && e.vif.vertex_ready === 1'b1) begin
        if (vertices == 0) first_vertex = e.vif.cycle;
        last_vertex = e.vif.cycle;
        vertices++;
      end
      if (!render_seen && e.vif.axi_req.ar_valid === 1'b1 && e.vif.axi_rsp.ar_ready === 1'b1 &&
          longint'(e.vif.axi_req.ar.addr) >= pool_low && longint'(e.vif.axi_req.ar.addr) < pool_high)
      begin
        render_seen = 1;
        last_response_before_render = response_cycles.size() > 0 ? response_cycles[$] : 0;
      end
    end
  endtask

  // The data beats of the write channel follow the order of the write addresses.
  static function bit beats_of_bursts(fsn_tb_env e, ref longint unsigned first[$],
                                      ref longint unsigned last[$]);
    int next = 0;
    foreach (bursts[i]) begin
      if (next + bursts[i].beats > beat_cycles.size()) begin
        e.fail($sformatf(
               "write burst %0d at %h has %0d beats, only %0d of them seen",
               i,
               bursts[i].address,
               bursts[i].beats,
               beat_cycles.size() - next
               ));
        return 0;
      end
      first.push_back(beat_cycles[next]);
      last.push_back(beat_cycles[next+bursts[i].beats-1]);
      next += bursts[i].beats;
    end
    if (next != beat_cycles.size()) begin
      e.fail($sformatf("%0d write beats seen, the write bursts hold %0d", beat_cycles.size(), next
             ));
      return 0;
    end
    return 1;
  endfunction

  // write-out bandwidth

  // One opaque pair covers every render target of the build, each per-sample
  // RGBA16F at 32 bytes a pixel, so the shading of a tile is far shorter than its
  // write-out. Memory answers after 100 to 400 cycles and never stalls a channel.
  static task wout_rate(fsn_tb_env e);
    fsn_tb_scene s = new();
    int tiles_x = s.lanes == 4 ? 3 : 6, tiles_y = s.lanes == 4 ? 2 : 4;
    int width, height, tiles, partials, primitive_entries;
    int bpp = bytes_per_pixel(FMT_RGBA16F);
    fsn_pass_t desc;
    longint unsigned burst_first[$], burst_last[$];
    longint unsigned tile_first[], tile_last[], tile_beats[];
    longint unsigned pass_first = '1, pass_last = 0, pass_beats = 0, all_beats = 0;
    real target = 14.4, pass_rate, lowest = 1.0e9, sum = 0.0;
    int lowest_tile = -1, other_bursts = 0;
    ref_vertex_t list[$];

    void'($value$plusargs("TILES_X=%d", tiles_x));
    void'($value$plusargs("TILES_Y=%d", tiles_y));
    width = tiles_x * s.tile;
    height = tiles_y * s.tile;
    tiles = tiles_x * tiles_y;
    fsn_ref_stream::refuse_rgba16f = 0;
    s.begin_pass(width, height, 4'((1 << s.targets) - 1), FMT_RGBA16F, 1, 0);
    desc = s.desc;
    list.push_back(s.pixel_vertex(0, 0, 0.5, width, height));
    list.push_back(s.pixel_vertex(width, 0, 0.5, width, height));
    list.push_back(s.pixel_vertex(0, height, 0.5, width, height));
    list.push_back(s.pixel_vertex(width, height, 0.5, width, height));
    void'(s.draw(TOPO_STRIP, list));
    s.end_pass();

    e.knobs.cmd_gap = 0;
    e.knobs.vertex_gap = 0;
    e.knobs.disp_stall = 0;
    e.knobs.ret_gap = 0;
    e.knobs.axi_stall = 0;
    if (e.watchdog_cycles < 2000000) e.watchdog_cycles = 2000000;
    fsn_tb_tests::begin_stream(e, s);
    measuring = 1;
    fork
      watch(e, s);
    join_none
    fsn_tb_tests::finish_stream(e, partials, primitive_entries);
    measuring = 0;
    if (partials != 0) e.fail($sformatf("%0d partial renders, none expected", partials));
    if (!beats_of_bursts(e, burst_first, burst_last)) return;

    // each burst to its tile by its address
    tile_first = new[tiles];
    tile_last  = new[tiles];
    tile_beats = new[tiles];
    foreach (tile_first[t]) tile_first[t] = '1;
    foreach (bursts[i]) begin
      int target_index = -1;
      for (int t = 0; t < s.targets; t++) begin
        longint unsigned low = desc.target[t].base;
        longint unsigned high = low + longint'(desc.target[t].pitch) * height;
        if (bursts[i].address >= low && bursts[i].address < high) target_index = t;
      end
      if (target_index < 0) begin
        other_bursts++;
        continue;
      end
      begin
        longint unsigned offset = bursts[i].address - desc.target[target_index].base;
        int y = offset / desc.target[target_index].pitch;
        int x = (offset % desc.target[target_index].pitch) / (4 * bpp);
        int tile = (y / s.tile) * tiles_x + x / s.tile;
        if (tile_first[tile] > burst_first[i]) tile_first[tile] = burst_first[i];
        if (tile_last[tile] < burst_last[i]) tile_last[tile] = burst_last[i];
        tile_beats[tile] += bursts[i].beats;
        pass_beats += bursts[i].beats;
        if (pass_first > burst_first[i]) pass_first = burst_first[i];
        if (pass_last < burst_last[i]) pass_last = burst_last[i];
      end
    end
    foreach (beat_cycles[i])
      if (beat_cycles[i] >= pass_first && beat_cycles[i] <= pass_last) all_beats++;

    foreach (tile_first[t]) begin
      real rate;
      longint unsigned want = longint'(s.targets) * s.tile * s.tile * 4 * bpp / 16;
      if (tile_beats[t] != want) begin
        e.fail($sformatf("tile %0d: %0d target beats written, %0d expected", t, tile_beats[t], want
               ));
        continue;
      end
      rate = 16.0 * real'(tile_beats[t]) / real'(tile_last[t] - tile_first[t] + 1);
      $display("wout rate: tile %0d, %0d bytes in %0d cycles, %.2f bytes a clock", t,
               16 * tile_beats[t], tile_last[t] - tile_first[t] + 1, rate);
      sum += rate;
      if (rate < lowest) begin
        lowest = rate;
        lowest_tile = t;
      end
    end
    if (pass_last <= pass_first) begin
      e.fail("no target write was seen, so the write-out window is unknown");
      return;
    end
    pass_rate = 16.0 * real'(all_beats) / real'(pass_last - pass_first + 1);
    $display(
        "wout rate: %0d tiles of %0d targets, per-sample RGBA16F, %0d bytes of targets and %0d bursts elsewhere",
        tiles, s.targets, 16 * pass_beats, other_bursts);
    $display("wout rate: %.2f bytes a clock over the pass (%0d beats in %0d cycles), target %.1f",
             pass_rate, all_beats, pass_last - pass_first + 1, target);
    $display("wout rate: %.2f bytes a clock on average over a tile, lowest %.2f (tile %0d)",
             sum / tiles, lowest, lowest_tile);
    if (pass_rate < target)
      e.fail($sformatf(
             "write bandwidth %.2f bytes a clock over the pass is below the target of %.1f",
             pass_rate,
             target
             ));
    if (lowest < target)
      e.fail($sformatf(
             "write bandwidth %.2f bytes a clock over tile %0d is below the target of %.1f",
             lowest,
             lowest_tile,
             target
             ));
  endtask

  // binner rate

  static function string kind_name(tb_pool_kind_e kind);
    case (kind)
      POOL_VERTEX: return "vertex records";
      POOL_INDEX: return "index records";
      POOL_BLOCK_HEADER: return "block headers";
      POOL_STATE: return "state records";
      POOL_SEGMENT: return "segments";
      POOL_LINK: return "links";
      POOL_TILE_HEADER: return "tile headers";
      POOL_UNSTROBED: return "unstrobed beats";
      default: return "elsewhere";
    endcase
  endfunction

  // Bytes of write data by what they hold, from the layout of the decoded lists.
  // A beat without strobes counts whole as unstrobed, and the other bytes of a
  // beat count as the record their address falls in, strobed or not. Only index
  // beats, headers and segments can be gaps without strobes, never a block
  // header, a vertex record or a state record.
  static function void count_bytes(fsn_tb_env e, longint unsigned last_cycle,
                                   ref longint unsigned bytes[]);
    fsn_tb_pbuf pbuf = fsn_tb_tests::pbuf;
    ref_pass pass = e.model.passes[0];
    longint unsigned header_low = pass.desc.header_base;
    longint unsigned header_high = header_low + 16 * longint'(fsn_tb_pbuf::tile_count(
        pass, TB_CFG.tile_size
    ));
    int next = 0;
    bytes = new[int'(POOL_OTHER) + 1];
    foreach (bytes[kind]) bytes[kind] = 0;
    foreach (bursts[i]) begin
      for (int beat = 0; beat < bursts[i].beats; beat++, next++) begin
        longint unsigned address = bursts[i].address + 16 * beat;
        if (bursts[i].cycle > last_cycle || next >= beat_strobes.size()) continue;
        if (beat_strobes[next] == '0) begin
          tb_pool_kind_e kind = pbuf.granule_kind.exists(
              address >> 3
          ) ? pbuf.granule_kind[address>>3] : POOL_OTHER;
          bytes[POOL_UNSTROBED] += 16;
          if (kind inside {POOL_VERTEX, POOL_BLOCK_HEADER, POOL_STATE})
            e.fail($sformatf("write beat at %h of %s has no strobe", address, kind_name(kind)));
          continue;
        end
        for (longint unsigned a = address; a < address + 16; a++) begin
          tb_pool_kind_e kind = POOL_OTHER;
          if (a >= header_low && a < header_high) kind = POOL_TILE_HEADER;
          else if (pbuf.granule_kind.exists(a >> 3)) kind = pbuf.granule_kind[a>>3];
          bytes[kind]++;
        end
      end
    end
  endfunction

  // A strip along one tile row, one new vertex a triangle and four vertex columns
  // a tile, so that each tile visit brings eight triangles that touch that tile
  // alone. The strip is two pixels high, so it touches the same tiles as a strip a
  // tile high and keeps the render short.
  static function int strip_row(fsn_tb_scene s, int row, real z, int tiles_x, int extent);
    ref_vertex_t list[$];
    real step = s.tile / 4.0;
    real top = row * s.tile + s.tile / 2, bottom = top + 2.0;
    for (int c = 0; c <= 4 * tiles_x; c++) begin
      list.push_back(s.pixel_vertex(c * step, top, z, extent, extent));
      list.push_back(s.pixel_vertex(c * step, bottom, z, extent, extent));
    end
    s.add(depth_packet(1, 1, row % 2 == 0 ? CMP_LESS : CMP_LEQUAL, 1, 0));
    void'(s.draw(TOPO_STRIP, list));
    return list.size() - 2;
  endfunction

  // The unit test bin_strip's workload: bands of two tile rows drawn twice, then
  // whole layers over every row. The viewport is a power of two wide and high, so
  // that every vertex lands exactly on the subpixel grid.
  static task bin_rate(fsn_tb_env e);
    fsn_tb_scene s = new();
    int tiles_x = s.lanes == 4 ? 60 : 120, tiles_y = 8;
    int bands = s.lanes == 4 ? 4 : 3, layers = s.lanes == 4 ? 2 : 1;
    int extent = 2048;
    int width, height, triangles = 0, partials, primitive_entries;
    int beats = 0, write_bursts = 0;
    real target = 0.5, pass_rate, port_rate;
    longint unsigned window;
    longint unsigned kind_bytes[], kind_total = 0;

    void'($value$plusargs("TILES_X=%d", tiles_x));
    void'($value$plusargs("TILES_Y=%d", tiles_y));
    width  = tiles_x * s.tile;
    height = tiles_y * s.tile;
    s.begin_pass(width, height);
    s.add(viewport_packet(0, 0, extent, extent, 32'h0, 32'h3F80_0000));
    for (int band = 0; band < bands; band++)
      for (int layer = 0; layer < 2; layer++)
        for (int row = 2 * band; row < 2 * band + 2 && row < tiles_y; row++)
          triangles += strip_row(s, row, 0.8 - 0.1 * layer, tiles_x, extent);
    for (int layer = 0; layer < layers; layer++)
      for (int row = 0; row < tiles_y; row++)
        triangles += strip_row(s, row, 0.5 - 0.1 * layer, tiles_x, extent);
    s.end_pass();

    e.knobs.cmd_gap = 0;
    e.knobs.vertex_gap = 0;
    e.knobs.disp_stall = 0;
    e.knobs.ret_gap = 0;
    e.knobs.axi_stall = 0;
    if (e.watchdog_cycles < 4000000) e.watchdog_cycles = 4000000;
    fsn_tb_tests::begin_decoded_stream(e, s);
    fsn_tb_tests::pbuf.map_layout = 1;
    measuring = 1;
    fork
      watch(e, s);
    join_none
    fsn_tb_tests::finish_decoded_stream(e, partials, primitive_entries);
    measuring = 0;
    if (partials != 0) e.fail($sformatf("%0d partial renders, none expected", partials));

    // every triangle on exactly one tile, and every tile visited
    if (e.model.passes.size() > 0) begin
      int entries = 0;
      foreach (e.model.passes[0].tile_triangles[n])
      entries += e.model.passes[0].tile_triangles[n].size();
      if (entries != triangles || e.model.passes[0].tile_triangles.size() != tiles_x * tiles_y)
        e.fail($sformatf(
               "the model lists %0d entries on %0d tiles for %0d triangles on %0d tiles",
               entries,
               e.model.passes[0].tile_triangles.size(),
               triangles,
               tiles_x * tiles_y
               ));
    end else e.fail("the model has no pass");

    if (!render_seen || vertices == 0 || last_response_before_render <= first_vertex) begin
      e.fail("no vertex, or no write response before the first read of the pool");
      return;
    end

    foreach (bursts[i]) begin
      if (bursts[i].cycle > last_response_before_render) continue;
      write_bursts++;
      beats += bursts[i].beats;
    end
    window = last_response_before_render - first_vertex + 1;
    pass_rate = real'(triangles) / real'(window);
    port_rate = real'(triangles) / real'(last_vertex - first_vertex + 1);
    $display(
        "bin rate: %0d one-tile triangles on %0d x %0d tiles, 8 a tile visit, %0d vertices accepted",
        triangles, tiles_x, tiles_y, vertices);
    $display(
        "bin rate: %.3f triangles a clock over the binning pass (%0d cycles from the first vertex to the last write response before the render), target %.1f",
        pass_rate, window, target);
    $display("bin rate: %.3f triangles a clock from the first vertex to the last (%0d cycles)",
             port_rate, last_vertex - first_vertex + 1);
    $display(
        "bin rate: %0d write bursts and %0d bytes of write data, %.1f bytes and %.3f bursts a triangle",
        write_bursts, 16 * beats, 16.0 * beats / triangles, real'(write_bursts) / triangles);
    count_bytes(e, last_response_before_render, kind_bytes);
    foreach (kind_bytes[kind]) kind_total += kind_bytes[kind];
    $display("bin rate: bytes a triangle by kind");
    foreach (kind_bytes[kind])
      $display(
          "bin rate:   %-18s %8.2f",
          kind_name(
              tb_pool_kind_e'(kind)
          ),
          real'(kind_bytes[kind]) / triangles
      );
    $display("bin rate:   %-18s %8.2f", "all", real'(kind_total) / triangles);
    if (kind_total != 16 * longint'(beats))
      e.fail($sformatf("%0d bytes counted by kind, %0d bytes of write data", kind_total, 16 * beats
             ));
    foreach (cycles_at[id]) begin
      int  most = 0;
      real mean = 0.0;
      foreach (cycles_at[id][count]) begin
        most = count;
        mean += real'(count) * real'(cycles_at[id][count]);
      end
      $display(
          "bin rate: AXI ID %0d, %.1f writes outstanding on average while binning, at most %0d, reached in %.1f%% of the cycles",
          id, mean / real'(binning_cycles), most,
          100.0 * real'(cycles_at[id][most]) / real'(binning_cycles));
    end
    if (pass_rate < target)
      e.fail($sformatf(
             "binning rate %.3f triangles a clock is below the target of %.1f", pass_rate, target));
  endtask

  static function bit runs(string test);
    return test == "wout_rate" || test == "bin_rate";
  endfunction

  static task run(string test, fsn_tb_env e);
    if (test == "wout_rate") wout_rate(e);
    else bin_rate(e);
  endtask

endclass
