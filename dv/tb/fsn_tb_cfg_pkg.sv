package fsn_tb_cfg_pkg;
  import fsn_pkg::*;

  // the testbench's build, chosen by the define TB_SMALL
`ifdef TB_SMALL
  localparam fsn_cfg_t TB_CFG = FSN_CFG_SMALL;
`else
  localparam fsn_cfg_t TB_CFG = FSN_CFG_LARGE;
`endif

  localparam int unsigned LANES = TB_CFG.lanes;
  localparam int unsigned RTS = TB_CFG.render_targets;
  localparam int unsigned TILE = TB_CFG.tile_size;

  typedef fsn_types#(TB_CFG)::tag_t fsn_tag_t;
  typedef fsn_types#(TB_CFG)::dispatch_t fsn_dispatch_t;
  typedef fsn_types#(TB_CFG)::return_t fsn_return_t;

endpackage
