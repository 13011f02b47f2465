rtl/setup/fsn_setup_sum.sv
dv/unit/setup/tb_fsn_setup_sum.sv
