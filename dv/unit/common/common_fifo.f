rtl/common/fsn_ram_pkg.sv
rtl/common/fsn_ram_1r1w.sv
rtl/common/fsn_fifo.sv
rtl/common/fsn_skid.sv
dv/unit/common/tb_fsn_fifo.sv
