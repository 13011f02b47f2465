-f rtl/macro/macro_sim.f
rtl/common/fsn_ram_pkg.sv
rtl/common/fsn_ram_1rw.sv
rtl/common/fsn_ram_1r1w.sv
dv/unit/common/tb_fsn_ram.sv
