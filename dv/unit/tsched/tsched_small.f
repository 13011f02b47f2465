+define+TB_SMALL
rtl/fsn_pkg.sv
-f rtl/common/common.f
rtl/tsched/fsn_tsched_walk.sv
rtl/tsched/fsn_tsched_span.sv
rtl/tsched/fsn_tsched_beats.sv
rtl/tsched/fsn_tsched_snoop.sv
rtl/tsched/fsn_tsched_chain.sv
rtl/tsched/fsn_tsched_fetch.sv
rtl/tsched/fsn_tsched_port.sv
rtl/tsched/fsn_tsched_vertex.sv
rtl/tsched/fsn_tsched_slots.sv
rtl/tsched/fsn_tsched_list.sv
rtl/tsched/fsn_tsched.sv
dv/unit/tsched/tb_tsched.sv
