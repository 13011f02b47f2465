[gold]
read_slang --ignore-assertions -y rtl/macro --libext .sv rtl/fsn_pkg.sv rtl/common/fsn_fifo.sv rtl/common/fsn_skid.sv rtl/common/fsn_rr_arb.sv rtl/common/fsn_ram_pkg.sv rtl/common/fsn_ram_1r1w.sv rtl/qord/fsn_qord_pkg.sv rtl/qord/fsn_qord_tags.sv rtl/qord/fsn_qord_reorder.sv rtl/qord/fsn_qord_lane.sv dv/mutants/fsn_qord_lane_masked.sv --top fsn_qord_lane_masked
prep -top fsn_qord_lane_masked
memory_map
opt_clean
async2sync
setundef -init -zero

[gate]
read_slang --ignore-assertions -y rtl/macro --libext .sv rtl/fsn_pkg.sv rtl/common/fsn_fifo.sv rtl/common/fsn_skid.sv rtl/common/fsn_rr_arb.sv rtl/common/fsn_ram_pkg.sv rtl/common/fsn_ram_1r1w.sv rtl/qord/fsn_qord_pkg.sv rtl/qord/fsn_qord_tags.sv rtl/qord/fsn_qord_reorder.sv build/mutants/M27/tree/rtl/qord/fsn_qord_lane.sv dv/mutants/fsn_qord_lane_masked.sv --top fsn_qord_lane_masked
prep -top fsn_qord_lane_masked
memory_map
opt_clean
async2sync
setundef -init -zero

[match *]
gold-nomatch *early_q*
gate-nomatch *early_q*
gold-nomatch *early_valid_q*
gate-nomatch *early_valid_q*

[strategy sby]
use sby
depth 4
engine abc pdr
