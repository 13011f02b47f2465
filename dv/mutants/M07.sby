[options]
mode prove
depth 2

[engines]
smtbmc bitwuzla

[script]
!sed '/^  assert property/,/;$/d' rtl/tsched/fsn_tsched_vertex.sv > fsn_tsched_vertex.sv
!sed '/^  assert property/,/;$/d; s/^module fsn_tsched_vertex$/module fsn_tsched_vertex_mutant/' mutant/fsn_tsched_vertex.sv > fsn_tsched_vertex_mutant.sv
read_slang rtl/fsn_pkg.sv fsn_tsched_vertex.sv fsn_tsched_vertex_mutant.sv fsn_ram_1r1w_cut.sv fsn_tsched_vertex_miter.sv --top fsn_tsched_vertex_miter
hierarchy -top fsn_tsched_vertex_miter
proc
flatten
setundef -init -zero
setundef -anyseq

[files]
rtl/fsn_pkg.sv ../../rtl/fsn_pkg.sv
rtl/tsched/fsn_tsched_vertex.sv ../../rtl/tsched/fsn_tsched_vertex.sv
fsn_ram_1r1w_cut.sv fsn_ram_1r1w_cut.sv
fsn_tsched_vertex_miter.sv fsn_tsched_vertex_miter.sv
mutant/fsn_tsched_vertex.sv ../../build/mutants/M07/tree/rtl/tsched/fsn_tsched_vertex.sv
