package fsn_ref_pkg;

  import fsn_pkg::*;
  import fsn_tb_cfg_pkg::*;
  import fsn_ref_fp_pkg::*;

  `include "fsn_ref_planes.svh"
  `include "fsn_ref_shader.svh"

  localparam int CMD_SOURCE = 8;
  localparam int PA_SOURCE = 0;
  localparam int CLIP_SOURCE = 1;
  localparam int ANY_SOURCE = -1;

  typedef struct {
    fsn_err_code_e code;
    int source;
    bit abort;
    logic [39:0] info;
    logic [39:0] info_mask;
    bit optional;
    // matches any number of log entries, none included
    bit repeats;
  } ref_err_t;

  typedef struct {
    logic [31:0] x;
    logic [31:0] y;
    logic [31:0] z;
    logic [31:0] w;
    logic [31:0] handle;
    bit last;
    logic [15:0] seq;
  } ref_vertex_t;

  typedef struct {
    int sample_key;
    int pass_index;
    int draw_id;
    // position of the draw in its pass, as a corrupted draw id need not be unique
    int draw_number;
    int triangle;
    logic [31:0] handle[3];
    bit stencil_write;
    bit depth_write;
    bit color_write;
    // a no-op test of a quad that hierarchical Z may reject instead
    bit hiz_optional;
    logic [31:0] depth;
    logic [7:0] stencil;
    logic [63:0] color[MAX_RTS];
  } ref_update_t;

  typedef ref_update_t ref_update_q[$];

  // expected dispatch of one quad
  typedef struct {
    int pass_index;
    int draw_id;
    logic [31:0] handle[3];
    int quad_x;
    int quad_y;
    bit front_facing;
    logic [15:0] raster_coverage;
    logic [15:0] early_coverage;
    bit early_allowed;
    bit hiz_rejectable;
    logic [31:0] bary[4][2];
    bit inside_triangle[4];
    real b64[4][2];
    real bound[4][2];
    int dispatched;
  } ref_quad_t;

  typedef struct {
    int assembled;
    int nonfinite;
    int frustum;
    int degenerate;
    int facing;
    int needs_clip;
  } ref_counts_t;

  class ref_draw;
    fsn_state_t state;
    fsn_topology_e topology;
    bit restart;
    bit shader_depth;
    bit may_discard;
    bit discard;
    logic [15:0] seq;
    logic [15:0] draw_id;
    int unsigned count;
    int pass_index;
    int number;
  endclass

  typedef class ref_triangle;

  class ref_pass;
    fsn_pass_t desc;
    ref_draw draws[$];
    bit ended;
    bit aborted;
    bit aborted_by_stream;
    // vertices accepted before an abort from another unit, or -1
    int abort_vertex = -1;
    int index;
    // per-sample buffers, key ((y * width + x) * 4 + s)
    logic [63:0] color[MAX_RTS][int];
    logic [31:0] depth[int];
    logic [7:0] stencil[int];
    ref_update_t log[$];
    // binning totals for the pool predictions
    int binned_triangles;
    longint tile_entries;
    longint largest_entries;
    longint buffer_chunks;
    bit pool_may_overflow;
    bit pool_may_fail_primitive;
    // triangles of each tile index by the exact binning rules, in submission order
    ref_triangle tile_triangles[int][$];
    // the same records by sample key, in submission order
    ref_update_q sample_log[int];
  endclass

  class ref_triangle;
    longint x[3];
    longint y[3];
    logic [31:0] z[3];
    logic [31:0] inv_w[3];
    logic [31:0] bary[3][2];
    logic [31:0] handle[3];
    bit front_facing;
    bit clipped;
    ref_draw draw;
    int number;
  endclass

  // sample offsets from the pixel center in 1/256 pixel
  localparam int SAMPLE_DX[4] = '{-32, 96, -96, 32};
  localparam int SAMPLE_DY[4] = '{-96, -32, 32, 96};

  function automatic int bytes_per_pixel(fsn_color_format_e format);
    case (format)
      FMT_RGB565: return 2;
      FMT_RGBA16F: return 8;
      default: return 4;
    endcase
  endfunction

  function automatic logic [31:0] crc32_update(logic [31:0] crc, logic [7:0] data);
    crc = crc ^ 32'(data);
    for (int i = 0; i < 8; i++) crc = crc[0] ? (crc >> 1) ^ 32'hEDB8_8320 : crc >> 1;
    return crc;
  endfunction

  `include "fsn_ref_clip.svh"
  `include "fsn_ref_blend.svh"
  `include "fsn_ref_stream.svh"
  `include "fsn_ref_model.svh"

endpackage
