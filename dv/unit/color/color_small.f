+define+TB_SMALL
rtl/fsn_pkg.sv
-f rtl/common/common.f
rtl/cbe/fsn_cbe_bank.sv
rtl/cbe/fsn_cbe.sv
rtl/wout/fsn_wout.sv
dv/unit/color/tb_color.sv
