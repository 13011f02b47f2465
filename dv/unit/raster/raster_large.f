rtl/fsn_pkg.sv
-f rtl/common/common.f
rtl/setup/fsn_setup_pkg.sv
rtl/setup/fsn_setup_mul.sv
rtl/setup/fsn_setup_sum.sv
rtl/setup/fsn_setup_div.sv
rtl/setup/fsn_setup_edge.sv
rtl/setup/fsn_setup_plane.sv
rtl/setup/fsn_setup.sv
rtl/zs/fsn_zs_bound.sv
rtl/rast/fsn_rast_lane.sv
rtl/rast/fsn_rast_hiz.sv
rtl/rast/fsn_rast_walk.sv
rtl/rast/fsn_rast_cull.sv
rtl/rast/fsn_rast.sv
dv/unit/raster/tb_raster.sv
