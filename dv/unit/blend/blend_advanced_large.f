rtl/fsn_pkg.sv
-f rtl/common/common.f
rtl/cbe/fsn_cbe_advanced_pkg.sv
rtl/cbe/fsn_cbe_advanced.sv
dv/tb/fsn_tb_cfg_pkg.sv
+incdir+dv/ref
dv/ref/fsn_ref_fp_pkg.sv
dv/ref/fsn_ref_pkg.sv
dv/unit/blend/tb_cbe_advanced.sv
