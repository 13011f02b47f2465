module fsn_cfe_parse
  import fsn_pkg::*;
  import fsn_cfe_pkg::*;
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
    output logic check_start_o,
    input logic check_busy_i,
    input logic check_done_i,
    input logic check_overlap_i,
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
  logic header_taken_q;
  logic [31:0] packet_current;
  logic [31:0] packet_number_q;
  fsn_pass_t pass_q;
  fsn_state_t state_q;
  logic dirty_q;
  fsn_draw_flags_t flags_q;

  logic is_header;
  logic [7:0] opcode;
  logic [20:16] head_flags;
  logic [63:32] head_ids;
  logic final_word;
  logic checking;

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
  logic rejected;

  logic [1:0] target;
  logic [1:0] target_word;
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
  // an abort from elsewhere drops the rest of an open pass
  assign dropping = discard_q || (abort_i && in_pass_q);
  assign checking = !dropping && !packet_error_q;

  assign target = 2'((index_q - 8'd4) >> 2);
  assign target_word = 2'(index_q - 8'd4);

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
  fsn_cfe_check #(
      .CFG(CFG)
  ) u_check (
      .opcode_i(opcode),
      .index_i(index_q),
      .data_i(data),
      .last_i(last),
      .in_pass_i(in_pass_q),
      .pass_i(pass_q),
      .advanced_conflict_i(advanced_conflict),
      .pool_chunks_i,
      .epoch_exhausted_i,
      .final_word_o(final_word),
      .error_o(error_now),
      .code_o(error_code)
  );

  // flow control
  // A header goes only into an empty output register, so the command port's ready does not
  // wait for draw_ready_i. Packets that hand over headers are two words apart at least,
  // except a PASS_END right after a DRAW, which can wait one cycle.
  assign draw_free = !draw_valid_o;
  assign begin_in_pass = valid && is_header && opcode == OP_PASS_BEGIN && in_pass_q && !dropping;
  assign begin_after_discard = valid && is_header && opcode == OP_PASS_BEGIN && dropping;
  assign begin_wait = is_header && opcode == OP_PASS_BEGIN && (dropping || in_pass_q || !seq_idle_i);
  assign end_header = is_header && opcode == OP_PASS_END;
  assign draw_last = opcode == OP_DRAW && last;
  assign draw_issue = draw_last && checking && !error_now;
  assign draw_flags = '{shader_depth: head_flags[19], may_discard: head_flags[20]};

  always_comb begin
    cmd_ready_o = enable_i;
    if (check_busy_i) begin
      cmd_ready_o = 1'b0;
    end else if (begin_wait) begin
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
  assign check_start_o = apply && opcode == OP_PASS_BEGIN;
  assign start_o = check_done_i && !check_overlap_i;
  assign rejected = check_done_i && check_overlap_i;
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
        packet_number_q <= packet_current;
      end
      if (index_q == 8'd1) begin
        stage_q <= data;
      end
      packet_error_q <= !last && (is_header ? error_now : (packet_error_q || error_now));
    end
  end

  // Headers are counted a cycle after they are taken, so that the count does not wait for
  // the flow control, and a header in the next cycle adds the one in flight.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      header_taken_q <= 1'b0;
      packet_count_q <= '0;
    end else begin
      header_taken_q <= fire && is_header;
      packet_count_q <= packet_current;
    end
  end

  assign packet_current = packet_count_q + 32'(header_taken_q);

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
      end else if ((fire && checking && error_now) || (abort_i && in_pass_q) || rejected) begin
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
      err_valid_o <= log_error || rejected;
      err_pass_o  <= log_error && in_pass_q;
      if (rejected) begin
        err_o.code  <= ERR_OVERLAP;
        err_o.abort <= 1'b0;
        err_o.info  <= {8'(BeginWords - 1), packet_number_q};
      end else if (log_error) begin
        err_o.code  <= begin_in_pass ? ERR_PHASE : error_code;
        err_o.abort <= in_pass_q;
        err_o.info  <= {index_q, is_header ? packet_current : packet_number_q};
      end
    end
  end

  assign pass_o = pass_q;
  assign in_pass_o = in_pass_q;
  assign discard_o = dropping;
  assign at_end_o = !in_pass_q && !dropping && !draw_valid_o && !check_busy_i;

  // assertions
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   draw_valid_o && !draw_ready_i |=> draw_valid_o && $stable(
      draw_o
  ));
  assert property (@(posedge clk_i) disable iff (!rst_ni) emit_end |-> draw_free);
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(emit_end && emit_draw));
  assert property (@(posedge clk_i) disable iff (!rst_ni) start_o |-> !in_pass_q && seq_idle_i);
  assert property (@(posedge clk_i) disable iff (!rst_ni) check_busy_i |-> !fire && !log_error);
  assert property (@(posedge clk_i) disable iff (!rst_ni) check_start_o |-> !in_pass_q && !dropping);
  assert property (@(posedge clk_i) disable iff (!rst_ni) slot_issue_o |-> slot_ok_i);
  assert property (@(posedge clk_i) disable iff (!rst_ni) end_tail_q |-> discard_q && !in_pass_q && !is_header);

endmodule
