rtl/fsn_pkg.sv
rtl/common/fsn_fifo.sv
rtl/common/fsn_skid.sv
rtl/common/fsn_rr_arb.sv
rtl/common/fsn_ram_pkg.sv
rtl/common/fsn_ram_1r1w.sv
rtl/qord/fsn_qord_pkg.sv
rtl/qord/fsn_qord_tags.sv
rtl/qord/fsn_qord_reorder.sv
rtl/qord/fsn_qord_lane.sv
rtl/qord/fsn_qord.sv
rtl/zs/fsn_zs_bound.sv
rtl/zs/fsn_zs_hiz.sv
rtl/zs/fsn_zs_lane.sv
rtl/zs/fsn_zs.sv
