package fsn_qord_pkg;

  // lane queues ahead of dispatch
  localparam int unsigned PEND_DEPTH = 6;
  localparam int unsigned HOLD_DEPTH = 8;

  typedef enum logic [2:0] {
    TAG_FREE   = 3'd0,
    TAG_ALLOC  = 3'd1,
    TAG_WAIT   = 3'd2,
    TAG_BACK   = 3'd3,
    TAG_ISSUED = 3'd4
  } tag_state_e;

endpackage
