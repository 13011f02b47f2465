module tb_qord;
  import fsn_pkg::*;

`ifdef TB_SMALL
  localparam fsn_cfg_t CFG = FSN_CFG_SMALL;
`else
  localparam fsn_cfg_t CFG = FSN_CFG_LARGE;
`endif
  localparam int unsigned RTS = CFG.render_targets;
  localparam int unsigned TILE = CFG.tile_size;
  localparam int unsigned TILE_W = $clog2(CFG.tile_size);
  localparam int unsigned TAG_IDX_W = $clog2(CFG.tags);
  typedef fsn_types#(CFG)::tag_t fsn_tag_t;
  typedef fsn_types#(CFG)::return_t fsn_return_t;
  typedef fsn_types#(CFG)::quad_t fsn_quad_t;
  typedef fsn_types#(CFG)::raster_beat_t fsn_raster_beat_t;
  typedef fsn_types#(CFG)::early_quad_t fsn_early_quad_t;
  typedef fsn_types#(CFG)::retire_t fsn_retire_t;
  typedef fsn_types#(CFG)::zs_req_t fsn_zs_req_t;
  typedef fsn_types#(CFG)::hiz_tighten_t fsn_hiz_tighten_t;
  typedef fsn_types#(CFG)::zs_rsp_t fsn_zs_rsp_t;

`ifndef QORD_MODE
  `define QORD_MODE 0
`endif

  // modes: 0 random mix, 1 bogus returns, 2 lost quad, 3 one pixel in reverse order,
  // 4 reset in mid-traffic, 5 same-cycle races of the interlock and forwarding, 6 quad rate,
  // 7 quads that wait longer than the age limit for the dispatch port, with spoofed returns
  localparam int Mode = `QORD_MODE;
`ifdef QORD_STALL_ABORT
  localparam bit StallAbort = 1'b1;
`else
  localparam bit StallAbort = 1'b0;
`endif
  localparam int Lanes = CFG.lanes;
  localparam int Tags = CFG.tags;
  localparam int LaneTags = Tags / Lanes;
  localparam int QuadSide = TILE / 2;
  localparam int TileQuads = QuadSide * QuadSide;
  localparam int BankBits = $clog2(Lanes);
  localparam int PosW = 2 * (TILE_W - 1) - BankBits;
  localparam int Cycles = 400000;
  localparam int AgeLimit = 1200;
  // the dispatch port of mode 7, modelled behind the early port
  localparam int PortStall = AgeLimit * 3 / 2;
  localparam int PortWindow = 40;
  localparam int PortDepth = 32;
`ifdef QORD_D32F
  localparam bit Float = 1'b1;
`else
  localparam bit Float = 1'b0;
