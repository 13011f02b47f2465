rtl/common/fsn_fifo.sv
rtl/common/fsn_skid.sv
dv/unit/common/tb_fsn_fifo.sv
