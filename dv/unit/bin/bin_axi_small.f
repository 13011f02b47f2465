+define+TB_SMALL
-f dv/unit/bin/bin_axi.f