`endif

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1 clk = ~clk;
  longint now = 0;
  always @(posedge clk) now <= now + 1;

  // dut signals
  logic beat_valid;
  fsn_raster_beat_t beat;
  logic beat_ready;
  fsn_render_state_t [STATE_SETS-1:0] rstate;
  fsn_ctrl_t ctrl;
  fsn_pass_t pass;
  logic [Lanes-1:0] zq_valid, zq_ready, zq_valid_t, zq_ready_t;
  fsn_zs_req_t [Lanes-1:0] zq;
  logic [Lanes-1:0] zr_valid, zr_ready, zr_valid_t, zr_ready_t;
  fsn_zs_rsp_t [Lanes-1:0] zr;
  logic [Lanes-1:0] early_valid, early_ready;
  fsn_early_quad_t [Lanes-1:0] early;
  logic [Lanes-1:0] dispatched_valid;
  fsn_tag_t [Lanes-1:0] dispatched_tag;
  logic [Lanes-1:0] ret_valid, ret_ready;
  fsn_return_t [Lanes-1:0] ret;
  logic [Lanes-1:0] retire_valid, retire_ready;
  fsn_retire_t [Lanes-1:0] retire;
  logic tile_done_valid, tile_done_ready;
  fsn_tile_done_t tile_done;
  logic err_valid;
  fsn_err_t err;
  fsn_events_t events;
  fsn_status_t qord_status, zs_status;
  logic zbuf_req_valid, zbuf_req_ready, zbuf_rsp_valid;
  fsn_zbuf_req_t zbuf_req;
  fsn_zbuf_rsp_t zbuf_rsp;

  fsn_qord #(
      .CFG(CFG),
      .return_t(fsn_return_t),
      .raster_beat_t(fsn_raster_beat_t),
      .early_quad_t(fsn_early_quad_t),
      .retire_t(fsn_retire_t),
      .zs_req_t(fsn_zs_req_t),
      .zs_rsp_t(fsn_zs_rsp_t),
      .quad_t(fsn_quad_t),
      .tag_t(fsn_tag_t)
  ) dut_qord (
      .clk_i(clk),
      .rst_ni(rst_n),
      .beat_valid_i(beat_valid),
      .beat_i(beat),
      .beat_ready_o(beat_ready),
      .rstate_i(rstate),
      .ctrl_i(ctrl),
      .zs_req_valid_o(zq_valid),
      .zs_req_o(zq),
      .zs_req_ready_i(zq_ready_t),
      .zs_rsp_valid_i(zr_valid_t),
      .zs_rsp_i(zr),
      .zs_rsp_ready_o(zr_ready),
      .early_valid_o(early_valid),
      .early_o(early),
      .early_ready_i(early_ready),
      .dispatched_valid_i(dispatched_valid),
      .dispatched_tag_i(dispatched_tag),
      .ret_valid_i(ret_valid),
      .ret_i(ret),
      .ret_ready_o(ret_ready),
      .retire_valid_o(retire_valid),
      .retire_o(retire),
      .retire_ready_i(retire_ready),
      .tile_done_valid_o(tile_done_valid),
      .tile_done_o(tile_done),
      .tile_done_ready_i(tile_done_ready),
      .err_valid_o(err_valid),
      .err_o(err),
      .events_o(events),
      .status_o(qord_status)
  );

  logic [CFG.lanes-1:0] tighten_valid;
  fsn_hiz_tighten_t [CFG.lanes-1:0] tighten;

  fsn_zs #(
      .CFG(CFG),
      .zs_req_t(fsn_zs_req_t),
      .zs_rsp_t(fsn_zs_rsp_t),
      .tag_t(fsn_tag_t),
      .hiz_tighten_t(fsn_hiz_tighten_t)
  ) dut_zs (
      .clk_i(clk),
      .rst_ni(rst_n),
      .zs_req_valid_i(zq_valid_t),
      .zs_req_i(zq),
      .zs_req_ready_o(zq_ready),
      .zs_rsp_valid_o(zr_valid),
      .zs_rsp_o(zr),
      .zs_rsp_ready_i(zr_ready_t),
      .rstate_i(rstate),
      .pass_i(pass),
      .ctrl_i(ctrl),
      .zbuf_req_valid_i(zbuf_req_valid),
      .zbuf_req_i(zbuf_req),
      .zbuf_req_ready_o(zbuf_req_ready),
      .zbuf_rsp_valid_o(zbuf_rsp_valid),
      .zbuf_rsp_o(zbuf_rsp),
      .tighten_valid_o(tighten_valid),
      .tighten_o(tighten),
      .status_o(zs_status)
  );

  // throttles between the two units, opened only while no transfer is offered
  logic [Lanes-1:0] zq_open, zr_open;
  for (genvar l = 0; l < Lanes; l++) begin : g_throttle
    always @(posedge clk) begin
      if (!(zq_valid_t[l] && !zq_ready[l])) zq_open[l] <= (Mode >= 5) || ($urandom_range(99) < 80);
      if (!(zr_valid_t[l] && !zr_ready[l])) zr_open[l] <= (Mode >= 5) || ($urandom_range(99) < 80);
    end
    assign zq_valid_t[l] = zq_valid[l] && zq_open[l];
    assign zq_ready_t[l] = zq_ready[l] && zq_open[l];
    assign zr_valid_t[l] = zr_valid[l] && zr_open[l];
    assign zr_ready_t[l] = zr_ready[l] && zr_open[l];
  end

  // test records
  typedef struct {
    int tile;
    int lane;
    int qx;
    int qy;
    int slot;
    bit facing;
    bit [15:0] coverage;
    logic [Z_W-1:0] z[16];
    bit dispatched;
    bit [15:0] disp_coverage;
    bit [15:0] keep;
    bit depth_valid;
    logic [31:0] depth[4];
    bit returned;
    int tag;
  } quad_rec_t;

  quad_rec_t quads[$];
  logic [639:0] reload_words[int][];
  semaphore zbuf_lock = new(1);
  int reloads = 0;
  int tile_quads[int][$];
  int retired_list[string][$];
  bit [15:0] retired_mask[string][$];
  int tile_of_buffer[2];
  int pass_of_tile[int];
  int pass_id = 0;
  int tiles_checked = 0;
  int tiles_started = 0;
  int exhaust_stall = 0;
  bit exhaust_done = 0;
  int quads_checked = 0;
  int errors = 0;
  int held[int];
  int max_held[Lanes];
  int held_count[Lanes];

  // error expectations
  int exp_lane = 0, exp_gen = 0, exp_unknown = 0, exp_dupclass = 0, exp_undeclared = 0;
  int exp_unknown_max = 0;
  int und_restart = 0, exp_und_restart = 0;
  int obs[int];
  int lost_seen = 0;

  function automatic string test_name();
    string kinds[8] = '{"random", "bogus", "lost", "reverse", "reset", "races", "rate", "wait"};
    return $sformatf(
        "qord_%s_%s",
        (Float ? "d32f" : (StallAbort ? "stall_abort" : kinds[Mode])),
        (Lanes > 1) ? "large" : "small"
    );
  endfunction

  function automatic void fail(string msg);
    $error("%s", msg);
    errors++;
  endfunction

  // render states
  function automatic fsn_render_state_t random_state(int kind);
    fsn_render_state_t s;
    s = '0;
    s.depth.enable = ($urandom_range(9) != 0);
    s.depth.write = ($urandom_range(4) != 0);
    s.depth.func = fsn_cmp_e'($urandom_range(7));
    if ($urandom_range(3) != 0) s.depth.func = ($urandom_range(1) != 0) ? CMP_LESS : CMP_LEQUAL;
    s.depth.early_enable = ($urandom_range(5) != 0);
    s.stencil.enable = ($urandom_range(2) == 0);
    s.stencil.front.func = fsn_cmp_e'($urandom_range(7));
    s.stencil.back.func = fsn_cmp_e'($urandom_range(7));
    s.stencil.front.fail_op = fsn_stencil_op_e'($urandom_range(7));
    s.stencil.front.depth_fail_op = fsn_stencil_op_e'($urandom_range(7));
    s.stencil.front.pass_op = fsn_stencil_op_e'($urandom_range(7));
    s.stencil.back.fail_op = fsn_stencil_op_e'($urandom_range(7));
    s.stencil.back.depth_fail_op = fsn_stencil_op_e'($urandom_range(7));
    s.stencil.back.pass_op = fsn_stencil_op_e'($urandom_range(7));
    s.stencil.front.ref_value = 8'($urandom_range(3));
    s.stencil.back.ref_value = 8'($urandom_range(255));
    s.stencil.front.read_mask = ($urandom_range(1) != 0) ? 8'hff : 8'($urandom);
    s.stencil.back.read_mask = 8'($urandom);
    s.stencil.front.write_mask = ($urandom_range(1) != 0) ? 8'hff : 8'($urandom);
    s.stencil.back.write_mask = 8'($urandom);
    // kind 0 plain, 1 discard, 2 shader depth, 3 both
    s.flags.may_discard = kind[0];
    s.flags.shader_depth = kind[1];
    return s;
  endfunction

  // reference conversions
  function automatic logic [31:0] ref_zfix(logic [Z_W-1:0] z);
    logic [127:0] product;
    shortreal f;
    if (Float) begin
      f = shortreal'(real'(z) / (2.0 ** 48));
      return $shortrealtobits(f);
    end
    product = 128'(z) * 128'(24'hffffff) + (128'd1 << 47);
    return 32'(product >> 48);
  endfunction

  function automatic logic [31:0] ref_shader(logic [31:0] bits);
    real d;
    real x;
    int  e;
    if (bits[31] || (bits[30:23] == 8'hff && bits[22:0] != 0)) return 0;
    e = bits[30:23];
    if (Float) return (bits[30:0] >= 31'h3f800000) ? 32'h3f800000 : bits;
    if (e == 0) return 0;
    d = real'({1'b1, bits[22:0]}) * (2.0 ** (e - 150));
    if (d >= 1.0) return 32'hffffff;
    x = d * 16777215.0 + 0.5;
    return 32'(longint'($floor(x)));
  endfunction

  function automatic bit cmp(fsn_cmp_e f, logic [31:0] a, logic [31:0] b);
    case (f)
      CMP_NEVER: return 0;
      CMP_LESS: return a < b;
      CMP_EQUAL: return a == b;
      CMP_LEQUAL: return a <= b;
      CMP_GREATER: return a > b;
      CMP_NOTEQUAL: return a != b;
      CMP_GEQUAL: return a >= b;
      default: return 1;
    endcase
  endfunction

  function automatic logic [7:0] sop(fsn_stencil_op_e op, logic [7:0] v, logic [7:0] r);
    case (op)
      STENCIL_KEEP: return v;
      STENCIL_ZERO: return 0;
      STENCIL_REPLACE: return r;
      STENCIL_INCR: return (v == 255) ? v : v + 1;
      STENCIL_DECR: return (v == 0) ? v : v - 1;
      STENCIL_INVERT: return ~v;
      STENCIL_INCR_WRAP: return v + 1;
      default: return v - 1;
    endcase
  endfunction

  function automatic string key(int tile, int qx, int qy);
    return $sformatf("%0d/%0d/%0d", tile, qx, qy);
  endfunction

  // in-order application of a finished tile, compared with retirements and the spilled buffer
  task automatic check_tile(int tile, logic [639:0] words[]);
    logic [31:0] zbuf[TileQuads][16];
    logic [7:0] sbuf[TileQuads][16];
    int exp_id[string][$];
    bit [15:0] exp_mask[string][$];
    for (int p = 0; p < TileQuads; p++) begin
      for (int s = 0; s < 16; s++) begin
        zbuf[p][s] = Float ? pass.depth_clear : {8'h0, pass.depth_clear[23:0]};
        sbuf[p][s] = Float ? 8'h00 : pass.stencil_clear;
        if (reload_words.exists(tile)) begin
          zbuf[p][s] = reload_words[tile][p][40*s+:32];
          sbuf[p][s] = reload_words[tile][p][40*s+32+:8];
        end
      end
    end
    foreach (tile_quads[tile][i]) begin
      int id;
      int p;
      bit [15:0] live;
      bit [15:0] passed;
      fsn_render_state_t st;
      fsn_stencil_face_t face;
      id = tile_quads[tile][i];
      p = quads[id].qy * QuadSide + quads[id].qx;
      st = rstate[quads[id].slot];
      face = quads[id].facing ? st.stencil.front : st.stencil.back;
      live = quads[id].coverage;
      if (quads[id].dispatched) begin
        if (st.flags.may_discard) live &= quads[id].keep;
      end
      passed = 0;
      for (int s = 0; s < 16; s++) begin
        logic [31:0] zin;
        bit sp, dp;
        if (!live[s]) continue;
        zin = ref_zfix(quads[id].z[s]);
        if (st.flags.shader_depth && quads[id].depth_valid) zin = ref_shader(quads[id].depth[s/4]);
        sp = !st.stencil.enable || cmp(
            face.func,
            {24'h0, face.ref_value & face.read_mask},
            {24'h0, sbuf[p][s] & face.read_mask}
        );
        dp = !st.depth.enable || cmp(st.depth.func, zin, zbuf[p][s]);
        if (Float) sp = 1;
        if (st.stencil.enable && !Float) begin
          fsn_stencil_op_e op;
          op = !sp ? face.fail_op : !dp ? face.depth_fail_op : face.pass_op;
          sbuf[p][s] = (sbuf[p][s] & ~face.write_mask) |
              (sop(op, sbuf[p][s], face.ref_value) & face.write_mask);
        end
        if (sp && dp) begin
          passed[s] = 1;
          if (st.depth.enable && st.depth.write) zbuf[p][s] = zin;
        end
      end
      if (passed != 0) begin
        exp_id[key(tile, quads[id].qx, quads[id].qy)].push_back(id);
        exp_mask[key(tile, quads[id].qx, quads[id].qy)].push_back(passed);
      end
      if (!quads[id].dispatched && passed != 0)
        fail($sformatf("quad %0d passes but was killed", id));
      quads_checked++;
    end
    for (int qy = 0; qy < QuadSide; qy++) begin
      for (int qx = 0; qx < QuadSide; qx++) begin
        string k;
        int n_exp, n_obs;
        k = key(tile, qx, qy);
        n_exp = exp_id.exists(k) ? exp_id[k].size() : 0;
        n_obs = retired_list.exists(k) ? retired_list[k].size() : 0;
        if (n_exp != n_obs) begin
          fail($sformatf(
               "tile %0d quad (%0d,%0d): %0d retirements, expected %0d", tile, qx, qy, n_obs, n_exp
               ));
        end else begin
          for (int i = 0; i < n_exp; i++) begin
            if (exp_id[k][i] != retired_list[k][i] || exp_mask[k][i] != retired_mask[k][i])
              fail($sformatf(
                   "tile %0d quad (%0d,%0d) retirement %0d: quad %0d mask %h, expected quad %0d mask %h",
                   tile,
                   qx,
                   qy,
                   i,
                   retired_list[k][i],
                   retired_mask[k][i],
                   exp_id[k][i],
                   exp_mask[k][i]
                   ));
          end
        end
        for (int s = 0; s < 16; s++) begin
          logic [39:0] got;
          if (words.size() == 0) continue;
          got = words[qy*QuadSide+qx][40*s+:40];
          if (got != {sbuf[qy*QuadSide+qx][s], zbuf[qy*QuadSide+qx][s]})
            fail($sformatf(
                 "tile %0d quad (%0d,%0d) sample %0d: buffer %h, expected %h",
                 tile,
                 qx,
                 qy,
                 s,
                 got,
                 {
                   sbuf[qy*QuadSide+qx][s], zbuf[qy*QuadSide+qx][s]
                 }
                 ));
        end
      end
    end
    tiles_checked++;
    $display("tile %0d checked, %0d quads", tile, tile_quads[tile].size());
  endtask

  // beat driver
  bit abort_beats = 0;
  bit [1:0] buffer_free = 2'b11;
  int reverse_x, reverse_y;
  int depth_levels[8];

  task automatic send_beat(fsn_raster_beat_t b);
    beat <= b;
    beat_valid <= 1'b1;
    @(posedge clk);
    while (!beat_ready) @(posedge clk);
    beat_valid <= 1'b0;
  endtask

  task automatic run_tile(int tile, int buffer, int triangles, int positions);
    fsn_raster_beat_t b;
    tile_of_buffer[buffer] = tile;
    pass_of_tile[tile] = pass_id;
    tile_quads[tile] = {};
    b = '0;
    b.kind = RITEM_TILE_START;
    b.tile.tile_x = TILE_POS_W'(tile % 7);
    b.tile.tile_y = TILE_POS_W'(tile / 7);
    b.tile.buffer = buffer[0];
    if (Mode == 0 && tile % 3 == 2) begin
      b.tile.reload = 1'b1;
      reload_tile(tile, buffer);
    end
    send_beat(b);
    for (int t = 0; t < triangles && !abort_beats; t++) begin
      int slot;
      int beats;
      slot = $urandom_range(STATE_SETS - 1);
      b.kind = RITEM_TRIANGLE;
      b.slot = slot_t'(slot);
      b.front_facing = $urandom_range(1);
      b.handle = {32'(t), 32'(tile), 32'(slot)};
      b.draw_id = draw_id_t'(t);
      beats = $urandom_range(1, 4);
      for (int k = 0; k < beats && !abort_beats; k++) begin
        b.lane_valid = '0;
        for (int l = 0; l < Lanes; l++) begin
          quad_rec_t q;
          int qx, qy;
          int level;
          if ($urandom_range(3) == 0) continue;
          qx = ($urandom_range(positions - 1) << BankBits / 2) | (l & (BankBits > 0 ? 1 : 0));
          qy = ($urandom_range(positions - 1) << BankBits / 2) |
              ((l >> 1) & (BankBits > 0 ? 1 : 0));
          if (Mode == 3 && l == 0 && $urandom_range(1) == 0) begin
            qx = reverse_x;
            qy = reverse_y;
          end
          q.tile = tile;
          q.lane = l;
          q.qx = qx;
          q.qy = qy;
          q.slot = slot;
          q.facing = b.front_facing;
          q.coverage = 16'($urandom);
          if ($urandom_range(2) == 0) q.coverage = 16'hffff;
          if (q.coverage == 0) q.coverage = 16'h0001;
          level = depth_levels[$urandom_range(7)];
          for (int s = 0; s < 16; s++) begin
            q.z[s] = Z_W'(level) << 24;
            if ($urandom_range(3) == 0) q.z[s] = {1'b0, 16'($urandom), 32'($urandom)};
            if ($urandom_range(50) == 0) q.z[s] = Z_W'(1) << 48;
          end
          q.dispatched = 0;
          q.returned = 0;
          q.keep = '1;
          q.depth_valid = 0;
          b.lane_valid[l] = 1'b1;
          b.quad[l] = '0;
          b.quad[l].quad_x = (TILE_W - 1)'(qx);
          b.quad[l].quad_y = (TILE_W - 1)'(qy);
          b.quad[l].coverage = q.coverage;
          for (int s = 0; s < 16; s++) b.quad[l].depth[s] = q.z[s];
          b.quad[l].interp[0].inv_w = 32'(quads.size());
          tile_quads[tile].push_back(quads.size());
          quads.push_back(q);
        end
        if (b.lane_valid != 0) send_beat(b);
        if ($urandom_range(7) == 0) repeat ($urandom_range(4)) @(posedge clk);
      end
    end
    b = '0;
    b.kind = RITEM_TILE_END;
    b.tile.tile_x = TILE_POS_W'(tile % 7);
    b.tile.tile_y = TILE_POS_W'(tile / 7);
    b.tile.buffer = buffer[0];
    if (!abort_beats) send_beat(b);
  endtask

  // shader model
  typedef struct {
    longint due;
    fsn_return_t r;
    int id;
    int kind;
  } pending_ret_t;

  pending_ret_t due_q[Lanes][$];
  pending_ret_t inject_q[Lanes][$];
  bit shader_hold = 0;
  int lost_id = -1;
  bit dispatch_stall = 0;
  longint lost_time = 0;
  pending_ret_t lost_ret;
  bit stale_done = 0;
  int stale_live = -1;
  int alias_id[int];
  int dispatch_count = 0;
  int reverse_held[$];
  bit park[int];
  bit force_keep_all[int];
  bit force_undeclared[int];
  int reverse_events = 0;

  typedef struct {
    int id;
    fsn_tag_t tag;
  } port_entry_t;

  port_entry_t port_q[Lanes][$];
  bit port_open;
  int port_dispatched = 0;
  int stale_reports = 0;
  int early_returns = 0;

  assign port_open = (now % (PortStall + PortWindow)) >= PortStall;

  function automatic fsn_return_t make_return(int id, fsn_early_quad_t e);
    fsn_return_t r;
    fsn_render_state_t st;
    st = rstate[quads[id].slot];
    r = '0;
    r.tag = e.tag;
    for (int t = 0; t < RTS; t++)
    for (int p = 0; p < 4; p++) for (int c = 0; c < 4; c++) r.color[t][p][c] = 16'($urandom);
    r.color[0][0][0] = id[15:0];
    r.color[0][0][1] = id[31:16];
    r.keep = '1;
    if (st.flags.may_discard && $urandom_range(2) != 0) r.keep = 16'($urandom);
    if (!st.flags.may_discard && $urandom_range(12) == 0) r.keep = 16'($urandom);
    if (st.flags.shader_depth && $urandom_range(5) != 0) begin
      r.depth_valid = 1'b1;
      for (int p = 0; p < 4; p++) begin
        case ($urandom_range(
            9
        ))
          0: r.depth[p] = 32'hbf000000;
          1: r.depth[p] = 32'h3fc00000;
          2: r.depth[p] = 32'h7fc00000;
          3: r.depth[p] = 32'h00000000;
          default: r.depth[p] = {2'b00, 6'h3e + 6'($urandom_range(1)), 24'($urandom)};
        endcase
      end
    end
    if (!st.flags.shader_depth && $urandom_range(12) == 0) begin
      r.depth_valid = 1'b1;
      r.depth[0] = 32'h3e800000;
    end
    if (force_keep_all.exists(id)) r.keep = '1;
    if (force_undeclared.exists(id)) begin
      r.keep = '0;
      r.depth_valid = 1'b1;
      for (int p = 0; p < 4; p++) r.depth[p] = 32'h3f800000;
    end
    return r;
  endfunction

  // the return that the block takes for a quad
  function automatic void note_taken(int id, fsn_return_t r);
    fsn_render_state_t st;
    st = rstate[quads[id].slot];
    quads[id].keep = r.keep;
    quads[id].depth_valid = r.depth_valid;
    for (int p = 0; p < 4; p++) quads[id].depth[p] = r.depth[p];
    quads[id].returned = 1;
    if ((!st.flags.may_discard && ((~r.keep & quads[id].disp_coverage) != 0)) ||
        (!st.flags.shader_depth && r.depth_valid))
      exp_undeclared++;
  endfunction

  for (genvar l = 0; l < Lanes; l++) begin : g_shader
    // dispatch side
    always @(posedge clk) begin
      if (rst_n)
        early_ready[l] <= !dispatch_stall && ((Mode == 6) || ($urandom_range(
            99
        ) < 75)) && ((Mode != 7) || (port_q[l].size() < PortDepth - 1));
      if (rst_n && early_valid[l] && early_ready[l]) begin
        int id;
        pending_ret_t pr;
        id = early[l].interp[0].inv_w;
        if (early[l].tag.idx % Lanes != l) fail("tag dispatched on a foreign lane");
        if (held.exists(early[l].tag.idx))
          fail($sformatf("tag %0d dispatched twice", early[l].tag.idx));
        held[early[l].tag.idx] = id;
        held_count[l]++;
        if (held_count[l] > max_held[l]) max_held[l] = held_count[l];
        if (id >= quads.size()) begin
          fail("unknown quad dispatched");
        end else begin
          if (quads[id].dispatched) fail($sformatf("quad %0d dispatched twice", id));
          if ((early[l].coverage & ~quads[id].coverage) != 0) fail("dispatch coverage grew");
          if (early[l].coverage == 0) fail("quad dispatched with no sample left");
          quads[id].dispatched = 1;
          quads[id].disp_coverage = early[l].coverage;
          quads[id].tag = early[l].tag.idx;
          // the lost quad's return comes back once its tag index is live with its generation again
          if (Mode == 2 && pass_id > 0 && !stale_done && early[l].tag == lost_ret.r.tag) begin
            stale_done = 1;
            alias_id[lost_id] = id;
            inject_q[l].push_back(lost_ret);
            stale_live = id;
          end
          dispatch_count++;
          pr.id = id;
          pr.kind = 0;
          pr.r = make_return(id, early[l]);
          pr.due = now + $urandom_range(50, 300);
          // the lost quad takes a low index, which the next pass reuses soon
          if (Mode == 2 && dispatch_count >= 700 && lost_id < 0 && early[l].tag.idx / Lanes < 4) begin
            lost_id   = id;
            lost_time = now;
            // with the shader taking no quad, the hold queue fills before the abort
            if (StallAbort) dispatch_stall = 1;
            lost_ret = pr;
            lost_ret.kind = 0;
          end else if (park.exists(id)) begin
            due_q[l].push_back(pr);
            due_q[l][$].due = -1;
          end else if (Mode == 3 && quads[id].qx == reverse_x && quads[id].qy == reverse_y) begin
            reverse_held.push_back(id);
            due_q[l].push_back(pr);
            due_q[l][$].due = -1;
          end else begin
            due_q[l].push_back(pr);
            // the return is due only once the port has taken the quad
            if (Mode == 7) begin
              due_q[l][$].due = -1;
              port_q[l].push_back('{id: id, tag: early[l].tag});
            end
          end
        end
      end
    end

    // dispatch reports, registered once as the barycentric unit sends them
    always @(posedge clk) begin
      if (!rst_n) begin
        dispatched_valid[l] <= 1'b0;
      end else if (Mode != 7) begin
        dispatched_valid[l] <= early_valid[l] && early_ready[l];
        dispatched_tag[l]   <= early[l].tag;
      end else begin
        dispatched_valid[l] <= 1'b0;
        if (port_open && port_q[l].size() > 0) begin
          port_entry_t entry;
          entry = port_q[l].pop_front();
          dispatched_valid[l] <= 1'b1;
          dispatched_tag[l]   <= entry.tag;
          port_dispatched++;
          // some returns come in the cycle after the handshake, with the report
          for (int i = 0; i < due_q[l].size(); i++) begin
            if (due_q[l][i].id == entry.id && due_q[l][i].due < 0 && due_q[l][i].kind == 0) begin
              if ($urandom_range(7) == 0) begin
                due_q[l][i].due = now;
                early_returns++;
              end else begin
                due_q[l][i].due = now + $urandom_range(10, 40);
              end
            end
          end
        end
      end
    end

    // a report whose index is live again under another generation must be ignored
    always @(posedge clk) begin
      if (rst_n && dispatched_valid[l]) begin
        int index;
        index = int'(dispatched_tag[l].idx) / Lanes;
        if (dut_qord.g_lane[l].u_lane.u_tags.state_q[index] == fsn_qord_pkg::TAG_WAIT &&
            dut_qord.g_lane[l].u_lane.u_tags.gen_q[index] != dispatched_tag[l].gen)
          stale_reports++;
      end
    end

    // return side: injections first, then the earliest due return
    always @(posedge clk) begin
      if (!rst_n) begin
        ret_valid[l] <= 1'b0;
      end else begin
        if (ret_valid[l] && ret_ready[l]) begin
          ret_valid[l] <= 1'b0;
        end
        if (!(ret_valid[l] && !ret_ready[l])) begin
          pending_ret_t pick;
          int found;
          found = -1;
          if (inject_q[l].size() > 0) begin
            pick  = inject_q[l].pop_front();
            found = 1;
          end else if (!shader_hold) begin
            longint best;
            best = now + 1;
            for (int i = 0; i < due_q[l].size(); i++) begin
              if (due_q[l][i].due >= 0 && due_q[l][i].due <= best) begin
                best  = due_q[l][i].due;
                found = i;
              end
            end
            if (found >= 0) begin
              pick = due_q[l][found];
              due_q[l].delete(found);
            end
          end
          if (found >= 0) begin
            ret[l] <= pick.r;
            ret_valid[l] <= 1'b1;
            if (pick.kind == 0) begin
              held.delete(pick.r.tag.idx);
              held_count[l]--;
              if (pick.id == lost_id && stale_live >= 0) begin
                note_taken(stale_live, pick.r);
                for (int i = 0; i < due_q[l].size(); i++) begin
                  if (due_q[l][i].id == stale_live) begin
                    due_q[l][i].kind = 1;
                    exp_dupclass++;
                  end
                end
              end else if (pass_of_tile[quads[pick.id].tile] == pass_id && !ctrl.abort)
                note_taken(pick.id, pick.r);
              // a second copy right behind, dropped as a duplicate
              if (Mode == 1 && $urandom_range(30) == 0) begin
                pending_ret_t copy;
                copy = pick;
                copy.kind = 1;
                inject_q[l].push_back(copy);
                exp_dupclass++;
              end
            end
          end
        end
      end
    end
  end

  // bogus returns on live tags, chosen between edges so the victim is still held
  always @(negedge clk) begin
    if (rst_n && (Mode == 1 || Mode == 7) && !shader_hold && $urandom_range(60) == 0) begin
      int l;
      int which;
      l = $urandom_range(Lanes - 1);
      which = $urandom_range(2);
      if (due_q[l].size() > 0 && inject_q[l].size() == 0) begin
        pending_ret_t victim;
        pending_ret_t bogus;
        int i;
        i = $urandom_range(due_q[l].size() - 1);
        victim = due_q[l][i];
        bogus = victim;
        bogus.kind = 1;
        bogus.r.color[0][0] = ~victim.r.color[0][0];
        if (which == 0) begin
          bogus.r.tag.gen = victim.r.tag.gen + 1'b1;
          inject_q[l].push_back(bogus);
          exp_gen++;
        end else if (which == 1 && Lanes > 1) begin
          int other;
          other = (l + 1) % Lanes;
          if (inject_q[other].size() == 0) begin
            inject_q[other].push_back(bogus);
            exp_lane++;
          end
        end else if (which == 2) begin
          // a spoof on a live tag is taken in its place, and the real return is the duplicate
          bogus.r.color[0][0] = victim.r.color[0][0];
          bogus.r.color[1][0] = 16'h5a5a;
          bogus.r.keep = victim.r.keep;
          bogus.kind = 0;
          due_q[l].delete(i);
          inject_q[l].push_back(bogus);
          victim.kind = 1;
          inject_q[l].push_back(victim);
          exp_dupclass++;
        end
      end
    end
  end

  // retirements
  for (genvar l = 0; l < Lanes; l++) begin : g_retire
    always @(posedge clk) begin
      if (rst_n) retire_ready[l] <= (Mode == 6) || ($urandom_range(99) < 75);
      if (rst_n && retire_valid[l] && retire_ready[l]) begin
        int id;
        int tile;
        id = {retire[l].color[0][0][1], retire[l].color[0][0][0]};
        if (alias_id.exists(id)) id = alias_id[id];
        tile = tile_of_buffer[retire[l].buffer];
        if (id < 0 || id >= quads.size()) begin
          fail("retirement of an unknown quad");
        end else if (pass_of_tile[tile] == pass_id && !ctrl.abort) begin
          if (quads[id].tile != tile || quads[id].qx != retire[l].quad_x || quads[id].qy != retire[l].quad_y)
            fail($sformatf("quad %0d retired at a foreign position", id));
          if (!quads[id].returned) fail($sformatf("quad %0d retired before its return", id));
          if (retire[l].mask != 0) begin
            retired_list[key(tile, retire[l].quad_x, retire[l].quad_y)].push_back(id);
            retired_mask[key(tile, retire[l].quad_x, retire[l].quad_y)].push_back(retire[l].mask);
          end
        end
      end
    end
  end

  // same-cycle cases of the interlock, counted from inside the units
  int link_race = 0, ready_race = 0, forward_s2 = 0, forward_s3 = 0, demoted = 0;
  int undeclared_early = 0, undeclared_demoted = 0;
  for (genvar l = 0; l < Lanes; l++) begin : g_cover
    always @(posedge clk) begin
      if (rst_n) begin
        if (dut_qord.g_lane[l].u_lane.u_tags.issue_i && dut_qord.g_lane[l].u_lane.u_tags.issue_last &&
            dut_qord.g_lane[l].u_lane.link_fire &&
            dut_qord.g_lane[l].u_lane.issue.buffer == dut_qord.g_lane[l].u_lane.hold.buffer &&
            dut_qord.g_lane[l].u_lane.issue.pos == dut_qord.g_lane[l].u_lane.link_pos)
          link_race++;
        if (dut_qord.g_lane[l].u_lane.u_tags.issue_i && !dut_qord.g_lane[l].u_lane.u_tags.issue_last &&
            dut_qord.g_lane[l].u_lane.ret_accept &&
            dut_qord.g_lane[l].u_lane.u_tags.succ_q[dut_qord.g_lane[l].u_lane.issue.tag] ==
            dut_qord.g_lane[l].u_lane.ret_local)
          ready_race++;
        if (dut_qord.g_lane[l].u_lane.alloc_fire && dut_qord.g_lane[l].u_lane.alloc_early_ok_i &&
            dut_qord.g_lane[l].u_lane.alloc_late)
          demoted++;
        if (dut_qord.g_lane[l].u_lane.u_tags.issue_i && dut_qord.g_lane[l].u_lane.issue_undeclared) begin
          if (!dut_qord.g_lane[l].u_lane.issue.late) undeclared_early++;
          else if (dut_qord.g_lane[l].u_lane.issue.ctx.flags == '0) undeclared_demoted++;
        end
        if (dut_zs.g_lane[l].u_lane.s1_valid_q && dut_zs.g_lane[l].u_lane.s1_q.op == ZS_EARLY) begin
          if (dut_zs.g_lane[l].u_lane.s2_valid_q && dut_zs.g_lane[l].u_lane.s2_q.write &&
              dut_zs.g_lane[l].u_lane.s2_q.addr == dut_zs.g_lane[l].u_lane.s1_q.addr)
            forward_s2++;
          else if (dut_zs.g_lane[l].u_lane.s3_valid_q &&
                   dut_zs.g_lane[l].u_lane.s3_addr_q == dut_zs.g_lane[l].u_lane.s1_q.addr)
            forward_s3++;
        end
      end
    end
  end

  // no transfer in reset or in the first cycle after it
  logic rst_seen = 1'b0;
  int   first_cycle_offers = 0;
  always @(posedge clk) begin
    if (!rst_seen || !rst_n) begin
      if ((beat_valid && beat_ready) || (zbuf_req_valid && zbuf_req_ready) || ((ret_valid & ret_ready) != 0))
        fail("a transfer was taken in reset or in the first cycle after it");
      if (rst_n && zbuf_req_valid) first_cycle_offers++;
    end
    rst_seen <= rst_n;
  end

  // errors
  always @(posedge clk) begin
    if (rst_n && err_valid) begin
      if (!obs.exists(int'(err.code))) obs[int'(err.code)] = 0;
      obs[int'(err.code)]++;
      if (err.code == ERR_QUAD_LOST) begin
        lost_seen++;
        $display("lost quad reported %0d cycles after its dispatch", now - lost_time);
        if (now - lost_time < AgeLimit - 20 || now - lost_time > AgeLimit * 5 / 4 + 60)
          fail("lost quad reported outside the age window");
        if (!err.abort) fail("lost quad logged without abort");
      end
    end
  end

  // tile completion and spill reads
  int done_tiles[$];
  always @(posedge clk) begin
    if (rst_n) tile_done_ready <= (Mode == 6) || ($urandom_range(99) < 60);
    if (rst_n && tile_done_valid && tile_done_ready)
      done_tiles.push_back(tile_of_buffer[tile_done.tile.buffer]);
  end

  // a reloaded tile starts from words written through the spill port
  task automatic reload_tile(int tile, int buffer);
    logic [639:0] words[];
    words = new[TileQuads];
    zbuf_lock.get(1);
    for (int w = 0; w < TileQuads; w++) begin
      words[w] = '0;
      for (int s = 0; s < 16; s++) begin
        words[w][40*s+:32] = Float ? 32'($urandom_range(32'h3f800000)) :
            32'(depth_levels[$urandom_range(7)] + $urandom_range(3));
        words[w][40*s+32+:8] = Float ? 8'h00 : 8'($urandom_range(3));
      end
      zbuf_req.write  <= 1'b1;
      zbuf_req.buffer <= buffer[0];
      zbuf_req.word   <= 8'(w);
      zbuf_req.data   <= words[w];
      zbuf_req_valid  <= 1'b1;
      @(posedge clk);
      while (!zbuf_req_ready) @(posedge clk);
      zbuf_req_valid <= 1'b0;
      if ($urandom_range(3) == 0) @(posedge clk);
    end
    zbuf_lock.put(1);
    reload_words[tile] = words;
    reloads++;
  endtask

  task automatic spill_tile(int tile, int buffer);
    logic [639:0] words[];
    int sent_count, got;
    words = new[TileQuads];
    got   = 0;
    zbuf_lock.get(1);
    fork
      begin
        for (int w = 0; w < TileQuads; w++) begin
          zbuf_req.write  <= 1'b0;
          zbuf_req.buffer <= buffer[0];
          zbuf_req.word   <= 8'(w);
          zbuf_req.data   <= '0;
          zbuf_req_valid  <= 1'b1;
          @(posedge clk);
          while (!zbuf_req_ready) @(posedge clk);
          zbuf_req_valid <= 1'b0;
          if ($urandom_range(3) == 0) @(posedge clk);
        end
      end
      begin
        while (got < TileQuads) begin
          @(posedge clk);
          if (zbuf_rsp_valid) begin
            words[got] = zbuf_rsp.data;
            got++;
          end
        end
      end
    join
    zbuf_lock.put(1);
    check_tile(tile, words);
  endtask

  // quiet-time unknown tags
  task automatic inject_unknown(int count);
    for (int i = 0; i < count; i++) begin
      pending_ret_t pr;
      int l;
      l = $urandom_range(Lanes - 1);
      pr.r = '0;
      pr.r.tag.idx = TAG_IDX_W'(($urandom_range(LaneTags - 1) * Lanes) + l);
      pr.r.tag.gen = 2'($urandom);
      pr.kind = 1;
      pr.id = -1;
      inject_q[l].push_back(pr);
      exp_unknown++;
    end
    repeat (40) @(posedge clk);
  endtask

  // directed races on lane 0, one quad per beat
  function automatic fsn_raster_beat_t one_quad(int tile, int slot, int qx, int qy, int level);
    fsn_raster_beat_t b;
    quad_rec_t q;
    b = '0;
    b.kind = RITEM_TRIANGLE;
    b.slot = slot_t'(slot);
    b.front_facing = 1'b1;
    q.tile = tile;
    q.lane = 0;
    q.qx = qx;
    q.qy = qy;
    q.slot = slot;
    q.facing = 1'b1;
    q.coverage = 16'hffff;
    for (int s = 0; s < 16; s++) q.z[s] = Z_W'(level) << 24;
    q.dispatched = 0;
    q.returned = 0;
    q.keep = '1;
    q.depth_valid = 0;
    q.tag = -1;
    b.lane_valid[0] = 1'b1;
    b.quad[0].quad_x = (TILE_W - 1)'(qx);
    b.quad[0].quad_y = (TILE_W - 1)'(qy);
    b.quad[0].coverage = q.coverage;
    for (int s = 0; s < 16; s++) b.quad[0].depth[s] = q.z[s];
    b.quad[0].interp[0].inv_w = 32'(quads.size());
    tile_quads[tile].push_back(quads.size());
    quads.push_back(q);
    return b;
  endfunction

  function automatic int local_pos(int qx, int qy);
    return (Lanes > 1) ? ((qy >> 1) * (QuadSide / 2) + (qx >> 1)) : (qy * QuadSide + qx);
  endfunction

  task automatic run_races();
    fsn_raster_beat_t b;
    int tile;
    tile = tiles_started;
    tiles_started++;
    tile_of_buffer[0] = tile;
    pass_of_tile[tile] = pass_id;
    tile_quads[tile] = {};
    b = '0;
    b.kind = RITEM_TILE_START;
    send_beat(b);

    // two early tests of one position on consecutive cycles, then one cycle apart
    for (int trial = 0; trial < 4; trial++) begin
      send_beat(one_quad(tile, 0, 2 * trial, 0, 0));
      send_beat(one_quad(tile, 0, 2 * trial, 0, 32'h800000));
      send_beat(one_quad(tile, 0, 2 * trial, 2, 0));
      @(posedge clk);
      send_beat(one_quad(tile, 0, 2 * trial, 2, 32'h800000));
    end

    // a discard quad reaches dispatch in the cycle the position's only quad retires, tried at
    // a range of offsets between that quad's return and the discard quad's beat
    for (int trial = 0; trial < 30 && link_race == 0; trial++) begin
      int qx, qy, first, wait_cycles;
      qx = 2 * (trial % 8);
      qy = 4 + 2 * ((trial / 8) % 4);
      // the small build has one lane and 8 quads a side
      if (Lanes == 1) begin
        qx = trial % 8;
        qy = 4 + (trial / 8) % 4;
      end
      first = quads.size();
      park[first] = 1;
      send_beat(one_quad(tile, 2, qx, qy, 32'h400000));
      wait_cycles = 0;
      while (!quads[first].dispatched && wait_cycles < 2000) begin
        @(posedge clk);
        wait_cycles++;
      end
      repeat (20) @(posedge clk);
      fork
        begin
          repeat (trial % 5) @(posedge clk);
          for (int i = 0; i < due_q[0].size(); i++)
          if (due_q[0][i].id == first) due_q[0][i].due = now;
        end
        begin
          repeat ((trial / 5) % 5) @(posedge clk);
          send_beat(one_quad(tile, 1, qx, qy, 32'h200000));
        end
      join
      repeat (400) @(posedge clk);
    end

    // a return arrives in the cycle its predecessor's retirement makes it the oldest
    for (int trial = 0; trial < 30 && ready_race == 0; trial++) begin
      int qx, qy, first, second, wait_cycles;
      qx = 2 * (trial % 8);
      qy = 12 + 2 * ((trial / 8) % 2);
      if (Lanes == 1) begin
        qx = trial % 8;
        qy = qy / 2;
      end
      first = quads.size();
      send_beat(one_quad(tile, 2, qx, qy, 32'h300000));
      second = quads.size();
      park[second] = 1;
      send_beat(one_quad(tile, 2, qx, qy, 32'h100000));
      wait_cycles = 0;
      do begin
        @(negedge clk);
        wait_cycles++;
      end while (!(quads[first].tag >= 0 && dut_qord.g_lane[0].u_lane.u_reorder.read_valid_q &&
                   TAG_IDX_W'(dut_qord.g_lane[0].u_lane.u_reorder.read_tag_q) * Lanes ==
                   quads[first].tag) && wait_cycles < 2000);
      for (int i = 0; i < due_q[0].size(); i++) if (due_q[0][i].id == second) due_q[0][i].due = now;
      repeat (400) @(posedge clk);
    end

    // undeclared keep and depth on a demoted quad, an early quad, and a quad alone
    for (int run = 0; run < 3; run++) begin
      int qx, qy, first, second;
      qx = (Lanes > 1) ? 10 + 2 * run : 1 + 2 * run;
      qy = (Lanes > 1) ? 14 : 7;
      if (run < 2) begin
        first = quads.size();
        force_keep_all[first] = 1;
        if (run == 0) park[first] = 1;
        send_beat(one_quad(tile, 1, qx, qy, 32'h600000));
        if (run == 1) repeat (600) @(posedge clk);
      end
      second = quads.size();
      force_undeclared[second] = 1;
      send_beat(one_quad(tile, 2, qx, qy, 32'h500000));
      if (run == 0) begin
        repeat (100) @(posedge clk);
        for (int i = 0; i < due_q[0].size(); i++)
        if (due_q[0][i].id == first) due_q[0][i].due = now;
      end
      repeat (400) @(posedge clk);
    end

    b = '0;
    b.kind = RITEM_TILE_END;
    send_beat(b);
    wait (done_tiles.size() > 0);
    void'(done_tiles.pop_front());
    spill_tile(tile, 0);
  endtask

  // opaque layers drawn front to back over whole tiles, one beat per 2x2 group of quads
  longint rate_first = -1, rate_last = 0;
  int  rate_quads = 0;
  real rate;

  task automatic run_layers(int tile, int buffer, int layers);
    fsn_raster_beat_t b;
    tile_of_buffer[buffer] = tile;
    pass_of_tile[tile] = pass_id;
    tile_quads[tile] = {};
    b = '0;
    b.kind = RITEM_TILE_START;
    b.tile.tile_x = TILE_POS_W'(tile);
    b.tile.buffer = buffer[0];
    send_beat(b);
    for (int layer = 0; layer < layers; layer++) begin
      for (int k = 0; k < TileQuads / Lanes; k++) begin
        b = '0;
        b.kind = RITEM_TRIANGLE;
        b.tile.tile_x = TILE_POS_W'(tile);
        b.tile.buffer = buffer[0];
        for (int l = 0; l < Lanes; l++) begin
          quad_rec_t q;
          int qx, qy;
          if (Lanes > 1) begin
            qx = 2 * (k % (QuadSide / 2)) + (l & 1);
            qy = 2 * (k / (QuadSide / 2)) + (l >> 1);
          end else begin
            qx = k % QuadSide;
            qy = k / QuadSide;
          end
          q.tile = tile;
          q.lane = l;
          q.qx = qx;
          q.qy = qy;
          q.slot = 0;
          q.facing = 1'b1;
          q.coverage = 16'hffff;
          for (int s = 0; s < 16; s++) q.z[s] = Z_W'(32'h100000 + 32'h100000 * layer) << 24;
          q.dispatched = 0;
          q.returned = 0;
          q.keep = '1;
          q.depth_valid = 0;
          q.tag = -1;
          b.lane_valid[l] = 1'b1;
          b.quad[l].quad_x = (TILE_W - 1)'(qx);
          b.quad[l].quad_y = (TILE_W - 1)'(qy);
          b.quad[l].coverage = q.coverage;
          for (int s = 0; s < 16; s++) b.quad[l].depth[s] = q.z[s];
          b.quad[l].interp[0].inv_w = 32'(quads.size());
          tile_quads[tile].push_back(quads.size());
          quads.push_back(q);
        end
        send_beat(b);
        if (rate_first < 0) rate_first = now;
        rate_last = now;
        rate_quads += Lanes;
      end
    end
    b = '0;
    b.kind = RITEM_TILE_END;
    b.tile.tile_x = TILE_POS_W'(tile);
    b.tile.buffer = buffer[0];
    send_beat(b);
  endtask

  task automatic run_pass(int tiles, int triangles, int positions);
    int next_tile;
    next_tile = tiles_started;
    fork
      begin
        for (int t = 0; t < tiles && !abort_beats; t++) begin
          int buffer;
          buffer = t % 2;
          while (!buffer_free[buffer] && !abort_beats) @(posedge clk);
          if (abort_beats) break;
          buffer_free[buffer] = 0;
          if (Mode == 6) run_layers(next_tile + t, buffer, triangles);
          else run_tile(next_tile + t, buffer, triangles, positions);
        end
      end
      begin
        int finished;
        finished = 0;
        while (finished < tiles && !abort_beats) begin
          @(posedge clk);
          if (done_tiles.size() > 0) begin
            int tile;
            tile = done_tiles.pop_front();
            if (tile != next_tile + finished) fail("tiles completed out of order");
            // the quad-rate workload keeps no depth, so its tiles are not spilled
            if (Mode == 6) begin
              logic [639:0] none[];
              check_tile(tile, none);
            end else begin
              spill_tile(tile, (tile - next_tile) % 2);
            end
            buffer_free[(tile-next_tile)%2] = 1;
            finished++;
          end
        end
      end
    join
    tiles_started += tiles;
  endtask


  // hold queue fill, with the fill when an abort rises and the cycles full with no free tag
  int hold_peak = 0;
  int hold_at_abort = 0;
  int hold_full_no_tag = 0;
  logic abort_q = 1'b0;

  // lost quad: abort, reclaim, and late returns read as unknown
  longint abort_start;
  always @(posedge clk) begin
    if (rst_n && err_valid && err.code == ERR_QUAD_LOST && !ctrl.abort) begin
      abort_beats = 1;
      shader_hold = 1;
      abort_start = now;
      ctrl.abort <= 1'b1;
    end
  end

  // the quad on offer is taken only 50 cycles into the abort
  always @(posedge clk) begin
    if (dispatch_stall && ctrl.abort) begin
      repeat (50) @(posedge clk);
      dispatch_stall = 0;
    end
  end

  initial begin
    int positions;
    beat_valid = 0;
    beat = '0;
    zbuf_req_valid = 0;
    zbuf_req = '0;
    ret = '0;
    ctrl = '0;
    ctrl.age_limit = 16'(AgeLimit);
    pass = '0;
    pass.depth_format = Float ? DEPTH_D32F : DEPTH_D24S8;
    pass.depth_clear = Float ? 32'h3f400000 : 32'h00c00000 + 32'($urandom_range(255));
    pass.stencil_clear = 8'($urandom_range(3));
    for (int i = 0; i < 8; i++) depth_levels[i] = $urandom_range(16'hffff) << 8;
    depth_levels[0] = 32'h00c00000;
    for (int s = 0; s < STATE_SETS; s++) rstate[s] = random_state(s % 4);
    // the never-passing depth test in every run, which the draws above can miss
    rstate[STATE_SETS-1].depth.enable = 1'b1;
    rstate[STATE_SETS-1].depth.func   = CMP_NEVER;
    if (Mode == 3) begin
      rstate[0].depth.func = CMP_ALWAYS;
      rstate[0].depth.early_enable = 1;
      reverse_x = 0;
      reverse_y = 0;
    end
    for (int l = 0; l < Lanes; l++) begin
      max_held[l]   = 0;
      held_count[l] = 0;
    end
    positions = (Mode == 0) ? 2 : QuadSide >> (BankBits / 2);
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    repeat (5) @(posedge clk);

    if (Mode == 1) inject_unknown(20);

    fork
      begin
        if (Mode == 3) begin
          // one pixel's quads come back youngest first once the others are out
          int last_size;
          longint last_change;
          last_size   = 0;
          last_change = 0;
          forever begin
            @(posedge clk);
            if (reverse_held.size() != last_size) begin
              last_size   = reverse_held.size();
              last_change = now;
            end
            if (reverse_held.size() >= 10 || (reverse_held.size() > 0 && now - last_change > 500)) begin
              reverse_events++;
              for (int i = reverse_held.size() - 1; i >= 0; i--) begin
                for (int l = 0; l < Lanes; l++) begin
                  for (int j = 0; j < due_q[l].size(); j++) begin
                    if (due_q[l][j].id == reverse_held[i])
                      due_q[l][j].due = now + (reverse_held.size() - i);
                  end
                end
              end
              reverse_held = {};
              last_size = 0;
            end
          end
        end
      end
      begin
        repeat (Cycles) @(posedge clk);
        fail("cycle limit reached");
        $fatal(1, "cycle limit");
      end
      begin
        // tag exhaustion: with every return held, dispatch must stop and later resume
        if (Mode == 0) begin
          int held_total;
          int last_dispatch;
          wait (dispatch_count >= 600);
          shader_hold = 1;
          repeat (400) begin
            @(posedge clk);
            if (beat_valid && !beat_ready) exhaust_stall++;
            held_total = 0;
            for (int l = 0; l < Lanes; l++) held_total += held_count[l];
            if (held_total > Tags) fail("more quads held than tags");
          end
          last_dispatch = dispatch_count;
          repeat (300) @(posedge clk);
          if (dispatch_count != last_dispatch) fail("dispatch went on with every return held");
          $display("tag exhaustion: %0d stalled beat cycles, %0d quads held", exhaust_stall,
                   held_total);
          if (exhaust_stall < 150) fail("no stall on tag exhaustion");
          shader_hold  = 0;
          exhaust_done = 1;
        end
      end
    join_none

    // traffic
    case (Mode)
      0: run_pass(8, 120, 2);
      1: run_pass(6, 100, 3);
      2: run_pass(6, 150, 4);
      3: run_pass(4, 100, 2);
      7: begin
        run_pass(6, 150, 8);
        $display("port: %0d quads dispatched, %0d returned in the cycle after, %0d stale reports",
                 port_dispatched, early_returns, stale_reports);
        if (port_dispatched == 0 || early_returns == 0 || stale_reports == 0)
          fail("no dispatch through the modelled port, return right after it or stale report");
      end
      6: begin
        rstate[0] = random_state(0);
        rstate[0].depth = '{
            enable: 1'b1,
            write: 1'b1,
            func: CMP_LESS,
            early_enable: 1'b1,
            hiz_enable: 1'b0
        };
        rstate[0].stencil.enable = 1'b0;
        run_pass(6, 8, 0);
        rate = real'(rate_quads) / real'(rate_last - rate_first + 1);
        $display("quad rate %0.2f per clock over %0d quads, figure %0.1f", rate, rate_quads,
                 (Lanes > 1) ? 3.6 : 0.9);
        if (rate < ((Lanes > 1) ? 3.6 : 0.9)) fail("quad rate below the figure");
      end
      5: begin
        rstate[0] = random_state(0);
        rstate[0].depth = '{
            enable: 1'b1,
            write: 1'b1,
            func: CMP_LESS,
            early_enable: 1'b1,
            hiz_enable: 1'b0
        };
        rstate[0].stencil.enable = 1'b0;
        rstate[1] = rstate[0];
        rstate[1].flags.may_discard = 1'b1;
        rstate[2] = rstate[0];
        rstate[2].depth.func = CMP_ALWAYS;
        run_races();
      end
      default: begin
        fork : traffic
          run_pass(6, 150, 2);
        join_none
        wait (dispatch_count >= 500);
        @(negedge clk);
        rst_n <= 1'b0;
        disable traffic;
        beat_valid <= 1'b0;
        zbuf_req_valid <= 1'b0;
        zbuf_lock = new(1);
        repeat (3) begin
          @(negedge clk);
          if (beat_ready || (ret_ready != 0) || zbuf_req_ready) fail("a port is ready in reset");
        end
        // the test's view of the pass goes with the reset
        for (int l = 0; l < Lanes; l++) begin
          due_q[l] = {};
          inject_q[l] = {};
          held_count[l] = 0;
        end
        held.delete();
        done_tiles  = {};
        buffer_free = 2'b11;
        pass_id++;
        obs.delete();
        exp_undeclared = 0;
        // tiles keep their numbers, the interrupted ones are never checked
        tiles_started += 6;
        // requests wait on every port in the first cycle after the reset
        begin
          pending_ret_t pr;
          pr.r = '0;
          pr.r.tag.idx = TAG_IDX_W'(Lanes);
          pr.kind = 1;
          pr.id = -1;
          inject_q[0].push_back(pr);
          exp_unknown = 1;
        end
        zbuf_req.write <= 1'b0;
        zbuf_req.buffer <= 1'b1;
        zbuf_req.word <= '0;
        zbuf_req_valid <= 1'b1;
        rst_n <= 1'b1;
        @(posedge clk);
        @(posedge clk);
        while (!zbuf_req_ready) @(posedge clk);
        zbuf_req_valid <= 1'b0;
        repeat (5) @(posedge clk);
        run_pass(4, 100, 2);
      end
    endcase

    if (Mode == 2) begin
      if (lost_id < 0 || lost_seen != 1)
        fail($sformatf("lost quad %0d reported %0d times", lost_id, lost_seen));
      shader_hold = 1;
      wait (ctrl.abort);
      wait (qord_status.idle && zs_status.idle);
      if (now - abort_start > 10000) fail("not idle within 10,000 cycles of the abort");
      $display("idle %0d cycles after the lost quad report", now - abort_start);
      @(posedge clk);
      ctrl.abort <= 1'b0;
      // held returns of the aborted pass come back late and are logged as unknown
      for (int l = 0; l < Lanes; l++) begin
        exp_unknown += due_q[l].size();
        for (int i = 0; i < due_q[l].size(); i++) begin
          due_q[l][i].kind = 1;
          due_q[l][i].due  = now;
        end
      end
      held.delete();
      for (int l = 0; l < Lanes; l++) held_count[l] = 0;
      exp_unknown_max = exp_unknown + Lanes;
      // quads of the aborted pass that had returned but not retired are never checked
      und_restart = obs.exists(ERR_UNDECLARED) ? obs[ERR_UNDECLARED] : 0;
      exp_und_restart = exp_undeclared;
      if (und_restart > exp_und_restart) fail("undeclared count of the aborted pass");
      pass_id++;
      abort_beats = 0;
      done_tiles  = {};
      buffer_free = 2'b11;
      shader_hold = 0;
      repeat (400) @(posedge clk);
      run_pass(4, 80, 4);
    end

    // drain
    repeat (400) @(posedge clk);
    wait (qord_status.idle && zs_status.idle);
    if (Mode == 1) inject_unknown(10);
    repeat (50) @(posedge clk);

    // error accounting
    begin
      int dup, unk, gen, lane, und;
      dup  = obs.exists(ERR_TAG_DUPLICATE) ? obs[ERR_TAG_DUPLICATE] : 0;
      unk  = obs.exists(ERR_TAG_UNKNOWN) ? obs[ERR_TAG_UNKNOWN] : 0;
      gen  = obs.exists(ERR_TAG_GENERATION) ? obs[ERR_TAG_GENERATION] : 0;
      lane = obs.exists(ERR_TAG_LANE) ? obs[ERR_TAG_LANE] : 0;
      und  = obs.exists(ERR_UNDECLARED) ? obs[ERR_UNDECLARED] : 0;
      $display("errors: unknown %0d duplicate %0d generation %0d lane %0d undeclared %0d lost %0d",
               unk, dup, gen, lane, und, lost_seen);
      $display("expected: unknown %0d generation %0d lane %0d duplicate class %0d undeclared %0d",
               exp_unknown, exp_gen, exp_lane, exp_dupclass, exp_undeclared);
      if (lane != exp_lane) fail("wrong-lane count");
      if (und - und_restart != exp_undeclared - exp_und_restart) fail("undeclared count");
      if (gen < exp_gen || unk < exp_unknown) fail("generation or unknown count");
      if (Mode == 2) begin
        // a return already on the port when the abort came may be taken or read as unknown
        if (unk + dup + gen > exp_unknown_max + exp_dupclass ||
            unk + dup + gen < exp_unknown + exp_dupclass)
          fail("tag errors after the abort");
        if (!stale_done) fail("no stale return of the lost quad");
      end else if (dup + unk + gen != exp_dupclass + exp_unknown + exp_gen) begin
        fail("tag error total");
      end
      if (Mode != 2 && lost_seen != 0) fail("unexpected lost quad");
    end
    for (int l = 0; l < Lanes; l++) begin
      $display("lane %0d: at most %0d of %0d tags held by the shader", l, max_held[l], LaneTags);
      if (max_held[l] > LaneTags) fail("more tags in flight than the lane owns");
    end
    if (tiles_checked == 0) fail("no tile checked");
    if (Mode == 3) begin
      $display("%0d groups of one pixel's quads returned in reverse order", reverse_events);
      if (reverse_events == 0) fail("no reverse-order group");
    end
    if (Mode == 0 && reloads == 0) fail("no reloaded tile");
    if (Mode == 0 && !exhaust_done) fail("no tag exhaustion phase");
    $display(
        "link race %0d, ready race %0d, forwarded %0d and %0d, demoted %0d, undeclared early %0d and demoted %0d",
        link_race, ready_race, forward_s2, forward_s3, demoted, undeclared_early,
        undeclared_demoted);
    if (Mode == 0 && demoted == 0) fail("no demoted quad");
    if (Mode == 5 && (link_race == 0 || ready_race == 0 || forward_s2 == 0 || forward_s3 == 0 ||
                      undeclared_early == 0 || undeclared_demoted == 0))
      fail("a same-cycle case of the interlock or an undeclared return was not reached");
    if (Mode == 4 && first_cycle_offers == 0) fail("no request in the first cycle after the reset");
    $display("hold queue: at most %0d quads, %0d at the abort, %0d cycles full with no free tag",
             hold_peak, hold_at_abort, hold_full_no_tag);
    $display("%0d tiles and %0d quads checked, %0d reloaded, %0d dispatched", tiles_checked,
             quads_checked, reloads, dispatch_count);
    if (errors == 0) $display("PASS %s", test_name());
    $finish;
  end

  // after every other process, so that their random streams stay as they were
  always @(posedge clk) abort_q <= ctrl.abort;

  for (genvar l = 0; l < Lanes; l++) begin : g_hold_probe
    always @(posedge clk) begin
      if (rst_n) begin
        if (int'(dut_qord.g_lane[l].u_lane.u_hold.count_q) > hold_peak) begin
          hold_peak = int'(dut_qord.g_lane[l].u_lane.u_hold.count_q);
        end
        if (ctrl.abort && !abort_q) begin
          hold_at_abort += int'(dut_qord.g_lane[l].u_lane.u_hold.count_q);
        end
        if (dut_qord.g_lane[l].u_lane.u_hold.full_o && !dut_qord.g_lane[l].u_lane.free_any) begin
          hold_full_no_tag++;
        end
      end
    end
  end

endmodule
