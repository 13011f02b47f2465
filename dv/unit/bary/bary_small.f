+define+TB_SMALL
rtl/fsn_pkg.sv
-f rtl/common/common.f
rtl/bary/fsn_bary_lane.sv
rtl/bary/fsn_bary.sv
dv/unit/bary/tb_bary.sv
