+define+FSN_SMALL
-f dv/unit/cfe/cfe.f
