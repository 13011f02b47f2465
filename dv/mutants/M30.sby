[options]
mode prove

[engines]
abc scorr; pdr

[script]
!python3 syn/unit_top.py rtl/rast/fsn_rast.sv FSN_CFG_SMALL fsn_rast_unit.sv
read_slang --ignore-assertions --keep-hierarchy rtl/fsn_pkg.sv rtl/common/fsn_mul_tree.sv rtl/rast/fsn_rast_walk.sv rtl/rast/fsn_rast_lane.sv rtl/rast/fsn_rast_hiz.sv rtl/zs/fsn_zs_bound.sv rtl/rast/fsn_rast_cull.sv rtl/rast/fsn_rast.sv fsn_rast_unit.sv --top fsn_rast_unit
script cut.ys
rename fsn_rast_unit gold
design -stash gold
read_slang --ignore-assertions --keep-hierarchy rtl/fsn_pkg.sv rtl/common/fsn_mul_tree.sv rtl/rast/fsn_rast_walk.sv rtl/rast/fsn_rast_lane.sv rtl/rast/fsn_rast_hiz.sv rtl/zs/fsn_zs_bound.sv rtl/rast/fsn_rast_cull.sv mutant/fsn_rast.sv fsn_rast_unit.sv --top fsn_rast_unit
script cut.ys
rename fsn_rast_unit gate
design -stash gate
design -copy-from gold -as gold gold
design -copy-from gate -as gate gate
miter -equiv -flatten -make_assert gold gate miter
hierarchy -top miter

[file cut.ys]
blackbox fsn_rast_walk$* fsn_rast_lane$* fsn_rast_hiz$*
hierarchy -top fsn_rast_unit
proc
flatten
expose -evert fsn_rast_unit/t:fsn_rast_walk$* fsn_rast_unit/t:fsn_rast_lane$* fsn_rast_unit/t:fsn_rast_hiz$*
expose -cut fsn_rast_unit/u_unit.stage1_tri_q
setundef -init -zero

[files]
syn/unit_top.py ../../syn/unit_top.py
rtl/fsn_pkg.sv ../../rtl/fsn_pkg.sv
rtl/common/fsn_mul_tree.sv ../../rtl/common/fsn_mul_tree.sv
rtl/rast/fsn_rast_walk.sv ../../rtl/rast/fsn_rast_walk.sv
rtl/rast/fsn_rast_lane.sv ../../rtl/rast/fsn_rast_lane.sv
rtl/rast/fsn_rast_hiz.sv ../../rtl/rast/fsn_rast_hiz.sv
rtl/rast/fsn_rast_cull.sv ../../rtl/rast/fsn_rast_cull.sv
rtl/rast/fsn_rast.sv ../../rtl/rast/fsn_rast.sv
rtl/zs/fsn_zs_bound.sv ../../rtl/zs/fsn_zs_bound.sv
mutant/fsn_rast.sv ../../build/mutants/M30/tree/rtl/rast/fsn_rast.sv
