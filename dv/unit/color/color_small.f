+define+TB_SMALL
rtl/fsn_pkg.sv
-f rtl/common/common.f
rtl/cbe/fsn_cbe_fixed.sv
rtl/cbe/fsn_cbe_float.sv
rtl/cbe/fsn_cbe_serial.sv
rtl/cbe/fsn_cbe_bank.sv
rtl/cbe/fsn_cbe_advanced_pkg.sv
rtl/cbe/fsn_cbe_advanced.sv
rtl/cbe/fsn_cbe.sv
rtl/zs/fsn_zs_bound.sv
rtl/zs/fsn_zs_hiz.sv
rtl/zs/fsn_zs_lane.sv
rtl/zs/fsn_zs.sv
rtl/wout/fsn_wout_load.sv
rtl/wout/fsn_wout_crc.sv
rtl/wout/fsn_wout_resolve.sv
rtl/wout/fsn_wout_fill.sv
rtl/wout/fsn_wout_drain.sv
rtl/wout/fsn_wout_read.sv
rtl/wout/fsn_wout.sv
dv/unit/color/tb_color.sv
