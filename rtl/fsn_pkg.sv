package fsn_pkg;

  // build configuration
  typedef struct packed {
    int unsigned tile_size;
    int unsigned lanes;
    int unsigned render_targets;
    int unsigned tags;
    int unsigned open_lists;
    int unsigned tail_entries;
    int unsigned list_reads;
    int unsigned tiles_ahead;
    int unsigned axi_reads;
    int unsigned axi_writes;
  } fsn_cfg_t;

  localparam fsn_cfg_t FSN_CFG_LARGE = '{
      tile_size: 32,
      lanes: 4,
      render_targets: 4,
      tags: 256,
      open_lists: 64,
      tail_entries: 1024,
      list_reads: 16,
      tiles_ahead: 4,
      axi_reads: 32,
      axi_writes: 32
  };

  localparam fsn_cfg_t FSN_CFG_SMALL = '{
      tile_size: 16,
      lanes: 1,
      render_targets: 2,
      tags: 64,
      open_lists: 64,
      tail_entries: 1024,
      list_reads: 16,
      tiles_ahead: 4,
      axi_reads: 32,
      axi_writes: 32
  };

  // Unit layouts only, never a build. Every unit past 40,000 cells in the small
  // build is laid out at it. Tiles of 16 pixels are the least that the 8x8
  // blocks of hierarchical Z take, and the list reader needs two tiles ahead.
  localparam fsn_cfg_t FSN_CFG_REDUCED = '{
      tile_size: 16,
      lanes: 1,
      render_targets: 1,
      tags: 16,
      open_lists: 8,
      tail_entries: 64,
      list_reads: 4,
      tiles_ahead: 2,
      axi_reads: 32,
      axi_writes: 32
  };

  // state versions in flight, the same in both builds
  localparam int unsigned STATE_SETS = 8;
  localparam int unsigned SLOT_W = $clog2(STATE_SETS);

  localparam int unsigned MAX_RTS = 4;
  localparam int unsigned TAG_GEN_W = 2;

  // geometry ranges
  localparam int unsigned SUBPIXEL_BITS = 8;
  localparam int unsigned PIXEL_W = 13;
  localparam int unsigned QUAD_POS_W = PIXEL_W - 1;
  localparam int unsigned TILE_POS_W = PIXEL_W - 4;
  localparam int unsigned FIX_W = 24;
  localparam int unsigned EDGE_W = 49;
  localparam int unsigned Z_W = 49;
  localparam int unsigned SAMPLES = 4;
  localparam int unsigned QUAD_SAMPLES = 4 * SAMPLES;

  // memory and buses
  localparam int unsigned ADDR_W = 40;
  localparam int unsigned AXI_DATA_W = 128;
  localparam int unsigned AXI_STRB_W = AXI_DATA_W / 8;
  localparam int unsigned AXI_ID_W = 6;
  localparam int unsigned BURST_LEN_W = 8;
  localparam int unsigned APB_ADDR_W = 12;
  localparam int unsigned APB_DATA_W = 32;
  localparam int unsigned CHUNK_BYTES = 4096;
  localparam int unsigned CHUNK_W = ADDR_W - 12;

  // primitive blocks: vertex records after the header and 32 index records, x and y in 24 bits
  localparam int unsigned PB_VERTEX_OFFSET = 144;
  localparam int unsigned PB_VERTEX_BYTES = 18;
  localparam int unsigned PB_VERTEX_BARY_BYTES = 26;
  localparam int unsigned PB_VERTEX_W = 8 * PB_VERTEX_BARY_BYTES;
  localparam int unsigned EPOCH_W = 16;
  localparam int unsigned DRAW_ID_W = 16;
  localparam int unsigned DRAW_SEQ_W = 16;

  typedef logic [31:0] f32_t;
  typedef logic [15:0] f16_t;
  typedef logic [ADDR_W-1:0] addr_t;
  typedef logic signed [FIX_W-1:0] fix_t;
  typedef logic [Z_W-1:0] zfix_t;
  typedef logic [SLOT_W-1:0] slot_t;
  typedef logic [DRAW_ID_W-1:0] draw_id_t;
  typedef logic [QUAD_SAMPLES-1:0] coverage_t;

  // command port
  typedef struct packed {
    logic [63:0] data;
    logic last;
  } fsn_cmd_t;

  // vertex port
  typedef struct packed {
    f32_t x;
    f32_t y;
    f32_t z;
    f32_t w;
    logic [31:0] handle;
    logic last;
    logic [DRAW_SEQ_W-1:0] seq;
  } fsn_vertex_t;

  // APB4
  typedef struct packed {
    logic psel;
    logic penable;
    logic pwrite;
    logic [APB_ADDR_W-1:0] paddr;
    logic [APB_DATA_W-1:0] pwdata;
    logic [APB_DATA_W/8-1:0] pstrb;
    logic [2:0] pprot;
  } fsn_apb_req_t;

  typedef struct packed {
    logic pready;
    logic [APB_DATA_W-1:0] prdata;
    logic pslverr;
  } fsn_apb_rsp_t;

  // AXI4
  typedef enum logic [1:0] {
    AXI_OKAY   = 2'b00,
    AXI_EXOKAY = 2'b01,
    AXI_SLVERR = 2'b10,
    AXI_DECERR = 2'b11
  } fsn_axi_resp_e;

  typedef struct packed {
    logic [AXI_ID_W-1:0] id;
    addr_t addr;
    logic [BURST_LEN_W-1:0] len;
    logic [2:0] size;
    logic [1:0] burst;
    logic [3:0] cache;
    logic [2:0] prot;
  } fsn_axi_ax_t;

  typedef struct packed {
    logic [AXI_DATA_W-1:0] data;
    logic [AXI_STRB_W-1:0] strb;
    logic last;
  } fsn_axi_w_t;

  typedef struct packed {
    logic [AXI_ID_W-1:0] id;
    fsn_axi_resp_e resp;
  } fsn_axi_b_t;

  typedef struct packed {
    logic [AXI_ID_W-1:0] id;
    logic [AXI_DATA_W-1:0] data;
    fsn_axi_resp_e resp;
    logic last;
  } fsn_axi_r_t;

  // Two bursts of 16-byte beats overlap when they share a 4 KiB page and their beat ranges
  // [first, end) meet. A burst never crosses a page, so the end fits in 9 bits.
  function automatic logic fsn_beats_overlap(logic [ADDR_W-13:0] page_a, logic [7:0] first_a,
                                             logic [8:0] end_a, logic [ADDR_W-13:0] page_b,
                                             logic [7:0] first_b, logic [8:0] end_b);
    return (page_a == page_b) && (9'(first_a) < end_b) && (9'(first_b) < end_a);
  endfunction

  typedef struct packed {
    fsn_axi_ax_t aw;
    logic aw_valid;
    fsn_axi_w_t w;
    logic w_valid;
    logic b_ready;
    fsn_axi_ax_t ar;
    logic ar_valid;
    logic r_ready;
  } fsn_axi_req_t;

  typedef struct packed {
    logic aw_ready;
    logic w_ready;
    fsn_axi_b_t b;
    logic b_valid;
    logic ar_ready;
    fsn_axi_r_t r;
    logic r_valid;
  } fsn_axi_rsp_t;

  // memory clients of fsn_axi, valid/ready each
  typedef enum logic [1:0] {
    RD_BIN    = 2'd0,
    RD_TSCHED = 2'd1,
    RD_WOUT   = 2'd2
  } fsn_rd_client_e;

  typedef enum logic [1:0] {
    WR_BIN  = 2'd0,
    WR_PBM  = 2'd1,
    WR_WOUT = 2'd2
  } fsn_wr_client_e;

  localparam int unsigned RD_CLIENTS = 3;
  localparam int unsigned WR_CLIENTS = 3;

  // bursts are INCR, 16 bytes a beat, len is beats minus one, never across 4 KB
  typedef struct packed {
    addr_t addr;
    logic [BURST_LEN_W-1:0] len;
  } fsn_mem_req_t;

  typedef struct packed {
    logic [AXI_DATA_W-1:0] data;
    logic last;
    logic error;
  } fsn_mem_rdata_t;

  typedef struct packed {
    logic [AXI_DATA_W-1:0] data;
    logic [AXI_STRB_W-1:0] strb;
    logic last;
  } fsn_mem_wdata_t;

  typedef struct packed {logic error;} fsn_mem_wrsp_t;

  // render state
  typedef enum logic [2:0] {
    CMP_NEVER    = 3'd0,
    CMP_LESS     = 3'd1,
    CMP_EQUAL    = 3'd2,
    CMP_LEQUAL   = 3'd3,
    CMP_GREATER  = 3'd4,
    CMP_NOTEQUAL = 3'd5,
    CMP_GEQUAL   = 3'd6,
    CMP_ALWAYS   = 3'd7
  } fsn_cmp_e;

  typedef enum logic [2:0] {
    STENCIL_KEEP      = 3'd0,
    STENCIL_ZERO      = 3'd1,
    STENCIL_REPLACE   = 3'd2,
    STENCIL_INCR      = 3'd3,
    STENCIL_DECR      = 3'd4,
    STENCIL_INVERT    = 3'd5,
    STENCIL_INCR_WRAP = 3'd6,
    STENCIL_DECR_WRAP = 3'd7
  } fsn_stencil_op_e;

  typedef enum logic [4:0] {
    BLEND_ADD              = 5'd0,
    BLEND_SUBTRACT         = 5'd1,
    BLEND_REVERSE_SUBTRACT = 5'd2,
    BLEND_MIN              = 5'd3,
    BLEND_MAX              = 5'd4,
    BLEND_MULTIPLY         = 5'd5,
    BLEND_SCREEN           = 5'd6,
    BLEND_OVERLAY          = 5'd7,
    BLEND_DARKEN           = 5'd8,
    BLEND_LIGHTEN          = 5'd9,
    BLEND_COLORDODGE       = 5'd10,
    BLEND_COLORBURN        = 5'd11,
    BLEND_HARDLIGHT        = 5'd12,
    BLEND_SOFTLIGHT        = 5'd13,
    BLEND_DIFFERENCE       = 5'd14,
    BLEND_EXCLUSION        = 5'd15,
    BLEND_HSL_HUE          = 5'd16,
    BLEND_HSL_SATURATION   = 5'd17,
    BLEND_HSL_COLOR        = 5'd18,
    BLEND_HSL_LUMINOSITY   = 5'd19
  } fsn_blend_eq_e;

  typedef enum logic [3:0] {
    FACTOR_ZERO                     = 4'd0,
    FACTOR_ONE                      = 4'd1,
    FACTOR_SRC_COLOR                = 4'd2,
    FACTOR_ONE_MINUS_SRC_COLOR      = 4'd3,
    FACTOR_DST_COLOR                = 4'd4,
    FACTOR_ONE_MINUS_DST_COLOR      = 4'd5,
    FACTOR_SRC_ALPHA                = 4'd6,
    FACTOR_ONE_MINUS_SRC_ALPHA      = 4'd7,
    FACTOR_DST_ALPHA                = 4'd8,
    FACTOR_ONE_MINUS_DST_ALPHA      = 4'd9,
    FACTOR_CONSTANT_COLOR           = 4'd10,
    FACTOR_ONE_MINUS_CONSTANT_COLOR = 4'd11,
    FACTOR_CONSTANT_ALPHA           = 4'd12,
    FACTOR_ONE_MINUS_CONSTANT_ALPHA = 4'd13,
    FACTOR_SRC_ALPHA_SATURATE       = 4'd14
  } fsn_blend_factor_e;

  typedef enum logic [1:0] {
    CULL_NONE  = 2'd0,
    CULL_FRONT = 2'd1,
    CULL_BACK  = 2'd2,
    CULL_BOTH  = 2'd3
  } fsn_cull_e;

  typedef enum logic [1:0] {
    TOPO_LIST  = 2'd0,
    TOPO_STRIP = 2'd1,
    TOPO_FAN   = 2'd2
  } fsn_topology_e;

  typedef enum logic [1:0] {
    FMT_RGBA8   = 2'd0,
    FMT_RGB565  = 2'd1,
    FMT_RGB10A2 = 2'd2,
    FMT_RGBA16F = 2'd3
  } fsn_color_format_e;

  // stored channel layout of the fixed-point formats
  function automatic int unsigned fsn_channel_bits(fsn_color_format_e format, int unsigned c);
    unique case (format)
      FMT_RGB565: return (c == 3) ? 0 : (c == 1) ? 6 : 5;
      FMT_RGB10A2: return (c == 3) ? 2 : 10;
      default: return 8;
    endcase
  endfunction

  function automatic int unsigned fsn_channel_lsb(fsn_color_format_e format, int unsigned c);
    unique case (format)
      FMT_RGB565: return (c == 0) ? 0 : (c == 1) ? 5 : 11;
      FMT_RGB10A2: return 10 * c;
      default: return 8 * c;
    endcase
  endfunction

  // bits of a stored sample that the write mask lets through, and the unused bits of RGB565
  function automatic logic [31:0] fsn_write_bits(fsn_color_format_e format, logic [3:0] mask);
    unique case (format)
      FMT_RGB10A2: return {{2{mask[3]}}, {10{mask[2]}}, {10{mask[1]}}, {10{mask[0]}}};
      FMT_RGB565: return {16'hffff, {5{mask[2]}}, {6{mask[1]}}, {5{mask[0]}}};
      default: return {{8{mask[3]}}, {8{mask[2]}}, {8{mask[1]}}, {8{mask[0]}}};
    endcase
  endfunction

  // binary32 to an n-bit unorm, floor(clamp(x, 0, 1) * (2^n - 1) + threshold / 32)
  function automatic logic [9:0] fsn_unorm_f32(f32_t value, int unsigned bits,
                                               logic [4:0] threshold);
    logic [7:0] exponent;
    logic [23:0] significand;
    logic [33:0] scaled;
    logic [79:0] shifted;
    logic [9:0] top;
    int unsigned shift;
    top = 10'((1 << bits) - 1);
    exponent = value[30:23];
    significand = {exponent != '0, value[22:0]};
    if (bits == 0) return '0;
    if (value[31] || (exponent == 8'hff && value[22:0] != '0)) return '0;
    if (exponent >= 8'd127) return top;
    // below 2^-36 the result is zero whatever the threshold
    if (exponent < 8'd90) return '0;
    scaled  = 34'(significand) * 34'(top);
    shift   = 150 - int'(exponent);
    shifted = (80'(scaled) << 5) + (80'(threshold) << shift);
    return 10'(shifted >> (shift + 5));
  endfunction

  // ordered dither threshold 2 * D + 1 at (x mod 4, y mod 4)
  function automatic logic [4:0] fsn_dither_threshold(logic [1:0] x, logic [1:0] y);
    logic [3:0] level;
    unique case ({
      y, x
    })
      4'h0: level = 4'd0;
      4'h1: level = 4'd8;
      4'h2: level = 4'd2;
      4'h3: level = 4'd10;
      4'h4: level = 4'd12;
      4'h5: level = 4'd4;
      4'h6: level = 4'd14;
      4'h7: level = 4'd6;
      4'h8: level = 4'd3;
      4'h9: level = 4'd11;
      4'ha: level = 4'd1;
      4'hb: level = 4'd9;
      4'hc: level = 4'd15;
      4'hd: level = 4'd7;
      4'he: level = 4'd13;
      default: level = 4'd5;
    endcase
    return {level, 1'b1};
  endfunction

  typedef enum logic {
    DEPTH_D24S8 = 1'b0,
    DEPTH_D32F  = 1'b1
  } fsn_depth_format_e;

  typedef struct packed {
    logic [PIXEL_W:0] x0;
    logic [PIXEL_W:0] y0;
    logic [PIXEL_W:0] x1;
    logic [PIXEL_W:0] y1;
  } fsn_rect_t;

  typedef struct packed {
    logic enable;
    logic write;
    fsn_cmp_e func;
    logic early_enable;
    logic hiz_enable;
  } fsn_depth_state_t;

  typedef struct packed {
    fsn_cmp_e func;
    fsn_stencil_op_e fail_op;
    fsn_stencil_op_e depth_fail_op;
    fsn_stencil_op_e pass_op;
    logic [7:0] ref_value;
    logic [7:0] read_mask;
    logic [7:0] write_mask;
  } fsn_stencil_face_t;

  typedef struct packed {
    logic enable;
    fsn_stencil_face_t front;
    fsn_stencil_face_t back;
  } fsn_stencil_state_t;

  typedef struct packed {
    logic enable;
    fsn_blend_eq_e eq_rgb;
    fsn_blend_eq_e eq_alpha;
    fsn_blend_factor_e src_rgb;
    fsn_blend_factor_e dst_rgb;
    fsn_blend_factor_e src_alpha;
    fsn_blend_factor_e dst_alpha;
    logic [3:0] write_mask;
  } fsn_blend_target_t;

  typedef struct packed {
    fsn_blend_target_t [MAX_RTS-1:0] target;
    f32_t [3:0] constant;
    logic dither;
  } fsn_blend_state_t;

  // per draw flags that shape the depth mode
  typedef struct packed {
    logic shader_depth;
    logic may_discard;
  } fsn_draw_flags_t;

  // one version of the render state, as the render side needs it
  typedef struct packed {
    fsn_rect_t scissor;
    logic scissor_enable;
    fsn_rect_t viewport_rect;
    fsn_depth_state_t depth;
    fsn_stencil_state_t stencil;
    fsn_blend_state_t blend;
    fsn_draw_flags_t flags;
  } fsn_render_state_t;

  // one version of the geometry state
  typedef struct packed {
    logic [PIXEL_W:0] viewport_x;
    logic [PIXEL_W:0] viewport_y;
    logic [PIXEL_W:0] viewport_width;
    logic [PIXEL_W:0] viewport_height;
    f32_t depth_near;
    f32_t depth_far;
    fsn_cull_e cull;
    logic front_ccw;
    logic provoking_last;
    fsn_render_state_t render;
  } fsn_state_t;

  // render pass descriptor
  typedef struct packed {
    addr_t base;
    logic [19:0] pitch;
    fsn_color_format_e format;
    logic per_sample;
    logic load;
    logic [63:0] clear_value;
    addr_t signature_base;
    addr_t spill_base;
  } fsn_target_desc_t;

  typedef struct packed {
    fsn_target_desc_t [MAX_RTS-1:0] target;
    logic [MAX_RTS-1:0] target_enable;
    logic [PIXEL_W:0] width;
    logic [PIXEL_W:0] height;
    fsn_depth_format_e depth_format;
    logic [31:0] depth_clear;
    logic [7:0] stencil_clear;
    addr_t depth_spill_base;
    addr_t header_base;
    logic write_all;
  } fsn_pass_t;

  // pass phases of the front end
  typedef enum logic [2:0] {
    PHASE_IDLE    = 3'd0,
    PHASE_BIN     = 3'd1,
    PHASE_PARTIAL = 3'd2,
    PHASE_FINAL   = 3'd3,
    PHASE_DRAIN   = 3'd4
  } fsn_phase_e;

  // in-band stream kinds of the geometry path
  typedef enum logic [1:0] {
    ITEM_TRIANGLE = 2'd0,
    ITEM_DRAW_END = 2'd1,
    ITEM_PASS_END = 2'd2
  } fsn_item_e;

  // draw header as the front end hands it to primitive assembly
  typedef struct packed {
    fsn_topology_e topology;
    logic [31:0] count;
    logic restart;
    logic discard;
    logic pass_end;
    logic [DRAW_SEQ_W-1:0] seq;
    draw_id_t draw_id;
    slot_t slot;
  } fsn_draw_t;

  typedef struct packed {
    f32_t x;
    f32_t y;
    f32_t z;
    f32_t w;
  } fsn_clip_pos_t;

  // assembled triangle, provoking vertex first, winding kept
  typedef struct packed {
    fsn_item_e kind;
    fsn_clip_pos_t [2:0] pos;
    logic [2:0][31:0] handle;
    logic needs_clip;
    slot_t slot;
    draw_id_t draw_id;
  } fsn_prim_t;

  // snapped vertex, window z, 1/w and barycentrics in the original triangle
  typedef struct packed {
    fix_t x;
    fix_t y;
    f32_t z;
    f32_t inv_w;
    f32_t [1:0] bary;
  } fsn_snap_vertex_t;

  // projected triangle, binned as it is and read back by the render side
  typedef struct packed {
    fsn_item_e kind;
    fsn_snap_vertex_t [2:0] vertex;
    logic [2:0][31:0] handle;
    logic front_facing;
    logic clipped;
    slot_t slot;
    draw_id_t draw_id;
  } fsn_tri_t;

  // tile commands of the render side
  typedef struct packed {
    logic [TILE_POS_W-1:0] tile_x;
    logic [TILE_POS_W-1:0] tile_y;
    logic buffer;
    logic reload;
    logic last;
    logic partial;
  } fsn_tile_t;

  typedef enum logic [1:0] {
    RITEM_TRIANGLE   = 2'd0,
    RITEM_TILE_START = 2'd1,
    RITEM_TILE_END   = 2'd2
  } fsn_ritem_e;

  // list reader to setup
  typedef struct packed {
    fsn_ritem_e kind;
    fsn_tile_t  tile;
    fsn_tri_t   triangle;
  } fsn_render_item_t;

  // per-pixel interpolants at the pixel center, binary32 rounded once
  typedef struct packed {
    f32_t inv_w;
    f32_t [1:0] bary_w;
  } fsn_pixel_interp_t;

  // error events towards the log
  typedef enum logic [7:0] {
    ERR_NONE           = 8'h00,
    ERR_OPCODE         = 8'h01,
    ERR_LENGTH         = 8'h02,
    ERR_RESERVED       = 8'h03,
    ERR_RANGE          = 8'h04,
    ERR_PHASE          = 8'h05,
    ERR_COMBINATION    = 8'h06,
    ERR_VERTEX_COUNT   = 8'h07,
    ERR_OVERLAP        = 8'h08,
    ERR_NONFINITE      = 8'h10,
    ERR_POOL_PRIMITIVE = 8'h20,
    ERR_POOL_TOO_SMALL = 8'h21,
    ERR_POOL_OVERFLOW  = 8'h22,
    ERR_TAG_UNKNOWN    = 8'h30,
    ERR_TAG_DUPLICATE  = 8'h31,
    ERR_TAG_GENERATION = 8'h32,
    ERR_TAG_LANE       = 8'h33,
    ERR_QUAD_LOST      = 8'h34,
    ERR_UNDECLARED     = 8'h35,
    ERR_POINTER        = 8'h40,
    ERR_CHAIN          = 8'h41,
    ERR_AXI_SLVERR     = 8'h50,
    ERR_AXI_DECERR     = 8'h51,
    ERR_CLIP_PENDING   = 8'h60
  } fsn_err_code_e;

  typedef struct packed {
    fsn_err_code_e code;
    logic abort;
    logic [ADDR_W-1:0] info;
  } fsn_err_t;

  localparam int unsigned ERR_SOURCES = 8;

  // event counts towards the counters
  typedef struct packed {
    logic [2:0] quads_retired;
    logic [2:0] quads_dispatched;
    logic [2:0] quads_early_killed;
    logic [2:0] quads_rasterized;
    logic tile_skipped;
    logic tile_written;
    logic tile_rendered;
    logic bin_entry;
    logic tri_binned;
    logic [1:0] tri_culled_degenerate;
    logic [1:0] tri_culled_facing;
    logic tri_culled_frustum;
    logic tri_culled_nonfinite;
    logic tri_needs_clip;
    logic tri_assembled;
    logic partial_render;
    logic [2:0] hiz_reject;
  } fsn_events_t;

  // index of the highest set bit, zero when none is set
  function automatic logic [4:0] fsn_highest_bit(logic [31:0] mask);
    logic [4:0] result = '0;
    for (int i = 0; i < 32; i++) if (mask[i]) result = 5'(i);
    return result;
  endfunction

  // field-wise sum, no unit raises one field above its width
  function automatic fsn_events_t fsn_events_add(fsn_events_t a, fsn_events_t b);
    fsn_events_t sum;
    sum.quads_retired = a.quads_retired + b.quads_retired;
    sum.quads_dispatched = a.quads_dispatched + b.quads_dispatched;
    sum.quads_early_killed = a.quads_early_killed + b.quads_early_killed;
    sum.quads_rasterized = a.quads_rasterized + b.quads_rasterized;
    sum.tile_skipped = a.tile_skipped | b.tile_skipped;
    sum.tile_written = a.tile_written | b.tile_written;
    sum.tile_rendered = a.tile_rendered | b.tile_rendered;
    sum.bin_entry = a.bin_entry | b.bin_entry;
    sum.tri_binned = a.tri_binned | b.tri_binned;
    sum.tri_culled_degenerate = a.tri_culled_degenerate + b.tri_culled_degenerate;
    sum.tri_culled_facing = a.tri_culled_facing + b.tri_culled_facing;
    sum.tri_culled_frustum = a.tri_culled_frustum | b.tri_culled_frustum;
    sum.tri_culled_nonfinite = a.tri_culled_nonfinite | b.tri_culled_nonfinite;
    sum.tri_needs_clip = a.tri_needs_clip | b.tri_needs_clip;
    sum.tri_assembled = a.tri_assembled | b.tri_assembled;
    sum.partial_render = a.partial_render | b.partial_render;
    sum.hiz_reject = a.hiz_reject + b.hiz_reject;
    return sum;
  endfunction

  // memory traffic for the access-time report, one burst each way a cycle at most
  typedef struct packed {
    logic [AXI_STRB_W:0] read_bytes;
    logic [AXI_STRB_W:0] write_bytes;
    logic read_burst;
    logic [BURST_LEN_W-1:0] read_len;
    logic write_burst;
    logic [BURST_LEN_W-1:0] write_len;
  } fsn_mem_stats_t;

  // front end to every unit
  typedef struct packed {
    fsn_phase_e phase;
    logic abort;
    logic [EPOCH_W-1:0] epoch;
    logic [EPOCH_W-1:0] first_epoch;
    addr_t pool_base;
    logic [CHUNK_W-1:0] pool_chunks;
    logic flush;
    logic pool_release;
    logic render_start;
    logic render_partial;
    logic [15:0] age_limit;
  } fsn_ctrl_t;

  // every unit to the front end
  typedef struct packed {
    logic idle;
    logic overflow;
    logic flush_done;
    logic binning_done;
    logic render_done;
  } fsn_status_t;

  typedef enum logic [3:0] {
    UNIT_PA     = 4'd0,
    UNIT_CLIP   = 4'd1,
    UNIT_BIN    = 4'd2,
    UNIT_PBM    = 4'd3,
    UNIT_TSCHED = 4'd4,
    UNIT_SETUP  = 4'd5,
    UNIT_RAST   = 4'd6,
    UNIT_ZS     = 4'd7,
    UNIT_QORD   = 4'd8,
    UNIT_BARY   = 4'd9,
    UNIT_CBE    = 4'd10,
    UNIT_WOUT   = 4'd11,
    UNIT_AXI    = 4'd12
  } fsn_unit_e;

  localparam int unsigned UNITS = 13;

  // binner and parameter-buffer manager
  typedef enum logic [1:0] {
    PBM_TRIANGLE = 2'd0,
    PBM_SEGMENT  = 2'd1,
    PBM_FLUSH    = 2'd2
  } fsn_pbm_op_e;

  typedef struct packed {
    fsn_pbm_op_e kind;
    fsn_tri_t triangle;
  } fsn_bin_req_t;

  // pointers are pool offsets in 16-byte units
  typedef struct packed {
    fsn_pbm_op_e kind;
    logic [31:0] pointer;
    logic [4:0] index;
    logic first;
    logic fail;
  } fsn_pbm_rsp_t;

  // setup to rasterizer
  localparam int unsigned DEPTH_PLANE_W = 68;
  localparam int unsigned DEPTH_COEF_W = 66;
  localparam int unsigned INTERP_PLANE_W = 100;
  localparam int unsigned INTERP_COEF_W = 76;

  // hierarchical Z, loosening counts are modular
  localparam int unsigned HIZ_COUNT_W = 12;

  // ordering unit and depth unit, in order per lane and bank
  typedef enum logic [1:0] {
    ZS_EARLY  = 2'd0,
    ZS_STORE  = 2'd1,
    ZS_RETIRE = 2'd2,
    ZS_CLEAR  = 2'd3
  } fsn_zs_op_e;

  // tile buffers towards write-out, 512-bit color words and 640-bit depth words
  // an RGBA16F quad takes two words, upper selects bits 63:32 of its samples
  typedef struct packed {
    logic write;
    logic buffer;
    logic [1:0] target;
    logic upper;
    logic [7:0] word;
    logic [511:0] data;
  } fsn_cbuf_req_t;

  typedef struct packed {logic [511:0] data;} fsn_cbuf_rsp_t;

  typedef struct packed {
    logic write;
    logic buffer;
    logic [7:0] word;
    logic [639:0] data;
  } fsn_zbuf_req_t;

  typedef struct packed {logic [639:0] data;} fsn_zbuf_rsp_t;

  // tile hand-over between ordering, color and write-out
  typedef struct packed {fsn_tile_t tile;} fsn_tile_done_t;

  // one write-out pass over one surface of a tile, a surface being a color target or depth
  typedef struct packed {
    logic crc;
    logic write;
    logic depth;
    logic [1:0] target;
    logic buffer;
    fsn_color_format_e format;
    logic per_sample;
    logic [2:0] pixel_shift;
    logic [5:0] columns;
    logic [5:0] rows;
    logic [6:0] row_beats;
    logic [4:0] last_bytes;
    addr_t row_addr;
    logic [19:0] row_step;
    logic [63:0] clear_value;
  } fsn_wout_pass_t;

  // structs whose widths follow the build
  virtual class fsn_types #(
      parameter fsn_cfg_t CFG = FSN_CFG_LARGE
  );
    localparam int unsigned LANES = CFG.lanes;
    localparam int unsigned RTS = CFG.render_targets;
    localparam int unsigned TILE_W = $clog2(CFG.tile_size);
    localparam int unsigned TAG_IDX_W = $clog2(CFG.tags);
    localparam int unsigned HIZ_BLOCK_W = 2 * (TILE_W - 3);

    // shader tags
    typedef struct packed {
      logic [TAG_GEN_W-1:0] gen;
      logic [TAG_IDX_W-1:0] idx;
    } tag_t;

    // quad dispatch, coverage bit 4*pixel+sample, pixel = 2*dy+dx
    typedef struct packed {
      tag_t tag;
      logic [QUAD_POS_W-1:0] quad_x;
      logic [QUAD_POS_W-1:0] quad_y;
      coverage_t coverage;
      logic [2:0][31:0] handle;
      logic front_facing;
      draw_id_t draw_id;
      f32_t [3:0][1:0] bary;
    } dispatch_t;

    // quad return, color per target, pixel, channel (r lowest)
    typedef struct packed {
      tag_t tag;
      f16_t [RTS-1:0][3:0][3:0] color;
      coverage_t keep;
      f32_t [3:0] depth;
      logic depth_valid;
    } return_t;

    // rasterized quad, one per lane
    typedef struct packed {
      logic [TILE_W-2:0] quad_x;
      logic [TILE_W-2:0] quad_y;
      coverage_t coverage;
      zfix_t [QUAD_SAMPLES-1:0] depth;
      fsn_pixel_interp_t [3:0] interp;
    } quad_t;

    // rasterizer beat: a tile marker, or quads of one triangle
    typedef struct packed {
      fsn_ritem_e kind;
      fsn_tile_t tile;
      logic [LANES-1:0] lane_valid;
      quad_t [LANES-1:0] quad;
      logic [2:0][31:0] handle;
      logic front_facing;
      slot_t slot;
      draw_id_t draw_id;
      logic hiz_loosen;
    } raster_beat_t;

    // quad leaving the ordering unit towards the perspective divide
    typedef struct packed {
      tag_t tag;
      logic [QUAD_POS_W-1:0] quad_x;
      logic [QUAD_POS_W-1:0] quad_y;
      coverage_t coverage;
      fsn_pixel_interp_t [3:0] interp;
      logic [2:0][31:0] handle;
      logic front_facing;
      draw_id_t draw_id;
    } early_quad_t;

    // retired quad towards the color back end
    typedef struct packed {
      logic buffer;
      logic [TILE_W-2:0] quad_x;
      logic [TILE_W-2:0] quad_y;
      coverage_t mask;
      slot_t slot;
      f16_t [RTS-1:0][3:0][3:0] color;
    } retire_t;

    // edges and depth at the tile corner, interpolants at the center of its first pixel
    // a sample passes an edge where the edge value is zero or more
    typedef struct packed {
      fsn_ritem_e kind;
      fsn_tile_t tile;
      logic empty;
      logic [2:0][FIX_W:0] edge_a;
      logic [2:0][FIX_W:0] edge_b;
      logic [2:0][EDGE_W-1:0] edge_c;
      logic [TILE_W-1:0] box_x0;
      logic [TILE_W-1:0] box_y0;
      logic [TILE_W-1:0] box_x1;
      logic [TILE_W-1:0] box_y1;
      logic [DEPTH_PLANE_W-1:0] depth_c;
      logic [DEPTH_COEF_W-1:0] depth_x;
      logic [DEPTH_COEF_W-1:0] depth_y;
      logic [2:0][INTERP_PLANE_W-1:0] interp_c;
      logic [2:0][INTERP_COEF_W-1:0] interp_x;
      logic [2:0][INTERP_COEF_W-1:0] interp_y;
      logic [2:0][31:0] handle;
      logic front_facing;
      slot_t slot;
      draw_id_t draw_id;
    } setup_t;

    typedef struct packed {
      fsn_zs_op_e op;
      tag_t tag;
      logic buffer;
      logic [TILE_W-2:0] quad_x;
      logic [TILE_W-2:0] quad_y;
      coverage_t coverage;
      zfix_t [QUAD_SAMPLES-1:0] depth;
      f32_t [3:0] shader_depth;
      logic shader_depth_valid;
      logic front_facing;
      slot_t slot;
      logic hiz_loosen;
      logic reload;
    } zs_req_t;

    typedef struct packed {
      logic retire;
      tag_t tag;
      coverage_t pass;
    } zs_rsp_t;

    // depth range of one block in one bank, depth unit to rasterizer
    typedef struct packed {
      logic buffer;
      logic parity;
      logic [HIZ_BLOCK_W-1:0] block;
      logic [HIZ_COUNT_W-1:0] count;
      zfix_t low;
      zfix_t high;
    } hiz_tighten_t;
  endclass

endpackage
