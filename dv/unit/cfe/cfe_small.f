+define+TB_SMALL
-f dv/unit/cfe/cfe.f
