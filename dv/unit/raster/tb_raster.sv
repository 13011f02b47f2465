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
      .setup_t(fsn_setup_t)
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

  // output stalls
  always @(posedge clk) begin
    beat_ready <= ($urandom_range(99) >= stall_percent);
  end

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
    if (!$value$plusargs("gap=%d", gap_percent)) gap_percent = 20;
    if (!$value$plusargs("disturb=%s", disturb)) disturb = "";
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

    if (events_quads != checked_quads)
      fail($sformatf("quads_rasterized counted %0d, %0d quads checked", events_quads, checked_quads
           ));
    if (checked_quads == 0) fail("no quad was checked");
    if (errors != 0) $fatal(1, "%0d errors", errors);
    $display("PASS %s", name);
    $finish;
  end

endmodule
