TESTS += color_large color_small
color_large_F := dv/unit/color/color_large.f
color_large_TOP := tb_color
color_small_F := dv/unit/color/color_small.f
color_small_TOP := tb_color
