package fsn_tb_cmd_pkg;

  import fsn_pkg::*;

  typedef enum int {
    FAULT_NONE,
    FAULT_OPCODE,
    FAULT_LENGTH_FIELD,
    FAULT_LAST_EARLY,
    FAULT_LAST_MISSING,
    FAULT_RESERVED,
    FAULT_RANGE,
    FAULT_COMBINATION,
    FAULT_PHASE
  } fault_e;

  class fsn_packet;
    logic [63:0] data[$];
    bit last[$];
    int pass_index;
    bit pass_begin;

    function new(logic [7:0] opcode, int length, logic [47:0] fields);
      data.push_back({fields, 8'(length), opcode});
      for (int i = 1; i < length; i++) data.push_back(64'h0);
      finish_framing();
    endfunction

    function void finish_framing();
      last.delete();
      foreach (data[i]) last.push_back(i == data.size() - 1);
    endfunction

    function fsn_packet copy();
      fsn_packet c = new(8'h00, 1, '0);
      c.data = data;
      c.last = last;
      c.pass_index = pass_index;
      c.pass_begin = pass_begin;
      return c;
    endfunction
  endclass

  function automatic fsn_packet pass_begin_packet(fsn_pass_t d);
    fsn_packet p = new(
        8'h01, 20, 48'(d.target_enable) | (48'(d.depth_format) << 4) | (48'(d.write_all) << 5)
    );
    p.data[1] = {d.depth_clear, 2'b00, 14'(d.height), 2'b00, 14'(d.width)};
    p.data[2] = {16'h0, d.stencil_clear, d.depth_spill_base};
    p.data[3] = {24'h0, d.header_base};
    for (int t = 0; t < MAX_RTS; t++) begin
      fsn_target_desc_t td = d.target[t];
      p.data[4+4*t] = {td.load, td.per_sample, td.format, td.pitch, td.base};
      p.data[5+4*t] = td.clear_value;
      p.data[6+4*t] = {24'h0, td.signature_base};
      p.data[7+4*t] = {24'h0, td.spill_base};
    end
    p.pass_begin = 1;
    return p;
  endfunction

  function automatic fsn_packet pass_end_packet();
    fsn_packet p = new(8'h02, 1, '0);
    return p;
  endfunction

  function automatic fsn_packet viewport_packet(int x, int y, int width, int height,
                                                logic [31:0] near, logic [31:0] far);
    fsn_packet p = new(8'h10, 3, '0);
    p.data[1] = {2'b00, 14'(height), 2'b00, 14'(width), 2'b00, 14'(y), 2'b00, 14'(x)};
    p.data[2] = {far, near};
    return p;
  endfunction

  function automatic fsn_packet scissor_packet(bit enable, int x0, int y0, int x1, int y1);
    fsn_packet p = new(8'h11, 2, 48'(enable));
    p.data[1] = {2'b00, 14'(y1), 2'b00, 14'(x1), 2'b00, 14'(y0), 2'b00, 14'(x0)};
    return p;
  endfunction

  function automatic fsn_packet raster_packet(fsn_cull_e cull, bit front_ccw, bit provoking_last);
    fsn_packet p = new(8'h12, 1, 48'({provoking_last, front_ccw, cull}));
    return p;
  endfunction

  function automatic fsn_packet depth_packet(bit enable, bit write, fsn_cmp_e func, bit early,
                                             bit hiz);
    fsn_packet p = new(8'h13, 1, 48'({hiz, early, func, write, enable}));
    return p;
  endfunction

  function automatic logic [63:0] stencil_face_word(fsn_stencil_face_t f);
    return {
      24'h0,
      f.write_mask,
      f.read_mask,
      f.ref_value,
      1'b0,
      f.pass_op,
      1'b0,
      f.depth_fail_op,
      1'b0,
      f.fail_op,
      1'b0,
      f.func
    };
  endfunction

  function automatic fsn_packet stencil_packet(fsn_stencil_state_t s);
    fsn_packet p = new(8'h14, 3, 48'(s.enable));
    p.data[1] = stencil_face_word(s.front);
    p.data[2] = stencil_face_word(s.back);
    return p;
  endfunction

  function automatic fsn_packet blend_target_packet(int target, fsn_blend_target_t b);
    fsn_packet p = new(8'h15, 2, 48'(target));
    p.data[1] = {
      20'h0,
      b.write_mask,
      b.dst_alpha,
      b.src_alpha,
      b.dst_rgb,
      b.src_rgb,
      3'b000,
      b.eq_alpha,
      3'b000,
      b.eq_rgb,
      7'h00,
      b.enable
    };
    return p;
  endfunction

  function automatic fsn_packet blend_constant_packet(logic [31:0] c[4]);
    fsn_packet p = new(8'h16, 3, '0);
    p.data[1] = {c[1], c[0]};
    p.data[2] = {c[3], c[2]};
    return p;
  endfunction

  function automatic fsn_packet dither_packet(bit enable);
    fsn_packet p = new(8'h17, 1, 48'(enable));
    return p;
  endfunction

  function automatic fsn_packet draw_packet(fsn_topology_e topology, bit restart, bit shader_depth,
                                            bit may_discard, logic [15:0] seq, logic [15:0] draw_id,
                                            int unsigned count);
    fsn_packet p = new(
        8'h20, 2, {draw_id, seq, 11'h0, may_discard, shader_depth, restart, topology}
    );
    p.data[1] = {32'h0, count};
    return p;
  endfunction

  // malformed copies

  function automatic void set_unknown_opcode(fsn_packet p, logic [7:0] opcode);
    p.data[0][7:0] = opcode;
  endfunction

  function automatic void set_length_field(fsn_packet p, int length);
    p.data[0][15:8] = 8'(length);
  endfunction

  // last on word index, the packet then ends there
  function automatic void cut_at(fsn_packet p, int index);
    while (p.data.size() > index + 1) void'(p.data.pop_back());
    p.finish_framing();
  endfunction

  // the final word goes without last and extra words follow, the last of them with last
  function automatic void drop_last(fsn_packet p, int extra);
    p.finish_framing();
    p.last[p.last.size()-1] = 0;
    for (int i = 0; i < extra; i++) begin
      p.data.push_back(64'h0);
      p.last.push_back(i == extra - 1);
    end
  endfunction

endpackage
