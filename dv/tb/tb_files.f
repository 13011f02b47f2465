+incdir+dv/ref
+incdir+dv/tb
dv/tb/fsn_tb_cfg_pkg.sv
dv/ref/fsn_ref_fp_pkg.sv
dv/ref/fsn_ref_pkg.sv
dv/tb/fsn_tb_cmd_pkg.sv
dv/tb/fsn_tb_if.sv
dv/tb/fsn_tb_pkg.sv
dv/tb/fsn_tb_probe.sv
dv/formal/fsn_qord_order_check.sv
dv/formal/fsn_pbm_alloc_check.sv
dv/tb/fsn_tb_proof_binds.sv
dv/tb/tb_top.sv
