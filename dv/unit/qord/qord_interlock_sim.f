rtl/fsn_pkg.sv
dv/formal/fsn_formal_pkg.sv
rtl/common/fsn_fifo.sv
rtl/common/fsn_rr_arb.sv
rtl/common/fsn_ram_pkg.sv
rtl/common/fsn_ram_1r1w.sv
rtl/qord/fsn_qord_pkg.sv
rtl/qord/fsn_qord_tags.sv
rtl/qord/fsn_qord_reorder.sv
rtl/qord/fsn_qord_lane.sv
dv/formal/qord/fsn_formal_check.v
dv/formal/qord/fsn_qord_formal.sv
dv/formal/qord/tb_qord_formal.sv
