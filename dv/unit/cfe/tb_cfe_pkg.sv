package tb_cfe_pkg;
  import fsn_pkg::*;

  // opcodes and lengths of the command stream
  localparam byte unsigned OpBegin = 8'h01;
  localparam byte unsigned OpEnd = 8'h02;
  localparam byte unsigned OpViewport = 8'h10;
  localparam byte unsigned OpScissor = 8'h11;
  localparam byte unsigned OpRaster = 8'h12;
  localparam byte unsigned OpDepth = 8'h13;
  localparam byte unsigned OpStencil = 8'h14;
  localparam byte unsigned OpBlendTarget = 8'h15;
  localparam byte unsigned OpBlendConstant = 8'h16;
  localparam byte unsigned OpDither = 8'h17;
  localparam byte unsigned OpDraw = 8'h20;

  localparam int SourceCommand = 8;
  localparam int SourceSequence = 9;

  typedef struct {
    bit [63:0] data;
    bit last;
  } word_t;

  typedef word_t packet_t[$];

  typedef struct {
    bit pass_end;
    bit discard;
    bit in_pass;
    bit [15:0] seq;
    bit [15:0] draw_id;
    bit [1:0] topology;
    bit restart;
    bit [31:0] count;
    bit new_slot;
    fsn_state_t state;
  } exp_draw_t;

  typedef struct {
    byte unsigned code;
    bit [39:0] info;
    bit abort;
  } exp_err_t;

  function automatic int packet_words(byte unsigned op);
    case (op)
      OpBegin: return 20;
      OpEnd: return 1;
      OpViewport: return 3;
      OpScissor: return 2;
      OpRaster: return 1;
      OpDepth: return 1;
      OpStencil: return 3;
      OpBlendTarget: return 2;
      OpBlendConstant: return 3;
      OpDither: return 1;
      OpDraw: return 2;
      default: return 0;
    endcase
  endfunction

  function automatic bit [63:0] bits(int high, int low);
    bit [63:0] mask = '0;
    for (int b = low; b <= high; b++) mask[b] = 1'b1;
    return mask;
  endfunction

  // reserved bits as the packet tables give them
  function automatic bit [63:0] reserved_bits(byte unsigned op, int index);
    bit [63:0] rect = bits(15, 14) | bits(31, 30) | bits(47, 46) | bits(63, 62);
    case (op)
      OpBegin: begin
        if (index == 0) return bits(63, 22);
        if (index == 1) return bits(15, 14) | bits(31, 30);
        if (index == 2) return bits(63, 48);
        if (index == 3) return bits(63, 40);
        if ((index - 4) % 4 >= 2) return bits(63, 40);
        return '0;
      end
      OpEnd: return bits(63, 16);
      OpViewport: return index == 0 ? bits(63, 16) : (index == 1 ? rect : '0);
      OpScissor: return index == 0 ? bits(63, 17) : rect;
      OpRaster: return bits(63, 20);
      OpDepth: return bits(63, 23);
      OpStencil:
      return index == 0 ? bits(
          63, 17
      ) : (bits(
          3, 3
      ) | bits(
          7, 7
      ) | bits(
          11, 11
      ) | bits(
          15, 15
      ) | bits(
          63, 40
      ));
      OpBlendTarget:
      return index == 0 ? bits(63, 18) : (bits(7, 1) | bits(15, 13) | bits(23, 21) | bits(63, 44));
      OpBlendConstant: return index == 0 ? bits(63, 16) : '0;
      OpDither: return bits(63, 17);
      OpDraw: return index == 0 ? bits(31, 21) : bits(63, 32);
      default: return '0;
    endcase
  endfunction

  function automatic word_t word(bit [63:0] data, bit last = 1'b0);
    word_t w;
    w.data = data;
    w.last = last;
    return w;
  endfunction

  function automatic bit [63:0] header(byte unsigned op, int fields = 0);
    return (64'(fields) << 16) | (64'(packet_words(op)) << 8) | 64'(op);
  endfunction

  function automatic void finish(ref packet_t packet);
    foreach (packet[i]) packet[i].last = (i == packet.size() - 1);
  endfunction

  // pass descriptor as the driver writes it
  typedef struct {
    bit [3:0] enable;
    bit depth_format;
    bit write_all;
    bit [13:0] width;
    bit [13:0] height;
    bit [31:0] depth_clear;
    bit [39:0] depth_spill;
    bit [7:0] stencil_clear;
    bit [39:0] header_base;
    bit [3:0][39:0] base;
    bit [3:0][19:0] pitch;
    bit [3:0][1:0] format;
    bit [3:0] per_sample;
    bit [3:0] load;
    bit [3:0][63:0] clear;
    bit [3:0][39:0] signature;
    bit [3:0][39:0] spill;
  } pass_desc_t;

  function automatic int bytes_log2(bit [1:0] format);
    case (format)
      2'd1: return 1;
      2'd3: return 3;
      default: return 2;
    endcase
  endfunction

  function automatic bit [15:0] random_half_finite();
    bit [15:0] h = 16'($urandom);
    if (h[14:10] == 5'h1F) h[14] = 1'b0;
    return h;
  endfunction

  // share of random passes and blend states that ask for what is not built yet
  int unsigned unbuilt_percent = 10;

  function automatic bit unbuilt();
    return $urandom_range(0, 99) < unbuilt_percent;
  endfunction

  // Share of random passes whose surfaces are put anywhere, so that some overlap or wrap.
  // The others put each surface at a random offset in a 64 GB slot of its own above the
  // first, where no two meet and none meets a pool in the first slot.
  int unsigned scatter_percent = 0;

  function automatic bit [39:0] random_base(int slot, bit scatter);
    if (scatter) return {36'($urandom), 4'h0};
    return 40'(longint'(slot) << 36) | 40'({$urandom_range(0, 32'h3FFF_FFFF), 4'h0});
  endfunction

  function automatic pass_desc_t random_pass(int targets);
    pass_desc_t p;
    bit scatter = $urandom_range(0, 99) < scatter_percent;
    p.enable = 4'($urandom_range(1, (1 << targets) - 1));
    p.depth_format = 1'($urandom);
    p.write_all = 1'($urandom);
    p.width = 14'($urandom_range(1, 8192));
    p.height = 14'($urandom_range(1, 8192));
    if ($urandom_range(0, 4) == 0) p.width = 14'($urandom_range(0, 1) ? 1 : 8192);
    p.depth_clear = p.depth_format ? 32'($urandom_range(0, 32'h3F80_0000)) :
        32'($urandom_range(0, 24'hFF_FFFF));
    p.depth_spill = random_base(13, scatter);
    p.stencil_clear = 8'($urandom);
    p.header_base = random_base(14, scatter);
    for (int t = 0; t < 4; t++) begin
      int minimum;
      p.format[t] = unbuilt() ? 2'($urandom) : 2'd0;
      p.per_sample[t] = 1'($urandom);
      p.load[t] = 1'($urandom);
      p.base[t] = random_base(1 + 3 * t, scatter);
      minimum = int'(p.width) << (bytes_log2(p.format[t]) + (p.per_sample[t] ? 2 : 0));
      p.pitch[t] = 20'(((minimum + 15) / 16 + $urandom_range(0, 4)) * 16);
      case (p.format[t])
        2'd1: p.clear[t] = 64'($urandom_range(0, 16'hFFFF));
        2'd3:
        p.clear[t] = {
          random_half_finite(), random_half_finite(), random_half_finite(), random_half_finite()
        };
        default: p.clear[t] = 64'($urandom);
      endcase
      p.signature[t] = random_base(2 + 3 * t, scatter);
      p.spill[t] = random_base(3 + 3 * t, scatter);
    end
    return p;
  endfunction

  function automatic packet_t begin_packet(pass_desc_t p);
    packet_t packet;
    packet.push_back(word(header(OpBegin, {p.write_all, p.depth_format, p.enable})));
    packet.push_back(word({p.depth_clear, 2'b0, p.height, 2'b0, p.width}));
    packet.push_back(word({16'd0, p.stencil_clear, p.depth_spill}));
    packet.push_back(word({24'd0, p.header_base}));
    for (int t = 0; t < 4; t++) begin
      packet.push_back(word({p.load[t], p.per_sample[t], p.format[t], p.pitch[t], p.base[t]}));
      packet.push_back(word(p.clear[t]));
      packet.push_back(word({24'd0, p.signature[t]}));
      packet.push_back(word({24'd0, p.spill[t]}));
    end
    finish(packet);
    return packet;
  endfunction

  function automatic packet_t single(byte unsigned op, int fields = 0);
    packet_t packet;
    packet.push_back(word(header(op, fields), 1'b1));
    return packet;
  endfunction

  function automatic packet_t viewport_packet(int x, int y, int width, int height, bit [31:0] near,
                                              bit [31:0] far);
    packet_t packet;
    packet.push_back(word(header(OpViewport)));
    packet.push_back(word({2'b0, 14'(height), 2'b0, 14'(width), 2'b0, 14'(y), 2'b0, 14'(x)}));
    packet.push_back(word({far, near}));
    finish(packet);
    return packet;
  endfunction

  function automatic packet_t scissor_packet(bit enable, int x0, int y0, int x1, int y1);
    packet_t packet;
    packet.push_back(word(header(OpScissor, 32'(enable))));
    packet.push_back(word({2'b0, 14'(y1), 2'b0, 14'(x1), 2'b0, 14'(y0), 2'b0, 14'(x0)}));
    finish(packet);
    return packet;
  endfunction

  function automatic bit [63:0] face_word(bit [2:0] func, bit [2:0] fail, bit [2:0] zfail,
                                          bit [2:0] pass, bit [7:0] reference, bit [7:0] read_mask,
                                          bit [7:0] write_mask);
    return {
      24'd0, write_mask, read_mask, reference, 1'b0, pass, 1'b0, zfail, 1'b0, fail, 1'b0, func
    };
  endfunction

  function automatic packet_t stencil_packet(bit enable, bit [63:0] front, bit [63:0] back);
    packet_t packet;
    packet.push_back(word(header(OpStencil, 32'(enable))));
    packet.push_back(word(front));
    packet.push_back(word(back));
    finish(packet);
    return packet;
  endfunction

  function automatic bit [63:0] blend_word(
      bit enable, bit [4:0] eq_rgb, bit [4:0] eq_alpha, bit [3:0] src_rgb, bit [3:0] dst_rgb,
      bit [3:0] src_alpha, bit [3:0] dst_alpha, bit [3:0] write_mask);
    return {
      20'd0,
      write_mask,
      dst_alpha,
      src_alpha,
      dst_rgb,
      src_rgb,
      3'd0,
      eq_alpha,
      3'd0,
      eq_rgb,
      7'd0,
      enable
    };
  endfunction

  function automatic packet_t blend_packet(int target, bit [63:0] blend);
    packet_t packet;
    packet.push_back(word(header(OpBlendTarget, target)));
    packet.push_back(word(blend));
    finish(packet);
    return packet;
  endfunction

  function automatic packet_t constant_packet(bit [3:0][31:0] color);
    packet_t packet;
    packet.push_back(word(header(OpBlendConstant)));
    packet.push_back(word({color[1], color[0]}));
    packet.push_back(word({color[3], color[2]}));
    finish(packet);
    return packet;
  endfunction

  function automatic packet_t draw_packet(bit [1:0] topology, bit restart, bit shader_depth,
                                          bit may_discard, bit [15:0] seq, bit [15:0] draw_id,
                                          bit [31:0] count);
    packet_t packet;
    packet.push_back(
        word(
        {draw_id, seq, 11'd0, may_discard, shader_depth, restart, topology, 16'd0} | header(OpDraw)
        ));
    packet.push_back(word({32'd0, count}));
    finish(packet);
    return packet;
  endfunction

  function automatic bit [31:0] random_unit_float();
    case ($urandom_range(
        0, 3
    ))
      0: return 32'h0000_0000;
      1: return 32'h3F80_0000;
      default: return 32'($urandom_range(0, 32'h3F80_0000));
    endcase
  endfunction

  // one legal state packet of any kind
  function automatic packet_t random_state_packet(int targets);
    case ($urandom_range(
        0, 7
    ))
      0: begin
        return viewport_packet(
            $urandom_range(
                0, 8191
            ),
            $urandom_range(
                0, 8191
            ),
            $urandom_range(
                1, 8192
            ),
            $urandom_range(
                1, 8192
            ),
            random_unit_float(),
            random_unit_float()
        );
      end
      1: begin
        int x0 = $urandom_range(0, 8192);
        int y0 = $urandom_range(0, 8192);
        return scissor_packet(
            1'($urandom), x0, y0, $urandom_range(x0, 8192), $urandom_range(y0, 8192)
        );
      end
      2: return single(OpRaster, $urandom_range(0, 15));
      3: return single(OpDepth, $urandom_range(0, 127));
      4: begin
        return stencil_packet(
            1'($urandom),
            face_word(
                3'($urandom),
                3'($urandom),
                3'($urandom),
                3'($urandom),
                8'($urandom),
                8'($urandom),
                8'($urandom)
            ),
            face_word(
                3'($urandom),
                3'($urandom),
                3'($urandom),
                3'($urandom),
                8'($urandom),
                8'($urandom),
                8'($urandom))
        );
      end
      5: begin
        bit [4:0] eq = 5'($urandom_range(0, 4));
        bit [4:0] eq_alpha = 5'($urandom_range(0, 4));
        if ($urandom_range(0, 5) == 0) begin
          eq = 5'($urandom_range(5, 19));
          eq_alpha = eq;
        end
        return blend_packet(
            $urandom_range(
                0, targets - 1
            ),
            blend_word(
                unbuilt() ? 1'($urandom) : 1'b0,
                eq,
                eq_alpha,
                4'($urandom_range(
                    0, 14
                )),
                4'($urandom_range(
                    0, 14
                )),
                4'($urandom_range(
                    0, 14
                )),
                4'($urandom_range(
                    0, 14
                )),
                4'($urandom))
        );
      end
      6: begin
        bit [3:0][31:0] color;
        for (int c = 0; c < 4; c++) begin
          color[c] = 32'($urandom);
          if (color[c][30:23] == 8'hFF) color[c][30] = 1'b0;
        end
        return constant_packet(color);
      end
      default: return single(OpDither, $urandom_range(0, 1));
    endcase
  endfunction

  // one surface of the surface check, in bytes
  typedef struct {
    string name;
    longint unsigned start;
    longint unsigned size;
  } surface_t;

  localparam longint unsigned AddressTop = 64'd1 << 40;

  function automatic longint unsigned ceil_div(longint unsigned value, longint unsigned divisor);
    return (value + divisor - 1) / divisor;
  endfunction

  // the surfaces of a PASS_BEGIN packet as the surface check table gives them
  function automatic void pass_surfaces(packet_t p, int targets, longint unsigned pool_base,
                                        longint unsigned pool_chunks, ref surface_t list[$]);
    longint unsigned width = p[1].data[13:0];
    longint unsigned height = p[1].data[29:16];
    longint unsigned tiles16 = ceil_div(width, 16) * ceil_div(height, 16);
    longint unsigned tiles32 = ceil_div(width, 32) * ceil_div(height, 32);
    list.delete();
    for (int t = 0; t < targets; t++) begin
      bit [63:0] a = p[4+4*t].data;
      longint unsigned bpp = 64'd1 << bytes_log2(a[61:60]);
      longint unsigned row = width * bpp * (a[62] ? 4 : 1);
      if (!p[0].data[16+t]) continue;
      list.push_back('{$sformatf("target %0d", t), a[39:0],
                     (height - 1) * a[59:40] + ceil_div(row, 16) * 16});
      list.push_back('{$sformatf("signature array %0d", t), p[6+4*t].data[39:0], 4 * tiles16});
      list.push_back('{$sformatf("colour spill %0d", t), p[7+4*t].data[39:0], 4096 * bpp * tiles32
                     });
    end
    list.push_back('{"depth spill", p[2].data[39:0], 16384 * tiles32});
    list.push_back('{"header array", p[3].data[39:0], 16 * tiles16});
    list.push_back('{"pool", pool_base, 4096 * pool_chunks});
  endfunction

  // any pair that shares a byte, or any surface past the top of the address space
  function automatic bit surfaces_fail(surface_t list[$]);
    foreach (list[i]) begin
      if (list[i].start + list[i].size > AddressTop) return 1;
      for (int j = i + 1; j < list.size(); j++) begin
        if (list[i].start < list[j].start + list[j].size &&
            list[j].start < list[i].start + list[i].size)
          return 1;
      end
    end
    return 0;
  endfunction

  // model of the front end, written from the command stream specification
  class cfe_model;
    int targets;
    longint unsigned pool_base;
    int pool_chunks;
    int last_epoch;
    int unsigned packet_count;
    bit in_pass;
    bit discard;
    bit dirty;
    fsn_draw_flags_t flags;
    fsn_state_t state;
    pass_desc_t pass;
    exp_draw_t draws[$];
    exp_err_t errors[$];
    int epochs[$];
    int unit_aborts;
    int errors_logged;
    int overlaps;

    function new(int targets);
      this.targets = targets;
      pool_base = 0;
      pool_chunks = 16;
      last_epoch = 0;
      packet_count = 0;
      in_pass = 0;
      discard = 0;
      dirty = 1;
      flags = '0;
      state = '0;
      pass = '{default: '0};
      unit_aborts = 0;
      errors_logged = 0;
      overlaps = 0;
    endfunction

    function void log(byte unsigned code, int index, int unsigned number);
      exp_err_t e;
      e.code  = code;
      e.info  = {8'(index > 255 ? 255 : index), 32'(number)};
      e.abort = in_pass;
      errors.push_back(e);
      errors_logged++;
      if (in_pass) unit_aborts++;
    endfunction

    function void push_end(bit dropped);
      exp_draw_t d;
      d = '{default: '0};
      d.pass_end = 1'b1;
      d.discard = dropped;
      draws.push_back(d);
    endfunction

    // an abort from another unit while a pass is open
    function void external_abort();
      if (in_pass) discard = 1;
    endfunction

    function bit advanced(bit [4:0] equation);
      return equation >= 5;
    endfunction

    // first error of one word, by the ranking of the error table
    function byte unsigned check(byte unsigned op, int index, bit [63:0] d, bit last,
                                 ref pass_desc_t desc);
      int length = packet_words(op);
      bit opcode_error = (index == 0) && (length == 0);
      bit length_error = 0;
      bit phase_error = 0;
      bit reserved_error = 0;
      bit range_error = 0;
      bit combination_error = 0;
      bit epoch_error = 0;
      bit pool_error = 0;
      if (length != 0) begin
        if (index == 0 && d[15:8] != length) length_error = 1;
        if (last && index < length - 1) length_error = 1;
        if (!last && index == length - 1) length_error = 1;
      end
      if (index == 0 && (op == OpDraw || op == OpEnd) && !in_pass) phase_error = 1;
      if (length != 0 && index < length) begin
        reserved_error = (d & reserved_bits(op, index)) != 0;
        case (op)
          OpBegin: begin
            if (index == 0) begin
              desc.enable = d[19:16];
              desc.depth_format = d[20];
              range_error = d[19:16] == 0;
              for (int t = targets; t < 4; t++) if (d[16+t]) combination_error = 1;
            end else if (index == 1) begin
              desc.width = d[13:0];
              if (d[13:0] == 0 || d[13:0] > 8192 || d[29:16] == 0 || d[29:16] > 8192)
                range_error = 1;
              if (!desc.depth_format && d[63:32] > 32'hFF_FFFF) range_error = 1;
              if (desc.depth_format && d[63:32] > 32'h3F80_0000) range_error = 1;
            end else if (index == 2 || index == 3) begin
              range_error = d[3:0] != 0;
            end else begin
              int t = (index - 4) / 4;
              int part = (index - 4) % 4;
              if (desc.enable[t]) begin
                if (part == 0) begin
                  int unsigned row;
                  desc.format[t] = d[61:60];
                  desc.load[t] = d[63];
                  row = int'(desc.width) << (bytes_log2(d[61:60]) + (d[62] ? 2 : 0));
                  if (d[3:0] != 0 || d[43:40] != 0 || int'(d[59:40]) < row) range_error = 1;
                end else if (part == 1) begin
                  if (!desc.load[t]) begin
                    case (desc.format[t])
                      2'd1: combination_error = d[63:16] != 0;
                      2'd3: begin
                        for (int c = 0; c < 4; c++) if (d[16*c+10+:5] == 5'h1F) range_error = 1;
                      end
                      default: combination_error = d[63:32] != 0;
                    endcase
                  end
                end else begin
                  range_error = d[3:0] != 0;
                end
              end
            end
            if (index == length - 1) begin
              epoch_error = last_epoch == 65535;
              pool_error  = pool_chunks < 3;
            end
          end
          OpViewport: begin
            if (index == 1) begin
              if (d[13:0] > 8191 || d[29:16] > 8191) range_error = 1;
              if (d[45:32] == 0 || d[45:32] > 8192 || d[61:48] == 0 || d[61:48] > 8192)
                range_error = 1;
            end else if (index == 2) begin
              range_error = d[31:0] > 32'h3F80_0000 || d[63:32] > 32'h3F80_0000;
            end
          end
          OpScissor: begin
            if (index == 1) begin
              if (d[13:0] > d[45:32] || d[29:16] > d[61:48] || d[45:32] > 8192 || d[61:48] > 8192)
                range_error = 1;
            end
          end
          OpBlendTarget: begin
            if (index == 0) begin
              range_error = d[17:16] >= targets;
            end else begin
              if (d[12:8] > 19 || d[20:16] > 19) range_error = 1;
              if (d[27:24] == 15 || d[31:28] == 15 || d[35:32] == 15 || d[39:36] == 15)
                range_error = 1;
              combination_error = (advanced(d[12:8]) || advanced(d[20:16])) && d[12:8] != d[20:16];
            end
          end
          OpBlendConstant: begin
            if (index > 0) range_error = d[30:23] == 8'hFF || d[62:55] == 8'hFF;
          end
          OpDraw: begin
            if (index == 0) begin
              int enabled = $countones(pass.enable);
              range_error = d[17:16] == 3;
              for (int t = 0; t < 4; t++) begin
                if (pass.enable[t] && state.render.blend.target[t].enable && enabled > 1 &&
                    advanced(
                        state.render.blend.target[t].eq_rgb
                    ))
                  combination_error = 1;
              end
            end else begin
              range_error = d[31:0] == 0;
            end
          end
          default: ;
        endcase
      end
      if (opcode_error) return ERR_OPCODE;
      if (length_error) return ERR_LENGTH;
      if (phase_error) return ERR_PHASE;
      if (reserved_error) return ERR_RESERVED;
      if (range_error) return ERR_RANGE;
      if (combination_error) return ERR_COMBINATION;
      if (epoch_error) return ERR_RANGE;
      if (pool_error) return ERR_POOL_TOO_SMALL;
      return ERR_NONE;
    endfunction

    function void apply(byte unsigned op, packet_t p);
      bit [63:0] h = p[0].data;
      case (op)
        OpViewport: begin
          state.viewport_x = p[1].data[13:0];
          state.viewport_y = p[1].data[29:16];
          state.viewport_width = p[1].data[45:32];
          state.viewport_height = p[1].data[61:48];
          state.depth_near = p[2].data[31:0];
          state.depth_far = p[2].data[63:32];
          state.render.viewport_rect.x0 = p[1].data[13:0];
          state.render.viewport_rect.y0 = p[1].data[29:16];
          state.render.viewport_rect.x1 = p[1].data[13:0] + p[1].data[45:32];
          state.render.viewport_rect.y1 = p[1].data[29:16] + p[1].data[61:48];
        end
        OpScissor: begin
          state.render.scissor_enable = h[16];
          state.render.scissor = {
            p[1].data[13:0], p[1].data[29:16], p[1].data[45:32], p[1].data[61:48]
          };
        end
        OpRaster: begin
          state.cull = fsn_cull_e'(h[17:16]);
          state.front_ccw = h[18];
          state.provoking_last = h[19];
        end
        OpDepth:  state.render.depth = {h[16], h[17], h[20:18], h[21], h[22]};
        OpStencil: begin
          state.render.stencil.enable = h[16];
          state.render.stencil.front  = face(p[1].data);
          state.render.stencil.back   = face(p[2].data);
        end
        OpBlendTarget: begin
          bit [63:0] b = p[1].data;
          state.render.blend.target[h[17:16]] = {
            b[0], b[12:8], b[20:16], b[27:24], b[31:28], b[35:32], b[39:36], b[43:40]
          };
        end
        OpBlendConstant: begin
          state.render.blend.constant = {
            p[2].data[63:32], p[2].data[31:0], p[1].data[63:32], p[1].data[31:0]
          };
        end
        OpDither: state.render.blend.dither = h[16];
        default:  ;
      endcase
      dirty = 1;
    endfunction

    function fsn_stencil_face_t face(bit [63:0] d);
      return {d[2:0], d[6:4], d[10:8], d[14:12], d[23:16], d[31:24], d[39:32]};
    endfunction

    // one packet as framed by last
    function void packet(packet_t p);
      byte unsigned op = p[0].data[7:0];
      int unsigned number = packet_count;
      pass_desc_t desc = pass;
      byte unsigned code = ERR_NONE;
      int at = 0;
      packet_count++;

      if (op == OpBegin) begin
        if (in_pass && !discard) begin
          log(ERR_PHASE, 0, number);
          discard = 1;
        end
        if (discard) begin
          push_end(1);
          in_pass = 0;
          discard = 0;
        end
      end

      if (discard) begin
        if (op == OpEnd) begin
          push_end(1);
          in_pass = 0;
          discard = 0;
        end else if (op == OpDraw) begin
          push_draw(p, 1);
        end
        return;
      end

      foreach (p[i]) begin
        code = check(op, i, p[i].data, p[i].last, desc);
        if (code != ERR_NONE) begin
          at = i;
          break;
        end
      end

      if (code != ERR_NONE) begin
        log(code, at, number);
        discard = 1;
        if (op == OpEnd) begin
          push_end(1);
          in_pass = 0;
          discard = 0;
        end else if (op == OpDraw) begin
          push_draw(p, 1);
        end
        return;
      end

      // a pass whose surfaces overlap or wrap is rejected after its final word
      if (op == OpBegin) begin
        surface_t list[$];
        pass_surfaces(p, targets, pool_base, longint'(pool_chunks), list);
        if (surfaces_fail(list)) begin
          log(ERR_OVERLAP, packet_words(OpBegin) - 1, number);
          overlaps++;
          discard = 1;
          return;
        end
      end

      case (op)
        OpBegin: begin
          for (int i = 0; i < 4; i++) begin
            desc.format[i] = p[4+4*i].data[61:60];
          end
          pass = desc;
          in_pass = 1;
          dirty = 1;
          last_epoch++;
          epochs.push_back(last_epoch);
        end
        OpEnd: begin
          push_end(0);
          in_pass = 0;
        end
        OpDraw:  push_draw(p, 0);
        default: apply(op, p);
      endcase
    endfunction

    function void push_draw(packet_t p, bit dropped);
      exp_draw_t d;
      bit [63:0] h = p[0].data;
      fsn_draw_flags_t draw_flags;
      d = '{default: '0};
      d.discard = dropped;
      d.in_pass = in_pass;
      d.seq = h[47:32];
      d.draw_id = h[63:48];
      d.topology = h[17:16];
      d.restart = h[18];
      if (!dropped) begin
        d.count = p[1].data[31:0];
        draw_flags = '{shader_depth: h[19], may_discard: h[20]};
        d.new_slot = dirty || draw_flags != flags;
        d.state = state;
        d.state.render.flags = draw_flags;
        dirty = 0;
        flags = draw_flags;
      end
      draws.push_back(d);
    endfunction
  endclass

endpackage
