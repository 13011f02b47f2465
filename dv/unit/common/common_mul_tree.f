rtl/common/fsn_mul_tree.sv
dv/unit/common/tb_fsn_mul_tree.sv
