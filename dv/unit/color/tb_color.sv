module tb_color;
  import fsn_pkg::*;

`ifdef TB_SMALL
  localparam fsn_cfg_t CFG = FSN_CFG_SMALL;
`else
  localparam fsn_cfg_t CFG = FSN_CFG_LARGE;
`endif
  localparam int unsigned LANES = CFG.lanes;
  localparam int unsigned TILE = CFG.tile_size;
  localparam int unsigned TILE_W = $clog2(CFG.tile_size);
  typedef fsn_types#(CFG)::retire_t fsn_retire_t;

  localparam int unsigned MemBytes = 1 << 20;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1 clk = ~clk;

  logic [LANES-1:0] retire_valid;
  fsn_retire_t [LANES-1:0] retire;
  logic [LANES-1:0] retire_ready;
  logic tile_done_valid;
  fsn_tile_done_t tile_done;
  logic tile_done_ready;
  fsn_render_state_t [STATE_SETS-1:0] rstate;
  fsn_pass_t pass;
  logic buffer_free_valid;
  logic buffer_free;
  logic cbuf_req_valid;
  fsn_cbuf_req_t cbuf_req;
  logic cbuf_req_ready;
  logic cbuf_rsp_valid;
  fsn_cbuf_rsp_t cbuf_rsp;
  logic tile_ready_valid;
  fsn_tile_done_t tile_ready;
  logic tile_ready_ready;
  fsn_events_t cbe_events;
  fsn_events_t wout_events;
  fsn_status_t cbe_status;
  fsn_status_t wout_status;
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
  logic rd_data_ready;
  logic zbuf_req_valid;
  fsn_zbuf_req_t zbuf_req;
  logic err_valid;
  fsn_err_t err;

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
      .buffer_free_valid_i(buffer_free_valid),
      .buffer_free_i(buffer_free),
      .cbuf_req_valid_i(cbuf_req_valid),
      .cbuf_req_i(cbuf_req),
      .cbuf_req_ready_o(cbuf_req_ready),
      .cbuf_rsp_valid_o(cbuf_rsp_valid),
      .cbuf_rsp_o(cbuf_rsp),
      .tile_ready_valid_o(tile_ready_valid),
      .tile_ready_o(tile_ready),
      .tile_ready_ready_i(tile_ready_ready),
      .events_o(cbe_events),
      .status_o(cbe_status)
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
      .cbuf_req_valid_o(cbuf_req_valid),
      .cbuf_req_o(cbuf_req),
      .cbuf_req_ready_i(cbuf_req_ready),
      .cbuf_rsp_valid_i(cbuf_rsp_valid),
      .cbuf_rsp_i(cbuf_rsp),
      .zbuf_req_valid_o(zbuf_req_valid),
      .zbuf_req_o(zbuf_req),
      .zbuf_req_ready_i(1'b1),
      .zbuf_rsp_valid_i(1'b0),
      .zbuf_rsp_i('0),
      .buffer_free_valid_o(buffer_free_valid),
      .buffer_free_o(buffer_free),
      .rd_req_valid_o(rd_req_valid),
      .rd_req_o(rd_req),
      .rd_req_ready_i(1'b1),
      .rd_data_valid_i(1'b0),
      .rd_data_i('0),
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

  // memory sink with random stalls and late responses
  logic [7:0] mem[MemBytes];
  logic [7:0] expect_mem[MemBytes];
  fsn_mem_req_t bursts[$];
  int unsigned beat_in_burst;
  int unsigned responses_due[$];
  int unsigned now;
  int unsigned stall;
  int unsigned render_done_count;

  always @(posedge clk) begin
    now <= now + 1;
    wr_req_ready <= $urandom_range(0, 99) >= stall;
    wr_data_ready <= $urandom_range(0, 99) >= stall;
    if (rst_n && wr_req_valid && wr_req_ready) begin
      if (13'(wr_req.addr[11:0]) + ((13'(wr_req.len) + 1) << 4) > 13'd4096)
        $error("burst crosses 4 KB");
      bursts.push_back(wr_req);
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
    if (responses_due.size() > 0 && responses_due[0] <= now) begin
      void'(responses_due.pop_front());
      wr_rsp_valid <= 1'b1;
    end
    if (wout_status.render_done) render_done_count++;
  end

  assign wr_rsp = '{error: 1'b0};

  logic [1:0] buffer_busy;
  always @(posedge clk) if (rst_n && buffer_free_valid) buffer_busy[buffer_free] = 1'b0;

  // reference: binary16 to unorm8 through real arithmetic
  function automatic logic [7:0] to_unorm8(f16_t h);
    real value;
    int  exponent = int'(h[14:10]);
    int  mantissa = int'(h[9:0]);
    if (exponent == 31) return (mantissa != 0 || h[15]) ? 8'd0 : 8'd255;
    value = (exponent == 0) ? mantissa * 2.0 ** (-24) : (1024 + mantissa) * 2.0 ** (exponent - 25);
    if (h[15]) value = -value;
    if (value <= 0.0) return 8'd0;
    if (value >= 1.0) return 8'd255;
    return 8'($floor(value * 255.0 + 0.5));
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

  // per-sample model of the target, 4 bytes a sample
  logic [31:0] model[8192][4];
  int unsigned width, height, pitch, tiles_x, tiles_y;
  logic per_sample;

  task automatic run_pass(int unsigned w, int unsigned h, logic layout,
                          int unsigned quads_per_tile);
    logic [31:0] clear;
    addr_t base = addr_t'($urandom_range(0, 15)) << 4;
    width = w;
    height = h;
    per_sample = layout;
    pitch = ((layout ? 16 : 4) * w + 15) / 16 * 16 + 16 * $urandom_range(0, 3);
    tiles_x = (w + TILE - 1) / TILE;
    tiles_y = (h + TILE - 1) / TILE;
    clear = $urandom;
    pass = '0;
    pass.width = 14'(w);
    pass.height = 14'(h);
    pass.target_enable = 4'b0001;
    pass.target[0].base = base;
    pass.target[0].pitch = 20'(pitch);
    pass.target[0].format = FMT_RGBA8;
    pass.target[0].per_sample = layout;
    pass.target[0].clear_value = 64'(clear);
    for (int s = 0; s < STATE_SETS; s++) begin
      rstate[s] = '0;
      rstate[s].blend.target[0].write_mask = (s == 0) ? 4'hf : 4'($urandom_range(0, 15));
    end
    for (int i = 0; i < w * h; i++) for (int s = 0; s < 4; s++) model[i][s] = clear;
    for (int i = 0; i < MemBytes; i++) begin
      mem[i] = 8'h5a;
      expect_mem[i] = 8'h5a;
    end

    for (int ty = 0; ty < tiles_y; ty++) begin
      for (int tx = 0; tx < tiles_x; tx++) begin
        automatic logic buffer = 1'((ty * tiles_x + tx) % 2);
        automatic int unsigned sent = 0;
        while (buffer_busy[buffer]) @(posedge clk);
        // quads of the tile, a position is never on two lanes at once
        while (sent < quads_per_tile) begin
          automatic logic [LANES-1:0] busy;
          automatic int taken[$];
          @(posedge clk);
          for (int l = 0; l < LANES; l++) begin
            busy[l] = retire_valid[l] && !retire_ready[l];
            if (busy[l]) taken.push_back(int'({retire[l].quad_y, retire[l].quad_x}));
          end
          for (int l = 0; l < LANES; l++) begin
            if (!busy[l]) begin
              automatic fsn_retire_t r = '0;
              automatic int unsigned qx = $urandom_range(0, TILE / 2 - 1);
              automatic int unsigned qy = $urandom_range(0, TILE / 2 - 1);
              automatic logic clash = 1'b0;
              foreach (taken[i])
              if (taken[i] == int'({(TILE_W - 1)'(qy), (TILE_W - 1)'(qx)})) clash = 1'b1;
              if (clash || sent >= quads_per_tile || $urandom_range(0, 99) < stall) begin
                retire_valid[l] <= 1'b0;
                continue;
              end
              taken.push_back(int'({(TILE_W - 1)'(qy), (TILE_W - 1)'(qx)}));
              r.buffer = buffer;
              r.quad_x = (TILE_W - 1)'(qx);
              r.quad_y = (TILE_W - 1)'(qy);
              r.mask   = ($urandom_range(0, 3) == 0) ? '1 : coverage_t'($urandom);
              r.slot   = slot_t'($urandom_range(0, 2));
              for (int p = 0; p < 4; p++)
              for (int c = 0; c < 4; c++) r.color[0][p][c] = random_half();
              retire[l] <= r;
              retire_valid[l] <= 1'b1;
              sent++;
              for (int p = 0; p < 4; p++) begin
                automatic int unsigned px = tx * TILE + 2 * qx + p % 2;
                automatic int unsigned py = ty * TILE + 2 * qy + p / 2;
                for (int s = 0; s < 4; s++) begin
                  if (r.mask[4*p+s] && px < w && py < h) begin
                    for (int c = 0; c < 4; c++) begin
                      if (rstate[r.slot].blend.target[0].write_mask[c])
                        model[py*w+px][s][8*c+:8] = to_unorm8(r.color[0][p][c]);
                    end
                  end
                end
              end
            end
          end
        end
        // wait until every lane has handed over its last quad
        begin
          automatic logic [LANES-1:0] waiting;
          do begin
            @(posedge clk);
            waiting = retire_valid & ~retire_ready;
            retire_valid <= waiting;
          end while (waiting != '0);
        end
        // the previous tile in this buffer must have left before the next one lands
        @(posedge clk);
        tile_done_valid <= 1'b1;
        buffer_busy[buffer] = 1'b1;
        tile_done.tile <= '{
            tile_x: TILE_POS_W'(tx),
            tile_y: TILE_POS_W'(ty),
            buffer: buffer,
            reload: 1'b0,
            last: (tx == tiles_x - 1 && ty == tiles_y - 1),
            partial: 1'b0
        };
        do @(posedge clk); while (!tile_done_ready);
        tile_done_valid <= 1'b0;
      end
    end

    // wait for the render to end
    for (int i = 0; i < 200000 && render_done_count == 0; i++) @(posedge clk);
    if (render_done_count != 1) $fatal(1, "render_done seen %0d times", render_done_count);
    render_done_count = 0;

    // expected bytes
    for (int y = 0; y < h; y++) begin
      for (int x = 0; x < w; x++) begin
        if (layout) begin
          for (int s = 0; s < 4; s++)
          for (int k = 0; k < 4; k++)
          expect_mem[base+y*pitch+(4*x+s)*4+k] = model[y*w+x][s][8*k+:8];
        end else begin
          for (int k = 0; k < 4; k++) begin
            automatic int unsigned sum = 2;
            for (int s = 0; s < 4; s++) sum += model[y*w+x][s][8*k+:8];
            expect_mem[base+y*pitch+4*x+k] = 8'(sum / 4);
          end
        end
      end
    end
    for (int i = 0; i < MemBytes; i++) begin
      if (mem[i] !== expect_mem[i]) begin
        $error("%0dx%0d %s: byte %0d is %h, expected %h", w, h, layout ? "per sample" : "resolved",
               i - int'(base), mem[i], expect_mem[i]);
        break;
      end
    end
    $display("%0dx%0d %s, %0d tiles checked", w, h, layout ? "per sample" : "resolved",
             tiles_x * tiles_y);
  endtask

  initial begin
    retire_valid = '0;
    retire = '0;
    buffer_busy = '0;
    tile_done_valid = 1'b0;
    tile_done = '0;
    stall = 0;
    repeat (3) @(posedge clk);
    rst_n = 1'b1;
    repeat (2) @(posedge clk);

    run_pass(TILE, TILE, 1'b0, 200);
    run_pass(1, 1, 1'b0, 20);
    stall = 30;
    run_pass(3 * TILE + 5, 2 * TILE + 3, 1'b0, 60);
    run_pass(2 * TILE - 1, TILE + 1, 1'b1, 60);
    stall = 0;
    run_pass(40, 37, 1'b1, 120);
    if (!cbe_status.idle || !wout_status.idle) $fatal(1, "not idle at the end");
    $display("PASS %s", LANES == 1 ? "color_small" : "color_large");
    $finish;
  end

  initial begin
    #20000000;
    $display(
        "cbe pending %0d busy %0d %0d, wout state %0d, tile_ready_valid %0d, retire_valid %b ready %b, render_done %0d",
        u_cbe.tile_pending_q, u_cbe.busy_q[0], u_cbe.busy_q[1], u_wout.state_q, tile_ready_valid,
        retire_valid, retire_ready, render_done_count);
    $display("bank 0 state %0d pending %b, in_valid %b, grant %h", u_cbe.g_bank[0].u_bank.state_q,
             u_cbe.g_bank[0].u_bank.pending_q, u_cbe.bank_in_valid, u_cbe.bank_grant);
    $fatal(1, "watchdog: the test did not finish");
  end

endmodule
