// stimulus of one test: command packets, vertices and the memory they use
class fsn_tb_vertex_item;
  ref_vertex_t v;
  int pass_index;
endclass

class fsn_tb_scene;

  fsn_packet packets[$];
  fsn_tb_vertex_item vertices[$];
  logic [7:0] memory[longint];

  longint unsigned next_address = 40'h01_0000_0000;
  longint unsigned pool_base = 40'h00_4000_0000;
  int unsigned pool_chunks = 256;

  // build sizes that the stimulus depends on
  int tile = TB_CFG.tile_size;
  int targets = TB_CFG.render_targets;
  int lanes = TB_CFG.lanes;

  // spill surfaces of each pass, one address range a pass
  longint unsigned spill_low[$];
  longint unsigned spill_high[$];

  int pass_count;
  int segment;
  logic [15:0] next_seq = 16'd1;
  logic [15:0] next_draw_id = 16'd1;
  logic [31:0] next_handle = 32'h0000_1000;

  // the pass being built
  fsn_pass_t desc;
  fsn_state_t state;

  function longint unsigned allocate(longint unsigned bytes, longint unsigned align = 4096);
    longint unsigned address = (next_address + align - 1) / align * align;
    next_address = address + bytes + 4096;
    return address;
  endfunction

  function void add(fsn_packet p);
    p.pass_index = segment;
    packets.push_back(p);
  endfunction

  // pattern in every byte a target may touch, so that stray or missing writes show
  function void fill(longint unsigned base, longint unsigned bytes, int unsigned salt);
    for (longint unsigned a = 0; a < bytes; a++)
    memory[base+a] = 8'(fsn_ref_shader::mix(salt, 32'(a)) >> 8);
  endfunction

  // pass descriptor with its own surfaces; format and layout per target
  function void begin_pass(int width, int height, logic [3:0] enable = 4'b0001,
                           fsn_color_format_e format = FMT_RGBA8, bit per_sample = 0, bit load = 0,
                           fsn_depth_format_e depth_format = DEPTH_D24S8);
    int tiles_x = (width + 31) / 32, tiles_y = (height + 31) / 32;
    desc = '0;
    desc.target_enable = enable;
    desc.width = width;
    desc.height = height;
    desc.depth_format = depth_format;
    desc.depth_clear = depth_format == DEPTH_D24S8 ? 32'h00FF_FFFF : 32'h3F80_0000;
    desc.stencil_clear = 8'h00;
    desc.write_all = 1;
    desc.header_base = allocate(16 * tiles_x * tiles_y * 4);
    for (int t = 0; t < MAX_RTS; t++) begin
      int bpp = bytes_per_pixel(format);
      int row = width * bpp * (per_sample ? 4 : 1);
      fsn_target_desc_t td = '0;
      td.format = format;
      td.per_sample = per_sample;
      td.load = load;
      td.pitch = 20'((row + 16 + 15) / 16 * 16);
      td.base = allocate(longint'(td.pitch) * height);
      td.clear_value = clear_for(format, t);
      td.signature_base = allocate(4 * tiles_x * tiles_y * 4);
      desc.target[t] = td;
      if (enable[t]) fill(td.base, longint'(td.pitch) * height, 32'(td.base));
    end

    // spill surfaces back to back, so that one address window holds them
    desc.depth_spill_base = allocate(tiles_x * tiles_y * 16 * 32 * 32);
    spill_low.push_back(desc.depth_spill_base);
    for (int t = 0; t < MAX_RTS; t++)
    desc.target[t].spill_base = allocate(tiles_x * tiles_y * 4 * 32 * 32 * bytes_per_pixel(format));
    spill_high.push_back(next_address);
    segment = pass_count;
    pass_count++;
    add(pass_begin_packet(desc));
    default_state(width, height);
  endfunction

  static function logic [63:0] clear_for(fsn_color_format_e format, int t);
    case (format)
      FMT_RGB565: return 64'h0000_0000_0000_A5C3 + t;
      FMT_RGBA16F: return 64'h3C00_3800_3400_3000;
      default: return 64'h8040_2010 + 64'(t << 4);
    endcase
  endfunction

  function void default_state(int width, int height);
    fsn_blend_target_t  blend = '0;
    fsn_stencil_state_t stencil = '0;
    add(viewport_packet(0, 0, width, height, 32'h0, 32'h3F80_0000));
    add(scissor_packet(0, 0, 0, 8192, 8192));
    add(raster_packet(CULL_NONE, 1, 0));
    add(depth_packet(1, 1, CMP_LESS, 1, 0));
    add(stencil_packet(stencil));
    add(dither_packet(0));
    blend.write_mask = 4'hF;
    for (int t = 0; t < targets; t++) add(blend_target_packet(t, blend));
  endfunction

  function void end_pass();
    add(pass_end_packet());
  endfunction

  // surfaces of the pass being built, by kind, with the target for the first three

  localparam int SURFACE_TARGET = 0;
  localparam int SURFACE_SIGNATURE = 1;
  localparam int SURFACE_COLOR_SPILL = 2;
  localparam int SURFACE_DEPTH_SPILL = 3;
  localparam int SURFACE_HEADER = 4;
  localparam int SURFACE_POOL = 5;
  localparam int SURFACE_KINDS = 6;

  static function string surface_name(int kind, int t);
    case (kind)
      SURFACE_TARGET: return $sformatf("target %0d", t);
      SURFACE_SIGNATURE: return $sformatf("signature array %0d", t);
      SURFACE_COLOR_SPILL: return $sformatf("color spill surface %0d", t);
      SURFACE_DEPTH_SPILL: return "depth spill surface";
      SURFACE_HEADER: return "tile header array";
      default: return "pool";
    endcase
  endfunction

  function longint unsigned surface_size(int kind, int t);
    longint unsigned tiles16 = ((longint'(desc.width) + 15) / 16) * ((longint'(desc.height) + 15) / 16);
    longint unsigned tiles32 = ((longint'(desc.width) + 31) / 32) * ((longint'(desc.height) + 31) / 32);
    case (kind)
      SURFACE_TARGET:
      return longint'(desc.target[t].pitch) * (desc.height - 1) + (fsn_ref_stream::target_row(
          desc.target[t], desc.width
      ) + 15) / 16 * 16;
      SURFACE_SIGNATURE: return (4 * tiles16 + 15) / 16 * 16;
      SURFACE_COLOR_SPILL: return 4096 * longint'(bytes_per_pixel(desc.target[t].format)) * tiles32;
      SURFACE_DEPTH_SPILL: return 16384 * tiles32;
      SURFACE_HEADER: return 16 * tiles16;
      default: return 4096 * longint'(pool_chunks);
    endcase
  endfunction

  function longint unsigned surface_base(int kind, int t);
    case (kind)
      SURFACE_TARGET: return desc.target[t].base;
      SURFACE_SIGNATURE: return desc.target[t].signature_base;
      SURFACE_COLOR_SPILL: return desc.target[t].spill_base;
      SURFACE_DEPTH_SPILL: return desc.depth_spill_base;
      SURFACE_HEADER: return desc.header_base;
      default: return pool_base & ~longint'(40'hFFF);
    endcase
  endfunction

  // The pool is a register of the stream, so it cannot be moved here.
  function void place_surface(int kind, int t, longint unsigned base);
    case (kind)
      SURFACE_TARGET: desc.target[t].base = base;
      SURFACE_SIGNATURE: desc.target[t].signature_base = base;
      SURFACE_COLOR_SPILL: desc.target[t].spill_base = base;
      SURFACE_DEPTH_SPILL: desc.depth_spill_base = base;
      SURFACE_HEADER: desc.header_base = base;
      default: $fatal(1, "the pool cannot be placed by a pass");
    endcase
  endfunction

  // Two surfaces of the pass share exactly one 16-byte word, the last of the
  // lower one. The pair goes to fresh memory unless one of them is the pool.
  function void overlap_surfaces(int kind_low, int t_low, int kind_high, int t_high);
    longint unsigned low_size = surface_size(kind_low, t_low);
    longint unsigned high_size = surface_size(kind_high, t_high);
    longint unsigned low_base;
    if (kind_low == SURFACE_POOL) low_base = surface_base(SURFACE_POOL, 0);
    else if (kind_high == SURFACE_POOL) low_base = surface_base(SURFACE_POOL, 0) + 16 - low_size;
    else low_base = allocate(low_size + high_size);
    if (kind_low != SURFACE_POOL) place_surface(kind_low, t_low, low_base);
    if (kind_high != SURFACE_POOL) place_surface(kind_high, t_high, low_base + low_size - 16);
  endfunction

  // a surface whose last word lies one word past the top of the address space
  function void wrap_surface(int kind, int t);
    place_surface(kind, t, 64'h100_0000_0000 + 16 - surface_size(kind, t));
  endfunction

  static function logic [31:0] f32_of(real value);
    longint scaled = longint'(value * 65536.0);
    return f32_from_scaled(scaled, -16);
  endfunction

  function ref_vertex_t make_vertex(real x, real y, real z, real w);
    ref_vertex_t v;
    v.x = f32_of(x * w);
    v.y = f32_of(y * w);
    v.z = f32_of(z * w);
    v.w = f32_of(w);
    v.handle = next_handle;
    next_handle++;
    return v;
  endfunction

  // clip-space vertex, for w at or below zero
  function ref_vertex_t clip_vertex(real x, real y, real z, real w);
    ref_vertex_t v;
    v.x = f32_of(x);
    v.y = f32_of(y);
    v.z = f32_of(z);
    v.w = f32_of(w);
    v.handle = next_handle;
    next_handle++;
    return v;
  endfunction

  // vertex at a pixel position of a viewport at the origin, exact for multiples of 1/256
  function ref_vertex_t pixel_vertex(real px, real py, real z, int width, int height, real w = 1.0);
    return make_vertex(2.0 * px / width - 1.0, 2.0 * py / height - 1.0, z, w);
  endfunction

  function ref_vertex_t restart_marker();
    ref_vertex_t v = make_vertex(0.0, 0.0, 0.5, 1.0);
    v.handle = 32'hFFFF_FFFF;
    return v;
  endfunction

  // random vertex in normalized device coordinates, a little beyond the viewport at times
  function ref_vertex_t random_vertex(real spread = 1.1);
    real x = (real'($urandom_range(0, 20000)) / 10000.0 - 1.0) * spread;
    real y = (real'($urandom_range(0, 20000)) / 10000.0 - 1.0) * spread;
    real z = real'($urandom_range(0, 10000)) / 10000.0;
    real w = 0.5 + real'($urandom_range(0, 3000)) / 1000.0;
    return make_vertex(x, y, z, w);
  endfunction

  // a draw with its vertices; count and last are taken from the list unless overridden
  function logic [15:0] draw(fsn_topology_e topology, ref_vertex_t list[$], bit restart = 0,
                             bit shader_depth = 0, bit may_discard = 0, int count = -1,
                             int last_at = -1);
    logic [15:0] seq = next_seq;
    logic [15:0] id = next_draw_id;
    int n = list.size();
    next_seq++;
    next_draw_id++;
    add(draw_packet(topology, restart, shader_depth, may_discard, seq, id, count < 0 ? n : count));
    foreach (list[i]) begin
      fsn_tb_vertex_item item = new();
      item.v = list[i];
      item.v.seq = seq;
      item.v.last = (last_at < 0) ? (i == n - 1) : (i == last_at);
      item.pass_index = segment;
      vertices.push_back(item);
    end
    return id;
  endfunction

endclass
