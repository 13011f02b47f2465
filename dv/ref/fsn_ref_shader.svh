// shader results as pure functions of the quad, shared by the shader model and the reference model
class fsn_ref_shader;

  static function automatic int unsigned mix(int unsigned h, int unsigned value);
    h = h ^ value;
    h = h * 32'h9E37_79B1;
    h = h ^ (h >> 15);
    h = h * 32'h85EB_CA77;
    return h ^ (h >> 13);
  endfunction

  static function automatic int unsigned quad_hash(logic [31:0] handle[3], int unsigned draw_id,
                                                   int unsigned quad_x, int unsigned quad_y,
                                                   int unsigned salt);
    int unsigned h = mix(32'h1234_5678, salt);
    foreach (handle[i]) h = mix(h, handle[i]);
    h = mix(h, draw_id);
    h = mix(h, quad_x);
    return mix(h, quad_y);
  endfunction

  // mostly in [0, 1], some above one, negative, infinite or NaN to exercise the clamp
  static function automatic logic [15:0] color(
      logic [31:0] handle[3], int unsigned draw_id, int unsigned quad_x, int unsigned quad_y,
      int unsigned pixel, int unsigned target, int unsigned channel);
    int unsigned h = quad_hash(handle, draw_id, quad_x, quad_y, 16 * target + 4 * pixel + channel);
    int unsigned pick = h % 100;
    int unsigned bits = h >> 8;
    if (pick < 60) return 16'(16'h3000 + bits % 16'h0C01);
    if (pick < 80) return 16'(bits % 16'h3C01);
    if (pick < 88) return 16'(16'h3C00 + bits % 16'h3C00);
    if (pick < 96) return 16'(16'h8000 | (bits % 16'h7C00));
    case (bits % 4)
      0: return 16'h7C00;
      1: return 16'hFC00;
      2: return 16'h7E00;
      default: return 16'h7D55;
    endcase
  endfunction

  static function automatic logic [15:0] keep(logic [31:0] handle[3], int unsigned draw_id,
                                              int unsigned quad_x, int unsigned quad_y);
    int unsigned h = quad_hash(handle, draw_id, quad_x, quad_y, 100);
    if (h % 4 == 0) return 16'hFFFF;
    return 16'(h >> 8);
  endfunction

  static function automatic bit depth_valid(logic [31:0] handle[3], int unsigned draw_id,
                                            int unsigned quad_x, int unsigned quad_y);
    return quad_hash(handle, draw_id, quad_x, quad_y, 200) % 5 != 0;
  endfunction

  // depths in [0, 1] with a few outside values to exercise the clamp
  static function automatic logic [31:0] depth(logic [31:0] handle[3], int unsigned draw_id,
                                               int unsigned quad_x, int unsigned quad_y,
                                               int unsigned pixel);
    int unsigned h = quad_hash(handle, draw_id, quad_x, quad_y, 300 + pixel);
    int unsigned pick = h % 50;
    if (pick == 0) return 32'hBF00_0000;
    if (pick == 1) return 32'h7FC0_0000;
    if (pick == 2) return 32'h8000_0000;
    if (pick == 3) return 32'h3FC0_0000;
    return 32'(h >> 8) % 32'h3F80_0001;
  endfunction

endclass
