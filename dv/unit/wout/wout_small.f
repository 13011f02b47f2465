+define+TB_SMALL
rtl/fsn_pkg.sv
-f rtl/common/common.f
rtl/wout/fsn_wout_load.sv
rtl/wout/fsn_wout_crc.sv
rtl/wout/fsn_wout_resolve.sv
rtl/wout/fsn_wout_fill.sv
rtl/wout/fsn_wout_drain.sv
rtl/wout/fsn_wout_read.sv
rtl/wout/fsn_wout.sv
dv/ref/fsn_ref_fp_pkg.sv
dv/unit/wout/tb_wout.sv
