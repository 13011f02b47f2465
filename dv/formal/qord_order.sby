[tasks]
prove safety
bmc safety
progress ready
progress_prove ready
induct inv
induct_pdr inv

[options]
prove: mode prove
bmc: mode bmc
bmc: depth 14
progress: mode bmc
progress: depth 15
progress_prove: mode prove
induct: mode prove
induct: depth 2
induct_pdr: mode prove
aigsmt none

[engines]
prove: abc pdr
bmc: abc bmc3
progress: abc bmc3
progress_prove: abc pdr
induct: smtbmc yices
induct_pdr: abc pdr

[script]
safety: read_slang -DFORMAL rtl/fsn_pkg.sv fsn_formal_pkg.sv fsn_qord_order_check.sv --top fsn_qord_order_check
inv: read_slang -DFORMAL rtl/fsn_pkg.sv fsn_formal_pkg.sv fsn_qord_order_check.sv --top fsn_qord_order_check
inv: read_slang -DFORMAL fsn_qord_order_inv.sv --top fsn_qord_order_inv
inv: read_slang --ignore-assertions -DFSN_QORD_INVARIANTS -y rtl/macro --libext .sv -f rtl/fsn_rtl.f fsn_formal_pkg.sv fsn_qord_order_formal.sv --top fsn_qord_order_formal
ready: read_slang -DFORMAL -DFSN_QORD_PROGRESS rtl/fsn_pkg.sv fsn_formal_pkg.sv fsn_qord_order_check.sv --top fsn_qord_order_check
ready: read_slang --ignore-assertions -DFSN_QORD_PROGRESS -y rtl/macro --libext .sv -f rtl/fsn_rtl.f fsn_formal_pkg.sv fsn_qord_order_formal.sv --top fsn_qord_order_formal
safety: read_slang --ignore-assertions -y rtl/macro --libext .sv -f rtl/fsn_rtl.f fsn_formal_pkg.sv fsn_qord_order_formal.sv --top fsn_qord_order_formal
prep -top fsn_qord_order_formal

[files]
rtl ../../rtl
fsn_formal_pkg.sv
fsn_qord_order_check.sv
fsn_qord_order_formal.sv
fsn_qord_order_inv.sv
