rtl/common/fsn_rst_sync.sv
dv/unit/common/tb_fsn_rst_sync.sv
