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
dv/tb/fsn_tb_cfg_pkg.sv
+incdir+dv/ref
dv/ref/fsn_ref_fp_pkg.sv
dv/ref/fsn_ref_pkg.sv
dv/unit/color/tb_cbe_blend.sv
