# common library tests

TESTS += common_fifo common_arb common_rst_sync common_ram
TESTS += common_f32_recip common_f32_recip_full common_f32_add common_f32_mul
TESTS += common_i2f common_f32_to_fixed common_f16

common_fifo_F := dv/unit/common/common_fifo.f
common_fifo_TOP := tb_fsn_fifo

common_arb_F := dv/unit/common/common_arb.f
common_arb_TOP := tb_fsn_rr_arb

common_rst_sync_F := dv/unit/common/common_rst_sync.f
common_rst_sync_TOP := tb_fsn_rst_sync

common_ram_F := dv/unit/common/common_ram.f
common_ram_TOP := tb_fsn_ram

# float units share one testbench, +unit picks the unit and its vector files
common_f32_recip_F := dv/unit/common/common_float.f
common_f32_recip_TOP := tb_fsn_float
common_f32_recip_PRE := python3 $(ROOT)/dv/scripts/gen_float_vectors.py recip .
common_f32_recip_ARGS := +unit=recip +name=common_f32_recip

# every fraction at biased exponents 0, 127, 253 and 254 against integer division in the testbench
common_f32_recip_full_F := dv/unit/common/common_float.f
common_f32_recip_full_TOP := tb_fsn_float
common_f32_recip_full_ARGS := +unit=recip_full +name=common_f32_recip_full

common_f32_add_F := dv/unit/common/common_float.f
common_f32_add_TOP := tb_fsn_float
common_f32_add_PRE := python3 $(ROOT)/dv/scripts/gen_float_vectors.py add .
common_f32_add_ARGS := +unit=add +name=common_f32_add

common_f32_mul_F := dv/unit/common/common_float.f
common_f32_mul_TOP := tb_fsn_float
common_f32_mul_PRE := python3 $(ROOT)/dv/scripts/gen_float_vectors.py mul .
common_f32_mul_ARGS := +unit=mul +name=common_f32_mul

common_i2f_F := dv/unit/common/common_float.f
common_i2f_TOP := tb_fsn_float
common_i2f_PRE := python3 $(ROOT)/dv/scripts/gen_float_vectors.py i2f .
common_i2f_ARGS := +unit=i2f +name=common_i2f

common_f32_to_fixed_F := dv/unit/common/common_float.f
common_f32_to_fixed_TOP := tb_fsn_float
common_f32_to_fixed_PRE := python3 $(ROOT)/dv/scripts/gen_float_vectors.py fixed .
common_f32_to_fixed_ARGS := +unit=fixed +name=common_f32_to_fixed

common_f16_F := dv/unit/common/common_float.f
common_f16_TOP := tb_fsn_float
common_f16_PRE := python3 $(ROOT)/dv/scripts/gen_float_vectors.py f16 .
common_f16_ARGS := +unit=f16 +name=common_f16

TESTS += common_f32_sqrt

common_f32_sqrt_F := dv/unit/common/common_sqrt.f
common_f32_sqrt_TOP := tb_fsn_sqrt
common_f32_sqrt_PRE := python3 $(ROOT)/dv/scripts/gen_sqrt_vectors.py .
