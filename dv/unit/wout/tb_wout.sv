module tb_wout;
  import fsn_pkg::*;
  import fsn_ref_fp_pkg::*;

`ifdef TB_SMALL
  localparam fsn_cfg_t CFG = FSN_CFG_SMALL;
`else
  localparam fsn_cfg_t CFG = FSN_CFG_LARGE;
`endif
  localparam int unsigned Targets = CFG.render_targets;
  localparam int unsigned Tile = CFG.tile_size;
  localparam int unsigned RowQuads = Tile / 2;
  localparam int unsigned Words = Tile * Tile / 4;
  localparam int unsigned MemBytes = 1 << 22;
  localparam int unsigned TargetRegion = 1 << 18;
  localparam int unsigned SpillArea = 1 << 20;
  localparam int unsigned SpillRegion = 1 << 19;
  localparam int unsigned DepthSpillArea = 3 << 20;
  localparam int unsigned HeaderArea = MemBytes - (1 << 16);
  localparam int unsigned ModelPixels = 3 * Tile * 2 * Tile;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1 clk = ~clk;

  logic tile_ready_valid;
  fsn_tile_done_t tile_ready;
  logic tile_ready_ready;
  fsn_pass_t pass;
  logic cbuf_req_valid;
  fsn_cbuf_req_t cbuf_req;
  logic cbuf_req_ready;
  logic cbuf_rsp_valid;
  fsn_cbuf_rsp_t cbuf_rsp;
  logic clear_buffer;
  logic [1:0] clear_target;
  logic [$clog2(Tile)-2:0] clear_row;
  logic [RowQuads-1:0] clear_flags;
  logic zbuf_req_valid;
  fsn_zbuf_req_t zbuf_req;
  logic zbuf_rsp_valid;
  fsn_zbuf_rsp_t zbuf_rsp;
  logic buffer_free_valid;
  logic buffer_free;
  logic rd_req_valid;
  fsn_mem_req_t rd_req;
  logic rd_req_ready;
  logic rd_data_valid;
  fsn_mem_rdata_t rd_data;
  logic rd_data_ready;
  logic wr_req_valid;
  fsn_mem_req_t wr_req;
  logic wr_req_ready;
  logic wr_data_valid;
  fsn_mem_wdata_t wr_data;
  logic wr_data_ready;
  logic wr_rsp_valid;
  fsn_events_t events;
  fsn_status_t status;
  logic reload_valid;
  fsn_tile_t reload;
  logic reload_ready;
  logic reload_done;
  logic zbuf_req_ready;
  logic abort;
  logic buffer_held_valid;
  logic buffer_held;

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
      .wr_rsp_i('0),
      .wr_rsp_ready_o(),
      .err_valid_o(),
      .err_o(),
      .events_o(events),
      .status_o(status)
  );

  // tile buffers, both words of every quad, with the clear flags of the color back end
  logic [511:0] tbuf[2][Targets][Words][2];
  bit cleared[2][Targets][Words];
  logic [639:0] zbuf[2][Words];
  int unsigned stall;
  int unsigned cleared_reads;
  logic [2:0] zbuf_valid_q;
  logic [2:0][639:0] zbuf_data_q;

  always_comb begin
    for (int i = 0; i < RowQuads; i++) begin
      clear_flags[i] = (int'(clear_target) < Targets)
          && cleared[clear_buffer][clear_target][{clear_row, $clog2(RowQuads)'(i)}];
    end
  end

  always @(posedge clk) begin
    cbuf_req_ready <= rst_n && ($urandom_range(0, 99) >= stall);
    cbuf_rsp_valid <= 1'b0;
    if (rst_n && cbuf_req_valid && cbuf_req_ready && cbuf_req.write) begin
      tbuf[cbuf_req.buffer][cbuf_req.target][cbuf_req.word][cbuf_req.upper] = cbuf_req.data;
      cleared[cbuf_req.buffer][cbuf_req.target][cbuf_req.word] = 1'b0;
    end else if (rst_n && cbuf_req_valid && cbuf_req_ready) begin
      if (cleared[cbuf_req.buffer][cbuf_req.target][cbuf_req.word]) cleared_reads++;
      cbuf_rsp_valid <= 1'b1;
      cbuf_rsp.data  <= tbuf[cbuf_req.buffer][cbuf_req.target][cbuf_req.word][cbuf_req.upper];
    end
    zbuf_req_ready <= rst_n;
    if (rst_n && zbuf_req_valid && zbuf_req_ready && zbuf_req.write)
      zbuf[zbuf_req.buffer][zbuf_req.word] = zbuf_req.data;
    zbuf_valid_q <= {
      zbuf_valid_q[1:0], rst_n && zbuf_req_valid && zbuf_req_ready && !zbuf_req.write
    };
    zbuf_data_q <= {zbuf_data_q[1:0], zbuf[zbuf_req.buffer][zbuf_req.word]};
  end

  assign zbuf_rsp_valid = zbuf_valid_q[2];
  assign zbuf_rsp.data  = zbuf_data_q[2];

  // memory with stalls and late write responses
  logic [7:0] mem[MemBytes];
  logic [7:0] expect_mem[MemBytes];
  fsn_mem_req_t bursts[$];
  fsn_mem_req_t read_bursts[$];
  int unsigned beat_in_burst;
  int unsigned read_beat;
  int unsigned reload_done_count;
  int unsigned responses_due[$];
  int unsigned now;
  int unsigned write_bursts;
  int unsigned pixel_beats;
  int unsigned signature_reads;
  int unsigned skipped;
  int unsigned written;
  int unsigned render_done_count;
  int unsigned first_beat_at;
  int unsigned last_beat_at;
  int unsigned stream_beats;
  int unsigned stream_cycles;
  int unsigned steady_at;
  int unsigned steady_beats;
  int unsigned steady_cycles;
  int unsigned tiles_taken;
  int unsigned first_tile_at;
  int unsigned last_free_at;
  bit in_stream;
  bit abort_seen;
  addr_t late_bursts[$];

  function automatic bit signature_area(addr_t addr);
    for (int t = 0; t < Targets; t++) begin
      if (addr + 16 > pass.target[t].signature_base && addr < pass.target[t].signature_base + 4096)
        return 1'b1;
    end
    return 1'b0;
  endfunction

  always @(posedge clk) begin
    now <= now + 1;
    wr_req_ready <= $urandom_range(0, 99) >= stall;
    wr_data_ready <= $urandom_range(0, 99) >= stall;
    rd_req_ready <= $urandom_range(0, 99) >= stall;
    if (rst_n && wr_req_valid && wr_req_ready) begin
      if (13'(wr_req.addr[11:0]) + ((13'(wr_req.len) + 1) << 4) > 13'd4096)
        $error("burst crosses 4 KB");
      if (wr_req.addr >= MemBytes) $error("write outside memory at %h", wr_req.addr);
      bursts.push_back(wr_req);
      write_bursts++;
      if (abort_seen) late_bursts.push_back(wr_req.addr);
    end
    if (rst_n && wr_data_valid && wr_data_ready) begin
      if (bursts.size() == 0) $error("write data ahead of its address");
      else begin
        automatic addr_t addr = bursts[0].addr + addr_t'(beat_in_burst) * 16;
        for (int k = 0; k < 16; k++) if (wr_data.strb[k]) mem[addr+k] = wr_data.data[8*k+:8];
        if (wr_data.last != (beat_in_burst == int'(bursts[0].len))) $error("last flag wrong");
        if (!signature_area(addr) && addr < SpillArea) begin
          pixel_beats++;
          if (!in_stream) first_beat_at = now;
          if (pixel_beats == Tile / 2 + 1) steady_at = now;
          in_stream = 1'b1;
          last_beat_at = now;
        end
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

    // reads in order, signature reads being single beats
    if (rst_n && rd_req_valid && rd_req_ready) begin
      if (13'(rd_req.addr[11:0]) + ((13'(rd_req.len) + 1) << 4) > 13'd4096)
        $error("read burst crosses 4 KB");
      if (rd_req.addr >= MemBytes) $error("read outside memory at %h", rd_req.addr);
      if (signature_area(rd_req.addr)) begin
        if (rd_req.len != 0) $error("signature read of %0d beats", rd_req.len + 1);
        signature_reads++;
      end
      read_bursts.push_back(rd_req);
    end
    if (!rd_data_valid || rd_data_ready) begin
      rd_data_valid <= 1'b0;
      if (read_bursts.size() > 0 && $urandom_range(0, 99) >= stall) begin
        automatic fsn_mem_req_t head = read_bursts[0];
        rd_data_valid <= 1'b1;
        for (int k = 0; k < 16; k++) rd_data.data[8*k+:8] <= mem[head.addr+16*read_beat+k];
        rd_data.last  <= (read_beat == int'(head.len));
        rd_data.error <= 1'b0;
        if (read_beat == int'(head.len)) begin
          void'(read_bursts.pop_front());
          read_beat = 0;
        end else begin
          read_beat++;
        end
      end
    end
    if (reload_done) reload_done_count++;

    if (status.render_done) render_done_count++;
    if (events.tile_skipped) skipped++;
    if (events.tile_written) written++;
    if (rst_n && tile_ready_valid && tile_ready_ready) begin
      if (tiles_taken == 0) first_tile_at = now;
      tiles_taken++;
    end
    if (rst_n && buffer_free_valid) begin
      last_free_at = now;
      if (in_stream) begin
        stream_beats += pixel_beats;
        stream_cycles += last_beat_at - first_beat_at + 1;
        if (pixel_beats > Tile / 2) begin
          steady_beats += pixel_beats - Tile / 2;
          steady_cycles += last_beat_at - steady_at + 1;
        end
      end
      pixel_beats = 0;
      in_stream   = 1'b0;
    end
  end

  // per-sample model over whole tiles, 64 bits a sample
  fsn_color_format_e format[Targets];
  logic [63:0] model[Targets][ModelPixels][4];
  logic [31:0] depth_model[ModelPixels][4];
  int unsigned width, height, tiles_x, tiles_y;
  int unsigned clear_percent;
  logic [Targets-1:0] enabled;
  logic [1:0] buffer_busy;

  always @(posedge clk) if (rst_n && buffer_free_valid) buffer_busy[buffer_free] = 1'b0;

  function automatic int unsigned bpp(int unsigned t);
    if (format[t] == FMT_RGB565) return 2;
    return (format[t] == FMT_RGBA16F) ? 8 : 4;
  endfunction

  function automatic int unsigned model_index(int unsigned x, int unsigned y);
    return y * tiles_x * Tile + x;
  endfunction

  function automatic f16_t random_half();
    case ($urandom_range(
        0, 11
    ))
      0: return 16'h3c00;
      1: return 16'h0000;
      2: return 16'hbc00;
      3: return 16'h7e00;
      4: return 16'h7c00;
      5: return 16'hfc00;
      6: return 16'($urandom_range(1, 1023));
      7: return 16'h7bff;
      8: return 16'h8000 | 16'($urandom_range(0, 16'h7bff));
      default: return 16'($urandom_range(16'h2000, 16'h4bff));
    endcase
  endfunction

  function automatic logic [63:0] random_sample(int unsigned t);
    if (format[t] == FMT_RGBA16F)
      return {random_half(), random_half(), random_half(), random_half()};
    if (format[t] == FMT_RGB565) return 64'($urandom_range(0, 16'hffff));
    return 64'($urandom);
  endfunction

  // reflected CRC-32 of zlib, one byte at a time
  function automatic logic [31:0] crc_byte(logic [31:0] crc, logic [7:0] value);
    crc ^= 32'(value);
    for (int k = 0; k < 8; k++) crc = crc[0] ? (crc >> 1) ^ 32'hedb88320 : crc >> 1;
    return crc;
  endfunction

  // stored bytes of a resolved pixel
  function automatic logic [63:0] resolve(int unsigned t, logic [63:0] s[4]);
    logic [63:0] r = '0;
    if (format[t] == FMT_RGBA16F) begin
      for (int c = 0; c < 4; c++) begin
        automatic logic [31:0] a = f32_add(f16_to_f32(s[0][16*c+:16]), f16_to_f32(s[1][16*c+:16]));
        automatic logic [31:0] b = f32_add(f16_to_f32(s[2][16*c+:16]), f16_to_f32(s[3][16*c+:16]));
        r[16*c+:16] = f32_to_f16(f32_mul(f32_add(a, b), 32'h3e80_0000));
      end
    end else begin
      for (int c = 0; c < 4; c++) begin
        automatic int unsigned lsb, bits, sum = 2;
        if (format[t] == FMT_RGB565) begin
          lsb  = (c == 0) ? 0 : (c == 1) ? 5 : 11;
          bits = (c == 3) ? 0 : (c == 1) ? 6 : 5;
        end else if (format[t] == FMT_RGB10A2) begin
          lsb  = 10 * c;
          bits = (c == 3) ? 2 : 10;
        end else begin
          lsb  = 8 * c;
          bits = 8;
        end
        for (int k = 0; k < 4; k++) sum += int'((s[k] >> lsb) & ((64'd1 << bits) - 1));
        r |= 64'(sum / 4) << lsb;
      end
    end
    return r;
  endfunction

  // pass set-up, the signature arrays keep their contents from pass to pass
  task automatic setup_pass(int unsigned w, int unsigned h, logic [Targets-1:0] targets,
                            logic [Targets-1:0] layout, logic write_all);
    width   = w;
    height  = h;
    enabled = targets;
    tiles_x = (w + Tile - 1) / Tile;
    tiles_y = (h + Tile - 1) / Tile;
    if (tiles_x * Tile * tiles_y * Tile > ModelPixels) $fatal(1, "pass too large for the model");
    pass = '0;
    pass.width = 14'(w);
    pass.height = 14'(h);
    pass.target_enable = 4'(targets);
    pass.write_all = write_all;
    pass.depth_format = DEPTH_D32F;
    pass.depth_spill_base = addr_t'(DepthSpillArea);
    pass.header_base = addr_t'(HeaderArea);
    for (int t = 0; t < Targets; t++) begin
      automatic
      int unsigned
      pitch = ((layout[t] ? 4 : 1) * bpp(
          t
      ) * w + 15) / 16 * 16 + 16 * (t % 3);
      if (pitch * h + 256 > TargetRegion - 8192) $fatal(1, "target too large for its region");
      pass.target[t].base = addr_t'(t * TargetRegion + 16 * (t + 1));
      pass.target[t].pitch = 20'(pitch);
      pass.target[t].format = format[t];
      pass.target[t].per_sample = layout[t];
      pass.target[t].clear_value = {32'($urandom), 32'($urandom)};
      if (format[t] != FMT_RGBA16F) pass.target[t].clear_value[63:32] = '0;
      if (format[t] == FMT_RGB565) pass.target[t].clear_value[31:16] = '0;
      pass.target[t].signature_base = addr_t'((t + 1) * TargetRegion - 8192 + 16 * t + 4);
      pass.target[t].spill_base = addr_t'(SpillArea + t * SpillRegion + 16 * t);
    end
  endtask

  task automatic randomize_model();
    for (int i = 0; i < tiles_x * Tile * tiles_y * Tile; i++) begin
      for (int s = 0; s < 4; s++) begin
        for (int t = 0; t < Targets; t++) model[t][i][s] = random_sample(t);
        depth_model[i][s] = $urandom;
      end
    end
  endtask

  // one tile into a buffer, a clear-flagged quad holding the clear value
  task automatic load_tile(int unsigned tx, int unsigned ty, logic buffer);
    for (int w = 0; w < Words; w++) begin
      automatic int unsigned qx = w % RowQuads;
      automatic int unsigned qy = w / RowQuads;
      for (int t = 0; t < Targets; t++) begin
        automatic bit clear = $urandom_range(0, 99) < clear_percent;
        cleared[buffer][t][w] = clear;
        for (int p = 0; p < 4; p++) begin
          automatic
          int unsigned
          index = model_index(
              tx * Tile + 2 * qx + p % 2, ty * Tile + 2 * qy + p / 2
          );
          for (int s = 0; s < 4; s++) begin
            if (clear) model[t][index][s] = pass.target[t].clear_value;
            tbuf[buffer][t][w][0][128*p+32*s+:32] = model[t][index][s][31:0];
            tbuf[buffer][t][w][1][128*p+32*s+:32] = model[t][index][s][63:32];
            zbuf[buffer][w][40*(4*p+s)+:40] = {8'h00, depth_model[index][s]};
          end
        end
      end
    end
  endtask

  // the load engine fills the buffer from a spill or from the targets
  task automatic fill_tile(int unsigned tx, int unsigned ty, logic buffer, logic from_spill);
    automatic int unsigned done_before = reload_done_count;
    for (int w = 0; w < Words; w++) begin
      for (int t = 0; t < Targets; t++) begin
        cleared[buffer][t][w] = 1'b1;
        for (int p = 0; p < 4; p++) begin
          for (int s = 0; s < 4; s++) begin
            tbuf[buffer][t][w][0][128*p+32*s+:32] = pass.target[t].clear_value[31:0];
            tbuf[buffer][t][w][1][128*p+32*s+:32] = pass.target[t].clear_value[63:32];
          end
        end
      end
    end
    @(posedge clk);
    reload_valid <= 1'b1;
    reload <= '{
        tile_x: TILE_POS_W'(tx),
        tile_y: TILE_POS_W'(ty),
        buffer: buffer,
        reload: from_spill,
        last: 1'b0,
        partial: 1'b0
    };
    do @(posedge clk); while (!reload_ready);
    reload_valid <= 1'b0;
    for (int i = 0; i < 100000 && reload_done_count == done_before; i++) @(posedge clk);
    if (reload_done_count != done_before + 1) $fatal(1, "reload of tile %0d,%0d not done", tx, ty);
  endtask

  task automatic render(logic partial, int fill = 0);
    for (int ty = 0; ty < tiles_y; ty++) begin
      for (int tx = 0; tx < tiles_x; tx++) begin
        automatic logic buffer = 1'((ty * tiles_x + tx) % 2);
        while (buffer_busy[buffer]) @(posedge clk);
        if (fill == 0) load_tile(tx, ty, buffer);
        else fill_tile(tx, ty, buffer, fill == 1);
        buffer_busy[buffer] = 1'b1;
        tile_ready_valid <= 1'b1;
        tile_ready.tile <= '{
            tile_x: TILE_POS_W'(tx),
            tile_y: TILE_POS_W'(ty),
            buffer: buffer,
            reload: 1'b0,
            last: (tx == tiles_x - 1 && ty == tiles_y - 1),
            partial: partial
        };
        do @(posedge clk); while (!tile_ready_ready);
        tile_ready_valid <= 1'b0;
      end
    end
    for (int i = 0; i < 400000 && render_done_count == 0; i++) @(posedge clk);
    if (render_done_count != 1) $fatal(1, "render_done seen %0d times", render_done_count);
    render_done_count = 0;
    repeat (50) @(posedge clk);
  endtask

  // expected target bytes and signatures
  task automatic expect_targets();
    for (int t = 0; t < Targets; t++) begin
      automatic int unsigned size = bpp(t) * (pass.target[t].per_sample ? 4 : 1);
      if (!enabled[t]) continue;
      for (int y = 0; y < height; y++) begin
        for (int x = 0; x < width; x++) begin
          automatic
          addr_t
          a = pass.target[t].base + addr_t'(y) * pass.target[t].pitch + addr_t'(x * size);
          automatic logic [63:0] s[4];
          for (int k = 0; k < 4; k++) s[k] = model[t][model_index(x, y)][k];
          if (pass.target[t].per_sample) begin
            for (int k = 0; k < 4; k++)
            for (int b = 0; b < bpp(t); b++) expect_mem[a+bpp(t)*k+b] = s[k][8*b+:8];
          end else begin
            automatic logic [63:0] r = resolve(t, s);
            for (int b = 0; b < bpp(t); b++) expect_mem[a+b] = r[8*b+:8];
          end
        end
      end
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

  task automatic expect_spill();
    for (int ty = 0; ty < tiles_y; ty++) begin
      for (int tx = 0; tx < tiles_x; tx++) begin
        automatic int unsigned tile_index = tiles_x * ty + tx;
        expect_mem[HeaderArea+16*tile_index+11] = 8'h01;
        for (int j = 0; j < Tile; j++) begin
          for (int i = 0; i < Tile; i++) begin
            automatic int unsigned index = model_index(tx * Tile + i, ty * Tile + j);
            for (int s = 0; s < 4; s++) begin
              automatic
              addr_t
              d = addr_t'(DepthSpillArea + tile_index * 16 * Tile * Tile
                  + ((Tile * j + i) * 4 + s) * 4);
              for (int t = 0; t < Targets; t++) begin
                automatic
                addr_t
                a = pass.target[t].spill_base + addr_t'(tile_index * 4 * Tile * Tile * bpp(
                    t
                ) + ((Tile * j + i) * 4 + s) * bpp(
                    t
                ));
                if (!enabled[t]) continue;
                for (int b = 0; b < bpp(t); b++) expect_mem[a+b] = model[t][index][s][8*b+:8];
              end
              for (int b = 0; b < 4; b++) expect_mem[d+b] = depth_model[index][s][8*b+:8];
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
    if (cleared_reads != 0) $fatal(1, "%s: %0d reads of cleared quads", what, cleared_reads);
  endtask

  task automatic run_write(string what, int unsigned w, int unsigned h, logic [Targets-1:0] targets,
                           logic [Targets-1:0] layout);
    setup_pass(w, h, targets, layout, 1'b1);
    randomize_model();
    render(1'b0);
    expect_targets();
    compare(what);
    $display("%s: %0dx%0d targets %b layout %b, %0d tiles", what, w, h, targets, layout,
             tiles_x * tiles_y);
  endtask

  task automatic clear_counts();
    write_bursts = 0;
    signature_reads = 0;
    skipped = 0;
    written = 0;
  endtask

  task automatic expect_counts(string what, int unsigned bursts, int unsigned reads,
                               int unsigned skips, int unsigned writes);
    if (bursts != ~0 && write_bursts != bursts)
      $error("%s: %0d write bursts, expected %0d", what, write_bursts, bursts);
    if (signature_reads != reads)
      $error("%s: %0d signature reads, expected %0d", what, signature_reads, reads);
    if (skipped != skips) $error("%s: %0d tiles skipped, expected %0d", what, skipped, skips);
    if (written != writes) $error("%s: %0d tiles written, expected %0d", what, written, writes);
  endtask

  // Signatures over one scene: written under write_all, all skipped when nothing
  // changed, one tile written after a change, every tile written when the stored
  // signature disagrees, and with write_all over a target that an aborted pass
  // left inconsistent with its signatures.
  task automatic run_signatures(int unsigned w, int unsigned h, logic [Targets-1:0] layout);
    automatic int unsigned targets = Targets;
    automatic int unsigned tiles;
    setup_pass(w, h, '1, layout, 1'b1);
    tiles = tiles_x * tiles_y;
    randomize_model();
    clear_counts();
    render(1'b0);
    expect_targets();
    compare("signatures written");
    expect_counts("signatures written", ~0, 0, 0, tiles);

    clear_percent  = 0;
    pass.write_all = 1'b0;
    clear_counts();
    render(1'b0);
    compare("unchanged scene");
    expect_counts("unchanged scene", 0, tiles * targets, tiles * targets, 0);

    model[0][model_index(width-1, height-1)][2] ^= 64'h80;
    clear_counts();
    render(1'b0);
    expect_targets();
    compare("one tile changed");
    expect_counts("one tile changed", ~0, tiles * targets, tiles * targets - 1, 1);

    for (int t = 0; t < Targets; t++) begin
      for (int k = 0; k < 4 * tiles; k++) mem[pass.target[t].signature_base+k] = 8'($urandom);
    end
    clear_counts();
    render(1'b0);
    compare("stale signatures");
    expect_counts("stale signatures", ~0, tiles * targets, 0, tiles);

    for (int t = 0; t < Targets; t++) begin
      for (int y = 0; y < height; y++) begin
        automatic addr_t row = pass.target[t].base + addr_t'(y) * pass.target[t].pitch;
        for (int x = 0; x < 16; x++) mem[row+x] = 8'($urandom);
      end
    end
    pass.write_all = 1'b1;
    clear_counts();
    render(1'b0);
    compare("write_all after an abort");
    expect_counts("write_all after an abort", ~0, 0, 0, tiles);
    $display("signatures: %0dx%0d layout %b, %0d tiles skipped, changed, rewritten and forced", w,
             h, layout, tiles);
  endtask

  // An abort while tiles are compared with their signatures and written. Tiles handed over during
  // it are dropped, every byte is its old value or the image's (signatures aside, which the abort
  // leaves undefined), every burst after it lies in the tile held at it, every write is answered,
  // and a pass under write_all follows exactly.
  logic [7:0] old_mem[MemBytes];

  task automatic run_abort(int unsigned w, int unsigned h, logic [Targets-1:0] layout,
                           int unsigned delay, bit from_write);
    int held_tile = -1;
    int unsigned errors = 0;
    int unsigned late = 0;
    setup_pass(w, h, '1, layout, 1'b0);
    randomize_model();
    for (int t = 0; t < Targets; t++)
      for (int k = 0; k < 4 * tiles_x * tiles_y; k++)
        mem[pass.target[t].signature_base+k] = 8'($urandom);
    foreach (mem[i]) old_mem[i] = mem[i];
    late_bursts.delete();
    tiles_taken = 0;
    fork
      render(1'b0);
      begin
        while (tiles_taken == 0) @(posedge clk);
        while (from_write && !(wr_data_valid && wr_data_ready)) @(posedge clk);
        repeat (delay) @(posedge clk);
        abort <= 1'b1;
        @(posedge clk);
        if (buffer_held_valid)
          held_tile = int'(u_wout.tile_q.tile_y) * tiles_x + int'(u_wout.tile_q.tile_x);
        abort_seen = 1'b1;
      end
    join
    for (int i = 0; i < 20000 && !status.idle; i++) @(posedge clk);
    if (!status.idle) $fatal(1, "write-out not idle 20,000 cycles after the abort");
    if (bursts.size() != 0 || responses_due.size() != 0)
      $error("idle with %0d write bursts unanswered", bursts.size() + responses_due.size());
    if (buffer_busy != '0) $error("a tile taken during the abort was not freed");
    abort <= 1'b0;
    abort_seen = 1'b0;
    @(posedge clk);

    expect_targets();
    for (int i = 0; i < MemBytes; i++) begin
      if (signature_area(addr_t'(i))) continue;
      if (mem[i] !== old_mem[i] && mem[i] !== expect_mem[i]) begin
        if (errors < 4)
          $error("byte at %h is %h after the abort, the image has %h", i, mem[i], expect_mem[i]);
        errors++;
      end
    end
    foreach (late_bursts[i]) begin
      automatic addr_t a = late_bursts[i];
      automatic bit in_tile = 1'b0;
      for (int t = 0; t < Targets; t++) begin
        automatic int unsigned size = bpp(t) * (pass.target[t].per_sample ? 4 : 1);
        automatic addr_t base = pass.target[t].base;
        if (held_tile >= 0 && a >= base && a < base + addr_t'(height) * pass.target[t].pitch) begin
          automatic int unsigned y = int'((a - base) / pass.target[t].pitch);
          automatic int unsigned x = int'((a - base) % pass.target[t].pitch) / size;
          in_tile = (y / Tile == held_tile / tiles_x) && (x / Tile == held_tile % tiles_x);
        end
        if (held_tile >= 0 && signature_area(a)) in_tile = 1'b1;
      end
      if (!in_tile) begin
        if (late < 4) $error("burst at %h after the abort, outside the tile under way", a);
        late++;
      end
    end
    if (errors != 0 || late != 0)
      $fatal(
          1,
          "abort %0d cycles in: %0d bytes of no image, %0d bursts outside the tile under way",
          delay,
          errors,
          late
      );
    $display("abort %0d cycles after the first %s, tile %0d under way, %0d bursts after it", delay,
             from_write ? "write" : "tile", held_tile, late_bursts.size());

    foreach (mem[i]) expect_mem[i] = mem[i];
    setup_pass(w, h, '1, layout, 1'b1);
    randomize_model();
    render(1'b0);
    expect_targets();
    compare("write_all after the abort");
  endtask

  task automatic run_spill(int unsigned w, int unsigned h, logic [Targets-1:0] layout);
    setup_pass(w, h, '1, layout, 1'b0);
    randomize_model();
    clear_counts();
    render(1'b1);
    expect_spill();
    compare("spill");
    expect_counts("spill", ~0, 0, 0, 0);
    $display("spill: %0dx%0d, %0d tiles", w, h, tiles_x * tiles_y);
  endtask

  // RGBA16F beside the other formats, reloaded from a spill and loaded from
  // the targets, then written out and compared
  task automatic run_reload(int unsigned w, int unsigned h, logic [Targets-1:0] layout);
    setup_pass(w, h, '1, layout, 1'b1);
    randomize_model();
    expect_spill();
    foreach (expect_mem[i]) mem[i] = expect_mem[i];
    render(1'b0, 1);
    expect_targets();
    compare("reload");
    $display("reload: %0dx%0d layout %b, %0d tiles", w, h, layout, tiles_x * tiles_y);
  endtask

  task automatic run_load(int unsigned w, int unsigned h, logic [Targets-1:0] layout);
    setup_pass(w, h, '1, layout, 1'b1);
    for (int t = 0; t < Targets; t++) pass.target[t].load = 1'b1;
    randomize_model();
    for (int t = 0; t < Targets; t++) begin
      automatic int unsigned size = bpp(t) * (layout[t] ? 4 : 1);
      for (int y = 0; y < tiles_y * Tile; y++) begin
        for (int x = 0; x < tiles_x * Tile; x++) begin
          automatic
          addr_t
          a = pass.target[t].base + addr_t'(y) * pass.target[t].pitch + addr_t'(x * size);
          for (int s = 0; s < 4; s++) begin
            if (x >= width || y >= height) begin
              model[t][model_index(x, y)][s] = pass.target[t].clear_value;
            end else if (!layout[t]) begin
              model[t][model_index(x, y)][s] = model[t][model_index(x, y)][0];
            end
            if (x < width && y < height && (layout[t] || s == 0)) begin
              for (int b = 0; b < bpp(t); b++) begin
                mem[a+(layout[t]?s*bpp(t) : 0)+b] = model[t][model_index(x, y)][s][8*b+:8];
                expect_mem[a+(layout[t]?s*bpp(t) : 0)+b] = model[t][model_index(x, y)][s][8*b+:8];
              end
            end
          end
        end
      end
    end
    render(1'b0, 2);
    expect_targets();
    compare("load");
    $display("load: %0dx%0d layout %b, %0d tiles", w, h, layout, tiles_x * tiles_y);
  endtask

  // zlib vectors through the testbench CRC and through the signature unit
  logic crc_start;
  logic crc_valid;
  logic [127:0] crc_data;
  logic [4:0] crc_bytes;
  logic crc_last;
  logic crc_done;
  logic [31:0] crc_value;

  fsn_wout_crc u_crc (
      .clk_i  (clk),
      .rst_ni (rst_n),
      .start_i(crc_start),
      .valid_i(crc_valid),
      .data_i (crc_data),
      .bytes_i(crc_bytes),
      .last_i (crc_last),
      .done_o (crc_done),
      .crc_o  (crc_value)
  );

  task automatic check_crc_vectors();
    int file = $fopen("crc_vectors.txt", "r");
    int unsigned vectors = 0;
    if (file == 0) $fatal(1, "crc_vectors.txt is missing");
    while (!$feof(
        file
    )) begin
      logic [31:0] want;
      logic [31:0] crc = '1;
      int beats;
      int sizes[$];
      logic [127:0] data[$];
      if ($fscanf(file, "%h %d", want, beats) != 2) break;
      for (int b = 0; b < beats; b++) begin
        int size;
        logic [127:0] beat;
        if ($fscanf(file, "%d %h", size, beat) != 2) $fatal(1, "bad vector line %0d", vectors + 1);
        sizes.push_back(size);
        data.push_back(beat);
        for (int k = 0; k < size; k++) crc = crc_byte(crc, beat[8*k+:8]);
      end
      if (~crc != want) $fatal(1, "vector %0d: testbench CRC %h, zlib %h", vectors, ~crc, want);
      @(negedge clk);
      crc_start = 1'b1;
      @(negedge clk);
      crc_start = 1'b0;
      for (int b = 0; b < beats; b++) begin
        crc_valid = 1'b1;
        crc_data  = data[b];
        crc_bytes = 5'(sizes[b]);
        crc_last  = (b == beats - 1);
        @(negedge clk);
        crc_valid = 1'b0;
        repeat ($urandom_range(0, 1)) @(negedge clk);
      end
      while (!crc_done) @(negedge clk);
      if (crc_value != want)
        $fatal(1, "vector %0d: signature unit %h, zlib %h", vectors, crc_value, want);
      vectors++;
    end
    $fclose(file);
    if (vectors < 100) $fatal(1, "only %0d CRC vectors read", vectors);
    $display("CRC: %0d zlib vectors match the testbench and the signature unit", vectors);
  endtask

  initial begin
    tile_ready_valid = 1'b0;
    abort = 1'b0;
    abort_seen = 1'b0;
    tile_ready = '0;
    pass = '0;
    buffer_busy = '0;
    stall = 0;
    clear_percent = 0;
    cleared_reads = 0;
    crc_start = 1'b0;
    crc_valid = 1'b0;
    crc_data = '0;
    crc_bytes = 5'd16;
    crc_last = 1'b0;
    rd_data_valid = 1'b0;
    rd_data = '0;
    read_beat = 0;
    reload_done_count = 0;
    reload_valid = 1'b0;
    reload = '0;
    foreach (mem[i]) begin
      mem[i] = 8'h00;
      expect_mem[i] = 8'h00;
    end
    foreach (format[t]) format[t] = FMT_RGBA8;
    repeat (3) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    repeat (2) @(posedge clk);

    check_crc_vectors();

    // rate: whole tiles of one resolved RGBA8 target, no stalls and no clears
    stream_beats  = 0;
    stream_cycles = 0;
    steady_beats  = 0;
    steady_cycles = 0;
    tiles_taken   = 0;
    run_write("rate", 2 * Tile, 2 * Tile, Targets'(1), '0);
    $display(
        "rate: %0d pixel beats in %0d cycles from first to last beat of each tile (%0.3f a clock)",
        stream_beats, stream_cycles, real'(stream_beats) / real'(stream_cycles));
    $display("rate: after the first quad row of each tile %0d beats in %0d cycles (%0.3f a clock)",
             steady_beats, steady_cycles, real'(steady_beats) / real'(steady_cycles));
    $display("rate: %0d cycles a tile from the first hand-over to the last release",
             (last_free_at - first_tile_at) / tiles_taken);
    if (steady_beats < steady_cycles) $error("write-out moved less than one beat a clock");
    if ((last_free_at - first_tile_at) / tiles_taken > 512) $error("a tile took over 512 cycles");

    // the same target with signatures compared, every tile changed and then none
    pass.write_all = 1'b0;
    randomize_model();
    tiles_taken = 0;
    render(1'b0);
    expect_targets();
    compare("rate, every tile changed");
    $display("rate: %0d cycles a tile with a CRC pass before the write",
             (last_free_at - first_tile_at) / tiles_taken);
    tiles_taken = 0;
    render(1'b0);
    compare("rate, no tile changed");
    $display("rate: %0d cycles a tile skipped on its signature",
             (last_free_at - first_tile_at) / tiles_taken);

    // RGBA16F, resolved and per sample, clipped, with clears and stalls
    format[0] = FMT_RGBA16F;
    if (Targets > 1) format[1] = FMT_RGBA16F;
    clear_percent = 20;
    stall = 20;
    run_write("rgba16f", 2 * Tile + 5, Tile + 3, '1, Targets'(2));
    run_write("rgba16f edge", Tile - 3, 2 * Tile - 1, '1, Targets'(1));
    run_write("rgba16f column", 1, Tile + 2, Targets'(1), '0);

    // the other formats beside RGBA16F, with clears
    format[0] = FMT_RGB565;
    if (Targets > 1) format[1] = FMT_RGB10A2;
    run_write("mixed", 2 * Tile + 3, Tile + 7, '1, Targets'(2));
    run_write("mixed per sample", Tile + 1, Tile - 5, '1, Targets'(1));

    // spill at full precision, RGBA16F beside the others
    format[0] = FMT_RGBA16F;
    clear_percent = 10;
    run_spill(2 * Tile + 1, Tile - 2, '0);

    // reload and load with RGBA16F
    format[0] = FMT_RGBA16F;
    if (Targets > 1) format[1] = FMT_RGBA16F;
    if (Targets > 2) format[2] = FMT_RGB565;
    run_reload(2 * Tile + 1, Tile + 3, Targets'(2));
    run_load(2 * Tile - 3, Tile + 5, Targets'(2));
    run_load(Tile + 1, 3, '1);

    // signature compare and skip
    foreach (format[t]) format[t] = FMT_RGBA8;
    if (Targets > 1) format[1] = FMT_RGBA16F;
    clear_percent = 10;
    stall = 10;
    run_signatures(2 * Tile + 3, Tile + 5, Targets'(2));

    // A per-sample pass ending in an odd column and row, then a resolved one. The first must
    // leave no row store entry marked written for the second to read ahead of its fill.
    foreach (format[t]) format[t] = FMT_RGBA8;
    clear_percent = 0;
    stall = 0;
    run_write("odd edge", 2 * Tile + 3, 1, '1, '1);
    run_write("after odd edge", Tile, Tile, Targets'(1), '0);
    format[0] = FMT_RGBA16F;
    run_write("odd edge rgba16f", Tile + 1, 3, Targets'(1), '1);
    format[0] = FMT_RGBA8;
    run_write("after odd edge rgba16f", Tile, Tile, Targets'(1), '0);
    stall = 10;

    // a tile whose quads are all cleared reads nothing
    format[0] = FMT_RGBA8;
    clear_percent = 100;
    run_write("all clear", Tile + 4, Tile, '1, '0);

    // aborts during signature reads, compare passes and writes
    foreach (format[t]) format[t] = FMT_RGBA8;
    if (Targets > 1) format[1] = FMT_RGBA16F;
    clear_percent = 10;
    stall = 20;
    run_abort(2 * Tile + 3, Tile + 5, Targets'(2), 3, 1'b0);
    run_abort(2 * Tile + 3, Tile + 5, Targets'(2), 0, 1'b1);
    run_abort(3 * Tile, 2 * Tile, '0, 40, 1'b1);
    run_abort(3 * Tile, 2 * Tile, '0, 700, 1'b0);
    stall = 0;
    run_abort(3 * Tile, 2 * Tile, '1, 300, 1'b1);

    foreach (format[t]) format[t] = FMT_RGBA8;
    $display("PASS %s", Targets == 2 ? "wout_small" : "wout_large");
    $finish;
  end

  initial begin
    #40000000;
    $fatal(1, "time-out, write-out state %0d", u_wout.state_q);
  end

endmodule
