package fsn_pa_pkg;
  import fsn_pkg::*;

  localparam int unsigned QueueDepth = 40;
  localparam int unsigned CountWidth = $clog2(QueueDepth + 1);

  typedef enum logic [1:0] {
    TOKEN_VERTEX,
    TOKEN_DRAW_END,
    TOKEN_PASS_END
  } token_e;

  typedef struct packed {
    logic nonfinite;
    logic [5:0] outcode;
    logic needs_clip;
    logic usable;
  } vertex_flags_t;

  typedef struct packed {
    fsn_clip_pos_t pos;
    logic [31:0]   handle;
    vertex_flags_t flags;
  } assembly_vertex_t;

  typedef struct packed {
    token_e kind;
    assembly_vertex_t vertex;
    logic restart;
    fsn_topology_e topology;
    logic provoking_last;
    fsn_cull_e cull;
    logic cull_ccw;
    slot_t slot;
    draw_id_t draw_id;
  } token_t;

endpackage
