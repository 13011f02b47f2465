module tb_color;
  import fsn_pkg::*;

`ifdef TB_SMALL
  localparam fsn_cfg_t CFG = FSN_CFG_SMALL;
`else
  localparam fsn_cfg_t CFG = FSN_CFG_LARGE;
`endif
  typedef fsn_types#(CFG)::tag_t fsn_tag_t;
  typedef fsn_types#(CFG)::retire_t fsn_retire_t;
  typedef fsn_types#(CFG)::zs_req_t fsn_zs_req_t;
  typedef fsn_types#(CFG)::hiz_tighten_t fsn_hiz_tighten_t;
  typedef fsn_types#(CFG)::zs_rsp_t fsn_zs_rsp_t;
  localparam int unsigned Lanes = CFG.lanes;
  localparam int unsigned Targets = CFG.render_targets;
  localparam int unsigned Tile = CFG.tile_size;
  localparam int unsigned TileWidth = $clog2(Tile);
  localparam int unsigned MemBytes = 1 << 21;
  localparam int unsigned TargetRegion = 1 << 17;
  localparam int unsigned SpillRegion = 1 << 18;
  localparam int unsigned SpillArea = 1 << 19;
  localparam int unsigned DepthSpillArea = SpillArea + Targets * SpillRegion;
  localparam int unsigned HeaderArea = MemBytes - (1 << 16);

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1 clk = ~clk;

  logic [Lanes-1:0] retire_valid;
  fsn_retire_t [Lanes-1:0] retire;
  logic [Lanes-1:0] retire_ready;
  logic tile_done_valid;
  fsn_tile_done_t tile_done;
  logic tile_done_ready;
  fsn_render_state_t [STATE_SETS-1:0] rstate;
  fsn_pass_t pass;
  logic buffer_free_valid;
  logic buffer_free;
  logic buffer_held_valid;
  logic buffer_held;
  logic abort;
  logic cbuf_req_valid;
  fsn_cbuf_req_t cbuf_req;
  logic cbuf_req_ready;
  logic cbuf_rsp_valid;
  logic clear_buffer;
  logic [1:0] clear_target;
  logic [$clog2(CFG.tile_size)-2:0] clear_row;
  logic [CFG.tile_size/2-1:0] clear_flags;
  fsn_cbuf_rsp_t cbuf_rsp;
  logic tile_ready_valid;
  fsn_tile_done_t tile_ready;
  logic tile_ready_ready;
  fsn_events_t cbe_events;
  fsn_events_t wout_events;
  fsn_status_t cbe_status;
  fsn_status_t wout_status;
  fsn_status_t zs_status;
  logic wr_req_valid;
  fsn_mem_req_t wr_req;
  logic wr_req_ready;
  logic wr_data_valid;
  fsn_mem_wdata_t wr_data;
  logic wr_data_ready;
  logic wr_rsp_valid;
  fsn_mem_wrsp_t wr_rsp;
  logic rd_req_valid;
  fsn_mem_req_t rd_req;
  logic rd_req_ready;
  logic rd_data_valid;
  fsn_mem_rdata_t rd_data;
  logic rd_data_ready;
  logic zbuf_req_valid;
  fsn_zbuf_req_t zbuf_req;
  logic zbuf_req_ready;
  logic zbuf_rsp_valid;
  fsn_zbuf_rsp_t zbuf_rsp;
  logic err_valid;
  fsn_err_t err;
  logic reload_valid;
  fsn_tile_t reload;
  logic reload_ready;
  logic reload_done;
  logic [Lanes-1:0] zs_req_valid;
  fsn_zs_req_t [Lanes-1:0] zs_req;
  logic [Lanes-1:0] zs_req_ready;
  logic [Lanes-1:0] zs_rsp_valid;
  fsn_zs_rsp_t [Lanes-1:0] zs_rsp;

  fsn_cbe #(
      .CFG(CFG),
      .retire_t(fsn_retire_t)
  ) u_cbe (
      .clk_i(clk),
      .rst_ni(rst_n),
      .retire_valid_i(retire_valid),
      .retire_i(retire),
      .retire_ready_o(retire_ready),
      .tile_done_valid_i(tile_done_valid),
      .tile_done_i(tile_done),
      .tile_done_ready_o(tile_done_ready),
      .rstate_i(rstate),
      .pass_i(pass),
      .abort_i(abort),
      .buffer_free_valid_i(buffer_free_valid),
      .buffer_free_i(buffer_free),
      .buffer_held_valid_i(buffer_held_valid),
      .buffer_held_i(buffer_held),
      .cbuf_req_valid_i(cbuf_req_valid),
      .cbuf_req_i(cbuf_req),
      .cbuf_req_ready_o(cbuf_req_ready),
      .cbuf_rsp_valid_o(cbuf_rsp_valid),
      .cbuf_rsp_o(cbuf_rsp),
      .clear_buffer_i(clear_buffer),
      .clear_target_i(clear_target),
      .clear_row_i(clear_row),
      .clear_flags_o(clear_flags),
      .tile_ready_valid_o(tile_ready_valid),
      .tile_ready_o(tile_ready),
      .tile_ready_ready_i(tile_ready_ready),
      .events_o(cbe_events),
      .status_o(cbe_status)
  );

  logic [CFG.lanes-1:0] tighten_valid;
  fsn_hiz_tighten_t [CFG.lanes-1:0] tighten;

  fsn_zs #(
      .CFG(CFG),
      .zs_req_t(fsn_zs_req_t),
      .zs_rsp_t(fsn_zs_rsp_t),
      .tag_t(fsn_tag_t),
      .hiz_tighten_t(fsn_hiz_tighten_t)
  ) u_zs (
      .clk_i(clk),
      .rst_ni(rst_n),
      .zs_req_valid_i(zs_req_valid),
      .zs_req_i(zs_req),
      .zs_req_ready_o(zs_req_ready),
      .zs_rsp_valid_o(zs_rsp_valid),
      .zs_rsp_o(zs_rsp),
      .zs_rsp_ready_i('1),
      .rstate_i(rstate),
      .pass_i(pass),
      .ctrl_i('0),
      .zbuf_req_valid_i(zbuf_req_valid),
      .zbuf_req_i(zbuf_req),
      .zbuf_req_ready_o(zbuf_req_ready),
      .zbuf_rsp_valid_o(zbuf_rsp_valid),
      .zbuf_rsp_o(zbuf_rsp),
      .tighten_valid_o(tighten_valid),
      .tighten_o(tighten),
      .status_o(zs_status)
  );

  fsn_wout #(
      .CFG(CFG)
  ) u_wout (
      .clk_i(clk),
      .rst_ni(rst_n),
      .tile_ready_valid_i(tile_ready_valid),
      .tile_ready_i(tile_ready),
      .tile_ready_ready_o(tile_ready_ready),
      .pass_i(pass),
      .abort_i(abort),
      .reload_valid_i(reload_valid),
      .reload_i(reload),
      .reload_ready_o(reload_ready),
      .reload_done_o(reload_done),
      .cbuf_req_valid_o(cbuf_req_valid),
      .cbuf_req_o(cbuf_req),
      .cbuf_req_ready_i(cbuf_req_ready),
      .cbuf_rsp_valid_i(cbuf_rsp_valid),
      .cbuf_rsp_i(cbuf_rsp),
      .clear_buffer_o(clear_buffer),
      .clear_target_o(clear_target),
      .clear_row_o(clear_row),
      .clear_flags_i(clear_flags),
      .zbuf_req_valid_o(zbuf_req_valid),
      .zbuf_req_o(zbuf_req),
      .zbuf_req_ready_i(zbuf_req_ready),
      .zbuf_rsp_valid_i(zbuf_rsp_valid),
      .zbuf_rsp_i(zbuf_rsp),
      .buffer_free_valid_o(buffer_free_valid),
      .buffer_free_o(buffer_free),
      .buffer_held_valid_o(buffer_held_valid),
      .buffer_held_o(buffer_held),
      .rd_req_valid_o(rd_req_valid),
      .rd_req_o(rd_req),
      .rd_req_ready_i(rd_req_ready),
      .rd_data_valid_i(rd_data_valid),
      .rd_data_i(rd_data),
      .rd_data_ready_o(rd_data_ready),
      .wr_req_valid_o(wr_req_valid),
      .wr_req_o(wr_req),
      .wr_req_ready_i(wr_req_ready),
      .wr_data_valid_o(wr_data_valid),
      .wr_data_o(wr_data),
      .wr_data_ready_i(wr_data_ready),
      .wr_rsp_valid_i(wr_rsp_valid),
      .wr_rsp_i(wr_rsp),
      .wr_rsp_ready_o(),
      .err_valid_o(err_valid),
      .err_o(err),
      .events_o(wout_events),
      .status_o(wout_status)
  );

  // memory with random stalls, late responses and injected errors
  logic [7:0] mem[MemBytes];
  logic [7:0] expect_mem[MemBytes];
  fsn_mem_req_t bursts[$];
  fsn_mem_req_t read_bursts[$];
  int unsigned beat_in_burst;
  int unsigned read_beat;
  int unsigned responses_due[$];
  int unsigned now;
  int unsigned stall;
  int unsigned render_done_count;
  int unsigned write_bursts_seen;
  int unsigned read_beats_seen;
  int unsigned write_error_at;
  int unsigned read_error_at;
  int unsigned write_errors_sent;
  int unsigned read_errors_sent;
  int unsigned reload_done_count;
  int unsigned max_reads_out;
  int unsigned busy_cycles;
  int unsigned beats_written;
  bit abort_seen;
  addr_t late_bursts[$];
  int unsigned last_response_at;

  always @(posedge clk) begin
    now <= now + 1;
    wr_req_ready <= $urandom_range(0, 99) >= stall;
    wr_data_ready <= $urandom_range(0, 99) >= stall;
    rd_req_ready <= $urandom_range(0, 99) >= stall && read_bursts.size() < max_reads_out;
    if (rst_n && wr_req_valid && wr_req_ready) begin
      if (13'(wr_req.addr[11:0]) + ((13'(wr_req.len) + 1) << 4) > 13'd4096)
        $error("burst crosses 4 KB");
      if (wr_req.addr >= MemBytes) $error("write outside memory at %h", wr_req.addr);
      bursts.push_back(wr_req);
      if (abort_seen) late_bursts.push_back(wr_req.addr);
    end
    if (rst_n && wr_data_valid && wr_data_ready) begin
      if (bursts.size() == 0) $error("write data ahead of its address");
      else begin
        automatic addr_t addr = bursts[0].addr + addr_t'(beat_in_burst) * 16;
        for (int k = 0; k < 16; k++) if (wr_data.strb[k]) mem[addr+k] = wr_data.data[8*k+:8];
        if (wr_data.last != (beat_in_burst == int'(bursts[0].len))) $error("last flag wrong");
        if (wr_data.last) begin
          void'(bursts.pop_front());
          beat_in_burst = 0;
          responses_due.push_back(now + $urandom_range(2, 40));
        end else begin
          beat_in_burst++;
        end
      end
    end
    wr_rsp_valid <= 1'b0;
    wr_rsp <= '{error: 1'b0};
    if (responses_due.size() > 0 && responses_due[0] <= now) begin
      void'(responses_due.pop_front());
      wr_rsp_valid <= 1'b1;
      last_response_at = now;
      write_bursts_seen++;
      if (write_error_at != 0 && write_bursts_seen == write_error_at) begin
        wr_rsp <= '{error: 1'b1};
        write_errors_sent++;
      end
    end

    // reads, in order, with gaps
    if (rst_n && rd_req_valid && rd_req_ready) begin
      if (13'(rd_req.addr[11:0]) + ((13'(rd_req.len) + 1) << 4) > 13'd4096)
        $error("read burst crosses 4 KB");
      if (rd_req.addr >= MemBytes) $error("read outside memory at %h", rd_req.addr);
      if (rd_req.addr[3:0] != 0) $error("unaligned read at %h", rd_req.addr);
      read_bursts.push_back(rd_req);
    end
    if (rst_n && rd_data_valid && rd_data_ready) begin
      read_beats_seen++;
      if (rd_data.last) begin
        void'(read_bursts.pop_front());
        read_beat = 0;
      end else begin
        read_beat++;
      end
    end
    if (!rd_data_valid || rd_data_ready) begin
      rd_data_valid <= 1'b0;
      if (read_bursts.size() > 0 && $urandom_range(0, 99) >= stall) begin
        automatic fsn_mem_req_t head = read_bursts[0];
        automatic logic error = (read_error_at != 0) && (read_beats_seen + 1 == read_error_at);
        rd_data_valid <= 1'b1;
        for (int k = 0; k < 16; k++) rd_data.data[8*k+:8] <= mem[head.addr+16*read_beat+k];
        rd_data.last  <= (read_beat == int'(head.len));
        rd_data.error <= error;
        if (error) read_errors_sent++;
      end
    end
    if (wout_status.render_done) render_done_count++;
    if (reload_done) reload_done_count++;
    if (rst_n && !tile_ready_ready) busy_cycles++;
    if (rst_n && wr_data_valid && wr_data_ready) beats_written++;

    // the memory forgets every transfer when the block is reset
    if (!rst_n) begin
      bursts.delete();
      read_bursts.delete();
      responses_due.delete();
      beat_in_burst = 0;
      read_beat = 0;
      rd_data_valid <= 1'b0;
      wr_rsp_valid  <= 1'b0;
    end
  end

  // a spilled buffer is released only once its writes are answered
  logic [1:0] buffer_busy;
  logic spilling;
  always @(posedge clk) begin
    if (rst_n && buffer_free_valid) begin
      buffer_busy[buffer_free] = 1'b0;
      if (spilling && (responses_due.size() != 0 || bursts.size() != 0))
        $error("buffer %0d released with spill writes unanswered", buffer_free);
    end
  end

  // reference: binary16 to an n-bit unorm through real arithmetic
  function automatic int unsigned to_unorm(f16_t h, int unsigned bits, int unsigned threshold);
    real value;
    int unsigned top = (1 << bits) - 1;
    int exponent = int'(h[14:10]);
    int mantissa = int'(h[9:0]);
    if (exponent == 31) return (mantissa != 0 || h[15]) ? 0 : top;
    value = (exponent == 0) ? mantissa * 2.0 ** (-24) : (1024 + mantissa) * 2.0 ** (exponent - 25);
    if (h[15]) value = -value;
    if (value <= 0.0) return 0;
    if (value >= 1.0) return top;
    return int'($floor(value * top + threshold / 32.0));
  endfunction

  // channel fields of the stored formats, red lowest
  fsn_color_format_e target_format[Targets];

  function automatic int unsigned field_lsb(fsn_color_format_e format, int unsigned c);
    if (format == FMT_RGB565) return (c == 0) ? 0 : (c == 1) ? 5 : 11;
    return (format == FMT_RGB10A2) ? 10 * c : 8 * c;
  endfunction

  function automatic int unsigned field_bits(fsn_color_format_e format, int unsigned c);
    if (format == FMT_RGB565) return (c == 3) ? 0 : (c == 1) ? 6 : 5;
    if (format == FMT_RGB10A2) return (c == 3) ? 2 : 10;
    return 8;
  endfunction

  function automatic int unsigned bpp(int unsigned t);
    return (target_format[t] == FMT_RGB565) ? 2 : 4;
  endfunction

  // ordered dither threshold 2 * D + 1 at the pixel
  function automatic int unsigned dither_threshold(int unsigned x, int unsigned y);
    int unsigned level[4][4] = '{'{0, 8, 2, 10}, '{12, 4, 14, 6}, '{3, 11, 1, 9}, '{15, 7, 13, 5}};
    return 2 * level[y%4][x%4] + 1;
  endfunction

  function automatic f16_t random_half();
    case ($urandom_range(
        0, 9
    ))
      0: return 16'h3c00;
      1: return 16'h0000;
      2: return 16'hbc00;
      3: return 16'h7e00;
      4: return 16'h7c00;
      5: return 16'h3800 + 16'($urandom_range(0, 1023));
      default: return 16'($urandom_range(16'h2000, 16'h3bff));
    endcase
  endfunction

  // per-sample model of every target and of depth, over whole tiles
  localparam int unsigned ModelPixels = 8 * Tile * 4 * Tile;
  logic [31:0] model[Targets][ModelPixels][4];
  logic [31:0] depth_model[ModelPixels][4];
  int unsigned width, height, tiles_x, tiles_y, model_width;
  logic [Targets-1:0] enabled;
  int unsigned passes_set_up = 0;

  function automatic int unsigned model_index(int unsigned x, int unsigned y);
    return y * model_width + x;
  endfunction

  function automatic addr_t spill_addr(int unsigned surface, int unsigned tx, int unsigned ty,
                                       int unsigned i, int unsigned j, int unsigned s);
    addr_t base = (surface >= Targets) ? pass.depth_spill_base : pass.target[surface].spill_base;
    int unsigned size = (surface >= Targets) ? 4 : bpp(surface);
    return base + addr_t'(tiles_x * ty + tx) * 4 * Tile * Tile * size
        + addr_t'((Tile * j + i) * 4 + s) * size;
  endfunction

  function automatic logic [31:0] depth_clear_stored();
    if (pass.depth_format == DEPTH_D32F) return pass.depth_clear;
    return {pass.stencil_clear, pass.depth_clear[23:0]};
  endfunction

  // pass set-up: targets, spill surfaces and headers at random aligned offsets
  task automatic setup_pass(int unsigned w, int unsigned h, logic [Targets-1:0] targets,
                            logic [Targets-1:0] layout, logic [Targets-1:0] load);
    width = w;
    height = h;
    enabled = targets;
    tiles_x = (w + Tile - 1) / Tile;
    tiles_y = (h + Tile - 1) / Tile;
    model_width = tiles_x * Tile;
    if (tiles_x * tiles_y * Tile * Tile > ModelPixels) $fatal(1, "pass too large for the model");
    pass = '0;
    pass.width = 14'(w);
    pass.height = 14'(h);
    pass.target_enable = 4'(targets);
    pass.write_all = 1'b1;
    pass.depth_format = fsn_depth_format_e'(passes_set_up % 2);
    passes_set_up++;
    pass.depth_clear = $urandom;
    pass.stencil_clear = 8'($urandom);
    pass.depth_spill_base = addr_t'(DepthSpillArea + 16 * $urandom_range(0, 255));
    pass.header_base = addr_t'(HeaderArea + 16 * $urandom_range(0, 63));
    for (int t = 0; t < Targets; t++) begin
      automatic
      int unsigned
      pitch = ((layout[t] ? 4 : 1) * bpp(
          t
      ) * w + 15) / 16 * 16 + 16 * $urandom_range(
          0, 3
      );
      if (pitch * h > TargetRegion - 512) $fatal(1, "target too large for its region");
      pass.target[t].base = addr_t'(t * TargetRegion + 16 * $urandom_range(0, 15));
      pass.target[t].pitch = 20'(pitch);
      pass.target[t].format = target_format[t];
      pass.target[t].per_sample = layout[t];
      pass.target[t].load = load[t];
      pass.target[t].clear_value = {32'($urandom), 32'($urandom)} & ((64'(1) << (8 * bpp(t))) - 1);
      pass.target[t].spill_base =
          addr_t'(SpillArea + t * SpillRegion + 16 * $urandom_range(0, 255));
      pass.target[t].signature_base = addr_t'((t + 1) * TargetRegion - 256);
    end
    for (int s = 0; s < STATE_SETS; s++) begin
      rstate[s] = '0;
      rstate[s].blend.dither = 1'($urandom_range(0, 1));
      for (int t = 0; t < Targets; t++)
      rstate[s].blend.target[t].write_mask = (s == 0) ? 4'hf : 4'($urandom_range(0, 15));
    end
    for (int i = 0; i < MemBytes; i++) begin
      mem[i] = 8'($urandom);
      expect_mem[i] = mem[i];
    end
    for (int t = 0; t < Targets; t++)
      for (int i = 0; i < tiles_x * tiles_y * Tile * Tile; i++)
        for (int s = 0; s < 4; s++) model[t][i][s] = pass.target[t].clear_value[31:0];
  endtask

  task automatic send_quads(int unsigned tx, int unsigned ty, logic buffer, int unsigned quads);
    int unsigned sent = 0;
    while (sent < quads && !abort) begin
      automatic logic [Lanes-1:0] busy;
      automatic int taken[$];
      @(posedge clk);
      for (int l = 0; l < Lanes; l++) begin
        busy[l] = retire_valid[l] && !retire_ready[l];
        if (busy[l]) taken.push_back(int'({retire[l].quad_y, retire[l].quad_x}));
      end
      for (int l = 0; l < Lanes; l++) begin
        if (!busy[l]) begin
          automatic fsn_retire_t r = '0;
          automatic int unsigned qx = $urandom_range(0, Tile / 2 - 1);
          automatic int unsigned qy = $urandom_range(0, Tile / 2 - 1);
          automatic logic clash = 1'b0;
          // a quad retires on the lane of its bank
          if (Lanes > 1) begin
            qx = {qx[31:1], l[0]};
            qy = {qy[31:1], l[1]};
          end
          foreach (taken[i])
          if (taken[i] == int'({(TileWidth - 1)'(qy), (TileWidth - 1)'(qx)})) clash = 1'b1;
          if (clash || sent >= quads || abort || $urandom_range(0, 99) < stall) begin
            retire_valid[l] <= 1'b0;
            continue;
          end
          taken.push_back(int'({(TileWidth - 1)'(qy), (TileWidth - 1)'(qx)}));
          r.buffer = buffer;
          r.quad_x = (TileWidth - 1)'(qx);
          r.quad_y = (TileWidth - 1)'(qy);
          r.mask   = ($urandom_range(0, 3) == 0) ? '1 : coverage_t'($urandom);
          r.slot   = slot_t'($urandom_range(0, 2));
          for (int t = 0; t < Targets; t++)
          for (int p = 0; p < 4; p++) for (int c = 0; c < 4; c++) r.color[t][p][c] = random_half();
          retire[l] <= r;
          retire_valid[l] <= 1'b1;
          sent++;
          for (int p = 0; p < 4; p++) begin
            automatic int unsigned px = tx * Tile + 2 * qx + p % 2;
            automatic int unsigned py = ty * Tile + 2 * qy + p / 2;
            for (int t = 0; t < Targets; t++) begin
              if (!enabled[t]) continue;
              for (int s = 0; s < 4; s++) begin
                if (r.mask[4*p+s]) begin
                  for (int c = 0; c < 4; c++) begin
                    automatic int unsigned lsb = field_lsb(target_format[t], c);
                    automatic int unsigned bits = field_bits(target_format[t], c);
                    automatic logic [31:0] field = ((1 << bits) - 1) << lsb;
                    automatic
                    int unsigned
                    threshold =
                        (rstate[r.slot].blend.dither && target_format[t] == FMT_RGB565) ?
                        dither_threshold(
                        px, py
                    ) : 16;
                    automatic
                    logic [31:0]
                    value = to_unorm(
                        r.color[t][p][c], bits, threshold
                    ) << lsb;
                    if (bits != 0 && rstate[r.slot].blend.target[t].write_mask[c])
                      model[t][model_index(
                          px, py
                      )][s] = (model[t][model_index(
                          px, py
                      )][s] & ~field) | (value & field);
                  end
                end
              end
            end
          end
        end
      end
    end
    // wait until every lane has handed over its last quad
    begin
      automatic logic [Lanes-1:0] waiting;
      do begin
        @(posedge clk);
        waiting = retire_valid & ~retire_ready;
        retire_valid <= waiting;
      end while (waiting != '0);
    end
  endtask

  // every lane clears its own bank
  task automatic clear_depth(logic buffer);
    logic [Lanes-1:0] pending = '1;
    for (int l = 0; l < Lanes; l++) zs_req[l] <= '{op: ZS_CLEAR, buffer: buffer, default: '0};
    zs_req_valid <= '1;
    while (pending != '0) begin
      @(posedge clk);
      pending = pending & ~zs_req_ready;
      zs_req_valid <= pending;
    end
  endtask

  task automatic reload_tile(int unsigned tx, int unsigned ty, logic buffer, logic from_spill);
    int unsigned done_before = reload_done_count;
    reload <= '{
        tile_x: TILE_POS_W'(tx),
        tile_y: TILE_POS_W'(ty),
        buffer: buffer,
        reload: from_spill,
        last: 1'b0,
        partial: 1'b0
    };
    reload_valid <= 1'b1;
    do @(posedge clk); while (!reload_ready);
    reload_valid <= 1'b0;
    for (int i = 0; i < 100000 && reload_done_count == done_before; i++) @(posedge clk);
    if (reload_done_count != done_before + 1) begin
      $display(
          "load gen %0d row %0d surface %0d, con %0d surface %0d row %0d beat %0d, out %0d, reads %0d",
          u_wout.u_read.u_load.gen_state_q, u_wout.u_read.u_load.gen_row_q,
          u_wout.u_read.u_load.gen_surface_q, u_wout.u_read.u_load.con_active_q,
          u_wout.u_read.u_load.con_surface_q, u_wout.u_read.u_load.con_row_q,
          u_wout.u_read.u_load.con_beat_q, u_wout.u_read.u_load.out_valid, read_bursts.size());
      $fatal(1, "reload of tile %0d,%0d not done", tx, ty);
    end
  endtask

  // render every tile once, reloading or clearing first, and end it as a write or a spill
  task automatic render(logic from_spill, logic load, logic partial, int unsigned quads);
    spilling = partial;
    for (int ty = 0; ty < tiles_y; ty++) begin
      for (int tx = 0; tx < tiles_x; tx++) begin
        automatic logic buffer = 1'((ty * tiles_x + tx) % 2);
        if (abort) continue;
        while (buffer_busy[buffer]) @(posedge clk);
        if (from_spill || load) reload_tile(tx, ty, buffer, from_spill);
        if (!from_spill) clear_depth(buffer);
        send_quads(tx, ty, buffer, quads);
        @(posedge clk);
        if (abort) continue;
        tile_done_valid <= 1'b1;
        buffer_busy[buffer] = 1'b1;
        tile_done.tile <= '{
            tile_x: TILE_POS_W'(tx),
            tile_y: TILE_POS_W'(ty),
            buffer: buffer,
            reload: from_spill,
            last: (tx == tiles_x - 1 && ty == tiles_y - 1),
            partial: partial
        };
        do @(posedge clk); while (!tile_done_ready);
        tile_done_valid <= 1'b0;
      end
    end
    for (int i = 0; i < 400000 && render_done_count == 0 && !abort; i++) @(posedge clk);
    if (abort) return;
    if (render_done_count != 1) $fatal(1, "render_done seen %0d times", render_done_count);
    render_done_count = 0;
    if (partial && (buffer_busy != '0)) $fatal(1, "a spilled buffer was not freed");
  endtask

  // expected target bytes from the model
  task automatic expect_targets();
    for (int t = 0; t < Targets; t++) begin
      if (!enabled[t]) continue;
      for (int y = 0; y < height; y++) begin
        for (int x = 0; x < width; x++) begin
          automatic addr_t row = pass.target[t].base + addr_t'(y) * pass.target[t].pitch;
          if (pass.target[t].per_sample) begin
            for (int s = 0; s < 4; s++)
            for (int k = 0; k < bpp(t); k++)
            expect_mem[row+(4*x+s)*bpp(t)+k] = model[t][model_index(x, y)][s][8*k+:8];
          end else begin
            automatic logic [31:0] pixel = 0;
            for (int c = 0; c < 4; c++) begin
              automatic int unsigned lsb = field_lsb(target_format[t], c);
              automatic int unsigned top = (1 << field_bits(target_format[t], c)) - 1;
              automatic int unsigned sum = 2;
              for (int s = 0; s < 4; s++) sum += (model[t][model_index(x, y)][s] >> lsb) & top;
              pixel |= (sum / 4) << lsb;
            end
            for (int k = 0; k < bpp(t); k++) expect_mem[row+bpp(t)*x+k] = pixel[8*k+:8];
          end
        end
      end
    end
  endtask

  // reflected CRC-32 of zlib, one byte at a time
  function automatic logic [31:0] crc_byte(logic [31:0] crc, logic [7:0] value);
    crc ^= 32'(value);
    for (int k = 0; k < 8; k++) crc = crc[0] ? (crc >> 1) ^ 32'hedb88320 : crc >> 1;
    return crc;
  endfunction

  // signatures of the written tiles over the expected bytes, in address order
  task automatic expect_signatures();
    for (int t = 0; t < Targets; t++) begin
      automatic int unsigned size = bpp(t) * (pass.target[t].per_sample ? 4 : 1);
      if (!enabled[t]) continue;
      for (int ty = 0; ty < tiles_y; ty++) begin
        for (int tx = 0; tx < tiles_x; tx++) begin
          automatic logic [31:0] crc = '1;
          automatic addr_t entry = pass.target[t].signature_base + addr_t'(4 * (tiles_x * ty + tx));
          for (int y = ty * Tile; y < (ty + 1) * Tile && y < height; y++) begin
            automatic addr_t row = pass.target[t].base + addr_t'(y) * pass.target[t].pitch;
            for (int x = tx * Tile; x < (tx + 1) * Tile && x < width; x++)
            for (int k = 0; k < size; k++) crc = crc_byte(crc, expect_mem[row+size*x+k]);
          end
          crc = ~crc;
          for (int k = 0; k < 4; k++) expect_mem[entry+k] = crc[8*k+:8];
        end
      end
    end
  endtask

  // expected spill bytes, headers with the spilled flag, and depth as the model holds it
  task automatic expect_spill();
    for (int ty = 0; ty < tiles_y; ty++) begin
      for (int tx = 0; tx < tiles_x; tx++) begin
        expect_mem[pass.header_base+16*(tiles_x*ty+tx)+11] = 8'h01;
        for (int j = 0; j < Tile; j++) begin
          for (int i = 0; i < Tile; i++) begin
            automatic int unsigned index = model_index(tx * Tile + i, ty * Tile + j);
            for (int s = 0; s < 4; s++) begin
              for (int t = 0; t < Targets; t++) begin
                if (!enabled[t]) continue;
                for (int k = 0; k < bpp(t); k++)
                expect_mem[spill_addr(t, tx, ty, i, j, s)+k] = model[t][index][s][8*k+:8];
              end
              for (int k = 0; k < 4; k++)
              expect_mem[spill_addr(Targets, tx, ty, i, j, s)+k] = depth_model[index][s][8*k+:8];
            end
          end
        end
      end
    end
  endtask

  task automatic compare(string what);
    int unsigned errors = 0;
    for (int i = 0; i < MemBytes; i++) begin
      if (mem[i] !== expect_mem[i]) begin
        if (errors < 4) $error("%s: byte at %h is %h, expected %h", what, i, mem[i], expect_mem[i]);
        errors++;
      end
    end
    if (errors != 0) $fatal(1, "%s: %0d bytes differ", what, errors);
  endtask

  // the tile buffers written by a plain render, as in a pass without partial renders
  task automatic run_pass(int unsigned w, int unsigned h, logic [Targets-1:0] layout,
                          int unsigned quads);
    setup_pass(w, h, Targets'(1), layout, '0);
    busy_cycles   = 0;
    beats_written = 0;
    render(1'b0, 1'b0, 1'b0, quads);
    expect_targets();
    expect_signatures();
    compare("write");
    $display("%0dx%0d %s, %0d tiles written, %0d beats in %0d write-out cycles", w, h,
             layout[0] ? "per sample" : "resolved", tiles_x * tiles_y, beats_written, busy_cycles);
  endtask

  // spill, reload and render again, spill again, then write the targets from the spill
  task automatic run_spill(int unsigned w, int unsigned h, logic [Targets-1:0] targets,
                           logic [Targets-1:0] layout, int unsigned quads);
    setup_pass(w, h, targets, layout, '0);
    for (int i = 0; i < tiles_x * tiles_y * Tile * Tile; i++)
      for (int s = 0; s < 4; s++) depth_model[i][s] = depth_clear_stored();

    busy_cycles   = 0;
    beats_written = 0;
    render(1'b0, 1'b0, 1'b1, quads);
    expect_spill();
    compare("first spill");
    $display("first spill, %0d beats in %0d write-out cycles", beats_written, busy_cycles);

    // new depth in the spill surface, as a depth test would have left it
    for (int ty = 0; ty < tiles_y; ty++)
      for (int tx = 0; tx < tiles_x; tx++)
        for (int j = 0; j < Tile; j++)
          for (int i = 0; i < Tile; i++)
            for (int s = 0; s < 4; s++) begin
              automatic logic [31:0] value = $urandom;
              depth_model[model_index(tx*Tile+i, ty*Tile+j)][s] = value;
              for (int k = 0; k < 4; k++) begin
                mem[spill_addr(Targets, tx, ty, i, j, s)+k] = value[8*k+:8];
                expect_mem[spill_addr(Targets, tx, ty, i, j, s)+k] = value[8*k+:8];
              end
            end

    render(1'b1, 1'b0, 1'b1, quads);
    expect_spill();
    compare("second spill");

    render(1'b1, 1'b0, 1'b0, quads / 2);
    expect_targets();
    expect_signatures();
    compare("final write");
    $display("%0dx%0d targets %b layout %b depth %s, %0d tiles spilled twice and written", w, h,
             targets, layout, pass.depth_format == DEPTH_D32F ? "D32F" : "D24S8",
             tiles_x * tiles_y);
  endtask

  // the load operation, clipped at the target's edges
  task automatic run_load(int unsigned w, int unsigned h, logic [Targets-1:0] targets,
                          logic [Targets-1:0] layout, logic [Targets-1:0] load, int unsigned quads);
    setup_pass(w, h, targets, layout, load);
    for (int t = 0; t < Targets; t++) begin
      if (!(targets[t] && load[t])) continue;
      for (int y = 0; y < h; y++) begin
        for (int x = 0; x < w; x++) begin
          automatic addr_t row = pass.target[t].base + addr_t'(y) * pass.target[t].pitch;
          for (int s = 0; s < 4; s++) begin
            model[t][model_index(x, y)][s] = 0;
            for (int k = 0; k < bpp(t); k++) begin
              model[t][model_index(x, y)][s][8*k+:8] = layout[t] ? mem[row+(4*x+s)*bpp(t)+k] :
                  mem[row+bpp(t)*x+k];
            end
          end
        end
      end
    end
    render(1'b0, 1'b1, 1'b0, quads);
    expect_targets();
    expect_signatures();
    compare("load and write");
    $display("%0dx%0d targets %b layout %b load %b, %0d tiles loaded and written", w, h, targets,
             layout, load, tiles_x * tiles_y);
  endtask

  function automatic bit signature_entry(addr_t addr);
    for (int t = 0; t < Targets; t++) begin
      if (enabled[t] && addr >= pass.target[t].signature_base &&
          addr < pass.target[t].signature_base + addr_t'(4 * tiles_x * tiles_y))
        return 1'b1;
    end
    return 1'b0;
  endfunction

  // whether a write burst lies in one tile's surfaces, signature entries or spill header
  function automatic bit burst_in_tile(addr_t addr, int tile);
    int unsigned tx = tile % tiles_x;
    int unsigned ty = tile / tiles_x;
    if (tile < 0) return 1'b0;
    for (int t = 0; t < Targets; t++) begin
      automatic int unsigned size = bpp(t) * (pass.target[t].per_sample ? 4 : 1);
      automatic addr_t base = pass.target[t].base;
      automatic addr_t spill_size = addr_t'(4 * Tile * Tile * bpp(t));
      automatic addr_t signature = pass.target[t].signature_base + addr_t'(4 * tile);
      if (!enabled[t]) continue;
      if (addr >= base && addr < base + addr_t'(height) * pass.target[t].pitch) begin
        automatic int unsigned y = int'((addr - base) / pass.target[t].pitch);
        automatic int unsigned x = int'((addr - base) % pass.target[t].pitch) / size;
        return (y / Tile == ty) && (x / Tile == tx);
      end
      if (addr == {signature[ADDR_W-1:4], 4'h0}) return 1'b1;
      if (addr >= pass.target[t].spill_base + addr_t'(tile) * spill_size &&
          addr < pass.target[t].spill_base + addr_t'(tile + 1) * spill_size)
        return 1'b1;
    end
    if (addr >= pass.depth_spill_base + addr_t'(tile * 16 * Tile * Tile) &&
        addr < pass.depth_spill_base + addr_t'((tile + 1) * 16 * Tile * Tile))
      return 1'b1;
    return addr == pass.header_base + addr_t'(16 * tile);
  endfunction

  // An abort some cycles after the first write beat of a final render or a spill, held until
  // the units are idle. Every byte in memory is then its old value or the image's, every write
  // burst taken after the abort lies in the tile that write-out held at it, every write is
  // answered, and the next pass without a reset is exact. Signatures are left unchecked,
  // because an abort leaves them undefined.
  logic [7:0] old_mem[MemBytes];

  task automatic abort_during_write(int unsigned w, int unsigned h, logic [Targets-1:0] layout,
                                    logic partial, logic from_spill, int unsigned delay);
    int held_tile = -1;
    int unsigned abort_at;
    int unsigned errors = 0;
    int unsigned late = 0;
    setup_pass(w, h, '1, layout, '0);
    for (int i = 0; i < tiles_x * tiles_y * Tile * Tile; i++)
      for (int s = 0; s < 4; s++) depth_model[i][s] = depth_clear_stored();
    if (from_spill) begin
      render(1'b0, 1'b0, 1'b1, 60);
      expect_spill();
      compare("spill before the aborted render");
    end
    foreach (mem[i]) old_mem[i] = mem[i];
    late_bursts.delete();
    abort_seen = 1'b0;
    fork
      render(from_spill, 1'b0, partial, 60);
      begin
        while (!(wr_data_valid && wr_data_ready)) @(posedge clk);
        repeat (delay) @(posedge clk);
        abort <= 1'b1;
        abort_at = now;
        @(posedge clk);
        if (buffer_held_valid)
          held_tile = int'(u_wout.tile_q.tile_y) * tiles_x + int'(u_wout.tile_q.tile_x);
        abort_seen = 1'b1;
      end
    join

    for (int i = 0; i < 20000 && !(cbe_status.idle && wout_status.idle && zs_status.idle); i++)
      @(posedge clk);
    if (!(cbe_status.idle && wout_status.idle && zs_status.idle))
      $fatal(1, "not idle 20,000 cycles after the abort");
    if (now - last_response_at > 10000)
      $error("idle %0d cycles after the last response", now - last_response_at);
    if (bursts.size() != 0 || responses_due.size() != 0)
      $error("idle with %0d write bursts unanswered", bursts.size() + responses_due.size());
    if (buffer_busy != '0) $error("a buffer taken before the abort was not freed");
    abort <= 1'b0;
    abort_seen = 1'b0;
    @(posedge clk);
    render_done_count = 0;

    if (partial) expect_spill();
    else begin
      expect_targets();
      expect_signatures();
    end
    for (int i = 0; i < MemBytes; i++) begin
      if (signature_entry(addr_t'(i))) continue;
      if (mem[i] !== old_mem[i] && mem[i] !== expect_mem[i]) begin
        if (errors < 4)
          $error("byte at %h is %h after the abort, the image has %h", i, mem[i], expect_mem[i]);
        errors++;
      end
    end
    foreach (late_bursts[i]) begin
      if (!burst_in_tile(late_bursts[i], held_tile)) begin
        if (late < 4)
          $error("burst at %h after the abort, outside the tile under way", late_bursts[i]);
        late++;
      end
    end
    if (errors != 0 || late != 0)
      $fatal(
          1,
          "abort %0d cycles into the write-out: %0d bytes of no image, %0d bursts outside the tile under way",
          delay,
          errors,
          late
      );
    $display("abort %0d cycles into the %s at cycle %0d, tile %0d under way, %0d bursts after it",
             delay, partial ? "spill" : (from_spill ? "render from a spill" : "final render"),
             abort_at, held_tile, late_bursts.size());

    // the next pass without a reset, with the same targets
    setup_pass(w, h, '1, layout, '0);
    render(1'b0, 1'b0, 1'b0, 60);
    expect_targets();
    expect_signatures();
    compare("pass after the abort");
  endtask

  // Reset the block while the load engine or a spill is busy. Every port must
  // be quiet in the first cycle after reset, and the next passes must be exact.
  task automatic reset_during(logic spill);
    setup_pass(2 * Tile, Tile, '1, '0, '1);
    fork
      begin
        if (spill) render(1'b0, 1'b0, 1'b1, 100);
        else render(1'b0, 1'b1, 1'b0, 100);
      end
      begin
        if (spill) while (!wr_data_valid) @(posedge clk);
        else while (!cbuf_req_valid || !cbuf_req.write) @(posedge clk);
        repeat ($urandom_range(1, 20)) @(posedge clk);
      end
    join_any
    disable fork;
    rst_n = 1'b0;
    retire_valid <= '0;
    tile_done_valid <= 1'b0;
    reload_valid <= 1'b0;
    zs_req_valid <= '0;
    repeat (3) @(posedge clk);
    buffer_busy = '0;
    reload_done_count = 0;
    render_done_count = 0;
    @(negedge clk);
    rst_n = 1'b1;
    reload <= '{
        tile_x: '0,
        tile_y: '0,
        buffer: 1'b0,
        reload: 1'b1,
        last: 1'b0,
        partial: 1'b0
    };
    reload_valid <= 1'b1;
    @(posedge clk);
    if (reload_ready || wr_req_valid || rd_req_valid || cbuf_req_valid || zbuf_req_valid)
      $fatal(1, "a port was active in the first cycle after reset");
    reload_valid <= 1'b0;
    repeat (2) @(posedge clk);
    if (!cbe_status.idle || !wout_status.idle || !zs_status.idle) $fatal(1, "not idle after reset");
    $display("reset during a %s, idle after it", spill ? "spill" : "load");
  endtask

  initial begin
    pass = '0;
    retire_valid = '0;
    retire = '0;
    buffer_busy = '0;
    tile_done_valid = 1'b0;
    tile_done = '0;
    reload_valid = 1'b0;
    spilling = 1'b0;
    abort = 1'b0;
    abort_seen = 1'b0;
    last_response_at = 0;
    rd_data_valid = 1'b0;
    rd_data = '0;
    read_beat = 0;
    beat_in_burst = 0;
    reload = '0;
    zs_req_valid = '0;
    zs_req = '0;
    stall = 0;
    write_error_at = 0;
    read_error_at = 0;
    max_reads_out = 64;
    busy_cycles = 0;
    beats_written = 0;
    foreach (target_format[t]) target_format[t] = FMT_RGBA8;
    repeat (3) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;

    // nothing is taken in the first cycle after reset, so a reload offered then waits
    reload <= '{
        tile_x: '0,
        tile_y: '0,
        buffer: 1'b0,
        reload: 1'b0,
        last: 1'b0,
        partial: 1'b0
    };
    reload_valid <= 1'b1;
    @(posedge clk);
    if (reload_ready) $fatal(1, "a reload was taken in the first cycle after reset");
    @(posedge clk);
    if (!reload_ready) $fatal(1, "the load engine is not ready after reset");
    reload_valid <= 1'b0;
    repeat (2) @(posedge clk);
    if (reload_done_count != 1) $fatal(1, "a reload without surfaces was not answered");
    reload_done_count = 0;
    repeat (2) @(posedge clk);

    run_pass(Tile, Tile, '0, 200);
    run_pass(1, 1, '0, 20);
    stall = 30;
    run_pass(3 * Tile + 5, 2 * Tile + 3, '0, 60);
    run_pass(2 * Tile - 1, Tile + 1, '1, 60);
    stall = 0;
    run_pass(40, 37, '1, 120);

    // spill and reload, every target, then backpressure with an error in each
    run_spill(2 * Tile, Tile, '1, Targets'(1), 150);
    stall = 40;
    max_reads_out = 2;
    write_bursts_seen = 0;
    read_beats_seen = 0;
    write_error_at = 5;
    read_error_at = 40;
    run_spill(2 * Tile - 3, Tile + 5, Targets'(1), Targets'(0), 80);
    if (write_errors_sent == 0 || read_errors_sent == 0) $fatal(1, "no error was injected");
    write_error_at = 0;
    read_error_at = 0;
    max_reads_out = 64;
    busy_cycles = 0;
    beats_written = 0;
    stall = 0;
    if (Targets > 1) run_spill(Tile + 1, 2 * Tile, Targets'(2), '1, 100);

    // load, resolved and per sample, clipped, with and without backpressure
    run_load(2 * Tile + 7, Tile + 2, '1, Targets'(1), '1, 50);
    stall = 30;
    run_load(Tile + 3, 2 * Tile - 5, Targets'(1), '1, Targets'(1), 40);
    if (Targets > 1) run_load(Tile - 5, Tile - 1, '1, Targets'(2), Targets'(1), 30);
    stall = 0;
    run_load(5, 3, Targets'(1), '0, Targets'(1), 4);

    // reset in the middle of a reload and of a spill, then a reload offered at once
    reset_during(1'b0);
    reset_during(1'b1);
    run_spill(Tile + 2, Tile + 3, '1, '0, 40);

    // RGB10A2 beside RGBA8, written, spilled and reloaded, and loaded
    target_format[0] = FMT_RGB10A2;
    run_pass(2 * Tile + 3, Tile + 7, '0, 150);
    run_pass(Tile - 3, Tile + 1, '1, 100);
    run_spill(Tile + 9, 2 * Tile, '1, Targets'(1), 80);
    run_load(Tile + 5, Tile + 1, '1, Targets'(1), '1, 40);

    // RGB565 with dither, beside RGB10A2 and RGBA8
    target_format[0] = FMT_RGB565;
    if (Targets > 1) target_format[1] = FMT_RGB10A2;
    run_pass(2 * Tile + 3, Tile + 7, '0, 150);
    run_pass(Tile - 3, Tile + 1, '1, 100);
    run_pass(Tile + 6, 5, '0, 60);
    run_spill(Tile + 9, 2 * Tile, '1, Targets'(2), 80);
    stall = 30;
    run_spill(2 * Tile - 7, Tile + 2, Targets'(1), Targets'(1), 60);
    run_load(Tile + 5, Tile + 1, '1, '1, '1, 40);
    stall = 0;
    run_load(2 * Tile + 3, Tile - 2, '1, '0, '1, 40);
    foreach (target_format[t]) target_format[t] = FMT_RGBA8;

    // aborts in the final render, in a render from a spill and in a spill, without a reset
    target_format[0] = FMT_RGB565;
    abort_during_write(3 * Tile - 5, 2 * Tile + 3, '0, 1'b0, 1'b0, 40);
    abort_during_write(3 * Tile - 5, 2 * Tile + 3, '0, 1'b0, 1'b0, 700);
    abort_during_write(2 * Tile + 7, 2 * Tile, Targets'(1), 1'b0, 1'b0, 1500);
    stall = 30;
    abort_during_write(3 * Tile, 2 * Tile - 1, '0, 1'b0, 1'b0, 0);
    abort_during_write(3 * Tile, 2 * Tile - 1, '0, 1'b0, 1'b0, 400);
    abort_during_write(2 * Tile + 1, Tile + 3, '0, 1'b0, 1'b1, 300);
    abort_during_write(2 * Tile, 2 * Tile, '0, 1'b1, 1'b0, 600);
    stall = 0;
    foreach (target_format[t]) target_format[t] = FMT_RGBA8;

    repeat (20) @(posedge clk);
    if (!cbe_status.idle || !wout_status.idle || !zs_status.idle) $fatal(1, "not idle at the end");
    if (err_valid) $fatal(1, "write-out reported an error");
    $display("PASS %s", Lanes == 1 ? "color_small" : "color_large");
    $finish;
  end

  initial begin
    #80000000;
    $display("cbe pending %0d busy %0d %0d, wout state %0d, load gen %0d con %0d, render_done %0d",
             u_cbe.tile_pending_q, u_cbe.busy_q[0], u_cbe.busy_q[1], u_wout.state_q,
             u_wout.u_read.u_load.gen_state_q, u_wout.u_read.u_load.con_active_q,
             render_done_count);
    $fatal(1, "watchdog: the test did not finish");
  end

endmodule
