module bin_tb;
  import fsn_pkg::*;

`ifdef TB_SMALL
  localparam fsn_cfg_t CFG = FSN_CFG_SMALL;
`else
  localparam fsn_cfg_t CFG = FSN_CFG_LARGE;
`endif
  localparam int T = CFG.tile_size;
  localparam longint unsigned PoolBase = 64'h10_0000_0000;
  localparam longint unsigned HeaderBase = 64'h20_0000_0000;
  localparam int SampleLow = 32;
  localparam int SampleHigh = 224;

  typedef struct {
    int id;
    fsn_tri_t shape;
  } sent_t;

  typedef struct {
    int id;
    int tile;
  } event_t;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1 clk = ~clk;

  // design
  logic triangle_valid;
  fsn_tri_t triangle;
  logic triangle_ready;
  fsn_state_t [STATE_SETS-1:0] state;
  fsn_pass_t pass;
  fsn_ctrl_t ctrl;
  logic slot_release_valid;
  slot_t slot_release;
  logic slot_fill_valid = 1'b0;
  slot_t slot_fill = '0;
  logic pbm_req_valid;
  fsn_bin_req_t pbm_req;
  logic pbm_req_ready;
  logic pbm_rsp_valid;
  fsn_pbm_rsp_t pbm_rsp;
  logic pbm_rsp_ready;
  logic rd_req_valid;
  fsn_mem_req_t rd_req;
  logic rd_req_ready;
  logic rd_data_valid;
  fsn_mem_rdata_t rd_data;
  logic rd_data_ready;
  logic [1:0] wr_req_valid;
  fsn_mem_req_t [1:0] wr_req;
  logic [1:0] wr_req_ready;
  logic [1:0] wr_data_valid;
  fsn_mem_wdata_t [1:0] wr_data;
  logic [1:0] wr_data_ready;
  logic [1:0] wr_rsp_valid;
  fsn_mem_wrsp_t [1:0] wr_rsp;
  logic [1:0] wr_rsp_ready;
  logic bin_err_valid;
  fsn_err_t bin_err;
  logic pbm_err_valid;
  fsn_err_t pbm_err;
  fsn_events_t bin_events;
  fsn_events_t pbm_events;
  fsn_status_t bin_status;
  fsn_status_t pbm_status;

  fsn_bin #(
      .CFG(CFG)
  ) u_bin (
      .clk_i(clk),
      .rst_ni(rst_n),
      .triangle_valid_i(triangle_valid),
      .triangle_i(triangle),
      .triangle_ready_o(triangle_ready),
      .state_i(state),
      .pass_i(pass),
      .ctrl_i(ctrl),
      .slot_release_valid_o(slot_release_valid),
      .slot_release_o(slot_release),
      .pbm_req_valid_o(pbm_req_valid),
      .pbm_req_o(pbm_req),
      .pbm_req_ready_i(pbm_req_ready),
      .pbm_rsp_valid_i(pbm_rsp_valid),
      .pbm_rsp_i(pbm_rsp),
      .pbm_rsp_ready_o(pbm_rsp_ready),
      .rd_req_valid_o(rd_req_valid),
      .rd_req_o(rd_req),
      .rd_req_ready_i(rd_req_ready),
      .rd_data_valid_i(rd_data_valid),
      .rd_data_i(rd_data),
      .rd_data_ready_o(rd_data_ready),
      .wr_req_valid_o(wr_req_valid[0]),
      .wr_req_o(wr_req[0]),
      .wr_req_ready_i(wr_req_ready[0]),
      .wr_data_valid_o(wr_data_valid[0]),
      .wr_data_o(wr_data[0]),
      .wr_data_ready_i(wr_data_ready[0]),
      .wr_rsp_valid_i(wr_rsp_valid[0]),
      .wr_rsp_i(wr_rsp[0]),
      .wr_rsp_ready_o(wr_rsp_ready[0]),
      .err_valid_o(bin_err_valid),
      .err_o(bin_err),
      .events_o(bin_events),
      .status_o(bin_status)
  );

  fsn_pbm #(
      .CFG(CFG)
  ) u_pbm (
      .clk_i(clk),
      .rst_ni(rst_n),
      .pbm_req_valid_i(pbm_req_valid),
      .pbm_req_i(pbm_req),
      .pbm_req_ready_o(pbm_req_ready),
      .pbm_rsp_valid_o(pbm_rsp_valid),
      .pbm_rsp_o(pbm_rsp),
      .pbm_rsp_ready_i(pbm_rsp_ready),
      .state_i(state),
      .slot_fill_valid_i(slot_fill_valid),
      .slot_fill_i(slot_fill),
      .pass_i(pass),
      .ctrl_i(ctrl),
      .wr_req_valid_o(wr_req_valid[1]),
      .wr_req_o(wr_req[1]),
      .wr_req_ready_i(wr_req_ready[1]),
      .wr_data_valid_o(wr_data_valid[1]),
      .wr_data_o(wr_data[1]),
      .wr_data_ready_i(wr_data_ready[1]),
      .wr_rsp_valid_i(wr_rsp_valid[1]),
      .wr_rsp_i(wr_rsp[1]),
      .wr_rsp_ready_o(wr_rsp_ready[1]),
      .err_valid_o(pbm_err_valid),
      .err_o(pbm_err),
      .events_o(pbm_events),
      .status_o(pbm_status)
  );

`ifdef BIN_THROUGH_AXI
  `define BIN_MEMORY bin_axi_mem #(.CFG(CFG))
`else
  `define BIN_MEMORY bin_mem
`endif
  `BIN_MEMORY u_mem (
      .clk_i(clk),
      .rst_ni(rst_n),
      .rd_req_valid_i(rd_req_valid),
      .rd_req_i(rd_req),
      .rd_req_ready_o(rd_req_ready),
      .rd_data_valid_o(rd_data_valid),
      .rd_data_o(rd_data),
      .rd_data_ready_i(rd_data_ready),
      .wr_req_valid_i(wr_req_valid),
      .wr_req_i(wr_req),
      .wr_req_ready_o(wr_req_ready),
      .wr_data_valid_i(wr_data_valid),
      .wr_data_i(wr_data),
      .wr_data_ready_o(wr_data_ready),
      .wr_rsp_valid_o(wr_rsp_valid),
      .wr_rsp_o(wr_rsp),
      .wr_rsp_ready_i(wr_rsp_ready)
  );

  // test state
  string test_name;
  int errors = 0;
  int width;
  int height;
  int tiles_x;
  int tiles_y;
  int pool_chunks;
  int epoch;
  int first_epoch;
  fsn_tri_t items[$];
  sent_t sent[$];
  int next_id = 0;
  int expected[int][$];
  event_t events[$];
  int walk_start[int];
  int valid_percent = 100;
  longint cycle = 0;
  longint first_accept = -1;
  longint last_accept = -1;
  int accepted_triangles = 0;
  int releases[STATE_SETS];
  int draw_ends[STATE_SETS];
  fsn_err_t errs[$];
  bit preload_spilled[int];
  int preload_epoch[int];
  int chunk_kind[int];
  int progress[int];
  bit spilled_tiles[int];
  bit in_partial = 0;

  // Slots taken as the front end takes them: a draw gets the lowest free slot but the current
  // one, and its state is written there just before its first item, so a slot gets a later
  // draw's state as soon as the binner has released it.
  bit own_slots = 0;
  fsn_state_t draw_state[int];
  int slot_draws[STATE_SETS];
  int current_draw = -1;
  int current_slot = -1;
  int fills_on_record = 0;

  logic triangle_ready_sampled = 1'b0;
  longint capped_cycles[2];
  longint stalled_cycles = 0;

  always @(posedge clk) begin
    cycle++;
    for (int w = 0; w < 2; w++) begin
      if (u_mem.outstanding_writes(w) >= u_mem.write_cap) capped_cycles[w]++;
    end
    if (triangle_valid && !triangle_ready) stalled_cycles++;
  end

  function automatic int free_slot();
    for (int s = 0; s < STATE_SETS; s++) begin
      if (s != current_slot && slot_draws[s] == releases[s]) return s;
    end
    return -1;
  endfunction

  // triangle driver
  always @(negedge clk) begin
    slot_fill_valid <= 1'b0;
    if (!rst_n) begin
      triangle_valid <= 1'b0;
    end else if (!triangle_valid || triangle_ready_sampled) begin
      if (items.size() != 0 && $urandom_range(99) < valid_percent) begin
        automatic fsn_tri_t next = items[0];
        automatic bit ready = 1;
        if (own_slots && int'(next.draw_id) != current_draw && next.kind != ITEM_PASS_END) begin
          automatic int s = free_slot();
          if (s < 0) begin
            ready = 0;
          end else begin
            if (u_pbm.record_valid_q && u_pbm.record_slot_q == slot_t'(s)) fills_on_record++;
            state[s] = draw_state[int'(next.draw_id)];
            slot_fill_valid <= 1'b1;
            slot_fill <= slot_t'(s);
            slot_draws[s]++;
            current_slot = s;
            current_draw = int'(next.draw_id);
          end
        end
        if (own_slots && next.kind != ITEM_PASS_END) next.slot = slot_t'(current_slot);
        triangle_valid <= ready;
        triangle <= next;
      end else begin
        triangle_valid <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    triangle_ready_sampled <= 1'b0;
    if (rst_n && triangle_valid && triangle_ready) begin
      triangle_ready_sampled <= 1'b1;
      void'(items.pop_front());
      if (in_partial && !ctrl.abort) begin
        $error("an item was taken between an overflow and the pool release");
        errors++;
      end
      if (triangle.kind == ITEM_TRIANGLE) begin
        if (first_accept < 0) first_accept = cycle;
        last_accept = cycle;
        accepted_triangles++;
      end
      if (triangle.kind == ITEM_DRAW_END) draw_ends[triangle.slot]++;
    end
    if (rst_n && slot_release_valid) begin
      releases[slot_release]++;
    end
    if (rst_n && bin_err_valid) errs.push_back(bin_err);
    if (rst_n && pbm_err_valid) begin
      $error("unexpected error from the manager");
      errors++;
    end
  end

  function automatic fsn_render_state_t render_of(fsn_tri_t shape);
    if (own_slots) return draw_state[int'(shape.draw_id)].render;
    return state[shape.slot].render;
  endfunction

  // reference model of tile overlap, from the binning rules
  function automatic longint floor_div(longint value, longint divisor);
    longint q = value / divisor;
    if ((value % divisor) != 0 && value < 0) q = q - 1;
    return q;
  endfunction

  function automatic void reference_tiles(fsn_tri_t shape, output int tiles[$], output int start);
    longint x[3];
    longint y[3];
    longint area;
    longint sign;
    longint grid = 256 * T;
    longint cx0, cy0, cx1, cy1;
    longint tx0, tx1, ty0, ty1;
    fsn_render_state_t render = render_of(shape);
    tiles.delete();
    start = -1;
    for (int i = 0; i < 3; i++) begin
      x[i] = longint'(shape.vertex[i].x);
      y[i] = longint'(shape.vertex[i].y);
    end
    area = (x[1] - x[0]) * (y[2] - y[0]) - (x[2] - x[0]) * (y[1] - y[0]);
    if (area == 0) return;
    sign = (area > 0) ? 1 : -1;
    cx0  = render.viewport_rect.x0;
    cy0  = render.viewport_rect.y0;
    cx1  = render.viewport_rect.x1;
    cy1  = render.viewport_rect.y1;
    if (width < cx1) cx1 = width;
    if (height < cy1) cy1 = height;
    if (render.scissor_enable) begin
      if (render.scissor.x0 > cx0) cx0 = render.scissor.x0;
      if (render.scissor.y0 > cy0) cy0 = render.scissor.y0;
      if (render.scissor.x1 < cx1) cx1 = render.scissor.x1;
      if (render.scissor.y1 < cy1) cy1 = render.scissor.y1;
    end
    if (cx1 <= cx0 || cy1 <= cy0) return;
    tx0 = floor_div(min3(x) + 31, grid);
    tx1 = floor_div(max3(x) - 32, grid);
    ty0 = floor_div(min3(y) + 31, grid);
    ty1 = floor_div(max3(y) - 32, grid);
    if (cx0 / T > tx0) tx0 = cx0 / T;
    if (cy0 / T > ty0) ty0 = cy0 / T;
    if ((cx1 - 1) / T < tx1) tx1 = (cx1 - 1) / T;
    if ((cy1 - 1) / T < ty1) ty1 = (cy1 - 1) / T;
    if (tx0 > tx1 || ty0 > ty1) return;
    start = int'(ty0 * tiles_x + tx0);
    for (longint ty = ty0; ty <= ty1; ty++) begin
      for (longint tx = tx0; tx <= tx1; tx++) begin
        bit listed = 1;
        for (int i = 0; i < 3; i++) begin
          longint dx = x[(i+1)%3] - x[i];
          longint dy = y[(i+1)%3] - y[i];
          longint best = -(64'sd1 << 62);
          for (int corner = 0; corner < 4; corner++) begin
            longint px = tx * grid + ((corner & 1) ? SampleHigh + grid - 256 : SampleLow);
            longint py = ty * grid + ((corner & 2) ? SampleHigh + grid - 256 : SampleLow);
            longint value = sign * (dx * (py - y[i]) - dy * (px - x[i]));
            if (value > best) best = value;
          end
          if (best < 0) listed = 0;
        end
        if (listed) tiles.push_back(int'(ty * tiles_x + tx));
      end
    end
  endfunction

  function automatic longint min3(longint v[3]);
    longint m = v[0];
    if (v[1] < m) m = v[1];
    if (v[2] < m) m = v[2];
    return m;
  endfunction

  function automatic longint max3(longint v[3]);
    longint m = v[0];
    if (v[1] > m) m = v[1];
    if (v[2] > m) m = v[2];
    return m;
  endfunction

  // stimulus
  typedef struct {
    longint x;
    longint y;
    logic [31:0] z;
    logic [31:0] inv_w;
    logic [31:0] handle;
    logic [31:0] bary0;
    logic [31:0] bary1;
  } vertex_t;

  function automatic vertex_t new_vertex(longint x, longint y, bit clipped);
    vertex_t v;
    v.x = x;
    v.y = y;
    v.z = $urandom();
    v.inv_w = $urandom();
    v.handle = $urandom();
    v.bary0 = clipped ? ($urandom() & 32'h3f7f_ffff) : 32'd0;
    v.bary1 = clipped ? ($urandom() & 32'h3f7f_ffff) : 32'd0;
    return v;
  endfunction

  function automatic void add_triangle(vertex_t a, vertex_t b, vertex_t c, int slot, int draw,
                                       bit clipped);
    fsn_tri_t shape = '0;
    sent_t record;
    vertex_t v[3];
    v[0] = a;
    v[1] = b;
    v[2] = c;
    shape.kind = ITEM_TRIANGLE;
    for (int k = 0; k < 3; k++) begin
      shape.vertex[k].x = fix_t'(v[k].x);
      shape.vertex[k].y = fix_t'(v[k].y);
      shape.vertex[k].z = v[k].z;
      shape.vertex[k].inv_w = v[k].inv_w;
      shape.handle[k] = v[k].handle;
      if (clipped) begin
        shape.vertex[k].bary[0] = v[k].bary0;
        shape.vertex[k].bary[1] = v[k].bary1;
      end else begin
        shape.vertex[k].bary[0] = (k == 1) ? 32'h3f80_0000 : 32'd0;
        shape.vertex[k].bary[1] = (k == 2) ? 32'h3f80_0000 : 32'd0;
      end
    end
    shape.front_facing = $urandom_range(1);
    shape.clipped = clipped;
    shape.slot = slot_t'(slot);
    shape.draw_id = draw_id_t'(draw);
    items.push_back(shape);
    record.id = next_id++;
    record.shape = shape;
    sent.push_back(record);
  endfunction

  function automatic void add_marker(fsn_item_e kind, int slot, int draw);
    fsn_tri_t shape = '0;
    shape.kind = kind;
    shape.slot = slot_t'(slot);
    shape.draw_id = draw_id_t'(draw);
    items.push_back(shape);
  endfunction

  function automatic void random_states(bit clamps);
    for (int s = 0; s < STATE_SETS; s++) begin
      fsn_state_t st;
      st = '0;
      st.render.blend.constant[0] = $urandom();
      st.render.blend.constant[3] = $urandom();
      st.render.depth.func = fsn_cmp_e'($urandom_range(7));
      st.render.stencil.front.ref_value = $urandom();
      st.render.flags.may_discard = $urandom_range(1);
      st.render.viewport_rect.x0 = 0;
      st.render.viewport_rect.y0 = 0;
      st.render.viewport_rect.x1 = 14'(width);
      st.render.viewport_rect.y1 = 14'(height);
      if (clamps && s >= 2) begin
        st.render.viewport_rect.x0 = 14'($urandom_range(width / 2));
        st.render.viewport_rect.y0 = 14'($urandom_range(height / 2));
        st.render.viewport_rect.x1 = 14'($urandom_range(width, width / 2));
        st.render.viewport_rect.y1 = 14'($urandom_range(height, height / 2));
        if (s == 7) st.render.viewport_rect.x1 = 14'(8192);
      end
      if (clamps && s >= 4) begin
        st.render.scissor_enable = 1'b1;
        st.render.scissor.x0 = 14'($urandom_range(width / 2));
        st.render.scissor.y0 = 14'($urandom_range(height / 2));
        st.render.scissor.x1 = 14'($urandom_range(width));
        st.render.scissor.y1 = 14'($urandom_range(height));
      end
      state[s] = st;
    end
  endfunction

  // a mix of sizes, with some degenerate and some clipped triangles
  function automatic void random_triangles(int count, int draws, int max_size, bit odd_ok);
    int per_draw = (count + draws - 1) / draws;
    int done = 0;
    for (int d = 0; d < draws && done < count; d++) begin
      int slot = $urandom_range(STATE_SETS - 1);
      int draw = $urandom_range(65535);
      for (int k = 0; k < per_draw && done < count; k++) begin
        longint size = 256 * (1 + $urandom_range(max_size));
        longint cx = $urandom_range(256 * (width + 64)) - 256 * 32;
        longint cy = $urandom_range(256 * (height + 64)) - 256 * 32;
        bit clipped = odd_ok && ($urandom_range(9) == 0);
        vertex_t v[3];
        for (int i = 0; i < 3; i++) begin
          longint vx = cx + longint'($urandom_range(2 * size)) - size;
          longint vy = cy + longint'($urandom_range(2 * size)) - size;
          v[i] = new_vertex(vx, vy, clipped);
        end
        if (odd_ok && $urandom_range(19) == 0) v[2] = v[1];
        add_triangle(v[0], v[1], v[2], slot, draw, clipped);
        if (odd_ok && $urandom_range(3) == 0 && k + 1 < per_draw && done + 1 < count) begin
          vertex_t extra = new_vertex(
              cx + longint'($urandom_range(
                  2 * size
              )) - size,
              cy + longint'($urandom_range(
                  2 * size
              )) - size,
              clipped
          );
          // a clipped neighbour may share a position with other barycentrics
          if (clipped && $urandom_range(1)) v[1].bary0 = v[1].bary0 ^ 32'h0000_0100;
          add_triangle(v[2], v[1], extra, slot, draw, clipped);
          k++;
          done++;
        end
        done++;
      end
      add_marker(ITEM_DRAW_END, slot, draw);
    end
  endfunction

  // a strip along one tile row, one new vertex a triangle, every triangle inside one tile
  // steps vertex columns a tile give 2 * steps triangles a tile visit
  function automatic void strip_row(int row, int draw, int steps = 1);
    longint grid = 256 * T;
    longint step = grid / steps;
    int slot = draw % STATE_SETS;
    vertex_t top = new_vertex(0, row * grid, 0);
    vertex_t bottom = new_vertex(0, (row + 1) * grid, 0);
    for (int c = 0; c < tiles_x * steps; c++) begin
      vertex_t next_top = new_vertex((c + 1) * step, row * grid, 0);
      vertex_t next_bottom = new_vertex((c + 1) * step, (row + 1) * grid, 0);
      add_triangle(top, bottom, next_top, slot, draw, 0);
      add_triangle(bottom, next_top, next_bottom, slot, draw, 0);
      top = next_top;
      bottom = next_bottom;
    end
    add_marker(ITEM_DRAW_END, slot, draw);
  endfunction

  // expected lists and the order of entries
  function automatic void build_expected();
    expected.delete();
    progress.delete();
    events.delete();
    walk_start.delete();
    foreach (sent[k]) begin
      int tiles [$];
      int start;
      reference_tiles(sent[k].shape, tiles, start);
      if ($test$plusargs("trace"))
        $display(
            "MODEL %0d start %0d tiles %p v %0d %0d %0d %0d %0d %0d slot %0d",
            k,
            start,
            tiles,
            sent[k].shape.vertex[0].x,
            sent[k].shape.vertex[0].y,
            sent[k].shape.vertex[1].x,
            sent[k].shape.vertex[1].y,
            sent[k].shape.vertex[2].x,
            sent[k].shape.vertex[2].y,
            sent[k].shape.slot
        );
      walk_start[sent[k].id] = start;
      foreach (tiles[j]) begin
        event_t e;
        expected[tiles[j]].push_back(sent[k].id);
        e.id   = sent[k].id;
        e.tile = tiles[j];
        events.push_back(e);
      end
    end
  endfunction

  // memory access for the decoder
  function automatic longint unsigned read_bytes(longint unsigned addr, int bytes);
    longint unsigned value = 0;
    for (int b = bytes - 1; b >= 0; b--) begin
      value = (value << 8) | (u_mem.mem.exists(addr + b) ? u_mem.mem[addr+b] : 0);
    end
    return value;
  endfunction

  function automatic bit pointer_ok(longint unsigned pointer, string what);
    if (pointer >= 256 * pool_chunks) begin
      $error("%s pointer %0d outside the pool of %0d chunks", what, pointer, pool_chunks);
      errors++;
      return 0;
    end
    return 1;
  endfunction

  function automatic void own_chunk(longint unsigned pointer, int kind, string what);
    int chunk = int'(pointer >> 8);
    if (chunk_kind.exists(chunk) && chunk_kind[chunk] != kind) begin
      $error("chunk %0d holds both segments and blocks (%s)", chunk, what);
      errors++;
    end
    chunk_kind[chunk] = kind;
  endfunction

  // the most vertex records of a decoded block, without and with barycentrics
  int most_vertices[2];

  // one triangle of a block against the triangle that was sent
  function automatic bit triangle_matches(longint unsigned block, int index, fsn_tri_t want);
    longint unsigned base = PoolBase + 16 * block;
    longint unsigned state_pointer = read_bytes(base, 4);
    int triangles = int'(read_bytes(base + 4, 1));
    int vertices = int'(read_bytes(base + 5, 1));
    bit bary = read_bytes(base + 6, 1) & 1;
    int draw = int'(read_bytes(base + 8, 2));
    int stride = bary ? 26 : 18;
    longint unsigned record = read_bytes(base + 16 + 4 * index, 4);
    logic [511:0] render_bits;
    if (index >= triangles || triangles > 32 || vertices > 96) return 0;
    if (((16 * block) & 'hfff) + 144 + stride * vertices > 4096) begin
      $error("block %0d crosses its chunk", block);
      errors++;
    end
    if (int'(read_bytes(base + 10, 2)) != epoch) return 0;
    if (vertices > most_vertices[bary]) most_vertices[bary] = vertices;
    for (int i = triangles; i < 32; i++)
    if (read_bytes(base + 16 + 4 * i, 4) != 0) begin
      $error("block %0d has index record %0d past its %0d triangles", block, i, triangles);
      errors++;
    end
    for (longint unsigned pad = base + 144 + stride * vertices; pad % 16 != 0; pad++)
    if (read_bytes(pad, 1) != 0) begin
      $error("block %0d has %0h in its padding at %0h", block, read_bytes(pad, 1), pad);
      errors++;
    end
    own_chunk(block, 2, "block");
    if (!pointer_ok(state_pointer, "state")) return 0;
    own_chunk(state_pointer, 2, "state");
    for (int b = 0; b < 64; b++)
    render_bits[b*8+:8] = 8'(read_bytes(PoolBase + 16 * state_pointer + b, 1));
    if (render_bits[447:0] != 448'(render_of(want)) || render_bits[511:448] != '0) return 0;
    if (draw != int'(want.draw_id)) return 0;
    if (record[24] != want.front_facing || record[25] != want.clipped) return 0;
    for (int k = 0; k < 3; k++) begin
      int j = int'((record >> (8 * k)) & 'h7f);
      longint unsigned v = base + 144 + stride * j;
      logic [31:0] bary0 = (k == 1) ? 32'h3f80_0000 : 32'd0;
      logic [31:0] bary1 = (k == 2) ? 32'h3f80_0000 : 32'd0;
      if (j >= vertices) return 0;
      if (24'(read_bytes(v, 3)) != want.vertex[k].x) return 0;
      if (24'(read_bytes(v + 3, 3)) != want.vertex[k].y) return 0;
      if (32'(read_bytes(v + 6, 4)) != want.vertex[k].z) return 0;
      if (32'(read_bytes(v + 10, 4)) != want.vertex[k].inv_w) return 0;
      if (32'(read_bytes(v + 14, 4)) != want.handle[k]) return 0;
      if (bary) begin
        bary0 = 32'(read_bytes(v + 18, 4));
        bary1 = 32'(read_bytes(v + 22, 4));
      end
      if (bary0 != want.vertex[k].bary[0] || bary1 != want.vertex[k].bary[1]) return 0;
    end
    return 1;
  endfunction

  // walk every tile list and compare it with the model
  function automatic void decode_and_check(bit truncated, output int matched_events);
    int decoded[int][$];
    int block_of[int];
    int lists = 0;
    int entries = 0;
    int segments = 0;
    chunk_kind.delete();
    matched_events = 0;
    for (int tile = 0; tile < tiles_x * tiles_y; tile++) begin
      longint unsigned header = HeaderBase + 16 * tile;
      longint unsigned head = read_bytes(header, 4);
      longint unsigned tail = read_bytes(header + 4, 4);
      int header_epoch = int'(read_bytes(header + 8, 2));
      int tail_count = int'(read_bytes(header + 10, 1));
      int spilled = int'(read_bytes(header + 11, 1));
      longint unsigned segment = head;
      int chain = 0;
      int base = 0;
      if (progress.exists(tile)) base = progress[tile];
      if (header_epoch != epoch) continue;
      lists++;
      if (preload_epoch.exists(tile) || spilled_tiles.exists(tile)) begin
        bit want = spilled_tiles.exists(
            tile
        ) || (preload_spilled[tile] && preload_epoch[tile] >= first_epoch);
        if (spilled != int'(want)) begin
          $error("tile %0d spilled flag %0d, expected %0d", tile, spilled, want);
          errors++;
        end
      end else if (spilled != 0) begin
        $error("tile %0d spilled flag set", tile);
        errors++;
      end
      if (tail_count < 1 || tail_count > 7) begin
        $error("tile %0d tail count %0d", tile, tail_count);
        errors++;
        continue;
      end
      forever begin
        longint unsigned address;
        int limit;
        if (!pointer_ok(segment, "segment")) break;
        if (segment % 4 != 0) begin
          $error("segment pointer %0d not 64-byte aligned", segment);
          errors++;
          break;
        end
        if (++chain > 64 * pool_chunks) begin
          $error("tile %0d chain longer than the pool", tile);
          errors++;
          break;
        end
        own_chunk(segment, 1, "segment");
        segments++;
        address = PoolBase + 16 * segment;
        limit   = (segment == tail) ? tail_count : int'(read_bytes(address + 62, 1));
        if (limit < 1 || limit > 7) begin
          $error("segment %0d of tile %0d has %0d entries", segment, tile, limit);
          errors++;
          break;
        end
        if (segment != tail && int'(read_bytes(address + 60, 2)) != epoch) begin
          $error("segment %0d of tile %0d has epoch %0d", segment, tile, read_bytes(address + 60, 2
                 ));
          errors++;
        end
        for (int e = 0; e < limit; e++) begin
          longint unsigned block = read_bytes(address + 8 * e, 4);
          longint unsigned mask = read_bytes(address + 8 * e + 4, 4);
          if (mask == 0) continue;
          entries++;
          if (!pointer_ok(block, "block")) continue;
          for (int i = 0; i < 32; i++) begin
            if (mask[i]) begin
              int position = decoded[tile].size() + base;
              if (position >= expected[tile].size()) begin
                $error("tile %0d has more than the %0d expected triangles", tile,
                       expected[tile].size());
                errors++;
              end else if (!triangle_matches(block, i, sent[expected[tile][position]].shape)) begin
                $error("tile %0d triangle %0d differs from sent triangle %0d", tile, position,
                       expected[tile][position]);
                errors++;
              end
              decoded[tile].push_back(position);
            end
          end
        end
        if (segment == tail) break;
        segment = read_bytes(address + 56, 4);
      end
      matched_events += decoded[tile].size();
    end
    foreach (decoded[tile]) begin
      progress[tile] = (progress.exists(tile) ? progress[tile] : 0) + decoded[tile].size();
    end
    if (!truncated) begin
      foreach (expected[tile]) begin
        int have = progress.exists(tile) ? progress[tile] : 0;
        if (have != expected[tile].size()) begin
          $error("tile %0d has %0d triangles over the pass, expected %0d", tile, have,
                 expected[tile].size());
          errors++;
        end
      end
    end else begin
      // what the buffers hold so far is exactly the entries before the failure
      int count[int];
      int failing = -1;
      for (int k = 0; k < events.size(); k++) begin
        int tile = events[k].tile;
        int occurrence = count.exists(tile) ? count[tile] : 0;
        bit in_buffer = progress.exists(tile) && occurrence < progress[tile];
        count[tile] = occurrence + 1;
        if (!in_buffer && failing < 0) failing = k;
        if (in_buffer && failing >= 0) begin
          $error("entry %0d (triangle %0d, tile %0d) written after the failure at entry %0d", k,
                 events[k].id, tile, failing);
          errors++;
          break;
        end
      end
      matched_events = (failing < 0) ? events.size() : failing;
    end
    $display(
        "decode: %0d lists, %0d segments, %0d entries, %0d triangle references, %0d chunks used",
        lists, segments, entries, matched_events, chunk_kind.size());
  endfunction

  // pass control
  task automatic reset_all();
    rst_n = 1'b0;
    ctrl  = '0;
    pass  = '0;
    repeat (5) @(posedge clk);
    #0.5 rst_n = 1'b1;
    repeat (200) @(posedge clk);
  endtask

  task automatic start_pass(int w, int h, int chunks, int new_epoch, int first);
    width = w;
    height = h;
    tiles_x = (w + T - 1) / T;
    tiles_y = (h + T - 1) / T;
    pool_chunks = chunks;
    epoch = new_epoch;
    first_epoch = first;
    u_mem.allow_base[0] = PoolBase;
    u_mem.allow_size[0] = 4096 * chunks;
    u_mem.allow_base[1] = HeaderBase;
    u_mem.allow_size[1] = 16 * tiles_x * tiles_y;
    @(negedge clk);
    pass.width = 14'(w);
    pass.height = 14'(h);
    pass.header_base = addr_t'(HeaderBase);
    ctrl.pool_base = addr_t'(PoolBase);
    ctrl.pool_chunks = CHUNK_W'(chunks);
    ctrl.epoch = 16'(new_epoch);
    ctrl.first_epoch = 16'(first);
    ctrl.phase = PHASE_BIN;
    sent.delete();
    next_id = 0;
    errs.delete();
    first_accept = -1;
    accepted_triangles = 0;
    // status of the previous pass clears at the start of this one
    repeat (2) @(posedge clk);
    if (bin_status.binning_done || bin_status.overflow) begin
      $error("binning status of the previous pass still set");
      errors++;
    end
  endtask

  task automatic wait_done(longint limit, output bit overflow);
    longint start = cycle;
    overflow = 0;
    while (!bin_status.binning_done && !bin_status.overflow) begin
      @(posedge clk);
      if (cycle - start > limit) begin
        $error("watchdog: binning did not end within %0d cycles", limit);
        $fatal(1, "FAIL %s", test_name);
      end
    end
    overflow = bin_status.overflow;
    @(negedge clk);
    ctrl.phase = PHASE_IDLE;
  endtask

  task automatic check_clean();
    if (!u_mem.idle()) begin
      $error("memory transactions still outstanding");
      errors++;
    end
    for (int s = 0; s < STATE_SETS; s++) begin
      if (releases[s] != draw_ends[s]) begin
        $error("slot %0d released %0d times for %0d draw ends", s, releases[s], draw_ends[s]);
        errors++;
      end
    end
  endtask

  task automatic run_and_check(string label, longint limit);
    bit overflow;
    int matched;
    build_expected();
    wait_done(limit, overflow);
    repeat (20) @(posedge clk);
    if (overflow) begin
      $error("%s: unexpected overflow", label);
      errors++;
    end
    if (errs.size() != 0) begin
      $error("%s: unexpected error log entry %s", label, errs[0].code.name());
      errors++;
    end
    decode_and_check(0, matched);
    check_clean();
    $display("%s: %0d triangles, %0d expected entries, %0d found", label, sent.size(),
             events.size(), matched);
  endtask

  task automatic preload_headers(int count);
    preload_spilled.delete();
    preload_epoch.delete();
    for (int k = 0; k < count; k++) begin
      int tile = $urandom_range(tiles_x * tiles_y - 1);
      int old = $urandom_range(1) ? first_epoch : first_epoch - 1 - $urandom_range(3);
      bit spilled = $urandom_range(3) != 0;
      longint unsigned header = HeaderBase + 16 * tile;
      for (int b = 0; b < 16; b++) u_mem.mem[header+b] = 8'($urandom());
      u_mem.mem[header+8]   = 8'(old);
      u_mem.mem[header+9]   = 8'(old >> 8);
      u_mem.mem[header+11]  = 8'(spilled);
      preload_epoch[tile]   = old;
      preload_spilled[tile] = spilled;
    end
  endtask

  // tests

  // Draws of up to 32 triangles with three vertices of their own each, so that blocks of up to
  // 96 records, with and without barycentrics, put records and fields at every offset in a beat.
  task automatic test_block();
    start_pass(640, 480, 256, 5, 5);
    random_states(0);
    for (int d = 0; d < 40; d++) begin
      int slot = $urandom_range(STATE_SETS - 1);
      int draw = $urandom_range(65535);
      bit clipped = d % 2 == 0;
      int count = d < 12 ? 32 : $urandom_range(32, 1);
      for (int k = 0; k < count; k++) begin
        longint cx = 256 * $urandom_range(width - 1);
        longint cy = 256 * $urandom_range(height - 1);
        vertex_t v[3];
        for (int i = 0; i < 3; i++)
        v[i] = new_vertex(
            cx + longint'($urandom_range(
                8192
            )) - 4096,
            cy + longint'($urandom_range(
                8192
            )) - 4096,
            clipped
        );
        add_triangle(v[0], v[1], v[2], slot, draw, clipped);
      end
      add_marker(ITEM_DRAW_END, slot, draw);
    end
    add_marker(ITEM_PASS_END, 0, 0);
    most_vertices = '{0, 0};
    run_and_check("blocks", 400000);
    if (most_vertices[0] != 96 || most_vertices[1] != 96) begin
      $error("largest blocks have %0d and %0d vertex records, not 96", most_vertices[0],
             most_vertices[1]);
      errors++;
    end
  endtask

  task automatic test_list();
    for (int pass_index = 0; pass_index < 2; pass_index++) begin
      start_pass(300, 200, 256, 7 + pass_index, 7 + pass_index);
      random_states(1);
      random_triangles(600, 24, 48, 1);
      random_triangles(200, 10, 300, 1);
      add_marker(ITEM_PASS_END, 0, 0);
      run_and_check(pass_index == 0 ? "lists" : "lists, second pass", 400000);
    end
  endtask

  task automatic test_random();
    u_mem.ready_percent = 60;
    valid_percent = 70;
    start_pass(1920, 1080, 2048, 41, 40);
    random_states(1);
    preload_headers(300);
    random_triangles(3000, 60, 100, 1);
    random_triangles(100, 10, 2000, 1);
    add_marker(ITEM_PASS_END, 0, 0);
    run_and_check("random", 4000000);
  endtask

  task automatic test_strip(int bands, int layers, int steps);
    longint cycles;
    real rate;
    longint bursts = 0;
    longint beats = 0;
    start_pass(1920, 1080, 4096, 3, 3);
    random_states(0);
    for (int band = 0; band < bands; band++) begin
      for (int layer = 0; layer < 2; layer++) begin
        for (int row = 2 * band; row < 2 * band + 2 && row < tiles_y; row++)
        strip_row(row, row + 100 * layer, steps);
      end
    end
    for (int layer = 0; layer < layers; layer++) begin
      for (int row = 0; row < tiles_y; row++) strip_row(row, 1000 + row + 100 * layer, steps);
    end
    add_marker(ITEM_PASS_END, 0, 0);
    run_and_check("strips", 8000000);
    cycles = last_accept - first_accept + 1;
    rate   = real'(accepted_triangles) / real'(cycles);
    $display("RATE %s: %0d one-tile triangles, %0d a tile visit, in %0d cycles, %0.3f per clock",
             test_name, accepted_triangles, 2 * steps, cycles, rate);
    for (int w = 0; w < 2; w++) begin
      $display(
          "  %s writes: %0d bursts (%0d to headers), %0.1f beats a burst, peak %0d outstanding",
          w == 0 ? "binner" : "manager", u_mem.total_bursts[w], u_mem.region_bursts[w][1],
          real'(u_mem.total_beats[w]) / real'(u_mem.total_bursts[w]), u_mem.peak_writes[w]);
      bursts += u_mem.total_bursts[w];
      beats += u_mem.total_beats[w];
    end
    $display(
        "  input stalled %0d cycles, writes at their limit %0d (binner) and %0d (manager) cycles",
        stalled_cycles, capped_cycles[0], capped_cycles[1]);
    $display("  per triangle: %0.1f bytes written, %0.3f write transactions, %0.3f header reads",
             16.0 * real'(beats) / real'(accepted_triangles),
             real'(bursts) / real'(accepted_triangles),
             real'(u_mem.total_reads) / real'(accepted_triangles));
  endtask

  // the front end's part of a partial render, with the render itself reduced to the spill flags
  int overflows;
  int tail_resident;
  int last_failing_id;
  int primitive_logs = 0;

  task automatic check_failure();
    int matched;
    int failing_id;
    event_t e;
    bit first_of_triangle;
    fsn_err_code_e code;
    decode_and_check(1, matched);
    if (errs.size() != 1) begin
      $error("%0d error log entries on overflow %0d, expected 1", errs.size(), overflows);
      errors++;
      return;
    end
    if (matched >= events.size()) begin
      $error("overflow %0d with every entry already written", overflows);
      errors++;
      return;
    end
    e = events[matched];
    failing_id = e.id;
    first_of_triangle = (matched == 0) || (events[matched-1].id != e.id);
    code = (failing_id == last_failing_id) ? ERR_POOL_PRIMITIVE : ERR_POOL_OVERFLOW;
    if (errs[0].code != code || errs[0].abort) begin
      $error("overflow %0d logged as %s abort %0d, expected %s", overflows, errs[0].code.name(),
             errs[0].abort, code.name());
      errors++;
    end
    if (!((int'(errs[0].info[17:0]) == e.tile) ||
          (first_of_triangle && int'(errs[0].info[17:0]) == walk_start[e.id])) ||
        int'(errs[0].info[33:18]) != int'(sent[e.id].shape.draw_id)) begin
      $error("overflow %0d reported at tile %0d draw %0d, expected tile %0d draw %0d", overflows,
             errs[0].info[17:0], errs[0].info[33:18], e.tile, sent[e.id].shape.draw_id);
      errors++;
    end
    if (errs[0].code == ERR_POOL_PRIMITIVE) primitive_logs++;
    last_failing_id = failing_id;
    errs.delete();
  endtask

  // overflow: flush, decode the epoch, spill, release and resume
  task automatic partial_render(output bit aborted, input int abort_at = 0);
    aborted = 0;
    in_partial = 1;
    overflows++;
    if (u_bin.u_tile.u_tail.tail_valid_q != '0) tail_resident++;
    if (abort_at == 1) begin
      aborted = 1;
      return;
    end
    @(negedge clk);
    ctrl.flush = 1'b1;
    @(posedge clk);
    @(negedge clk);
    if (bin_status.overflow) begin
      $error("overflow still asserted while the flush runs");
      errors++;
    end
    begin
      longint start = cycle;
      while (!bin_status.flush_done) begin
        @(posedge clk);
        if (cycle - start > 400000) begin
          $error("watchdog: no flush_done within 400000 cycles");
          $fatal(1, "FAIL %s", test_name);
        end
      end
    end
    if (!u_mem.idle()) begin
      $error("flush_done with binning writes outstanding");
      errors++;
    end
    if (abort_at == 2) begin
      aborted = 1;
      return;
    end
    @(negedge clk);
    ctrl.flush = 1'b0;
    ctrl.phase = PHASE_PARTIAL;
    check_failure();
    for (int tile = 0; tile < tiles_x * tiles_y; tile++) begin
      longint unsigned header = HeaderBase + 16 * tile;
      if (int'(read_bytes(header + 8, 2)) == epoch) begin
        u_mem.mem[header+11] = 8'd1;
        spilled_tiles[tile]  = 1;
      end
    end
    // released chunks hold garbage, so a stale pointer cannot decode as valid
    foreach (u_mem.mem[address]) begin
      if (address >= PoolBase && address < PoolBase + 4096 * pool_chunks)
        u_mem.mem[address] = 8'($urandom());
    end
    repeat (20) @(posedge clk);
    @(negedge clk);
    ctrl.pool_release = 1'b1;
    epoch = epoch + 1;
    ctrl.epoch = 16'(epoch);
    @(negedge clk);
    ctrl.pool_release = 1'b0;
    if (abort_at == 3) begin
      aborted = 1;
      return;
    end
    ctrl.phase = PHASE_BIN;
    in_partial = 0;
  endtask

  // binning through as many partial renders as the pool needs
  task automatic run_partial(string label, longint limit, input int abort_after = -1,
                             input int abort_at = 0, output bit aborted);
    longint start = cycle;
    int matched;
    aborted = 0;
    overflows = 0;
    last_failing_id = -1;
    spilled_tiles.delete();
    build_expected();
    forever begin
      while (!bin_status.binning_done && !bin_status.overflow) begin
        @(posedge clk);
        if (cycle - start > limit) begin
          $error("watchdog: %s did not end within %0d cycles", label, limit);
          $fatal(1, "FAIL %s", test_name);
        end
      end
      if (bin_status.binning_done) break;
      partial_render(aborted, (overflows == abort_after) ? abort_at : 0);
      if (aborted) return;
    end
    @(negedge clk);
    ctrl.phase = PHASE_IDLE;
    repeat (20) @(posedge clk);
    if (errs.size() != 0) begin
      $error("%s: error log entry %s after the last overflow", label, errs[0].code.name());
      errors++;
    end
    decode_and_check(0, matched);
    check_clean();
    $display("%s: %0d triangles, %0d entries, %0d partial renders, pool %0d chunks", label,
             sent.size(), events.size(), epoch - first_epoch, pool_chunks);
  endtask

  task automatic partial_workload(int count, int max_size, bit big);
    random_states(1);
    if (big) begin
      add_triangle(new_vertex(-256 * 16, -256 * 16, 0), new_vertex(256 * 1400, 0, 0), new_vertex(
                   0, 256 * 1000, 0), 1, 77, 0);
      add_marker(ITEM_DRAW_END, 1, 77);
    end
    random_triangles(count, 8, max_size, 1);
    if (big) begin
      add_triangle(new_vertex(256 * 600, -256 * 16, 0), new_vertex(256 * 700, 256 * 500, 1),
                   new_vertex(-256 * 40, 256 * 300, 1), 3, 78, 1);
      add_marker(ITEM_DRAW_END, 3, 78);
    end
    random_triangles(count / 4, 4, max_size, 1);
    add_marker(ITEM_PASS_END, 0, 0);
  endtask

  // pools from the minimum upwards, with no, one and many partial renders
  task automatic test_partial();
    bit aborted;
    int used;
    int counts[$];
    int pools[$];
    fsn_tri_t saved_items[$];
    sent_t saved_sent[$];
    fsn_state_t [STATE_SETS-1:0] saved_state;
    pools = '{256, 0, 12, 6, 4, 3};
    for (int k = 0; k < pools.size(); k++) begin
      int chunks = pools[k];
      // the second pass repeats the first in one chunk less than it used
      if (chunks == 0) chunks = used - 1;
      start_pass(640, 480, chunks, 100 + 40 * k, 100 + 40 * k);
      if (k == 1) begin
        items = saved_items;
        sent = saved_sent;
        next_id = sent.size();
        state = saved_state;
      end else begin
        partial_workload(600, 160, k >= 2);
      end
      saved_items = items;
      saved_sent  = sent;
      saved_state = state;
      run_partial($sformatf("pool of %0d chunks", chunks), 4000000, -1, 0, aborted);
      if (k == 0) used = chunk_kind.size();
      counts.push_back(overflows);
    end
    if (primitive_logs == 0) begin
      $error("no primitive filled the pool by itself");
      errors++;
    end
    if (counts[0] != 0 || counts[1] != 1 || counts[pools.size()-1] < 2) begin
      $error("partial renders per pool %p, expected 0, 1 and then several", counts);
      errors++;
    end
    $display("partial renders per pool: %p for pools %p", counts, pools);
  endtask

  // Short draws, each with its own state, through several partial renders. A slot gets a later
  // draw's state once it is released, so a triangle reserved again after a pool release finds
  // another draw's state in its slot if the slot was released too early.
  task automatic test_partial_state(int pools[$]);
    bit aborted;
    int draw = 2000;
    own_slots = 1;
    for (int k = 0; k < pools.size(); k++) begin
      int empty_draws = 0;
      int first_draw = draw;
      start_pass(640, 480, pools[k], 400 + 100 * k, 400 + 100 * k);
      random_states(0);
      while (sent.size() < 700) begin
        int count = $urandom_range(6, 1);
        fsn_state_t st = state[$urandom_range(STATE_SETS-1)];
        st.render.blend.constant[1] = 32'(draw);
        st.render.stencil.back.ref_value = 8'(draw);
        draw_state[draw] = st;
        // Some draws bin nothing and take long enough for the draw ahead to be released, so
        // that its slot, still named by the manager's record, can be filled again.
        if (draw == first_draw + 1 || (draw != first_draw && $urandom_range(3) == 0)) begin
          for (int t = $urandom_range(40, 20); t > 0; t--) begin
            vertex_t corner = new_vertex(-256 * 200, -256 * 200, 0);
            add_triangle(corner, new_vertex(-256 * 100, -256 * 200, 0), new_vertex(
                         -256 * 200, -256 * 100, 0), 0, draw, 0);
          end
          empty_draws++;
        end else begin
          for (int t = 0; t < count; t++) begin
            longint size = 256 * (4 + $urandom_range(60));
            longint cx = $urandom_range(256 * width);
            longint cy = $urandom_range(256 * height);
            add_triangle(new_vertex(cx, cy, 0), new_vertex(cx + size, cy, t % 2), new_vertex(
                         cx, cy + size, t % 2), 0, draw, t % 2);
          end
        end
        add_marker(ITEM_DRAW_END, 0, draw);
        draw++;
      end
      add_marker(ITEM_PASS_END, 0, 0);
      run_partial($sformatf("own states, pool of %0d chunks", pools[k]), 4000000, -1, 0, aborted);
      if (overflows < 2) begin
        $error("%0d partial renders in a pool of %0d chunks, expected at least 2", overflows,
               pools[k]);
        errors++;
      end
      $display("own states: %0d draws of which %0d bin nothing, %0d partial renders", draw - 2000,
               empty_draws, overflows);
      current_slot = -1;
      current_draw = -1;
    end
    $display("own states: %0d slots filled again while the manager held their record",
             fills_on_record);
    if (fills_on_record == 0) begin
      $error("no slot was filled again while the manager held its record");
      errors++;
    end
    own_slots = 0;
  endtask

  // larger triangles, whose lists fill their lines before the blocks fill the pool, so that a
  // full line can meet a failed segment reservation with no spare segment left
  task automatic test_partial_big(int pools[$]);
    bit aborted;
    for (int k = 0; k < pools.size(); k++) begin
      start_pass(640, 480, pools[k], 100 + 200 * k, 100 + 200 * k);
      partial_workload(600, 480, 1);
      run_partial($sformatf("pool of %0d chunks", pools[k]), 4000000, -1, 0, aborted);
    end
    if (overflows == 0) begin
      $error("no partial render");
      errors++;
    end
  endtask

  // revisited tiles stay in the tail cache across the overflow
  task automatic test_partial_strip();
    bit aborted;
    int tiles;
    start_pass(1920, 1080, 12, 300, 300);
    random_states(0);
    tiles = tiles_x * tiles_y;
    for (int layer = 0; layer < 2; layer++) begin
      for (int row = 0; row < 6 && row < tiles_y; row++) strip_row(row, row + 100 * layer);
    end
    for (int k = 0; k < 400; k++) begin
      longint grid = 256 * T;
      int tile = (7 * k) % 40 + ((k % 2) ? CFG.tail_entries % tiles : 0);
      longint x = longint'(tile % tiles_x) * grid + grid / 4;
      longint y = longint'(tile / tiles_x) * grid + grid / 4;
      add_triangle(new_vertex(x, y, 0), new_vertex(x + grid / 2, y, 0), new_vertex(
                   x, y + grid / 2, 0), k % 3, 9, 0);
    end
    for (int s = 0; s < 3; s++) add_marker(ITEM_DRAW_END, s, 9);
    for (int row = 0; row < tiles_y; row++) strip_row(row, 500 + row);
    add_marker(ITEM_PASS_END, 0, 0);
    tail_resident = 0;
    run_partial("strips", 8000000, -1, 0, aborted);
    if (overflows < 2 || tail_resident == 0) begin
      $error("%0d partial renders, %0d with tiles in the tail cache", overflows, tail_resident);
      errors++;
    end
  endtask

  // an abort in each step of a partial render, then a new pass on the same headers
  task automatic test_partial_abort();
    bit aborted;
    int next = 600;
    for (int round = 0; round < 4; round++) begin
      start_pass(640, 480, 4, next, next);
      partial_workload(400, 160, 1);
      run_partial($sformatf("abort round %0d", round), 4000000, round % 2, 1 + round % 3, aborted);
      if (!aborted) begin
        $error("round %0d ended before its abort", round);
        errors++;
      end
      abort_pass();
      in_partial = 0;
      $display("partial abort: round %0d aborted at step %0d of partial render %0d", round,
               1 + round % 3, overflows);
      next = epoch + 1;
    end
    start_pass(640, 480, 5, next, next);
    spilled_tiles.delete();
    partial_workload(400, 160, 0);
    run_partial("after the aborts", 4000000, -1, 0, aborted);
  endtask

  task automatic abort_pass();
    longint start = cycle;
    @(negedge clk);
    ctrl.abort = 1'b1;
    items.delete();
    do begin
      @(posedge clk);
      if (cycle - start > 100000) begin
        $error("watchdog: no idle after abort");
        $fatal(1, "FAIL %s", test_name);
      end
    end while (!(bin_status.idle && pbm_status.idle && u_mem.idle()));
    @(negedge clk);
    ctrl.abort = 1'b0;
    ctrl.flush = 1'b0;
    ctrl.pool_release = 1'b0;
    ctrl.phase = PHASE_IDLE;
    repeat (200) @(posedge clk);
    for (int s = 0; s < STATE_SETS; s++) begin
      releases[s]  = 0;
      draw_ends[s] = 0;
    end
  endtask

  // tiles that share a tail entry and a line, so each visit evicts the other tile
  task automatic test_pingpong();
    longint grid = 256 * T;
    start_pass(1920, 1080, 1024, 50, 50);
    random_states(0);
    for (int k = 0; k < 600; k++) begin
      int pair = (k / 2) % 4;
      int tile = 7 * pair + 3 + ((k % 2) ? CFG.tail_entries : 0);
      longint x = longint'(tile % tiles_x) * grid + grid / 4;
      longint y = longint'(tile / tiles_x) * grid + grid / 4;
      vertex_t a = new_vertex(x, y, 0);
      vertex_t b = new_vertex(x + grid / 2, y, 0);
      vertex_t c = new_vertex(x, y + grid / 2, 0);
      add_triangle(a, b, c, k % 3, 7, 0);
    end
    for (int s = 0; s < 3; s++) add_marker(ITEM_DRAW_END, s, 7);
    add_marker(ITEM_PASS_END, 0, 0);
    run_and_check("ping-pong", 2000000);
  endtask

  // Tiles that share a line and a tail-cache entry, over more than 64 tiles. Half of the
  // returns come right after the other tile took the entry, while the header write waits in
  // the merge stage, and the rest after a round of the other pairs.
  task automatic test_hold();
    longint grid = 256 * T;
    int pairs = 48;
    start_pass(1920, 1080, 2048, 60, 60);
    random_states(0);
    for (int round = 0; round < 6; round++) begin
      for (int p = 0; p < pairs; p++) begin
        int first = 3 * p + 1;
        int order[$];
        order = '{first, first + CFG.tail_entries};
        if (p % 2 == 0) order.push_back(first);
        foreach (order[k]) begin
          int tile = order[k];
          longint x = longint'(tile % tiles_x) * grid + grid / 4;
          longint y = longint'(tile / tiles_x) * grid + grid / 4;
          add_triangle(new_vertex(x, y, 0), new_vertex(x + grid / 2, y, 0), new_vertex(
                       x, y + grid / 2, 0), p % 3, 11, 0);
        end
      end
    end
    for (int s = 0; s < 3; s++) add_marker(ITEM_DRAW_END, s, 11);
    add_marker(ITEM_PASS_END, 0, 0);
    run_and_check("read after write", 4000000);
`ifdef BIN_THROUGH_AXI
    $display("hold: %0d header reads met a write still in flight", u_mem.held_reads);
    if (u_mem.held_reads == 0) begin
      $error("no read met a write in flight, so the hold was not exercised");
      errors++;
    end
