rtl/fsn_pkg.sv
rtl/common/fsn_skid.sv
rtl/common/fsn_ram_pkg.sv
rtl/common/fsn_ram_1r1w.sv
rtl/common/fsn_fifo.sv
rtl/common/fsn_rr_arb.sv
rtl/cfe/fsn_cfe_slots.sv
rtl/cfe/fsn_cfe_pkg.sv
rtl/cfe/fsn_cfe_check.sv
rtl/cfe/fsn_cfe_overlap.sv
rtl/cfe/fsn_cfe_parse.sv
rtl/cfe/fsn_cfe_seq.sv
rtl/cfe/fsn_cfe_errlog.sv
rtl/cfe/fsn_cfe_counters.sv
rtl/cfe/fsn_cfe_regs.sv
rtl/cfe/fsn_cfe.sv
+incdir+dv/unit/cfe
dv/unit/cfe/tb_cfe_pkg.sv
dv/unit/cfe/tb_cfe.sv
