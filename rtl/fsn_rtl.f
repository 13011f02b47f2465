rtl/fsn_pkg.sv
-f rtl/common/common.f
rtl/cfe/fsn_cfe_slots.sv
rtl/cfe/fsn_cfe_pkg.sv
rtl/cfe/fsn_cfe_check.sv
rtl/cfe/fsn_cfe_overlap.sv
rtl/cfe/fsn_cfe_parse.sv
rtl/cfe/fsn_cfe_seq.sv
rtl/cfe/fsn_cfe_errlog.sv
rtl/cfe/fsn_cfe_counters.sv
rtl/cfe/fsn_cfe_regs.sv
rtl/cfe/fsn_cfe.sv
rtl/pa/fsn_pa_pkg.sv
rtl/pa/fsn_pa_delay.sv
rtl/pa/fsn_pa_det.sv
rtl/pa/fsn_pa_assemble.sv
rtl/pa/fsn_pa.sv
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
rtl/pbm/fsn_pbm_burst.sv
rtl/bin/fsn_bin_pkg.sv
rtl/bin/fsn_bin_setup.sv
rtl/bin/fsn_bin_walk.sv
rtl/bin/fsn_bin_fetch.sv
rtl/bin/fsn_bin_spares.sv
rtl/bin/fsn_bin_lines.sv
rtl/bin/fsn_bin_tail.sv
rtl/bin/fsn_bin_buffers.sv
rtl/bin/fsn_bin_items.sv
rtl/bin/fsn_bin_sequence.sv
rtl/bin/fsn_bin_tile.sv
rtl/bin/fsn_bin_write.sv
rtl/bin/fsn_bin_merge.sv
rtl/bin/fsn_bin_gather.sv
rtl/bin/fsn_bin_writes.sv
rtl/bin/fsn_bin.sv
rtl/pbm/fsn_pbm_vertices.sv
rtl/pbm/fsn_pbm_place.sv
rtl/pbm/fsn_pbm_pack.sv
rtl/pbm/fsn_pbm.sv
rtl/tsched/fsn_tsched_walk.sv
rtl/tsched/fsn_tsched_span.sv
rtl/tsched/fsn_tsched_beats.sv
rtl/tsched/fsn_tsched_snoop.sv
rtl/tsched/fsn_tsched_chain.sv
rtl/tsched/fsn_tsched_fetch.sv
rtl/tsched/fsn_tsched_port.sv
rtl/tsched/fsn_tsched_vertex.sv
rtl/tsched/fsn_tsched_slots.sv
rtl/tsched/fsn_tsched_list.sv
rtl/tsched/fsn_tsched.sv
rtl/setup/fsn_setup_pkg.sv
rtl/setup/fsn_setup_mul.sv
rtl/setup/fsn_setup_sum.sv
rtl/setup/fsn_setup_div.sv
rtl/setup/fsn_setup_edge.sv
rtl/setup/fsn_setup_plane.sv
rtl/setup/fsn_setup.sv
rtl/rast/fsn_rast_lane.sv
rtl/rast/fsn_rast_hiz.sv
rtl/rast/fsn_rast_walk.sv
rtl/rast/fsn_rast_cull.sv
rtl/rast/fsn_rast.sv
rtl/qord/fsn_qord_pkg.sv
rtl/qord/fsn_qord_tags.sv
rtl/qord/fsn_qord_reorder.sv
rtl/qord/fsn_qord_lane.sv
rtl/qord/fsn_qord.sv
rtl/zs/fsn_zs_bound.sv
rtl/zs/fsn_zs_hiz.sv
rtl/zs/fsn_zs_lane.sv
rtl/zs/fsn_zs.sv
rtl/bary/fsn_bary_lane.sv
rtl/bary/fsn_bary.sv
rtl/cbe/fsn_cbe_fixed.sv
rtl/cbe/fsn_cbe_float.sv
rtl/cbe/fsn_cbe_serial.sv
rtl/cbe/fsn_cbe_bank.sv
rtl/cbe/fsn_cbe_advanced_pkg.sv
rtl/cbe/fsn_cbe_advanced.sv
rtl/cbe/fsn_cbe.sv
rtl/wout/fsn_wout_load.sv
rtl/wout/fsn_wout_crc.sv
rtl/wout/fsn_wout_resolve.sv
rtl/wout/fsn_wout_fill.sv
rtl/wout/fsn_wout_drain.sv
rtl/wout/fsn_wout_read.sv
rtl/wout/fsn_wout.sv
rtl/axi/fsn_axi_rd.sv
rtl/axi/fsn_axi_wr.sv
rtl/axi/fsn_axi.sv
rtl/fsn_top.sv