`endif
  endtask

  // an abort and a reset each while a write burst is half sent
  task automatic wait_mid_burst(string what);
    longint start = cycle;
    while (!u_mem.mid_burst()) begin
      @(negedge clk);
      if (cycle - start > 200000) begin
        $error("watchdog: no write burst half sent for the %s", what);
        $fatal(1, "FAIL %s", test_name);
      end
    end
  endtask

  task automatic test_cut();
    for (int round = 0; round < 6; round++) begin
      bit by_reset = round % 2;
      u_mem.ready_percent = 25;
      start_pass(800, 600, 512, 70 + 2 * round, 70 + 2 * round);
      random_states(1);
      random_triangles(2000, 20, 120, 1);
      add_marker(ITEM_PASS_END, 0, 0);
      repeat ($urandom_range(3000, 300)) @(posedge clk);
      wait_mid_burst(by_reset ? "reset" : "abort");
      if (by_reset) begin
        items.delete();
        reset_all();
        for (int s = 0; s < STATE_SETS; s++) begin
          releases[s]  = 0;
          draw_ends[s] = 0;
        end
      end else begin
        abort_pass();
      end
      $display("cut: round %0d, %s in the middle of a write burst, idle again", round,
               by_reset ? "reset" : "abort");
    end
    u_mem.ready_percent = 80;
    start_pass(800, 600, 512, 90, 90);
    random_states(1);
    random_triangles(800, 10, 100, 1);
    add_marker(ITEM_PASS_END, 0, 0);
    run_and_check("after the cuts", 2000000);
  endtask

  task automatic test_abort();
    for (int round = 0; round < 3; round++) begin
      int when = 200 + $urandom_range(4000);
      u_mem.ready_percent = 50 + 20 * round;
      start_pass(800, 600, 512, 20 + 2 * round, 20 + 2 * round);
      random_states(1);
      random_triangles(3000, 20, 200, 1);
      add_marker(ITEM_PASS_END, 0, 0);
      repeat (when) @(posedge clk);
      abort_pass();
      $display("abort: round %0d aborted after %0d cycles, idle reached", round, when);
    end
    u_mem.ready_percent = 80;
    start_pass(800, 600, 512, 30, 30);
    random_states(1);
    random_triangles(500, 10, 100, 1);
    add_marker(ITEM_PASS_END, 0, 0);
    run_and_check("after abort", 1000000);
  endtask

  initial begin
    int bands = 4;
    int layers = 1;
    string kind;
    if (!$value$plusargs("test=%s", test_name)) test_name = "bin_list";
    void'($value$plusargs("bands=%d", bands));
    void'($value$plusargs("layers=%d", layers));
    triangle_valid = 1'b0;
    state = '0;
    reset_all();
    // a name ending in _small runs the same test on the small build
    kind = test_name;
    if (kind.len() > 6 && kind.substr(kind.len() - 6, kind.len() - 1) == "_small")
      kind = kind.substr(0, kind.len() - 7);
    case (kind)
      "bin_list": test_list();
      "bin_block": test_block();
      "bin_random": test_random();
      "bin_strip", "bin_strip_fast": test_strip(bands, layers, 4);
      "bin_pair": test_strip(bands, layers, 1);
      "bin_partial": test_partial();
      "bin_partial_big": test_partial_big('{6, 13});
      "bin_partial_tight": test_partial_big('{5, 7});
      "bin_partial_strip": test_partial_strip();
      "bin_partial_abort": test_partial_abort();
      "bin_partial_state": test_partial_state('{4, 6});
      "bin_abort": test_abort();
      "bin_pingpong": test_pingpong();
      "bin_axi_hold": test_hold();
      "bin_axi_cut": test_cut();
      default: $fatal(1, "unknown test %s", test_name);
    endcase
    errors += u_mem.errors;
    if (errors != 0) $fatal(1, "FAIL %s with %0d errors", test_name, errors);
    $display("PASS %s", test_name);
    $finish;
  end

endmodule
