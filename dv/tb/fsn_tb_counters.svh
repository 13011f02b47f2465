// running totals of one kind of event, by cycle
class fsn_tb_timeline;
  localparam longint signed Unbounded = 64'd1 << 40;
  longint unsigned cycles[$];
  longint unsigned totals[$];

  function void add(longint unsigned cycle, longint unsigned count);
    longint unsigned total = totals.size() == 0 ? 0 : totals[$];
    if (count == 0) return;
    if (cycles.size() > 0 && cycles[$] == cycle) begin
      totals[$] = total + count;
      return;
    end
    cycles.push_back(cycle);
    totals.push_back(total + count);
  endfunction

  function void set(longint unsigned cycle, longint unsigned total);
    if (cycles.size() > 0 && cycles[$] == cycle) totals[$] = total;
    else begin
      cycles.push_back(cycle);
      totals.push_back(total);
    end
  endfunction

  // every event up to and including the cycle
  function longint unsigned at(longint unsigned cycle);
    int low = 0, high = cycles.size();
    while (low < high) begin
      int middle = (low + high) / 2;
      if (cycles[middle] <= cycle) low = middle + 1;
      else high = middle;
    end
    return low == 0 ? 0 : totals[low-1];
  endfunction

  // Lags at which a read of the value at the setup cycle equals the events,
  // as an interval that may be open at either end.
  function void lags(longint unsigned value, longint unsigned setup, output longint signed low,
                     output longint signed high, output bit fits);
    int first = -1, last = -1;
    longint signed earliest, latest;
    foreach (totals[i]) begin
      if ((totals[i] & 64'hFFFF_FFFF_FFFF) != value) continue;
      if (first < 0) first = i;
      last = i;
    end
    fits = 1;
    if (first < 0 && value != 0) begin
      fits = 0;
      return;
    end
    if (value == 0) earliest = -Unbounded;
    else earliest = longint'(cycles[first]);
    if (value == 0 && first < 0) latest = cycles.size() == 0 ? Unbounded : longint'(cycles[0]) - 1;
    else latest = last + 1 < cycles.size() ? longint'(cycles[last+1]) - 1 : Unbounded;
    low  = latest == Unbounded ? -Unbounded : longint'(setup) - latest;
    high = earliest == -Unbounded ? Unbounded : longint'(setup) - earliest;
  endfunction

endclass

// vertex handshakes, and write bursts at the AXI port with the cycles of their address and
// last data
typedef struct {
  longint unsigned address_cycle;
  longint unsigned data_cycle;
  logic [39:0] address;
  int id;
} tb_burst_time_t;

class fsn_tb_port_times;
  virtual fsn_tb_if vif;
  tb_burst_time_t writes[$];
  longint unsigned vertices[$];
  bit watching;
  local int data_next;
  local longint unsigned early_last[$];

  function new(virtual fsn_tb_if vif);
    this.vif = vif;
  endfunction

  // W beats follow the AW order
  local function void write_last(longint unsigned cycle);
    if (data_next < writes.size()) writes[data_next++].data_cycle = cycle;
    else early_last.push_back(cycle);
  endfunction

  task run();
    writes.delete();
    vertices.delete();
    data_next = 0;
    early_last.delete();
    while (watching) begin
      @(posedge vif.clk);
      if (vif.rst_n !== 1'b1) continue;
      if (vif.vertex_valid === 1'b1 && vif.vertex_ready === 1'b1) vertices.push_back(vif.cycle);
      if (vif.axi_req.aw_valid === 1'b1 && vif.axi_rsp.aw_ready === 1'b1) begin
        tb_burst_time_t b = '{default: 0};
        b.address_cycle = vif.cycle;
        b.address = vif.axi_req.aw.addr;
        b.id = vif.axi_req.aw.id;
        writes.push_back(b);
        if (early_last.size() > 0) writes[data_next++].data_cycle = early_last.pop_front();
      end
      if (vif.axi_req.w_valid === 1'b1 && vif.axi_rsp.w_ready === 1'b1 && vif.axi_req.w.last === 1'b1)
        write_last(vif.cycle);
    end
  endtask
endclass

// every counter of the register map read at random through each frame of a scene
class fsn_tb_counters;

  typedef enum int {
    SOURCE_NONE,
    SOURCE_PORT,
    SOURCE_PROBE
  } source_e;

  typedef struct {
    logic [11:0] address;
    string name;
    int lag;
    bit wide;
    source_e source;
  } counter_t;

  typedef struct {
    int counter;
    longint unsigned setup;
    longint unsigned value;
  } read_t;

  localparam int MaxLag = 12;

  // Lags as the register specification gives them. A port counter is checked
  // against handshakes at the block's ports, a probe counter against the
  // handshakes between units or the drops of quad ordering that the testbench
  // probes see, and the rest only against each other and the model.
  static
  counter_t
  counters[$] = '{
      '{12'h100, "quads_retired", 4, 0, SOURCE_PROBE},
      '{12'h104, "quads_dispatched", 4, 0, SOURCE_PORT},
      '{12'h108, "quads_early_killed", 4, 0, SOURCE_PROBE},
      '{12'h10C, "quads_rasterized", 4, 0, SOURCE_PROBE},
      '{12'h110, "tile_skipped", 1, 0, SOURCE_PROBE},
      '{12'h114, "tile_written", 3, 0, SOURCE_PROBE},
      '{12'h118, "tile_rendered", 4, 0, SOURCE_PROBE},
      '{12'h11C, "bin_entry", 2, 0, SOURCE_NONE},
      '{12'h120, "tri_binned", 2, 0, SOURCE_NONE},
      '{12'h124, "tri_culled_degenerate", 2, 0, SOURCE_NONE},
      '{12'h128, "tri_culled_facing", 2, 0, SOURCE_NONE},
      '{12'h12C, "tri_culled_frustum", 2, 0, SOURCE_NONE},
      '{12'h130, "tri_culled_nonfinite", 2, 0, SOURCE_NONE},
      '{12'h134, "tri_needs_clip", 2, 0, SOURCE_NONE},
      '{12'h138, "tri_assembled", 6, 0, SOURCE_PORT},
      '{12'h13C, "partial_render", 2, 0, SOURCE_NONE},
      '{12'h140, "hiz_reject", 3, 0, SOURCE_NONE},
      '{12'h200, "READ_BYTES", 4, 1, SOURCE_PORT},
      '{12'h208, "WRITE_BYTES", 4, 1, SOURCE_PORT},
      '{12'h210, "ACCESS_TIME", 6, 1, SOURCE_PORT},
      '{12'h218, "READ_BURSTS", 2, 0, SOURCE_PORT},
      '{12'h21C, "WRITE_BURSTS", 2, 0, SOURCE_PORT}
  };

  static read_t reads[$];
  static bit reading;
  static bit reader_done;
  static int stalled_reads;

  static function int index_of(string name);
    foreach (counters[i]) if (counters[i].name == name) return i;
    return -1;
  endfunction

  // one whole value, the upper word from the copy that the _LO read took
  static task read_one(fsn_tb_env e, int index, output longint unsigned value,
                       output longint unsigned setup);
    logic [31:0] low, high = 0;
    e.apb.read(counters[index].address, low);
    setup = e.apb.setup_cycle;
    if (counters[index].wide) e.apb.read(counters[index].address + 4, high);
    value = {high[15:0], low};
  endtask

  // cycle of the latest event that the testbench has seen so far for a counter
  static function longint unsigned latest(fsn_tb_env e, string name);
    case (name)
      "quads_dispatched":
      return fsn_tb_holds::handshake_cycle.size() ? fsn_tb_holds::handshake_cycle[$] : 0;
      "quads_retired": return fsn_tb_updates::retires.size() ? fsn_tb_updates::retires[$].cycle : 0;
      "tile_rendered": begin
        longint unsigned cycle = fsn_tb_updates::tiles.size() ? fsn_tb_updates::tiles[$].cycle : 0;
        if (fsn_tb_updates::setup_tile_ends.size() && fsn_tb_updates::setup_tile_ends[$] > cycle)
          cycle = fsn_tb_updates::setup_tile_ends[$];
        for (int i = fsn_tb_updates::raster_beats.size() - 1; i >= 0; i--)
        if (fsn_tb_updates::raster_beats[i].kind == RITEM_TILE_END) begin
          if (fsn_tb_updates::raster_beats[i].cycle > cycle)
            cycle = fsn_tb_updates::raster_beats[i].cycle;
          break;
        end
        return cycle;
      end
      "quads_rasterized": begin
        for (int i = fsn_tb_updates::raster_beats.size() - 1; i >= 0; i--)
        if (fsn_tb_updates::raster_beats[i].quads > 0) return fsn_tb_updates::raster_beats[i].cycle;
        return 0;
      end
      "quads_early_killed":
      return fsn_tb_updates::early_kills.size() ? fsn_tb_updates::early_kills[$] : 0;
      "READ_BYTES", "WRITE_BYTES", "ACCESS_TIME", "READ_BURSTS", "WRITE_BURSTS":
      return e.axi_monitor.history.size() ? e.axi_monitor.history[$].cycle : 0;
      default: return 0;
    endcase
  endfunction

  // Half of the reads go to a counter whose events were seen in the last two
  // clocks, so that many reads fall where the lag decides the value.
  static int targeted[int];

  static function int pick(fsn_tb_env e);
    int choice = -1;
    if ($urandom_range(0, 1) == 0) return $urandom_range(0, counters.size() - 1);
    foreach (counters[i]) begin
      longint unsigned cycle = latest(e, counters[i].name);
      if (cycle == 0 || cycle + 2 < e.vif.cycle) continue;
      if (!targeted.exists(i)) targeted[i] = 0;
      if (choice < 0 || targeted[i] < targeted[choice]) choice = i;
    end
    if (choice < 0) return $urandom_range(0, counters.size() - 1);
    targeted[choice]++;
    return choice;
  endfunction

  // Counters of rare events are read back to back for a while after the
  // events that may count in them, so that some reads fall where the lag
  // decides the value.
  static longint unsigned hot_until[int];
  static int seen_tiles, seen_setup_ends, seen_beats, seen_tile_times, seen_kills, seen_drops;
  static int seen_vertices;
  static fsn_tb_port_times ports;

  static function void heat(string name, longint unsigned last_cycle);
    int index = index_of(name);
    if (!hot_until.exists(index) || hot_until[index] < last_cycle) hot_until[index] = last_cycle;
  endfunction

  static function void update_heat(fsn_tb_env e);
    longint unsigned now = e.vif.cycle;
    for (; seen_tiles < fsn_tb_updates::tiles.size(); seen_tiles++) heat("tile_rendered", now + 16);
    for (; seen_setup_ends < fsn_tb_updates::setup_tile_ends.size(); seen_setup_ends++)
    heat("tile_rendered", now + 16);
    for (; seen_beats < fsn_tb_updates::raster_beats.size(); seen_beats++)
    if (fsn_tb_updates::raster_beats[seen_beats].kind == RITEM_TILE_END)
      heat("tile_rendered", now + 16);
    for (; seen_kills < fsn_tb_updates::depth_events.size(); seen_kills++) begin
      tb_zs_event_t z = fsn_tb_updates::depth_events[seen_kills];
      if (z.response && z.op != ZS_RETIRE && z.mask == '0) heat("quads_early_killed", now + 12);
    end
    for (; seen_drops < fsn_tb_updates::early_kills.size(); seen_drops++)
    heat("quads_early_killed", now + 12);
    for (; seen_vertices < ports.vertices.size(); seen_vertices++)
    if (seen_vertices < completes.size())
      case (completes[seen_vertices])
        TRIANGLE_NONE: ;
        TRIANGLE_FACING: heat("tri_culled_facing", now + 12);
        TRIANGLE_DEGENERATE: heat("tri_culled_degenerate", now + 12);
        TRIANGLE_FRUSTUM: heat("tri_culled_frustum", now + 12);
        TRIANGLE_NONFINITE: heat("tri_culled_nonfinite", now + 12);
        TRIANGLE_CLIPPED: heat("tri_needs_clip", now + 12);
        default: heat("tri_assembled", now + 12);
      endcase
    // the buffer release ends write-out's use of a tile
    while (seen_tile_times < fsn_tb_updates::tile_times.size() &&
           fsn_tb_updates::tile_times[seen_tile_times].free != 0) begin
      heat("tile_written", now + 16);
      heat("tile_skipped", now + 16);
      seen_tile_times++;
    end
  endfunction

  static task read_random(fsn_tb_env e);
    reader_done = 0;
    hot_until.delete();
    seen_tiles = 0;
    seen_setup_ends = 0;
    seen_beats = 0;
    seen_tile_times = 0;
    seen_kills = 0;
    seen_drops = 0;
    seen_vertices = 0;
    while (reading) begin
      read_t r;
      int hot[$];
      update_heat(e);
      foreach (hot_until[i]) if (hot_until[i] >= e.vif.cycle) hot.push_back(i);
      if (hot.size() > 0 && $urandom_range(0, 3) != 0) begin
        r.counter = hot[$urandom_range(0, hot.size()-1)];
      end else begin
        int wait_cycles = $urandom_range(3, 40);
        int hot_before = hot.size();
        for (int c = 0; c < wait_cycles && reading; c++) begin
          @(posedge e.vif.clk);
          update_heat(e);
          hot.delete();
          foreach (hot_until[i]) if (hot_until[i] >= e.vif.cycle) hot.push_back(i);
          if (hot.size() > hot_before) break;
        end
        if (!reading) break;
        if (hot.size() > hot_before) r.counter = hot[$urandom_range(0, hot.size()-1)];
        else r.counter = pick(e);
      end
      if (e.shader.hold_dispatch && e.vif.disp_valid != '0) stalled_reads++;
      read_one(e, r.counter, r.value, r.setup);
      reads.push_back(r);
    end
    reader_done = 1;
  endtask

  typedef struct {real x, y, dx, dy, z;} triangle_t;

  // fate of the triangle that each vertex completes, or TRIANGLE_NONE
  typedef enum int {
    TRIANGLE_NONE,
    TRIANGLE_DRAWN,
    TRIANGLE_FACING,
    TRIANGLE_DEGENERATE,
    TRIANGLE_FRUSTUM,
    TRIANGLE_NONFINITE,
    TRIANGLE_CLIPPED
  } triangle_fate_e;

  static triangle_fate_e completes[$];

  static function void add_triangle(fsn_tb_scene s, ref ref_vertex_t list[$], input triangle_t g,
                                    triangle_fate_e fate);
    ref_vertex_t corner[3];
    corner[0] = s.pixel_vertex(g.x, g.y, g.z, 32, 32);
    corner[1] = s.pixel_vertex(g.x + g.dx, g.y, g.z, 32, 32);
    corner[2] = s.pixel_vertex(g.x, g.y + g.dy, g.z, 32, 32);
    case (fate)
      TRIANGLE_DEGENERATE: corner[1] = s.pixel_vertex(g.x, g.y, g.z, 32, 32);
      TRIANGLE_FRUSTUM:
      foreach (corner[i]) corner[i] = s.pixel_vertex(g.x + 40.0 + 2 * i, g.y + i, g.z, 32, 32);
      TRIANGLE_NONFINITE: corner[2].x = 32'h7FC0_0000;
      TRIANGLE_CLIPPED: corner[2] = s.pixel_vertex(g.x, g.y + g.dy, 1.5, 32, 32);
      default: ;
    endcase
    foreach (corner[i]) list.push_back(corner[i]);
    completes.push_back(TRIANGLE_NONE);
    completes.push_back(TRIANGLE_NONE);
    completes.push_back(fate);
  endfunction

  // Full-target layers between groups of small triangles. The pool of three
  // chunks forces partial renders, a third of the small draws shade depth or
  // discard, and the layers leave quads behind them to the early test and
  // hierarchical Z. Every sixth draw is followed by triangles that primitive
  // assembly culls and one that the far plane clips.
  static function void pass_draws(fsn_tb_scene s, triangle_t triangles[$][$]);
    real layer_depth[3] = '{0.6, 0.9, 0.05};
    int draws = triangles.size();
    completes.delete();
    foreach (triangles[d]) begin
      ref_vertex_t list[$];
      if (d % (draws / 3) == 0 && d / (draws / 3) < 3) begin
        real z = layer_depth[d/(draws/3)];
        list.push_back(s.make_vertex(-1.0, -1.0, z, 1.0));
        list.push_back(s.make_vertex(1.0, -1.0, z, 1.0));
        list.push_back(s.make_vertex(-1.0, 1.0, z, 1.0));
        list.push_back(s.make_vertex(1.0, 1.0, z, 1.0));
        void'(s.draw(TOPO_STRIP, list));
        completes.push_back(TRIANGLE_NONE);
        completes.push_back(TRIANGLE_NONE);
        completes.push_back(TRIANGLE_DRAWN);
        completes.push_back(TRIANGLE_DRAWN);
        list.delete();
      end
      foreach (triangles[d][i]) add_triangle(s, list, triangles[d][i], TRIANGLE_DRAWN);
      void'(s.draw(TOPO_LIST, list, 0, d % 3 == 0, d % 3 == 1));
      if (d % 6 != 5) continue;
      list.delete();
      s.add(raster_packet(CULL_BOTH, 1, 0));
      for (int i = 0; i < 2; i++) add_triangle(s, list, triangles[d][i], TRIANGLE_FACING);
      void'(s.draw(TOPO_LIST, list));
      s.add(raster_packet(CULL_NONE, 1, 0));
      list.delete();
      add_triangle(s, list, triangles[d][2], TRIANGLE_DEGENERATE);
      add_triangle(s, list, triangles[d][3], TRIANGLE_FRUSTUM);
      add_triangle(s, list, triangles[d][4], TRIANGLE_NONFINITE);
      add_triangle(s, list, triangles[d][5], TRIANGLE_CLIPPED);
      void'(s.draw(TOPO_LIST, list));
    end
  endfunction

  static triangle_t triangles[$][$];

  static function void random_triangles(int draws);
    triangles.delete();
    for (int d = 0; d < draws; d++) begin
      triangle_t group[$];
      for (int i = 0; i < 8; i++) begin
        triangle_t g;
        g.dx = 2.0 + $urandom_range(0, 32) / 8.0;
        g.dy = 2.0 + $urandom_range(0, 32) / 8.0;
        g.x  = $urandom_range(0, 25) + $urandom_range(0, 7) / 8.0;
        g.y  = $urandom_range(0, 25) + $urandom_range(0, 7) / 8.0;
        g.z  = $urandom_range(1, 999) / 1000.0;
        group.push_back(g);
      end
      triangles.push_back(group);
    end
  endfunction

  // whether the tile end that the color back end saw for a tile start, by order on its
  // buffer, closes a final render
  static function bit tile_final(int index);
    int nth = 0;
    tb_tile_time_t t = fsn_tb_updates::tile_times[index];
    for (int i = 0; i < index; i++) if (fsn_tb_updates::tile_times[i].buffer == t.buffer) nth++;
    foreach (fsn_tb_updates::tiles[k]) begin
      if (fsn_tb_updates::tiles[k].buffer != t.buffer) continue;
      if (nth == 0) return !fsn_tb_updates::tiles[k].partial;
      nth--;
    end
    return 0;
  endfunction

  // Write-out's target writes for each tile of a final render, from its start
  // to the start of the next one. Written and skipped tiles count at the
  // buffer release.
  static function void tile_ports(fsn_tb_env e, fsn_tb_port_times ports,
                                  ref fsn_tb_timeline lines[string]);
    fsn_target_desc_t d = e.scene.desc.target[0];
    longint unsigned target_low = d.base;
    longint unsigned target_high = d.base + longint'(d.pitch) * e.scene.desc.height;
    int finals[$];
    lines["tile_written at the last target write data"] = new();
    foreach (fsn_tb_updates::tile_times[i])
    if (tile_final(i) && fsn_tb_updates::tile_times[i].wout_start != 0) finals.push_back(i);
    foreach (finals[f]) begin
      tb_tile_time_t tile = fsn_tb_updates::tile_times[finals[f]];
      longint unsigned window_end = f + 1 < finals.size() ?
          fsn_tb_updates::tile_times[finals[f+1]].wout_start : 64'hFFFF_FFFF_FFFF;
      longint unsigned last_data = 0;
      foreach (ports.writes[w]) begin
        tb_burst_time_t  b = ports.writes[w];
        longint unsigned offset;
        if (b.address < target_low || b.address >= target_high) continue;
        if (b.address_cycle < tile.wout_start || b.address_cycle >= window_end) continue;
        offset = b.address - target_low;
        if (offset / d.pitch / e.cfg.tile_size != tile.tile_y ||
            offset % d.pitch / 4 / e.cfg.tile_size != tile.tile_x)
          continue;
        if (b.data_cycle > last_data) last_data = b.data_cycle;
      end
      if (last_data != 0) begin
        lines["tile_written"].add(tile.free, 1);
        lines["tile_written at the last target write data"].add(last_data, 1);
      end else begin
        lines["tile_skipped"].add(tile.free, 1);
      end
    end
  endfunction

  // Triangles complete at the vertex port with the handshake of their last
  // vertex. Only tri_assembled is checked at a lag, because the culls are
  // counted behind queues.
  static function void vertex_ports(fsn_tb_port_times ports, ref fsn_tb_timeline lines[string]);
    string fate_counter[triangle_fate_e] = '{
        TRIANGLE_FACING: "tri_culled_facing",
        TRIANGLE_DEGENERATE: "tri_culled_degenerate",
        TRIANGLE_FRUSTUM: "tri_culled_frustum",
        TRIANGLE_NONFINITE: "tri_culled_nonfinite",
        TRIANGLE_CLIPPED: "tri_needs_clip"
    };
    foreach (ports.vertices[i]) begin
      if (i >= completes.size() || completes[i] == TRIANGLE_NONE) continue;
      lines["tri_assembled"].add(ports.vertices[i], 1);
      if (fate_counter.exists(completes[i]))
        lines[fate_counter[completes[i]]].add(ports.vertices[i], 1);
    end
  endfunction

  // events at the ports and at the probes of the testbench
  static function void build_timelines(fsn_tb_env e, ref fsn_tb_timeline lines[string]);
    foreach (counters[i]) lines[counters[i].name] = new();
    foreach (fsn_tb_holds::handshake_cycle[i])
    lines["quads_dispatched"].set(fsn_tb_holds::handshake_cycle[i],
                                  fsn_tb_holds::handshake_total[i]);
    foreach (fsn_tb_updates::retires[i])
    lines["quads_retired"].add(fsn_tb_updates::retires[i].cycle, 1);
    foreach (fsn_tb_updates::tiles[i])
    lines["tile_rendered"].add(fsn_tb_updates::tiles[i].cycle, 1);
    foreach (e.axi_monitor.history[i]) begin
      tb_dram_totals_t t = e.axi_monitor.history[i];
      lines["READ_BYTES"].set(t.cycle, t.read_bytes);
      lines["WRITE_BYTES"].set(t.cycle, t.write_bytes);
      lines["ACCESS_TIME"].set(t.cycle, t.access_time);
      lines["READ_BURSTS"].set(t.cycle, t.read_bursts);
      lines["WRITE_BURSTS"].set(t.cycle, t.write_bursts);
    end

    // the rasterizer's beats, and tile ends where a counter might take them, for the report
    lines["tile_rendered at the rasterizer's tile end"] = new();
    lines["tile_rendered at setup's tile end"] = new();
    foreach (fsn_tb_updates::raster_beats[i]) begin
      tb_beat_event_t b = fsn_tb_updates::raster_beats[i];
      lines["quads_rasterized"].add(b.cycle, b.quads);
      if (b.kind == RITEM_TILE_END)
        lines["tile_rendered at the rasterizer's tile end"].add(b.cycle, 1);
    end
    foreach (fsn_tb_updates::setup_tile_ends[i])
    lines["tile_rendered at setup's tile end"].add(fsn_tb_updates::setup_tile_ends[i], 1);

    // Quad ordering drops an early-killed quad in lane order behind quads
    // that wait for the hold queue, so the drop can trail the depth unit's
    // answer.
    foreach (fsn_tb_updates::early_kills[i])
    lines["quads_early_killed"].add(fsn_tb_updates::early_kills[i], 1);
    lines["quads_early_killed at the depth unit's early result"] = new();
    foreach (fsn_tb_updates::depth_events[i]) begin
      tb_zs_event_t z = fsn_tb_updates::depth_events[i];
      if (z.response && z.op != ZS_RETIRE && z.mask == '0)
        lines["quads_early_killed at the depth unit's early result"].add(z.cycle, 1);
    end
  endfunction

  // lags at which every read of the counter equals its events
  static function string lags_of(int index, fsn_tb_timeline line, output int informative);
    longint signed low = -fsn_tb_timeline::Unbounded, high = fsn_tb_timeline::Unbounded;
    informative = 0;
    foreach (reads[r]) begin
      longint signed read_low, read_high;
      bit fits;
      if (reads[r].counter != index) continue;
      if (line.at(reads[r].setup) != line.at(reads[r].setup - MaxLag)) informative++;
      line.lags(reads[r].value, reads[r].setup, read_low, read_high, fits);
      if (!fits) return "none";
      if (read_low > low) low = read_low;
      if (read_high < high) high = read_high;
    end
    if (low > high) return "none";
    return $sformatf(
        "%s to %s",
        low == -fsn_tb_timeline::Unbounded ? "any" : $sformatf(
            "%0d", low
        ),
        high == fsn_tb_timeline::Unbounded ? "any" : $sformatf(
            "%0d", high
        )
    );
  endfunction

  // one frame with the counters read at random, then its checks, which end in COUNTER_CLEAR
  static task frame(fsn_tb_env e, string label, bit skipping);
    fsn_tb_timeline lines[string];
    longint unsigned final_value[string];
    int partials, primitive_entries;
    fsn_tb_port_times port_times = new(e.vif);
    ports = port_times;

    // the reader takes the upper words of the DRAM registers, which the
    // per-pass check would take in between
    e.check_dram_enabled = 0;
    e.skipped_tiles = 0;
    e.written_tiles = 0;
    reads.delete();
    targeted.delete();
    stalled_reads = 0;
    reading = 1;
    port_times.watching = 1;
    fork
      read_random(e);
      port_times.run();
    join_none
    fsn_tb_holds::run_held(e, 300, 40, 120);
    reading = 0;
    while (!reader_done) @(posedge e.vif.clk);
    fsn_tb_holds::watching = 0;

    // final values, with every event long counted
    repeat (MaxLag) @(posedge e.vif.clk);
    foreach (counters[i]) begin
      read_t r;
      r.counter = i;
      read_one(e, i, r.value, r.setup);
      final_value[counters[i].name] = r.value;
      reads.push_back(r);
    end
    port_times.watching = 0;
    build_timelines(e, lines);
    tile_ports(e, port_times, lines);
    vertex_ports(port_times, lines);

    // each read at the specified lag
    foreach (counters[i]) begin
      int count = 0, faults = 0, informative, best = 0, best_fits = -1;
      string fitting = lags_of(i, lines[counters[i].name], informative);
      for (int lag = 0; lag <= MaxLag; lag++) begin
        int fits = 0;
        foreach (reads[r])
        if (reads[r].counter == i && (lines[counters[i].name].at(
                reads[r].setup - lag
            ) & 64'hFFFF_FFFF_FFFF) == reads[r].value)
          fits++;
        if (fits > best_fits || (fits == best_fits && lag == counters[i].lag)) begin
          best = lag;
          best_fits = fits;
        end
      end
      foreach (reads[r]) begin
        longint unsigned expected;
        if (reads[r].counter != i) continue;
        count++;
        expected = lines[counters[i].name].at(reads[r].setup - counters[i].lag) &
            64'hFFFF_FFFF_FFFF;
        if (reads[r].value == expected) continue;
        faults++;
        if (counters[i].source != SOURCE_NONE && faults <= 3)
          e.fail($sformatf(
                 "%s: %s %0d read at cycle %0d, %0d events up to %0d clocks before",
                 label,
                 counters[i].name,
                 reads[r].value,
                 reads[r].setup,
                 expected,
                 counters[i].lag
                 ));
      end
      if (counters[i].source != SOURCE_NONE && best_fits < count) begin
        int shown = 0;
        foreach (reads[r]) begin
          longint unsigned at_best;
          if (reads[r].counter != i) continue;
          at_best = lines[counters[i].name].at(reads[r].setup - best) & 64'hFFFF_FFFF_FFFF;
          if (at_best == reads[r].value || shown >= 3) continue;
          shown++;
          begin
            longint signed low, high;
            bit fits;
            lines[counters[i].name].lags(reads[r].value, reads[r].setup, low, high, fits);
            $display(
                "%s: %s %0d read at cycle %0d, %0d events %0d clocks before, fits lags %0d to %0d",
                label, counters[i].name, reads[r].value, reads[r].setup, at_best, best,
                fits ? low : 0, fits ? high : -1);
          end
        end
      end
      if (counters[i].source == SOURCE_NONE)
        $display(
            "%s: counter %s: %0d reads, final %0d, %s%s",
            label,
            counters[i].name,
            count,
            final_value[counters[i].name],
            lines[counters[i].name].cycles.size() ?
                 "lags after the last vertex at the vertex port fitting every read: " :
                 "no port or probe event to time it",
            lines[counters[i].name].cycles.size() ? fitting : ""
        );
      else
        $display(
            "%s: counter %s: %0d reads, %0d with events in the last %0d clocks, final %0d, lag %0d specified (%0d reads off it), lags fitting every read: %s, lag %0d fits %0d reads",
            label,
            counters[i].name,
            count,
            informative,
            MaxLag,
            final_value[counters[i].name],
            counters[i].lag,
            faults,
            fitting,
            best,
            best_fits
        );
      if (counters[i].source != SOURCE_NONE && faults > 0)
        e.fail($sformatf(
               "%s: %s: %0d of %0d reads off the events at the specified lag",
               label,
               counters[i].name,
               faults,
               count
               ));
    end

    // other points of the same events, for the report
    foreach (lines[name]) begin
      int index = -1, informative;
      string fitting;
      if (index_of(name) >= 0) continue;
      for (int k = 0; k < name.len() && index < 0; k++)
      if (name[k] == " ") index = index_of(name.substr(0, k - 1));
      fitting = lags_of(index, lines[name], informative);
      $display(
          "%s: counter %s: %0d reads with events in the last %0d clocks, lags fitting every read: %s",
          label, name, informative, MaxLag, fitting);
    end

    // how far a tile's entry into setup runs ahead of its end at the color back end
    begin
      longint unsigned low = 0, high = 0;
      foreach (fsn_tb_updates::tiles[k]) begin
        longint unsigned ahead;
        if (k >= fsn_tb_updates::setup_tile_ends.size()) break;
        ahead = fsn_tb_updates::tiles[k].cycle - fsn_tb_updates::setup_tile_ends[k];
        if (k == 0 || ahead < low) low = ahead;
        if (ahead > high) high = ahead;
      end
      $display("%s: tile ends reach the color back end %0d to %0d clocks after they enter setup",
               label, low, high);
    end

    // counters against each other
    begin
      longint unsigned culled = final_value["tri_culled_degenerate"] +
          final_value["tri_culled_facing"] + final_value["tri_culled_frustum"] +
          final_value["tri_culled_nonfinite"];
      if (final_value["quads_retired"] != final_value["quads_dispatched"])
        e.fail($sformatf(
               "%s: quads_retired %0d, quads_dispatched %0d",
               label,
               final_value["quads_retired"],
               final_value["quads_dispatched"]
               ));
      if (final_value["quads_rasterized"] !=
          final_value["quads_dispatched"] + final_value["quads_early_killed"])
        e.fail($sformatf(
               "%s: quads_rasterized %0d, but %0d dispatched and %0d killed early",
               label,
               final_value["quads_rasterized"],
               final_value["quads_dispatched"],
               final_value["quads_early_killed"]
               ));
      if (final_value["hiz_reject"] == 0)
        e.fail({label, ": no quad was rejected by hierarchical Z"});
      if (final_value["quads_early_killed"] == 0)
        e.fail({label, ": no quad was killed by the early test"});
      if (final_value["partial_render"] < 2)
        e.fail($sformatf(
               "%s: %0d partial renders, the scene needs two or more",
               label,
               final_value["partial_render"]
               ));
      // a clipped triangle enters the tile walk as the triangles of its polygon
      if (final_value["tri_binned"] + culled + final_value["tri_needs_clip"] <
          final_value["tri_assembled"])
        e.fail($sformatf(
               "%s: tri_binned %0d, %0d assembled, %0d culled and %0d clipped",
               label,
               final_value["tri_binned"],
               final_value["tri_assembled"],
               culled,
               final_value["tri_needs_clip"]
               ));
      if (final_value["bin_entry"] < final_value["tri_binned"])
        e.fail($sformatf(
               "%s: bin_entry %0d below tri_binned %0d",
               label,
               final_value["bin_entry"],
               final_value["tri_binned"]
               ));
    end

    // every read of a counter no larger than the next one
    foreach (counters[i]) begin
      longint unsigned last = 0, last_setup = 0;
      foreach (reads[r]) begin
        if (reads[r].counter != i) continue;
        if (reads[r].value < last)
          e.fail($sformatf(
                 "%s: %s fell from %0d (cycle %0d) to %0d (cycle %0d)",
                 label,
                 counters[i].name,
                 last,
                 last_setup,
                 reads[r].value,
                 reads[r].setup
                 ));
        last = reads[r].value;
        last_setup = reads[r].setup;
      end
    end

    fsn_tb_tests::expect_partials(e, partials, primitive_entries);
    e.check_dram_enabled = 1;
    e.finish_checks();

    // the model's quads and tile skips are known once it has finished
    if (final_value["tile_written"] != e.written_tiles ||
        final_value["tile_skipped"] != e.skipped_tiles)
      e.fail($sformatf(
             "%s: tile_written %0d and tile_skipped %0d, the model writes %0d and skips %0d",
             label,
             final_value["tile_written"],
             final_value["tile_skipped"],
             e.written_tiles,
             e.skipped_tiles
             ));
    if (skipping ? e.written_tiles != 0 || e.skipped_tiles == 0 : e.skipped_tiles != 0)
      e.fail($sformatf(
             "%s: the model writes %0d tiles and skips %0d", label, e.written_tiles, e.skipped_tiles
             ));
    if (final_value["quads_rasterized"] + final_value["hiz_reject"] != e.model.quads.size())
      e.fail($sformatf(
             "%s: quads_rasterized %0d and hiz_reject %0d, the model has %0d quads",
             label,
             final_value["quads_rasterized"],
             final_value["hiz_reject"],
             e.model.quads.size()
             ));
    $display(
        "%s: %0d counter reads, %0d in a dispatch stall with quads waiting, %0d partial renders",
        label, reads.size(), stalled_reads, partials);
    if (stalled_reads < 5)
      e.fail(
          $sformatf(
          "%s: %0d reads in a stall with quads waiting, expected five or more", label, stalled_reads
          ));
  endtask

  // A frame, then the same frame again without write_all, whose tiles are
  // all skipped by their signatures. The target is spoiled between the two,
  // so a skipped tile shows in the image.
  static task counter_lag(fsn_tb_env e);
    fsn_tb_scene s = new();
    fsn_pass_t desc;
    int draws = 36;
    void'($value$plusargs("DRAWS=%d", draws));
    random_triangles(draws);
    e.check_signatures_enabled = 1;
    e.knobs.hiz = 1;
    e.knobs.axi_stall = 30;
    e.knobs.read_latency_min = 100;
    e.knobs.read_latency_max = 400;
    e.knobs.write_latency_min = 100;
    e.knobs.write_latency_max = 400;
    e.knobs.shader_latency_min = 50;
    e.knobs.shader_latency_max = 300;
    e.age_limit = 3000;

    s.pool_chunks = 3;
    s.begin_pass(32, 32);
    desc = s.desc;
    pass_draws(s, triangles);
    s.end_pass();
    fsn_tb_tests::begin_stream(e, s);
    frame(e, "written frame", 0);

    s = new();
    s.pool_chunks = 3;
    fsn_tb_color::same_surfaces(s, desc, 0);
    pass_draws(s, triangles);
    s.end_pass();
    fsn_tb_color::next_frame(e, s);
    fsn_tb_color::spoil_target(e, desc);
    e.model.memory = e.dram.memory;
    frame(e, "skipped frame", 1);
  endtask

  static function bit runs(string test);
    return test == "counter_lag";
  endfunction

  static task run(string test, fsn_tb_env e);
    counter_lag(e);
  endtask

endclass
