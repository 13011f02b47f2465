rtl/fsn_pkg.sv
rtl/common/fsn_ram_pkg.sv
rtl/common/fsn_fifo.sv
rtl/common/fsn_skid.sv
rtl/common/fsn_rr_arb.sv
rtl/axi/fsn_axi_rd.sv
rtl/axi/fsn_axi_wr.sv
rtl/axi/fsn_axi.sv
dv/unit/axi/tb_axi.sv
