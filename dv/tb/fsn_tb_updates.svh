// handshakes seen by the probes bound into the color back end and the depth unit
typedef struct {
  longint unsigned cycle;
  int lane;
  bit buffer;
  int quad_x;
  int quad_y;
  logic [15:0] mask;
  logic [15:0] color[MAX_RTS][4][4];
} tb_retire_event_t;

typedef struct {
  longint unsigned cycle;
  int tile_x;
  int tile_y;
  bit buffer;
  bit last;
  bit partial;
} tb_tile_event_t;

// one tile's way through the render side, in cycles, as the timeline probe saw it
typedef struct {
  int tile_x;
  int tile_y;
  bit buffer;
  longint unsigned list_ready;
  longint unsigned start;
  longint unsigned raster_first;
  longint unsigned raster_last;
  longint unsigned retired;
  longint unsigned wout_start;
  longint unsigned free;
} tb_tile_time_t;

typedef struct {
  longint unsigned cycle;
  int lane;
  bit response;
  fsn_zs_op_e op;
  int tag_idx;
  int tag_gen;
  bit buffer;
  int quad_x;
  int quad_y;
  logic [15:0] mask;
} tb_zs_event_t;

// a beat from the rasterizer to the ordering unit, or a tile end handed to setup
typedef struct {
  longint unsigned cycle;
  fsn_ritem_e kind;
  int quads;
} tb_beat_event_t;

// one update of one sample as the design applied it
typedef struct {
  bit known;
  int draw_id;
  string triangle;
  bit passed;
  longint unsigned cycle;
} tb_sample_update_t;

typedef tb_sample_update_t tb_update_list_t[$];

