[tasks]
prove alloc
bmc alloc
write

[options]
prove: mode prove
bmc: mode bmc
bmc: depth 12
write: mode bmc
write: depth 12
aigsmt none

[engines]
prove: abc pdr
bmc: abc bmc3
write: abc bmc3

[script]
alloc: read_slang -DFORMAL -DFSN_PBM_NO_WRITE_CHECK fsn_pkg.sv fsn_pbm_alloc_check.sv --top fsn_pbm_alloc_check
write: read_slang -DFORMAL fsn_pkg.sv fsn_pbm_alloc_check.sv --top fsn_pbm_alloc_check
alloc: read_slang --ignore-assertions -DFSN_PBM_FEW_VERTICES fsn_pkg.sv cut/fsn_pbm_pack.sv cut/fsn_pbm_burst.sv fsn_fifo.sv fsn_pbm.sv fsn_pbm_formal.sv --top fsn_pbm_formal
write: read_slang --ignore-assertions -DFSN_PBM_FEW_VERTICES fsn_pkg.sv fsn_fifo.sv fsn_pbm_pack.sv fsn_pbm_burst.sv fsn_pbm.sv fsn_pbm_formal.sv --top fsn_pbm_formal
prep -top fsn_pbm_formal
alloc: setundef -undriven -anyseq

[files]
../../rtl/fsn_pkg.sv
../../rtl/common/fsn_fifo.sv
../../rtl/pbm/fsn_pbm_pack.sv
../../rtl/pbm/fsn_pbm_burst.sv
../../rtl/pbm/fsn_pbm.sv
cut
fsn_pbm_alloc_check.sv
fsn_pbm_formal.sv
