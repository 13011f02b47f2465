[gold]
exec -expect-return 0 -- mkdir -p build/mutants/M30/proof
exec -expect-return 0 -- python3 syn/unit_top.py rtl/rast/fsn_rast.sv FSN_CFG_LARGE build/mutants/M30/proof/fsn_rast_unit.sv
read_slang --ignore-assertions rtl/fsn_pkg.sv rtl/common/fsn_fifo.sv rtl/zs/fsn_zs_bound.sv rtl/rast/fsn_rast_lane.sv rtl/rast/fsn_rast_hiz.sv rtl/rast/fsn_rast_walk.sv rtl/rast/fsn_rast_cull.sv rtl/rast/fsn_rast.sv build/mutants/M30/proof/fsn_rast_unit.sv --top fsn_rast_unit
prep -flatten -top fsn_rast_unit
memory_map
opt_clean

[gate]
read_slang --ignore-assertions rtl/fsn_pkg.sv rtl/common/fsn_fifo.sv rtl/zs/fsn_zs_bound.sv rtl/rast/fsn_rast_lane.sv rtl/rast/fsn_rast_hiz.sv rtl/rast/fsn_rast_walk.sv rtl/rast/fsn_rast_cull.sv build/mutants/M30/tree/rtl/rast/fsn_rast.sv build/mutants/M30/proof/fsn_rast_unit.sv --top fsn_rast_unit
prep -flatten -top fsn_rast_unit
memory_map
opt_clean

[strategy sby]
use sby
depth 2
engine abc pdr
