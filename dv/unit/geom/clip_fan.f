rtl/fsn_pkg.sv
rtl/common/fsn_mul_tree.sv
rtl/clip/fsn_clip_pick.sv
rtl/clip/fsn_clip_area.sv
rtl/clip/fsn_clip_ear.sv
rtl/clip/fsn_clip_fan.sv
dv/unit/geom/tb_clip_fan.sv
