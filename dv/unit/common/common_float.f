rtl/common/fsn_fp_pkg.sv
rtl/common/fsn_f32_recip.sv
rtl/common/fsn_f32_add.sv
rtl/common/fsn_mul_tree.sv
rtl/common/fsn_f32_mul.sv
rtl/common/fsn_i2f.sv
rtl/common/fsn_f32_to_fixed.sv
rtl/common/fsn_f16_to_f32.sv
rtl/common/fsn_f32_to_f16.sv
dv/unit/common/tb_fsn_float.sv
