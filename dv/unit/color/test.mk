TESTS += color_large color_small
color_large_F := dv/unit/color/color_large.f
color_large_TOP := tb_color
color_small_F := dv/unit/color/color_small.f
color_small_TOP := tb_color
TESTS += color_blend_large color_blend_small
color_blend_large_F := dv/unit/color/color_blend_large.f
color_blend_large_TOP := tb_cbe_blend
color_blend_small_F := dv/unit/color/color_blend_small.f
color_blend_small_TOP := tb_cbe_blend
# the float pipelines of four banks make the large build slow to simulate
color_blend_large_TIMEOUT := 900
