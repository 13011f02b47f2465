package fsn_tb_pkg;

  import fsn_pkg::*;
  import fsn_tb_cfg_pkg::*;
  import fsn_ref_fp_pkg::*;
  import fsn_ref_pkg::*;
  import fsn_tb_cmd_pkg::*;

  `include "fsn_tb_scene.svh"
  `include "fsn_tb_agents.svh"
  `include "fsn_tb_shader.svh"
  `include "fsn_tb_dram.svh"
  `include "fsn_tb_updates.svh"
  `include "fsn_tb_env.svh"
  `include "fsn_tb_pbuf.svh"
  `include "fsn_tb_tests.svh"
  `include "fsn_tb_color.svh"
  `include "fsn_tb_cover.svh"
  `include "fsn_tb_slivers.svh"
  `include "fsn_tb_stray.svh"
  `include "fsn_tb_bandwidth.svh"
  `include "fsn_tb_surfaces.svh"
  `include "fsn_tb_mesh.svh"
  `include "fsn_tb_vport.svh"
  `include "fsn_tb_render.svh"
  `include "fsn_tb_holds.svh"
  `include "fsn_tb_corners.svh"
  `include "fsn_tb_counters.svh"

endpackage
