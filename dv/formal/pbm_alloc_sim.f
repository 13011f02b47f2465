rtl/fsn_pkg.sv
rtl/common/fsn_ram_pkg.sv
rtl/common/fsn_ram_1r1w.sv
rtl/common/fsn_fifo.sv
rtl/pbm/fsn_pbm_vertices.sv
rtl/pbm/fsn_pbm_place.sv
rtl/pbm/fsn_pbm_pack.sv
rtl/pbm/fsn_pbm_burst.sv
rtl/pbm/fsn_pbm.sv
dv/formal/fsn_pbm_alloc_check.sv
dv/formal/fsn_pbm_formal.sv
dv/formal/tb_pbm_alloc.sv
