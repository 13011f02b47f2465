+define+BIN_THROUGH_AXI
rtl/fsn_pkg.sv
rtl/common/fsn_ram_pkg.sv
rtl/common/fsn_fifo.sv
rtl/common/fsn_ram_1r1w.sv
rtl/common/fsn_skid.sv
rtl/common/fsn_rr_arb.sv
rtl/axi/fsn_axi_rd.sv
rtl/axi/fsn_axi_wr.sv
rtl/axi/fsn_axi.sv
rtl/pbm/fsn_pbm_burst.sv
rtl/pbm/fsn_pbm_vertices.sv
rtl/pbm/fsn_pbm_place.sv
rtl/pbm/fsn_pbm_pack.sv
rtl/pbm/fsn_pbm.sv
rtl/bin/fsn_bin_pkg.sv
rtl/bin/fsn_bin_setup.sv
rtl/bin/fsn_bin_walk.sv
rtl/bin/fsn_bin_fetch.sv
rtl/bin/fsn_bin_spares.sv
rtl/bin/fsn_bin_lines.sv
rtl/bin/fsn_bin_tail.sv
rtl/bin/fsn_bin_buffers.sv
rtl/bin/fsn_bin_items.sv
rtl/bin/fsn_bin_sequence.sv
rtl/bin/fsn_bin_tile.sv
rtl/bin/fsn_bin_write.sv
rtl/bin/fsn_bin_merge.sv
rtl/bin/fsn_bin_gather.sv
rtl/bin/fsn_bin_writes.sv
rtl/bin/fsn_bin.sv
dv/unit/bin/bin_axi_mem.sv
dv/unit/bin/bin_tb.sv
