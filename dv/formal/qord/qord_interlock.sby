[tasks]
bmc
cover
prove

[options]
bmc: mode bmc
bmc: depth 12
cover: mode cover
cover: depth 12
prove: mode prove

[engines]
bmc: abc bmc3
cover: smtbmc bitwuzla
prove: abc pdr

[script]
read_slang --ignore-assertions fsn_pkg.sv fsn_formal_pkg.sv fsn_fifo.sv fsn_rr_arb.sv fsn_ram_pkg.sv fsn_ram_1r1w.sv fsn_qord_pkg.sv fsn_qord_tags.sv fsn_qord_reorder.sv fsn_qord_lane.sv fsn_formal_check_stub.sv fsn_qord_formal.sv --top fsn_qord_formal
read_verilog -formal -overwrite fsn_formal_check.v
prep -top fsn_qord_formal

[files]
../../../rtl/fsn_pkg.sv
../../../rtl/common/fsn_fifo.sv
../../../rtl/common/fsn_rr_arb.sv
../../../rtl/common/fsn_ram_pkg.sv
../../../rtl/common/fsn_ram_1r1w.sv
../../../rtl/qord/fsn_qord_pkg.sv
../../../rtl/qord/fsn_qord_tags.sv
../../../rtl/qord/fsn_qord_reorder.sv
../../../rtl/qord/fsn_qord_lane.sv
../fsn_formal_pkg.sv
fsn_formal_check_stub.sv
fsn_formal_check.v
fsn_qord_formal.sv
