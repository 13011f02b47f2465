rtl/fsn_pkg.sv
rtl/common/fsn_fp_pkg.sv
rtl/common/fsn_f32_add.sv
rtl/common/fsn_mul_tree.sv
rtl/common/fsn_f32_mul.sv
rtl/common/fsn_f32_recip.sv
rtl/common/fsn_ram_pkg.sv
rtl/common/fsn_ram_1r1w.sv
rtl/common/fsn_fifo.sv
rtl/common/fsn_skid.sv
rtl/pa/fsn_pa_pkg.sv
rtl/pa/fsn_pa_delay.sv
rtl/pa/fsn_pa_det.sv
rtl/pa/fsn_pa_assemble.sv
rtl/pa/fsn_pa.sv
rtl/common/fsn_f32_to_fixed.sv
rtl/clip/fsn_clip_pick.sv
rtl/clip/fsn_clip_vertex.sv
rtl/clip/fsn_clip_plane.sv
rtl/clip/fsn_clip_cut.sv
rtl/clip/fsn_clip_area.sv
rtl/clip/fsn_clip_viewport.sv
rtl/clip/fsn_clip_ear.sv
rtl/clip/fsn_clip_fan.sv
rtl/clip/fsn_clip_poly.sv
rtl/clip/fsn_clip.sv
dv/unit/geom/tb_geom.sv
