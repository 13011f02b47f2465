rtl/common/fsn_rr_arb.sv
dv/unit/common/tb_fsn_rr_arb.sv
