TESTS += axi_random
axi_random_F := dv/unit/axi/axi_random.f
axi_random_TOP := tb_axi
