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
alloc: read_slang --ignore-assertions -DFSN_PBM_FEW_VERTICES fsn_pkg.sv fsn_ram_pkg.sv fsn_ram_1r1w.sv fakeram7_128x64.sv fakeram7_2048x39.sv fakeram7_256x256.sv fakeram7_256x32.sv fakeram7_256x34.sv fakeram7_64x21.sv fakeram7_64x25.sv fakeram7_64x256.sv fakeram7_64x28.sv fakeram_256x128.sv fakeram_256x64.sv fakeram_32x46.sv fakeram_512x8.sv fakeram_64x20.sv fakeram_64x22.sv fakeregfile_128x64.sv fakeregfile_32x46.sv fakeregfile_64x64.sv cut/fsn_pbm_pack.sv cut/fsn_pbm_burst.sv fsn_fifo.sv fsn_pbm.sv fsn_pbm_formal.sv --top fsn_pbm_formal
write: read_slang --ignore-assertions -DFSN_PBM_FEW_VERTICES fsn_pkg.sv fsn_ram_pkg.sv fsn_ram_1r1w.sv fakeram7_128x64.sv fakeram7_2048x39.sv fakeram7_256x256.sv fakeram7_256x32.sv fakeram7_256x34.sv fakeram7_64x21.sv fakeram7_64x25.sv fakeram7_64x256.sv fakeram7_64x28.sv fakeram_256x128.sv fakeram_256x64.sv fakeram_32x46.sv fakeram_512x8.sv fakeram_64x20.sv fakeram_64x22.sv fakeregfile_128x64.sv fakeregfile_32x46.sv fakeregfile_64x64.sv fsn_fifo.sv fsn_pbm_pack.sv fsn_pbm_burst.sv fsn_pbm.sv fsn_pbm_formal.sv --top fsn_pbm_formal
prep -top fsn_pbm_formal
alloc: setundef -undriven -anyseq

[files]
../../rtl/fsn_pkg.sv
../../rtl/common/fsn_ram_pkg.sv
../../rtl/common/fsn_ram_1r1w.sv
../../rtl/macro/fakeram7_128x64.sv
../../rtl/macro/fakeram7_2048x39.sv
../../rtl/macro/fakeram7_256x256.sv
../../rtl/macro/fakeram7_256x32.sv
../../rtl/macro/fakeram7_256x34.sv
../../rtl/macro/fakeram7_64x21.sv
../../rtl/macro/fakeram7_64x25.sv
../../rtl/macro/fakeram7_64x256.sv
../../rtl/macro/fakeram7_64x28.sv
../../rtl/macro/fakeram_256x128.sv
../../rtl/macro/fakeram_256x64.sv
../../rtl/macro/fakeram_32x46.sv
../../rtl/macro/fakeram_512x8.sv
../../rtl/macro/fakeram_64x20.sv
../../rtl/macro/fakeram_64x22.sv
../../rtl/macro/fakeregfile_128x64.sv
../../rtl/macro/fakeregfile_32x46.sv
../../rtl/macro/fakeregfile_64x64.sv
../../rtl/common/fsn_fifo.sv
../../rtl/pbm/fsn_pbm_pack.sv
../../rtl/pbm/fsn_pbm_burst.sv
../../rtl/pbm/fsn_pbm.sv
cut
fsn_pbm_alloc_check.sv
fsn_pbm_formal.sv
