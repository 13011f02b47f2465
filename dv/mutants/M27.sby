[options]
mode prove

[engines]
abc scorr; pdr

[script]
read_slang --ignore-assertions --keep-hierarchy -y rtl/macro --libext .sv rtl/fsn_pkg.sv dv/formal/fsn_formal_pkg.sv rtl/common/fsn_fifo.sv rtl/common/fsn_rr_arb.sv rtl/common/fsn_ram_pkg.sv rtl/common/fsn_ram_1r1w.sv rtl/qord/fsn_qord_pkg.sv rtl/qord/fsn_qord_tags.sv rtl/qord/fsn_qord_reorder.sv rtl/qord/fsn_qord_lane.sv fsn_qord_lane_masked.sv --top fsn_qord_lane_masked
script cut.ys
rename fsn_qord_lane_masked gold
design -stash gold
read_slang --ignore-assertions --keep-hierarchy -y rtl/macro --libext .sv rtl/fsn_pkg.sv dv/formal/fsn_formal_pkg.sv rtl/common/fsn_fifo.sv rtl/common/fsn_rr_arb.sv rtl/common/fsn_ram_pkg.sv rtl/common/fsn_ram_1r1w.sv rtl/qord/fsn_qord_pkg.sv rtl/qord/fsn_qord_tags.sv rtl/qord/fsn_qord_reorder.sv mutant/fsn_qord_lane.sv fsn_qord_lane_masked.sv --top fsn_qord_lane_masked
script cut.ys
rename fsn_qord_lane_masked gate
design -stash gate
design -copy-from gold -as gold gold
design -copy-from gate -as gate gate
miter -equiv -flatten -make_assert gold gate miter
hierarchy -top miter

[file cut.ys]
blackbox fsn_ram_1r1w$*.u_reorder.u_reorder fsn_fifo$*
hierarchy -top fsn_qord_lane_masked
proc
flatten
expose -evert fsn_qord_lane_masked/t:fsn_ram_1r1w$* fsn_qord_lane_masked/t:fsn_fifo$*
memory_map
opt_clean
setundef -init -zero

[files]
rtl/fsn_pkg.sv ../../rtl/fsn_pkg.sv
dv/formal/fsn_formal_pkg.sv ../formal/fsn_formal_pkg.sv
rtl/common/fsn_fifo.sv ../../rtl/common/fsn_fifo.sv
rtl/common/fsn_rr_arb.sv ../../rtl/common/fsn_rr_arb.sv
rtl/common/fsn_ram_pkg.sv ../../rtl/common/fsn_ram_pkg.sv
rtl/common/fsn_ram_1r1w.sv ../../rtl/common/fsn_ram_1r1w.sv
rtl/macro ../../rtl/macro
rtl/qord/fsn_qord_pkg.sv ../../rtl/qord/fsn_qord_pkg.sv
rtl/qord/fsn_qord_tags.sv ../../rtl/qord/fsn_qord_tags.sv
rtl/qord/fsn_qord_reorder.sv ../../rtl/qord/fsn_qord_reorder.sv
rtl/qord/fsn_qord_lane.sv ../../rtl/qord/fsn_qord_lane.sv
fsn_qord_lane_masked.sv fsn_qord_lane_masked.sv
mutant/fsn_qord_lane.sv ../../build/mutants/M27/tree/rtl/qord/fsn_qord_lane.sv
