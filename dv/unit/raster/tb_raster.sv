module tb_raster;
  import fsn_pkg::*;

`ifdef TB_SMALL
  localparam fsn_cfg_t CFG = FSN_CFG_SMALL;
`else
  localparam fsn_cfg_t CFG = FSN_CFG_LARGE;
`endif
  localparam int unsigned LANES = CFG.lanes;
  typedef fsn_types#(CFG)::quad_t fsn_quad_t;
  typedef fsn_types#(CFG)::raster_beat_t fsn_raster_beat_t;
  typedef fsn_types#(CFG)::setup_t fsn_setup_t;
  typedef fsn_types#(CFG)::hiz_tighten_t fsn_hiz_tighten_t;

  localparam int unsigned Watchdog = 20000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1 clk = ~clk;

  logic item_valid;
  fsn_render_item_t item;
  logic item_ready;
  fsn_render_state_t [STATE_SETS-1:0] rstate;
  fsn_pass_t pass;
  fsn_ctrl_t ctrl;
  logic setup_valid;
  fsn_setup_t setup;
  logic setup_ready;
  logic beat_valid;
  fsn_raster_beat_t beat;
  logic beat_ready;
  fsn_events_t events;
  fsn_status_t setup_status;
  fsn_status_t rast_status;
  logic [LANES-1:0] tighten_valid;
  fsn_hiz_tighten_t [LANES-1:0] tighten;

  fsn_setup #(
      .CFG(CFG),
      .setup_t(fsn_setup_t)
  ) u_setup (
      .clk_i(clk),
      .rst_ni(rst_n),
      .item_valid_i(item_valid),
      .item_i(item),
      .item_ready_o(item_ready),
      .rstate_i(rstate),
      .ctrl_i(ctrl),
      .setup_valid_o(setup_valid),
      .setup_o(setup),
      .setup_ready_i(setup_ready),
      .status_o(setup_status)
  );

  fsn_rast #(
      .CFG(CFG),
      .quad_t(fsn_quad_t),
      .raster_beat_t(fsn_raster_beat_t),
      .setup_t(fsn_setup_t),
      .hiz_tighten_t(fsn_hiz_tighten_t)
  ) u_rast (
      .clk_i(clk),
      .rst_ni(rst_n),
      .setup_valid_i(setup_valid),
      .setup_i(setup),
      .setup_ready_o(setup_ready),
      .rstate_i(rstate),
      .pass_i(pass),
      .ctrl_i(ctrl),
      .beat_valid_o(beat_valid),
      .beat_o(beat),
      .beat_ready_i(beat_ready),
      .tighten_valid_i(tighten_valid),
      .tighten_i(tighten),
      .events_o(events),
      .status_o(rast_status)
  );

  // expected quads of one triangle in one tile, keyed by {quad_x, quad_y}
  class expected_tri;
    logic [2:0][31:0] handle;
    logic front_facing;
    slot_t slot;
    draw_id_t draw_id;
    coverage_t coverage[int];
    zfix_t depth[int][QUAD_SAMPLES];
    f32_t interp[int][4][3];
  endclass

  typedef enum {
    EXP_START,
    EXP_TRI,
    EXP_END
  } exp_kind_e;

  typedef struct {
    exp_kind_e   kind;
    fsn_tile_t   tile;
    expected_tri record;
    coverage_t   once[int];
  } expected_t;

  // stimulus and expectations of one pass
  typedef struct {
    int width;
    int height;
    string mode;
    fsn_render_state_t [STATE_SETS-1:0] states;
  } pass_cfg_t;

  pass_cfg_t passes[$];
  fsn_render_item_t pass_items[$][$];
  expected_t pass_expect[$][$];
  int pass_tris[$];

  string name;
  string path;
  int stall_percent;
  int gap_percent;
  int errors;
  int checked_quads;
  int checked_beats;
  longint cycle;
  longint last_progress;

  function automatic int key_of(int qx, int qy);
    return qx * 256 + qy;
  endfunction

  task automatic fail(string what);
    errors++;
    if (errors < 20) $display("ERROR %s (cycle %0d)", what, cycle);
  endtask

  // hierarchical Z: conversions of the depth chapter and the rasterizer's bound rule
  localparam zfix_t DepthTop = zfix_t'(1) << 48;
  localparam zfix_t DepthMargin = zfix_t'(1) << 25;
  localparam int unsigned BlockSideW = $clog2(CFG.tile_size) - 3;
  localparam int unsigned Blocks = 4 ** BlockSideW;

  string hiz_format;
  logic [31:0] hiz_clear;
  int hiz_expected;
  int hiz_counted;
  int hiz_by_func[8];

  function automatic logic [31:0] to_depth(zfix_t z, bit float_format);
    logic [Z_W+23:0] product;
    int lead;
    logic [Z_W-1:0] kept;
    logic [Z_W-1:0] rest;
    logic [Z_W-1:0] half;
    logic [31:0] bits;
    if (!float_format) begin
      product = (Z_W + 24)'(z) * ((Z_W + 24)'(1 << 24) - 1) + ((Z_W + 24)'(1) << 47);
      return 32'(product >> 48);
    end
    if (z == 0) return 0;
    lead = 0;
    for (int i = 0; i < Z_W; i++) if (z[i]) lead = i;
    if (lead <= 23) return {1'b0, 8'(lead + 79), 23'((z << (23 - lead)) & 'h7fffff)};
    kept = z >> (lead - 23);
    rest = z & ((Z_W'(1) << (lead - 23)) - 1);
    half = Z_W'(1) << (lead - 24);
    bits = {1'b0, 8'(lead + 79), 23'(kept & 'h7fffff)};
    if (rest > half || (rest == half && kept[0])) bits = bits + 1;
    return bits;
  endfunction

  function automatic bit depth_test(fsn_cmp_e func, logic [31:0] incoming, logic [31:0] stored);
    case (func)
      CMP_NEVER: return 0;
      CMP_LESS: return incoming < stored;
      CMP_EQUAL: return incoming == stored;
      CMP_LEQUAL: return incoming <= stored;
      CMP_GREATER: return incoming > stored;
      CMP_NOTEQUAL: return incoming != stored;
      CMP_GEQUAL: return incoming >= stored;
      default: return 1;
    endcase
  endfunction

  // bound of one stored value: its fixed-point center, widened by the margin
  function automatic void value_bound(logic [31:0] value, bit float_format, output zfix_t low,
                                      output zfix_t high);
    zfix_t center;
    int exponent;
    if (float_format ? (value > 32'h3f80_0000) : (value > 32'h00ff_ffff)) begin
      low  = DepthTop;
      high = DepthTop;
      return;
    end
    exponent = value[30:23];
    if (!float_format) center = zfix_t'(value) * ((zfix_t'(1) << 24) + 1);
    else if (exponent < 102) center = 0;
    else center = zfix_t'({1'b1, value[22:0]}) << (exponent - 102);
    low  = (center < DepthMargin) ? 0 : center - DepthMargin;
    high = (center + DepthMargin > DepthTop) ? DepthTop : center + DepthMargin;
  endfunction

  // drops the quads that the rule rejects against the clear value, and checks that
  // none of them would pass the depth test
  task automatic hiz_filter(int p);
    bit float_format;
    zfix_t low;
    zfix_t high;
    float_format = (hiz_format == "d32f");
    value_bound(hiz_clear, float_format, low, high);
    foreach (pass_expect[p][k]) begin
      expected_tri record;
      fsn_cmp_e func;
      int keys[$];
      if (pass_expect[p][k].kind != EXP_TRI) continue;
      record = pass_expect[p][k].record;
      func   = fsn_cmp_e'(record.slot);
      foreach (record.coverage[key]) keys.push_back(key);
      foreach (keys[n]) begin
        zfix_t zmin;
        zfix_t zmax;
        bit visible;
        bit reject;
        zmin = DepthTop;
        zmax = 0;
        visible = 0;
        for (int b = 0; b < QUAD_SAMPLES; b++) begin
          if (record.coverage[keys[n]][b]) begin
            zfix_t z;
            z = record.depth[keys[n]][b];
            if (z < zmin) zmin = z;
            if (z > zmax) zmax = z;
            if (depth_test(func, to_depth(z, float_format), hiz_clear)) visible = 1;
          end
        end
        case (func)
          CMP_NEVER: reject = 1;
          CMP_LESS, CMP_LEQUAL: reject = zmin > high;
          CMP_GREATER, CMP_GEQUAL: reject = zmax < low;
          CMP_EQUAL: reject = (zmin > high) || (zmax < low);
          default: reject = 0;
        endcase
        if (!float_format && !record.front_facing) reject = 0;
        if (reject) begin
          if (visible)
            fail($sformatf("the rule rejects a visible quad of draw %0d", record.draw_id));
          record.coverage.delete(keys[n]);
          hiz_expected++;
          hiz_by_func[func]++;
        end
      end
    end
    for (int k = pass_expect[p].size() - 1; k >= 0; k--) begin
      if (pass_expect[p][k].kind == EXP_TRI && pass_expect[p][k].record.coverage.size() == 0) begin
        pass_expect[p].delete(k);
      end
    end
  endtask

  // every slot tests with the compare function of its number, writes nothing, and keeps
  // stencil on back faces, so only front faces can be rejected in D24S8
  function automatic fsn_render_state_t [STATE_SETS-1:0] hiz_states(
      fsn_render_state_t [STATE_SETS-1:0] states);
    for (int k = 0; k < STATE_SETS; k++) begin
      states[k].depth = '{
          enable: 1'b1,
          write: 1'b0,
          func: fsn_cmp_e'(k),
          early_enable: 1'b1,
          hiz_enable: 1'b1
      };
      states[k].stencil = '0;
      states[k].stencil.enable = 1'b1;
      states[k].stencil.front.func = CMP_ALWAYS;
      states[k].stencil.back.func = CMP_ALWAYS;
      states[k].stencil.back.depth_fail_op = STENCIL_INCR;
      states[k].stencil.front.write_mask = 8'hff;
      states[k].stencil.back.write_mask = 8'hff;
    end
    return states;
  endfunction

  // vector file
  task automatic read_vectors();
    int fd;
    string tag;
    int code;
    int pass_index;
    coverage_t pending_once[int];
    fd = $fopen(path, "r");
    if (fd == 0) $fatal(1, "cannot open %s", path);
    pass_index = -1;
    forever begin
      code = $fscanf(fd, "%s", tag);
      if (code != 1) $fatal(1, "vector file ends without X");
      if (tag == "X") break;
      if (tag == "P") begin
        pass_cfg_t cfg;
        fsn_render_item_t none[$];
        expected_t nothing[$];
        void'($fscanf(fd, "%d %d %s", cfg.width, cfg.height, cfg.mode));
        cfg.states = '0;
        passes.push_back(cfg);
        pass_items.push_back(none);
        pass_expect.push_back(nothing);
        pass_tris.push_back(0);
        pass_index++;
      end else if (tag == "S") begin
        int slot;
        int v[9];
        void'($fscanf(
            fd,
            "%d %d %d %d %d %d %d %d %d %d",
            slot,
            v[0],
            v[1],
            v[2],
            v[3],
            v[4],
            v[5],
            v[6],
            v[7],
            v[8]
        ));
        passes[pass_index].states[slot].scissor = '{x0: v[0], y0: v[1], x1: v[2], y1: v[3]};
        passes[pass_index].states[slot].scissor_enable = v[4][0];
        passes[pass_index].states[slot].viewport_rect = '{
            x0: v[5],
            y0: v[6],
            x1: v[7],
            y1: v[8]
        };
      end else if (tag == "T") begin
        fsn_render_item_t it;
        expected_t e;
        int tx, ty, buffer, last;
        void'($fscanf(fd, "%d %d %d %d", tx, ty, buffer, last));
        it = '0;
        it.kind = RITEM_TILE_START;
        it.tile.tile_x = TILE_POS_W'(tx);
        it.tile.tile_y = TILE_POS_W'(ty);
        it.tile.buffer = buffer[0];
        it.tile.last = last[0];
        pass_items[pass_index].push_back(it);
        e.kind = EXP_START;
        e.tile = it.tile;
        pass_expect[pass_index].push_back(e);
      end else if (tag == "R") begin
        fsn_render_item_t it;
        logic [31:0] w[21];
        int facing, slot, nq;
        logic [15:0] draw;
        expected_tri record;
        it = pass_items[pass_index][$];
        it.kind = RITEM_TRIANGLE;
        for (int k = 0; k < 21; k++) void'($fscanf(fd, "%h", w[k]));
        void'($fscanf(fd, "%d %d %h %d", facing, slot, draw, nq));
        it.triangle = '0;
        it.triangle.kind = ITEM_TRIANGLE;
        for (int v = 0; v < 3; v++) begin
          it.triangle.vertex[v].x = w[2*v][FIX_W-1:0];
          it.triangle.vertex[v].y = w[2*v+1][FIX_W-1:0];
          it.triangle.vertex[v].z = w[6+v];
          it.triangle.vertex[v].inv_w = w[9+v];
          it.triangle.vertex[v].bary[0] = w[12+2*v];
          it.triangle.vertex[v].bary[1] = w[13+2*v];
          it.triangle.handle[v] = w[18+v];
        end
        it.triangle.front_facing = facing[0];
        it.triangle.slot = slot_t'(slot);
        it.triangle.draw_id = draw;
        pass_items[pass_index].push_back(it);
        pass_tris[pass_index]++;
        record = new();
        record.handle = it.triangle.handle;
        record.front_facing = facing[0];
        record.slot = slot_t'(slot);
        record.draw_id = draw;
        for (int n = 0; n < nq; n++) begin
          int qx, qy, key;
          logic [15:0] cov;
          void'($fscanf(fd, "%s %d %d %h", tag, qx, qy, cov));
          key = key_of(qx, qy);
          record.coverage[key] = cov;
          for (int s = 0; s < QUAD_SAMPLES; s++) void'($fscanf(fd, "%h", record.depth[key][s]));
          for (int p = 0; p < 4; p++) begin
            for (int k = 0; k < 3; k++) void'($fscanf(fd, "%h", record.interp[key][p][k]));
          end
        end
        if (nq > 0) begin
          expected_t e;
          e.kind   = EXP_TRI;
          e.record = record;
          pass_expect[pass_index].push_back(e);
        end
      end else if (tag == "K") begin
        int count;
        void'($fscanf(fd, "%d", count));
        for (int n = 0; n < count; n++) begin
          int qx, qy;
          logic [15:0] mask;
          void'($fscanf(fd, "%s %d %d %h", tag, qx, qy, mask));
          pending_once[key_of(qx, qy)] = mask;
        end
      end else if (tag == "E") begin
        fsn_render_item_t it;
        expected_t e;
        it = '0;
        it.kind = RITEM_TILE_END;
        for (int k = pass_items[pass_index].size() - 1; k >= 0; k--) begin
          if (pass_items[pass_index][k].kind == RITEM_TILE_START) begin
            it.tile = pass_items[pass_index][k].tile;
            break;
          end
        end
        pass_items[pass_index].push_back(it);
        e.kind = EXP_END;
        e.tile = it.tile;
        e.once = pending_once;
        pending_once.delete();
        pass_expect[pass_index].push_back(e);
      end else begin
        $fatal(1, "unknown tag %s in %s", tag, path);
      end
    end
    $fclose(fd);
  endtask

  // driver
  int   cur_pass;
  int   sent;
  logic pass_done;

  task automatic drive_pass(int p, int gap);
    sent = 0;
    while (sent < pass_items[p].size()) begin
      if ($urandom_range(99) < gap) begin
        item_valid <= 1'b0;
        @(posedge clk);
        continue;
      end
      item_valid <= 1'b1;
      item <= pass_items[p][sent];
      @(posedge clk);
      while (!item_ready) @(posedge clk);
      sent++;
    end
    item_valid <= 1'b0;
  endtask

  // abort or reset in the middle of the first pass
  string disturb;
  bit ignore_beats;

  task automatic disturb_pass(int p);
    int stop_after;
    int held;
    ignore_beats = 1'b1;
    stop_after = pass_items[p].size() / 2;
    sent = 0;
    while (sent < stop_after) begin
      item_valid <= 1'b1;
      item <= pass_items[p][sent];
      @(posedge clk);
      while (!item_ready) @(posedge clk);
      sent++;
    end
    item_valid <= 1'b0;
    repeat ($urandom_range(5, 40)) @(posedge clk);
    if (disturb == "abort") begin
      ctrl.abort <= 1'b1;
      item_valid <= 1'b1;
      held = 0;
      // the units keep taking items while aborting and must drain
      for (int k = sent; k < pass_items[p].size() && held < 2000; k++) begin
        item <= pass_items[p][k];
        @(posedge clk);
        held++;
        while (!item_ready && held < 2000) begin
          @(posedge clk);
          held++;
        end
        if (held >= 2000) fail("items not taken during abort");
      end
      item_valid <= 1'b0;
      held = 0;
      while (!(setup_status.idle && rast_status.idle && !beat_valid) && held < 500) begin
        @(posedge clk);
        held++;
      end
      if (held >= 500) fail("not idle 500 cycles into the abort");
      ctrl.abort <= 1'b0;
    end else begin
      rst_n <= 1'b0;
      repeat (3) begin
        @(posedge clk);
        if (item_ready || setup_ready) fail("ready during reset");
      end
      rst_n <= 1'b1;
      @(posedge clk);
      if (item_ready || setup_ready) fail("ready in the first cycle after reset");
      if (beat_valid) fail("beat valid after reset");
      if (!setup_status.idle || !rast_status.idle) fail("not idle after reset");
    end
    @(posedge clk);
    ignore_beats = 1'b0;
  endtask

  // handshake rule at the output, also during an abort
  logic held_valid_q;
  fsn_raster_beat_t held_beat_q;

  always @(posedge clk) begin
    if (rst_n && held_valid_q && (!beat_valid || beat != held_beat_q)) begin
      fail("beat withdrawn or changed before it was taken");
    end
    held_valid_q <= rst_n && beat_valid && !beat_ready;
    held_beat_q  <= beat;
  end

  // monitor
  expected_t expect_q[$];
  coverage_t seen_once[int];
  string pass_mode;
  longint first_tri_cycle;
  longint last_tri_cycle;
  int tri_beats;
  int quads_out;
  int events_quads;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (rst_n && !ignore_beats && events.quads_rasterized != 0)
      events_quads += events.quads_rasterized;
    if (rst_n && (!ignore_beats || direct)) hiz_counted += events.hiz_reject;
    if (rst_n && beat_valid && beat_ready && ignore_beats) begin
      last_progress <= cycle;
    end else if (rst_n && beat_valid && beat_ready) begin
      last_progress <= cycle;
      checked_beats++;
      if (beat.hiz_loosen) fail("hiz_loosen set");
      if (expect_q.size() == 0) begin
        fail($sformatf("beat of kind %0d with nothing expected", beat.kind));
      end else if (beat.kind == RITEM_TILE_START) begin
        if (expect_q[0].kind != EXP_START || expect_q[0].tile != beat.tile) begin
          fail($sformatf("tile start %0d,%0d out of order", beat.tile.tile_x, beat.tile.tile_y));
        end
        if (beat.lane_valid != '0) fail("tile start with quads");
        void'(expect_q.pop_front());
        seen_once.delete();
      end else if (beat.kind == RITEM_TILE_END) begin
        if (expect_q[0].kind != EXP_END || expect_q[0].tile != beat.tile) begin
          fail($sformatf(
               "tile end %0d,%0d out of order (expected kind %0d)",
               beat.tile.tile_x,
               beat.tile.tile_y,
               expect_q[0].kind
               ));
        end else if (pass_mode == "rect" || pass_mode == "fan") begin
          foreach (expect_q[0].once[k]) begin
            coverage_t got;
            got = seen_once.exists(k) ? seen_once[k] : '0;
            if ((got & expect_q[0].once[k]) != expect_q[0].once[k]) begin
              fail($sformatf(
                   "mesh hole at quad %0d,%0d of tile %0d,%0d: %h of %h",
                   k / 256,
                   k % 256,
                   beat.tile.tile_x,
                   beat.tile.tile_y,
                   got,
                   expect_q[0].once[k]
                   ));
            end
          end
          if (pass_mode == "rect") begin
            foreach (seen_once[k]) begin
              coverage_t want;
              want = expect_q[0].once.exists(k) ? expect_q[0].once[k] : '0;
              if ((seen_once[k] & ~want) != '0) begin
                fail($sformatf("mesh covers outside its outline at quad %0d,%0d", k / 256, k % 256
                     ));
              end
            end
          end
        end
        void'(expect_q.pop_front());
      end else if (hiz_format != "" && beat.lane_valid == '0) begin
        tri_beats++;
      end else begin
        expected_tri record;
        tri_beats++;
        if (first_tri_cycle < 0) first_tri_cycle = cycle;
        last_tri_cycle = cycle;
        if (expect_q[0].kind != EXP_TRI) begin
          fail($sformatf(
               "quads of draw %0d where kind %0d is expected", beat.draw_id, expect_q[0].kind));
        end else begin
          record = expect_q[0].record;
          if (beat.handle != record.handle || beat.front_facing != record.front_facing || beat.slot != record.slot ||
              beat.draw_id != record.draw_id) begin
            fail($sformatf(
                 "beat fields of draw %0d differ (expected draw %0d)", beat.draw_id, record.draw_id
                 ));
          end
          if (beat.lane_valid == '0) fail("triangle beat without quads");
          for (int l = 0; l < LANES; l++) begin
            if (beat.lane_valid[l]) begin
              fsn_quad_t q;
              int key;
              q   = beat.quad[l];
              key = key_of(q.quad_x, q.quad_y);
              quads_out++;
              if (LANES == 4 && {q.quad_y[0], q.quad_x[0]} != 2'(l)) fail("quad on the wrong lane");
              if (!record.coverage.exists(key)) begin
                fail($sformatf(
                     "unexpected quad %0d,%0d cov %h of draw %0d",
                     q.quad_x,
                     q.quad_y,
                     q.coverage,
                     record.draw_id
                     ));
              end else begin
                checked_quads++;
                if (q.coverage != record.coverage[key]) begin
                  fail($sformatf(
                       "coverage of quad %0d,%0d draw %0d: %h, expected %h",
                       q.quad_x,
                       q.quad_y,
                       record.draw_id,
                       q.coverage,
                       record.coverage[key]
                       ));
                end
                for (int s = 0; s < QUAD_SAMPLES; s++) begin
                  if (q.depth[s] != record.depth[key][s]) begin
                    fail($sformatf(
                         "depth %0d of quad %0d,%0d draw %0d: %h, expected %h",
                         s,
                         q.quad_x,
                         q.quad_y,
                         record.draw_id,
                         q.depth[s],
                         record.depth[key][s]
                         ));
                  end
                end
                for (int p = 0; p < 4; p++) begin
                  if (q.interp[p].inv_w != record.interp[key][p][0] || q.interp[p].bary_w[0] != record.interp[key][p][1] ||
                      q.interp[p].bary_w[1] != record.interp[key][p][2]) begin
                    fail($sformatf(
                         "interpolants of pixel %0d quad %0d,%0d draw %0d: %h %h %h, expected %h %h %h",
                         p,
                         q.quad_x,
                         q.quad_y,
                         record.draw_id,
                         q.interp[p].inv_w,
                         q.interp[p].bary_w[0],
                         q.interp[p].bary_w[1],
                         record.interp[key][p][0],
                         record.interp[key][p][1],
                         record.interp[key][p][2]
                         ));
                  end
                end
                record.coverage.delete(key);
              end
              if (seen_once.exists(key) && (seen_once[key] & q.coverage) != '0) begin
                if (pass_mode == "rect" || pass_mode == "fan") begin
                  fail($sformatf("sample covered twice in quad %0d,%0d", q.quad_x, q.quad_y));
                end
              end
              seen_once[key] = (seen_once.exists(key) ? seen_once[key] : '0) | q.coverage;
            end
          end
          if (record.coverage.size() == 0) void'(expect_q.pop_front());
        end
      end
    end
  end

  // directed tightening case: the test plays the depth unit
  string direct_case;
  bit direct;
  int direct_emitted[int];
  int direct_count[LANES][2*Blocks];

  always @(posedge clk) begin
    if (rst_n && direct && beat_valid && beat_ready && beat.kind == RITEM_TRIANGLE) begin
      for (int l = 0; l < LANES; l++) begin
        if (beat.lane_valid[l]) begin
          int block;
          block = {
            beat.tile.buffer,
            beat.quad[l].quad_y[$bits(beat.quad[l].quad_y)-1-:BlockSideW],
            beat.quad[l].quad_x[$bits(beat.quad[l].quad_x)-1-:BlockSideW]
          };
          direct_emitted[beat.draw_id] = direct_emitted.exists(beat.draw_id) ?
              direct_emitted[beat.draw_id] + 1 : 1;
          if (beat.hiz_loosen) direct_count[l][block]++;
        end
      end
    end
  end

  function automatic fsn_render_item_t full_tile(fsn_tile_t tile, logic [31:0] z, int slot,
                                                 int draw);
    fsn_render_item_t it;
    int reach;
    reach = 3 * CFG.tile_size * 256;
    it = '0;
    it.kind = RITEM_TRIANGLE;
    it.tile = tile;
    it.triangle.kind = ITEM_TRIANGLE;
    it.triangle.vertex[1].x = fix_t'(reach);
    it.triangle.vertex[2].y = fix_t'(reach);
    for (int v = 0; v < 3; v++) begin
      it.triangle.vertex[v].z = z;
      it.triangle.vertex[v].inv_w = 32'h3f80_0000;
      it.triangle.handle[v] = 32'(v);
    end
    it.triangle.front_facing = 1'b1;
    it.triangle.slot = slot_t'(slot);
    it.triangle.draw_id = draw_id_t'(draw);
    return it;
  endfunction

  // fixed-point value of a binary32 depth in [2^-25, 1]
  function automatic zfix_t f32_fix(logic [31:0] value);
    return zfix_t'({1'b1, value[22:0]}) << (value[30:23] - 102);
  endfunction

  task automatic send_item(fsn_render_item_t it);
    item_valid <= 1'b1;
    item <= it;
    @(posedge clk);
    while (!item_ready) @(posedge clk);
    item_valid <= 1'b0;
  endtask

  task automatic settle();
    int held;
    held = 0;
    do begin
      @(posedge clk);
      held++;
      if (held > Watchdog) $fatal(1, "watchdog: rasterizer not idle");
    end while (!(setup_status.idle && rast_status.idle && !beat_valid));
    // event counts leave the rasterizer a cycle after their beat
    repeat (2) @(posedge clk);
  endtask

  // one tightening per lane and block, with the given counts and stored value
  task automatic send_tightening(int counts[LANES][2*Blocks], logic [31:0] value, bit float_format);
    zfix_t low;
    zfix_t high;
    value_bound(value, float_format, low, high);
    for (int b = 0; b < Blocks; b++) begin
      for (int l = 0; l < LANES; l++) begin
        tighten_valid[l] <= 1'b1;
        tighten[l] <= '{
            buffer: 1'b0,
            parity: 1'b1,
            block: b[2*BlockSideW-1:0],
            count: HIZ_COUNT_W'(counts[l][b]),
            low: low,
            high: high
        };
      end
      @(posedge clk);
    end
    tighten_valid <= '0;
  endtask

  // Draw 1 (LESS, 0.5) and draw 2 (ALWAYS, 0.9) cover the tile. The tightening to 0.5 is
  // numbered before draw 2 and must be dropped, so draw 3 (LESS, 0.7) stays visible. A
  // tightening to 0.7 numbered after draw 3 must apply, so draw 4 (LESS, 0.8) is rejected.
  task automatic run_tighten();
    bit float_format;
    fsn_tile_t tile;
    fsn_render_item_t marker;
    int quads;
    int earlier[LANES][2*Blocks];
    int rejected;
    float_format = (hiz_format == "d32f");
    quads = (CFG.tile_size / 2) * (CFG.tile_size / 2);
    direct = 1'b1;
    ignore_beats = 1'b1;
    stall_percent = seed_stall_percent;
    pass.width = (PIXEL_W + 1)'(CFG.tile_size);
    pass.height = (PIXEL_W + 1)'(CFG.tile_size);
    pass.depth_format = float_format ? DEPTH_D32F : DEPTH_D24S8;
    pass.depth_clear = float_format ? 32'h3f80_0000 : 32'h00ff_ffff;
    for (int k = 0; k < STATE_SETS; k++) begin
      rstate[k].viewport_rect = '{x0: 0, y0: 0, x1: CFG.tile_size, y1: CFG.tile_size};
      rstate[k].depth = '{
          enable: 1'b1,
          write: 1'b1,
          func: (k == 1) ? CMP_ALWAYS : CMP_LESS,
          early_enable: 1'b1,
          hiz_enable: 1'b1
      };
    end
    foreach (direct_count[l, b]) direct_count[l][b] = 0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);

    tile = '0;
    marker = '0;
    marker.kind = RITEM_TILE_START;
    marker.tile = tile;
    send_item(marker);
    send_item(full_tile(tile, 32'h3f00_0000, 0, 1));
    settle();
    earlier = direct_count;
    send_item(full_tile(tile, 32'h3f66_6666, 1, 2));
    settle();
    send_tightening(earlier, to_depth(zfix_t'(1) << 47, float_format), float_format);
    send_item(full_tile(tile, 32'h3f33_3333, 0, 3));
    settle();
    send_tightening(direct_count, to_depth(f32_fix(32'h3f33_3333), float_format), float_format);
    rejected = hiz_counted;
    send_item(full_tile(tile, 32'h3f4c_cccd, 0, 4));
    settle();
    rejected = hiz_counted - rejected;
    marker.kind = RITEM_TILE_END;
    send_item(marker);
    settle();

    for (int d = 1; d <= 3; d++) begin
      int got;
      got = direct_emitted.exists(d) ? direct_emitted[d] : 0;
      if (got != quads) fail($sformatf("draw %0d: %0d of %0d quads emitted", d, got, quads));
    end
    if (direct_emitted.exists(4)) fail($sformatf("draw 4: %0d quads emitted", direct_emitted[4]));
    if (rejected != quads)
      fail($sformatf("draw 4: hiz_reject counted %0d of %0d", rejected, quads));
    if (errors != 0) $fatal(1, "%0d errors", errors);
    $display("PASS %s", name);
  endtask

  // output stalls
  always @(posedge clk) begin
    beat_ready <= ($urandom_range(99) >= stall_percent);
  end

  int seed_stall_percent;

  initial begin
    int seed_stall;
    item_valid = 1'b0;
    item = '0;
    ctrl = '0;
    pass = '0;
    rstate = '0;
    beat_ready = 1'b0;
    errors = 0;
    cycle = 0;
    last_progress = 0;
    if (!$value$plusargs("name=%s", name)) name = "raster";
    if (!$value$plusargs("vectors=%s", path)) path = "vectors.txt";
    if (!$value$plusargs("stall=%d", seed_stall)) seed_stall = 30;
    seed_stall_percent = seed_stall;
    if (!$value$plusargs("gap=%d", gap_percent)) gap_percent = 20;
    if (!$value$plusargs("disturb=%s", disturb)) disturb = "";
    if (!$value$plusargs("hiz=%s", hiz_format)) hiz_format = "";
    if (!$value$plusargs("hiz_clear=%h", hiz_clear)) hiz_clear = 32'h0080_0000;
    tighten_valid = '0;
    tighten = '0;
    hiz_expected = 0;
    hiz_counted = 0;
    foreach (hiz_by_func[f]) hiz_by_func[f] = 0;
    if (!$value$plusargs("case=%s", direct_case)) direct_case = "";
    if (direct_case == "tighten") begin
      run_tighten();
      $finish;
    end
    ignore_beats = 1'b0;
    read_vectors();

    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
    if (item_ready || setup_ready) fail("ready in the first cycle after reset");

    foreach (passes[p]) begin
      int tris;
      bit rate;
      if (p == 0 && disturb != "") begin
        pass.width = (PIXEL_W + 1)'(passes[p].width);
        pass.height = (PIXEL_W + 1)'(passes[p].height);
        rstate = passes[p].states;
        stall_percent = seed_stall;
        disturb_pass(p);
        $display("pass 0 (%0d x %0d): %s after %0d of %0d items", passes[p].width,
                 passes[p].height, disturb, sent, pass_items[p].size());
        continue;
      end
      rate = (passes[p].mode == "rate_tri" || passes[p].mode == "rate_quad" ||
              passes[p].mode == "rate_full");
      stall_percent = rate ? 0 : seed_stall;
      pass_mode = passes[p].mode;
      pass.width = (PIXEL_W + 1)'(passes[p].width);
      pass.height = (PIXEL_W + 1)'(passes[p].height);
      rstate = passes[p].states;
      if (hiz_format != "") begin
        pass.depth_format = (hiz_format == "d32f") ? DEPTH_D32F : DEPTH_D24S8;
        pass.depth_clear = hiz_clear;
        rstate = hiz_states(passes[p].states);
        hiz_filter(p);
      end
      foreach (pass_expect[p][k]) expect_q.push_back(pass_expect[p][k]);
      first_tri_cycle = -1;
      tri_beats = 0;
      quads_out = 0;
      drive_pass(p, rate ? 0 : gap_percent);
      while (expect_q.size() != 0) begin
        @(posedge clk);
        if (cycle - last_progress > Watchdog)
          $fatal(1, "watchdog: no beat for %0d cycles", Watchdog);
      end
      repeat (3) @(posedge clk);
      if (!setup_status.idle || !rast_status.idle) fail("not idle after the pass");
      if (passes[p].mode == "rate_tri") begin
        $display(
            "RATE %s triangles per clock, one covered quad each: %0d triangles in %0d cycles = %0.3f",
            name, pass_tris[p], last_tri_cycle - first_tri_cycle + 1,
            real'(pass_tris[p]) / real'(last_tri_cycle - first_tri_cycle + 1));
      end
      if (passes[p].mode == "rate_quad") begin
        $display(
            "RATE %s quads per clock, tile-sized triangle pairs: %0d quads in %0d cycles = %0.3f",
            name, quads_out, last_tri_cycle - first_tri_cycle + 1,
            real'(quads_out) / real'(last_tri_cycle - first_tri_cycle + 1));
      end
      if (passes[p].mode == "rate_full") begin
        $display(
            "RATE %s quads per clock, triangles covering whole tiles: %0d quads in %0d cycles = %0.3f",
            name, quads_out, last_tri_cycle - first_tri_cycle + 1,
            real'(quads_out) / real'(last_tri_cycle - first_tri_cycle + 1));
      end
      $display("pass %0d (%0d x %0d, %s): %0d triangles, %0d quads checked", p, passes[p].width,
               passes[p].height, passes[p].mode, pass_tris[p], quads_out);
    end

    if (hiz_format != "") begin
      if (hiz_counted != hiz_expected)
        fail($sformatf(
             "hiz_reject counted %0d, %0d quads rejected by the rule", hiz_counted, hiz_expected));
      foreach (hiz_by_func[f]) begin
        fsn_cmp_e func;
        func = fsn_cmp_e'(f);
        $display("HIZ %s %s rejected %0d", name, func.name(), hiz_by_func[f]);
      end
      if (hiz_by_func[CMP_LESS] == 0 || hiz_by_func[CMP_GREATER] == 0 || hiz_by_func[CMP_EQUAL] == 0)
        fail("a compare function had no rejected quad");
    end
    if (events_quads != checked_quads)
      fail($sformatf("quads_rasterized counted %0d, %0d quads checked", events_quads, checked_quads
           ));
    if (checked_quads == 0) fail("no quad was checked");
    if (errors != 0) $fatal(1, "%0d errors", errors);
    $display("PASS %s", name);
    $finish;
  end

endmodule
