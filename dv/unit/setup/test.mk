# triangle setup tests

# carry-save final add against the simulator's own sum, at the widths it is used at
TESTS += setup_sum

setup_sum_F := dv/unit/setup/setup_sum.f
setup_sum_TOP := tb_fsn_setup_sum
