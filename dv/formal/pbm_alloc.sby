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
alloc: read_slang -DFORMAL -DFSN_PBM_NO_WRITE_CHECK rtl/fsn_pkg.sv fsn_pbm_alloc_check.sv --top fsn_pbm_alloc_check
write: read_slang -DFORMAL rtl/fsn_pkg.sv fsn_pbm_alloc_check.sv --top fsn_pbm_alloc_check
alloc: !sed -e '\#^rtl/pbm/fsn_pbm_pack.sv$#d' -e '\#^rtl/pbm/fsn_pbm_burst.sv$#d' rtl/fsn_rtl.f > design.f
write: !cp rtl/fsn_rtl.f design.f
alloc: read_slang --ignore-assertions -DFSN_PBM_FEW_VERTICES -y rtl/macro --libext .sv -f design.f cut/fsn_pbm_pack.sv cut/fsn_pbm_burst.sv fsn_pbm_formal.sv --top fsn_pbm_formal
write: read_slang --ignore-assertions -DFSN_PBM_FEW_VERTICES -y rtl/macro --libext .sv -f design.f fsn_pbm_formal.sv --top fsn_pbm_formal
prep -top fsn_pbm_formal
alloc: setundef -undriven -anyseq

[files]
rtl ../../rtl
cut
fsn_pbm_alloc_check.sv
fsn_pbm_formal.sv
