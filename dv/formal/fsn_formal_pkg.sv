package fsn_formal_pkg;
  import fsn_pkg::*;

  // one lane and four tags keep the proofs of the ordering lane small
  localparam fsn_cfg_t FORMAL_CFG = '{
      tile_size: 16,
      lanes: 1,
      render_targets: 2,
      tags: 4,
      open_lists: 64,
      tail_entries: 1024,
      list_reads: 16,
      tiles_ahead: 4,
      axi_reads: 32,
      axi_writes: 32
  };
  localparam int unsigned TAG_IDX_W = $clog2(FORMAL_CFG.tags);

  typedef fsn_types#(FORMAL_CFG)::tag_t fsn_tag_t;
  typedef fsn_types#(FORMAL_CFG)::return_t fsn_return_t;
  typedef fsn_types#(FORMAL_CFG)::quad_t fsn_quad_t;
  typedef fsn_types#(FORMAL_CFG)::raster_beat_t fsn_raster_beat_t;
  typedef fsn_types#(FORMAL_CFG)::early_quad_t fsn_early_quad_t;
  typedef fsn_types#(FORMAL_CFG)::retire_t fsn_retire_t;
  typedef fsn_types#(FORMAL_CFG)::zs_req_t fsn_zs_req_t;
  typedef fsn_types#(FORMAL_CFG)::zs_rsp_t fsn_zs_rsp_t;

endpackage
