class fsn_ref_stream;

  int unsigned targets_in_build = TB_CFG.render_targets;
  int unsigned pool_chunks = 64;
  longint unsigned pool_base;

  ref_err_t expected_errors[$];
  ref_pass passes[$];
  int epochs;
  string notes[$];

  // The error table no longer refuses RGBA16F targets, blending or the
  // advanced equations with one target. A test may set these to model a build
  // that refuses them.
  static bit refuse_rgba16f = 0;
  static bit refuse_blend = 0;
  static bit refuse_advanced = 0;

  // command front end
  protected fsn_state_t current;
  protected bit in_pass;
  protected bit discard;
  // A PASS_END, even a malformed one, ends a discarded stretch where its packet
  // ends, as framed by last. A header swallowed into it starts nothing.
  protected bit end_in_discard;
  // set once a malformed PASS_END's packet has ended during an abort, so the
  // words after it are checked although abort_o is still asserted
  protected bit checked_in_abort;
  protected int pending_aborts;
  protected bit at_header = 1;
  protected int unsigned packet_number;
  protected int unsigned packet_index;
  protected logic [7:0] opcode;
  protected int length;
  protected int word_index;
  protected bit packet_error;
  protected bit packet_skip;
  protected logic [63:0] words[$];
  protected fsn_pass_t begin_desc;
  protected ref_pass open_pass;
  protected logic [15:0] discarded_seqs[$];

  // vertices accepted by the block, in order
  protected ref_vertex_t vertices[$];
  // draw sequence number of the newest accepted vertex with each handle
  protected logic [15:0] handle_seq[logic [31:0]];

  function new();
    current = '0;
  endfunction

  // command words

  static function automatic int packet_length(logic [7:0] code);
    case (code)
      8'h01:   return 20;
      8'h02:   return 1;
      8'h10:   return 3;
      8'h11:   return 2;
      8'h12:   return 1;
      8'h13:   return 1;
      8'h14:   return 3;
      8'h15:   return 2;
      8'h16:   return 3;
      8'h17:   return 1;
      8'h20:   return 2;
      default: return 0;
    endcase
  endfunction

  protected function void log_error(fsn_err_code_e code, int index);
    ref_err_t e;
    e.code = code;
    e.source = CMD_SOURCE;
    e.abort = in_pass;
    e.info = {8'(index > 255 ? 255 : index), packet_index};
    e.info_mask = '1;
    e.optional = 0;
    expected_errors.push_back(e);
  endfunction

  // a word accepted by the block; in_abort when abort_o was high at the transfer
  function void push_word(logic [63:0] data, bit last, bit in_abort);
    fsn_err_code_e code;
    if (at_header) begin
      opcode = data[7:0];
      length = packet_length(opcode);
      word_index = 0;
      words.delete();
      packet_error = 0;
      packet_index = packet_number;
      packet_number++;
      if (opcode == 8'h01) discard = 0;
      if (!in_abort) checked_in_abort = 0;
      packet_skip = discard || (in_abort && !checked_in_abort && opcode != 8'h01);
      end_in_discard = packet_skip && (opcode == 8'h02);
    end else begin
      word_index++;
    end
    words.push_back(data);
    if (!packet_skip && !packet_error) begin
      code = word_error(word_index, data, last);
      if (code != ERR_NONE) begin
        if (code == ERR_PHASE && opcode == 8'h01 && in_pass) begin
          log_error(code, word_index);
          abort_open_pass();
          pending_aborts++;
          void'(field_error(0, data));
        end else begin
          // an error between passes aborts nothing, so abort_o stays low
          log_error(code, word_index);
          packet_error = 1;
          discard = 1;
          if (opcode == 8'h02) end_in_discard = 1;
          if (in_pass) begin
            pending_aborts++;
            abort_open_pass();
          end
        end
      end
    end
    if (last) begin
      if (end_in_discard) discard = 0;
      if (opcode == 8'h02 && packet_error) checked_in_abort = 1;
      if (!packet_skip && !packet_error) apply_packet();
      else if (opcode == 8'h20 && words.size() >= 1) discarded_seqs.push_back(words[0][47:32]);
      at_header = 1;
    end else begin
      at_header = 0;
    end
  endfunction

  protected function void abort_open_pass();
    if (open_pass != null) begin
      open_pass.aborted = 1;
      open_pass.aborted_by_stream = 1;
    end
    in_pass = 0;
  endfunction

  // abort_o rose; an abort that the stream did not cause came from another unit
  function void abort_event();
    if (pending_aborts > 0) begin
      pending_aborts--;
      return;
    end
    if (passes.size() > 0) begin
      passes[$].aborted = 1;
      if (passes[$].abort_vertex < 0) passes[$].abort_vertex = vertices.size();
    end
    if (in_pass) begin
      in_pass = 0;
      discard = 1;
      if (!at_header) packet_skip = 1;
    end
  endfunction

  protected function fsn_err_code_e word_error(int index, logic [63:0] d, bit last);
    fsn_err_code_e code;
    if (index == 0) begin
      if (length == 0) return ERR_OPCODE;
      if (int'(d[15:8]) != length || (last && length > 1)) return ERR_LENGTH;
      if ((opcode == 8'h20 || opcode == 8'h02) && !in_pass) return ERR_PHASE;
      if (opcode == 8'h01 && in_pass) return ERR_PHASE;
    end else begin
      if (length == 0) return ERR_NONE;
      if (index < length - 1 && last) return ERR_LENGTH;
    end
    if (index == length - 1 && !last) return ERR_LENGTH;
    if (index >= length) return ERR_NONE;
    code = field_error(index, d);
    return code;
  endfunction

  protected function bit range_ok_f32(logic [31:0] value);
    return value <= 32'h3F80_0000;
  endfunction

  protected function fsn_err_code_e field_error(int index, logic [63:0] d);
    case (opcode)
      8'h01:   return pass_begin_error(index, d);
      8'h02:   return (d[63:16] != 0) ? ERR_RESERVED : ERR_NONE;
      8'h10: begin
        if (index == 0) return (d[63:16] != 0) ? ERR_RESERVED : ERR_NONE;
        if (index == 1) begin
          if (d[15:14] != 0 || d[31:30] != 0 || d[47:46] != 0 || d[63:62] != 0) return ERR_RESERVED;
          if (d[13:0] > 8191 || d[29:16] > 8191) return ERR_RANGE;
          if (d[45:32] < 1 || d[45:32] > 8192 || d[61:48] < 1 || d[61:48] > 8192) return ERR_RANGE;
          return ERR_NONE;
        end
        if (!range_ok_f32(d[31:0]) || !range_ok_f32(d[63:32])) return ERR_RANGE;
        return ERR_NONE;
      end
      8'h11: begin
        if (index == 0) return (d[63:17] != 0) ? ERR_RESERVED : ERR_NONE;
        if (d[15:14] != 0 || d[31:30] != 0 || d[47:46] != 0 || d[63:62] != 0) return ERR_RESERVED;
        if (d[13:0] > d[45:32] || d[29:16] > d[61:48]) return ERR_RANGE;
        if (d[45:32] > 8192 || d[61:48] > 8192) return ERR_RANGE;
        return ERR_NONE;
      end
      8'h12:   return (d[63:20] != 0) ? ERR_RESERVED : ERR_NONE;
      8'h13:   return (d[63:23] != 0) ? ERR_RESERVED : ERR_NONE;
      8'h14: begin
        if (index == 0) return (d[63:17] != 0) ? ERR_RESERVED : ERR_NONE;
        if (d[3] || d[7] || d[11] || d[15] || d[63:40] != 0) return ERR_RESERVED;
        return ERR_NONE;
      end
      8'h15: begin
        if (index == 0) begin
          if (d[63:18] != 0) return ERR_RESERVED;
          if (d[17:16] >= targets_in_build) return ERR_RANGE;
          return ERR_NONE;
        end
        if (d[7:1] != 0 || d[15:13] != 0 || d[23:21] != 0 || d[63:44] != 0) return ERR_RESERVED;
        if (d[12:8] > 19 || d[20:16] > 19) return ERR_RANGE;
        if (d[27:24] > 14 || d[31:28] > 14 || d[35:32] > 14 || d[39:36] > 14) return ERR_RANGE;
        if ((d[12:8] >= 5 || d[20:16] >= 5) && d[12:8] != d[20:16]) return ERR_COMBINATION;
        return ERR_NONE;
      end
      8'h16: begin
        if (index == 0) return (d[63:16] != 0) ? ERR_RESERVED : ERR_NONE;
        if (!f32_is_finite(d[31:0]) || !f32_is_finite(d[63:32])) return ERR_RANGE;
        return ERR_NONE;
      end
      8'h17:   return (d[63:17] != 0) ? ERR_RESERVED : ERR_NONE;
      8'h20: begin
        if (index == 0) begin
          if (d[31:21] != 0) return ERR_RESERVED;
          if (d[17:16] == 3) return ERR_RANGE;
          if (advanced_blend_conflict() || (refuse_blend && blend_enabled()) ||
              (refuse_advanced && advanced_enabled()))
            return ERR_COMBINATION;
          return ERR_NONE;
        end
        if (d[63:32] != 0) return ERR_RESERVED;
        if (d[31:0] == 0) return ERR_RANGE;
        return ERR_NONE;
      end
      default: return ERR_NONE;
    endcase
  endfunction

  protected function bit advanced_blend_conflict();
    int enabled = 0;
    bit advanced = 0;
    if (open_pass == null) return 0;
    for (int t = 0; t < MAX_RTS; t++) begin
      if (!open_pass.desc.target_enable[t]) continue;
      enabled++;
      if (current.render.blend.target[t].enable && current.render.blend.target[t].eq_rgb >= 5)
        advanced = 1;
    end
    return enabled > 1 && advanced;
  endfunction

  // Blending is refused at a draw for as long as the error table lists it as not built.
  protected function bit blend_enabled();
    if (open_pass == null) return 0;
    for (int t = 0; t < MAX_RTS; t++)
    if (open_pass.desc.target_enable[t] && current.render.blend.target[t].enable) return 1;
    return 0;
  endfunction

  protected function bit advanced_enabled();
    if (open_pass == null) return 0;
    for (int t = 0; t < MAX_RTS; t++)
    if (open_pass.desc.target_enable[t] && current.render.blend.target[t].enable &&
        current.render.blend.target[t].eq_rgb >= 5)
      return 1;
    return 0;
  endfunction

  protected function fsn_err_code_e pass_begin_error(int index, logic [63:0] d);
    int t;
    int bpp;
    longint row;
    if (index == 0) begin
      begin_desc = '0;
      if (d[63:22] != 0) return ERR_RESERVED;
      if (d[19:16] == 0) return ERR_RANGE;
      if ((d[19:16] >> targets_in_build) != 0) return ERR_COMBINATION;
      begin_desc.target_enable = d[19:16];
      begin_desc.depth_format = fsn_depth_format_e'(d[20]);
      begin_desc.write_all = d[21];
      return ERR_NONE;
    end
    if (index == 1) begin
      if (d[15:14] != 0 || d[31:30] != 0) return ERR_RESERVED;
      if (d[13:0] < 1 || d[13:0] > 8192 || d[29:16] < 1 || d[29:16] > 8192) return ERR_RANGE;
      if (begin_desc.depth_format == DEPTH_D24S8 && d[63:32] > 32'h00FF_FFFF) return ERR_RANGE;
      if (begin_desc.depth_format == DEPTH_D32F && d[63:32] > 32'h3F80_0000) return ERR_RANGE;
      begin_desc.width = d[13:0];
      begin_desc.height = d[29:16];
      begin_desc.depth_clear = d[63:32];
      return ERR_NONE;
    end
    if (index == 2) begin
      if (d[63:48] != 0) return ERR_RESERVED;
      if (d[3:0] != 0) return ERR_RANGE;
      begin_desc.depth_spill_base = d[39:0];
      begin_desc.stencil_clear = d[47:40];
      return ERR_NONE;
    end
    if (index == 3) begin
      if (d[63:40] != 0) return ERR_RESERVED;
      if (d[3:0] != 0) return ERR_RANGE;
      begin_desc.header_base = d[39:0];
      return ERR_NONE;
    end
    t = (index - 4) / 4;
    case ((index - 4) % 4)
      0: begin
        begin_desc.target[t].base = d[39:0];
        begin_desc.target[t].pitch = d[59:40];
        begin_desc.target[t].format = fsn_color_format_e'(d[61:60]);
        begin_desc.target[t].per_sample = d[62];
        begin_desc.target[t].load = d[63];
        if (!begin_desc.target_enable[t]) return ERR_NONE;
        bpp = bytes_per_pixel(fsn_color_format_e'(d[61:60]));
        row = longint'(begin_desc.width) * bpp * (d[62] ? 4 : 1);
        if (d[3:0] != 0 || d[43:40] != 0 || longint'(d[59:40]) < row) return ERR_RANGE;
        // refused for as long as the error table lists the format as not built
        if (refuse_rgba16f && fsn_color_format_e'(d[61:60]) == FMT_RGBA16F) return ERR_COMBINATION;
      end
      1: begin
        begin_desc.target[t].clear_value = d;
        if (!begin_desc.target_enable[t] || begin_desc.target[t].load) return ERR_NONE;
        bpp = bytes_per_pixel(begin_desc.target[t].format);
        if (bpp < 8 && (d >> (8 * bpp)) != 0) return ERR_COMBINATION;
        if (begin_desc.target[t].format == FMT_RGBA16F)
          for (int c = 0; c < 4; c++) if (d[16*c+10+:5] == 5'h1F) return ERR_RANGE;
      end
      2: begin
        if (d[63:40] != 0) return ERR_RESERVED;
        begin_desc.target[t].signature_base = d[39:0];
        if (begin_desc.target_enable[t] && d[3:0] != 0) return ERR_RANGE;
      end
      default: begin
        if (d[63:40] != 0) return ERR_RESERVED;
        begin_desc.target[t].spill_base = d[39:0];
        if (begin_desc.target_enable[t] && d[3:0] != 0) return ERR_RANGE;
      end
    endcase
    return ERR_NONE;
  endfunction

  protected function void apply_packet();
    logic [63:0] w0 = words[0];
    case (opcode)
      8'h01: begin
        if (pool_chunks < 3) begin
          ref_err_t e;
          e.code = ERR_POOL_TOO_SMALL;
          e.source = ANY_SOURCE;
          e.abort = 0;
          e.info = '0;
          e.info_mask = '0;
          e.optional = 0;
          expected_errors.push_back(e);
          discard = 1;
          return;
        end
        if (surface_conflict(begin_desc, pool_base, pool_chunks) != "") begin
          log_error(ERR_OVERLAP, 19);
          discard = 1;
          return;
        end
        open_pass = new();
        open_pass.desc = begin_desc;
        open_pass.index = passes.size();
        passes.push_back(open_pass);
        epochs++;
        in_pass = 1;
        pending_aborts = 0;
      end
      8'h02: begin
        open_pass.ended = 1;
        in_pass = 0;
      end
      8'h10: begin
        current.viewport_x = words[1][13:0];
        current.viewport_y = words[1][29:16];
        current.viewport_width = words[1][45:32];
        current.viewport_height = words[1][61:48];
        current.depth_near = words[2][31:0];
        current.depth_far = words[2][63:32];
        current.render.viewport_rect.x0 = words[1][13:0];
        current.render.viewport_rect.y0 = words[1][29:16];
        current.render.viewport_rect.x1 = words[1][13:0] + words[1][45:32];
        current.render.viewport_rect.y1 = words[1][29:16] + words[1][61:48];
      end
      8'h11: begin
        current.render.scissor_enable = w0[16];
        current.render.scissor.x0 = words[1][13:0];
        current.render.scissor.y0 = words[1][29:16];
        current.render.scissor.x1 = words[1][45:32];
        current.render.scissor.y1 = words[1][61:48];
      end
      8'h12: begin
        current.cull = fsn_cull_e'(w0[17:16]);
        current.front_ccw = w0[18];
        current.provoking_last = w0[19];
      end
      8'h13: begin
        current.render.depth.enable = w0[16];
        current.render.depth.write = w0[17];
        current.render.depth.func = fsn_cmp_e'(w0[20:18]);
        current.render.depth.early_enable = w0[21];
        current.render.depth.hiz_enable = w0[22];
      end
      8'h14: begin
        current.render.stencil.enable = w0[16];
        current.render.stencil.front  = stencil_face(words[1]);
        current.render.stencil.back   = stencil_face(words[2]);
      end
      8'h15: begin
        fsn_blend_target_t b;
        b.enable = words[1][0];
        b.eq_rgb = fsn_blend_eq_e'(words[1][12:8]);
        b.eq_alpha = fsn_blend_eq_e'(words[1][20:16]);
        b.src_rgb = fsn_blend_factor_e'(words[1][27:24]);
        b.dst_rgb = fsn_blend_factor_e'(words[1][31:28]);
        b.src_alpha = fsn_blend_factor_e'(words[1][35:32]);
        b.dst_alpha = fsn_blend_factor_e'(words[1][39:36]);
        b.write_mask = words[1][43:40];
        current.render.blend.target[w0[17:16]] = b;
      end
      8'h16: begin
        current.render.blend.constant[0] = words[1][31:0];
        current.render.blend.constant[1] = words[1][63:32];
        current.render.blend.constant[2] = words[2][31:0];
        current.render.blend.constant[3] = words[2][63:32];
      end
      8'h17:   current.render.blend.dither = w0[16];
      8'h20: begin
        ref_draw draw = new();
        draw.state = current;
        draw.topology = fsn_topology_e'(w0[17:16]);
        draw.restart = w0[18];
        draw.shader_depth = w0[19];
        draw.may_discard = w0[20];
        draw.state.render.flags.shader_depth = w0[19];
        draw.state.render.flags.may_discard = w0[20];
        draw.seq = w0[47:32];
        draw.draw_id = w0[63:48];
        draw.count = words[1][31:0];
        draw.pass_index = open_pass.index;
        draw.number = open_pass.draws.size();
        open_pass.draws.push_back(draw);
      end
      default: ;
    endcase
  endfunction

  // surface check

  static function longint unsigned target_row(fsn_target_desc_t td, longint unsigned width);
    return width * bytes_per_pixel(td.format) * (td.per_sample ? 4 : 1);
  endfunction

  // Byte ranges [low, high) of every surface of a pass. A target ends with the
  // word that holds the last byte of its last row. Arrays indexed by tile
  // are sized for 16-pixel tiles and spill surfaces for 32-pixel tiles in both
  // builds, so that a descriptor is accepted or rejected alike.
  static function void surface_ranges(fsn_pass_t d, longint unsigned pool_base,
                                      int unsigned pool_chunks, ref longint unsigned low[$],
                                      ref longint unsigned high[$], ref string name[$]);
    longint unsigned width = d.width, height = d.height;
    longint unsigned tiles16 = ((width + 15) / 16) * ((height + 15) / 16);
    longint unsigned tiles32 = ((width + 31) / 32) * ((height + 31) / 32);
    low.delete();
    high.delete();
    name.delete();
    for (int t = 0; t < MAX_RTS; t++) begin
      fsn_target_desc_t td = d.target[t];
      if (!d.target_enable[t]) continue;
      low.push_back(td.base);
      high.push_back(td.base + longint'(td.pitch) * (height - 1) + (target_row(td, width
                     ) + 15) / 16 * 16);
      name.push_back($sformatf("target %0d", t));
      low.push_back(td.signature_base);
      high.push_back(td.signature_base + 4 * tiles16);
      name.push_back($sformatf("signature array %0d", t));
      low.push_back(td.spill_base);
      high.push_back(td.spill_base + 4096 * longint'(bytes_per_pixel(td.format)) * tiles32);
      name.push_back($sformatf("color spill surface %0d", t));
    end
    low.push_back(d.depth_spill_base);
    high.push_back(d.depth_spill_base + 16384 * tiles32);
    name.push_back("depth spill surface");
    low.push_back(d.header_base);
    high.push_back(d.header_base + 16 * tiles16);
    name.push_back("tile header array");
    low.push_back(pool_base);
    high.push_back(pool_base + 4096 * longint'(pool_chunks));
    name.push_back("pool");
  endfunction

  // the first wrapping surface or overlapping pair, or "" when the pass may start
  static function string surface_conflict(fsn_pass_t d, longint unsigned pool_base,
                                          int unsigned pool_chunks);
    longint unsigned low[$], high[$];
    string name[$];
    surface_ranges(d, pool_base & ~longint'(40'hFFF), pool_chunks, low, high, name);
    foreach (low[i]) if (high[i] > 64'h100_0000_0000) return {name[i], " wraps"};
    foreach (low[i])
    for (int j = i + 1; j < low.size(); j++)
    if (low[i] < high[j] && low[j] < high[i]) return {name[i], " overlaps ", name[j]};
    return "";
  endfunction

  static function automatic fsn_stencil_face_t stencil_face(logic [63:0] d);
    fsn_stencil_face_t f;
    f.func = fsn_cmp_e'(d[2:0]);
    f.fail_op = fsn_stencil_op_e'(d[6:4]);
    f.depth_fail_op = fsn_stencil_op_e'(d[10:8]);
    f.pass_op = fsn_stencil_op_e'(d[14:12]);
    f.ref_value = d[23:16];
    f.read_mask = d[31:24];
    f.write_mask = d[39:32];
    return f;
  endfunction

  // Flags of the newest accepted draw with this id, as the shader sees them. A
  // corrupted draw id can repeat the id of another draw, so a draw that also
  // carries the sequence number of the newest vertex with this handle is taken
  // first. Handles can repeat across draws, so the id alone decides otherwise.
  function bit draw_declares(int draw_id, logic [31:0] handle, output bit may_discard,
                             output bit shader_depth);
    may_discard  = 0;
    shader_depth = 0;
    for (int by_seq = handle_seq.exists(handle); by_seq >= 0; by_seq--) begin
      for (int p = passes.size() - 1; p >= 0; p--) begin
        for (int d = passes[p].draws.size() - 1; d >= 0; d--) begin
          ref_draw draw = passes[p].draws[d];
          if (draw.draw_id != draw_id) continue;
          if (by_seq && draw.seq != handle_seq[handle]) continue;
          may_discard  = draw.may_discard;
          shader_depth = draw.shader_depth;
          return 1;
        end
      end
    end
    return 0;
  endfunction

  // vertices

  function void push_vertex(ref_vertex_t v, bit in_abort);
    if (in_abort) return;
    vertices.push_back(v);
    handle_seq[v.handle] = v.seq;
  endfunction

endclass
