package fsn_bin_pkg;

  typedef enum logic [3:0] {
    S_INIT,
    S_IDLE,
    S_DECIDE,
    S_MERGE_LOOK,
    S_MERGE_WRITE,
    S_FLUSH_MERGES,
    S_FLUSH_LINES,
    S_FLUSH_READ,
    S_FLUSH_HEADER,
    S_FLUSH_PBM,
    S_FLUSH_WAIT,
    S_DONE,
    S_ABORT
  } tile_state_e;

endpackage
