[tasks]
prove safety
bmc safety
progress ready
progress_prove ready

[options]
prove: mode prove
bmc: mode bmc
bmc: depth 14
progress: mode bmc
progress: depth 15
progress_prove: mode prove
aigsmt none

[engines]
prove: abc pdr
bmc: abc bmc3
progress: abc bmc3
progress_prove: abc pdr

[script]
safety: read_slang -DFORMAL fsn_pkg.sv fsn_formal_pkg.sv fsn_qord_order_check.sv --top fsn_qord_order_check
ready: read_slang -DFORMAL -DFSN_QORD_PROGRESS fsn_pkg.sv fsn_formal_pkg.sv fsn_qord_order_check.sv --top fsn_qord_order_check
ready: read_slang --ignore-assertions -DFSN_QORD_PROGRESS fsn_pkg.sv fsn_formal_pkg.sv fsn_fifo.sv fsn_rr_arb.sv fsn_ram_pkg.sv fsn_ram_1r1w.sv fsn_qord_pkg.sv fsn_qord_tags.sv fsn_qord_reorder.sv fsn_qord_lane.sv fsn_qord_order_formal.sv --top fsn_qord_order_formal
~ready: read_slang --ignore-assertions fsn_pkg.sv fsn_formal_pkg.sv fsn_fifo.sv fsn_rr_arb.sv fsn_ram_pkg.sv fsn_ram_1r1w.sv fsn_qord_pkg.sv fsn_qord_tags.sv fsn_qord_reorder.sv fsn_qord_lane.sv fsn_qord_order_formal.sv --top fsn_qord_order_formal
prep -top fsn_qord_order_formal

[files]
../../rtl/fsn_pkg.sv
../../rtl/common/fsn_fifo.sv
../../rtl/common/fsn_rr_arb.sv
../../rtl/common/fsn_ram_pkg.sv
../../rtl/common/fsn_ram_1r1w.sv
../../rtl/qord/fsn_qord_pkg.sv
../../rtl/qord/fsn_qord_tags.sv
../../rtl/qord/fsn_qord_reorder.sv
../../rtl/qord/fsn_qord_lane.sv
fsn_formal_pkg.sv
fsn_qord_order_check.sv
fsn_qord_order_formal.sv
