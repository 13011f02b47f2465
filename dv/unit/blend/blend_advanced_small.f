+define+TB_SMALL
-f dv/unit/blend/blend_advanced_large.f
