[gold]
read_slang --ignore-assertions -y rtl/macro --libext .sv rtl/fsn_pkg.sv rtl/common/fsn_ram_pkg.sv rtl/common/fsn_fifo.sv rtl/common/fsn_ram_1r1w.sv rtl/pbm/fsn_pbm_burst.sv rtl/bin/fsn_bin_setup.sv rtl/bin/fsn_bin_walk.sv rtl/bin/fsn_bin_fetch.sv rtl/bin/fsn_bin_spares.sv rtl/bin/fsn_bin_lines.sv rtl/bin/fsn_bin_tail.sv rtl/bin/fsn_bin_buffers.sv rtl/bin/fsn_bin_items.sv rtl/bin/fsn_bin_tile.sv rtl/bin/fsn_bin_write.sv rtl/bin/fsn_bin_merge.sv rtl/bin/fsn_bin.sv --top fsn_bin
prep -top fsn_bin
async2sync
setundef -init -zero

[gate]
read_slang --ignore-assertions -y rtl/macro --libext .sv rtl/fsn_pkg.sv rtl/common/fsn_ram_pkg.sv rtl/common/fsn_fifo.sv rtl/common/fsn_ram_1r1w.sv rtl/pbm/fsn_pbm_burst.sv rtl/bin/fsn_bin_setup.sv rtl/bin/fsn_bin_walk.sv rtl/bin/fsn_bin_fetch.sv rtl/bin/fsn_bin_spares.sv rtl/bin/fsn_bin_lines.sv rtl/bin/fsn_bin_tail.sv rtl/bin/fsn_bin_buffers.sv rtl/bin/fsn_bin_items.sv rtl/bin/fsn_bin_tile.sv rtl/bin/fsn_bin_write.sv rtl/bin/fsn_bin_merge.sv build/mutants/M34/tree/rtl/bin/fsn_bin.sv --top fsn_bin
prep -top fsn_bin
async2sync
setundef -init -zero

[match *]
gold-nomatch fail_tag_q
gate-nomatch fail_tag_q
gold-nomatch armed_q
gate-nomatch armed_q

[strategy sby]
use sby
depth 4
engine abc pdr
