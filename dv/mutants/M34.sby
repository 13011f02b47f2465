[options]
mode prove

[engines]
abc scorr; pdr

[script]
!python3 syn/unit_top.py rtl/bin/fsn_bin.sv FSN_CFG_SMALL fsn_bin_unit.sv
!sed 's#^rtl/bin/fsn_bin.sv$#mutant/fsn_bin.sv#' rtl/fsn_rtl.f > mutant.f
read_slang --ignore-assertions --keep-hierarchy -y rtl/macro --libext .sv -f rtl/fsn_rtl.f fsn_bin_unit.sv --top fsn_bin_unit
script cut.ys
rename fsn_bin_unit gold
design -stash gold
read_slang --ignore-assertions --keep-hierarchy -y rtl/macro --libext .sv -f mutant.f fsn_bin_unit.sv --top fsn_bin_unit
script cut.ys
rename fsn_bin_unit gate
design -stash gate
design -copy-from gold -as gold gold
design -copy-from gate -as gate gate
miter -equiv -flatten -make_assert gold gate miter
hierarchy -top miter

[file cut.ys]
blackbox fsn_bin_setup$* fsn_bin_walk$* fsn_bin_tile$* fsn_bin_writes$* fsn_bin_write$* fsn_bin_merge$* fsn_pbm_burst$* fsn_fifo$* fsn_ram_1r1w$*
hierarchy -top fsn_bin_unit
proc
flatten
expose -evert fsn_bin_unit/t:fsn_bin_setup$* fsn_bin_unit/t:fsn_bin_walk$* fsn_bin_unit/t:fsn_bin_tile$* fsn_bin_unit/t:fsn_bin_writes$* fsn_bin_unit/t:fsn_bin_write$* fsn_bin_unit/t:fsn_bin_merge$* fsn_bin_unit/t:fsn_pbm_burst$* fsn_bin_unit/t:fsn_fifo$* fsn_bin_unit/t:fsn_ram_1r1w$*
opt_clean
setundef -init -zero

[files]
syn/unit_top.py ../../syn/unit_top.py
rtl ../../rtl
mutant/fsn_bin.sv ../../build/mutants/M34/tree/rtl/bin/fsn_bin.sv
