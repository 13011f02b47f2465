+define+TB_SMALL
-f dv/unit/bin/bin.f
