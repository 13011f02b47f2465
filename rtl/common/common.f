rtl/common/fsn_fp_pkg.sv
rtl/common/fsn_ram_pkg.sv
rtl/common/fsn_fifo.sv
rtl/common/fsn_skid.sv
rtl/common/fsn_rr_arb.sv
rtl/common/fsn_rst_sync.sv
rtl/common/fsn_ram_1rw.sv
rtl/common/fsn_ram_1r1w.sv
rtl/common/fsn_f32_recip.sv
rtl/common/fsn_f32_sqrt.sv
rtl/common/fsn_f32_add.sv
rtl/common/fsn_f32_mul.sv
rtl/common/fsn_i2f.sv
rtl/common/fsn_f32_to_fixed.sv
rtl/common/fsn_f16_to_f32.sv
rtl/common/fsn_f32_to_f16.sv
