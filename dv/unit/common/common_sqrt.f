rtl/common/fsn_fp_pkg.sv
rtl/common/fsn_f32_sqrt.sv
dv/unit/common/tb_fsn_sqrt.sv
