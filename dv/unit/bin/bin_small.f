+define+FSN_SMALL
-f dv/unit/bin/bin.f