// Per-sample update sequences of the design, compared with the model's log.
// Retirements are tied to their dispatch by position and returned colors,
// depth results by tag, and both to a tile by the next tile end on their buffer
// with no abort in between.
class fsn_tb_updates;
  static tb_retire_event_t retires[$];
  static tb_tile_event_t tiles[$];
  static tb_zs_event_t depth_events[$];
  static longint unsigned aborts[$];
  static tb_tile_time_t tile_times[$];
  static tb_beat_event_t raster_beats[$];
  static longint unsigned setup_tile_ends[$];
  static longint unsigned early_kills[$];
  static longint unsigned stalls[string];
  static longint unsigned first_dispatch;
  static longint unsigned last_retire;
  static longint unsigned dispatch_count;

  fsn_ref_model model;
  fsn_tb_shader shader;
  int tile_size;
  int render_targets;
  string failures[$];
  int color_updates;
  int depth_updates;
  int unplaced;
  int max_reports = 10;

  local int dispatch_pass[];
  local bit dispatch_used[];
  local bit early_used[];
  local int by_position[string][$];
  local int by_tag[string][$];
  local int tile_pass[];
  local bit any_abort;
  local tb_update_list_t color_seq[int][int];
  local tb_update_list_t depth_seq[int][int];

  function new(fsn_ref_model model, fsn_tb_shader shader, int tile_size, int render_targets);
    this.model = model;
    this.shader = shader;
    this.tile_size = tile_size;
    this.render_targets = render_targets;
  endfunction

  static function void clear();
    retires.delete();
    tiles.delete();
    depth_events.delete();
    aborts.delete();
    tile_times.delete();
    raster_beats.delete();
    setup_tile_ends.delete();
    early_kills.delete();
    stalls.delete();
    first_dispatch = 0;
    last_retire = 0;
    dispatch_count = 0;
  endfunction

  local function void problem(string what);
    if (failures.size() < max_reports) failures.push_back(what);
    else if (failures.size() == max_reports)
      failures.push_back("further update log differences left out");
  endfunction

  static function string triangle_of(logic [31:0] handle[3]);
    return $sformatf("%h:%h:%h", handle[0], handle[1], handle[2]);
  endfunction

  local function void index_dispatches();
    dispatch_pass = new[shader.dispatches.size()];
    dispatch_used = new[shader.dispatches.size()];
    early_used = new[shader.dispatches.size()];
    foreach (shader.dispatches[i]) begin
      fsn_dispatch_t d = shader.dispatches[i].quad;
      logic [31:0] handle[3];
      string key;
      foreach (handle[k]) handle[k] = d.handle[k];
      key = fsn_ref_model::quad_key(d.draw_id, handle, d.quad_x, d.quad_y);
      dispatch_pass[i] = model.quads.exists(key) ? model.quads[key].pass_index : -1;
      by_position[$sformatf("%0d:%0d", d.quad_x, d.quad_y)].push_back(i);
      by_tag[$sformatf("%0d.%0d", d.tag.idx, d.tag.gen)].push_back(i);
    end
  endfunction

  // an abort starts after the first cycle and before the second
  local function bit abort_between(longint unsigned first, longint unsigned second);
    foreach (aborts[i]) if (aborts[i] > first && aborts[i] < second) return 1;
    return 0;
  endfunction

  // The tile end on the buffer at or after the cycle. An abort drops the tiles
  // in flight, so an update before it never belongs to a tile that ends after it.
  local function int tile_of(bit buffer, longint unsigned cycle);
    foreach (tiles[i])
    if (tiles[i].buffer == buffer && tiles[i].cycle >= cycle)
      return abort_between(cycle, tiles[i].cycle) ? -1 : i;
    return -1;
  endfunction

  local function bit colors_match(int index, tb_retire_event_t r);
    fsn_dispatch_t d = shader.dispatches[index].quad;
    logic [31:0] handle[3];
    int pass_index = dispatch_pass[index];
    if (pass_index < 0) return 0;
    foreach (handle[k]) handle[k] = d.handle[k];
    for (int t = 0; t < render_targets; t++) begin
      if (!model.passes[pass_index].desc.target_enable[t]) continue;
      for (int p = 0; p < 4; p++)
      for (int c = 0; c < 4; c++)
      if (r.color[t][p][c] !== fsn_ref_shader::color(
              handle, d.draw_id, d.quad_x, d.quad_y, p, t, c
          ))
        return 0;
    end
    return 1;
  endfunction

  local function void add_samples(bit depth, int pass_index, int quad_x, int quad_y,
                                  logic [15:0] samples, logic [15:0] passed,
                                  tb_sample_update_t update);
    int width = model.passes[pass_index].desc.width;
    for (int bit_index = 0; bit_index < 16; bit_index++) begin
      int p = bit_index / 4, s = bit_index % 4;
      int px = 2 * quad_x + p % 2, py = 2 * quad_y + p / 2;
      if (!samples[bit_index]) continue;
      update.passed = passed[bit_index];
      if (depth) depth_seq[pass_index][(py*width+px)*4+s].push_back(update);
      else color_seq[pass_index][(py*width+px)*4+s].push_back(update);
    end
  endfunction

  local function void place_retirements();
    int quads = tile_size / 2;
    foreach (retires[i]) begin
      tb_retire_event_t r = retires[i];
      int tile = tile_of(r.buffer, r.cycle);
      int quad_x, quad_y, found = -1;
      string position;
      tb_sample_update_t update;
      if (tile < 0) begin
        if (!any_abort)
          problem(
              $sformatf(
              "retirement at cycle %0d into buffer %0d, whose tile never ended", r.cycle, r.buffer
              ));
        continue;
      end
      quad_x   = tiles[tile].tile_x * quads + r.quad_x;
      quad_y   = tiles[tile].tile_y * quads + r.quad_y;
      position = $sformatf("%0d:%0d", quad_x, quad_y);
      if (by_position.exists(position))
        foreach (by_position[position][k]) begin
          int index = by_position[position][k];
          if (dispatch_used[index] || shader.dispatches[index].cycle > r.cycle) continue;
          if (colors_match(index, r)) begin
            found = index;
            break;
          end
        end
      if (found < 0) begin
        unplaced++;
        if (!any_abort)
          problem($sformatf(
                  "retirement at cycle %0d of quad (%0d, %0d) mask %h matches no returned quad",
                  r.cycle,
                  quad_x,
                  quad_y,
                  r.mask
                  ));
        continue;
      end
      dispatch_used[found] = 1;
      tile_pass[tile] = dispatch_pass[found];
      begin
        fsn_dispatch_t d = shader.dispatches[found].quad;
        logic [31:0] handle[3];
        foreach (handle[k]) handle[k] = d.handle[k];
        update.known = 1;
        update.draw_id = d.draw_id;
        update.triangle = triangle_of(handle);
        update.cycle = r.cycle;
      end
      add_samples(0, dispatch_pass[found], quad_x, quad_y, r.mask, r.mask, update);
      color_updates += $countones(r.mask);
    end
  endfunction

  // A tile whose quads all failed the early test has no retirement to name its
  // pass. Passes render one after another and a pass ends with the last tile of
  // its final render or with an abort, so such a tile takes the pass of a placed
  // tile on its side of that boundary.
  local function void fill_tile_passes();
    int known[$];
    foreach (tile_pass[i]) if (tile_pass[i] >= 0) known.push_back(i);
    foreach (tile_pass[i]) begin
      int earlier = -1, later = -1;
      bit boundary_before = 0, boundary_after = 0;
      if (tile_pass[i] >= 0) continue;
      foreach (known[k]) begin
        if (known[k] < i) earlier = known[k];
        else if (later < 0) later = known[k];
      end
      for (int t = earlier + 1; earlier >= 0 && t < i; t++)
      if (tiles[t].last && !tiles[t].partial) boundary_before = 1;
      for (int t = i; later >= 0 && t < later; t++)
      if (tiles[t].last && !tiles[t].partial) boundary_after = 1;
      if (earlier >= 0 && abort_between(tiles[earlier].cycle, tiles[i].cycle)) boundary_before = 1;
      if (later >= 0 && abort_between(tiles[i].cycle, tiles[later].cycle)) boundary_after = 1;
      if (earlier >= 0 && !boundary_before && !(tiles[earlier].last && !tiles[earlier].partial))
        tile_pass[i] = tile_pass[earlier];
      else if (later >= 0 && !boundary_after) tile_pass[i] = tile_pass[later];
    end

    // A pass in which no quad retired, such as one whose every sample fails the
    // stencil test, leaves its tiles unplaced above. Without an abort, every
    // ended pass closes with one final tile end, so where the counts agree the
    // number of final tile ends before a tile names its pass.
    if (!any_abort && aborts.size() == 0) begin
      int rendered[$];
      int finals = 0;
      int group = 0;
      foreach (model.passes[p])
      if (model.passes[p].ended) rendered.push_back(model.passes[p].index);
      foreach (tiles[i]) if (tiles[i].last && !tiles[i].partial) finals++;
      if (finals != rendered.size()) return;
      foreach (tile_pass[i]) begin
        if (tile_pass[i] < 0 && group < rendered.size()) tile_pass[i] = rendered[group];
        if (tiles[i].last && !tiles[i].partial) group++;
      end
    end
  endfunction

  // Early requests carry no tag. Early results and dispatches of one position
  // come in rasterization order, so each early or store result with samples
  // left takes the next dispatch at its position. An abort drops the quads that
  // wait for dispatch, and the results of an aborted pass place no update, so a
  // result never takes a dispatch across an abort. A retirement carries its
  // tag.
  local function int dispatch_of(tb_zs_event_t request, tb_zs_event_t result, int quad_x,
                                 int quad_y);
    string tag = $sformatf("%0d.%0d", result.tag_idx, result.tag_gen);
    string position = $sformatf("%0d:%0d", quad_x, quad_y);
    int best = -1;
    if (request.op != ZS_RETIRE) begin
      if (result.mask == 0 || !by_position.exists(position)) return -1;
      foreach (by_position[position][k]) begin
        int index = by_position[position][k];
        longint unsigned first = shader.dispatches[index].cycle;
        longint unsigned last = result.cycle;
        if (first > last) {first, last} = {last, first};
        if (!early_used[index] && !abort_between(first, last)) return index;
      end
      return -1;
    end
    if (!by_tag.exists(tag)) return -1;
    foreach (by_tag[tag][k])
    if (shader.dispatches[by_tag[tag][k]].cycle < result.cycle) best = by_tag[tag][k];
    return best;
  endfunction

  local function void place_depth_results();
    int quads = tile_size / 2;
    tb_zs_event_t early_open[int][$], retire_open[int][$];
    int missing = 0;
    foreach (depth_events[i]) begin
      tb_zs_event_t e = depth_events[i];
      tb_zs_event_t request;
      int tile, pass_index = -1, index = -1, quad_x, quad_y;
      tb_sample_update_t update;
      if (!e.response) begin
        if (e.op == ZS_EARLY || e.op == ZS_STORE) early_open[e.lane].push_back(e);
        else if (e.op == ZS_RETIRE) retire_open[e.lane].push_back(e);
        continue;
      end
      if (e.op == ZS_RETIRE ? retire_open[e.lane].size() == 0 : early_open[e.lane].size() == 0)
      begin
        problem($sformatf(
                "depth result at cycle %0d on lane %0d without its request", e.cycle, e.lane));
        continue;
      end
      request = e.op == ZS_RETIRE ? retire_open[e.lane].pop_front() :
          early_open[e.lane].pop_front();
      if (request.op != ZS_EARLY && (request.tag_idx != e.tag_idx || request.tag_gen != e.tag_gen))
        problem($sformatf(
                "depth result at cycle %0d for tag %0d.%0d, requested for %0d.%0d",
                e.cycle,
                e.tag_idx,
                e.tag_gen,
                request.tag_idx,
                request.tag_gen
                ));
      tile = tile_of(request.buffer, request.cycle);
      if (tile < 0) continue;
      quad_x = tiles[tile].tile_x * quads + request.quad_x;
      quad_y = tiles[tile].tile_y * quads + request.quad_y;
      index  = dispatch_of(request, e, quad_x, quad_y);
      if (request.op != ZS_RETIRE && index >= 0) begin
        fsn_dispatch_t d = shader.dispatches[index].quad;
        early_used[index] = 1;
        if (d.coverage != e.mask || (request.op == ZS_STORE &&
                                     (int'(d.tag.idx) != e.tag_idx || int'(d.tag.gen) != e.tag_gen)))
          problem($sformatf(
                  "depth result at cycle %0d at quad (%0d, %0d) passed %h (tag %0d.%0d), its dispatch has %h (tag %0d.%0d)",
                  e.cycle,
                  quad_x,
                  quad_y,
                  e.mask,
                  e.tag_idx,
                  e.tag_gen,
                  d.coverage,
                  d.tag.idx,
                  d.tag.gen
                  ));
      end
      if (request.op == ZS_STORE) continue;
      update.known = 0;
      update.cycle = e.cycle;
      if (index >= 0) begin
        fsn_dispatch_t d = shader.dispatches[index].quad;
        logic [31:0] handle[3];
        foreach (handle[k]) handle[k] = d.handle[k];
        update.known = 1;
        update.draw_id = d.draw_id;
        update.triangle = triangle_of(handle);
        pass_index = dispatch_pass[index];
      end else begin
        pass_index = tile_pass[tile];
      end
      if (pass_index < 0) begin
        unplaced++;
        continue;
      end
      add_samples(1, pass_index, quad_x, quad_y, request.mask, e.mask, update);
      depth_updates += $countones(request.mask);
    end
    foreach (early_open[lane]) missing += early_open[lane].size();
    foreach (retire_open[lane]) missing += retire_open[lane].size();
    if (missing > 0) $display("%0d depth requests left without a result", missing);
  endfunction

  // A triangle of the model and one of the design must pair one to one.
  local function void pair(ref string to_design[string], ref string to_model[string],
                           input string model_triangle, input string design_triangle,
                           input int sample_key);
    if (to_design.exists(model_triangle) && to_design[model_triangle] != design_triangle)
      problem($sformatf(
              "sample %0d: model triangle %s updated by design triangle %s, elsewhere by %s",
              sample_key,
              model_triangle,
              design_triangle,
              to_design[model_triangle]
              ));
    if (to_model.exists(design_triangle) && to_model[design_triangle] != model_triangle)
      problem($sformatf(
              "sample %0d: design triangle %s stands for model triangle %s, elsewhere for %s",
              sample_key,
              design_triangle,
              model_triangle,
              to_model[design_triangle]
              ));
    to_design[model_triangle] = design_triangle;
    to_model[design_triangle] = model_triangle;
  endfunction

  // Two failing triangles of one draw can both be optional where the design
  // tested only one, so a known update must also name the model's triangle.
  static function bit alike(ref_update_t want, tb_sample_update_t seen);
    if (seen.passed != want.color_write) return 0;
    if (!seen.known) return 1;
    return seen.draw_id == want.draw_id && seen.triangle == triangle_of(want.handle);
  endfunction

  // Finds the tests marked hiz_optional whose removal lines the model's sequence
  // up with the design's, by dynamic programming over both, and removes them.
  // The sequence is left as it is when no such removal exists.
  local function void drop_rejected(ref ref_update_t want[$], input tb_sample_update_t seen[$]);
    int n = want.size(), m = seen.size();
    bit fits[][];
    ref_update_t kept[$];
    int j = 0;
    fits = new[n + 1];
    foreach (fits[i]) fits[i] = new[m + 1];
    fits[n][m] = 1;
    for (int i = n - 1; i >= 0; i--)
    for (int k = m; k >= 0; k--)
    fits[i][k] = (k < m && alike(want[i], seen[k]) && fits[i+1][k+1]) ||
        (want[i].hiz_optional && fits[i+1][k]);
    if (!fits[0][0]) return;
    for (int i = 0; i < n; i++) begin
      if (j < m && alike(want[i], seen[j]) && fits[i+1][j+1]) begin
        kept.push_back(want[i]);
        j++;
      end
    end
    want = kept;
  endfunction

  local function void compare_pass(ref_pass pass, bit color_only, string what);
    ref_update_t expected[int][$];
    tb_update_list_t observed[int];
    string to_design[string], to_model[string];
    if (color_only && color_seq.exists(pass.index)) observed = color_seq[pass.index];
    if (!color_only && depth_seq.exists(pass.index)) observed = depth_seq[pass.index];
    foreach (pass.log[i])
    if (!color_only || pass.log[i].color_write)
      expected[pass.log[i].sample_key].push_back(pass.log[i]);
    foreach (expected[key]) begin
      int got = observed.exists(key) ? observed[key].size() : 0;
      int px = (key / 4) % int'(pass.desc.width), py = (key / 4) / int'(pass.desc.width);
      // Tests that hierarchical Z may have rejected are dropped where the
      // design has none to match them.
      if (got < expected[key].size()) begin
        tb_sample_update_t seen[$];
        ref_update_t want[$] = expected[key];
        if (observed.exists(key)) seen = observed[key];
        // an element of an associative array is refused as a ref argument in coverage builds
        drop_rejected(want, seen);
        expected[key] = want;
      end
      if (got != expected[key].size()) begin
        problem($sformatf(
                "pass %0d pixel (%0d, %0d) sample %0d: %0d %s updates, expected %0d",
                pass.index,
                px,
                py,
                key % 4,
                got,
                what,
                expected[key].size()
                ));
        continue;
      end
      foreach (expected[key][n]) begin
        ref_update_t want = expected[key][n];
        tb_sample_update_t seen = observed[key][n];
        string model_triangle = $sformatf("%0d:%0d", want.draw_number, want.triangle);
        if (seen.passed != want.color_write)
          problem($sformatf(
                  "pass %0d pixel (%0d, %0d) sample %0d %s update %0d (cycle %0d): %s, expected %s",
                  pass.index,
                  px,
                  py,
                  key % 4,
                  what,
                  n,
                  seen.cycle,
                  seen.passed ? "passed" : "failed",
                  want.color_write ? "passed" : "failed"
                  ));
        if (!seen.known) continue;
        if (seen.draw_id != want.draw_id) begin
          problem($sformatf(
                  "pass %0d pixel (%0d, %0d) sample %0d %s update %0d (cycle %0d): draw %0d, expected draw %0d",
                  pass.index,
                  px,
                  py,
                  key % 4,
                  what,
                  n,
                  seen.cycle,
                  seen.draw_id,
                  want.draw_id
                  ));
          continue;
        end
        pair(to_design, to_model, model_triangle, seen.triangle, key);
      end
    end
    foreach (observed[key])
    if (!expected.exists(key))
      problem($sformatf(
              "pass %0d sample key %0d: %0d %s updates, expected none",
              pass.index,
              key,
              observed[key].size(),
              what
              ));
  endfunction

  function void check();
    foreach (model.passes[p]) if (model.passes[p].aborted) any_abort = 1;
    index_dispatches();
    tile_pass = new[tiles.size()];
    foreach (tile_pass[i]) tile_pass[i] = -1;
    place_retirements();
    fill_tile_passes();
    place_depth_results();
    foreach (model.passes[p]) begin
      ref_pass pass = model.passes[p];
      if (pass.aborted || !pass.ended) continue;
      compare_pass(pass, 1, "color");
      compare_pass(pass, 0, "depth and stencil");
    end
    $display("update log: %0d retirements, %0d tile ends, %0d color and %0d depth sample updates",
             retires.size(), tiles.size(), color_updates, depth_updates);
  endfunction
endclass
