rtl/fsn_pkg.sv
dv/tb/fsn_tb_cfg_pkg.sv
+incdir+dv/ref
dv/ref/fsn_ref_fp_pkg.sv
dv/ref/fsn_ref_pkg.sv
dv/tb/fsn_tb_cmd_pkg.sv
dv/ref/tb_ref_selftest.sv
