module fsn_cfe_parse
  import fsn_pkg::*;
#(
    parameter fsn_cfg_t CFG = FSN_CFG_LARGE,
    parameter type cmd_t = fsn_cmd_t,
    localparam int unsigned Slots = STATE_SETS,
    localparam int unsigned SlotWidth = $clog2(Slots)
) (
    input logic clk_i,
    input logic rst_ni,
    input logic cmd_valid_i,
    input cmd_t cmd_i,
    output logic cmd_ready_o,
    input logic enable_i,
    input logic seq_idle_i,
    input logic abort_i,
    input logic [CHUNK_W-1:0] pool_chunks_i,
    input logic epoch_exhausted_i,
    output fsn_pass_t pass_o,
    output logic start_o,
    output logic in_pass_o,
    output logic discard_o,
    output logic at_end_o,
    output logic err_valid_o,
    output fsn_err_t err_o,
    output logic err_pass_o,
    output logic draw_valid_o,
    output fsn_draw_t draw_o,
    input logic draw_ready_i,
    output logic slot_need_o,
    output logic slot_issue_o,
    output fsn_state_t slot_state_o,
    input logic slot_ok_i,
    input logic [SlotWidth-1:0] slot_i
);

  typedef enum logic [7:0] {
    OP_PASS_BEGIN     = 8'h01,
    OP_PASS_END       = 8'h02,
    OP_VIEWPORT       = 8'h10,
    OP_SCISSOR        = 8'h11,
    OP_RASTER         = 8'h12,
    OP_DEPTH          = 8'h13,
    OP_STENCIL        = 8'h14,
    OP_BLEND_TARGET   = 8'h15,
    OP_BLEND_CONSTANT = 8'h16,
    OP_DITHER         = 8'h17,
    OP_DRAW           = 8'h20
  } opcode_e;

  localparam int unsigned BeginWords = 4 + 4 * MAX_RTS;
  localparam logic [13:0] MaxExtent = 14'd8192;
  localparam logic [31:0] FloatOne = 32'h3F80_0000;
  localparam logic [CHUNK_W-1:0] MinPoolChunks = CHUNK_W'(3);
  localparam logic [MAX_RTS-1:0] BuildTargets = MAX_RTS'((1 << CFG.render_targets) - 1);

  function automatic logic [7:0] packet_length(logic [7:0] op);
    case (op)
      OP_PASS_BEGIN: return 8'(BeginWords);
      OP_PASS_END: return 8'd1;
      OP_VIEWPORT: return 8'd3;
      OP_SCISSOR: return 8'd2;
      OP_RASTER: return 8'd1;
      OP_DEPTH: return 8'd1;
      OP_STENCIL: return 8'd3;
      OP_BLEND_TARGET: return 8'd2;
      OP_BLEND_CONSTANT: return 8'd3;
      OP_DITHER: return 8'd1;
      OP_DRAW: return 8'd2;
      default: return 8'd0;
    endcase
  endfunction

  // reserved bits of each word
  function automatic logic [63:0] reserved_mask(logic [7:0] op, logic [7:0] index);
    logic [63:0] plain;
    logic [63:0] rect;
    logic [63:0] face;
    plain = (index == 8'd0) ? 64'hFFFF_FFFF_FFFF_0000 : 64'h0;
    rect  = 64'hC000_C000_C000_C000;
    face  = 64'hFFFF_FF00_0000_8888;
    case (op)
      OP_PASS_BEGIN: begin
        if (index == 8'd0) return 64'hFFFF_FFFF_FFC0_0000;
        if (index == 8'd1) return 64'h0000_0000_C000_C000;
        if (index == 8'd2) return 64'hFFFF_0000_0000_0000;
        if (index == 8'd3) return 64'hFFFF_FF00_0000_0000;
        if (index[1:0] == 2'd2 || index[1:0] == 2'd3) return 64'hFFFF_FF00_0000_0000;
        return 64'h0;
      end
      OP_VIEWPORT: return (index == 8'd1) ? rect : plain;
      OP_SCISSOR: return (index == 8'd1) ? rect : 64'hFFFF_FFFF_FFFE_0000;
      OP_RASTER: return 64'hFFFF_FFFF_FFF0_0000;
      OP_DEPTH: return 64'hFFFF_FFFF_FF80_0000;
      OP_STENCIL: return (index == 8'd0) ? 64'hFFFF_FFFF_FFFE_0000 : face;
      OP_BLEND_TARGET: return (index == 8'd0) ? 64'hFFFF_FFFF_FFFC_0000 : 64'hFFFF_F000_00E0_E0FE;
      OP_DITHER: return 64'hFFFF_FFFF_FFFE_0000;
      OP_DRAW: return (index == 8'd0) ? 64'h0000_0000_FFE0_0000 : 64'hFFFF_FFFF_0000_0000;
      default: return plain;
    endcase
  endfunction

  function automatic logic advanced(logic [4:0] equation);
    return equation >= 5'(BLEND_MULTIPLY);
  endfunction

  function automatic logic float_nonfinite(logic [7:0] exponent);
    return exponent == 8'hFF;
  endfunction

  function automatic logic half_nonfinite(logic [4:0] exponent);
    return exponent == 5'h1F;
  endfunction

  function automatic logic extent_bad(logic [13:0] value);
    return (value == '0) || (value > MaxExtent);
  endfunction

  function automatic logic [1:0] pixel_bytes_log2(fsn_color_format_e format);
    case (format)
      FMT_RGB565: return 2'd1;
      FMT_RGBA16F: return 2'd3;
      default: return 2'd2;
    endcase
  endfunction

  logic valid;
  logic [63:0] data;
  logic last;
  logic fire;

  logic [7:0] index_q;
  logic [7:0] opcode_q;
  logic [20:16] flags_word_q;
  logic [63:32] ids_word_q;
  logic [63:0] stage_q;
  logic packet_error_q;
  logic in_pass_q;
  logic discard_q;
  logic end_tail_q;
  logic dropping;
  logic [31:0] packet_count_q;
  logic [31:0] packet_number_q;
  fsn_pass_t pass_q;
  fsn_state_t state_q;
  logic dirty_q;
  fsn_draw_flags_t flags_q;

  logic is_header;
  logic [7:0] opcode;
  logic [20:16] head_flags;
  logic [63:32] head_ids;
  logic [7:0] length;
  logic known;
  logic in_packet;
  logic final_word;
  logic checking;

  logic error_opcode;
  logic error_length;
  logic error_phase;
  logic error_reserved;
  logic error_range;
  logic error_combination;
  logic error_pool;
  logic error_epoch;
  logic error_now;
  fsn_err_code_e error_code;

  logic begin_in_pass;
  logic begin_after_discard;
  logic begin_wait;
  logic end_header;
  logic draw_last;
  logic draw_issue;
  logic draw_free;
  logic emit_end;
  logic emit_draw;
  logic apply;
  logic apply_state;
  logic log_error;

  logic [1:0] target;
  logic [1:0] target_word;
  logic target_enabled;
  fsn_color_format_e target_format;
  logic [19:0] row_bytes;
  logic advanced_conflict;
  fsn_draw_flags_t draw_flags;

  assign valid = cmd_valid_i && enable_i;
  assign data = cmd_i.data;
  assign last = cmd_i.last;
  assign fire = valid && cmd_ready_o;

  // word decode
  assign is_header = (index_q == 8'd0);
  assign opcode = is_header ? data[7:0] : opcode_q;
  assign head_flags = is_header ? data[20:16] : flags_word_q;
  assign head_ids = is_header ? data[63:32] : ids_word_q;
  assign length = packet_length(opcode);
  assign known = (length != 8'd0);
  assign in_packet = (index_q < length);
  assign final_word = (index_q == length - 8'd1);
  // an abort from elsewhere drops the rest of an open pass
  assign dropping = discard_q || (abort_i && in_pass_q);
  assign checking = !dropping && !packet_error_q;

  assign target = 2'((index_q - 8'd4) >> 2);
  assign target_word = 2'(index_q - 8'd4);
  assign target_enabled = pass_q.target_enable[target];
  assign target_format = fsn_color_format_e'(data[61:60]);
  assign row_bytes = 20'(pass_q.width) << (pixel_bytes_log2(
      target_format
  ) + (data[62] ? 3'd2 : 3'd0));

  // an advanced equation needs exactly one enabled target
  always_comb begin
    logic [MAX_RTS-1:0] advanced_blends;
    for (int t = 0; t < MAX_RTS; t++) begin
      advanced_blends[t] = pass_q.target_enable[t] && state_q.render.blend.target[t].enable
          && advanced(state_q.render.blend.target[t].eq_rgb);
    end
    advanced_conflict = (advanced_blends != '0) && ($countones(pass_q.target_enable) > 1);
  end

  // field checks
  always_comb begin
    error_opcode = is_header && !known;
    error_length = known && ((is_header && data[15:8] != length) ||
        (last && index_q < length - 8'd1) || (!last && final_word));
    error_phase = is_header && (opcode == OP_DRAW || opcode == OP_PASS_END) && !in_pass_q;
    error_reserved = known && in_packet && ((data & reserved_mask(opcode, index_q)) != '0);
    error_range = 1'b0;
    error_combination = 1'b0;
    error_pool = 1'b0;
    error_epoch = 1'b0;

    if (known && in_packet) begin
      case (opcode)
        OP_PASS_BEGIN: begin
          case (index_q)
            8'd0: begin
              error_range = (data[19:16] == '0);
              error_combination = (data[19:16] & ~BuildTargets) != '0;
            end
            8'd1: begin
              error_range = extent_bad(data[13:0]) || extent_bad(data[29:16]) ||
                  ((pass_q.depth_format == DEPTH_D24S8) ?
                   (data[63:56] != '0) : (data[63:32] > FloatOne));
            end
            8'd2, 8'd3: error_range = (data[3:0] != '0);
            default: begin
              if (target_enabled) begin
                case (target_word)
                  2'd0: begin
                    error_range = (data[3:0] != '0) || (data[43:40] != '0) || (data[59:40] < row_bytes);
                  end
                  2'd1: begin
                    if (!pass_q.target[target].load) begin
                      case (pass_q.target[target].format)
                        FMT_RGB565: error_combination = (data[63:16] != '0);
                        FMT_RGBA16F: begin
                          error_range = half_nonfinite(data[14:10]) || half_nonfinite(data[30:26])
                              || half_nonfinite(data[46:42]) || half_nonfinite(data[62:58]);
                        end
                        default: error_combination = (data[63:32] != '0);
                      endcase
                    end
                  end
                  default: error_range = (data[3:0] != '0);
                endcase
              end
            end
          endcase
          if (final_word) begin
            error_epoch = epoch_exhausted_i;
            error_pool  = (pool_chunks_i < MinPoolChunks);
          end
        end
        OP_VIEWPORT: begin
          if (index_q == 8'd1) begin
            error_range = (data[13:0] >= MaxExtent) || (data[29:16] >= MaxExtent) ||
                extent_bad(data[45:32]) || extent_bad(data[61:48]);
          end else if (index_q == 8'd2) begin
            error_range = (data[31:0] > FloatOne) || (data[63:32] > FloatOne);
          end
        end
        OP_SCISSOR: begin
          if (index_q == 8'd1) begin
            error_range = (data[13:0] > data[45:32]) || (data[29:16] > data[61:48]) ||
                (data[45:32] > MaxExtent) || (data[61:48] > MaxExtent);
          end
        end
        OP_BLEND_TARGET: begin
          if (index_q == 8'd0) begin
            error_range = (32'(data[17:16]) >= CFG.render_targets);
          end else begin
            error_range = (data[12:8] > 5'(BLEND_HSL_LUMINOSITY)) || (data[20:16] > 5'(BLEND_HSL_LUMINOSITY)) ||
                (data[27:24] == 4'hF) || (data[31:28] == 4'hF) || (data[35:32] == 4'hF) ||
                (data[39:36] == 4'hF);
            error_combination = (advanced(data[12:8]) || advanced(data[20:16])) &&
                (data[12:8] != data[20:16]);
          end
        end
        OP_BLEND_CONSTANT: begin
          if (index_q != 8'd0) begin
            error_range = float_nonfinite(data[30:23]) || float_nonfinite(data[62:55]);
          end
        end
        OP_DRAW: begin
          if (index_q == 8'd0) begin
            error_range = (data[17:16] == 2'd3);
            error_combination = advanced_conflict;
          end else begin
            error_range = (data[31:0] == '0);
          end
        end
        default: ;
      endcase
    end
  end

  always_comb begin
    error_now = 1'b1;
    if (error_opcode) error_code = ERR_OPCODE;
    else if (error_length) error_code = ERR_LENGTH;
    else if (error_phase) error_code = ERR_PHASE;
    else if (error_reserved) error_code = ERR_RESERVED;
    else if (error_range) error_code = ERR_RANGE;
    else if (error_combination) error_code = ERR_COMBINATION;
    else if (error_epoch) error_code = ERR_RANGE;
    else if (error_pool) error_code = ERR_POOL_TOO_SMALL;
    else begin
      error_code = ERR_NONE;
      error_now  = 1'b0;
    end
  end

  // flow control
  assign draw_free = !draw_valid_o || draw_ready_i;
  assign begin_in_pass = valid && is_header && opcode == OP_PASS_BEGIN && in_pass_q && !dropping;
  assign begin_after_discard = valid && is_header && opcode == OP_PASS_BEGIN && dropping;
  assign begin_wait = is_header && opcode == OP_PASS_BEGIN && (dropping || in_pass_q || !seq_idle_i);
  assign end_header = is_header && opcode == OP_PASS_END;
  assign draw_last = opcode == OP_DRAW && last;
  assign draw_issue = draw_last && checking && !error_now;
  assign draw_flags = '{shader_depth: head_flags[19], may_discard: head_flags[20]};

  always_comb begin
    cmd_ready_o = enable_i;
    if (begin_wait) begin
      cmd_ready_o = 1'b0;
    end else if ((end_header || draw_last) && !draw_free) begin
      cmd_ready_o = 1'b0;
    end else if (draw_issue && !slot_ok_i) begin
      cmd_ready_o = 1'b0;
    end
  end

  assign emit_end = (fire && end_header) || (begin_after_discard && draw_free);
  assign emit_draw = fire && draw_last;
  assign apply = fire && checking && !error_now && last && final_word;
  assign apply_state = apply && opcode != OP_PASS_END && opcode != OP_DRAW;
  assign start_o = apply && opcode == OP_PASS_BEGIN;
  assign log_error = (fire && checking && error_now) || begin_in_pass;

  assign slot_need_o = dirty_q || (draw_flags != flags_q);
  assign slot_issue_o = emit_draw && draw_issue;

  always_comb begin
    slot_state_o = state_q;
    slot_state_o.render.flags = draw_flags;
  end

  // framing
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      index_q <= '0;
      opcode_q <= '0;
      flags_word_q <= '0;
      ids_word_q <= '0;
      stage_q <= '0;
      packet_error_q <= 1'b0;
      packet_count_q <= '0;
      packet_number_q <= '0;
    end else if (fire) begin
      if (last) begin
        index_q <= '0;
      end else if (index_q != 8'hFF) begin
        index_q <= index_q + 8'd1;
      end
      if (is_header) begin
        opcode_q <= data[7:0];
        flags_word_q <= data[20:16];
        ids_word_q <= data[63:32];
        packet_count_q <= packet_count_q + 32'd1;
        packet_number_q <= packet_count_q;
      end
      if (index_q == 8'd1) begin
        stage_q <= data;
      end
      packet_error_q <= !last && (is_header ? error_now : (packet_error_q || error_now));
    end
  end

  // pass and discard
  // a PASS_END without last ends its pass at the header, and the stretch with its final word
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_pass_q  <= 1'b0;
      discard_q  <= 1'b0;
      end_tail_q <= 1'b0;
    end else begin
      if (begin_in_pass) begin
        discard_q <= 1'b1;
      end else if (emit_end) begin
        in_pass_q  <= 1'b0;
        discard_q  <= fire && end_header && !last;
        end_tail_q <= fire && end_header && !last;
      end else if (fire && end_tail_q) begin
        discard_q  <= !last;
        end_tail_q <= !last;
      end else if ((fire && checking && error_now) || (abort_i && in_pass_q)) begin
        discard_q <= 1'b1;
      end else if (start_o) begin
        in_pass_q <= 1'b1;
      end
    end
  end

  // pass descriptor
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pass_q <= '0;
    end else if (fire && checking && opcode == OP_PASS_BEGIN) begin
      case (index_q)
        8'd0: begin
          pass_q.target_enable <= data[19:16];
          pass_q.depth_format <= fsn_depth_format_e'(data[20]);
          pass_q.write_all <= data[21];
        end
        8'd1: begin
          pass_q.width <= data[13:0];
          pass_q.height <= data[29:16];
          pass_q.depth_clear <= data[63:32];
        end
        8'd2: begin
          pass_q.depth_spill_base <= data[39:0];
          pass_q.stencil_clear <= data[47:40];
        end
        8'd3: pass_q.header_base <= data[39:0];
        default: begin
          case (target_word)
            2'd0: begin
              pass_q.target[target].base <= data[39:0];
              pass_q.target[target].pitch <= data[59:40];
              pass_q.target[target].format <= fsn_color_format_e'(data[61:60]);
              pass_q.target[target].per_sample <= data[62];
              pass_q.target[target].load <= data[63];
            end
            2'd1: pass_q.target[target].clear_value <= data;
            2'd2: pass_q.target[target].signature_base <= data[39:0];
            default: pass_q.target[target].spill_base <= data[39:0];
          endcase
        end
      endcase
    end
  end

  // current state
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= '0;
      dirty_q <= 1'b1;
      flags_q <= '0;
    end else begin
      if (apply_state) begin
        dirty_q <= 1'b1;
        case (opcode)
          OP_VIEWPORT: begin
            state_q.viewport_x <= stage_q[13:0];
            state_q.viewport_y <= stage_q[29:16];
            state_q.viewport_width <= stage_q[45:32];
            state_q.viewport_height <= stage_q[61:48];
            state_q.depth_near <= data[31:0];
            state_q.depth_far <= data[63:32];
            state_q.render.viewport_rect.x0 <= stage_q[13:0];
            state_q.render.viewport_rect.y0 <= stage_q[29:16];
            state_q.render.viewport_rect.x1 <= stage_q[13:0] + stage_q[45:32];
            state_q.render.viewport_rect.y1 <= stage_q[29:16] + stage_q[61:48];
          end
          OP_SCISSOR: begin
            state_q.render.scissor_enable <= flags_word_q[16];
            state_q.render.scissor.x0 <= data[13:0];
            state_q.render.scissor.y0 <= data[29:16];
            state_q.render.scissor.x1 <= data[45:32];
            state_q.render.scissor.y1 <= data[61:48];
          end
          OP_RASTER: begin
            state_q.cull <= fsn_cull_e'(data[17:16]);
            state_q.front_ccw <= data[18];
            state_q.provoking_last <= data[19];
          end
          OP_DEPTH: begin
            state_q.render.depth.enable <= data[16];
            state_q.render.depth.write <= data[17];
            state_q.render.depth.func <= fsn_cmp_e'(data[20:18]);
            state_q.render.depth.early_enable <= data[21];
            state_q.render.depth.hiz_enable <= data[22];
          end
          OP_STENCIL: begin
            state_q.render.stencil.enable <= flags_word_q[16];
            state_q.render.stencil.front  <= stencil_face(stage_q);
            state_q.render.stencil.back   <= stencil_face(data);
          end
          OP_BLEND_TARGET: begin
            state_q.render.blend.target[flags_word_q[17:16]] <= blend_target(data);
          end
          OP_BLEND_CONSTANT: begin
            state_q.render.blend.constant[0] <= stage_q[31:0];
            state_q.render.blend.constant[1] <= stage_q[63:32];
            state_q.render.blend.constant[2] <= data[31:0];
            state_q.render.blend.constant[3] <= data[63:32];
          end
          OP_DITHER: state_q.render.blend.dither <= data[16];
          default:   ;
        endcase
      end else if (slot_issue_o) begin
        dirty_q <= 1'b0;
        flags_q <= draw_flags;
      end
    end
  end

  // reserved bits are checked with the word, not here
  // verilator lint_off UNUSEDSIGNAL
  function automatic fsn_stencil_face_t stencil_face(logic [63:0] word);
    fsn_stencil_face_t face;
    face.func = fsn_cmp_e'(word[2:0]);
    face.fail_op = fsn_stencil_op_e'(word[6:4]);
    face.depth_fail_op = fsn_stencil_op_e'(word[10:8]);
    face.pass_op = fsn_stencil_op_e'(word[14:12]);
    face.ref_value = word[23:16];
    face.read_mask = word[31:24];
    face.write_mask = word[39:32];
    return face;
  endfunction

  function automatic fsn_blend_target_t blend_target(logic [63:0] word);
    fsn_blend_target_t blend;
    blend.enable = word[0];
    blend.eq_rgb = fsn_blend_eq_e'(word[12:8]);
    blend.eq_alpha = fsn_blend_eq_e'(word[20:16]);
    blend.src_rgb = fsn_blend_factor_e'(word[27:24]);
    blend.dst_rgb = fsn_blend_factor_e'(word[31:28]);
    blend.src_alpha = fsn_blend_factor_e'(word[35:32]);
    blend.dst_alpha = fsn_blend_factor_e'(word[39:36]);
    blend.write_mask = word[43:40];
    return blend;
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  // draw headers
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      draw_valid_o <= 1'b0;
      draw_o <= '0;
    end else if (emit_end) begin
      draw_valid_o <= 1'b1;
      draw_o <= '0;
      draw_o.pass_end <= 1'b1;
      draw_o.discard <= dropping || error_now || !in_pass_q;
    end else if (emit_draw) begin
      draw_valid_o <= 1'b1;
      draw_o.topology <= fsn_topology_e'(head_flags[17:16]);
      draw_o.count <= is_header ? 32'd0 : data[31:0];
      draw_o.restart <= head_flags[18];
      draw_o.discard <= !draw_issue;
      draw_o.pass_end <= 1'b0;
      draw_o.seq <= head_ids[47:32];
      draw_o.draw_id <= head_ids[63:48];
      draw_o.slot <= draw_issue ? slot_t'(slot_i) : '0;
    end else if (draw_ready_i) begin
      draw_valid_o <= 1'b0;
    end
  end

  // errors
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      err_valid_o <= 1'b0;
      err_o <= '0;
      err_pass_o <= 1'b0;
    end else begin
      err_valid_o <= log_error;
      err_pass_o  <= log_error && in_pass_q;
      if (log_error) begin
        err_o.code  <= begin_in_pass ? ERR_PHASE : error_code;
        err_o.abort <= in_pass_q;
        err_o.info  <= {index_q, is_header ? packet_count_q : packet_number_q};
      end
    end
  end

  assign pass_o = pass_q;
  assign in_pass_o = in_pass_q;
  assign discard_o = dropping;
  assign at_end_o = !in_pass_q && !dropping && !draw_valid_o;

  // assertions
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   draw_valid_o && !draw_ready_i |=> draw_valid_o && $stable(
      draw_o
  ));
  assert property (@(posedge clk_i) disable iff (!rst_ni) emit_end |-> draw_free);
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(emit_end && emit_draw));
  assert property (@(posedge clk_i) disable iff (!rst_ni) start_o |-> !in_pass_q && seq_idle_i);
  assert property (@(posedge clk_i) disable iff (!rst_ni) slot_issue_o |-> slot_ok_i);
  assert property (@(posedge clk_i) disable iff (!rst_ni) end_tail_q |-> discard_q && !in_pass_q && !is_header);

endmodule
